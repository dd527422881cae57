#include <cmath>
#include <stdexcept>

#include "htd_model.h"

namespace htd_model {

// RANDOM NUMBERS

namespace {

uint64_t splitmix64(uint64_t& x) {
  x += 0x9E3779B97F4A7C15ull;
  uint64_t z = x;
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

}  // namespace

Rng::Rng(uint64_t seed) {
  uint64_t x = seed;
  for (auto& word : state_) {
    word = splitmix64(x);
  }
}

uint64_t Rng::next_u64() {
  const uint64_t result = rotl(state_[1] * 5, 7) * 9;
  const uint64_t t = state_[1] << 17;
  state_[2] ^= state_[0];
  state_[3] ^= state_[1];
  state_[1] ^= state_[2];
  state_[0] ^= state_[3];
  state_[2] ^= t;
  state_[3] = rotl(state_[3], 45);
  return result;
}

double Rng::uniform() {
  // 53 random bits, offset by half a unit so 0 and 1 never occur
  return (static_cast<double>(next_u64() >> 11) + 0.5) * (1.0 / 9007199254740992.0);
}

double Rng::normal() {
  if (have_spare_) {
    have_spare_ = false;
    return spare_;
  }
  const double radius = std::sqrt(-2.0 * std::log(uniform()));
  const double angle = 6.283185307179586 * uniform();
  spare_ = radius * std::sin(angle);
  have_spare_ = true;
  return radius * std::cos(angle);
}

int Rng::bit() { return static_cast<int>(next_u64() >> 63); }

// AWGN CHANNEL

double code_rate(int k) { return static_cast<double>(k) / (3.0 * k + 12.0); }

double awgn_sigma(double ebn0_db, int k) {
  const double ebn0 = std::pow(10.0, ebn0_db / 10.0);
  return std::sqrt(1.0 / (2.0 * code_rate(k) * ebn0));
}

namespace {

template <typename Map>
FloatChannelBlock map_codeword(const TurboCodeword& word, Map map) {
  FloatChannelBlock block;
  const size_t k = word.sys.size();
  block.sys.resize(k);
  block.par1.resize(k);
  block.par2.resize(k);
  for (size_t i = 0; i < k; ++i) block.sys[i] = map(word.sys[i]);
  for (size_t i = 0; i < k; ++i) block.par1[i] = map(word.par1[i]);
  for (size_t i = 0; i < k; ++i) block.par2[i] = map(word.par2[i]);
  for (int i = 0; i < 12; ++i) block.tail[i] = map(word.tail[i]);
  return block;
}

}  // namespace

FloatChannelBlock bpsk_awgn(const TurboCodeword& word, double ebn0_db, Rng& rng) {
  const double sigma = awgn_sigma(ebn0_db, static_cast<int>(word.sys.size()));
  const double gain = 2.0 / (sigma * sigma);
  return map_codeword(word, [&](uint8_t bit) {
    const double symbol = bit ? -1.0 : 1.0;
    return gain * (symbol + sigma * rng.normal());
  });
}

FloatChannelBlock noiseless_llrs(const TurboCodeword& word, double amplitude) {
  return map_codeword(word, [&](uint8_t bit) { return bit ? -amplitude : amplitude; });
}

// QUANTIZER

int quantize_llr(double llr, double scale, int llr_width) {
  const double limit = (1 << (llr_width - 1)) - 1;
  double value = std::round(llr * scale);
  if (value > limit) value = limit;
  if (value < -limit) value = -limit;
  return static_cast<int>(value);
}

ChannelBlock quantize(const FloatChannelBlock& block, double scale, int llr_width) {
  ChannelBlock out;
  auto convert = [&](const std::vector<double>& in, std::vector<int>& result) {
    result.resize(in.size());
    for (size_t i = 0; i < in.size(); ++i) result[i] = quantize_llr(in[i], scale, llr_width);
  };
  convert(block.sys, out.sys);
  convert(block.par1, out.par1);
  convert(block.par2, out.par2);
  for (int i = 0; i < 12; ++i) out.tail[i] = quantize_llr(block.tail[i], scale, llr_width);
  return out;
}

double default_llr_scale(int llr_width) {
  // Near FER 1e-2 the mean channel LLR is about 1.6, which lands at 6 of 31 at 6 bits
  return 4.0 * std::ldexp(1.0, llr_width - 6);
}

ChannelBlock saturated_block(const TurboCodeword& word, int llr_width) {
  const double limit = (1 << (llr_width - 1)) - 1;
  return quantize(noiseless_llrs(word, limit), 1.0, llr_width);
}

}  // namespace htd_model
