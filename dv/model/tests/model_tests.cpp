#include <algorithm>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <exception>
#include <set>
#include <string>

#include "casegen/bound_case.h"
#include "htd_model.h"
#include "reference_decoder.h"

using namespace htd_model;
using htd_model_tests::reference_decode;
using htd_model_tests::ReferenceResult;

namespace {

int passed = 0;
int failed = 0;

void check(bool condition, const std::string& name) {
  if (condition) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s\n", name.c_str());
  }
}

bool near(double a, double b) { return std::fabs(a - b) < 1e-9; }

std::string label(const Config& config, int k) {
  return "S" + std::to_string(config.num_siso) + " W" + std::to_string(config.window_len) + " w" +
         std::to_string(config.llr_width) + " K" + std::to_string(k);
}

Job make_job(int k, uint64_t seed) {
  Job job;
  job.k = k;
  if (k == 40) {
    job.f1 = 3;
    job.f2 = 10;
  } else if (k == 1024) {
    job.f1 = 31;
    job.f2 = 64;
  } else if (k == 6144) {
    job.f1 = 263;
    job.f2 = 480;
  } else {
    find_qpp_pair(k, seed, job.f1, job.f2);
  }
  return job;
}

// CHAPTER EXAMPLES

// Random inputs of one half: channel values within +-chan_range, a priori values within
// +-apri_range, drawn in the order sys, apri, par per position and then the six tail values.
struct HalfInputs {
  std::vector<int> sys, apri, par, tail;

  HalfInputs(Rng& rng, int k, int chan_range, int apri_range)
      : sys(k), apri(k), par(k), tail(6) {
    auto draw = [&](int range) { return static_cast<int>(rng.next_u64() % (2 * range + 1)) - range; };
    for (int j = 0; j < k; ++j) {
      sys[j] = draw(chan_range);
      apri[j] = draw(apri_range);
      par[j] = draw(chan_range);
    }
    for (auto& value : tail) value = draw(chan_range);
  }

  HalfRequest request(int k, int lanes) const {
    HalfRequest result;
    result.k = k;
    result.p = lanes;
    result.sys = sys.data();
    result.apri = apri.data();
    result.par = par.data();
    result.tail = tail.data();
    return result;
  }
};

void test_chapter_examples() {
  // Single parity check, section 3.3.4: the state is the running parity
  Trellis parity_check;
  parity_check.num_states = 2;
  parity_check.num_outputs = 1;
  parity_check.next = {0, 1, 1, 0};
  parity_check.output = {0, 1, 0, 1};
  const std::vector<double> spc = maxlog_siso(parity_check, {0.4, -1.1, 0.1, 0.3}, {}, 0, 0);
  const double spc_expected[4] = {0.3, -1.0, -0.2, 0.2};
  for (int i = 0; i < 4; ++i) {
    check(near(spc[i], spc_expected[i]), "parity check Lambda " + std::to_string(i));
  }

  // Two-state RSC, section 3.4.2, G0 = 1, GFB = 3: state d, a = u ^ d, outputs (u, a)
  Trellis two_state;
  two_state.num_states = 2;
  two_state.num_outputs = 2;
  two_state.next = {0, 1, 1, 0};
  two_state.output = {0b00, 0b11, 0b10, 0b01};
  const double systematic[4] = {-0.8, -1.0, 1.8, -1.6};
  const double parity[4] = {-0.1, 0.5, -1.1, 1.6};
  std::vector<double> llr;
  for (int i = 0; i < 4; ++i) {
    llr.push_back(systematic[i]);
    llr.push_back(parity[i]);
  }
  const std::vector<double> lambda = maxlog_siso(two_state, llr, {}, 0, 0);
  const double expected[4] = {0.1, -0.1, 0.4, -1.3};
  const double extrinsic[4] = {0.9, 0.9, -1.4, 0.3};
  for (int i = 0; i < 4; ++i) {
    check(near(lambda[i], expected[i]), "two-state Lambda " + std::to_string(i));
    check(near(lambda[i] - systematic[i], extrinsic[i]), "two-state extrinsic " + std::to_string(i));
  }

  // The two-state encoder of the example gives the chapter's codeword
  const int info[4] = {0, 1, 0, 1};
  const int coded_parity[4] = {0, 1, 1, 0};
  int state = 0;
  bool match = true;
  for (int i = 0; i < 4; ++i) {
    const uint32_t out = two_state.output[state * 2 + info[i]];
    match = match && static_cast<int>(out & 1) == info[i] && static_cast<int>(out >> 1) == coded_parity[i];
    state = two_state.next[state * 2 + info[i]];
  }
  check(match && state == 0, "two-state codeword");
}

// ENCODER

void test_encoder() {
  // Fig. 3.3 rows: state, input, next state, out1 out2
  const int table[16][4] = {
      {0b000, 0, 0b000, 0b00}, {0b000, 1, 0b100, 0b11}, {0b001, 0, 0b100, 0b00}, {0b001, 1, 0b000, 0b11},
      {0b010, 0, 0b101, 0b01}, {0b010, 1, 0b001, 0b10}, {0b011, 0, 0b001, 0b01}, {0b011, 1, 0b101, 0b10},
      {0b100, 0, 0b010, 0b01}, {0b100, 1, 0b110, 0b10}, {0b101, 0, 0b110, 0b01}, {0b101, 1, 0b010, 0b10},
      {0b110, 0, 0b111, 0b00}, {0b110, 1, 0b011, 0b11}, {0b111, 0, 0b011, 0b00}, {0b111, 1, 0b111, 0b11},
  };
  const Trellis trellis = lte_trellis();
  for (const auto& row : table) {
    const int state = row[0], input = row[1];
    const std::string name = "Fig. 3.3 row s" + std::to_string(state) + " u" + std::to_string(input);
    check(lte_next_state(state, input) == row[2], name + " next");
    check(lte_parity(state, input) == (row[3] & 1), name + " parity");
    check(input == (row[3] >> 1), name + " systematic");
    check(trellis.next[state * 2 + input] == row[2] &&
              trellis.output[state * 2 + input] == static_cast<uint32_t>(input | ((row[3] & 1) << 1)),
          name + " trellis");
  }

  // Tail returns to state 0 from every state
  for (int start = 0; start < 8; ++start) {
    int state = start;
    for (int step = 0; step < 3; ++step) state = lte_next_state(state, lte_tail_input(state));
    check(state == 0, "tail from state " + std::to_string(start));
  }

  // Turbo encoder against step-by-step encoding
  Rng rng(11);
  const Job job = make_job(40, 0);
  std::vector<uint8_t> bits(40);
  for (auto& bit : bits) bit = static_cast<uint8_t>(rng.bit());
  const TurboCodeword word = turbo_encode(bits, job.f1, job.f2);
  bool natural = true, interleaved = true;
  int state1 = 0, state2 = 0;
  for (int i = 0; i < 40; ++i) {
    natural = natural && word.par1[i] == lte_parity(state1, bits[i]);
    state1 = lte_next_state(state1, bits[i]);
    const int input = bits[qpp(40, job.f1, job.f2, i)];
    interleaved = interleaved && word.par2[i] == lte_parity(state2, input);
    state2 = lte_next_state(state2, input);
  }
  bool tails = true;
  for (int step = 0; step < 3; ++step) {
    const int u1 = lte_tail_input(state1), u2 = lte_tail_input(state2);
    tails = tails && word.tail[2 * step] == u1 && word.tail[2 * step + 1] == lte_parity(state1, u1);
    tails = tails && word.tail[6 + 2 * step] == u2 && word.tail[7 + 2 * step] == lte_parity(state2, u2);
    state1 = lte_next_state(state1, u1);
    state2 = lte_next_state(state2, u2);
  }
  check(natural, "turbo encoder parity 1");
  check(interleaved, "turbo encoder parity 2");
  check(tails && state1 == 0 && state2 == 0, "turbo encoder tails");
}

