#include <algorithm>
#include <array>
#include <cstdio>
#include <deque>
#include <memory>
#include <sstream>

#include "tb_tests.h"

namespace tb {
namespace {

constexpr uint64_t kNever = ~0ull;
constexpr uint64_t kStickyLag = 8;    // cycles between a cause and its STATUS bit
constexpr uint64_t kDecidedGap = 48;  // aborts land this far after the last write-back of a job
constexpr int kHalfEndMargin = 12;    // write-backs left in a half when an abort may post
constexpr uint64_t kHalfEndGap = 8;   // cycles after the last write-back of a half
constexpr int kEdgeWrites = 3;        // write-backs left when a half-end abort posts
constexpr uint64_t kStallLimit = 60000;
constexpr uint32_t kStickyBits = 0xF;

enum Phase {
  PHASE_NONE,
  PHASE_QUEUED,
  PHASE_LOADING,
  PHASE_LOADED,
  PHASE_DECODING,
  PHASE_DECIDED,
  PHASE_COUNT
};
const char* const kPhaseNames[PHASE_COUNT] = {"none",   "queued",   "loading",
                                              "loaded", "decoding", "decided"};

const char* sticky_name(uint32_t bit) {
  switch (bit) {
    case STATUS_SLOT_FULL: return "SLOT_FULL";
    case STATUS_COMP_EMPTY: return "COMP_EMPTY";
    case STATUS_UNKNOWN_PACKET: return "UNKNOWN_PACKET";
    default: return "ABORT_NO_MATCH";
  }
}

// STICKY STATUS MODEL

struct StickyEvent {
  uint32_t bit = 0;
  uint64_t first = kNever;  // earliest cycle the bit can be set
  uint64_t last = kNever;   // cycle by which it has been set
  bool certain = true;      // false: the specification allows the bit to stay clear
};
using EventPtr = std::shared_ptr<StickyEvent>;

class StickyModel {
 public:
  EventPtr add(uint32_t bit, uint64_t first, uint64_t last, bool certain) {
    auto event = std::make_shared<StickyEvent>();
    event->bit = bit;
    event->first = first;
    event->last = last;
    event->certain = certain;
    events_.push_back(event);
    return event;
  }

  // A write-one-to-clear at cycle w removes what was set before it and leaves an event that
  // straddles it undecided.
  void clear(uint32_t mask, uint64_t cycle) {
    std::vector<EventPtr> kept;
    for (const auto& event : events_) {
      if (!(event->bit & mask)) {
        kept.push_back(event);
        continue;
      }
      if (event->last != kNever && event->last + kStickyLag < cycle) continue;
      if (event->first == kNever || event->first > cycle + kStickyLag) {
        kept.push_back(event);
        continue;
      }
      event->certain = false;
      kept.push_back(event);
    }
    events_.swap(kept);
  }

  bool must_be_set(uint32_t bit, uint64_t cycle) const {
    for (const auto& event : events_) {
      if (event->bit == bit && event->certain && event->last != kNever &&
          event->last + kStickyLag <= cycle) {
        return true;
      }
    }
    return false;
  }

  bool may_be_set(uint32_t bit, uint64_t cycle) const {
    for (const auto& event : events_) {
      if (event->bit == bit && event->first != kNever && event->first <= cycle + kStickyLag)
        return true;
    }
    return false;
  }

 private:
  std::vector<EventPtr> events_;
};

// JOB RECORD

struct SoakJob {
  JobPtr job;
  int index = 0;  // submission order
  bool probe = false;
  bool nonperm = false;
  int beats = 0;
  bool packet_wanted = false;
  bool packet_sent = false;
  bool early_packet = false;
  uint64_t first_beat = 0;  // stream index of the sop beat
  uint64_t sop_cycle = 0;
  uint64_t tail_cycle = 0;
  uint64_t push_cycle = 0;
  uint64_t decided_cycle = 0;  // last write-back of the last half seen

  // abort plan
  int plan = PHASE_NONE;
  int plan_half = 0;
  int plan_writes = 0;
  int plan_beats = 0;
  bool half_end = false;  // lands on the last write-back of a half that is not the job's last
  uint64_t plan_delay = 0;
  bool send_stale = true;
  bool probe_planned = false;
  bool probe_done = false;
  bool abort_posted = false;
  bool abort_landed = false;
  bool plan_cancelled = false;

  // abort outcome
  uint64_t abort_cycle = 0;
  int landed = PHASE_NONE;
  int halves_at_abort = 0;
  int half_at_abort = -1;
  int writes_at_abort = 0;
  int64_t edge_offset = 0;  // abort cycle less the last write-back of the half, half-end plans
  bool landed_before_pop = false;
  EventPtr stale_event;
  EventPtr drop_event;

  bool plan_pending() const { return plan != PHASE_NONE && !plan_cancelled && !abort_landed; }
};

int segment_steps(int k) { return k / htd_model::select_p(k, kNumSiso) / 2; }

Descriptor illegal_descriptor(Env& env, const std::vector<int>& legal, int tag) {
  static const int bad_k[] = {0, 8, 39, 41, 520, 530, 1000, 1040, 2050, 2080, 6145, 6208, 8191};
  Descriptor desc = make_desc(env, legal[env.random_int(0, int(legal.size()) - 1)], tag);
  switch (env.random_int(0, 4)) {
    case 0: desc.k = bad_k[env.random_int(0, 12)]; break;
    case 1: desc.f1 = 2 * env.random_int(0, desc.k / 2 - 1); break;
    case 2: desc.f2 = 2 * env.random_int(0, desc.k / 2 - 1) + 1; break;
    case 3: desc.f1 = desc.k + 1 + 2 * env.random_int(0, 100); break;
    default: desc.f2 = desc.k + 2 * env.random_int(0, 100); break;
  }
  if (descriptor_legal(desc)) throw TestFailure("illegal descriptor generator made a legal one");
  return desc;
}

// SOAK

class Soak {
 public:
  explicit Soak(Env& env) : env_(env), legal_(htd_model::legal_k_values()) { tag_user_.fill(-1); }
  void run();

 private:
  // jobs
  SoakJob& create_job(bool closing);
  void plan_abort(SoakJob& s);
  int allocate_tag();
  bool tag_free(int tag) const;
  void push(SoakJob& s);
  void probe_reservation(SoakJob& aborted);

  // per-cycle work
  void on_cycle();
  void track_beats(uint64_t now);
  void update_jobs(uint64_t now);
  void release_packets(uint64_t now);
  void send_stray();
  void post_aborts(uint64_t now);
  bool abort_triggered(const SoakJob& s, uint64_t now) const;
  bool abort_safe(const SoakJob& s, uint64_t now) const;
  void on_abort_landed(SoakJob& s, const Env::ApbResult& result);
  void change_phase(uint64_t now);
  void random_traffic();
  void irq_handler(uint64_t now);
  void run_irq_checks();
  void watch_progress();
  bool settled() const;

