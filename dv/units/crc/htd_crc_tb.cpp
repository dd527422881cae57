// Unit testbench of htd_crc against a serial long-division CRC of the natural-order bits.

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vhtd_crc_tb.h"
#include "verilated.h"

#ifndef TB_NUM_SISO
#error "TB_NUM_SISO must match HTD_NUM_SISO"
#endif
#ifndef TB_WINDOW_LEN
#error "TB_WINDOW_LEN must match HTD_WINDOW_LEN"
#endif

namespace {

// BUILD CONSTANTS
constexpr int kLanes = TB_NUM_SISO;
constexpr int kWinSteps = TB_WINDOW_LEN / 2;
constexpr int kRowsPerWord = 32;
constexpr int kRowsMax = 6144 / kLanes / 2;
constexpr int kHdWords = (kRowsMax + kRowsPerWord - 1) / kRowsPerWord;
constexpr int kLaneWidth = kLanes == 4 ? 2 : (kLanes == 8 ? 3 : 4);
constexpr int kStepWidth = kLanes == 4 ? 10 : (kLanes == 8 ? 9 : 8);  // clog2(kRowsMax)
constexpr int kKWidth = 13;
constexpr int kLog2pWidth = 3;
constexpr int kCrcWidth = 24;
constexpr uint32_t kCrcMask = (1u << kCrcWidth) - 1;
constexpr int kSetupLimit = 48;
constexpr int kResultLimit = 4;
constexpr uint64_t kWatchdog = 20000;

using Bits = std::vector<uint8_t>;

// REFERENCE
// Remainder of c(x) = sum c[i] x^(K-1-i) divided by x^24 + poly, one bit at a time.
uint32_t remainder_of(const Bits& bits, uint32_t poly) {
  uint32_t rem = 0;
  for (uint8_t bit : bits) {
    const uint32_t top = (rem >> (kCrcWidth - 1)) & 1u;
    rem = ((rem << 1) | bit) & kCrcMask;
    if (top) rem ^= poly;
  }
  return rem;
}

struct Geometry {
  int k;
  int log2p;
  int lanes;
  int seg_len;
  int rows;
  int num_win;
  int last_win_steps;
};

// Largest P = 2^n not above the lane count with K/P even and at least 32.
Geometry geometry_of(int k) {
  Geometry g{};
  g.k = k;
  for (int n = kLaneWidth; n >= 0; --n) {
    const int p = 1 << n;
    if (k % (2 * p) == 0 && k / p >= 32) {
      g.log2p = n;
      break;
    }
  }
  g.lanes = 1 << g.log2p;
  g.seg_len = k / g.lanes;
  g.rows = g.seg_len / 2;
  g.num_win = (g.rows + kWinSteps - 1) / kWinSteps;
  g.last_win_steps = g.rows - (g.num_win - 1) * kWinSteps;
  return g;
}

enum class BitsMode { kRandom, kPass, kZero, kPassFlipped, kCount };

enum class BufPhase { kFree, kDecode, kAwaiting, kResulted };

struct BufState {
  BufPhase phase = BufPhase::kFree;
  bool expected_pass = false;
  bool second_pass = false;
  uint64_t final_cycle = 0;
  uint64_t release_at = 0;
  int words_used = 0;
  std::vector<std::vector<uint32_t>> even;  // [word][lane], bit i = row 32*word+i
  std::vector<std::vector<uint32_t>> odd;
};

struct JobSpec {
  int k = 40;
  uint32_t poly = 0x864CFB;
  int buf = 0;
  int halves = 1;
  std::vector<BitsMode> modes;
  int flush_half = -1;
  int gap_percent = 0;
  bool quick = false;
};

class Bench {
 public:
  Bench(uint64_t seed, int argc, char** argv) : rng_(seed) {
    ctx_.commandArgs(argc, argv);
    top_.reset(new Vhtd_crc_tb{&ctx_});
    for (auto& b : bufs_) {
      b.even.assign(kHdWords, std::vector<uint32_t>(kLanes, 0));
      b.odd.assign(kHdWords, std::vector<uint32_t>(kLanes, 0));
    }
  }