// INTERLEAVER AND PARALLELISM

void test_interleaver() {
  check(qpp_is_permutation(40, 3, 10), "QPP K=40 (3,10)");
  check(qpp_is_permutation(1024, 31, 64), "QPP K=1024 (31,64)");
  check(qpp_is_permutation(6144, 263, 480), "QPP K=6144 (263,480)");
  check(qpp(6144, 263, 480, 6143) == static_cast<int>((263LL * 6143 + 480LL * 6143 * 6143) % 6144),
        "QPP 64-bit arithmetic");
  check(!qpp_is_permutation(40, 3, 2), "QPP K=40 (3,2) is not a permutation");
  check(is_legal_qpp(40, 3, 10) && !is_legal_qpp(40, 4, 10) && !is_legal_qpp(40, 3, 11) &&
            !is_legal_qpp(40, 41, 10) && !is_legal_qpp(40, 3, 40),
        "QPP legality");

  const std::vector<int> ks = legal_k_values();
  check(ks.size() == 188 && ks.front() == 40 && ks.back() == 6144, "188 legal K");
  check(is_legal_k(512) && is_legal_k(528) && !is_legal_k(520) && is_legal_k(1056) &&
            !is_legal_k(1040) && is_legal_k(2112) && !is_legal_k(2080) && !is_legal_k(6208) &&
            !is_legal_k(32),
        "legal K boundaries");

  for (int k : ks) {
    int f1 = 0, f2 = 0;
    find_qpp_pair(k, 1, f1, f2);
    check(is_legal_qpp(k, f1, f2) && qpp_is_permutation(k, f1, f2), "QPP pair K=" + std::to_string(k));

    // Address generation claims: lanes hit distinct banks, recurrences hold
    const int lanes = select_p(k, 16);
    const int seg_len = k / lanes;
    bool distinct = true;
    for (int x = 0; x < seg_len && distinct; ++x) {
      unsigned banks = 0;
      for (int lane = 0; lane < lanes; ++lane) {
        const int target = qpp(k, f1, f2, lane * seg_len + x);
        const int bank = target / seg_len;
        const int q = qpp(k, f1, f2, x) / seg_len;
        const long long c = static_cast<long long>(lane) *
                            (f1 + static_cast<long long>(f2) * lane * seg_len + 2LL * f2 * x) % lanes;
        distinct = distinct && !(banks & (1u << bank)) && bank == (q + c) % lanes &&
                   target % seg_len == qpp(k, f1, f2, x) % seg_len && (target & 1) == (x & 1);
        banks |= 1u << bank;
      }
    }
    check(distinct, "QPP lanes on distinct banks K=" + std::to_string(k));

    long long pi_even = 0, d_even = (2LL * f1 + 4LL * f2) % k;
    long long pi_odd = (f1 + f2) % k, d_odd = (2LL * f1 + 8LL * f2) % k;
    bool recurrence = true;
    for (int x = 0; x + 1 < k; x += 2) {
      recurrence = recurrence && pi_even == qpp(k, f1, f2, x) && pi_odd == qpp(k, f1, f2, x + 1);
      pi_even = (pi_even + d_even) % k;
      pi_odd = (pi_odd + d_odd) % k;
      d_even = (d_even + 8LL * f2) % k;
      d_odd = (d_odd + 8LL * f2) % k;
    }
    check(recurrence, "QPP recurrence K=" + std::to_string(k));
  }

  for (int siso : {4, 8, 16}) {
    bool all_good = true;
    for (int k : ks) {
      const int p = select_p(k, siso);
      const int m = k / p;
      const bool power = p >= 1 && (p & (p - 1)) == 0 && p <= siso;
      const bool shape = k % p == 0 && m % 2 == 0 && (p == 1 || m >= 32) && m <= 6144 / siso;
      const int larger = 2 * p;
      const bool maximal = larger > siso || k % larger != 0 || (k / larger) % 2 != 0 || k / larger < 32;
      if (!(power && shape && maximal)) {
        all_good = false;
        std::printf("  select_p S=%d K=%d gives P=%d\n", siso, k, p);
      }
    }
    check(all_good, "P selection S=" + std::to_string(siso));
    check(select_p(40, siso) == 1 && select_p(48, siso) == 1, "K=40, 48 run with P=1 S=" + std::to_string(siso));
  }
  check(select_p(6144, 16) == 16 && select_p(64, 16) == 2 && select_p(1024, 16) == 16 && select_p(1008, 16) == 8,
        "P selection examples");
}

// CRC

void test_crc() {
  Rng rng(5);
  for (uint32_t poly : {CRC24A_POLY, CRC24B_POLY}) {
    for (int k : {40, 1024, 6144}) {
      std::vector<uint8_t> bits = random_block_with_crc(k, poly, rng);
      check(crc_ok(bits, poly), "CRC block passes K=" + std::to_string(k));
      bool single_errors_caught = true;
      for (int i = 0; i < k; i += 7) {
        bits[i] ^= 1;
        single_errors_caught = single_errors_caught && !crc_ok(bits, poly);
        bits[i] ^= 1;
      }
      check(single_errors_caught, "CRC single errors K=" + std::to_string(k));

      // Shift-register form: d(x) x^24 mod g
      uint32_t shift = 0;
      for (int i = 0; i < k - 24; ++i) {
        const uint32_t feedback = ((shift >> 23) & 1u) ^ bits[i];
        shift = (shift << 1) & 0xFFFFFFu;
        if (feedback) shift ^= poly;
      }
      uint32_t appended = 0;
      for (int i = 0; i < 24; ++i) appended = (appended << 1) | bits[k - 24 + i];
      check(shift == appended, "CRC against shift register K=" + std::to_string(k));

      // Segment remainders combine with powers of x^M
      const int lanes = select_p(k, 16);
      const int seg_len = k / lanes;
      std::vector<uint8_t> noisy(k);
      for (auto& bit : noisy) bit = static_cast<uint8_t>(rng.bit());
      uint32_t combined = 0;
      for (int lane = 0; lane < lanes; ++lane) {
        const uint32_t segment = crc_remainder(noisy.data() + lane * seg_len, seg_len, poly);
        combined ^= crc_mul_mod(segment, crc_xpow_mod(static_cast<uint64_t>(seg_len) * (lanes - 1 - lane), poly), poly);
      }
      check(combined == crc_remainder(noisy, poly), "CRC segment combination K=" + std::to_string(k));
    }
  }
  std::vector<uint8_t> power(61, 0);
  power[0] = 1;
  check(crc_xpow_mod(60, CRC24A_POLY) == crc_remainder(power, CRC24A_POLY), "x^60 mod g");
}