  // register checks
  void post_status_read(bool from_irq);
  void check_status(uint32_t status, uint64_t cycle);
  bool could_rise(uint64_t cycle) const;
  void post_status_clear(uint32_t mask);
  void check_level(uint32_t level);
  void check_counter(uint32_t address, uint32_t value, uint64_t cycle);
  void check_halves(uint32_t value);
  void check_cycles(uint32_t value, uint64_t cycle);
  size_t pushed_now() const { return pushed_count_ + (push_in_flight_ ? 1 : 0); }

  // end of test
  void final_checks();
  void report();
  void dump_jobs();

  Env& env_;
  const std::vector<int> legal_;
  std::vector<std::unique_ptr<SoakJob>> jobs_;
  std::vector<SoakJob*> active_;
  std::array<int, 256> tag_user_;
  std::array<int, 256> tag_abort_inflight_{};
  SoakJob* awaiting_push_ = nullptr;
  bool push_in_flight_ = false;
  size_t pushed_count_ = 0;
  int max_started_index_ = -1;
  bool closing_ = false;

  // input stream
  size_t next_packet_ = 0;
  uint64_t beats_sent_ = 0;
  int release_delay_ = 0;
  std::deque<SoakJob*> packets_in_flight_;
  std::deque<std::pair<uint64_t, EventPtr>> strays_;

  // traffic
  Env::PollMode poll_mode_ = Env::PollMode::Level;
  uint64_t next_phase_change_ = 0;
  double apb_rate_ = 0.02;
  int apb_gaps_ = -1;  // idle cycles allowed between APB transfers
  uint64_t gaps_zero_since_ = 0;
  bool polling_paused_ = false;
  uint64_t pause_end_ = 0;

  // STATUS and irq
  StickyModel sticky_;
  uint32_t irq_enable_ = 0;
  uint64_t guard_until_ = 0;  // irq settles after STATUS and IRQ_ENABLE writes
  uint64_t write_epoch_ = 0;
  enum class IrqState { Idle, Reading, Waiting, Clearing };
  IrqState irq_state_ = IrqState::Idle;
  uint64_t irq_clear_at_ = 0;
  uint32_t irq_clear_mask_ = 0;
  struct IrqCheck {
    uint64_t at;
    uint64_t epoch;
    uint64_t read_cycle;
    bool high;
  };
  std::vector<IrqCheck> irq_checks_;
  int unknown_aborts_inflight_ = 0;

  // statistics
  struct Mark {
    size_t popped = 0;
    size_t pushed = 0;
    uint64_t cycle = 0;
  };
  Mark clear_mark_;
  bool cleared_ = false;
  bool clears_enabled_ = false;  // the final exact count needs a run without clears
  int stat_clear_inflight_ = 0;
  bool cycles_offset_known_ = false;
  int64_t cycles_offset_ = 0;
  uint64_t cycles_tolerance_ = 12;

  // progress
  size_t last_popped_ = 0;
  uint64_t quiet_cycles_ = 0;