  // Called once, so rst_n falls at time zero.
  void reset() {
    clear_pulses();
    top_->clk = 0;
    top_->rst_n = 1;
    top_->eval();
    top_->rst_n = 0;
    for (int i = 0; i < 4; ++i) cycle();
    top_->rst_n = 1;
    for (int i = 0; i < 2; ++i) cycle();
  }

  // TEST SCENARIOS
  void directed() {
    const int sizes[] = {40, 64, 544, 1008, 6144};
    for (int k : sizes) {
      JobSpec live;
      live.k = k;
      live.poly = random_poly();
      live.buf = next_buf();
      live.halves = 3;
      live.modes = {BitsMode::kRandom, BitsMode::kPass, BitsMode::kPass};
      run_job(live);

      JobSpec second;
      second.k = k;
      second.poly = random_poly();
      second.buf = next_buf();
      second.halves = 2;
      second.modes = {BitsMode::kPass, BitsMode::kPass};
      second.gap_percent = 10;
      run_job(second);

      JobSpec failing = second;
      failing.poly = random_poly();
      failing.buf = next_buf();
      failing.halves = 4;
      failing.modes = {BitsMode::kPass, BitsMode::kRandom, BitsMode::kPassFlipped, BitsMode::kPassFlipped};
      run_job(failing);

      JobSpec live_failing = live;
      live_failing.poly = random_poly();
      live_failing.buf = next_buf();
      live_failing.modes = {BitsMode::kPass, BitsMode::kRandom, BitsMode::kPassFlipped};
      run_job(live_failing);
    }
  }

  // A small job's second pass queued behind a large one, with a different polynomial.
  void back_to_back() {
    for (int round = 0; round < 2; ++round) {
      JobSpec large;
      large.k = 6144;
      large.poly = random_poly();
      large.buf = next_buf();
      large.halves = 2;
      large.modes = {BitsMode::kRandom, round == 0 ? BitsMode::kPass : BitsMode::kRandom};
      large.quick = true;
      run_job(large);
      const int large_buf = large.buf;

      JobSpec small;
      small.k = 40;
      do {
        small.poly = random_poly();
      } while (small.poly == large.poly);
      small.buf = next_buf();
      small.halves = 2;
      small.modes = {BitsMode::kRandom, round == 0 ? BitsMode::kRandom : BitsMode::kPass};
      small.quick = true;
      run_job(small);
      check(bufs_[large_buf].phase == BufPhase::kAwaiting && pass_order_.size() == 2,
            "second pass of the small job was queued behind the large one");
    }
  }

  void random_jobs(int count) {
    for (int j = 0; j < count; ++j) {
      JobSpec spec;
      spec.k = random_k();
      spec.poly = random_poly();
      spec.buf = next_buf();
      spec.halves = 1 + static_cast<int>(rng_() % 5);
      for (int h = 0; h < spec.halves; ++h) {
        spec.modes.push_back(static_cast<BitsMode>(rng_() % static_cast<int>(BitsMode::kCount)));
      }
      if (rng_() % 4 == 0) spec.flush_half = 2 * static_cast<int>(rng_() % ((spec.halves + 1) / 2));
      spec.gap_percent = static_cast<int>(rng_() % 3) * 10;
      spec.quick = (rng_() % 3 == 0);
      run_job(spec);
    }
  }

  void drain() {
    const uint64_t start = cycle_count_;
    while (!(bufs_[0].phase == BufPhase::kFree && bufs_[1].phase == BufPhase::kFree)) {
      cycle();
      if (cycle_count_ - start > kWatchdog) {
        check(false, "buffers drained");
        return;
      }
    }
    for (int i = 0; i < 8; ++i) cycle();
    check(results_.empty(), "no live result outside natural halves");
    // Both outcomes must have been exercised by the live results and by the second passes.
    check(live_outcomes_[0] > 0 && live_outcomes_[1] > 0, "live results both pass and fail");
    check(outcomes_[0][0] > 0 && outcomes_[0][1] > 0, "live buffer results both pass and fail");
    check(outcomes_[1][0] > 0 && outcomes_[1][1] > 0, "second passes both pass and fail");
    check(reads_ > 0, "second passes read the buffers");
    std::printf("live results %d fail %d pass, buffer results live %d/%d second pass %d/%d (fail/pass), %llu reads\n",
                live_outcomes_[0], live_outcomes_[1], outcomes_[0][0], outcomes_[0][1], outcomes_[1][0],
                outcomes_[1][1], static_cast<unsigned long long>(reads_));
  }

