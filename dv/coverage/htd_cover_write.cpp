#include "Vhtd_turbo_decoder__Dpi.h"
#include "verilated.h"
#include "verilated_cov.h"

// Writes coverage.dat into the working directory of the test.
void htd_cover_write() { Verilated::threadContextp()->coveragep()->write(); }
