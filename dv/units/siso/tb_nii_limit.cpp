// Stored boundary metrics of random and corner vectors against integer distances to the minimum.

#include <verilated.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <string>

#include "Vtb_nii_limit_top.h"
#include "htd_model.h"

namespace {

constexpr int LLR_WIDTH = HTD_LLR_WIDTH;
constexpr int METRIC_WIDTH = LLR_WIDTH + 4;
constexpr int NUM_STATES = 8;
constexpr int DELTA = ((1 << LLR_WIDTH) - 1) + ((1 << (LLR_WIDTH - 1)) - 1);
constexpr int LIMIT = 3 * DELTA;
constexpr int SPREAD_BELOW_HALF = (1 << (METRIC_WIDTH - 1)) - 1;
constexpr uint64_t METRIC_MASK = (uint64_t{1} << METRIC_WIDTH) - 1;
constexpr int VECTOR_WORDS = (NUM_STATES * METRIC_WIDTH + 31) / 32;
constexpr int RANDOM_VECTORS = 200000;

struct Counts {
  long vectors = 0;
  long clipped = 0;
  long failed = 0;
};

// A vector is base + offset[s] modulo 2^METRIC_WIDTH with offsets below half the modulus.
void check(Vtb_nii_limit_top& top, uint64_t base, const int* offset, Counts& counts) {
  for (int word = 0; word < VECTOR_WORDS; ++word) top.metrics[word] = 0;
  for (int state = 0; state < NUM_STATES; ++state) {
    const uint64_t value = (base + static_cast<uint64_t>(offset[state])) & METRIC_MASK;
    for (int bit = 0; bit < METRIC_WIDTH; ++bit) {
      const int position = state * METRIC_WIDTH + bit;
      if ((value >> bit) & 1) top.metrics[position / 32] |= uint32_t{1} << (position % 32);
    }
  }
  top.eval();

  const int lowest = *std::min_element(offset, offset + NUM_STATES);
  bool ok = true;
  for (int state = 0; state < NUM_STATES; ++state) {
    const int expected = std::min(offset[state] - lowest, LIMIT);
    int seen = 0;
    for (int bit = 0; bit < METRIC_WIDTH; ++bit) {
      const int position = state * METRIC_WIDTH + bit;
      seen |= static_cast<int>((top.stored[position / 32] >> (position % 32)) & 1) << bit;
    }
    counts.clipped += (offset[state] - lowest > LIMIT);
    if (seen != expected) {
      if (counts.failed < 10) {
        std::printf("  base %llu state %d offset %d lowest %d: expected %d, seen %d\n",
                    static_cast<unsigned long long>(base), state, offset[state], lowest, expected,
                    seen);
      }
      ok = false;
    }
  }
  ++counts.vectors;
  if (!ok) ++counts.failed;
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  for (int index = 1; index < argc; ++index) {
    const std::string arg = argv[index];
    if (arg.rfind("--seed=", 0) == 0) seed = std::strtoull(arg.c_str() + 7, nullptr, 0);
  }
  std::printf("nii limit: LLR_WIDTH=%d limit %d seed=%llu\n", LLR_WIDTH, LIMIT,
              static_cast<unsigned long long>(seed));

  Verilated::commandArgs(argc, argv);
  Vtb_nii_limit_top top;
  Counts counts;
  int offset[NUM_STATES];

  // Corners: equal metrics, spreads at and around the limit, and the minimum in every state
  for (const int spread : {0, 1, LIMIT - 1, LIMIT, LIMIT + 1, SPREAD_BELOW_HALF}) {
    for (int low_state = 0; low_state < NUM_STATES; ++low_state) {
      for (const uint64_t base : {uint64_t{0}, METRIC_MASK - static_cast<uint64_t>(spread) / 2,
                                  METRIC_MASK}) {
        for (int state = 0; state < NUM_STATES; ++state) {
          offset[state] = (state == low_state) ? 0 : spread - std::min(spread, state % 2);
        }
        offset[(low_state + 1) % NUM_STATES] = spread;
        check(top, base, offset, counts);
      }
    }
  }

  // Random vectors with spreads up to 2, 3 and 4 DELTA and up to half the modulus, some with ties
  htd_model::Rng rng(seed);
  const int spreads[] = {2 * DELTA, LIMIT, 4 * DELTA, SPREAD_BELOW_HALF};
  for (int index = 0; index < RANDOM_VECTORS; ++index) {
    const int spread = spreads[index % 4];
    const uint64_t base = rng.next_u64() & METRIC_MASK;
    for (int state = 0; state < NUM_STATES; ++state) {
      offset[state] = static_cast<int>(rng.next_u64() % static_cast<uint64_t>(spread + 1));
    }
    if (index % 3 == 0) offset[rng.next_u64() % NUM_STATES] = offset[rng.next_u64() % NUM_STATES];
    check(top, base, offset, counts);
  }

  std::printf("%ld vectors, %ld values held at the limit\n", counts.vectors, counts.clipped);
  std::printf("%ld passed, %ld failed\n", counts.vectors - counts.failed, counts.failed);
  top.final();
  return (counts.failed == 0 && counts.clipped > 0) ? 0 : 1;
}
