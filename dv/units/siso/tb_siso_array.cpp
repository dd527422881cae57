// Unit testbench of htd_siso_array against the SISO-array reference model.

#include <verilated.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <string>
#include <type_traits>
#include <vector>

#include "Vtb_siso_array_top.h"
#include "htd_model.h"

namespace {

constexpr int NUM_SISO = HTD_NUM_SISO;
constexpr int WINDOW_LEN = HTD_WINDOW_LEN;
constexpr int LLR_WIDTH = HTD_LLR_WIDTH;
constexpr int EXT_WIDTH = 8;
constexpr int WIN_STEPS = WINDOW_LEN / 2;
constexpr int ACQ_STEPS = 4;        // radix-4 steps of a backward acquisition
// Window top input to its first output, with the acquisition over the next window's first steps
constexpr int OUTPUT_LATENCY = 7 + 2 * ACQ_STEPS;
constexpr int DRAIN_TIMEOUT = 400;

// PORT ACCESS
// Field index of width bits at index * width, for plain and wide Verilator ports.

template <typename T>
void put(T& port, int index, int width, int64_t value) {
  const uint64_t mask = (width >= 64) ? ~uint64_t{0} : ((uint64_t{1} << width) - 1);
  const uint64_t bits = static_cast<uint64_t>(value) & mask;
  if constexpr (std::is_integral_v<T>) {
    const int shift = index * width;
    port = static_cast<T>((port & ~(mask << shift)) | (bits << shift));
  } else {
    for (int bit = 0; bit < width; ++bit) {
      const int position = index * width + bit;
      const uint32_t word_mask = uint32_t{1} << (position % 32);
      if ((bits >> bit) & 1) {
        port[position / 32] |= word_mask;
      } else {
        port[position / 32] &= ~word_mask;
      }
    }
  }
}

template <typename T>
uint64_t get(const T& port, int index, int width) {
  const uint64_t mask = (width >= 64) ? ~uint64_t{0} : ((uint64_t{1} << width) - 1);
  if constexpr (std::is_integral_v<T>) {
    return (static_cast<uint64_t>(port) >> (index * width)) & mask;
  } else {
    uint64_t value = 0;
    for (int bit = 0; bit < width; ++bit) {
      const int position = index * width + bit;
      value |= static_cast<uint64_t>((port[position / 32] >> (position % 32)) & 1) << bit;
    }
    return value;
  }
}

int sign_extend(uint64_t value, int width) {
  const int64_t sign = int64_t{1} << (width - 1);
  return static_cast<int>((static_cast<int64_t>(value) ^ sign) - sign);
}

struct TestCase {
  int k;
  uint64_t seed;
  double ebn0_db;
  bool noiseless;
  bool scale_off;
  int halves;
  int flush_half;       // half cut by a flush, or -1
  int flush_step = -1;  // step of that flush, or -1 for the middle of the half
};

// HARNESS

class Bench {
 public:
  Bench(int argc, char** argv) : context_(new VerilatedContext) {
    context_->commandArgs(argc, argv);
    context_->errorLimit(1000000);
    top_.reset(new Vtb_siso_array_top(context_.get()));
    top_->clk = 0;
    top_->job_start = 0;
    top_->half_start = 0;
    top_->flush = 0;
    idle_inputs();

    // reset falls at time zero
    top_->rst_n = 1;
    top_->eval();
    top_->rst_n = 0;
    top_->eval();
    for (int index = 0; index < 4; ++index) cycle();
    top_->rst_n = 1;
    cycle();
  }

  ~Bench() { top_->final(); }

  int assertion_errors() const { return context_->errorCount(); }

  // Runs one job; returns the number of failing halves and counts passing ones.
  void run(const TestCase& test, int& passed, int& failed);

 private:
  struct Job {
    int k, p, seg_len, steps, num_win;
    std::vector<int> interleaver;
    htd_model::ChannelBlock block;
  };

  void cycle() {
    top_->clk = 0;
    top_->eval();
    sample();
    top_->clk = 1;
    top_->eval();
    ++cycle_count_;
    top_->job_start = 0;
    top_->half_start = 0;
    top_->flush = 0;
  }

