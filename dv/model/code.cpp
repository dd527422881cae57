#include <stdexcept>

#include "htd_model.h"

namespace htd_model {

// NUMERICS

Numerics numerics(const Config& config) {
  Numerics n;
  n.llr_width = config.llr_width;
  n.chan_max = (1 << (config.llr_width - 1)) - 1;
  n.apri_sum_max = (1 << config.llr_width) - 1;
  n.ext_max = 127;
  n.delta = n.apri_sum_max + n.chan_max;
  n.metric_width = config.llr_width + 4;
  n.lambda_width = config.llr_width + 6;
  n.impossible = (1 << (n.metric_width - 1)) - 1 - 4 * n.delta;
  return n;
}

void check_config(const Config& config) {
  const int s = config.num_siso;
  if (s < 1 || s > 16 || (s & (s - 1)) != 0) {
    throw std::invalid_argument("num_siso must be a power of two up to 16");
  }
  if (config.window_len < 2 || config.window_len % 2 != 0) {
    throw std::invalid_argument("window_len must be even and positive");
  }
  if (config.llr_width < 5 || config.llr_width > 8) {
    throw std::invalid_argument("llr_width must be 5 to 8");
  }
}

bool is_build_config(const Config& config) {
  const bool siso = config.num_siso == 4 || config.num_siso == 8 || config.num_siso == 16;
  const bool window = config.window_len == 16 || config.window_len == 32 || config.window_len == 64;
  return siso && window && config.llr_width >= 5 && config.llr_width <= 8;
}

uint32_t wrap_metric(int64_t metric, const Config& config) {
  const uint64_t mask = (uint64_t{1} << (config.llr_width + 4)) - 1;
  return static_cast<uint32_t>(static_cast<uint64_t>(metric) & mask);
}

// TRELLIS

int lte_next_state(int state, int input) {
  const int d2 = (state >> 1) & 1;
  const int d3 = state & 1;
  const int feedback = input ^ d2 ^ d3;
  return (feedback << 2) | (state >> 1);
}

int lte_parity(int state, int input) {
  const int d1 = (state >> 2) & 1;
  const int d2 = (state >> 1) & 1;
  const int d3 = state & 1;
  const int feedback = input ^ d2 ^ d3;
  return feedback ^ d1 ^ d3;
}

int lte_tail_input(int state) { return ((state >> 1) ^ state) & 1; }

Trellis lte_trellis() {
  Trellis trellis;
  trellis.num_states = 8;
  trellis.num_outputs = 2;
  trellis.next.resize(16);
  trellis.output.resize(16);
  for (int state = 0; state < 8; ++state) {
    for (int input = 0; input < 2; ++input) {
      trellis.next[state * 2 + input] = lte_next_state(state, input);
      trellis.output[state * 2 + input] =
          static_cast<uint32_t>(input | (lte_parity(state, input) << 1));
    }
  }
  return trellis;
}

// ENCODER

void rsc_encode(const std::vector<uint8_t>& bits, std::vector<uint8_t>& parity, uint8_t tail[6]) {
  parity.resize(bits.size());
  int state = 0;
  for (size_t i = 0; i < bits.size(); ++i) {
    const int input = bits[i] & 1;
    parity[i] = static_cast<uint8_t>(lte_parity(state, input));
    state = lte_next_state(state, input);
  }
  for (int step = 0; step < 3; ++step) {
    const int input = lte_tail_input(state);
    tail[2 * step] = static_cast<uint8_t>(input);
    tail[2 * step + 1] = static_cast<uint8_t>(lte_parity(state, input));
    state = lte_next_state(state, input);
  }
}

TurboCodeword turbo_encode(const std::vector<uint8_t>& bits, int f1, int f2) {
  const int k = static_cast<int>(bits.size());
  TurboCodeword word;
  word.sys = bits;
  rsc_encode(bits, word.par1, word.tail);

  std::vector<uint8_t> interleaved(k);
  for (int j = 0; j < k; ++j) {
    interleaved[j] = bits[qpp(k, f1, f2, j)];
  }
  rsc_encode(interleaved, word.par2, word.tail + 6);
  return word;
}

// INTERLEAVER

int qpp(int k, int f1, int f2, int i) {
  const int64_t x = i;
  const int64_t value = (static_cast<int64_t>(f1) * x + static_cast<int64_t>(f2) * x % k * x) % k;
  return static_cast<int>(value);
}

std::vector<int> qpp_table(int k, int f1, int f2) {
  std::vector<int> table(k);
  for (int i = 0; i < k; ++i) {
    table[i] = qpp(k, f1, f2, i);
  }
  return table;
}

bool qpp_is_permutation(int k, int f1, int f2) {
  std::vector<uint8_t> seen(k, 0);
  for (int i = 0; i < k; ++i) {
    const int target = qpp(k, f1, f2, i);
    if (seen[target]) {
      return false;
    }
    seen[target] = 1;
  }
  return true;
}

bool is_legal_k(int k) {
  if (k >= 40 && k <= 512) return k % 8 == 0;
  if (k > 512 && k <= 1024) return k % 16 == 0;
  if (k > 1024 && k <= 2048) return k % 32 == 0;
  if (k > 2048 && k <= 6144) return k % 64 == 0;
  return false;
}

std::vector<int> legal_k_values() {
  std::vector<int> values;
  for (int k = 40; k <= 6144; k += 8) {
    if (is_legal_k(k)) {
      values.push_back(k);
    }
  }
  return values;
}

bool is_legal_qpp(int k, int f1, int f2) {
  return f1 > 0 && f1 < k && (f1 % 2) == 1 && f2 >= 0 && f2 < k && (f2 % 2) == 0;
}

void find_qpp_pair(int k, uint64_t seed, int& f1, int& f2) {
  // f2 must carry every prime factor of K and f1 must be coprime to K.
  int radical = 1;
  int rest = k;
  for (int prime = 2; prime * prime <= rest; ++prime) {
    if (rest % prime == 0) {
      radical *= prime;
      while (rest % prime == 0) rest /= prime;
    }
  }
  if (rest > 1) radical *= rest;

  Rng rng(seed ^ (static_cast<uint64_t>(k) << 32));
  for (int attempt = 0; attempt < 100000; ++attempt) {
    const int f2_multiple = 1 + static_cast<int>(rng.next_u64() % static_cast<uint64_t>(k / radical));
    const int f2_candidate = (radical * f2_multiple) % k;
    const int f1_candidate = 1 + 2 * static_cast<int>(rng.next_u64() % static_cast<uint64_t>(k / 2));
    if (f2_candidate == 0 || f1_candidate >= k || !is_legal_qpp(k, f1_candidate, f2_candidate)) {
      continue;
    }
    if (qpp_is_permutation(k, f1_candidate, f2_candidate)) {
      f1 = f1_candidate;
      f2 = f2_candidate;
      return;
    }
  }
  throw std::runtime_error("no QPP pair found");
}

// PARALLELISM

int select_p(int k, int num_siso) {
  int best = 1;
  for (int p = 2; p <= num_siso; p *= 2) {
    if (k % p == 0 && (k / p) % 2 == 0 && k / p >= 32) {
      best = p;
    }
  }
  return best;
}

// CRC

uint32_t crc_remainder(const uint8_t* bits, int count, uint32_t poly) {
  const uint32_t generator = (1u << 24) | (poly & 0xFFFFFFu);
  uint32_t remainder = 0;
  for (int i = 0; i < count; ++i) {
    remainder = (remainder << 1) | (bits[i] & 1u);
    if (remainder & (1u << 24)) {
      remainder ^= generator;
    }
  }
  return remainder;
}

uint32_t crc_remainder(const std::vector<uint8_t>& bits, uint32_t poly) {
  return crc_remainder(bits.data(), static_cast<int>(bits.size()), poly);
}

bool crc_ok(const std::vector<uint8_t>& bits, uint32_t poly) {
  return crc_remainder(bits, poly) == 0;
}

uint32_t crc_mul_mod(uint32_t a, uint32_t b, uint32_t poly) {
  const uint32_t generator = (1u << 24) | (poly & 0xFFFFFFu);
  uint32_t product = 0;
  for (int bit = 23; bit >= 0; --bit) {
    product <<= 1;
    if (product & (1u << 24)) product ^= generator;
    if ((b >> bit) & 1u) product ^= a;
  }
  return product;
}

uint32_t crc_xpow_mod(uint64_t n, uint32_t poly) {
  uint32_t result = 1;
  uint32_t power = 2;  // x
  while (n > 0) {
    if (n & 1u) result = crc_mul_mod(result, power, poly);
    power = crc_mul_mod(power, power, poly);
    n >>= 1;
  }
  return result;
}

std::vector<uint8_t> random_block_with_crc(int k, uint32_t poly, Rng& rng) {
  if (k < 25) {
    throw std::invalid_argument("block too short for a CRC-24");
  }
  std::vector<uint8_t> bits(k, 0);
  for (int i = 0; i < k - 24; ++i) {
    bits[i] = static_cast<uint8_t>(rng.bit());
  }
  // Zero-padded remainder is d(x) * x^24 mod g
  const uint32_t remainder = crc_remainder(bits, poly);
  for (int i = 0; i < 24; ++i) {
    bits[k - 24 + i] = static_cast<uint8_t>((remainder >> (23 - i)) & 1u);
  }
  return bits;
}

}  // namespace htd_model
