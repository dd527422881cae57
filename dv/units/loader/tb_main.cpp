// Unit testbench of htd_llr_loader: ring view, stream driver and decode-side reader.

#include <algorithm>
#include <array>
#include <bitset>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vhtd_llr_loader_tb.h"
#include "Vhtd_llr_loader_tb___024root.h"
#include "verilated.h"

namespace {

constexpr int kSlots = 16;
constexpr int kBeatLlrs = 32;
constexpr int kTailLlrs = 12;
constexpr int kTags = 256;
constexpr int kSyncEdges = 2;

enum Status { kOk = 0, kRejected = 1, kInputError = 2, kAborted = 3 };

struct Job {
  int id = 0;
  int tag = 0;
  int k = 0;
  bool rejected = false;
  bool abort_at_push = false;
  int slot = -1;
  int log2p = 0;
  int p = 1;
  int m = 0;
  std::array<std::vector<int>, 3> plane;
  std::array<int, kTailLlrs> tail{};
};

struct Beat {
  std::array<int, kBeatLlrs> llr{};
  bool sop = false;
  int tag = 0;
  bool last = false;
  int pushes = 0;  // pushes issued before the beat was sent
};

struct Check {
  uint64_t due = 0;
  uint64_t issued = 0;
  const Job* job = nullptr;
  bool first = false;
  bool interleaved = false;
  int step = 0;
};

struct Taken {
  Job* job = nullptr;
  int side = 0;
};

struct Half {
  bool first;
  bool interleaved;
};

// LTE block sizes
std::vector<int> LteSizes() {
  std::vector<int> sizes;
  for (int k = 40; k <= 512; k += 8) sizes.push_back(k);
  for (int k = 528; k <= 1024; k += 16) sizes.push_back(k);
  for (int k = 1056; k <= 2048; k += 32) sizes.push_back(k);
  for (int k = 2112; k <= 6144; k += 64) sizes.push_back(k);
  return sizes;
}

class Bench {
 public:
  Bench(uint32_t seed, int argc, char** argv) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    context_->fatalOnError(false);
    context_->errorLimit(1000000);
    top_ = std::make_unique<Vhtd_llr_loader_tb>(context_.get());
    top_->clk = 0;

    // The model clears a flop only on an edge of its reset, so the synchronizer starts released
    // and the internal reset falls with rst_n at time zero.
    top_->rootp->htd_llr_loader_tb__DOT__u_reset_sync__DOT__sync_q = 0x3;
    top_->rst_n = 1;
    top_->eval();
    top_->rst_n = 0;
    top_->eval();
    num_siso_ = top_->cfg_num_siso;
    llr_width_ = top_->cfg_llr_width;
  }

  ~Bench() { top_->final(); }

  // TEST RESULT
  int errors() const { return errors_; }
  bool assertions_failed() const { return context_->errorCount() != 0 || context_->gotError(); }

  void Fail(const char* format, ...) {
    ++errors_;
    if (errors_ > 20) return;
    va_list args;
    va_start(args, format);
    std::printf("  error at cycle %llu: ", static_cast<unsigned long long>(cycle_));
    std::vprintf(format, args);
    std::printf("\n");
    va_end(args);
  }

  void Expect(bool condition, const char* what) {
    if (!condition) Fail("%s", what);
  }

  // RANDOM
  int Random(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }
  bool Chance(int percent) { return Random(0, 99) < percent; }

  int RandomLlr() {
    int low = -(1 << (llr_width_ - 1));
    int high = (1 << (llr_width_ - 1)) - 1;
    return Chance(5) ? low : Random(low, high);
  }

  int Saturate(int value) const {
    int max = (1 << (llr_width_ - 1)) - 1;
    return value < -max ? -max : value;
  }

  int RandomK() {
    static const std::vector<int> sizes = LteSizes();
    return sizes[Random(0, static_cast<int>(sizes.size()) - 1)];
  }

  // JOBS AND PACKETS
  Job* NewJob(int tag, int k, bool rejected = false) {
    auto job = std::make_unique<Job>();
    job->id = static_cast<int>(jobs_.size());
    job->tag = tag;
    job->k = k;
    job->rejected = rejected;
    // Largest power of two P up to S with K/P even and at least 32.
    job->p = 1;
    job->log2p = 0;
    for (int log2p = 1; (1 << log2p) <= num_siso_; ++log2p) {
      int p = 1 << log2p;
      if (k % p == 0 && (k / p) % 2 == 0 && k / p >= 32) {
        job->p = p;
        job->log2p = log2p;
      }
    }
    job->m = k / job->p;
    for (auto& plane : job->plane) {
      plane.resize(k);
      for (int& value : plane) value = RandomLlr();
    }
    for (int& value : job->tail) value = RandomLlr();
    jobs_.push_back(std::move(job));
    return jobs_.back().get();
  }

  int PacketBeats(const Job* job) const { return 3 * ((job->k + 31) / 32) + 1; }

  std::vector<Beat> Packet(const Job* job) {
    std::vector<Beat> beats;
    int per_plane = (job->k + 31) / 32;
    for (int pl = 0; pl < 3; ++pl) {
      for (int n = 0; n < per_plane; ++n) {
        Beat beat;
        for (int j = 0; j < kBeatLlrs; ++j) {
          int e = 32 * n + j;
          beat.llr[j] = e < job->k ? job->plane[pl][e] : RandomLlr();
        }
        beat.tag = job->tag;
        beats.push_back(beat);
      }
    }
    Beat tail;
    for (int j = 0; j < kBeatLlrs; ++j) tail.llr[j] = j < kTailLlrs ? job->tail[j] : RandomLlr();
    tail.tag = job->tag;
    tail.last = true;
    beats.push_back(tail);
    beats.front().sop = true;
    return beats;
  }

  Beat JunkBeat(int tag, bool sop, bool last) {
    Beat beat;
    for (int& value : beat.llr) value = RandomLlr();
    beat.tag = tag;
    beat.sop = sop;
    beat.last = last;
    return beat;
  }

  size_t Pending() const { return stream_.size(); }
  bool JobValid() const { return top_->job_valid; }
  bool Ready() const { return top_->llr_tready; }

  void Send(const std::vector<Beat>& beats) {
    for (const Beat& beat : beats) {
      stream_.push_back(beat);
      stream_.back().pushes = pushes_issued_;
    }
  }

  // RING
  // A push takes a slot at once, and is driven to the ring in a later cycle,
  // one per cycle. The ring's flags and tail change at the edge that ends that
  // cycle.
  int Queued() const { return static_cast<int>(pushes_.size()); }
  bool RingFull() const { return ((ring_tail_ + Queued() - ring_head_) & 31) == kSlots; }

  void Push(Job* job) {
    if (RingFull()) {
      Fail("test pushes into a full ring");
      return;
    }
    int slot = (ring_tail_ + Queued()) & (kSlots - 1);
    job->slot = slot;
    ring_job_[slot] = job;
    pushes_.push_back(job);
    ++pushes_issued_;
  }

  // An abort of a job not yet in the ring is written right after its push.
  void Abort(Job* job) {
    if (job->slot < 0 || ring_job_[job->slot] != job) return;
    if (std::find(pushes_.begin(), pushes_.end(), job) != pushes_.end()) {
      job->abort_at_push = true;
    } else if (!ring_done_[job->slot]) {
      ring_abort_[job->slot] = true;
    }
  }

  // The ring state after the edge of the driven push. A push with a reserved
  // tag is rejected, as the register file does.
  void WritePush() {
    if (!push_driven_) return;
    push_driven_ = false;
    Job* job = pushes_.front();
    pushes_.pop_front();
    int slot = job->slot;
    ring_tag_[slot] = job->tag;
    ring_log2p_[slot] = job->log2p;
    ring_seg_len_[slot] = job->m;
    ring_done_[slot] = job->rejected;
    ring_abort_[slot] = job->abort_at_push && !job->rejected;
    ring_tail_ = (ring_tail_ + 1) & 31;
    ++pushes_written_;
  }