  // tallies
  int landed_[PHASE_COUNT] = {};
  int cancelled_ = 0, unknown_aborts_ = 0, strays_sent_ = 0, probes_ = 0, nonperm_ = 0,
      rejected_ = 0;
  int status_reads_ = 0, stat_reads_ = 0, level_reads_ = 0, irq_services_ = 0, stat_clears_ = 0;
  int polling_pauses_ = 0, early_packets_ = 0, decided_before_pop_ = 0, half_end_landed_ = 0;
};

// JOBS

int Soak::allocate_tag() {
  for (int attempt = 0; attempt < 64; ++attempt) {
    const int tag = env_.random_int(0, 255);
    if (tag_free(tag)) return tag;
  }
  for (int tag = 0; tag < 256; ++tag) {
    if (tag_free(tag)) return tag;
  }
  throw TestFailure("testbench ran out of free tags");
}

// A tag is reused only when nothing of its last job can still meet the new one: its completion was
// read, its packet is in, its abort has landed, and after an abort a later job has loaded, which
// ends any reservation of the tag.
bool Soak::tag_free(int tag) const {
  if (tag_abort_inflight_[tag] > 0) return false;
  const int user = tag_user_[tag];
  if (user < 0) return true;
  const SoakJob& s = *jobs_[user];
  if (!s.job->completed) return false;
  if (s.packet_wanted && s.tail_cycle == 0) return false;
  if (s.plan_pending()) return false;
  if (s.abort_landed && s.landed != PHASE_DECIDED && max_started_index_ <= s.index) return false;
  return true;
}

SoakJob& Soak::create_job(bool closing) {
  auto record = std::make_unique<SoakJob>();
  SoakJob& s = *record;
  s.index = int(jobs_.size());
  const int tag = allocate_tag();

  if (!closing && env_.chance(0.05)) {
    s.job = env_.make_rejected(illegal_descriptor(env_, legal_, tag));
    ++rejected_;
  } else {
    Descriptor desc = make_desc(env_, legal_[env_.random_int(0, int(legal_.size()) - 1)], tag);
    desc.iter_m1 = env_.random_int(0, 7);
    desc.stop_crc = env_.chance(0.5);
    desc.stop_agree = env_.chance(0.5);
    desc.scale_off = env_.chance(0.2);
    const int poly_roll = env_.random_int(0, 99);
    if (poly_roll < 45) {
      desc.crc_poly = htd_model::CRC24A_POLY;
    } else if (poly_roll < 90) {
      desc.crc_poly = htd_model::CRC24B_POLY;
    } else {
      desc.crc_poly = uint32_t(env_.rng()()) & 0xFFFFFF;
    }

    // a legal pair that is not a permutation, on a short block
    if (!closing && desc.k <= 1024 && env_.chance(0.03)) {
      for (int attempt = 0; attempt < 4000 && !s.nonperm; ++attempt) {
        const int f1 = 2 * env_.random_int(0, (desc.k - 2) / 2) + 1;
        const int f2 = 2 * env_.random_int(0, (desc.k - 2) / 2);
        if (!htd_model::qpp_is_permutation(desc.k, f1, f2)) {
          desc.f1 = f1;
          desc.f2 = f2;
          s.nonperm = true;
        }
      }
    }

    JobOptions options;
    const int channel = env_.random_int(0, 99);
    if (channel < 75) {
      options.channel = ChannelKind::Awgn;
      options.ebn0_db = env_.random_int(-5, 25) * 0.1;
    } else if (channel < 92) {
      options.channel = ChannelKind::Saturated;
    } else if (channel < 97) {
      options.channel = ChannelKind::Saturated;
      options.zero_data = true;
    } else {
      options.channel = ChannelKind::Zero;
    }
    options.crc_data = env_.chance(0.85);
    s.job = env_.make_job(desc, options);
    if (s.nonperm) {
      s.job->exact = false;
      ++nonperm_;
    }
    s.beats = 3 * ceil_div(desc.k, kLlrsPerBeat) + 1;
    s.packet_wanted = true;
    if (!closing && !s.nonperm && env_.chance(0.3)) plan_abort(s);
    if (s.half_end && apb_gaps_ != 0) {
      env_.set_apb_idle_gaps(0);
      apb_gaps_ = 0;
      gaps_zero_since_ = env_.cycle();
    }
    s.early_packet = s.plan != PHASE_QUEUED && env_.chance(0.1);
  }

  tag_user_[tag] = s.index;
  jobs_.push_back(std::move(record));
  active_.push_back(&s);
  return s;
}

void Soak::plan_abort(SoakJob& s) {
  static const int weights[PHASE_COUNT] = {0, 2, 2, 2, 3, 2};
  const JobData& job = *s.job;
  int roll = env_.random_int(0, 11);
  if (roll == 11 && job.model.halves >= 2) {
    s.plan = PHASE_DECODING;
    s.half_end = true;
    s.plan_half = env_.random_int(0, job.model.halves - 2);
    return;
  }
  int phase = PHASE_QUEUED;
  while (roll >= weights[phase] && phase + 1 < PHASE_COUNT) roll -= weights[phase++];
  if (phase == PHASE_LOADING && s.beats < 10) phase = PHASE_LOADED;
  s.plan = phase;

  const int steps = segment_steps(job.desc.k);
  switch (phase) {
    case PHASE_QUEUED:
      s.plan_delay = uint64_t(env_.random_int(0, 300));
      s.send_stale = env_.chance(0.75);
      s.probe_planned = env_.chance(0.3);
      break;
    case PHASE_LOADING: s.plan_beats = env_.random_int(2, s.beats - 3); break;
    case PHASE_LOADED: s.plan_delay = uint64_t(env_.random_int(0, 40)); break;
    case PHASE_DECODING: {
      const int last = job.model.halves - 1;
      s.plan_half = env_.random_int(0, last);
      const int writes = std::max(0, steps - 2 * kHalfEndMargin);
      s.plan_writes = env_.random_int(0, writes);
      break;
    }
    default: s.plan_delay = uint64_t(env_.random_int(0, 600)); break;
  }
}

void Soak::push(SoakJob& s) {
  env_.run_until([&] { return env_.outstanding() < kSlots; }, kStallLimit, "a free job slot");
  awaiting_push_ = &s;
  push_in_flight_ = true;
  env_.push(s.job);
  push_in_flight_ = false;
  awaiting_push_ = nullptr;
  ++pushed_count_;
}

// A job aborted while queued reserves its tag until its stale packet is dropped or a later job
// loads. Both are held back here, so a push with the tag must be rejected.
void Soak::probe_reservation(SoakJob& aborted) {
  env_.run_until([&] { return aborted.job->completed; }, kStallLimit,
                 "the completion of a job aborted while queued");
  if (aborted.landed != PHASE_QUEUED) {
    env_.error("job " + std::to_string(aborted.job->id) + " planned as a queued abort landed " +
               kPhaseNames[aborted.landed]);
    aborted.probe_done = true;
    return;
  }
  auto record = std::make_unique<SoakJob>();
  SoakJob& probe = *record;
  probe.index = int(jobs_.size());
  probe.probe = true;
  probe.job = env_.make_rejected(aborted.job->desc);
  tag_user_[aborted.job->desc.tag] = probe.index;
  jobs_.push_back(std::move(record));
  active_.push_back(&probe);
  push(probe);
  aborted.probe_done = true;
  ++probes_;
}

// PER-CYCLE WORK

void Soak::on_cycle() {
  const uint64_t now = env_.cycle();
  track_beats(now);
  update_jobs(now);
  release_packets(now);
  post_aborts(now);
  if (!closing_) {
    change_phase(now);
    random_traffic();
  }
  irq_handler(now);
  run_irq_checks();
  watch_progress();
}

void Soak::track_beats(uint64_t now) {
  const uint64_t accepted = env_.beats_accepted();
  while (!packets_in_flight_.empty()) {
    SoakJob& s = *packets_in_flight_.front();
    if (s.sop_cycle == 0 && accepted > s.first_beat) {
      s.sop_cycle = now;
      if (s.stale_event) s.stale_event->first = now;
    }
    if (accepted < s.first_beat + uint64_t(s.beats)) break;
    s.tail_cycle = now;
    if (s.stale_event) s.stale_event->last = now;
    if (s.drop_event) s.drop_event->last = now;
    packets_in_flight_.pop_front();
  }
  while (!strays_.empty() && accepted > strays_.front().first) {
    strays_.front().second->first = now;
    strays_.front().second->last = now;
    strays_.pop_front();
  }
}

void Soak::update_jobs(uint64_t now) {
  for (SoakJob* s : active_) {
    JobData& job = *s->job;
    if (job.pushed && s->push_cycle == 0) s->push_cycle = now;
    if (job.decode_started) max_started_index_ = std::max(max_started_index_, s->index);
    if (job.legal && job.exact && job.have_model && job.decode_started && s->decided_cycle == 0 &&
        job.halves_done >= job.model.halves) {
      s->decided_cycle = now;
    }
    if (s->plan_pending() && !s->abort_posted && job.completed && s->decided_cycle == 0) {
      s->plan_cancelled = true;
      ++cancelled_;
      env_.note("abort plan of job " + std::to_string(job.id) + " cancelled, it completed " +
                job.completion.str() + " before the plan could post");
    }
  }
  active_.erase(std::remove_if(active_.begin(), active_.end(),
                               [](const SoakJob* s) {
                                 return s->job->completed && !s->plan_pending() &&
                                        (!s->packet_wanted || s->tail_cycle != 0);
                               }),
                active_.end());
}

void Soak::release_packets(uint64_t now) {
  if (release_delay_ > 0) {
    --release_delay_;
    return;
  }
  while (next_packet_ < jobs_.size()) {
    SoakJob& s = *jobs_[next_packet_];
    if (!s.packet_wanted) {
      ++next_packet_;
      continue;
    }
    if (s.plan == PHASE_QUEUED && !s.plan_cancelled) {
      if (!s.abort_landed) return;
      if (s.probe_planned && !s.probe_done) return;
      if (now < s.abort_cycle + 3) return;
      if (!s.send_stale) {
        s.packet_wanted = false;
        ++next_packet_;
        continue;
      }
    } else if (!s.job->pushed && !(awaiting_push_ == &s && s.early_packet)) {
      return;
    }

    if (!closing_ && env_.chance(0.03)) send_stray();
    if (!s.job->pushed) ++early_packets_;
    s.first_beat = beats_sent_;
    beats_sent_ += uint64_t(s.beats);
    env_.send_packet(s.job);
    s.packet_sent = true;
    packets_in_flight_.push_back(&s);
    if (s.landed == PHASE_QUEUED) {
      s.stale_event = sticky_.add(STATUS_UNKNOWN_PACKET, kNever, kNever, true);
    }
    ++next_packet_;
    release_delay_ = env_.chance(0.2) ? env_.random_int(1, 400) : 0;
    return;
  }
}

void Soak::send_stray() {
  LlrBeat beat;
  beat.tag = env_.random_int(0, 255);
  beat.last = true;
  for (auto& llr : beat.llr) llr = env_.random_int(-kChanMax - 1, kChanMax);
  env_.send_beats({beat});
  strays_.emplace_back(beats_sent_, sticky_.add(STATUS_UNKNOWN_PACKET, kNever, kNever, true));
  ++beats_sent_;
  ++strays_sent_;
}

bool Soak::abort_triggered(const SoakJob& s, uint64_t now) const {
  const JobData& job = *s.job;
  if (!job.pushed || s.push_cycle == 0) return false;
  const uint64_t accepted = env_.beats_accepted();
  switch (s.plan) {
    case PHASE_QUEUED: return now >= s.push_cycle + s.plan_delay;
    case PHASE_LOADING: return s.packet_sent && accepted > s.first_beat + uint64_t(s.plan_beats);
    case PHASE_LOADED: return s.tail_cycle != 0 && now >= s.tail_cycle + s.plan_delay;
    case PHASE_DECODING:
      if (!job.decode_started) return false;
      if (s.half_end) {
        return s.plan_half < job.model.halves - 1 && env_.decoding_job() == s.job &&
               env_.decoding_half() == s.plan_half &&
               env_.decoding_half_writes() == segment_steps(job.desc.k) - kEdgeWrites &&
               apb_gaps_ == 0 && now >= gaps_zero_since_ + 8;
      }
      if (job.halves_done > s.plan_half) return true;
      return env_.decoding_job() == s.job && env_.decoding_half() == s.plan_half &&
             env_.decoding_half_writes() >= s.plan_writes;
    default: return s.decided_cycle != 0 && now >= s.decided_cycle + kDecidedGap + s.plan_delay;
  }
}

// An abort that lands within a cycle or two of the last write-back of a half races its decision.
// The monitor counts the half once that write-back arrives, which can be after the abort write,
// while the design counts it only if the decision came first, and the specification does not fix
// the outcome at that distance. Aborts are therefore posted clear of every half end, and well
// after the last one of a job.
bool Soak::abort_safe(const SoakJob& s, uint64_t now) const {
  if (s.decided_cycle != 0) return now >= s.decided_cycle + kDecidedGap;
  if (s.half_end) return true;
  const JobData& job = *s.job;
  if (env_.decoding_job() != s.job) return true;
  const int writes = env_.decoding_half_writes();
  const int steps = segment_steps(job.desc.k);
  if (writes < steps) return steps - writes >= kHalfEndMargin;
  return job.halves.empty() || now >= job.halves.back().last_write_cycle + kHalfEndGap;
}

void Soak::post_aborts(uint64_t now) {
  // a half-end plan that missed its half moves to the next one, or becomes a plain decoding abort
  for (SoakJob* s : active_) {
    if (!s->half_end || s->abort_posted || !s->plan_pending()) continue;
    const JobData& job = *s->job;
    const bool missed = job.halves_done > s->plan_half ||
                        (env_.decoding_job() == s->job && env_.decoding_half() == s->plan_half &&
                         env_.decoding_half_writes() > segment_steps(job.desc.k) - kEdgeWrites);
    if (!missed) continue;
    const int next = std::max(s->plan_half + 1, job.halves_done);
    if (next <= job.model.halves - 2) {
      s->plan_half = next;
    } else {
      s->half_end = false;
    }
  }
  if (!env_.apb_idle()) return;
  for (SoakJob* s : active_) {
    if (!s->plan_pending() || s->abort_posted) continue;
    if (!abort_triggered(*s, now) || !abort_safe(*s, now)) continue;
    s->abort_posted = true;
    env_.apb_post(true, REG_ABORT, uint32_t(s->job->desc.tag), 0xF,
                  [this, s](const Env::ApbResult& result) { on_abort_landed(*s, result); });
    return;
  }
}

void Soak::on_abort_landed(SoakJob& s, const Env::ApbResult& result) {
  JobData& job = *s.job;
  s.abort_landed = true;
  s.abort_cycle = result.cycle;
  s.landed_before_pop = !job.completed;
  if (result.error)
    env_.error("ABORT write for tag " + std::to_string(job.desc.tag) + " returned pslverr");

  const uint64_t accepted = env_.beats_accepted();
  const uint64_t end = s.first_beat + uint64_t(s.beats);
  if (!s.packet_sent || accepted <= s.first_beat) {
    s.landed = PHASE_QUEUED;
  } else if (accepted < end) {
    s.landed = PHASE_LOADING;
  } else if (!job.decode_started && env_.decoding_job() != s.job) {
    s.landed = PHASE_LOADED;
  } else if (job.halves_done < job.model.halves) {
    s.landed = PHASE_DECODING;
  } else {
    s.landed = PHASE_DECIDED;
  }
  ++landed_[s.landed];

  const std::string who =
      "job " + std::to_string(job.id) + " (tag " + std::to_string(job.desc.tag) + ")";
  switch (s.landed) {
    case PHASE_QUEUED:
    case PHASE_LOADING:
      job.expect_status = JOB_ABORTED;
      job.may_decode = false;
      job.abort_sent = true;
      // The specification does not say whether dropping the rest of a loading packet flags it.
      if (s.landed == PHASE_LOADING) {
        s.drop_event = sticky_.add(STATUS_UNKNOWN_PACKET, result.cycle - kStickyLag, kNever, false);
      }
      break;
    case PHASE_LOADED:
      job.expect_status = JOB_ABORTED;
      job.abort_sent = true;
      // a tail still in the input buffer is dropped as the rest of a loading packet
      if (s.tail_cycle == 0 || s.tail_cycle + 8 >= result.cycle) {
        sticky_.add(STATUS_UNKNOWN_PACKET, result.cycle - kStickyLag, result.cycle + 8, false);
      }
      break;
    case PHASE_DECODING: {
      job.expect_status = JOB_ABORTED;
      job.abort_sent = true;
      s.halves_at_abort = job.halves_done;
      const int writes = env_.decoding_job() == s.job ? env_.decoding_half_writes() : 0;
      s.half_at_abort = env_.decoding_job() == s.job ? env_.decoding_half() : -1;
      s.writes_at_abort = writes;
      if (s.half_end) {
        const bool seen =
            int(job.halves.size()) > s.plan_half && job.halves[size_t(s.plan_half)].complete;
        s.edge_offset =
            seen ? int64_t(result.cycle) - int64_t(job.halves[size_t(s.plan_half)].last_write_cycle)
                 : -1;
        ++half_end_landed_;
        if (s.edge_offset != 0) {
          env_.note("half-end abort of " + who + " landed " + std::to_string(s.edge_offset) +
                    " cycles from the last write-back of half " + std::to_string(s.plan_half));
        }
      }
      break;
    }
    default:
      if (s.decided_cycle == 0 || result.cycle < s.decided_cycle + kDecidedGap / 2) {
        env_.error("testbench: the abort of " + who + " landed at cycle " +
                   std::to_string(result.cycle) + " too close to its last write-back (cycle " +
                   std::to_string(s.decided_cycle) + ") to predict the outcome");
      }
      if (s.landed_before_pop) ++decided_before_pop_;
      sticky_.add(STATUS_ABORT_NO_MATCH, result.cycle, result.cycle, true);
      break;
  }
}

void Soak::change_phase(uint64_t now) {
  if (polling_paused_ && now >= pause_end_) {
    polling_paused_ = false;
    env_.set_polling(true);
  }
  if (now < next_phase_change_) return;
  static const double input_gaps[] = {0.0, 0.05, 0.2, 0.5, 0.85};
  static const double output_ready[] = {1.0, 0.9, 0.6, 0.3, 0.1, 0.0};
  static const double apb_rates[] = {0.0, 0.01, 0.05, 0.15};
  env_.set_input_gaps(input_gaps[env_.random_int(0, 4)]);
  const int ready = env_.random_int(0, 5);
  env_.set_output_ready(output_ready[ready]);
  bool half_end_pending = false;
  for (const SoakJob* s : active_)
    half_end_pending = half_end_pending || (s->half_end && s->plan_pending());
  const int gaps = half_end_pending ? 0 : env_.random_int(0, 3);
  env_.set_apb_idle_gaps(gaps);
  if (gaps != 0 || apb_gaps_ != 0) gaps_zero_since_ = now;
  apb_gaps_ = gaps;
  apb_rate_ = apb_rates[env_.random_int(0, 3)];
  next_phase_change_ =
      now + uint64_t(ready == 5 ? env_.random_int(50, 1500) : env_.random_int(300, 4000));
  if (!polling_paused_ && env_.chance(0.08)) {
    polling_paused_ = true;
    pause_end_ = now + uint64_t(env_.random_int(200, 3000));
    env_.set_polling(false);
    ++polling_pauses_;
  }
}

void Soak::random_traffic() {
  if (!env_.apb_idle() || !env_.chance(apb_rate_)) return;
  const int roll = env_.random_int(0, 99);
  if (roll < 30) {
    post_status_read(false);
  } else if (roll < 42) {
    env_.apb_post(false, REG_LEVEL, 0, 0, [this](const Env::ApbResult& r) {
      if (r.error) env_.error("LEVEL read returned pslverr");
      check_level(r.data);
    });
  } else if (roll < 72) {
    const uint32_t address = REG_STAT_JOBS_OK + 4 * uint32_t(env_.random_int(0, 7));
    env_.apb_post(false, address, 0, 0, [this, address](const Env::ApbResult& r) {
      if (r.error) env_.error("statistics read " + hex(address) + " returned pslverr");
      check_counter(address, r.data, r.cycle);
    });
  } else if (roll < 77) {
    env_.apb_post(false, REG_IRQ_ENABLE, 0, 0, [this](const Env::ApbResult& r) {
      if (r.error || (r.data & 0x10F) != irq_enable_) {
        env_.error("IRQ_ENABLE reads " + hex(r.data) + ", last written " + hex(irq_enable_));
      }
    });
  } else if (roll < 80) {
    const bool id = env_.chance(0.5);
    env_.apb_post(false, id ? REG_ID : REG_CONFIG, 0, 0, [this, id](const Env::ApbResult& r) {
      const uint32_t expected = id ? kIdValue
                                   : uint32_t(kNumSiso) | (uint32_t(kWindowLen) << 8) |
                                         (uint32_t(kLlrWidth) << 16) | (uint32_t(kSlots) << 24);
      const uint32_t mask = id ? ~0u : 0x1Fu | (0xFFu << 8) | (0xFu << 16) | (0x1Fu << 24);
      if (r.error || (r.data & mask) != expected) {
        env_.error(std::string(id ? "ID" : "CONFIG") + " reads " + hex(r.data) + " during traffic");
      }
    });
  } else if (roll < 88) {
    post_status_clear(uint32_t(env_.random_int(0, 15)) |
                      (env_.chance(0.2) ? uint32_t(STATUS_COMP_AVAILABLE) : 0u));
  } else if (roll < 95) {
    if (poll_mode_ == Env::PollMode::Irq) return;
    const uint32_t enable = uint32_t(env_.random_int(0, 15));
    env_.apb_post(true, REG_IRQ_ENABLE, enable, 0xF, [this, enable](const Env::ApbResult& r) {
      if (r.error) env_.error("IRQ_ENABLE write returned pslverr");
      irq_enable_ = enable;
      guard_until_ = r.cycle + kStickyLag;
      ++write_epoch_;
    });
  } else if (roll < 97) {
    if (!clears_enabled_ || stat_clear_inflight_ > 0 || stat_clears_ >= 3 ||
        env_.cycle() < clear_mark_.cycle + 5000)
      return;
    ++stat_clear_inflight_;
    env_.apb_post(true, REG_STAT_CLEAR, 1, 0xF, [this](const Env::ApbResult& r) {
      if (r.error) env_.error("STAT_CLEAR write returned pslverr");
      --stat_clear_inflight_;
      ++stat_clears_;
      cleared_ = true;
      clear_mark_ = {env_.completions().size(), pushed_now(), r.cycle};
      cycles_offset_known_ = false;
      cycles_tolerance_ = 4;
    });
  } else {
    int tag = -1;
    for (int attempt = 0; attempt < 16 && tag < 0; ++attempt) {
      const int candidate = env_.random_int(0, 255);
      if (tag_free(candidate)) tag = candidate;
    }
    if (tag < 0) return;
    ++tag_abort_inflight_[tag];
    ++unknown_aborts_inflight_;
    env_.apb_post(true, REG_ABORT, uint32_t(tag), 0xF, [this, tag](const Env::ApbResult& r) {
      if (r.error) env_.error("ABORT write for an unused tag returned pslverr");
      --tag_abort_inflight_[tag];
      --unknown_aborts_inflight_;
      ++unknown_aborts_;
      sticky_.add(STATUS_ABORT_NO_MATCH, r.cycle, r.cycle, true);
    });
  }
}

// irq is |(STATUS & IRQ_ENABLE). With COMP_AVAILABLE masked, as in the level and status poll modes,
// only the sticky bits drive it, and they change only on their causes and on clears.
void Soak::irq_handler(uint64_t now) {
  if (poll_mode_ == Env::PollMode::Irq) return;
  switch (irq_state_) {
    case IrqState::Idle:
      if (env_.irq() && now > guard_until_ + 2) post_status_read(true);
      break;
    case IrqState::Waiting:
      if (now >= irq_clear_at_) {
        irq_state_ = IrqState::Clearing;
        post_status_clear(irq_clear_mask_);
      }
      break;
    default: break;
  }
}

void Soak::run_irq_checks() {
  const uint64_t now = env_.cycle();
  std::vector<IrqCheck> waiting;
  for (const IrqCheck& check : irq_checks_) {
    if (now < check.at) {
      waiting.push_back(check);
      continue;
    }
    if (check.epoch != write_epoch_ || guard_until_ >= check.read_cycle) continue;
    if (!check.high && could_rise(now)) continue;
    if (env_.irq() != check.high) {
      env_.error(std::string("irq ") + (env_.irq() ? "high" : "low") + " at cycle " +
                 std::to_string(now) + " after STATUS read at cycle " +
                 std::to_string(check.read_cycle) + " with IRQ_ENABLE " + hex(irq_enable_));
    }
  }
  irq_checks_.swap(waiting);
}

void Soak::watch_progress() {
  const size_t popped = env_.completions().size();
  if (popped != last_popped_) {
    last_popped_ = popped;
    quiet_cycles_ = 0;
    return;
  }
  if (polling_paused_ || env_.outstanding() == 0) return;
  if (++quiet_cycles_ > kStallLimit) {
    throw TestFailure("no completion for " + std::to_string(kStallLimit) + " cycles with " +
                      std::to_string(env_.outstanding()) + " jobs outstanding");
  }
}

bool Soak::settled() const {
  for (const auto& s : jobs_) {
    if (s->plan_pending()) return false;
  }
  return next_packet_ == jobs_.size() && unknown_aborts_inflight_ == 0 &&
         stat_clear_inflight_ == 0 && (irq_state_ == IrqState::Idle) && env_.input_idle();
}

// REGISTER CHECKS

void Soak::post_status_read(bool from_irq) {
  const uint64_t epoch = write_epoch_;
  const uint64_t sampled = env_.cycle();
  const uint32_t enable = irq_enable_;
  if (from_irq) irq_state_ = IrqState::Reading;
  env_.apb_post(
      false, REG_STATUS, 0, 0, [this, from_irq, epoch, sampled, enable](const Env::ApbResult& r) {
        if (r.error) env_.error("STATUS read returned pslverr");
        ++status_reads_;
        check_status(r.data, r.cycle);
        if (!from_irq) return;
        const uint32_t pending = r.data & enable & kStickyBits;
        if (epoch == write_epoch_ && pending == 0) {
          env_.error("irq high at cycle " + std::to_string(sampled) + " but STATUS reads " +
                     hex(r.data) + " with IRQ_ENABLE " + hex(enable));
        }
        if (pending != 0) {
          ++irq_services_;
          irq_clear_mask_ = pending;
          irq_clear_at_ = r.cycle + uint64_t(env_.random_int(4, 40));
          irq_state_ = IrqState::Waiting;
        } else {
          irq_state_ = IrqState::Idle;
        }
      });
}

void Soak::check_status(uint32_t status, uint64_t cycle) {
  if (status & ~(kStickyBits | STATUS_COMP_AVAILABLE)) env_.error("STATUS reads " + hex(status));
  for (uint32_t bit = 1; bit <= 8; bit <<= 1) {
    const bool set = (status & bit) != 0;
    if (set && !sticky_.may_be_set(bit, cycle)) {
      env_.error(std::string("STATUS.") + sticky_name(bit) + " set with no cause (STATUS " +
                 hex(status) + ")");
    } else if (!set && sticky_.must_be_set(bit, cycle)) {
      env_.error(std::string("STATUS.") + sticky_name(bit) + " clear after its cause (STATUS " +
                 hex(status) + ")");
    }
  }
  if (poll_mode_ == Env::PollMode::Irq) return;

  // irq a few cycles later, while nothing writes STATUS or IRQ_ENABLE
  const uint64_t at = cycle + 3;
  const bool high = (status & irq_enable_ & kStickyBits) != 0;
  if (high || !could_rise(at)) irq_checks_.push_back({at, write_epoch_, cycle, high});
}

bool Soak::could_rise(uint64_t cycle) const {
  for (uint32_t bit = 1; bit <= 8; bit <<= 1) {
    if ((irq_enable_ & bit) && sticky_.may_be_set(bit, cycle)) return true;
  }
  return false;
}

void Soak::post_status_clear(uint32_t mask) {
  env_.apb_post(true, REG_STATUS, mask, 0xF, [this, mask](const Env::ApbResult& r) {
    if (r.error) env_.error("STATUS write returned pslverr");
    sticky_.clear(mask, r.cycle);
    guard_until_ = r.cycle + kStickyLag;
    ++write_epoch_;
    if (irq_state_ == IrqState::Clearing && mask == irq_clear_mask_) irq_state_ = IrqState::Idle;
  });
}

// Slots in use plus completions in the FIFO are the pushed jobs whose completion was not read.
void Soak::check_level(uint32_t level) {
  ++level_reads_;
  const int slots = int(level & 0x1F);
  const int fifo = int((level >> 8) & 0x1F);
  const int popped = int(env_.completions().size());
  const int most = int(pushed_now()) - popped;
  const int least = int(pushed_count_) - popped;
  if ((level & ~0x1F1Fu) != 0 || slots > kSlots || fifo > kCompletionDepth ||
      slots + fifo < least || slots + fifo > most) {
    env_.error("LEVEL reads " + hex(level) + " with " + std::to_string(least) +
               (most != least ? " or " + std::to_string(most) : std::string()) +
               " jobs outstanding");
  }
}

// Job counters count completions as they enter the FIFO, in submission order, so each read must
// equal the count over a prefix of the submitted jobs that covers every completion read so far,
// less the same count at the last clear.
void Soak::check_counter(uint32_t address, uint32_t value, uint64_t cycle) {
  ++stat_reads_;
  if (address == REG_STAT_SISO_BUSY) return;  // bounded by the environment on every read
  if (address == REG_STAT_HALVES) {
    check_halves(value);
    return;
  }
  if (address == REG_STAT_CYCLES) {
    check_cycles(value, cycle);
    return;
  }
  const size_t popped = env_.completions().size();
  const size_t pushed = pushed_now();
  std::vector<int> low(pushed + 1, 0), high(pushed + 1, 0);
  for (size_t j = 0; j < pushed; ++j) {
    const JobData& job = *jobs_[j]->job;
    int lo = 0, hi = 0;
    if (address == REG_STAT_CRC_PASS) {
      if (job.expect_status == JOB_OK) {
        if (!job.exact) {
          lo = job.completed ? int(job.completion.crc_pass) : 0;
          hi = job.completed ? lo : 1;
        } else {
          lo = hi = job.model.crc_pass ? 1 : 0;
        }
      }
    } else {
      const int status = int((address - REG_STAT_JOBS_OK) / 4);
      static const int order[] = {JOB_OK, JOB_REJECTED, JOB_ABORTED, JOB_INPUT_ERROR};
      lo = hi = job.expect_status == order[status] ? 1 : 0;
    }
    low[j + 1] = low[j] + lo;
    high[j + 1] = high[j] + hi;
  }
  const size_t clear_low = cleared_ ? clear_mark_.popped : 0;
  const size_t clear_high = cleared_ ? std::min(clear_mark_.pushed, pushed) : 0;
  for (size_t at_clear = clear_low; at_clear <= clear_high; ++at_clear) {
    for (size_t now = std::max(at_clear, popped); now <= pushed; ++now) {
      if (int64_t(value) >= low[now] - high[at_clear] &&
          int64_t(value) <= high[now] - low[at_clear])
        return;
    }
  }
  env_.error("statistics " + hex(address) + " reads " + std::to_string(value) + " at cycle " +
             std::to_string(cycle) + ", the completions in submission order give " +
             std::to_string(low[popped] - (cleared_ ? high[clear_high] : 0)) + " to " +
             std::to_string(high[pushed] - (cleared_ ? low[clear_low] : 0)) + " (" +
             std::to_string(popped) + " read, " + std::to_string(pushed) + " pushed)");
}

// Whether a half counts as it ends or with its job's completion, STAT_HALVES holds at least every
// half of a read job that ended after the last clear, and at most the halves of every job not read
// before it.
void Soak::check_halves(uint32_t value) {
  const size_t popped = env_.completions().size();
  const size_t pushed = pushed_now();
  const auto& completions = env_.completions();
  uint64_t low = 0, high = 2;
  for (size_t j = 0; j < pushed; ++j) {
    const JobData& job = *jobs_[j]->job;
    const int seen = j < popped ? completions[j].halves : int(job.halves.size());
    if (cleared_ && j < clear_mark_.popped) continue;
    high += uint64_t(std::max(seen, int(job.halves.size())));
    if (j >= popped) continue;
    if (!cleared_) {
      low += uint64_t(completions[j].halves);
    } else if (job.exact) {
      for (const HalfRecord& half : job.halves) {
        if (half.complete && half.last_write_cycle >= clear_mark_.cycle + 8) ++low;
      }
    } else if (!job.halves.empty() && job.halves[0].start_cycle >= clear_mark_.cycle + 8) {
      low += uint64_t(completions[j].halves);
    }
  }
  if (value < low || value > high) {
    env_.error("STAT_HALVES reads " + std::to_string(value) +
               ", the completions and the monitor give " + std::to_string(low) + " to " +
               std::to_string(high));
  }
}

void Soak::check_cycles(uint32_t value, uint64_t cycle) {
  const int64_t offset = int64_t(value) - int64_t(cycle);
  if (cycles_offset_known_) {
    if (offset != cycles_offset_) {
      env_.error("STAT_CYCLES reads " + std::to_string(value) + " at cycle " +
                 std::to_string(cycle) + ", earlier reads give " +
                 std::to_string(cycle + cycles_offset_));
    }
    return;
  }
  const int64_t expected = int64_t(cycle) - int64_t(clear_mark_.cycle);
  if (std::abs(int64_t(value) - expected) > int64_t(cycles_tolerance_)) {
    env_.error("STAT_CYCLES reads " + std::to_string(value) + " " + std::to_string(expected) +
               " cycles after the reset or clear");
  }
  cycles_offset_ = offset;
  cycles_offset_known_ = true;
}

// END OF TEST

void Soak::final_checks() {
  // abort outcomes the completion word does not show
  for (const auto& record : jobs_) {
    const SoakJob& s = *record;
    const JobData& job = *s.job;
    const std::string who =
        "job " + std::to_string(job.id) + " (tag " + std::to_string(job.desc.tag) + ")";
    switch (s.landed) {
      case PHASE_LOADED:
        if (job.halves_done != 0) {
          env_.error(who + " aborted while loaded completed " + std::to_string(job.halves_done) +
                     " halves");
        }
        if (!job.halves.empty() && job.halves[0].start_cycle > s.abort_cycle + 8) {
          env_.error(who + " started decoding at cycle " +
                     std::to_string(job.halves[0].start_cycle) +
                     " after its abort landed at cycle " + std::to_string(s.abort_cycle));
        }
        break;
      case PHASE_DECODING: {
        if (job.halves_done != s.halves_at_abort) {
          env_.error(who + " aborted after " + std::to_string(s.halves_at_abort) +
                     " halves at cycle " + std::to_string(s.abort_cycle) + " completed " +
                     std::to_string(job.halves_done));
        }
        break;
      }
      default: break;
    }
  }

  // statistics at rest
  const size_t popped = env_.completions().size();
  if (popped != pushed_count_)
    env_.error("completions read " + std::to_string(popped) + " of " +
               std::to_string(pushed_count_));
  for (uint32_t address = REG_STAT_JOBS_OK; address <= REG_STAT_CYCLES; address += 4) {
    const Env::ApbResult r = env_.apb_read(address);
    if (r.error) env_.error("statistics read " + hex(address) + " returned pslverr");
    check_counter(address, r.data, r.cycle);
    if (cleared_) continue;
    uint32_t expected = 0;
    switch (address) {
      case REG_STAT_JOBS_OK: expected = env_.stat_jobs[JOB_OK]; break;
      case REG_STAT_JOBS_REJECTED: expected = env_.stat_jobs[JOB_REJECTED]; break;
      case REG_STAT_JOBS_ABORTED: expected = env_.stat_jobs[JOB_ABORTED]; break;
      case REG_STAT_JOBS_INPUT_ERROR: expected = env_.stat_jobs[JOB_INPUT_ERROR]; break;
      case REG_STAT_CRC_PASS: expected = env_.stat_crc_pass; break;
      case REG_STAT_HALVES: expected = env_.stat_halves; break;
      default: continue;
    }
    if (r.data != expected) {
      env_.error("statistics " + hex(address) + " reads " + std::to_string(r.data) +
                 " at rest, the completions give " + std::to_string(expected));
    }
  }

  // sticky bits, then a full clear leaves STATUS and irq low
  env_.run(8);
  const Env::ApbResult status = env_.apb_read(REG_STATUS);
  check_status(status.data, status.cycle);
  const Env::ApbResult clear = env_.apb_write(REG_STATUS, kStickyBits);
  sticky_.clear(kStickyBits, clear.cycle);
  env_.run(8);
  const uint32_t after = env_.apb_read_expect(REG_STATUS);
  if (after != 0)
    env_.error("STATUS reads " + hex(after) + " after the final clear with nothing outstanding");
  if (env_.irq()) env_.error("irq high at rest with STATUS clear and the completion FIFO empty");
}

void Soak::report() {
  int ok = 0, aborted = 0;
  for (const auto& s : jobs_) {
    if (s->job->expect_status == JOB_OK) ++ok;
    if (s->job->expect_status == JOB_ABORTED) ++aborted;
  }
  std::ostringstream text;
  text << jobs_.size() << " jobs: " << ok << " decoded, " << aborted << " aborted, " << rejected_
       << " rejected, " << probes_ << " reserved-tag probes, " << nonperm_ << " non-permutation";
  env_.note(text.str());
  text.str("");
  text << "aborts landed while";
  for (int phase = PHASE_QUEUED; phase < PHASE_COUNT; ++phase)
    text << " " << kPhaseNames[phase] << " " << landed_[phase];
  text << " (" << decided_before_pop_ << " decided before the completion was read, "
       << half_end_landed_ << " on the last write-back of a half), " << cancelled_
       << " plans cancelled, " << unknown_aborts_ << " aborts of unused tags";
  env_.note(text.str());
  text.str("");
  for (const auto& s : jobs_) {
    if (s->half_end && s->abort_landed) {
      text << " " << s->job->id << " (half " << s->plan_half << ", tag " << s->job->desc.tag << ")";
    }
  }
  if (!text.str().empty()) env_.note("aborts on the last write-back of a half:" + text.str());
  text.str("");
  text << status_reads_ << " STATUS, " << level_reads_ << " LEVEL and " << stat_reads_
       << " statistics reads, " << irq_services_ << " interrupts served, " << stat_clears_
       << " statistics clears, " << strays_sent_ << " stray beats, " << early_packets_
       << " packets ahead of their descriptor, " << polling_pauses_ << " polling pauses";
  env_.note(text.str());
}

void Soak::dump_jobs() {
  std::printf(
      "  jobs of seed %llu (id tag K f1 f2 poly iter_m1 crc agree scale_off, plan, landed, "
      "expected, seen):\n",
      (unsigned long long)env_.seed());
  for (const auto& s : jobs_) {
    const JobData& job = *s->job;
    const Descriptor& d = job.desc;
    std::printf("    %3d %3d %4d %4d %4d %06x %d %d %d %d  %-8s %-8s %-11s %s%s\n", job.id, d.tag,
                d.k, d.f1, d.f2, d.crc_poly, d.iter_m1, int(d.stop_crc), int(d.stop_agree),
                int(d.scale_off), kPhaseNames[s->plan], kPhaseNames[s->landed],
                status_name(job.expect_status),
                job.completed ? job.completion.str().c_str() : "not completed",
                job.have_model && job.expect_status == JOB_OK
                    ? (" model halves=" + std::to_string(job.model.halves) +
                       " stop=" + std::to_string(job.model.stop_reason) +
                       " crc_pass=" + std::to_string(job.model.crc_pass))
                          .c_str()
                    : "");
    if (s->abort_landed) {
      std::printf(
          "        abort landed at cycle %llu, monitor: %d halves done, half %d at %d of %d "
          "write-backs\n",
          (unsigned long long)s->abort_cycle, s->halves_at_abort, s->half_at_abort,
          s->writes_at_abort, segment_steps(d.k));
      for (const HalfRecord& half : job.halves) {
        std::printf("        half %d start %llu writes %d first %llu last %llu%s\n", half.half,
                    (unsigned long long)half.start_cycle, half.writes,
                    (unsigned long long)half.first_write_cycle,
                    (unsigned long long)half.last_write_cycle, half.complete ? " complete" : "");
      }
    }
  }
}

void Soak::run() {
  begin(env_);
  const std::string mode = env_.plusarg_str("poll", "");
  poll_mode_ = Env::PollMode(env_.seed() % 3);
  if (mode == "level") poll_mode_ = Env::PollMode::Level;
  if (mode == "status") poll_mode_ = Env::PollMode::Status;
  if (mode == "irq") poll_mode_ = Env::PollMode::Irq;
  irq_enable_ = poll_mode_ == Env::PollMode::Irq ? uint32_t(STATUS_COMP_AVAILABLE) : 0u;
  clear_mark_.cycle = env_.cycle();
  clears_enabled_ = env_.chance(0.5);

  const int count = int(env_.plusarg_int("jobs", 30));
  env_.set_watchdog(uint64_t(count) * 8000 + 100000);
  env_.set_hook([this] { on_cycle(); });

  try {
    for (int i = 0; i < count; ++i) {
      const int spacing = env_.random_int(0, 99);
      if (spacing < 5) {
        env_.run_until([&] { return env_.outstanding() == 0; }, kStallLimit * 4, "an idle engine");
        env_.run(env_.random_int(0, 3000));
      } else if (spacing < 35) {
        env_.run(env_.random_int(1, 1500));
      }
      SoakJob& s = create_job(false);
      if (s.early_packet) {
        awaiting_push_ = &s;
        env_.run(env_.random_int(1, 200));
      }
      push(s);
      if (s.probe_planned) probe_reservation(s);
    }

    // A closing job gives a waiting stale packet a job to be dropped against.
    closing_ = true;
    env_.set_input_gaps(0.1);
    env_.set_output_ready(0.8);
    if (polling_paused_) {
      polling_paused_ = false;
      env_.set_polling(true);
    }
    push(create_job(true));
    env_.run_until([&] { return settled(); }, kStallLimit * 4,
                   "the aborts and packets of the soak");
    env_.finish();
    env_.run_until([&] { return irq_state_ == IrqState::Idle && env_.apb_idle(); }, 2000,
                   "the interrupt handler");
    env_.set_hook(nullptr);
    final_checks();
  } catch (...) {
    env_.set_hook(nullptr);
    dump_jobs();
    throw;
  }
  report();
  if (env_.errors() > 0) dump_jobs();
}

}  // namespace

HTD_TEST(soak_random, 400000) {
  Soak soak(env);
  soak.run();
}

}  // namespace tb