// CHANNEL

void test_channel() {
  Rng first(99), second(99);
  bool same = true;
  for (int i = 0; i < 100; ++i) same = same && first.next_u64() == second.next_u64();
  check(same, "RNG repeats for a seed");

  Rng rng(3);
  double sum = 0.0, square = 0.0;
  const int count = 200000;
  for (int i = 0; i < count; ++i) {
    const double value = rng.normal();
    sum += value;
    square += value * value;
  }
  const double mean = sum / count;
  const double variance = square / count - mean * mean;
  check(std::fabs(mean) < 0.01 && std::fabs(variance - 1.0) < 0.02, "normal deviates");

  check(quantize_llr(2.49, 2.0, 6) == 5 && quantize_llr(2.25, 2.0, 6) == 5 && quantize_llr(-2.25, 2.0, 6) == -5 &&
            quantize_llr(100.0, 1.0, 6) == 31 && quantize_llr(-100.0, 1.0, 6) == -31 &&
            quantize_llr(-100.0, 1.0, 5) == -15 && quantize_llr(1000.0, 1.0, 8) == 127,
        "quantizer rounding and saturation");
  check(std::fabs(code_rate(6144) - 6144.0 / 18444.0) < 1e-12, "code rate counts the tail");
  const double sigma = awgn_sigma(0.0, 40);
  check(std::fabs(sigma * sigma - 1.0 / (2.0 * 40.0 / 132.0)) < 1e-12, "noise variance");
}

// FIXED POINT AGAINST THE FLOAT SISO

void test_fixed_against_float_siso() {
  Rng rng(21);
  const Trellis trellis = lte_trellis();
  for (int k : {40, 64, 200}) {
    Config config;
    config.num_siso = 1;
    config.window_len = k;
    config.llr_width = 6;
    const HalfInputs inputs(rng, k, 6, 6);
    const std::vector<int>& sys = inputs.sys;
    const std::vector<int>& apri = inputs.apri;
    const std::vector<int>& par = inputs.par;
    const std::vector<int>& tail = inputs.tail;

    HalfRequest request = inputs.request(k, 1);
    request.half = 1;
    request.scale_off = true;
    NiiState state;
    const HalfOutput fixed = decode_half(config, request, state);

    std::vector<double> llr, apriori;
    for (int j = 0; j < k; ++j) {
      llr.push_back(sys[j]);
      llr.push_back(par[j]);
      apriori.push_back(apri[j]);
    }
    for (int step = 0; step < 3; ++step) {
      llr.push_back(tail[2 * step]);
      llr.push_back(tail[2 * step + 1]);
      apriori.push_back(0.0);
    }
    const std::vector<double> lambda = maxlog_siso(trellis, llr, apriori, 0, 0);
    bool equal = true;
    for (int j = 0; j < k; ++j) {
      equal = equal && fixed.lambda[j] == static_cast<int>(lambda[j]) &&
              fixed.ext[j] == fixed.lambda[j] - (sys[j] + apri[j]);
    }
    check(equal, "fixed full-block SISO equals float SISO K=" + std::to_string(k));
    check(fixed.modulo_violations == 0 && fixed.range_violations == 0, "no violations, float comparison");
  }
}

// FIXED POINT AGAINST THE PLAIN REFERENCE

bool same_as_reference(const Config& config, const Job& job, const ChannelBlock& block) {
  const DecodeResult result = decode_fixed(config, job, block, true);
  const ReferenceResult reference = reference_decode(config, job, block);
  if (result.trace.size() != reference.halves.size() || result.stop_reason != reference.stop_reason) {
    return false;
  }
  for (size_t h = 0; h < result.trace.size(); ++h) {
    if (result.trace[h].ext != reference.halves[h].ext || result.trace[h].hard != reference.halves[h].hard) {
      return false;
    }
  }
  return result.modulo_violations == 0 && result.range_violations == 0;
}

void test_against_reference() {
  Rng rng(31);
  struct Case {
    int siso, window, width, k;
    double ebn0;
    int acquisition_len;  // zero for none
  };
  const Case cases[] = {
      {16, 32, 6, 40, 0.5, 8},   {16, 32, 6, 64, 0.5, 8},   {16, 32, 6, 1008, 0.5, 8}, {16, 16, 5, 1056, 0.3, 8},
      {8, 64, 7, 2112, 0.4, 8},  {4, 16, 8, 6144, 0.3, 8},  {16, 64, 6, 6144, 0.2, 8}, {16, 64, 6, 152, 1.0, 8},
      {16, 32, 6, 1008, 1.5, 8}, {4, 64, 5, 96, 0.0, 8},    {8, 16, 6, 528, 0.5, 8},   {16, 32, 6, 1024, 0.5, 16},
      {8, 32, 7, 2112, 0.4, 2},  {4, 64, 8, 264, 0.4, 62},  {16, 32, 6, 1008, 0.5, 0}, {8, 16, 6, 528, 0.5, 0},
  };
  for (const Case& c : cases) {
    Config config;
    config.num_siso = c.siso;
    config.window_len = c.window;
    config.llr_width = c.width;
    config.options.acquisition = c.acquisition_len > 0;
    if (c.acquisition_len > 0) config.options.acquisition_len = c.acquisition_len;
    Job job = make_job(c.k, 7);
    job.stop_crc = false;
    job.stop_agree = false;
    job.iter_m1 = 3;
    job.scale_off = (c.k % 3) == 0;
    const std::vector<uint8_t> bits = random_block_with_crc(c.k, job.crc_poly, rng);
    const TurboCodeword word = turbo_encode(bits, job.f1, job.f2);
    const ChannelBlock block = quantize(bpsk_awgn(word, c.ebn0, rng), default_llr_scale(c.width), c.width);
    check(same_as_reference(config, job, block),
          "fixed model equals plain reference " + label(config, c.k) + " A" + std::to_string(c.acquisition_len));
  }

  // Full-range random LLRs and early stops
  for (int width = 5; width <= 8; ++width) {
    Config config;
    config.llr_width = width;
    config.window_len = 16;
    Job job = make_job(512, 3);
    job.iter_m1 = 2;
    ChannelBlock block;
    const int range = 1 << width;
    auto draw = [&]() { return static_cast<int>(rng.next_u64() % range) - range / 2; };
    for (int i = 0; i < job.k; ++i) {
      block.sys.push_back(draw());
      block.par1.push_back(draw());
      block.par2.push_back(draw());
    }
    for (auto& value : block.tail) value = draw();
    check(same_as_reference(config, job, block), "random full-range LLRs equal plain reference w" + std::to_string(width));
  }
}