  int finish() {
    top_->final();
    if (ctx_.gotError()) check(false, "no assertion failed");
    std::printf("%d passed, %d failed\n", passed_, failed_);
    return failed_ == 0 ? 0 : 1;
  }

 private:
  // CHECKS
  void check(bool ok, const std::string& what) {
    if (ok) {
      ++passed_;
      return;
    }
    ++failed_;
    if (failed_ <= 20) {
      std::printf("FAIL cycle %llu: %s\n", static_cast<unsigned long long>(cycle_count_), what.c_str());
    }
  }

  // STIMULUS HELPERS
  uint32_t random_poly() {
    const uint32_t r = static_cast<uint32_t>(rng_()) & kCrcMask;
    switch (rng_() % 8) {
      case 0:
        return 0x864CFB;  // CRC24A
      case 1:
        return 0x800063;  // CRC24B
      case 2:
        return r;  // constant term left random
      default:
        return r | 1u;
    }
  }

  int random_k() {
    int index = static_cast<int>(rng_() % 188);
    if (index < 60) return 40 + 8 * index;
    index -= 60;
    if (index < 32) return 528 + 16 * index;
    index -= 32;
    if (index < 32) return 1056 + 32 * index;
    index -= 32;
    return 2112 + 64 * index;
  }

  int next_buf() {
    const int b = buf_turn_;
    buf_turn_ ^= 1;
    return b;
  }

  Bits make_bits(int k, uint32_t poly, BitsMode mode) {
    Bits bits(k, 0);
    if (mode == BitsMode::kZero) return bits;
    for (auto& b : bits) b = static_cast<uint8_t>(rng_() & 1u);
    if (mode == BitsMode::kRandom) return bits;
    // Append the remainder of payload * x^24 so that the block divides by g.
    Bits shifted(bits.begin(), bits.end() - kCrcWidth);
    shifted.resize(k, 0);
    const uint32_t parity = remainder_of(shifted, poly);
    for (int i = 0; i < kCrcWidth; ++i) {
      bits[k - kCrcWidth + i] = static_cast<uint8_t>((parity >> (kCrcWidth - 1 - i)) & 1u);
    }
    check(remainder_of(bits, poly) == 0, "reference: block with appended CRC divides by g");
    if (mode == BitsMode::kPassFlipped) {
      bits[rng_() % k] ^= 1u;
    }
    return bits;
  }

  // CLOCK
  void clear_pulses() {
    top_->job_start = 0;
    top_->next_setup = 0;
    top_->half_start = 0;
    top_->dp_flush = 0;
    top_->final_valid = 0;
    top_->final_buf = static_cast<uint32_t>(rng_() & 1u);
    top_->final_second_pass = static_cast<uint32_t>(rng_() & 1u);
    top_->out_valid = 0;
    top_->out_last = 0;
    top_->out_win_end = 0;
    top_->out_step = static_cast<uint32_t>(rng_()) & ((1u << kStepWidth) - 1);
    top_->out_hard_even = static_cast<uint32_t>(rng_()) & ((1u << kLanes) - 1);
    top_->out_hard_odd = static_cast<uint32_t>(rng_()) & ((1u << kLanes) - 1);
    top_->out_noise = static_cast<uint32_t>(rng_()) & ((1u << kLanes) - 1);
  }

  void cycle() {
    drive_release();
    drive_read_data();
    top_->clk = 0;
    top_->eval();
    monitor();
    top_->clk = 1;
    top_->eval();
    ctx_.timeInc(1);
    ++cycle_count_;
    after_edge();
    clear_pulses();
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; ++i) cycle();
  }

