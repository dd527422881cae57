#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vhtd_agu_perm_tb.h"
#include "verilated.h"

#ifndef HTD_NUM_SISO
#define HTD_NUM_SISO 16
#endif
#ifndef HTD_WINDOW_LEN
#define HTD_WINDOW_LEN 32
#endif
#ifndef HTD_LLR_WIDTH
#define HTD_LLR_WIDTH 6
#endif

namespace {

// BUILD CONSTANTS
constexpr int kLanes = HTD_NUM_SISO;
constexpr int kLaneBits = kLanes == 4 ? 2 : (kLanes == 8 ? 3 : 4);
constexpr int kEntryBits = HTD_LLR_WIDTH + 8 + 1;
constexpr uint32_t kEntryMask = (1u << kEntryBits) - 1;
constexpr int kRowsMax = 6144 / kLanes / 2;
constexpr int kWinSteps = HTD_WINDOW_LEN / 2;
constexpr int kIssueLatency = 2;  // ctrl_half_start to the first issue
constexpr int kReadLatency = 3;
constexpr int kWriteLatency = 3;
constexpr int kSetupLimit = 32;
constexpr uint32_t kSisoMark = 0x2A55 & kEntryMask;  // lane data returned by the SISO model

static_assert(HTD_NUM_SISO == 4 || HTD_NUM_SISO == 8 || HTD_NUM_SISO == 16, "NUM_SISO");

// BIT ACCESS ON VERILATOR PORTS
template <typename T>
uint64_t get_bits(const T& value, int lsb, int width) {
  if constexpr (std::is_integral_v<T>) {
    return (static_cast<uint64_t>(value) >> lsb) & ((width == 64) ? ~0ull : ((1ull << width) - 1));
  } else {
    uint64_t result = 0;
    for (int bit = 0; bit < width; ++bit) {
      const int index = lsb + bit;
      result |= static_cast<uint64_t>((value[index / 32] >> (index % 32)) & 1u) << bit;
    }
    return result;
  }
}

template <typename T>
void set_bits(T& value, int lsb, int width, uint64_t field) {
  if constexpr (std::is_integral_v<T>) {
    const uint64_t mask = ((width == 64) ? ~0ull : ((1ull << width) - 1)) << lsb;
    uint64_t word = static_cast<uint64_t>(value);
    word = (word & ~mask) | ((field << lsb) & mask);
    value = static_cast<T>(word);
  } else {
    for (int bit = 0; bit < width; ++bit) {
      const int index = lsb + bit;
      const uint32_t one = 1u << (index % 32);
      if ((field >> bit) & 1u) {
        value[index / 32] |= one;
      } else {
        value[index / 32] &= ~one;
      }
    }
  }
}

// CODE ARITHMETIC, INDEPENDENT OF THE RTL
struct Code {
  int64_t k = 0;
  int64_t f1 = 0;
  int64_t f2 = 0;
  int parallel = 1;  // P
  int log2p = 0;
  int64_t seg = 0;  // M
  int steps = 0;    // L