// ACQUISITION

// Windows of one job in radix-4 steps, and the windows that read each stored vector
struct WindowLayout {
  int lanes, seg_len, window_steps, lane_steps, windows, acquire_steps;

  WindowLayout(const Config& config, int k)
      : lanes(select_p(k, config.num_siso)),
        seg_len(k / lanes),
        window_steps(config.window_len / 2),
        lane_steps(seg_len / 2),
        windows((seg_len + config.window_len - 1) / config.window_len),
        acquire_steps(config.options.acquisition_len / 2) {}

  int size(int w) const { return std::min(window_steps, lane_steps - w * window_steps); }
  int index(int lane, int w) const { return lane * windows + w; }
  int window_of(int j) const { return index(j / seg_len, (j % seg_len) / (2 * window_steps)); }
  bool short_last() const { return windows > 1 && size(windows - 1) <= acquire_steps; }

  // BA(lane, w) is read by the window before it, B0(lane) by the window before a short last window
  std::set<int> readers_of_acquire(int lane, int w) const {
    if (size(w) <= acquire_steps) return {};
    if (w > 0) return {index(lane, w - 1)};
    if (lane > 0) return {index(lane - 1, windows - 1)};
    return {};
  }
  std::set<int> readers_of_lane_start(int lane) const {
    if (lane == 0 || !short_last()) return {};
    return {index(lane - 1, windows - 2)};
  }
  std::set<int> readers_of_tail() const {
    std::set<int> readers = {index(lanes - 1, windows - 1)};
    if (short_last()) readers.insert(index(lanes - 1, windows - 2));
    return readers;
  }
};

std::set<int> changed_windows(const WindowLayout& layout, const std::vector<int>& before,
                              const std::vector<int>& after) {
  std::set<int> changed;
  for (size_t j = 0; j < before.size(); ++j) {
    if (before[j] != after[j]) changed.insert(layout.window_of(static_cast<int>(j)));
  }
  return changed;
}

std::string window_list(const std::set<int>& windows) {
  std::string text = "{";
  for (int w : windows) text += (text.size() > 1 ? " " : "") + std::to_string(w);
  return text + "}";
}

struct LayoutCase {
  int siso, window, k;
};

// One-step last windows (M mod W = 2), P = 1, one window per lane, and a last window one step
// longer than the acquisition
const LayoutCase kLayoutCases[] = {
    {16, 32, 544}, {4, 16, 136}, {8, 64, 528}, {16, 16, 40}, {16, 32, 40},  {16, 64, 40},
    {16, 16, 48},  {16, 32, 48}, {16, 64, 48}, {16, 64, 1024}, {4, 16, 168},
};

Config layout_config(const LayoutCase& c) {
  Config config;
  config.num_siso = c.siso;
  config.window_len = c.window;
  return config;
}

// Windows whose soft outputs change when a stored vector is replaced by any of the eight
// vectors with one state at zero and the others at 3*DELTA
std::set<int> readers_found(const Config& config, const HalfRequest& request, const NiiState& stored,
                            const std::vector<int>& baseline, bool lane_start, size_t at) {
  const WindowLayout layout(config, request.k);
  std::set<int> found;
  for (int chosen = 0; chosen < 8; ++chosen) {
    NiiState changed = stored;
    int64_t* vector = lane_start ? &changed.lane_beta[at] : &changed.acquire_beta[at];
    for (int s = 0; s < 8; ++s) vector[s] = s == chosen ? 0 : 3 * numerics(config).delta;
    for (int w : changed_windows(layout, baseline, decode_half(config, request, changed).lambda)) found.insert(w);
  }
  return found;
}

void test_acquisition_layouts() {
  Rng rng(111);
  for (const LayoutCase& c : kLayoutCases) {
    const Config config = layout_config(c);
    const WindowLayout layout(config, c.k);
    const std::string name = label(config, c.k);

    // Decoding against the reference and the noiseless one-iteration stop
    Job job = make_job(c.k, 12);
    job.stop_crc = false;
    job.stop_agree = false;
    job.iter_m1 = 3;
    const std::vector<uint8_t> bits = random_block_with_crc(c.k, job.crc_poly, rng);
    const TurboCodeword word = turbo_encode(bits, job.f1, job.f2);
    const ChannelBlock noisy = quantize(bpsk_awgn(word, 0.5, rng), default_llr_scale(6), 6);
    check(same_as_reference(config, job, noisy), "acquisition layout equals plain reference " + name);
    job.stop_crc = true;
    job.stop_agree = true;
    const DecodeResult clean = decode_fixed(config, job, saturated_block(word, 6), false);
    check(clean.hard == bits && clean.halves == 1 && clean.stop_reason == STOP_CRC,
          "acquisition layout decodes noiseless input in one half " + name);

    // Half 2 from the vectors stored by half 0, then with one vector or input replaced
    const HalfInputs inputs(rng, c.k, 8, 12);
    HalfRequest request = inputs.request(c.k, layout.lanes);
    NiiState stored;
    decode_half(config, request, stored);
    request.half = 2;
    NiiState copy = stored;
    const std::vector<int> baseline = decode_half(config, request, copy).lambda;

    bool reads = true;
    for (int lane = 0; lane < layout.lanes; ++lane) {
      for (int w = 0; w < layout.windows; ++w) {
        const size_t at = static_cast<size_t>(layout.index(lane, w)) * 8;
        const std::set<int> windows = readers_found(config, request, stored, baseline, false, at);
        if (windows != layout.readers_of_acquire(lane, w)) {
          reads = false;
          std::printf("  %s BA(%d, %d) changes windows %s\n", name.c_str(), lane, w, window_list(windows).c_str());
        }
      }
      const std::set<int> windows =
          readers_found(config, request, stored, baseline, true, static_cast<size_t>(lane) * 8);
      if (windows != layout.readers_of_lane_start(lane)) {
        reads = false;
        std::printf("  %s B0(%d) changes windows %s\n", name.c_str(), lane, window_list(windows).c_str());
      }
    }
    check(reads, "every stored vector is read by exactly the window its acquisition needs " + name);

    // The tail metrics also start the acquisition over a short last window of lane P-1
    HalfInputs other_tail = inputs;
    for (int& value : other_tail.tail) value = value > 0 ? -31 : 31;
    HalfRequest tail_request = other_tail.request(c.k, layout.lanes);
    tail_request.half = 2;
    copy = stored;
    const std::set<int> tail_windows =
        changed_windows(layout, baseline, decode_half(config, tail_request, copy).lambda);
    check(tail_windows == layout.readers_of_tail(),
          "tail metrics change windows " + window_list(tail_windows) + " " + name);

    // Lane p's last window acquires over the first ACQ_LEN steps of lane p+1 and nothing beyond
    bool contained = true;
    const int acquisition = config.options.acquisition_len;
    for (int lane = 1; lane < layout.lanes; ++lane) {
      for (int offset : {0, acquisition - 1, acquisition, acquisition + 1, layout.seg_len - 1}) {
        HalfInputs moved = inputs;
        const int j = lane * layout.seg_len + offset;
        moved.sys[j] = moved.sys[j] > 0 ? -31 : 31;
        moved.par[j] = moved.par[j] > 0 ? -31 : 31;
        HalfRequest moved_request = moved.request(c.k, layout.lanes);
        moved_request.half = 2;
        copy = stored;
        std::set<int> outside;
        for (int w : changed_windows(layout, baseline, decode_half(config, moved_request, copy).lambda)) {
          if (w / layout.windows != lane) outside.insert(w);
        }
        const std::set<int> expected =
            offset < acquisition ? std::set<int>{layout.index(lane - 1, layout.windows - 1)} : std::set<int>{};
        if (outside != expected) {
          contained = false;
          std::printf("  %s input at lane %d offset %d changes windows %s of other lanes\n", name.c_str(), lane,
                      offset, window_list(outside).c_str());
        }
      }
    }
    check(contained, "acquisitions cross into the next lane only from its last window " + name);
  }
}

