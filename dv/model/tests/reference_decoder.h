#pragma once

#include <vector>

#include "htd_model.h"

namespace htd_model_tests {

struct ReferenceHalf {
  std::vector<int> ext;  // natural order
  std::vector<uint8_t> hard;
  std::vector<int> lambda;
};

struct ReferenceResult {
  std::vector<ReferenceHalf> halves;
  int stop_reason = 0;
};

// Straight radix-2 version of the windowed schedule with whole-lane metric arrays, with or
// without acquisition.
ReferenceResult reference_decode(const htd_model::Config& config, const htd_model::Job& job,
                                 const htd_model::ChannelBlock& block);

}  // namespace htd_model_tests