  int64_t pi(int64_t index) const { return (f1 * index + f2 * index * index) % k; }
};

Code make_code(int64_t k, int64_t f1, int64_t f2) {
  Code code;
  code.k = k;
  code.f1 = f1;
  code.f2 = f2;
  for (int log2p = 0; (1 << log2p) <= kLanes; ++log2p) {
    const int64_t p = 1 << log2p;
    if (k % p == 0 && (k / p) % 2 == 0 && k / p >= 32) {
      code.parallel = static_cast<int>(p);
      code.log2p = log2p;
    }
  }
  code.seg = k / code.parallel;
  code.steps = static_cast<int>(code.seg / 2);
  return code;
}

bool is_permutation(const Code& code) {
  std::vector<bool> seen(code.k, false);
  for (int64_t i = 0; i < code.k; ++i) {
    const int64_t target = code.pi(i);
    if (seen[target]) return false;
    seen[target] = true;
  }
  return true;
}

std::vector<int64_t> legal_sizes() {
  std::vector<int64_t> sizes;
  for (int64_t k = 40; k <= 512; k += 8) sizes.push_back(k);
  for (int64_t k = 528; k <= 1024; k += 16) sizes.push_back(k);
  for (int64_t k = 1056; k <= 2048; k += 32) sizes.push_back(k);
  for (int64_t k = 2112; k <= 6144; k += 64) sizes.push_back(k);
  return sizes;
}

int64_t gcd(int64_t a, int64_t b) {
  while (b != 0) {
    const int64_t t = a % b;
    a = b;
    b = t;
  }
  return a;
}

int64_t radical(int64_t n) {
  int64_t result = 1;
  for (int64_t prime = 2; prime * prime <= n; ++prime) {
    if (n % prime == 0) {
      result *= prime;
      while (n % prime == 0) n /= prime;
    }
  }
  return (n > 1) ? result * n : result;
}

// Position of lane p in step t, natural or interleaved
int64_t lane_position(const Code& code, bool interleaved, int lane, int step, int parity) {
  const int64_t index = lane * code.seg + 2 * step + parity;
  return interleaved ? code.pi(index) : index;
}

// TEST CASE
struct Case {
  int64_t k;
  int64_t f1;
  int64_t f2;
  bool flush;
  std::string origin;
};

struct ReadExpect {
  uint64_t due;
  int step;
  bool last;
  uint32_t even[kLanes];
  uint32_t odd[kLanes];
};

struct WriteExpect {
  uint64_t due;
  bool last;
  int row_even;
  int row_odd;
  uint32_t even[kLanes];  // indexed by bank
  uint32_t odd[kLanes];
};

class Bench {
 public:
  explicit Bench(int argc, char** argv) : context_(new VerilatedContext), top_() {
    context_->commandArgs(argc, argv);
    context_->errorLimit(1000000);
    top_.reset(new Vhtd_agu_perm_tb{context_.get()});
  }

  ~Bench() { top_->final(); }

  int assertion_errors() const { return context_->errorCount(); }

  // Called once, so rst_n falls at time zero.
  void reset() {
    clear_inputs();
    top_->clk = 0;
    top_->rst_n = 1;
    top_->eval();
    top_->rst_n = 0;
    for (int i = 0; i < 4; ++i) tick();
    top_->rst_n = 1;
    tick();
  }

  // Runs one job with a natural and an interleaved half and returns the number of mismatches.
  int run_case(const Case& test, std::mt19937& random) {
    errors_ = 0;
    code_ = make_code(test.k, test.f1, test.f2);
    bijective_ = is_permutation(code_);
    label_ = test.origin + " K=" + std::to_string(test.k) + " f1=" + std::to_string(test.f1) +
             " f2=" + std::to_string(test.f2);

    start_job();
    run_half(false, -1, random);
    if (test.flush) {
      std::uniform_int_distribution<int> pick(1, code_.steps - 1);
      run_half(true, pick(random), random);
    }
    run_half(true, -1, random);
    return errors_;
  }

 private:
  // CLOCK AND PORTS
  void tick() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    ++cycle_;
  }

  void clear_inputs() {
    top_->job_start = 0;
    top_->half_start = 0;
    top_->half_interleaved = 0;
    top_->dp_flush = 0;
    top_->out_valid = 0;
    top_->out_last = 0;
    top_->out_step = 0;
    for (int lane = 0; lane < kLanes; ++lane) {
      set_bits(top_->mem_row_even, lane * kEntryBits, kEntryBits, 0);
      set_bits(top_->mem_row_odd, lane * kEntryBits, kEntryBits, 0);
      set_bits(top_->out_lane_even, lane * kEntryBits, kEntryBits, 0);
      set_bits(top_->out_lane_odd, lane * kEntryBits, kEntryBits, 0);
    }
  }

  void fail(const std::string& what) {
    if (errors_ < 5) {
      std::printf("FAIL %s cycle %llu: %s\n", label_.c_str(), static_cast<unsigned long long>(cycle_),
                  what.c_str());
    }
    ++errors_;
  }