  void Retire() {
    while (ring_head_ != ring_tail_ && ring_done_[ring_head_ & (kSlots - 1)]) {
      int slot = ring_head_ & (kSlots - 1);
      ring_job_[slot] = nullptr;
      ring_head_ = (ring_head_ + 1) & 31;
    }
  }

  // RESET
  // Returns once the internal reset is released, which must happen on the
  // second edge after rst_n rises.
  void Reset(int cycles) {
    top_->rst_n = 0;
    for (int i = 0; i < cycles; ++i) Cycle();
    top_->rst_n = 1;
    for (int edge = 0; edge < kSyncEdges; ++edge) {
      if (top_->rst_n_sync) Fail("internal reset released after %d edges", edge);
      Cycle();
    }
    if (!top_->rst_n_sync) Fail("internal reset not released after %d edges", kSyncEdges);
  }

  void ResetRing() {
    reserved_.reset();
    ring_head_ = 0;
    ring_tail_ = 0;
    pushes_.clear();
    push_driven_ = false;
    pushes_written_ = pushes_issued_;
    for (int i = 0; i < kSlots; ++i) {
      ring_job_[i] = nullptr;
      ring_tag_[i] = 0;
      ring_log2p_[i] = 0;
      ring_seg_len_[i] = 0;
      ring_done_[i] = false;
      ring_abort_[i] = false;
    }
    taken_.clear();
    checks_.clear();
    active_ = false;
    tail_job_ = nullptr;
    next_side_ = 0;
  }

  // STIMULUS POLICY
  int gap_percent_ = 0;
  int take_percent_ = 100;
  bool take_blocked_ = false;
  bool flush_test_ = false;
  std::vector<Half> halves_ = {{true, false}, {false, true}, {false, false}};

  // OBSERVED EVENTS
  // The ring applies each loader event in the cycle in which it is seen, and
  // completes an input error ABORTED when an abort has marked the slot.
  struct LoaderFinish {
    int slot;
    int status;
    bool queued;
    uint64_t cycle;
  };
  std::vector<LoaderFinish> loader_finishes_;  // as the loader reports them
  std::vector<std::pair<int, int>> finishes_;  // slot, status as the ring completes the job
  std::vector<int> reserves_;
  std::vector<int> frees_;
  int free_alls_ = 0;
  std::vector<std::pair<int, int>> handovers_;  // job id, side
  int unknowns_ = 0;
  std::vector<uint64_t> unknown_cycles_;
  std::vector<std::pair<int, int>> reserve_and_free_;  // reserved tag, freed tag of one event
  uint64_t accepted_ = 0;
  std::vector<uint64_t> accept_cycles_;
  std::vector<std::function<bool()>> triggers_;  // removed once they return true

  uint64_t cycle() const { return cycle_; }
  bool Reserved(int tag) const { return reserved_[static_cast<size_t>(tag)]; }
  bool StreamIdle() const { return stream_.empty() && !stream_valid_; }
  bool ReaderIdle() const { return taken_.empty() && !active_ && checks_.empty(); }

  // One clock cycle: drive, settle, sample, clock edge.
  void Cycle() {
    Drive();
    top_->eval();
    Sample();
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    ++cycle_;
    context_->timeInc(1);
    for (int slot : finished_now_) ring_done_[slot] = true;
    finished_now_.clear();
    WritePush();
    Retire();
    for (size_t i = 0; i < triggers_.size();) {
      if (triggers_[i]()) {
        triggers_.erase(triggers_.begin() + static_cast<long>(i));
      } else {
        ++i;
      }
    }
  }

  bool RunUntil(const std::function<bool()>& done, int limit) {
    for (int i = 0; i < limit; ++i) {
      if (done()) return true;
      Cycle();
    }
    Fail("timeout after %d cycles", limit);
    return false;
  }

  // Runs until the stream is sent, every loaded job is read back and nothing
  // has happened for a while.
  void Drain(int limit = 400000) {
    int quiet = 0;
    uint64_t seen = accepted_;
    for (int i = 0; i < limit; ++i) {
      bool idle = StreamIdle() && ReaderIdle() && !top_->job_valid && accepted_ == seen;
      quiet = idle ? quiet + 1 : 0;
      seen = accepted_;
      if (quiet == 64) return;
      Cycle();
    }
    Fail("timeout after %d cycles", limit);
  }

 private:
  void SetData(const Beat& beat) {
    for (int w = 0; w < kDataWords; ++w) data_words_[w] = 0;
    for (int j = 0; j < kBeatLlrs; ++j) {
      uint32_t value = static_cast<uint32_t>(beat.llr[j]) & ((1u << llr_width_) - 1);
      for (int b = 0; b < llr_width_; ++b) {
        int bit = j * llr_width_ + b;
        if ((value >> b) & 1u) data_words_[bit / 32] |= 1u << (bit % 32);
      }
    }
    for (int w = 0; w < (kBeatLlrs * llr_width_ + 31) / 32; ++w) top_->llr_tdata[w] = data_words_[w];
  }

  // Tag that the event of this cycle reserves, or -1. The ring also reserves
  // the tag of a queued job whose input error meets an abort.
  int EventReservation() const {
    bool meets_abort = top_->finish_valid && top_->finish_queued &&
                       top_->finish_status == kInputError && ring_abort_[top_->finish_slot];
    return (top_->reserve_valid || meets_abort) ? top_->reserve_tag : -1;
  }

  int Signed(int raw) const {
    int mask = (1 << llr_width_) - 1;
    raw &= mask;
    return raw >= (1 << (llr_width_ - 1)) ? raw - (1 << llr_width_) : raw;
  }

  void Drive() {
    // Ring view
    for (int i = 0; i < kSlots; ++i) {
      top_->slot_tag[i] = ring_tag_[i];
      top_->slot_log2p[i] = ring_log2p_[i];
      top_->slot_seg_len[i] = ring_seg_len_[i];
    }
    top_->push_valid = 0;
    if (!pushes_.empty()) {
      Job* job = pushes_.front();
      if (reserved_[static_cast<size_t>(job->tag)] || EventReservation() == job->tag) {
        job->rejected = true;
      }
      top_->push_valid = 1;
      top_->push_slot = job->slot;
      top_->push_tag = job->tag;
      top_->push_log2p = job->log2p;
      top_->push_seg_len = job->m;
      push_driven_ = true;
    }
    uint32_t done = 0;
    uint32_t abort = 0;
    for (int i = 0; i < kSlots; ++i) {
      done |= static_cast<uint32_t>(ring_done_[i]) << i;
      abort |= static_cast<uint32_t>(ring_abort_[i]) << i;
    }
    top_->slot_done = done;
    top_->slot_abort = abort;
    for (int w = 0; w < kTags / 32; ++w) {
      uint32_t word = 0;
      for (int b = 0; b < 32; ++b) word |= static_cast<uint32_t>(reserved_[32 * w + b]) << b;
      top_->tag_reserved[w] = word;
    }
    top_->q_tail = ring_tail_;
    top_->noise = static_cast<uint32_t>(rng_());

    // Stream, held until accepted. A beat sent after a push waits until the
    // push is in the ring.
    if (!stream_valid_ && !stream_.empty() && stream_.front().pushes <= pushes_written_ &&
        !Chance(gap_percent_)) {
      stream_valid_ = true;
    }
    top_->llr_tvalid = stream_valid_;
    if (stream_valid_) {
      const Beat& beat = stream_.front();
      SetData(beat);
      top_->llr_tuser = (beat.sop ? 0x100 : 0) | (beat.tag & 0xff);
      top_->llr_tlast = beat.last;
    }

    // Controller
    top_->job_ready = !take_blocked_ && Chance(take_percent_);
    top_->release_valid = 0;
    top_->issue_valid = 0;
    top_->dp_flush = 0;
    DriveReader();
  }