  // OUTPUT UNIT AND READ PORT MODELS
  void drive_release() {
    top_->release_valid = 0;
    top_->release_buf = static_cast<uint32_t>(rng_() & 1u);
    for (int b = 0; b < 2; ++b) {
      if (bufs_[b].phase == BufPhase::kResulted && cycle_count_ >= bufs_[b].release_at) {
        top_->release_valid = 1;
        top_->release_buf = b;
        releasing_ = b;
        return;
      }
    }
    releasing_ = -1;
  }

  void drive_read_data() {
    for (int lane = 0; lane < kLanes; ++lane) {
      if (read_pending_) {
        top_->rd_even[lane] = bufs_[read_buf_].even[read_addr_][lane];
        top_->rd_odd[lane] = bufs_[read_buf_].odd[read_addr_][lane];
      } else {
        top_->rd_even[lane] = static_cast<uint32_t>(rng_());
        top_->rd_odd[lane] = static_cast<uint32_t>(rng_());
      }
    }
    read_pending_ = false;
  }

  void monitor() {
    if (top_->result_valid) results_.push_back({cycle_count_, top_->result_pass != 0});

    if (top_->rd_valid) {
      const int b = top_->rd_buf;
      const int addr = top_->rd_addr;
      const bool in_service = !pass_order_.empty() && pass_order_.front() == b;
      const bool in_range = in_service && addr < bufs_[b].words_used;
      if (!in_service || !in_range) {
        check(false, "HD read of buffer " + std::to_string(b) + " word " + std::to_string(addr) +
                         " belongs to the pass in service");
      }
      read_pending_ = in_range;
      read_buf_ = b;
      read_addr_ = addr;
      ++reads_;
    }

    for (int b = 0; b < 2; ++b) {
      BufState& s = bufs_[b];
      const bool valid = (top_->crc_valid >> b) & 1u;
      const bool pass = (top_->crc_pass >> b) & 1u;
      switch (s.phase) {
        case BufPhase::kFree:
        case BufPhase::kDecode:
          if (valid) check(false, "crc_out_valid[" + std::to_string(b) + "] low without a result");
          break;
        case BufPhase::kAwaiting:
          if (valid) {
            check(pass == s.expected_pass, std::string("crc_out_pass[") + std::to_string(b) + "] " +
                                                (s.second_pass ? "second pass" : "live"));
            ++outcomes_[s.second_pass ? 1 : 0][s.expected_pass ? 1 : 0];
            if (s.second_pass) {
              check(!pass_order_.empty() && pass_order_.front() == b, "second passes complete in order");
              if (!pass_order_.empty()) pass_order_.pop_front();
            }
            s.phase = BufPhase::kResulted;
            s.release_at = cycle_count_ + 1 + rng_() % 40;
          } else if (cycle_count_ - s.final_cycle > kWatchdog) {
            check(false, "buffer result within the watchdog");
            s.phase = BufPhase::kFree;
          }
          break;
        case BufPhase::kResulted:
          if (!valid) check(false, "crc_out_valid[" + std::to_string(b) + "] held until release");
          break;
      }
    }
  }

  void after_edge() {
    if (releasing_ >= 0) {
      bufs_[releasing_].phase = BufPhase::kFree;
      releasing_ = -1;
    }
  }

  // DUT CONFIGURATION
  void set_record(int b, const Geometry& g, uint32_t poly) {
    const int shift13 = b * kKWidth;
    const uint32_t mask13 = ((1u << kKWidth) - 1) << shift13;
    top_->rec_k = (top_->rec_k & ~mask13) | (static_cast<uint32_t>(g.k) << shift13);
    top_->rec_seg_len = (top_->rec_seg_len & ~mask13) | (static_cast<uint32_t>(g.seg_len) << shift13);
    const int shift3 = b * kLog2pWidth;
    const uint32_t mask3 = ((1u << kLog2pWidth) - 1) << shift3;
    top_->rec_log2p = (top_->rec_log2p & ~mask3) | (static_cast<uint32_t>(g.log2p) << shift3);
    const int shift24 = b * kCrcWidth;
    const uint64_t mask24 = static_cast<uint64_t>(kCrcMask) << shift24;
    top_->rec_poly = (top_->rec_poly & ~mask24) | (static_cast<uint64_t>(poly) << shift24);
  }