  // JOB SETUP
  void start_job() {
    if (!top_->agu_ready) fail("agu_ctrl_ready low before job start");
    top_->job_k = code_.k;
    top_->job_f1 = code_.f1;
    top_->job_f2 = code_.f2;
    top_->job_log2p = code_.log2p;
    top_->job_seg_len = code_.seg;
    top_->job_last_step = code_.steps - 1;
    top_->job_start = 1;
    tick();
    top_->job_start = 0;
    if (top_->agu_ready) fail("agu_ctrl_ready high right after job start");
    int waited = 0;
    while (!top_->agu_ready && waited <= kSetupLimit) {
      if (top_->issue_valid) fail("issue during job setup");
      tick();
      ++waited;
    }
    if (!top_->agu_ready) fail("job setup did not finish");
  }

  // MEMORY MODEL
  // Every position and the spare banks above P hold a distinct tag.
  void fill_memory(std::mt19937& random) {
    const uint32_t seed = random() & kEntryMask;
    for (int parity = 0; parity < 2; ++parity) {
      for (int bank = 0; bank < kLanes; ++bank) {
        for (int row = 0; row < kRowsMax; ++row) {
          const uint32_t place = static_cast<uint32_t>((bank * kRowsMax + row) * 2 + parity);
          memory_[parity][bank][row] = (place * 0x9E5u + seed) & kEntryMask;
          original_[parity][bank][row] = memory_[parity][bank][row];
          written_[parity][bank][row] = 0;
        }
      }
    }
  }

  uint32_t memory_at(int parity, int64_t position) const {
    const int bank = static_cast<int>(position / code_.seg);
    const int row = static_cast<int>((position % code_.seg) / 2);
    return memory_[parity][bank][row];
  }