// Halves 0 and 1 behave as later halves whose stored vectors are all zero
void test_first_halves_from_zero() {
  Rng rng(121);
  for (const LayoutCase& c : kLayoutCases) {
    const Config config = layout_config(c);
    const WindowLayout layout(config, c.k);
    const HalfInputs inputs(rng, c.k, 31, 60);
    HalfRequest request = inputs.request(c.k, layout.lanes);
    request.half = 1;
    NiiState first;
    const HalfOutput fresh = decode_half(config, request, first);

    // Stale vectors of another job are never read
    NiiState stale = first;
    for (auto* store : {&stale.lane_end_alpha, &stale.lane_beta, &stale.acquire_beta}) {
      for (size_t i = 0; i < store->size(); ++i) (*store)[i] = static_cast<int64_t>(i % 7) * 40;
    }
    const HalfOutput again = decode_half(config, request, stale);

    NiiState zero = first;
    for (auto* store : {&zero.lane_end_alpha, &zero.lane_beta, &zero.acquire_beta}) {
      std::fill(store->begin(), store->end(), 0);
    }
    request.half = 3;
    const HalfOutput later = decode_half(config, request, zero);
    check(again.lambda == fresh.lambda && again.ext == fresh.ext,
          "half 1 ignores stored vectors " + label(config, c.k));
    check(later.lambda == fresh.lambda && later.ext == fresh.ext && later.hard == fresh.hard,
          "half 1 equals half 3 from all-zero stored vectors " + label(config, c.k));
  }
}

// DECODING BEHAVIOUR

void test_noiseless() {
  Rng rng(41);
  for (int k : {40, 48, 1024, 6144}) {
    for (int siso : {4, 16}) {
      Config config;
      config.num_siso = siso;
      Job job = make_job(k, 9);
      const std::vector<uint8_t> bits = random_block_with_crc(k, job.crc_poly, rng);
      const ChannelBlock block = saturated_block(turbo_encode(bits, job.f1, job.f2), config.llr_width);

      const DecodeResult crc_stop = decode_fixed(config, job, block, false);
      check(crc_stop.hard == bits && crc_stop.halves == 1 && crc_stop.stop_reason == STOP_CRC && crc_stop.crc_pass,
            "noiseless CRC stop after one half " + label(config, k));

      job.stop_crc = false;
      const DecodeResult agree_stop = decode_fixed(config, job, block, false);
      check(agree_stop.hard == bits && agree_stop.halves == 2 && agree_stop.stop_reason == STOP_AGREE &&
                agree_stop.crc_pass,
            "noiseless agreement stop after one iteration " + label(config, k));
    }
  }

  // All-zero LLRs decode to zeros through the tie rule
  for (int k : {40, 6144}) {
    Config config;
    Job job = make_job(k, 2);
    ChannelBlock block;
    block.sys.assign(k, 0);
    block.par1.assign(k, 0);
    block.par2.assign(k, 0);
    const DecodeResult stopped = decode_fixed(config, job, block, false);
    check(stopped.hard == std::vector<uint8_t>(k, 0) && stopped.halves == 1 && stopped.stop_reason == STOP_CRC,
          "zero LLRs decode to zeros K=" + std::to_string(k));
    job.stop_crc = false;
    job.stop_agree = false;
    job.iter_m1 = 7;
    const DecodeResult limited = decode_fixed(config, job, block, false);
    check(limited.hard == std::vector<uint8_t>(k, 0) && limited.halves == 16 &&
              limited.stop_reason == STOP_LIMIT && limited.crc_pass,
          "zero LLRs to the half limit K=" + std::to_string(k));
  }

  // Saturated all-zero codeword, six iterations
  for (int width = 5; width <= 8; ++width) {
    for (int window : {16, 32, 64}) {
      Config config;
      config.window_len = window;
      config.llr_width = width;
      Job job = make_job(6144, 1);
      job.stop_crc = false;
      job.stop_agree = false;
      job.iter_m1 = 5;
      const std::vector<uint8_t> zeros(job.k, 0);
      const ChannelBlock block = saturated_block(turbo_encode(zeros, job.f1, job.f2), width);
      const DecodeResult result = decode_fixed(config, job, block, false);
      check(result.hard == zeros && result.halves == 12 && result.modulo_violations == 0 &&
                result.range_violations == 0,
            "saturated zero block, no modulo violations " + label(config, job.k));
    }
  }

  // Stop on the limit reports CRC of the last (odd) half
  {
    Config config;
    Job job = make_job(1024, 4);
    job.stop_crc = false;
    job.stop_agree = false;
    job.iter_m1 = 0;
    const std::vector<uint8_t> bits = random_block_with_crc(job.k, job.crc_poly, rng);
    const ChannelBlock block = saturated_block(turbo_encode(bits, job.f1, job.f2), config.llr_width);
    const DecodeResult result = decode_fixed(config, job, block, true);
    check(result.halves == 2 && result.stop_reason == STOP_LIMIT && result.crc_pass && result.trace.size() == 2 &&
              result.hard == result.trace[1].hard,
          "limit stop after one iteration");
  }
}

void test_violations_on_noise() {
  Rng rng(51);
  for (int width = 5; width <= 8; ++width) {
    for (int siso : {4, 8, 16}) {
      for (int window : {16, 32, 64}) {
        Config config;
        config.num_siso = siso;
        config.window_len = window;
        config.llr_width = width;
        long violations = 0, range = 0;
        for (int k : {40, 528, 6144}) {
          for (double ebn0 : {-1.0, 0.5, 3.0}) {
            Job job = make_job(k, 5);
            job.stop_crc = false;
            job.stop_agree = false;
            job.iter_m1 = 3;
            const std::vector<uint8_t> bits = random_block_with_crc(k, job.crc_poly, rng);
            const TurboCodeword word = turbo_encode(bits, job.f1, job.f2);
            // Strong scaling drives many LLRs into saturation
            for (double scale : {default_llr_scale(width), 4.0 * default_llr_scale(width)}) {
              const ChannelBlock block = quantize(bpsk_awgn(word, ebn0, rng), scale, width);
              const DecodeResult result = decode_fixed(config, job, block, false);
              violations += result.modulo_violations;
              range += result.range_violations;
            }
          }
        }
        check(violations == 0 && range == 0, "no modulo violations on noisy blocks " + label(config, 0));
      }
    }
  }
}