  void fill_buffer(int b, const Geometry& g, const Bits& bits) {
    BufState& s = bufs_[b];
    for (int word = 0; word < kHdWords; ++word) {
      for (int lane = 0; lane < kLanes; ++lane) {
        uint32_t even = static_cast<uint32_t>(rng_());
        uint32_t odd = static_cast<uint32_t>(rng_());
        for (int i = 0; i < kRowsPerWord; ++i) {
          const int row = word * kRowsPerWord + i;
          if (lane >= g.lanes || row >= g.rows) continue;
          const int pos = lane * g.seg_len + 2 * row;
          even = (even & ~(1u << i)) | (static_cast<uint32_t>(bits[pos]) << i);
          odd = (odd & ~(1u << i)) | (static_cast<uint32_t>(bits[pos + 1]) << i);
        }
        s.even[word][lane] = even;
        s.odd[word][lane] = odd;
      }
    }
    s.words_used = (g.rows + kRowsPerWord - 1) / kRowsPerWord;
  }

  // SISO OUTPUT ORDER
  // Windows ascend, steps descend inside a window, stopping after `limit` outputs.
  void drive_half(const Geometry& g, const Bits& bits, int gap_percent, int limit, uint64_t* last_cycle,
                  bool flush_with_last) {
    int sent = 0;
    for (int w = 0; w < g.num_win; ++w) {
      const int base = w * kWinSteps;
      const int top = (w == g.num_win - 1) ? base + g.last_win_steps - 1 : base + kWinSteps - 1;
      for (int t = top; t >= base; --t) {
        if (sent == limit) return;
        while (gap_percent > 0 && static_cast<int>(rng_() % 100) < gap_percent) cycle();
        uint32_t even = static_cast<uint32_t>(rng_()) & ((1u << kLanes) - 1);
        uint32_t odd = static_cast<uint32_t>(rng_()) & ((1u << kLanes) - 1);
        for (int lane = 0; lane < g.lanes; ++lane) {
          const int pos = lane * g.seg_len + 2 * t;
          even = (even & ~(1u << lane)) | (static_cast<uint32_t>(bits[pos]) << lane);
          odd = (odd & ~(1u << lane)) | (static_cast<uint32_t>(bits[pos + 1]) << lane);
        }
        top_->out_valid = 1;
        top_->out_step = static_cast<uint32_t>(t);
        top_->out_win_end = (t == base);
        top_->out_last = (t == base) && (w == g.num_win - 1);
        top_->dp_flush = flush_with_last && top_->out_last;
        top_->out_hard_even = even;
        top_->out_hard_odd = odd;
        if (last_cycle) *last_cycle = cycle_count_;
        cycle();
        ++sent;
      }
    }
  }

  void start_half(bool interleaved, bool quick) {
    idle(quick ? 1 : 1 + static_cast<int>(rng_() % 5));
    top_->half_interleaved = interleaved;
    top_->half_start = 1;
    cycle();
    idle(quick ? 2 : 2 + static_cast<int>(rng_() % 6));
  }