  // HALF
  void run_half(bool interleaved, int flush_step, std::mt19937& random) {
    fill_memory(random);
    reads_.clear();
    writes_.clear();
    std::vector<std::array<uint32_t, kLanes>> returned_even(code_.steps);
    std::vector<std::array<uint32_t, kLanes>> returned_odd(code_.steps);
    std::deque<std::pair<int, uint64_t>> emit_queue;  // step and earliest cycle
    std::uniform_int_distribution<int> gap_pick(0, 3);

    int issued = 0;
    int read_count = 0;
    int emitted = 0;
    int written = 0;
    // rows of an issue reach the network one cycle later
    bool rows_next = false;
    bool rows_now = false;
    int next_step = 0;
    int next_row_even = 0;
    int next_row_odd = 0;
    int now_step = 0;
    int now_row_even = 0;
    int now_row_odd = 0;
    bool flushed = false;
    uint64_t flush_cycle = 0;

    top_->half_interleaved = interleaved;
    top_->half_start = 1;
    const uint64_t start_cycle = cycle_;
    tick();
    top_->half_start = 0;

    const uint64_t limit = cycle_ + code_.steps + 4 * kWinSteps + 64;
    while (cycle_ < limit) {
      const uint64_t now = cycle_;
      bool flush_now = false;

      // issue
      if (top_->issue_valid) {
        if (flushed) {
          fail("issue after flush");
        } else if (issued >= code_.steps) {
          fail("issue beyond the last step");
        } else {
          if (issued == 0 && now != start_cycle + kIssueLatency) {
            fail("first issue " + std::to_string(now - start_cycle) + " cycles after half start");
          }
          check_issue(interleaved, issued);
          rows_next = true;
          next_step = issued;
          next_row_even = static_cast<int>(top_->issue_row_even);
          next_row_odd = static_cast<int>(top_->issue_row_odd);
          if (issued == flush_step) {
            flush_now = true;
          }
          ++issued;
        }
      } else if (!flushed && issued > 0 && issued < code_.steps) {
        fail("gap in the issue sequence");
      }

      // read
      const bool read_due = !reads_.empty() && reads_.front().due == now;
      if (top_->read_valid) {
        if (!read_due) {
          fail("unexpected read output");
        } else {
          const ReadExpect& expect = reads_.front();
          if (static_cast<int>(top_->read_step) != expect.step || (top_->read_last != 0) != expect.last) {
            fail("read step or last mismatch at step " + std::to_string(expect.step));
          }
          for (int lane = 0; lane < kLanes; ++lane) {
            const uint32_t even = get_bits(top_->read_lane_even, lane * kEntryBits, kEntryBits);
            const uint32_t odd = get_bits(top_->read_lane_odd, lane * kEntryBits, kEntryBits);
            if (even != expect.even[lane] || odd != expect.odd[lane]) {
              fail("lane " + std::to_string(lane) + " read wrong data at step " + std::to_string(expect.step));
            }
            returned_even[expect.step][lane] = even ^ kSisoMark;
            returned_odd[expect.step][lane] = odd ^ kSisoMark;
          }
          ++read_count;
          const int step = expect.step;
          const bool window_end = ((step + 1) % kWinSteps == 0) || (step == code_.steps - 1);
          if (window_end && !flushed && !flush_now) {
            const int window_start = step - (step % kWinSteps);
            const uint64_t earliest = now + 1 + gap_pick(random);
            for (int s = step; s >= window_start; --s) emit_queue.emplace_back(s, earliest);
          }
          reads_.pop_front();
        }
      } else if (read_due) {
        fail("missing read output for step " + std::to_string(reads_.front().step));
        reads_.pop_front();
      }

      // write-back
      const bool write_due = !writes_.empty() && writes_.front().due == now;
      if (top_->write_valid) {
        if (!write_due) {
          fail("unexpected write-back");
        } else {
          check_write(writes_.front());
          writes_.pop_front();
          ++written;
        }
      } else if (write_due) {
        fail("missing write-back");
        writes_.pop_front();
      }

      // inputs of this cycle
      clear_inputs();
      if (rows_now && !flushed) {
        drive_rows(interleaved, now_step, now_row_even, now_row_odd);
      }
      rows_now = rows_next;
      now_step = next_step;
      now_row_even = next_row_even;
      now_row_odd = next_row_odd;
      rows_next = false;
      if (!emit_queue.empty() && now >= emit_queue.front().second && !flushed) {
        const int step = emit_queue.front().first;
        emit_queue.pop_front();
        ++emitted;
        drive_output(interleaved, step, emitted == code_.steps, returned_even[step], returned_odd[step],
                     !flush_now);
      }
      if (flush_now) {
        top_->dp_flush = 1;
        flushed = true;
        flush_cycle = now;
        emit_queue.clear();
        while (!reads_.empty() && reads_.back().due > now) reads_.pop_back();
        while (!writes_.empty() && writes_.back().due > now) writes_.pop_back();
      }
      tick();

      if (!flushed && written == code_.steps && reads_.empty() && writes_.empty()) break;
      if (flushed && now >= flush_cycle + 8) break;
    }
    clear_inputs();

    if (flushed) {
      for (int i = 0; i < 4; ++i) {
        if (top_->issue_valid || top_->read_valid || top_->write_valid) fail("valid output after flush");
        tick();
      }
      return;
    }
    if (issued != code_.steps) fail("issued " + std::to_string(issued) + " steps");
    if (read_count != code_.steps) fail("read " + std::to_string(read_count) + " steps");
    if (written != code_.steps) fail("wrote back " + std::to_string(written) + " steps");
    check_memory(interleaved);
    for (int i = 0; i < 3; ++i) {
      if (top_->issue_valid || top_->read_valid || top_->write_valid) fail("valid output after the half");
      tick();
    }
  }