// INVARIANTS

void test_extrinsic_excludes_own_input() {
  Rng rng(61);
  Config config;
  config.window_len = 16;
  const int k = 256;
  const int lanes = select_p(k, config.num_siso);
  const HalfInputs inputs(rng, k, 31, 127);
  const std::vector<int>& sys = inputs.sys;
  const std::vector<int>& apri = inputs.apri;

  // Earlier halves fill the boundary state
  SisoArrayModel model(config);
  NiiState state;
  std::vector<int> ext(k);
  std::vector<uint8_t> hard(k);
  HalfRequest request = inputs.request(k, lanes);
  for (int half : {0, 2}) {
    request.half = half;
    model.run_half(request, state, ext.data(), hard.data());
  }
  request.half = 4;
  NiiState baseline_state = state;
  model.run_half(request, baseline_state, ext.data(), hard.data());
  const std::vector<int> baseline = ext;

  bool unchanged = true;
  int saturating_cases = 0;
  const int positions[] = {0, 1, 15, 16, 17, 31, 32, 100, 127, 128, 200, 254, 255};
  const int sys_values[] = {-31, -1, 0, 5, 31};
  const int apri_values[] = {-127, -64, -3, 0, 40, 127};
  for (int j : positions) {
    for (int s : sys_values) {
      for (int a : apri_values) {
        std::vector<int> sys_changed = sys, apri_changed = apri;
        sys_changed[j] = s;
        apri_changed[j] = a;
        if (std::abs(s + a) > numerics(config).apri_sum_max) ++saturating_cases;
        HalfRequest changed = request;
        changed.sys = sys_changed.data();
        changed.apri = apri_changed.data();
        NiiState copy = state;
        model.run_half(changed, copy, ext.data(), hard.data());
        if (ext[j] != baseline[j]) {
          unchanged = false;
          std::printf("  ext changed at j=%d sys=%d apri=%d: %d -> %d\n", j, s, a, baseline[j], ext[j]);
        }
      }
    }
  }
  check(unchanged && saturating_cases > 0, "extrinsic excludes own sys and a priori");
}

void test_homogeneity() {
  Rng rng(71);
  for (int siso : {1, 4, 16}) {
    for (int window : {16, 32}) {
      Config config;
      config.num_siso = siso;
      config.window_len = window;
      config.llr_width = 8;
      Job job = make_job(1024, 6);
      job.scale_off = true;
      job.stop_crc = false;
      job.stop_agree = false;
      job.iter_m1 = 1;
      ChannelBlock single;
      for (int i = 0; i < job.k; ++i) {
        single.sys.push_back(static_cast<int>(rng.next_u64() % 5) - 2);
        single.par1.push_back(static_cast<int>(rng.next_u64() % 5) - 2);
        single.par2.push_back(static_cast<int>(rng.next_u64() % 5) - 2);
      }
      for (auto& value : single.tail) value = static_cast<int>(rng.next_u64() % 5) - 2;
      ChannelBlock doubled = single;
      for (auto* plane : {&doubled.sys, &doubled.par1, &doubled.par2}) {
        for (auto& value : *plane) value *= 2;
      }
      for (auto& value : doubled.tail) value *= 2;

      const DecodeResult base = decode_fixed(config, job, single, true);
      const DecodeResult twice = decode_fixed(config, job, doubled, true);
      const Numerics n = numerics(config);
      bool homogeneous = base.trace.size() == twice.trace.size();
      bool unsaturated = true;
      for (size_t h = 0; h < base.trace.size() && homogeneous; ++h) {
        for (int i = 0; i < job.k; ++i) {
          const int e = twice.trace[h].ext[i];
          const int la = h == 0 ? 0 : twice.trace[h - 1].ext[i];
          unsaturated = unsaturated && std::abs(e) < n.ext_max && std::abs(doubled.sys[i] + la) < n.apri_sum_max;
          if (e != 2 * base.trace[h].ext[i] || twice.trace[h].hard[i] != base.trace[h].hard[i]) {
            homogeneous = false;
            std::printf("  half %zu position %d: ext %d, doubled %d\n", h, i, base.trace[h].ext[i], e);
            break;
          }
        }
      }
      check(unsaturated, "homogeneity case stays unsaturated S" + std::to_string(siso));
      check(homogeneous, "doubled input doubles every output S" + std::to_string(siso) + " W" + std::to_string(window));
    }
  }
}

void test_fixed_against_float_decoder() {
  // Agreement stop is left off because it may stop on a wrong codeword
  Rng rng(81);
  int fixed_errors = 0, float_errors = 0;
  long disagreeing_bits = 0;
  const int blocks = 16;
  for (int i = 0; i < blocks; ++i) {
    Config config;
    Job job = make_job(1024, 8);
    job.stop_agree = false;
    const std::vector<uint8_t> bits = random_block_with_crc(job.k, job.crc_poly, rng);
    const FloatChannelBlock channel = bpsk_awgn(turbo_encode(bits, job.f1, job.f2), 2.0, rng);
    const DecodeResult fixed = decode_fixed(config, job, quantize(channel, default_llr_scale(6), 6), false);
    const FloatDecodeResult floating = decode_float(job, channel);
    fixed_errors += fixed.hard != bits;
    float_errors += floating.hard != bits;
    for (int j = 0; j < job.k; ++j) disagreeing_bits += fixed.hard[j] != floating.hard[j];
  }
  check(fixed_errors == 0 && float_errors == 0 && disagreeing_bits == 0,
        "fixed and float decoders agree at 2 dB (" + std::to_string(blocks) + " blocks)");
}

// BOUNDARY LIMIT AND COMPARE BOUNDS

bool within_bounds(const BoundReport& bounds, const Config& config) {
  const Numerics n = numerics(config);
  return bounds.violations == 0 && bounds.forward <= 5 * n.delta && bounds.backward <= 5 * n.delta &&
         bounds.boundary <= 5 * n.delta && bounds.start <= n.impossible + 4 * n.delta;
}

std::string spreads(const BoundReport& bounds) {
  return "forward " + std::to_string(bounds.forward) + ", start " + std::to_string(bounds.start) +
         ", backward " + std::to_string(bounds.backward) + ", boundary " + std::to_string(bounds.boundary);
}