  // JOB
  void run_job(const JobSpec& spec) {
    const Geometry g = geometry_of(spec.k);
    BufState& buf = bufs_[spec.buf];

    const uint64_t wait_start = cycle_count_;
    while (buf.phase != BufPhase::kFree) {
      cycle();
      if (cycle_count_ - wait_start > kWatchdog) {
        check(false, "hard-decision buffer freed");
        buf.phase = BufPhase::kFree;
      }
    }
    buf.phase = BufPhase::kDecode;
    set_record(spec.buf, g, spec.poly);

    // Setup
    top_->job_k = g.k;
    top_->job_seg_len = g.seg_len;
    top_->job_log2p = g.log2p;
    top_->job_poly = spec.poly;
    top_->job_last_step = g.rows - 1;
    top_->next_setup = 1;
    cycle();
    int setup_cycles = 0;
    while (!top_->ready && setup_cycles <= kSetupLimit + 8) {
      cycle();
      ++setup_cycles;
    }
    check(setup_cycles >= 1 && setup_cycles <= kSetupLimit,
          "crc_ctrl_ready low for 1 to 48 cycles after the setup request (" +
              std::to_string(setup_cycles) + ")");
    top_->job_start = 1;
    cycle();

    // Halves
    Bits bits;
    bool live_pass = false;
    for (int h = 0; h < spec.halves; ++h) {
      const bool interleaved = (h & 1) != 0;
      bits = make_bits(g.k, spec.poly, spec.modes[h]);
      start_half(interleaved, spec.quick);

      if (!interleaved && h == spec.flush_half) {
        // Abort part way through the half, or in time to cancel the result of a complete half.
        const int variant = static_cast<int>(rng_() % 3);
        const Bits aborted = make_bits(g.k, spec.poly, BitsMode::kRandom);
        if (variant == 0) {
          const int limit = 1 + static_cast<int>(rng_() % (g.rows - 1));
          drive_half(g, aborted, spec.gap_percent, limit, nullptr, false);
          idle(static_cast<int>(rng_() % 3));
        } else {
          drive_half(g, aborted, spec.gap_percent, -1, nullptr, variant == 1);
        }
        if (variant != 1) {
          top_->dp_flush = 1;
          cycle();
        }
        idle(4);
        check(results_.empty(), "no live result after a flush");
        results_.clear();
        start_half(false, spec.quick);
      }

      uint64_t last_cycle = 0;
      drive_half(g, bits, interleaved ? 20 : spec.gap_percent, -1, &last_cycle, false);
      if (interleaved) {
        idle(kResultLimit + 2);
        check(results_.empty(), "no live result in an interleaved half");
        results_.clear();
        continue;
      }

      while (cycle_count_ <= last_cycle + kResultLimit) cycle();
      live_pass = (remainder_of(bits, spec.poly) == 0);
      const bool one = results_.size() == 1;
      check(one, "one live result per natural half (K=" + std::to_string(g.k) + ")");
      if (one) {
        const uint64_t latency = results_[0].first - last_cycle;
        check(latency >= 1 && latency <= kResultLimit, "live result latency " + std::to_string(latency));
        ++live_outcomes_[live_pass ? 1 : 0];
        check(results_[0].second == live_pass, "live CRC K=" + std::to_string(g.k) + " poly " +
                                                   std::to_string(spec.poly) + " half " + std::to_string(h));
      }
      results_.clear();
    }

    // Final
    idle(static_cast<int>(rng_() % 4));
    const bool second = (spec.halves % 2) == 0;
    if (second) {
      fill_buffer(spec.buf, g, bits);
      buf.expected_pass = (remainder_of(bits, spec.poly) == 0);
      pass_order_.push_back(spec.buf);
    } else {
      buf.expected_pass = live_pass;
    }
    buf.second_pass = second;
    top_->final_valid = 1;
    top_->final_buf = spec.buf;
    top_->final_second_pass = second;
    buf.final_cycle = cycle_count_;
    buf.phase = BufPhase::kAwaiting;
    cycle();
  }

  VerilatedContext ctx_;
  std::mt19937_64 rng_;
  std::unique_ptr<Vhtd_crc_tb> top_;
  uint64_t cycle_count_ = 0;
  int passed_ = 0;
  int failed_ = 0;
  int buf_turn_ = 0;
  BufState bufs_[2];
  std::deque<int> pass_order_;
  std::vector<std::pair<uint64_t, bool>> results_;
  bool read_pending_ = false;
  int read_buf_ = 0;
  int read_addr_ = 0;
  int releasing_ = -1;
  uint64_t reads_ = 0;
  int live_outcomes_[2] = {0, 0};
  int outcomes_[2][2] = {{0, 0}, {0, 0}};
};

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1000u * kLanes + TB_WINDOW_LEN;
  int jobs = 40;
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::strtoull(arg.c_str() + 6, nullptr, 10);
    if (arg.rfind("+jobs=", 0) == 0) jobs = std::atoi(arg.c_str() + 6);
  }
  std::printf("htd_crc S=%d W=%d seed %llu\n", kLanes, TB_WINDOW_LEN, static_cast<unsigned long long>(seed));

  Bench bench(seed, argc, argv);
  bench.reset();
  bench.directed();
  bench.back_to_back();
  bench.random_jobs(jobs);
  bench.drain();
  return bench.finish();
}