  void check_issue(bool interleaved, int step) {
    if (static_cast<int>(top_->issue_step) != step) {
      fail("issue step " + std::to_string(top_->issue_step) + " expected " + std::to_string(step));
    }
    if ((top_->issue_last != 0) != (step == code_.steps - 1)) fail("issue last flag at step " + std::to_string(step));
    const int64_t row_even = top_->issue_row_even;
    const int64_t row_odd = top_->issue_row_odd;
    for (int lane = 0; lane < kLanes; ++lane) {
      const int64_t bank_even = get_bits(top_->issue_bank_even, lane * kLaneBits, kLaneBits);
      const int64_t bank_odd = get_bits(top_->issue_bank_odd, lane * kLaneBits, kLaneBits);
      if (lane < code_.parallel) {
        const int64_t expect_even = lane_position(code_, interleaved, lane, step, 0);
        const int64_t expect_odd = lane_position(code_, interleaved, lane, step, 1);
        if (bank_even * code_.seg + 2 * row_even != expect_even) {
          fail("lane " + std::to_string(lane) + " step " + std::to_string(step) + " even position " +
               std::to_string(bank_even * code_.seg + 2 * row_even) + " expected " + std::to_string(expect_even));
        }
        if (bank_odd * code_.seg + 2 * row_odd + 1 != expect_odd) {
          fail("lane " + std::to_string(lane) + " step " + std::to_string(step) + " odd position " +
               std::to_string(bank_odd * code_.seg + 2 * row_odd + 1) + " expected " + std::to_string(expect_odd));
        }
      } else if (bank_even != lane || bank_odd != lane) {
        fail("spare lane " + std::to_string(lane) + " not on its own bank");
      }
    }
  }

  // Rows as the extrinsic memory presents them, and the values each lane must receive
  void drive_rows(bool interleaved, int step, int row_even, int row_odd) {
    ReadExpect expect{};
    expect.due = cycle_ + kReadLatency - 1;
    expect.step = step;
    expect.last = (step == code_.steps - 1);
    const bool rows_legal = row_even < code_.steps && row_odd < code_.steps;
    if (!rows_legal) fail("issued row outside the bank");
    for (int bank = 0; bank < kLanes; ++bank) {
      const uint32_t even = rows_legal ? memory_[0][bank][row_even] : 0;
      const uint32_t odd = rows_legal ? memory_[1][bank][row_odd] : 0;
      set_bits(top_->mem_row_even, bank * kEntryBits, kEntryBits, even);
      set_bits(top_->mem_row_odd, bank * kEntryBits, kEntryBits, odd);
    }
    const int spare_row_even = static_cast<int>((lane_position(code_, interleaved, 0, step, 0) % code_.seg) / 2);
    const int spare_row_odd = static_cast<int>((lane_position(code_, interleaved, 0, step, 1) % code_.seg) / 2);
    for (int lane = 0; lane < kLanes; ++lane) {
      if (lane < code_.parallel) {
        expect.even[lane] = memory_at(0, lane_position(code_, interleaved, lane, step, 0));
        expect.odd[lane] = memory_at(1, lane_position(code_, interleaved, lane, step, 1));
      } else {
        expect.even[lane] = memory_[0][lane][spare_row_even];
        expect.odd[lane] = memory_[1][lane][spare_row_odd];
      }
    }
    reads_.push_back(expect);
  }

  // SISO output of one step, and where its values must land
  void drive_output(bool interleaved, int step, bool last, const std::array<uint32_t, kLanes>& even,
                    const std::array<uint32_t, kLanes>& odd, bool expect_write) {
    top_->out_valid = 1;
    top_->out_last = last;
    top_->out_step = step;
    WriteExpect expect{};
    expect.due = cycle_ + kWriteLatency;
    expect.last = last;
    expect.row_even = static_cast<int>((lane_position(code_, interleaved, 0, step, 0) % code_.seg) / 2);
    expect.row_odd = static_cast<int>((lane_position(code_, interleaved, 0, step, 1) % code_.seg) / 2);
    for (int lane = 0; lane < kLanes; ++lane) {
      set_bits(top_->out_lane_even, lane * kEntryBits, kEntryBits, even[lane]);
      set_bits(top_->out_lane_odd, lane * kEntryBits, kEntryBits, odd[lane]);
      int bank_even = lane;
      int bank_odd = lane;
      if (lane < code_.parallel) {
        bank_even = static_cast<int>(lane_position(code_, interleaved, lane, step, 0) / code_.seg);
        bank_odd = static_cast<int>(lane_position(code_, interleaved, lane, step, 1) / code_.seg);
      }
      expect.even[bank_even] = even[lane];
      expect.odd[bank_odd] = odd[lane];
    }
    if (expect_write) writes_.push_back(expect);
  }