void test_boundary_limit() {
  // S=4, W=16, K=136 without acquisition: M=34, so every lane ends in a two-step window
  Rng rng(91);
  Config config;
  config.num_siso = 4;
  config.window_len = 16;
  config.options.acquisition = false;
  const Numerics n = numerics(config);
  const int k = 136, lanes = 4, windows = 3;
  const HalfInputs inputs(rng, k, 31, 127);
  std::vector<int> ext(k);
  std::vector<uint8_t> hard(k);
  HalfRequest request = inputs.request(k, lanes);

  SisoArrayModel model(config);
  NiiState state;
  model.run_half(request, state, ext.data(), hard.data());
  check(within_bounds(model.bounds(), config) && model.bounds().boundary > 0,
        "half 0 within the compare bounds without acquisition (" + spreads(model.bounds()) + ")");
  bool normalized = true;
  for (size_t v = 0; v < state.window_beta.size(); v += 8) {
    const auto first = state.window_beta.begin() + static_cast<long>(v);
    normalized = normalized && *std::min_element(first, first + 8) == 0 &&
                 *std::max_element(first, first + 8) <= 3 * n.delta;
  }
  check(normalized, "stored boundary vectors have minimum 0 and lie within 3*DELTA");

  // A stored vector of spread 5*DELTA at the first window of lane 2, which the bounds do
  // not allow, drives the two-step window of lane 1 past the limit a half later.
  NiiState injected = state;
  const size_t lane2 = static_cast<size_t>(2 * windows) * 8;
  for (int s = 0; s < 8; ++s) injected.window_beta[lane2 + s] = (s == 5) ? 0 : 5 * n.delta;
  request.half = 2;
  NiiState limited = injected, unlimited = injected;
  model.clear_counts();
  model.run_half(request, limited, ext.data(), hard.data());
  const BoundReport with_limit = model.bounds();
  model.clear_counts();
  model.set_boundary_limit(false);
  model.run_half(request, unlimited, ext.data(), hard.data());
  model.set_boundary_limit(true);
  const BoundReport without_limit = model.bounds();

  const size_t lane1_last = static_cast<size_t>(1 * windows + windows - 1) * 8;
  const int64_t* raw = &unlimited.window_beta[lane1_last];
  const int64_t low = *std::min_element(raw, raw + 8);
  const int64_t high = *std::max_element(raw, raw + 8);
  bool limit_rule = true;
  for (int s = 0; s < 8; ++s) {
    limit_rule = limit_rule && limited.window_beta[lane1_last + s] == std::min<int64_t>(raw[s] - low, 3 * n.delta);
  }
  check(high - low > 3 * n.delta, "injected vector drives the two-step window above 3*DELTA (" +
                                      std::to_string(high - low) + ")");
  check(limit_rule, "two-step window vector stored as min(b - min, 3*DELTA)");
  check(with_limit.boundary == high - low, "pre-limit spread tracked (" + std::to_string(with_limit.boundary) + ")");
  check(with_limit.violations > 0 && with_limit.backward > 5 * n.delta,
        "compare fed by a 5*DELTA vector reported as a violation (" + spreads(with_limit) + ")");

  // A half later the limited vector keeps the window before within the bound
  request.half = 4;
  model.clear_counts();
  for (int s = 0; s < 8; ++s) limited.window_beta[lane2 + s] = state.window_beta[lane2 + s];
  model.run_half(request, limited, ext.data(), hard.data());
  check(within_bounds(model.bounds(), config), "limited vector keeps the next half within bounds (" +
                                                   spreads(model.bounds()) + ")");
  check(without_limit.boundary == with_limit.boundary, "limit switch leaves the tracking unchanged");
}

void test_acquisition_store() {
  // S=4, W=16: K=136 ends every lane in a one-step window, K=168 in a five-step window
  Rng rng(95);
  for (int k : {136, 168}) {
    Config config;
    config.num_siso = 4;
    config.window_len = 16;
    const Numerics n = numerics(config);
    const WindowLayout layout(config, k);
    const std::string name = label(config, k);
    const HalfInputs inputs(rng, k, 31, 127);
    HalfRequest request = inputs.request(k, layout.lanes);

    SisoArrayModel model(config);
    SisoArrayModel unlimited_model(config);
    unlimited_model.set_boundary_limit(false);
    std::vector<int> ext(k);
    std::vector<uint8_t> hard(k);
    NiiState state, unlimited;
    model.run_half(request, state, ext.data(), hard.data());
    unlimited_model.run_half(request, unlimited, ext.data(), hard.data());
    check(within_bounds(model.bounds(), config), "half 0 within the compare bounds " + name + " (" +
                                                     spreads(model.bounds()) + ")");

    // Stored vectors: BA of windows longer than the acquisition, and B0 of every lane
    std::vector<size_t> vectors;
    for (int lane = 0; lane < layout.lanes; ++lane) {
      for (int w = 0; w < layout.windows; ++w) {
        if (layout.size(w) > layout.acquire_steps) vectors.push_back(static_cast<size_t>(layout.index(lane, w)) * 8);
      }
    }
    bool limit_rule = true;
    int64_t largest = 0;
    auto check_vector = [&](const std::vector<int64_t>& limited, const std::vector<int64_t>& raw, size_t at) {
      const int64_t low = *std::min_element(&raw[at], &raw[at] + 8);
      largest = std::max(largest, *std::max_element(&raw[at], &raw[at] + 8) - low);
      for (int s = 0; s < 8; ++s) {
        limit_rule = limit_rule && limited[at + s] == std::min<int64_t>(raw[at + s] - low, 3 * n.delta);
      }
    };
    for (size_t at : vectors) check_vector(state.acquire_beta, unlimited.acquire_beta, at);
    for (int lane = 0; lane < layout.lanes; ++lane) {
      check_vector(state.lane_beta, unlimited.lane_beta, static_cast<size_t>(lane) * 8);
    }
    check(limit_rule, "BA and B0 stored as min(b - min, 3*DELTA) " + name);
    check(largest == model.bounds().boundary && largest == unlimited_model.bounds().boundary && largest > 0,
          "pre-limit spread of BA and B0 tracked " + name + " (" + std::to_string(largest) + ")");

    // A stored vector of spread 5*DELTA, which the bounds do not allow, feeds an acquisition
    request.half = 2;
    for (bool lane_start : {false, true}) {
      NiiState injected = state;
      int64_t* vector = lane_start ? &injected.lane_beta[2 * 8]
                                   : &injected.acquire_beta[static_cast<size_t>(layout.index(2, 0)) * 8];
      for (int s = 0; s < 8; ++s) vector[s] = s == 5 ? 0 : 5 * n.delta;
      model.clear_counts();
      model.run_half(request, injected, ext.data(), hard.data());
      const BoundReport& bounds = model.bounds();
      const std::string vector_name = lane_start ? "B0(2)" : "BA(2, 0)";
      if (!lane_start || layout.short_last()) {
        check(bounds.violations > 0 && bounds.backward > 5 * n.delta,
              vector_name + " of spread 5*DELTA reported by the acquisition compares " + name + " (" +
                  spreads(bounds) + ")");
      } else {
        check(within_bounds(bounds, config), vector_name + " is not read " + name);
      }
    }

    model.clear_counts();
    model.run_half(request, state, ext.data(), hard.data());
    check(within_bounds(model.bounds(), config), "half 2 within the compare bounds " + name + " (" +
                                                     spreads(model.bounds()) + ")");
  }
}