  void DriveReader() {
    if (!active_) {
      if (taken_.empty()) return;
      active_ = true;
      current_ = taken_.front();
      half_index_ = 0;
      step_ = 0;
      gap_ = Random(2, 8);
      flush_at_ = flush_test_ ? Random(1, current_.job->m / 2) : -1;
      top_->cfg_side = current_.side;
    }
    const Job* job = current_.job;
    if (gap_ > 0) {
      --gap_;
      return;
    }
    if (half_index_ == static_cast<int>(halves_.size())) {
      if (!checks_.empty()) return;
      top_->release_valid = 1;
      top_->release_side = current_.side;
      finished_now_.push_back(job->slot);
      taken_.pop_front();
      active_ = false;
      return;
    }
    const Half& half = halves_[half_index_];
    top_->half_first = half.first;
    top_->half_interleaved = half.interleaved;
    if (step_ == flush_at_) {
      // Stop the half, flush the read pipeline and restart it from step 0.
      top_->dp_flush = 1;
      for (size_t i = 0; i < checks_.size();) {
        if (checks_[i].issued + 1 >= cycle_) {
          checks_.erase(checks_.begin() + static_cast<long>(i));
        } else {
          ++i;
        }
      }
      flush_at_ = -1;
      step_ = 0;
      gap_ = Random(1, 4);
      return;
    }
    top_->issue_valid = 1;
    top_->issue_step = step_;
    checks_.push_back({cycle_ + 3, cycle_, job, half.first, half.interleaved, step_});
    ++step_;
    if (step_ == job->m / 2) {
      step_ = 0;
      ++half_index_;
      gap_ = Random(1, 6);
    }
  }

  void Sample() {
    // Reset behaviour
    if (!top_->rst_n_sync) {
      if (top_->llr_tready) Fail("llr_tready high in reset");
      return;
    }

    // Stream handshake
    if (stream_valid_ && top_->llr_tready) {
      stream_.pop_front();
      stream_valid_ = false;
      ++accepted_;
      accept_cycles_.push_back(cycle_);
    }

    // Ring events
    int reserve_tag = EventReservation();
    if (top_->finish_valid) {
      int slot = top_->finish_slot;
      int status = top_->finish_status;
      bool queued = top_->finish_queued;
      loader_finishes_.push_back({slot, status, queued, cycle_});
      if (status == kInputError && ring_abort_[slot]) status = kAborted;
      finishes_.push_back({slot, status});
      if (top_->finish_halves != 0 || top_->finish_crc_pass || top_->finish_stop != 0) {
        Fail("finish of slot %d with nonzero halves, CRC or stop", slot);
      }
      if (ring_job_[slot] != nullptr && top_->reserve_tag != ring_job_[slot]->tag) {
        Fail("finish of slot %d carries tag 0x%02x, job tag 0x%02x", slot, top_->reserve_tag,
             ring_job_[slot]->tag);
      }
      finished_now_.push_back(slot);
    }
    if (reserve_tag >= 0) reserves_.push_back(reserve_tag);
    if (top_->free_valid) frees_.push_back(top_->free_tag);
    if (top_->free_all) ++free_alls_;
    if (top_->unknown_packet) {
      ++unknowns_;
      unknown_cycles_.push_back(cycle_);
    }
    if (reserve_tag >= 0 && top_->free_valid) {
      reserve_and_free_.push_back({reserve_tag, top_->free_tag});
    }

    // Reserved tags as the register file keeps them. A reservation wins over
    // a free of the same tag in one cycle.
    if (top_->free_all) reserved_.reset();
    if (top_->free_valid) reserved_.reset(top_->free_tag);
    if (reserve_tag >= 0) reserved_.set(static_cast<size_t>(reserve_tag));

    // Hand-over
    if (top_->job_valid && top_->job_ready) {
      int slot = top_->job_slot;
      int side = top_->job_side;
      Job* job = ring_job_[slot];
      if (job == nullptr) {
        Fail("hand-over of empty slot %d", slot);
      } else {
        handovers_.push_back({job->id, side});
        taken_.push_back({job, side});
      }
      if (side != next_side_) Fail("hand-over on side %d, expected %d", side, next_side_);
      next_side_ ^= 1;
    }

    // Tail registers of the side decoded in the last cycle
    if (tail_job_ != nullptr) {
      for (int i = 0; i < kTailLlrs; ++i) {
        int got = Signed(top_->tail[i]);
        int want = Saturate(tail_job_->tail[i]);
        if (got != want) {
          Fail("job %d tail LLR %d is %d, expected %d", tail_job_->id, i, got, want);
          break;
        }
      }
    }
    tail_job_ = active_ ? current_.job : nullptr;

    // Read port
    while (!checks_.empty() && checks_.front().due == cycle_) {
      CheckRead(checks_.front());
      checks_.pop_front();
    }
    if (!checks_.empty() && checks_.front().due < cycle_) {
      Fail("read check missed");
      checks_.pop_front();
    }
  }

  void CheckRead(const Check& check) {
    const Job* job = check.job;
    const std::vector<int>& par = job->plane[check.interleaved ? 2 : 1];
    for (int p = 0; p < job->p; ++p) {
      int e = p * job->m + 2 * check.step;
      int got_par_even = Signed(top_->chan_par_even[p]);
      int got_par_odd = Signed(top_->chan_par_odd[p]);
      if (got_par_even != Saturate(par[e]) || got_par_odd != Saturate(par[e + 1])) {
        Fail("job %d K=%d lane %d step %d parity (%d,%d), expected (%d,%d)", job->id, job->k, p,
             check.step, got_par_even, got_par_odd, Saturate(par[e]), Saturate(par[e + 1]));
      }
      if (check.first) {
        int got_sys_even = Signed(top_->chan_sys_even[p]);
        int got_sys_odd = Signed(top_->chan_sys_odd[p]);
        if (got_sys_even != Saturate(job->plane[0][e]) ||
            got_sys_odd != Saturate(job->plane[0][e + 1])) {
          Fail("job %d K=%d lane %d step %d systematic (%d,%d), expected (%d,%d)", job->id, job->k,
               p, check.step, got_sys_even, got_sys_odd, Saturate(job->plane[0][e]),
               Saturate(job->plane[0][e + 1]));
        }
      }
      ++read_checks_;
    }
  }

  static constexpr int kDataWords = 8;

  std::mt19937 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vhtd_llr_loader_tb> top_;
  int num_siso_ = 16;
  int llr_width_ = 6;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  std::array<uint32_t, kDataWords> data_words_{};
  std::vector<std::unique_ptr<Job>> jobs_;

  // Ring model
  std::bitset<kTags> reserved_;
  std::array<Job*, kSlots> ring_job_{};
  std::array<int, kSlots> ring_tag_{};
  std::array<int, kSlots> ring_log2p_{};
  std::array<int, kSlots> ring_seg_len_{};
  std::array<bool, kSlots> ring_done_{};
  std::array<bool, kSlots> ring_abort_{};
  int ring_head_ = 0;
  int ring_tail_ = 0;
  std::deque<Job*> pushes_;
  bool push_driven_ = false;
  int pushes_issued_ = 0;
  int pushes_written_ = 0;
  std::vector<int> finished_now_;

  // Stream driver
  std::deque<Beat> stream_;
  bool stream_valid_ = false;

  // Reader
  std::deque<Taken> taken_;
  bool active_ = false;
  Taken current_;
  const Job* tail_job_ = nullptr;
  int half_index_ = 0;
  int step_ = 0;
  int gap_ = 0;
  int flush_at_ = -1;
  std::deque<Check> checks_;
  int next_side_ = 0;

 public:
  long read_checks_ = 0;
};

}  // namespace