  void check_write(const WriteExpect& expect) {
    const int row_even = static_cast<int>(top_->write_row_even);
    const int row_odd = static_cast<int>(top_->write_row_odd);
    if (row_even != expect.row_even || row_odd != expect.row_odd) {
      fail("write-back rows " + std::to_string(row_even) + "/" + std::to_string(row_odd) + " expected " +
           std::to_string(expect.row_even) + "/" + std::to_string(expect.row_odd));
      return;
    }
    if ((top_->write_last != 0) != expect.last) fail("write-back last flag");
    for (int bank = 0; bank < kLanes; ++bank) {
      const uint32_t even = get_bits(top_->write_data_even, bank * kEntryBits, kEntryBits);
      const uint32_t odd = get_bits(top_->write_data_odd, bank * kEntryBits, kEntryBits);
      if (even != expect.even[bank] || odd != expect.odd[bank]) {
        fail("bank " + std::to_string(bank) + " write-back data");
      }
      memory_[0][bank][row_even] = even;
      memory_[1][bank][row_odd] = odd;
      ++written_[0][bank][row_even];
      ++written_[1][bank][row_odd];
    }
  }

  // For a QPP permutation every position is written once with the value read from it.
  void check_memory(bool interleaved) {
    if (interleaved && !bijective_) return;
    for (int parity = 0; parity < 2; ++parity) {
      for (int bank = 0; bank < code_.parallel; ++bank) {
        for (int row = 0; row < code_.steps; ++row) {
          if (written_[parity][bank][row] != 1) {
            fail("position written " + std::to_string(written_[parity][bank][row]) + " times");
            return;
          }
          if (memory_[parity][bank][row] != (original_[parity][bank][row] ^ kSisoMark)) {
            fail("write-back landed away from the position read");
            return;
          }
        }
      }
    }
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vhtd_agu_perm_tb> top_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  Code code_;
  bool bijective_ = false;
  std::string label_;
  uint32_t memory_[2][kLanes][kRowsMax] = {};
  uint32_t original_[2][kLanes][kRowsMax] = {};
  int written_[2][kLanes][kRowsMax] = {};
  std::deque<ReadExpect> reads_;
  std::deque<WriteExpect> writes_;
};

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  std::mt19937 random(0x51D0u + kLanes);

  // CASES
  std::vector<Case> cases = {
      {40, 3, 10, true, "LTE"},      {48, 7, 12, false, "LTE"},    {56, 19, 42, false, "LTE"},
      {64, 7, 16, true, "LTE"},      {72, 7, 18, false, "LTE"},    {1024, 31, 64, true, "LTE"},
      {6144, 263, 480, true, "LTE"},
  };
  int index = 0;
  for (const int64_t k : legal_sizes()) {
    std::uniform_int_distribution<int64_t> half_pick(0, k / 2 - 1);
    cases.push_back({k, 2 * half_pick(random) + 1, 2 * half_pick(random), (index % 8) == 3, "random"});
    int64_t f1 = 2 * half_pick(random) + 1;
    while (gcd(f1, k) != 1) f1 = 2 * half_pick(random) + 1;
    const int64_t step = radical(k);
    std::uniform_int_distribution<int64_t> multiple_pick(0, k / step - 1);
    cases.push_back({k, f1, step * multiple_pick(random), (index % 8) == 6, "qpp"});
    ++index;
  }

  bench.reset();
  int passed = 0;
  int failed = 0;
  for (const Case& test : cases) {
    if (bench.run_case(test, random) == 0) {
      ++passed;
    } else {
      ++failed;
    }
  }
  if (bench.assertion_errors() != 0) {
    std::printf("FAIL %d checker assertion failures\n", bench.assertion_errors());
    ++failed;
  }
  std::printf("S=%d W=%d\n", kLanes, HTD_WINDOW_LEN);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