// Every legal K at every build (S, W), six iterations, noisy and saturated blocks
void test_bound_sweep() {
  const auto start = std::chrono::steady_clock::now();
  Rng rng(101);
  struct Build {
    int siso, window, width;
  };
  std::vector<Build> builds;
  for (int siso : {4, 8, 16}) {
    for (int window : {16, 32, 64}) builds.push_back({siso, window, 6});
  }
  builds.push_back({4, 16, 5});
  builds.push_back({8, 64, 8});

  long decodes = 0, two_step_blocks = 0;
  long zero_starts = 0, stored_starts = 0, lane_starts = 0, tail_starts = 0;
  for (const Build& build : builds) {
    Config config;
    config.num_siso = build.siso;
    config.window_len = build.window;
    config.llr_width = build.width;
    TurboDecoderModel decoder(config);
    BoundReport worst;
    bool ok = true;
    for (int k : legal_k_values()) {
      Job job = make_job(k, rng.next_u64());
      job.stop_crc = false;
      job.stop_agree = false;
      job.iter_m1 = 5;
      const std::vector<uint8_t> bits = random_block_with_crc(k, job.crc_poly, rng);
      const TurboCodeword word = turbo_encode(bits, job.f1, job.f2);
      const double ebn0 = -1.0 + 4.0 * rng.uniform();
      const double scale = default_llr_scale(build.width) * (rng.bit() ? 4.0 : 1.0);
      const ChannelBlock blocks[2] = {quantize(bpsk_awgn(word, ebn0, rng), scale, build.width),
                                      saturated_block(word, build.width)};
      const int seg_len = k / select_p(k, build.siso);
      if (seg_len % build.window == 2 && seg_len > build.window) ++two_step_blocks;

      // Acquisitions per half, halves 0 and 1 start from zero where later halves read a stored vector
      const WindowLayout layout(config, k);
      const int from_tail = layout.short_last() ? 1 : 0;
      const int from_lane_start = layout.short_last() ? layout.lanes - 1 : 0;
      const int from_acquire = layout.lanes * layout.windows - 1 - from_tail - from_lane_start;
      for (const ChannelBlock& block : blocks) {
        zero_starts += 2 * (from_acquire + from_lane_start);
        stored_starts += 10 * from_acquire;
        lane_starts += 10 * from_lane_start;
        tail_starts += 12 * from_tail;
        try {
          const DecodeResult result = decoder.decode(job, block, false);
          ok = ok && within_bounds(result.bounds, config) && result.halves == 12;
          worst.forward = std::max(worst.forward, result.bounds.forward);
          worst.start = std::max(worst.start, result.bounds.start);
          worst.backward = std::max(worst.backward, result.bounds.backward);
          worst.boundary = std::max(worst.boundary, result.bounds.boundary);
        } catch (const BoundViolation& violation) {
          ok = false;
          std::printf("  %s: %s\n", label(config, k).c_str(), violation.what());
        }
        ++decodes;
      }
    }
    std::printf("  bound sweep S%d W%d w%d: largest spreads %s (DELTA %d)\n", build.siso, build.window,
                build.width, spreads(worst).c_str(), numerics(config).delta);
    check(ok, "every compare within its bound, all K " + label(config, 0));
  }
  const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  std::printf("  bound sweep: %ld decodes, %ld blocks with a two-step last window, %.1f s\n", decodes,
              two_step_blocks, seconds);
  std::printf("  bound sweep acquisitions from zero %ld, BA %ld, B0 %ld, tail metrics %ld\n", zero_starts,
              stored_starts, lane_starts, tail_starts);
  check(two_step_blocks > 0, "bound sweep reaches two-step last windows");
  check(zero_starts > 0 && stored_starts > 0 && lane_starts > 0 && tail_starts > 0,
        "bound sweep reaches acquisitions from zero, BA, B0 and the tail metrics");
}

// The committed worst cases still reach the spreads they record
void test_bound_cases() {
  const int builds[][3] = {{16, 32, 6}, {4, 16, 5}, {8, 64, 8}, {16, 16, 6}, {16, 64, 6},
                           {8, 16, 6},  {8, 32, 6}, {4, 32, 6}, {4, 64, 6}};
  for (const auto& build : builds) {
    const std::string name = htd_cases::case_file_name(build[0], build[1], build[2]);
    try {
      const htd_cases::BoundCase c = htd_cases::read_case(std::string(HTD_CASE_DIR) + "/" + name);
      const bool matches = c.config.num_siso == build[0] && c.config.window_len == build[1] &&
                           c.config.llr_width == build[2];
      const DecodeResult limited = decode_fixed(c.config, c.job, c.block, true);
      TurboDecoderModel unlimited_decoder(c.config);
      unlimited_decoder.siso().set_boundary_limit(false);
      DecodeResult unlimited;
      try {
        unlimited = unlimited_decoder.decode(c.job, c.block, true);
      } catch (const BoundViolation& violation) {
        unlimited = violation.result;
      }
      long changes = 0;
      for (size_t h = 0; h < limited.trace.size() && h < unlimited.trace.size(); ++h) {
        for (int i = 0; i < c.job.k; ++i) {
          changes += limited.trace[h].ext[i] != unlimited.trace[h].ext[i];
          changes += limited.trace[h].hard[i] != unlimited.trace[h].hard[i];
        }
      }
      const int seg_len = c.job.k / select_p(c.job.k, build[0]);
      check(matches && seg_len % build[1] == 2 && seg_len > build[1], name + " is a two-step last window case");
      check(limited.bounds.boundary == c.boundary_spread && limited.bounds.backward == c.backward_spread,
            name + " reaches boundary spread " + std::to_string(c.boundary_spread) + " (model " +
                std::to_string(limited.bounds.boundary) + ") and backward spread " +
                std::to_string(c.backward_spread) + " (model " + std::to_string(limited.bounds.backward) + ")");
      check(changes == c.limit_changes, name + " limit changes " + std::to_string(c.limit_changes) +
                                            " outputs (model " + std::to_string(changes) + ")");
    } catch (const std::exception& error) {
      check(false, name + ": " + error.what());
    }
  }
}

}  // namespace

int main() {
  try {
    test_chapter_examples();
    test_encoder();
    test_interleaver();
    test_crc();
    test_channel();
    test_fixed_against_float_siso();
    test_against_reference();
    test_acquisition_layouts();
    test_first_halves_from_zero();
    test_noiseless();
    test_violations_on_noise();
    test_extrinsic_excludes_own_input();
    test_homogeneity();
    test_fixed_against_float_decoder();
    test_boundary_limit();
    test_acquisition_store();
    test_bound_sweep();
    test_bound_cases();
  } catch (const std::exception& error) {
    std::printf("FAIL exception: %s\n", error.what());
    ++failed;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