  void sample();
  void idle_inputs();
  void drive_step(const Job& job, int half, int step, const std::vector<int>& seq_sys,
                  const std::vector<int>& seq_apri, const std::vector<uint8_t>& seq_old_hard,
                  const std::vector<int>& par, htd_model::Rng& rng);
  bool run_half(const Job& job, int half, htd_model::SisoArrayModel& model,
                htd_model::NiiState& nii, std::vector<int>& ext_mem, std::vector<uint8_t>& hard_mem,
                bool scale_off, bool flush, int flush_step, htd_model::Rng& rng);

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_siso_array_top> top_;
  uint64_t cycle_count_ = 0;

  // Output monitor of the running half
  struct Expected {
    int step;
    bool win_end;
    bool last;
  };
  bool monitor_on_ = false;
  const Job* monitor_job_ = nullptr;
  std::vector<Expected> expected_order_;
  size_t next_output_ = 0;
  std::vector<int> exp_ext_, exp_sys_, drv_old_hard_;
  std::vector<uint8_t> exp_hard_;
  std::vector<uint64_t> win_top_cycle_;
  uint64_t last_output_cycle_ = 0;
  int errors_ = 0;
  int stray_outputs_ = 0;
};

void Bench::idle_inputs() {
  top_->rd_valid = 0;
  top_->rd_last = 0;
  top_->rd_step = 0;
}

void Bench::drive_step(const Job& job, int half, int step, const std::vector<int>& seq_sys,
                       const std::vector<int>& seq_apri, const std::vector<uint8_t>& seq_old_hard,
                       const std::vector<int>& par, htd_model::Rng& rng) {
  top_->rd_valid = 1;
  top_->rd_last = (step == job.steps - 1);
  top_->rd_step = step;
  for (int lane = 0; lane < NUM_SISO; ++lane) {
    for (int parity = 0; parity < 2; ++parity) {
      const int position = lane * job.seg_len + 2 * step + parity;
      const bool active = lane < job.p;
      // Fields that the half must ignore carry random values.
      const int garbage_llr = static_cast<int>(rng.next_u64() % (1u << LLR_WIDTH));
      const int garbage_ext = static_cast<int>(rng.next_u64() % (1u << EXT_WIDTH));
      const int rd_sys = (active && half > 0) ? seq_sys[position] : garbage_llr;
      const int rd_ext = (active && half > 0) ? seq_apri[position] : garbage_ext;
      const int rd_hard = active ? seq_old_hard[position] : static_cast<int>(rng.bit());
      const int chan_sys = (active && half == 0) ? seq_sys[position] : garbage_llr;
      const int chan_par = active ? par[position] : static_cast<int>(rng.next_u64() % 63) - 31;
      if (parity == 0) {
        put(top_->rd_sys_even, lane, LLR_WIDTH, rd_sys);
        put(top_->rd_ext_even, lane, EXT_WIDTH, rd_ext);
        put(top_->rd_hard_even, lane, 1, rd_hard);
        put(top_->chan_sys_even, lane, LLR_WIDTH, chan_sys);
        put(top_->chan_par_even, lane, LLR_WIDTH, chan_par);
      } else {
        put(top_->rd_sys_odd, lane, LLR_WIDTH, rd_sys);
        put(top_->rd_ext_odd, lane, EXT_WIDTH, rd_ext);
        put(top_->rd_hard_odd, lane, 1, rd_hard);
        put(top_->chan_sys_odd, lane, LLR_WIDTH, chan_sys);
        put(top_->chan_par_odd, lane, LLR_WIDTH, chan_par);
      }
    }
  }
}

// Compares every output cycle with the model result of the running half.
void Bench::sample() {
  if (!top_->out_valid) return;
  if (!monitor_on_ || next_output_ >= expected_order_.size()) {
    ++stray_outputs_;
    return;
  }
  const Job& job = *monitor_job_;
  const Expected& expected = expected_order_[next_output_];
  const int step = static_cast<int>(top_->out_step);
  auto fail = [&](const std::string& what) {
    if (errors_ < 10) {
      std::printf("  cycle %llu step %d: %s\n", static_cast<unsigned long long>(cycle_count_), step,
                  what.c_str());
    }
    ++errors_;
  };

  if (step != expected.step) fail("step, expected " + std::to_string(expected.step));
  if (static_cast<bool>(top_->out_win_end) != expected.win_end) fail("win_end flag");
  if (static_cast<bool>(top_->out_last) != expected.last) fail("last flag");

  // Order and latency
  const bool window_first = (next_output_ == 0) || expected_order_[next_output_ - 1].win_end;
  if (window_first) {
    const int window = expected.step / WIN_STEPS;
    uint64_t limit = win_top_cycle_[window] + OUTPUT_LATENCY;
    if (next_output_ > 0) limit = std::max(limit, last_output_cycle_ + 1);
    if (cycle_count_ > limit) {
      fail("window " + std::to_string(window) + " late by " + std::to_string(cycle_count_ - limit));
    }
  } else if (cycle_count_ != last_output_cycle_ + 1) {
    fail("gap inside a window");
  }
  last_output_cycle_ = cycle_count_;

  // Lane data
  for (int lane = 0; lane < NUM_SISO; ++lane) {
    for (int parity = 0; parity < 2; ++parity) {
      const uint64_t sys_raw = parity ? get(top_->out_sys_odd, lane, LLR_WIDTH)
                                      : get(top_->out_sys_even, lane, LLR_WIDTH);
      const uint64_t ext_raw = parity ? get(top_->out_ext_odd, lane, EXT_WIDTH)
                                      : get(top_->out_ext_even, lane, EXT_WIDTH);
      const int hard = static_cast<int>(parity ? get(top_->out_hard_odd, lane, 1)
                                               : get(top_->out_hard_even, lane, 1));
      const int old_hard = static_cast<int>(parity ? get(top_->out_old_hard_odd, lane, 1)
                                                   : get(top_->out_old_hard_even, lane, 1));
      if (lane >= job.p) {
        if (sys_raw != 0 || ext_raw != 0 || hard != 0 || old_hard != 0) {
          fail("inactive lane " + std::to_string(lane) + " not zero");
        }
        continue;
      }
      const int position = lane * job.seg_len + 2 * step + parity;
      if (position >= job.k) continue;
      const int sys = sign_extend(sys_raw, LLR_WIDTH);
      const int ext = sign_extend(ext_raw, EXT_WIDTH);
      const std::string where = "lane " + std::to_string(lane) + (parity ? " odd" : " even");
      if (ext != exp_ext_[position]) {
        fail(where + " ext " + std::to_string(ext) + ", model " + std::to_string(exp_ext_[position]));
      }
      if (hard != exp_hard_[position]) fail(where + " hard");
      if (sys != exp_sys_[position]) fail(where + " sys");
      if (old_hard != drv_old_hard_[position]) fail(where + " old hard");
    }
  }
  ++next_output_;
}

bool Bench::run_half(const Job& job, int half, htd_model::SisoArrayModel& model,
                     htd_model::NiiState& nii, std::vector<int>& ext_mem,
                     std::vector<uint8_t>& hard_mem, bool scale_off, bool flush, int flush_step,
                     htd_model::Rng& rng) {
  const int code = half & 1;
  const int k = job.k;

  // Inputs in the code's sequence order
  std::vector<int> seq_sys(k), seq_apri(k), par(k);
  std::vector<uint8_t> seq_old_hard(k);
  for (int j = 0; j < k; ++j) {
    const int position = code ? job.interleaver[j] : j;
    seq_sys[j] = job.block.sys[position];
    seq_apri[j] = (half == 0) ? 0 : ext_mem[position];
    seq_old_hard[j] = hard_mem[position];
    par[j] = code ? job.block.par2[j] : job.block.par1[j];
  }

  // Reference
  htd_model::HalfRequest request;
  request.k = k;
  request.p = job.p;
  request.half = half;
  request.scale_off = scale_off;
  request.sys = seq_sys.data();
  request.apri = seq_apri.data();
  request.par = par.data();
  request.tail = job.block.tail + 6 * code;
  exp_ext_.assign(k, 0);
  exp_hard_.assign(k, 0);
  model.clear_counts();
  model.run_half(request, nii, exp_ext_.data(), exp_hard_.data());
  if (model.modulo_violations() || model.range_violations()) {
    std::printf("  half %d: model reports %ld modulo and %ld range violations\n", half,
                model.modulo_violations(), model.range_violations());
  }
  exp_sys_ = seq_sys;
  drv_old_hard_.assign(seq_old_hard.begin(), seq_old_hard.end());

  // Expected output order
  expected_order_.clear();
  for (int window = 0; window < job.num_win; ++window) {
    const int top = std::min((window + 1) * WIN_STEPS, job.steps) - 1;
    for (int step = top; step >= window * WIN_STEPS; --step) {
      const bool win_end = (step == window * WIN_STEPS);
      expected_order_.push_back({step, win_end, win_end && window == job.num_win - 1});
    }
  }
  next_output_ = 0;
  errors_ = 0;
  win_top_cycle_.assign(job.num_win, 0);
  monitor_job_ = &job;

  // Half start, then the steps without a gap
  for (int gap = static_cast<int>(rng.next_u64() % 4); gap > 0; --gap) cycle();
  top_->half = half;
  top_->interleaved = code;
  top_->first_half = (half == 0);
  top_->first_of_code = (half < 2);
  top_->nii_sel = (half >> 1) & 1;
  for (int index = 0; index < 12; ++index) put(top_->tail, index, LLR_WIDTH, job.block.tail[index]);
  top_->half_start = 1;
  cycle();
  for (int gap = 1 + static_cast<int>(rng.next_u64() % 3); gap > 0; --gap) cycle();

  monitor_on_ = true;
  const int flush_at = !flush ? -1 : (flush_step >= 0 ? flush_step : job.steps / 2);
  for (int step = 0; step < job.steps; ++step) {
    if (step == flush_at) {
      // An output in the flush cycle itself is still checked, nothing may follow it.
      idle_inputs();
      top_->flush = 1;
      cycle();
      monitor_on_ = false;
      for (int wait = 0; wait < 40; ++wait) cycle();
      const bool clean = (stray_outputs_ == 0) && !top_->busy;
      std::printf("  half %d: flush at step %d %s (%d outputs after the flush)\n", half, step,
                  clean ? "clean" : "LEFT ACTIVITY", stray_outputs_);
      stray_outputs_ = 0;
      return clean && errors_ == 0;
    }
    drive_step(job, half, step, seq_sys, seq_apri, seq_old_hard, par, rng);
    if (step == job.steps - 1 || (step % WIN_STEPS) == WIN_STEPS - 1) {
      win_top_cycle_[step / WIN_STEPS] = cycle_count_;
    }
    cycle();
  }
  idle_inputs();
  for (int wait = 0; wait < DRAIN_TIMEOUT && next_output_ < expected_order_.size(); ++wait) cycle();
  cycle();
  monitor_on_ = false;

  bool ok = (errors_ == 0) && (next_output_ == expected_order_.size()) && (stray_outputs_ == 0);
  if (next_output_ != expected_order_.size()) {
    std::printf("  half %d: %zu of %zu outputs\n", half, next_output_, expected_order_.size());
  }
  if (stray_outputs_) std::printf("  half %d: %d unexpected outputs\n", half, stray_outputs_);
  if (top_->busy) {
    std::printf("  half %d: busy after the last output\n", half);
    ok = false;
  }
  stray_outputs_ = 0;

  // Write-back in natural order, as the top level does
  for (int j = 0; j < k; ++j) {
    const int position = code ? job.interleaver[j] : j;
    ext_mem[position] = exp_ext_[j];
    hard_mem[position] = exp_hard_[j];
  }
  return ok;
}

void Bench::run(const TestCase& test, int& passed, int& failed) {
  htd_model::Config config;
  config.num_siso = NUM_SISO;
  config.window_len = WINDOW_LEN;
  config.llr_width = LLR_WIDTH;

  Job job;
  job.k = test.k;
  job.p = htd_model::select_p(test.k, NUM_SISO);
  job.seg_len = job.k / job.p;
  job.steps = job.seg_len / 2;
  job.num_win = (job.seg_len + WINDOW_LEN - 1) / WINDOW_LEN;

  htd_model::Rng rng(test.seed);
  int f1 = 0, f2 = 0;
  htd_model::find_qpp_pair(job.k, test.seed, f1, f2);
  job.interleaver = htd_model::qpp_table(job.k, f1, f2);
  std::vector<uint8_t> bits(job.k);
  for (auto& bit : bits) bit = static_cast<uint8_t>(rng.bit());
  const htd_model::TurboCodeword word = htd_model::turbo_encode(bits, f1, f2);
  if (test.noiseless) {
    job.block = htd_model::saturated_block(word, LLR_WIDTH);
  } else {
    const htd_model::FloatChannelBlock analog = htd_model::bpsk_awgn(word, test.ebn0_db, rng);
    job.block = htd_model::quantize(analog, htd_model::default_llr_scale(LLR_WIDTH), LLR_WIDTH);
  }

  std::printf("K=%d P=%d M=%d windows=%d %s%s\n", job.k, job.p, job.seg_len, job.num_win,
              test.noiseless ? "noiseless" : ("Eb/N0 " + std::to_string(test.ebn0_db)).c_str(),
              test.scale_off ? " scale off" : "");

  // Job start
  for (int gap = 0; gap < 3; ++gap) cycle();
  int log2p = 0;
  while ((1 << log2p) < job.p) ++log2p;
  top_->log2p = log2p;
  top_->last_step = job.steps - 1;
  top_->seg_len = job.seg_len;
  top_->k = job.k;
  top_->scale_off = test.scale_off;
  top_->job_start = 1;
  cycle();

  htd_model::SisoArrayModel model(config);
  htd_model::NiiState nii[2];
  std::vector<int> ext_mem(job.k, 0);
  std::vector<uint8_t> hard_mem(job.k, 0);
  int errors_before = assertion_errors();
  for (int half = 0; half < test.halves; ++half) {
    const bool flush = (half == test.flush_half);
    bool ok = run_half(job, half, model, nii[half & 1], ext_mem, hard_mem, test.scale_off, flush,
                       test.flush_step, rng);
    if (assertion_errors() != errors_before) {
      std::printf("  half %d: %d assertion failures\n", half, assertion_errors() - errors_before);
      errors_before = assertion_errors();
      ok = false;
    }
    if (ok) {
      ++passed;
    } else {
      ++failed;
      std::printf("  half %d FAILED\n", half);
    }
    if (flush) break;
  }

  int hard_errors = 0;
  for (int i = 0; i < job.k; ++i) hard_errors += (hard_mem[i] != bits[i]);
  std::printf("  %d bit errors after %d halves\n", hard_errors, test.halves);
}

std::vector<TestCase> test_list(uint64_t seed) {
  std::vector<TestCase> tests;
  // Segment lengths that are and are not multiples of the window
  const int short_k = 40;
  tests.push_back({short_k, seed + 1, 1.0, false, false, 6, -1});
  tests.push_back({544, seed + 2, 0.8, false, false, 6, -1});
  tests.push_back({544, seed + 3, 0.0, true, false, 4, -1});
  tests.push_back({1056, seed + 4, 0.6, false, false, 6, -1});
  tests.push_back({6144, seed + 5, 0.4, false, false, 4, -1});
  tests.push_back({104, seed + 6, 1.5, false, true, 5, -1});
  tests.push_back({1008, seed + 7, 0.7, false, false, 3, 2});
  tests.push_back({2048, seed + 8, 0.5, false, false, 5, -1});
  tests.push_back({512, seed + 9, 1.0, false, false, 4, -1});
  tests.push_back({1056, seed + 10, 2.5, false, false, 6, -1});
  // Last windows shorter than, and as long as, the acquisition, after two full windows at
  // W/2 = 8 and 16
  tests.push_back({136, seed + 11, 1.0, false, false, 6, -1});
  tests.push_back({72, seed + 12, 1.5, false, false, 6, -1});
  tests.push_back({1152, seed + 13, 0.8, false, false, 6, -1});
  // A flush while the acquisition of window 0 runs
  tests.push_back({2048, seed + 14, 0.6, false, false, 4, 3, WIN_STEPS + ACQ_STEPS});
  // Random legal block lengths
  htd_model::Rng rng(seed);
  const std::vector<int> legal = htd_model::legal_k_values();
  for (int index = 0; index < 6; ++index) {
    const int k = legal[rng.next_u64() % legal.size()];
    tests.push_back({k, rng.next_u64(), 0.3 + rng.uniform(), false, rng.bit() != 0, 4, -1});
  }
  return tests;
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  for (int index = 1; index < argc; ++index) {
    const std::string arg = argv[index];
    if (arg.rfind("--seed=", 0) == 0) seed = std::strtoull(arg.c_str() + 7, nullptr, 0);
  }
  std::printf("htd_siso_array: S=%d W=%d LLR_WIDTH=%d seed=%llu\n", NUM_SISO, WINDOW_LEN, LLR_WIDTH,
              static_cast<unsigned long long>(seed));

  Bench bench(argc, argv);
  int passed = 0, failed = 0;
  for (const TestCase& test : test_list(seed)) bench.run(test, passed, failed);
  if (bench.assertion_errors() != 0) {
    std::printf("%d assertion failures in total\n", bench.assertion_errors());
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return (failed == 0 && passed > 0 && bench.assertion_errors() == 0) ? 0 : 1;
}