namespace {

// EXPECTATIONS
void ExpectEvents(Bench& bench, const std::vector<std::pair<const Job*, int>>& finishes,
                  const std::vector<const Job*>& handovers, const std::vector<int>& reserves,
                  int unknowns, const std::vector<int>& frees, int free_alls) {
  if (bench.finishes_.size() != finishes.size()) {
    bench.Fail("%zu finishes, expected %zu", bench.finishes_.size(), finishes.size());
  } else {
    for (size_t i = 0; i < finishes.size(); ++i) {
      if (bench.finishes_[i].first != finishes[i].first->slot ||
          bench.finishes_[i].second != finishes[i].second) {
        bench.Fail("finish %zu is slot %d status %d, expected slot %d status %d", i,
                   bench.finishes_[i].first, bench.finishes_[i].second, finishes[i].first->slot,
                   finishes[i].second);
      }
    }
  }
  if (bench.handovers_.size() != handovers.size()) {
    bench.Fail("%zu hand-overs, expected %zu", bench.handovers_.size(), handovers.size());
  } else {
    for (size_t i = 0; i < handovers.size(); ++i) {
      if (bench.handovers_[i].first != handovers[i]->id) {
        bench.Fail("hand-over %zu is job %d, expected job %d", i, bench.handovers_[i].first,
                   handovers[i]->id);
      }
    }
  }
  if (bench.reserves_ != reserves) {
    bench.Fail("%zu reservations, expected %zu", bench.reserves_.size(), reserves.size());
  }
  if (bench.unknowns_ != unknowns) {
    bench.Fail("%d unknown-packet pulses, expected %d", bench.unknowns_, unknowns);
  }
  if (bench.frees_ != frees) {
    std::string got;
    std::string want;
    for (int tag : bench.frees_) got += " " + std::to_string(tag);
    for (int tag : frees) want += " " + std::to_string(tag);
    bench.Fail("tags freed:%s, expected:%s", got.c_str(), want.c_str());
  }
  if (bench.free_alls_ != free_alls) {
    bench.Fail("%d frees of every tag, expected %d", bench.free_alls_, free_alls);
  }
}

// The unknown-packet pulse of a stale packet leaves with the ABORTED finish of
// the job whose step met it.
void ExpectStaleInStep(Bench& bench, size_t finish) {
  if (bench.loader_finishes_.size() <= finish || bench.unknown_cycles_.empty()) {
    bench.Fail("no finish %zu or no stale packet to compare", finish);
    return;
  }
  uint64_t step = bench.loader_finishes_[finish].cycle;
  bool met = std::find(bench.unknown_cycles_.begin(), bench.unknown_cycles_.end(), step) !=
             bench.unknown_cycles_.end();
  if (!met) {
    bench.Fail("no stale packet dropped in the step reported in cycle %llu",
               static_cast<unsigned long long>(step));
  }
}

// Pushes the jobs in order as ring slots become free.
void PushWhenFree(Bench& bench, std::vector<Job*> jobs) {
  auto queue = std::make_shared<std::deque<Job*>>(jobs.begin(), jobs.end());
  auto push = [&bench, queue] {
    while (!queue->empty() && !bench.RingFull()) {
      bench.Push(queue->front());
      queue->pop_front();
    }
    return queue->empty();
  };
  if (!push()) bench.triggers_.push_back(push);
}

void Trigger(Bench& bench, std::function<bool()> condition, std::function<void()> action) {
  bench.triggers_.push_back([condition, action] {
    if (!condition()) return false;
    action();
    return true;
  });
}

int OtherTag(int tag) { return (tag + 101) & 0xff; }

// SCENARIOS
void SizesAndGaps(Bench& bench) {
  std::vector<int> sizes = {40, 48, 544, 1008, 6144, 6080, 1024, 2112, 120, 4032};
  for (int i = 0; i < 12; ++i) sizes.push_back(bench.RandomK());
  bench.gap_percent_ = 30;
  bench.take_percent_ = 40;
  std::vector<Job*> jobs;
  std::vector<const Job*> expect;
  for (size_t i = 0; i < sizes.size(); ++i) {
    Job* job = bench.NewJob(static_cast<int>(i + 1), sizes[i]);
    jobs.push_back(job);
    expect.push_back(job);
    bench.Send(bench.Packet(job));
  }
  PushWhenFree(bench, jobs);
  bench.Drain();
  ExpectEvents(bench, {}, expect, {}, 0, {}, static_cast<int>(jobs.size()));
}

void Throughput(Bench& bench) {
  std::vector<int> sizes = {6144, 6144, 6144, 1008, 1008, 40, 48, 6144};
  std::vector<Job*> jobs;
  std::vector<const Job*> expect;
  for (size_t i = 0; i < sizes.size(); ++i) {
    Job* job = bench.NewJob(static_cast<int>(0x40 + i), sizes[i]);
    bench.Push(job);
    jobs.push_back(job);
    expect.push_back(job);
    bench.Send(bench.Packet(job));
  }
  bench.halves_ = {{true, false}};
  bench.Drain();
  ExpectEvents(bench, {}, expect, {}, 0, {}, static_cast<int>(jobs.size()));

  // A packet may wait at its first beat for a free side, and must then flow
  // at one beat per cycle. The first three need no wait at all when a
  // first-half read of one job is shorter than the next packet.
  size_t total = 0;
  for (Job* job : jobs) total += static_cast<size_t>(bench.PacketBeats(job));
  if (bench.accept_cycles_.size() != total) {
    bench.Fail("%zu beats accepted, expected %zu", bench.accept_cycles_.size(), total);
    return;
  }
  size_t first = 0;
  for (Job* job : jobs) {
    size_t beats = static_cast<size_t>(bench.PacketBeats(job));
    uint64_t span = bench.accept_cycles_[first + beats - 1] - bench.accept_cycles_[first + 2];
    if (span != beats - 3) {
      bench.Fail("packet of job %d took %llu cycles after its second beat for %zu beats", job->id,
                 static_cast<unsigned long long>(span), beats - 3);
    }
    first += beats;
  }
  if (jobs[0]->m / 2 + 16 >= bench.PacketBeats(jobs[0])) return;
  size_t three = 3 * static_cast<size_t>(bench.PacketBeats(jobs[0]));
  uint64_t span = bench.accept_cycles_[three - 1] - bench.accept_cycles_[0];
  if (span != three - 1) {
    bench.Fail("three back-to-back packets took %llu cycles for %zu beats",
               static_cast<unsigned long long>(span + 1), three);
  }
}

void Flush(Bench& bench) {
  bench.flush_test_ = true;
  bench.gap_percent_ = 10;
  std::vector<const Job*> expect;
  for (int i = 0; i < 6; ++i) {
    Job* job = bench.NewJob(0x60 + i, i == 0 ? 6144 : bench.RandomK());
    bench.Push(job);
    expect.push_back(job);
    bench.Send(bench.Packet(job));
  }
  bench.Drain();
  ExpectEvents(bench, {}, expect, {}, 0, {}, 6);
}

enum class Cut { kEarlyLast, kMissingLast, kMissingLastThenSop, kTagChange, kSopInside, kOneBeat };

void Framing(Bench& bench, Cut cut) {
  Job* bad = bench.NewJob(0x11, bench.RandomK());
  Job* good = bench.NewJob(0x12, bench.RandomK());
  bench.gap_percent_ = 20;
  bench.Push(bad);
  bench.Push(good);
  std::vector<Beat> beats = bench.Packet(bad);
  int n = static_cast<int>(beats.size());
  switch (cut) {
    case Cut::kEarlyLast: {
      int at = bench.Chance(30) ? n - 2 : bench.Random(1, n - 2);
      beats.resize(static_cast<size_t>(at) + 1);
      beats.back().last = true;
      break;
    }
    case Cut::kOneBeat:
      beats.resize(1);
      beats.back().last = true;
      break;
    case Cut::kMissingLast:
      beats.back().last = false;
      beats.push_back(bench.JunkBeat(bad->tag, false, false));
      beats.push_back(bench.JunkBeat(bad->tag, false, true));
      break;
    case Cut::kMissingLastThenSop:
      beats.back().last = false;
      break;
    case Cut::kTagChange: {
      int at = bench.Random(1, n - 1);
      for (int i = at; i < n; ++i) beats[static_cast<size_t>(i)].tag = OtherTag(bad->tag);
      break;
    }
    case Cut::kSopInside:
      beats.resize(static_cast<size_t>(bench.Random(1, n - 1)));
      break;
  }
  bench.Send(beats);
  bench.Send(bench.Packet(good));
  bench.Drain();
  ExpectEvents(bench, {{bad, kInputError}}, {good}, {}, 0, {}, 2);
}

void UnknownTag(Bench& bench) {
  Job* job = bench.NewJob(0x21, bench.RandomK());
  bench.Push(job);
  std::vector<Beat> stray = {bench.JunkBeat(0x99, true, false), bench.JunkBeat(0x99, false, false),
                             bench.JunkBeat(0x99, false, true)};
  bench.Send(stray);
  bench.Send({bench.JunkBeat(0x21, false, false), bench.JunkBeat(0x77, false, true)});
  bench.Send(bench.Packet(job));
  bench.Drain();
  ExpectEvents(bench, {}, {job}, {}, 3, {}, 1);
}

void LaterJob(Bench& bench) {
  Job* a = bench.NewJob(0x31, bench.RandomK());
  Job* b = bench.NewJob(0x32, bench.RandomK());
  Job* c = bench.NewJob(0x33, bench.RandomK());
  Job* d = bench.NewJob(0x34, bench.RandomK());
  for (Job* job : {a, b, c, d}) bench.Push(job);
  bench.Send(bench.Packet(c));
  bench.Send(bench.Packet(d));
  bench.Drain();
  ExpectEvents(bench, {{a, kInputError}, {b, kInputError}}, {c, d}, {}, 0, {}, 2);
}

void SkipRejected(Bench& bench) {
  Job* r1 = bench.NewJob(0x07, 40, true);
  Job* a = bench.NewJob(0x08, bench.RandomK());
  Job* r2 = bench.NewJob(0x09, 48, true);
  Job* b = bench.NewJob(0x0a, bench.RandomK());
  for (Job* job : {r1, a, r2, b}) bench.Push(job);
  bench.Send(bench.Packet(a));
  bench.Send(bench.Packet(r2));
  bench.Send(bench.Packet(b));
  bench.Drain();
  ExpectEvents(bench, {}, {a, b}, {}, 1, {}, 2);
}

void HeldBeforeDescriptor(Bench& bench) {
  Job* job = bench.NewJob(0x44, bench.RandomK());
  bench.Send(bench.Packet(job));
  for (int i = 0; i < 100; ++i) bench.Cycle();
  bench.Expect(!bench.Ready(), "stream not held without a descriptor");
  bench.Expect(bench.accepted_ < static_cast<uint64_t>(bench.PacketBeats(job)),
               "packet consumed without a descriptor");
  ExpectEvents(bench, {}, {}, {}, 0, {}, 0);
  bench.Push(job);
  bench.Drain();
  ExpectEvents(bench, {}, {job}, {}, 0, {}, 1);
}

void SidesBusy(Bench& bench) {
  bench.take_blocked_ = true;
  std::vector<const Job*> expect;
  for (int i = 0; i < 3; ++i) {
    Job* job = bench.NewJob(0x50 + i, bench.RandomK());
    bench.Push(job);
    bench.Send(bench.Packet(job));
    expect.push_back(job);
  }
  bench.RunUntil([&] { return bench.JobValid(); }, 10000);
  for (int i = 0; i < 3000; ++i) bench.Cycle();
  bench.Expect(bench.Pending() > 0 && !bench.Ready(), "third packet not held while both sides are loaded");
  ExpectEvents(bench, {}, {}, {}, 0, {}, 2);
  bench.take_blocked_ = false;
  bench.Drain();
  ExpectEvents(bench, {}, expect, {}, 0, {}, 3);
}

void AbortQueued(Bench& bench) {
  Job* a = bench.NewJob(0x61, bench.RandomK());
  Job* b = bench.NewJob(0x62, bench.RandomK());
  bench.Push(a);
  bench.Push(b);
  bench.Abort(a);
  bench.Send(bench.Packet(a));
  bench.Send(bench.Packet(b));
  bench.Drain();
  ExpectEvents(bench, {{a, kAborted}}, {b}, {a->tag}, 1, {a->tag}, 1);
}

// The stale packet of b reaches the head as a's last beat leaves, in the
// cycle of b's step, so the step reserves nothing.
void AbortLater(Bench& bench) {
  Job* a = bench.NewJob(0x71, bench.RandomK());
  Job* b = bench.NewJob(0x72, bench.RandomK());
  Job* c = bench.NewJob(0x73, bench.RandomK());
  for (Job* job : {a, b, c}) bench.Push(job);
  bench.Abort(b);
  for (Job* job : {a, b, c}) bench.Send(bench.Packet(job));
  bench.Drain();
  ExpectEvents(bench, {{b, kAborted}}, {a, c}, {}, 1, {}, 2);
  ExpectStaleInStep(bench, 0);
}

// The stale packet of b comes ahead of a's packet and is claimed by b.
void AbortLaterEarlyPacket(Bench& bench) {
  Job* a = bench.NewJob(0x81, bench.RandomK());
  Job* b = bench.NewJob(0x82, bench.RandomK());
  bench.Push(a);
  bench.Push(b);
  bench.Abort(b);
  bench.Send(bench.Packet(b));
  bench.Send(bench.Packet(a));
  bench.Drain();
  ExpectEvents(bench, {{b, kAborted}}, {a}, {}, 1, {}, 1);
}

// STALE PACKETS
// The stale packet of a job aborted while queued arrives after the job's step,
// with no job in the ring. It is dropped at once and ends the reservation, so
// a new job with the tag is accepted and loads its own packet.
void StaleNoJob(Bench& bench) {
  Job* a = bench.NewJob(0x2a, 1024);
  Job* b = bench.NewJob(0x2a, bench.RandomK());
  bench.Push(a);
  bench.Abort(a);
  bench.RunUntil([&] { return bench.reserves_.size() == 1 && bench.Reserved(a->tag); }, 100);
  for (int i = 0; i < 20; ++i) bench.Cycle();
  bench.Send(bench.Packet(a));
  bench.RunUntil([&] { return bench.StreamIdle(); }, 10000);
  for (int i = 0; i < 4; ++i) bench.Cycle();
  bench.Expect(bench.frees_.size() == 1 && !bench.Reserved(a->tag),
               "stale packet with no job in the ring did not end the reservation");
  bench.Push(b);
  bench.Send(bench.Packet(b));
  bench.Drain();
  ExpectEvents(bench, {{a, kAborted}}, {b}, {a->tag}, 1, {a->tag}, 1);
  bench.Expect(!b->rejected, "tag rejected after its stale packet was dropped");
}

// As above while both sides hold loaded jobs and a live job waits behind the
// aborted one. The stale packet must not wait for a free side.
void StaleSidesBusy(Bench& bench) {
  bench.take_blocked_ = true;
  Job* x = bench.NewJob(0x3c, bench.RandomK());
  Job* y = bench.NewJob(0x3d, bench.RandomK());
  Job* a = bench.NewJob(0x3e, 40);
  Job* c = bench.NewJob(0x3f, bench.RandomK());
  bench.Push(x);
  bench.Push(y);
  bench.Send(bench.Packet(x));
  bench.Send(bench.Packet(y));
  bench.RunUntil([&] { return bench.StreamIdle(); }, 20000);
  bench.Push(a);
  bench.Abort(a);
  bench.Push(c);
  bench.RunUntil([&] { return bench.Reserved(a->tag); }, 100);
  bench.Send(bench.Packet(a));
  bench.Send(bench.Packet(c));
  for (int i = 0; i < 200; ++i) bench.Cycle();
  bench.Expect(bench.frees_.size() == 1 && bench.unknowns_ == 1,
               "stale packet held while both sides are in use");
  bench.Expect(!bench.Ready() && bench.Pending() > 0, "packet of the live job not held");
  bench.take_blocked_ = false;
  bench.Drain();
  ExpectEvents(bench, {{a, kAborted}}, {x, y, c}, {a->tag}, 1, {a->tag}, 3);
}

// The stale packet of an aborted job comes ahead of the packet of an older
// live job. The aborted job claims it, reserves nothing at its step, and its
// tag can be pushed again.
void StaleClaimedAheadOfLive(Bench& bench) {
  Job* x = bench.NewJob(0x01, 40);
  Job* y = bench.NewJob(0x02, 1024);
  Job* z = bench.NewJob(0x02, bench.RandomK());
  bench.Push(x);
  bench.Push(y);
  bench.Abort(y);
  bench.Send(bench.Packet(y));
  bench.Send(bench.Packet(x));
  Trigger(
      bench, [&bench] { return bench.finishes_.size() == 1; },
      [&bench, z] {
        bench.Push(z);
        bench.Send(bench.Packet(z));
      });
  bench.Drain();
  ExpectEvents(bench, {{y, kAborted}}, {x, z}, {}, 1, {}, 2);
  bench.Expect(!z->rejected, "tag of a job whose stale packet went first rejected");
  if (!bench.loader_finishes_.empty() && !bench.unknown_cycles_.empty()) {
    bench.Expect(bench.unknown_cycles_[0] < bench.loader_finishes_[0].cycle,
                 "stale packet not dropped ahead of the older job's packet");
  }
}

// A stale sop held at the head with no job in the ring. The push of its job,
// aborted at once, brings the job's step and the claim into one cycle.
void StaleInStepCycle(Bench& bench) {
  Job* a = bench.NewJob(0x5e, 40);
  Job* b = bench.NewJob(0x5e, bench.RandomK());
  bench.Send(bench.Packet(a));
  for (int i = 0; i < 20; ++i) bench.Cycle();
  bench.Expect(bench.unknowns_ == 0 && !bench.Ready(), "packet not held without a descriptor");
  bench.Push(a);
  bench.Abort(a);
  bench.RunUntil([&] { return bench.StreamIdle(); }, 1000);
  for (int i = 0; i < 4; ++i) bench.Cycle();
  bench.Push(b);
  bench.Send(bench.Packet(b));
  bench.Drain();
  ExpectEvents(bench, {{a, kAborted}}, {b}, {}, 1, {}, 1);
  ExpectStaleInStep(bench, 0);
  bench.Expect(!b->rejected, "tag rejected after a step that met its stale packet");
}

// Two queued jobs a and b with one tag, both aborted. a's stale sop reaches the
// head in the cycle after a's step, which is b's step. The loader sees a's
// reservation through its own event, so one event frees the tag and reserves
// it again, and the tag stays reserved until b's stale packet.
void StaleFreeAndReserve(Bench& bench) {
  Job* a = bench.NewJob(0x6d, 40);
  Job* b = bench.NewJob(0x6d, 40);
  Job* c = bench.NewJob(0x6d, 40);
  Job* d = bench.NewJob(0x6d, bench.RandomK());
  bench.Push(a);
  bench.Abort(a);
  bench.Send(bench.Packet(a));
  bench.Push(b);
  bench.Abort(b);
  bench.Send(bench.Packet(b));
  Trigger(
      bench, [&bench] { return !bench.reserve_and_free_.empty(); },
      [&bench, c] {
        bench.Expect(bench.Reserved(c->tag), "free won over a reservation of the same tag");
        bench.Push(c);
      });
  Trigger(
      bench, [&bench] { return bench.frees_.size() == 2; },
      [&bench, d] {
        bench.Push(d);
        bench.Send(bench.Packet(d));
      });
  bench.Drain();
  ExpectEvents(bench, {{a, kAborted}, {b, kAborted}}, {d}, {a->tag, b->tag}, 2, {a->tag, b->tag},
               1);
  bool joined = bench.reserve_and_free_.size() == 1 &&
                bench.reserve_and_free_[0] == std::make_pair(a->tag, a->tag);
  bench.Expect(joined, "reservation and free not carried by one event");
  bench.Expect(c->slot >= 0 && c->rejected, "tag accepted while reserved by b's step");
  bench.Expect(!d->rejected, "tag rejected after b's stale packet");
}

// A sop for a later job c fails the jobs ahead of it one per cycle. c is
// aborted in cycle X while the beat is held, so the jobs not stepped by X
// stay, and the beat is dropped in X + 1 as c's stale packet.
void SkipToAborted(Bench& bench) {
  std::vector<Job*> ahead;
  for (int i = 0; i < 6; ++i) ahead.push_back(bench.NewJob(0x70 + i, bench.RandomK()));
  Job* c = bench.NewJob(0x7c, 1024);
  Job* e = bench.NewJob(0x7c, bench.RandomK());
  for (Job* job : ahead) bench.Push(job);
  bench.Push(c);
  bench.Send(bench.Packet(c));
  for (size_t i = 2; i < ahead.size(); ++i) bench.Send(bench.Packet(ahead[i]));
  auto abort_cycle = std::make_shared<uint64_t>(0);
  Trigger(
      bench, [&bench] { return bench.loader_finishes_.size() == 1; },
      [&bench, c, abort_cycle] {
        *abort_cycle = bench.cycle();
        bench.Abort(c);
      });
  Trigger(
      bench, [&bench] { return bench.finishes_.size() == 3; },
      [&bench, e] {
        bench.Push(e);
        bench.Send(bench.Packet(e));
      });
  bench.Drain();
  std::vector<const Job*> loaded(ahead.begin() + 2, ahead.end());
  loaded.push_back(e);
  ExpectEvents(bench, {{ahead[0], kInputError}, {ahead[1], kInputError}, {c, kAborted}}, loaded, {},
               1, {}, 5);
  if (!bench.unknown_cycles_.empty() && bench.unknown_cycles_[0] != *abort_cycle + 1) {
    bench.Fail("stale packet dropped in cycle %llu, abort seen from cycle %llu",
               static_cast<unsigned long long>(bench.unknown_cycles_[0] - 1),
               static_cast<unsigned long long>(*abort_cycle));
  }
  bench.Expect(!e->rejected, "tag of the skip target rejected");
}

// Two queued jobs with different tags are aborted and their tags are pushed
// again. A reservation ends only with its own stale packet or with the packet
// of a later job, so a push with the other tag is still rejected and no stale
// packet loads into a new job.
enum class Stale { kInOrder, kReversed, kFirstOnly, kNone };

void TwoTagsAborted(Bench& bench, Stale stale) {
  Job* a = bench.NewJob(0xe1, bench.RandomK());
  Job* b = bench.NewJob(0xe2, bench.RandomK());
  Job* c = bench.NewJob(0xe3, bench.RandomK());
  bench.gap_percent_ = 20;
  for (Job* job : {a, b, c}) bench.Push(job);
  bench.Abort(a);
  bench.Abort(b);

  bool reversed = stale == Stale::kReversed;
  Job* first = reversed ? b : a;
  Job* second = reversed ? a : b;
  Job* first_early = bench.NewJob(first->tag, bench.RandomK());
  Job* second_early = bench.NewJob(second->tag, bench.RandomK());
  Job* second_between = bench.NewJob(second->tag, bench.RandomK());
  Job* first_new = bench.NewJob(first->tag, bench.RandomK());
  Job* second_new = bench.NewJob(second->tag, bench.RandomK());

  // Both tags reserved
  Trigger(
      bench, [&bench] { return bench.reserves_.size() == 2; },
      [&bench, first_early, second_early] {
        bench.Push(first_early);
        bench.Push(second_early);
      });

  // Stale packets in their own order, then the packets of the later jobs
  std::vector<const Job*> stale_jobs;
  if (stale == Stale::kInOrder || stale == Stale::kReversed || stale == Stale::kFirstOnly) {
    stale_jobs.push_back(first);
  }
  if (stale == Stale::kInOrder || stale == Stale::kReversed) stale_jobs.push_back(second);
  for (const Job* job : stale_jobs) bench.Send(bench.Packet(job));
  bench.Send(bench.Packet(c));
  bench.Send(bench.Packet(first_new));
  bench.Send(bench.Packet(second_new));

  if (stale == Stale::kNone) {
    Trigger(
        bench, [&bench] { return bench.free_alls_ == 1; },
        [&bench, first_new, second_new] {
          bench.Push(first_new);
          bench.Push(second_new);
        });
  } else {
    int first_tag = first->tag;
    Trigger(
        bench, [&bench, first_tag] { return !bench.frees_.empty() && bench.frees_[0] == first_tag; },
        [&bench, first_new, second_between] {
          bench.Push(first_new);
          bench.Push(second_between);
        });
    if (stale == Stale::kFirstOnly) {
      Trigger(
          bench, [&bench] { return bench.free_alls_ == 1; },
          [&bench, second_new] { bench.Push(second_new); });
    } else {
      int second_tag = second->tag;
      Trigger(
          bench, [&bench, second_tag] { return bench.frees_.size() == 2 && bench.frees_[1] == second_tag; },
          [&bench, second_new] { bench.Push(second_new); });
    }
  }

  bench.Drain();
  std::vector<int> frees;
  for (const Job* job : stale_jobs) frees.push_back(job->tag);
  ExpectEvents(bench, {{a, kAborted}, {b, kAborted}}, {c, first_new, second_new}, {a->tag, b->tag},
               static_cast<int>(stale_jobs.size()), frees, 3);
  bench.Expect(first_early->slot >= 0 && first_early->rejected, "first tag accepted while reserved");
  bench.Expect(second_early->slot >= 0 && second_early->rejected, "second tag accepted while reserved");
  bench.Expect(stale == Stale::kNone || (second_between->slot >= 0 && second_between->rejected),
               "second tag accepted after the first stale packet was dropped");
  bench.Expect(first_new->slot >= 0 && !first_new->rejected, "first tag not accepted once free");
  bench.Expect(second_new->slot >= 0 && !second_new->rejected, "second tag not accepted once free");
}

void AbortLoading(Bench& bench) {
  Job* a = bench.NewJob(0x91, bench.RandomK());
  Job* b = bench.NewJob(0x92, bench.RandomK());
  bench.Push(a);
  bench.Push(b);
  bench.Send(bench.Packet(a));
  bench.Send(bench.Packet(b));
  uint64_t at = static_cast<uint64_t>(bench.Random(4, bench.PacketBeats(a) - 3));
  Trigger(bench, [&bench, at] { return bench.accepted_ >= at; }, [&bench, a] { bench.Abort(a); });
  bench.Drain();
  ExpectEvents(bench, {{a, kAborted}}, {b}, {}, 0, {}, 2);
  bench.Expect(bench.handovers_.size() == 1 && bench.handovers_[0].second == 0,
               "job after an aborted load not on the freed side");
}

// An abort that meets the packet's last beats must drop them without a stray
// unknown-packet event, and the job is either aborted or handed over whole.
void AbortLoadingTail(Bench& bench, int offset) {
  Job* a = bench.NewJob(0x96, 40);
  Job* b = bench.NewJob(0x97, 40);
  bench.Push(a);
  bench.Push(b);
  bench.Send(bench.Packet(a));
  bench.Send(bench.Packet(b));
  uint64_t at = static_cast<uint64_t>(bench.PacketBeats(a) + offset);
  Trigger(bench, [&bench, at] { return bench.accepted_ >= at; }, [&bench, a] { bench.Abort(a); });
  bench.Drain();
  bench.Expect(bench.unknowns_ == 0, "unknown-packet event after an abort at the packet tail");
  bool aborted = bench.finishes_.size() == 1 && bench.finishes_[0].first == a->slot &&
                 bench.finishes_[0].second == kAborted;
  bool loaded = bench.finishes_.empty() && bench.handovers_.size() == 2;
  bench.Expect(aborted || loaded, "tail abort neither aborted nor loaded the job");
}

void AbortAfterLoaded(Bench& bench) {
  bench.take_blocked_ = true;
  Job* a = bench.NewJob(0xa1, bench.RandomK());
  bench.Push(a);
  bench.Send(bench.Packet(a));
  bench.RunUntil([&] { return bench.JobValid(); }, 10000);
  bench.Abort(a);
  for (int i = 0; i < 50; ++i) bench.Cycle();
  bench.take_blocked_ = false;
  bench.Drain();
  ExpectEvents(bench, {}, {a}, {}, 0, {}, 1);
}

// An abort written around the cycle D in which the loader fails a job. With
// its access cycle before D the loader sees it and finishes the job ABORTED.
// In D the loader reports the input error, the ring completes the job ABORTED
// and, for a job that placed no beat, reserves its tag. After D the input
// error has completed the job and the abort finds nothing. The loader goes on
// in the same way in every case, and the failed job's event leaves in D + 1.
// A one-beat packet that meets the abort before D is the job's stale packet,
// so the job reserves nothing.
enum class Failure { kPassedOver, kSopCut, kOneBeat };

void AbortMeetsInputError(Bench& bench, Failure failure, int offset) {
  Job* a = bench.NewJob(0x35, 40);
  Job* b = bench.NewJob(0x36, bench.RandomK());
  bench.Push(a);
  bench.Push(b);
  size_t decision_beat = 0;
  if (failure == Failure::kSopCut) {
    std::vector<Beat> beats = bench.Packet(a);
    beats.resize(3);
    bench.Send(beats);
    decision_beat = beats.size();
  } else if (failure == Failure::kOneBeat) {
    std::vector<Beat> beats = bench.Packet(a);
    beats.resize(1);
    beats.back().last = true;
    bench.Send(beats);
  }
  bench.Send(bench.Packet(b));

  // The deciding beat reaches the head of the empty buffer in the cycle after
  // it is taken, and is decided there.
  Trigger(
      bench,
      [&bench, decision_beat, offset] {
        return bench.accepted_ > decision_beat &&
               bench.cycle() == bench.accept_cycles_[decision_beat] + 2 + offset;
      },
      [&bench, a] { bench.Abort(a); });
  bench.Drain();

  bool seen = offset < 0;
  bool queued = failure == Failure::kPassedOver || (seen && failure == Failure::kOneBeat);
  bool stale = seen && failure == Failure::kOneBeat;
  int status = offset <= 0 ? kAborted : kInputError;
  std::vector<int> reserves;
  if (offset <= 0 && queued && !stale) reserves.push_back(a->tag);
  int unknowns = stale ? 1 : 0;
  int free_alls = (failure == Failure::kPassedOver || queued) ? 1 : 2;
  ExpectEvents(bench, {{a, status}}, {b}, reserves, unknowns, {}, free_alls);

  if (bench.loader_finishes_.size() != 1) return;
  const Bench::LoaderFinish& finish = bench.loader_finishes_[0];
  uint64_t decision = bench.accept_cycles_[decision_beat] + 1;
  if (finish.cycle != decision + 1) {
    bench.Fail("input error decided in cycle %llu reported in cycle %llu",
               static_cast<unsigned long long>(decision),
               static_cast<unsigned long long>(finish.cycle));
  }
  int reported = seen ? kAborted : kInputError;
  if (finish.status != reported || finish.queued != queued) {
    bench.Fail("loader reported status %d with queued %d, expected %d with %d", finish.status,
               finish.queued, reported, queued);
  }
  bench.Expect(!bench.Reserved(a->tag), "tag still reserved after the later job's packet");
}

void ResetMidPacket(Bench& bench) {
  Job* a = bench.NewJob(0xb1, 1008);
  bench.Push(a);
  bench.Send(bench.Packet(a));
  bench.RunUntil([&] { return bench.accepted_ >= 20; }, 10000);
  bench.Reset(3);
  size_t remaining = bench.Pending();
  bench.finishes_.clear();
  bench.loader_finishes_.clear();
  bench.handovers_.clear();
  bench.reserves_.clear();
  bench.unknowns_ = 0;
  bench.frees_.clear();
  bench.free_alls_ = 0;
  bench.ResetRing();
  Job* b = bench.NewJob(0xb2, bench.RandomK());
  bench.Push(b);
  bench.Send(bench.Packet(b));
  bench.Drain();
  ExpectEvents(bench, {}, {b}, {}, static_cast<int>(remaining), {}, 1);
}

void FirstCycleAfterReset(Bench& bench) {
  bench.Reset(4);
  Job* a = bench.NewJob(0xc1, bench.RandomK());
  bench.Send(bench.Packet(a));
  bench.Push(a);
  bench.Cycle();
  bench.Expect(bench.accepted_ == 1, "beat in the first cycle after reset not accepted");
  bench.Drain();
  ExpectEvents(bench, {}, {a}, {}, 0, {}, 1);
}

void RandomErrors(Bench& bench) {
  bench.gap_percent_ = 15;
  bench.take_percent_ = 60;
  std::vector<Job*> jobs;
  std::vector<std::pair<const Job*, int>> finishes;
  std::vector<const Job*> handovers;
  for (int i = 0; i < 24; ++i) {
    Job* job = bench.NewJob(0xd0 + i, bench.RandomK());
    jobs.push_back(job);
    std::vector<Beat> beats = bench.Packet(job);
    int n = static_cast<int>(beats.size());
    // The last packet is never cut short, since no later sop would end it.
    int kind = bench.Random(0, 4);
    if (i == 23 && kind == 2) kind = 3;
    switch (kind) {
      case 0:
        beats.resize(static_cast<size_t>(bench.Random(1, n - 2)) + 1);
        beats.back().last = true;
        finishes.push_back({job, kInputError});
        break;
      case 1: {
        int at = bench.Random(1, n - 1);
        for (int b = at; b < n; ++b) beats[static_cast<size_t>(b)].tag = OtherTag(job->tag);
        finishes.push_back({job, kInputError});
        break;
      }
      case 2:
        beats.resize(static_cast<size_t>(bench.Random(1, n - 1)));
        finishes.push_back({job, kInputError});
        break;
      default:
        handovers.push_back(job);
        break;
    }
    bench.Send(beats);
  }
  PushWhenFree(bench, jobs);
  bench.Drain();
  ExpectEvents(bench, finishes, handovers, {}, 0, {}, static_cast<int>(jobs.size()));
}

struct Test {
  const char* name;
  std::function<void(Bench&)> body;
};

}  // namespace

int main(int argc, char** argv) {
  uint32_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = static_cast<uint32_t>(std::stoul(arg.substr(6)));
  }

  std::vector<Test> tests = {
      {"sizes_and_gaps", SizesAndGaps},
      {"throughput", Throughput},
      {"read_flush", Flush},
      {"early_tlast", [](Bench& b) { Framing(b, Cut::kEarlyLast); }},
      {"one_beat_packet", [](Bench& b) { Framing(b, Cut::kOneBeat); }},
      {"missing_tlast", [](Bench& b) { Framing(b, Cut::kMissingLast); }},
      {"missing_tlast_then_sop", [](Bench& b) { Framing(b, Cut::kMissingLastThenSop); }},
      {"tag_change", [](Bench& b) { Framing(b, Cut::kTagChange); }},
      {"sop_inside_packet", [](Bench& b) { Framing(b, Cut::kSopInside); }},
      {"unknown_tag", UnknownTag},
      {"packet_for_later_job", LaterJob},
      {"skip_rejected", SkipRejected},
      {"packet_before_descriptor", HeldBeforeDescriptor},
      {"both_sides_busy", SidesBusy},
      {"abort_queued", AbortQueued},
      {"abort_later_job", AbortLater},
      {"abort_later_job_early_packet", AbortLaterEarlyPacket},
      {"stale_no_job", StaleNoJob},
      {"stale_sides_busy", StaleSidesBusy},
      {"stale_claimed_ahead_of_live", StaleClaimedAheadOfLive},
      {"stale_in_step_cycle", StaleInStepCycle},
      {"stale_free_and_reserve", StaleFreeAndReserve},
      {"skip_to_aborted", SkipToAborted},
      {"two_tags_aborted_stale_in_order", [](Bench& b) { TwoTagsAborted(b, Stale::kInOrder); }},
      {"two_tags_aborted_stale_reversed", [](Bench& b) { TwoTagsAborted(b, Stale::kReversed); }},
      {"two_tags_aborted_one_stale", [](Bench& b) { TwoTagsAborted(b, Stale::kFirstOnly); }},
      {"two_tags_aborted_no_stale", [](Bench& b) { TwoTagsAborted(b, Stale::kNone); }},
      {"abort_loading", AbortLoading},
      {"abort_loading_tail_2", [](Bench& b) { AbortLoadingTail(b, -2); }},
      {"abort_loading_tail_1", [](Bench& b) { AbortLoadingTail(b, -1); }},
      {"abort_loading_tail_0", [](Bench& b) { AbortLoadingTail(b, 0); }},
      {"abort_after_loaded", AbortAfterLoaded},
      {"abort_before_pass_over", [](Bench& b) { AbortMeetsInputError(b, Failure::kPassedOver, -1); }},
      {"abort_at_pass_over", [](Bench& b) { AbortMeetsInputError(b, Failure::kPassedOver, 0); }},
      {"abort_after_pass_over", [](Bench& b) { AbortMeetsInputError(b, Failure::kPassedOver, 1); }},
      {"abort_before_sop_cut", [](Bench& b) { AbortMeetsInputError(b, Failure::kSopCut, -1); }},
      {"abort_at_sop_cut", [](Bench& b) { AbortMeetsInputError(b, Failure::kSopCut, 0); }},
      {"abort_after_sop_cut", [](Bench& b) { AbortMeetsInputError(b, Failure::kSopCut, 1); }},
      {"abort_before_one_beat", [](Bench& b) { AbortMeetsInputError(b, Failure::kOneBeat, -1); }},
      {"abort_at_one_beat", [](Bench& b) { AbortMeetsInputError(b, Failure::kOneBeat, 0); }},
      {"abort_after_one_beat", [](Bench& b) { AbortMeetsInputError(b, Failure::kOneBeat, 1); }},
      {"reset_mid_packet", ResetMidPacket},
      {"first_cycle_after_reset", FirstCycleAfterReset},
      {"random_errors", RandomErrors},
  };

  int passed = 0;
  int failed = 0;
  for (size_t i = 0; i < tests.size(); ++i) {
    Bench bench(seed * 7919u + static_cast<uint32_t>(i), argc, argv);
    bench.Reset(3);
    bench.Cycle();
    tests[i].body(bench);
    bool ok = bench.errors() == 0 && !bench.assertions_failed();
    if (bench.assertions_failed()) std::printf("  assertion failed\n");
    std::printf("%s %s (%ld lane reads checked)\n", ok ? "PASS" : "FAIL", tests[i].name,
                bench.read_checks_);
    (ok ? passed : failed)++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
