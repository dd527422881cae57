#include <algorithm>
#include <array>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <sstream>

#include "tb_tests.h"

namespace tb {
namespace {

constexpr uint64_t kNever = ~0ull;
constexpr uint64_t kStickyLag = 8;      // cycles between a cause and its STATUS bit
constexpr uint64_t kAbortReach = 8;     // cycles an abort may take to stop the write-backs
constexpr uint64_t kDecisionLag = 1;    // cycles from the last write-back of a job to its decision
constexpr int kNearWrites = 12;         // write-backs before a half end that count as near it
constexpr uint64_t kNearCycles = 8;     // cycles after a half end that count as near it
constexpr uint64_t kDecisionSpan = 48;  // cycles after the last write-back still near the decision
constexpr int kLeadMax = 14;            // write-backs left when a timed abort starts counting
constexpr int kDelayMax = 10;           // cycles it counts before posting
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

// where an abort lands, by the monitor
enum Region {
  REGION_QUEUED,
  REGION_LOADING,
  REGION_LOADED,
  REGION_MID_HALF,
  REGION_HALF_END,
  REGION_DECISION,
  REGION_DECIDED,
  REGION_COUNT
};
const char* const kRegionNames[REGION_COUNT] = {"queued",   "loading",  "loaded", "mid-half",
                                                "half end", "decision", "decided"};

// when a decoding abort is posted
enum Window { WINDOW_ANY, WINDOW_HALF_END, WINDOW_DECISION };

const char* sticky_name(uint32_t bit) {
  switch (bit) {
    case STATUS_SLOT_FULL: return "SLOT_FULL";
    case STATUS_COMP_EMPTY: return "COMP_EMPTY";
    case STATUS_UNKNOWN_PACKET: return "UNKNOWN_PACKET";
    default: return "ABORT_NO_MATCH";
  }
}

// STICKY STATUS MODEL

struct Observation {
  uint64_t cycle = 0;
  bool set = false;
  uint64_t clears = 0;  // clears of the bit before the read
};

struct StickyEvent {
  uint32_t bit = 0;
  uint64_t first = kNever;  // earliest cycle the bit can be set
  uint64_t last = kNever;   // cycle by which it has been set
  bool certain = true;      // false: the specification allows the bit to stay clear
  bool pending = false;     // the cause hangs on a race the testbench has not seen decided
  uint64_t clears = 0;      // clears of the bit before the event was added
  std::vector<Observation> seen;  // STATUS reads while pending
};
using EventPtr = std::shared_ptr<StickyEvent>;

int bit_index(uint32_t bit) {
  int index = 0;
  while (bit > 1) {
    bit >>= 1;
    ++index;
  }
  return index;
}

class StickyModel {
 public:
  EventPtr add(uint32_t bit, uint64_t first, uint64_t last, bool certain, bool pending = false) {
    auto event = std::make_shared<StickyEvent>();
    event->bit = bit;
    event->first = first;
    event->last = last;
    event->certain = certain;
    event->pending = pending;
    event->clears = clears_[size_t(bit_index(bit))];
    events_.push_back(event);
    return event;
  }

  // A write-one-to-clear at cycle w removes what was set before it and leaves an event that
  // straddles it undecided.
  void clear(uint32_t mask, uint64_t cycle) {
    for (uint32_t bit = 1; bit <= 8; bit <<= 1) {
      if (mask & bit) ++clears_[size_t(bit_index(bit))];
    }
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
      if (event->bit == bit && event->certain && !event->pending && event->last != kNever &&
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

  void observe(uint32_t status, uint64_t cycle) {
    for (const auto& event : events_) {
      if (!event->pending) continue;
      event->seen.push_back(
          {cycle, (status & event->bit) != 0, clears_[size_t(bit_index(event->bit))]});
    }
  }

  // The race went the way that sets the bit. Reads taken while it was open, with no clear of the
  // bit since the event, must show it once the lag has passed.
  std::string confirm(const EventPtr& event) {
    event->pending = false;
    std::string fault;
    for (const Observation& read : event->seen) {
      if (read.set || !event->certain || read.clears != event->clears || event->last == kNever ||
          read.cycle < event->last + kStickyLag)
        continue;
      fault = std::string("STATUS.") + sticky_name(event->bit) + " clear at cycle " +
              std::to_string(read.cycle) + " after its cause at cycle " +
              std::to_string(event->last);
      break;
    }
    event->seen.clear();
    return fault;
  }

  // The race went the other way. Reads that showed the bit while it was open need another cause,
  // which the model can still tell as long as the bit was not cleared since.
  std::string cancel(const EventPtr& event) {
    event->pending = false;
    event->first = kNever;
    events_.erase(std::remove(events_.begin(), events_.end(), event), events_.end());
    std::string fault;
    const uint64_t clears = clears_[size_t(bit_index(event->bit))];
    for (const Observation& read : event->seen) {
      if (!read.set || read.clears != clears || may_be_set(event->bit, read.cycle)) continue;
      fault = std::string("STATUS.") + sticky_name(event->bit) + " set at cycle " +
              std::to_string(read.cycle) + " with no cause";
      break;
    }
    event->seen.clear();
    return fault;
  }

 private:
  std::vector<EventPtr> events_;
  std::array<uint64_t, 4> clears_{};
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
  int window = WINDOW_ANY;
  int plan_half = 0;
  int plan_writes = 0;  // write-backs of the half seen before the countdown starts
  int plan_beats = 0;
  bool timed = false;   // counted from a half end, with the APB idle gaps off
  int countdown = -1;
  uint64_t plan_delay = 0;
  bool send_stale = true;
  bool probe_planned = false;
  bool probe_done = false;
  bool twin_planned = false;
  int twin = -1;     // the next job with the same tag, pushed right after this one
  int twin_of = -1;  // the job this one is the twin of
  int probe_of = -1;  // the job aborted while queued whose reserved tag this one probes
  bool abort_posted = false;
  bool abort_landed = false;
  bool plan_cancelled = false;

  // abort outcome
  uint64_t abort_cycle = 0;
  int landed = PHASE_NONE;
  int region = -1;
  int halves_at_abort = 0;
  int writes_at_abort = 0;  // of the half in progress
  bool landed_before_pop = false;
  bool from_twin = false;  // reached by the abort of its twin after the twin's decision
  EventPtr stale_event;
  EventPtr drop_event;

  // abort in the cycle of the decision
  bool race_open = false;
  int race_result = -1;  // 0 aborted, 1 decided
  size_t packet_scan = 0;
  int twin_phase = PHASE_NONE;  // of the twin at the abort, while the race is open
  EventPtr race_event;
  std::vector<EventPtr> pending_events;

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
  SoakJob& create_job(bool closing, int twin_tag = -1);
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
  void count_down();
  void post_aborts(uint64_t now);
  bool abort_triggered(const SoakJob& s, uint64_t now) const;
  bool timed_abort_near() const;
  void on_abort_landed(SoakJob& s, const Env::ApbResult& result);

  // abort outcomes
  int phase_at(const SoakJob& s) const;
  int region_at(const SoakJob& s, int phase, uint64_t cycle) const;
  void record_landing(SoakJob& s, uint64_t cycle);
  void meet(SoakJob& s, uint64_t cycle);
  void pass_on(SoakJob& s, uint64_t cycle, bool pending);
  void apply_abort(SoakJob& s, int phase, uint64_t cycle, bool pending);
  void expect_aborted(SoakJob& s, int phase);
  void resolve_races();
  int race_outcome(const SoakJob& s) const;
  void settle_race(SoakJob& s, bool decided);
  bool outcome_open(const SoakJob& s) const;
  bool edge_offset(const SoakJob& s, int& half, int64_t& offset) const;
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
  std::vector<SoakJob*> races_;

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
  int polling_pauses_ = 0, early_packets_ = 0, decided_before_pop_ = 0;
  int regions_[REGION_COUNT] = {};
  int twins_ = 0, twin_landed_[PHASE_COUNT] = {}, races_aborted_ = 0, races_decided_ = 0;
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
// ends any reservation of the tag. A twin or a probe also holds the tag for the job before it.
bool Soak::tag_free(int tag) const {
  if (tag_abort_inflight_[tag] > 0) return false;
  const int user = tag_user_[tag];
  if (user < 0) return true;
  const SoakJob& s = *jobs_[size_t(user)];
  if (!s.job->completed) return false;
  for (int index : {user, s.twin_of, s.probe_of}) {
    if (index < 0) continue;
    const SoakJob& holder = *jobs_[size_t(index)];
    if (holder.packet_wanted && holder.tail_cycle == 0) return false;
    if (holder.plan_pending() || holder.race_open) return false;
    if (holder.abort_landed && holder.landed != PHASE_DECIDED &&
        max_started_index_ <= holder.index)
      return false;
  }
  return true;
}

SoakJob& Soak::create_job(bool closing, int twin_tag) {
  auto record = std::make_unique<SoakJob>();
  SoakJob& s = *record;
  s.index = int(jobs_.size());
  const bool twin = twin_tag >= 0;
  const int tag = twin ? twin_tag : allocate_tag();

  if (!closing && !twin && env_.chance(0.05)) {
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
    if (!closing && !twin && desc.k <= 1024 && env_.chance(0.03)) {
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
    if (!closing && !twin && !s.nonperm && env_.chance(0.3)) plan_abort(s);
    if (s.timed && apb_gaps_ != 0) {
      env_.set_apb_idle_gaps(0);
      apb_gaps_ = 0;
      gaps_zero_since_ = env_.cycle();
    }
    s.early_packet = !twin && s.plan != PHASE_QUEUED && env_.chance(0.1);
  }

  tag_user_[tag] = s.index;
  jobs_.push_back(std::move(record));
  active_.push_back(&s);
  return s;
}

// Decoding aborts land anywhere in a half, around the last write-back of a half that is not the
// job's last, or around the decision. A timed abort starts counting when a few write-backs of its
// half are left, so that it lands from a dozen cycles before that half's last write-back to a
// dozen after it.
void Soak::plan_abort(SoakJob& s) {
  static const int weights[] = {2, 2, 2, 3, 2, 2, 1};
  const JobData& job = *s.job;
  int choice = 0;
  int roll = env_.random_int(0, 13);
  while (roll >= weights[choice]) roll -= weights[choice++];

  const int steps = segment_steps(job.desc.k);
  const int last = job.model.halves - 1;
  switch (choice) {
    case 0:
      s.plan = PHASE_QUEUED;
      s.plan_delay = uint64_t(env_.random_int(0, 300));
      s.send_stale = env_.chance(0.75);
      s.probe_planned = env_.chance(0.3);
      break;
    case 1:
      if (s.beats >= 10) {
        s.plan = PHASE_LOADING;
        s.plan_beats = env_.random_int(2, s.beats - 3);
        break;
      }
      [[fallthrough]];
    case 2:
      s.plan = PHASE_LOADED;
      s.plan_delay = uint64_t(env_.random_int(0, 40));
      break;
    case 3:
      s.plan = PHASE_DECODING;
      s.window = WINDOW_ANY;
      s.plan_half = env_.random_int(0, last);
      s.plan_writes = env_.random_int(0, steps - 1);
      s.plan_delay = env_.chance(0.3) ? uint64_t(env_.random_int(1, 80)) : 0;
      break;
    case 4:
    case 5:
      s.plan = PHASE_DECODING;
      s.timed = true;
      if (choice == 4 && last >= 1) {
        s.window = WINDOW_HALF_END;
        s.plan_half = env_.random_int(0, last - 1);
      } else {
        s.window = WINDOW_DECISION;
        s.plan_half = last;
      }
      s.plan_writes = steps - env_.random_int(1, std::min(kLeadMax, steps));
      s.plan_delay = uint64_t(env_.random_int(0, kDelayMax));
      break;
    default:
      s.plan = PHASE_DECIDED;
      s.plan_delay = uint64_t(env_.chance(0.5) ? env_.random_int(0, 60) : env_.random_int(0, 600));
      break;
  }
  s.twin_planned = (s.window == WINDOW_DECISION || s.plan == PHASE_DECIDED) && env_.chance(0.4);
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
  probe.probe_of = aborted.index;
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
  resolve_races();
  track_beats(now);
  update_jobs(now);
  release_packets(now);
  count_down();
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
    // a twin met by an abort in the cycle of the decision waits to learn whether it was aborted
    if (outcome_open(s)) return;

    if (!closing_ && env_.chance(0.03)) send_stray();
    if (!s.job->pushed) ++early_packets_;
    s.first_beat = beats_sent_;
    beats_sent_ += uint64_t(s.beats);
    env_.send_packet(s.job);
    s.packet_sent = true;
    packets_in_flight_.push_back(&s);
    if (s.landed == PHASE_QUEUED && !s.stale_event) {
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

// A decoding plan counts down from the write-back that starts it. A half-end plan whose half ended
// before that write-back was seen moves on to the next half, and from the last one to the decision.
void Soak::count_down() {
  for (SoakJob* s : active_) {
    if (s->plan != PHASE_DECODING || s->abort_posted || !s->plan_pending()) continue;
    if (s->countdown > 0) {
      --s->countdown;
      continue;
    }
    const JobData& job = *s->job;
    if (s->countdown == 0 || !job.decode_started) continue;
    const bool passed = job.halves_done > s->plan_half;
    const bool reached = !passed && env_.decoding_job() == s->job &&
                         env_.decoding_half() == s->plan_half &&
                         env_.decoding_half_writes() >= s->plan_writes;
    if (passed && s->window == WINDOW_HALF_END) {
      const int last = job.model.halves - 1;
      s->plan_half = std::min(job.halves_done, last);
      if (s->plan_half == last) s->window = WINDOW_DECISION;
      continue;
    }
    if (reached || passed) s->countdown = int(s->plan_delay);
  }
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
      if (s.countdown != 0) return false;
      return !s.timed || (apb_gaps_ == 0 && now >= gaps_zero_since_ + 8);
    default: return s.decided_cycle != 0 && now >= s.decided_cycle + s.plan_delay;
  }
}

// Other APB traffic would delay a timed abort, so the random traffic pauses while one is close.
bool Soak::timed_abort_near() const {
  for (const SoakJob* s : active_) {
    if (!s->timed || s->abort_posted || !s->plan_pending()) continue;
    if (s->countdown >= 0) return true;
    if (env_.decoding_job() == s->job && env_.decoding_half() == s->plan_half &&
        env_.decoding_half_writes() + 48 >= s->plan_writes) {
      return true;
    }
  }
  return false;
}

void Soak::post_aborts(uint64_t now) {
  if (!env_.apb_idle()) return;
  for (SoakJob* s : active_) {
    if (!s->plan_pending() || s->abort_posted) continue;
    if (!abort_triggered(*s, now)) continue;
    s->abort_posted = true;
    env_.apb_post(true, REG_ABORT, uint32_t(s->job->desc.tag), 0xF,
                  [this, s](const Env::ApbResult& result) { on_abort_landed(*s, result); });
    return;
  }
}

void Soak::on_abort_landed(SoakJob& s, const Env::ApbResult& result) {
  s.abort_landed = true;
  s.landed_before_pop = !s.job->completed;
  if (result.error)
    env_.error("ABORT write for tag " + std::to_string(s.job->desc.tag) + " returned pslverr");
  meet(s, result.cycle);
  ++regions_[s.region];
}

// ABORT OUTCOMES

uint64_t last_write(const JobData& job, int half) {
  for (const HalfRecord& record : job.halves) {
    if (record.half == half && record.complete) return record.last_write_cycle;
  }
  return kNever;
}

int Soak::phase_at(const SoakJob& s) const {
  const JobData& job = *s.job;
  const uint64_t accepted = env_.beats_accepted();
  if (!s.packet_sent || accepted <= s.first_beat) return PHASE_QUEUED;
  if (accepted < s.first_beat + uint64_t(s.beats)) return PHASE_LOADING;
  if (!job.decode_started && env_.decoding_job() != s.job) return PHASE_LOADED;
  if (job.halves_done < job.model.halves) return PHASE_DECODING;
  return PHASE_DECIDED;
}

int Soak::region_at(const SoakJob& s, int phase, uint64_t cycle) const {
  switch (phase) {
    case PHASE_QUEUED: return REGION_QUEUED;
    case PHASE_LOADING: return REGION_LOADING;
    case PHASE_LOADED: return REGION_LOADED;
    default: break;
  }
  const JobData& job = *s.job;
  const int last = job.model.halves - 1;
  if (job.halves_done > last) {
    return cycle <= last_write(job, last) + kDecisionSpan ? REGION_DECISION : REGION_DECIDED;
  }
  const int writes = env_.decoding_job() == s.job && env_.decoding_half() == job.halves_done
                         ? env_.decoding_half_writes()
                         : 0;
  if (segment_steps(job.desc.k) - writes <= kNearWrites) {
    return job.halves_done == last ? REGION_DECISION : REGION_HALF_END;
  }
  if (job.halves_done > 0 && cycle <= last_write(job, job.halves_done - 1) + kNearCycles) {
    return REGION_HALF_END;
  }
  return REGION_MID_HALF;
}

void Soak::record_landing(SoakJob& s, uint64_t cycle) {
  const JobData& job = *s.job;
  s.abort_cycle = cycle;
  s.halves_at_abort = job.halves_done;
  s.writes_at_abort = env_.decoding_job() == s.job && env_.decoding_half() == job.halves_done
                          ? env_.decoding_half_writes()
                          : 0;
  s.region = region_at(s, phase_at(s), cycle);
}

// The abort acts on the oldest open job with its tag. A job whose last write-back was performed
// before the abort cycle may have decided already, and the decision follows the last write-back by
// kDecisionLag cycles. The testbench does not see the decision itself, so an abort in that cycle
// may go either way, and the outcome is taken from the hard-decision packet or the completion.
void Soak::meet(SoakJob& s, uint64_t cycle) {
  JobData& job = *s.job;
  record_landing(s, cycle);
  int phase = phase_at(s);
  int* tally = s.from_twin ? twin_landed_ : landed_;
  if (phase == PHASE_DECIDED) {
    const uint64_t last = last_write(job, job.model.halves - 1);
    if (cycle <= last) {
      phase = PHASE_DECODING;
    } else if (cycle <= last + kDecisionLag) {
      s.race_open = true;
      s.packet_scan = env_.hard_packets().size();
      job.expect_status = JOB_ABORTED;
      job.abort_sent = true;
      races_.push_back(&s);
      pass_on(s, cycle, true);
      return;
    } else {
      s.landed = PHASE_DECIDED;
      ++tally[PHASE_DECIDED];
      if (s.landed_before_pop) ++decided_before_pop_;
      pass_on(s, cycle, false);
      return;
    }
  }
  s.landed = phase;
  ++tally[phase];
  apply_abort(s, phase, cycle, false);
}

// After a decision the abort looks for the next open job with the tag, and without one it sets
// ABORT_NO_MATCH. While a race is open what it would do there is only provisional.
void Soak::pass_on(SoakJob& s, uint64_t cycle, bool pending) {
  SoakJob* twin = s.twin >= 0 ? jobs_[size_t(s.twin)].get() : nullptr;
  if (twin && twin->job->pushed && !twin->job->completed) {
    if (!pending) {
      twin->abort_landed = true;
      twin->from_twin = true;
      twin->landed_before_pop = true;
      meet(*twin, cycle);
      return;
    }
    // the twin cannot have started a half before the decision of the job ahead of it
    record_landing(*twin, cycle);
    s.twin_phase = phase_at(*twin);
    apply_abort(*twin, s.twin_phase, cycle, true);
    return;
  }
  EventPtr event = sticky_.add(STATUS_ABORT_NO_MATCH, cycle, cycle, true, pending);
  if (pending) s.race_event = event;
}

void Soak::expect_aborted(SoakJob& s, int phase) {
  JobData& job = *s.job;
  job.expect_status = JOB_ABORTED;
  job.abort_sent = true;
  if (phase == PHASE_QUEUED || phase == PHASE_LOADING) job.may_decode = false;
}

void Soak::apply_abort(SoakJob& s, int phase, uint64_t cycle, bool pending) {
  auto add = [&](uint64_t first, uint64_t last, bool certain) {
    EventPtr event = sticky_.add(STATUS_UNKNOWN_PACKET, first, last, certain, pending);
    if (pending) s.pending_events.push_back(event);
    return event;
  };
  if (!pending) expect_aborted(s, phase);
  switch (phase) {
    case PHASE_QUEUED:
      // a packet already on its way is stale and dropped when it is placed
      if (s.packet_sent && !s.stale_event) s.stale_event = add(kNever, kNever, true);
      break;
    case PHASE_LOADING:
      // The specification does not say whether dropping the rest of a loading packet flags it.
      s.drop_event = add(cycle - kStickyLag, kNever, false);
      break;
    case PHASE_LOADED:
      // a tail still in the input buffer is dropped as the rest of a loading packet
      if (s.tail_cycle == 0 || s.tail_cycle + 8 >= cycle) add(cycle - kStickyLag, cycle + 8, false);
      break;
    default: break;
  }
}

void Soak::resolve_races() {
  for (size_t i = 0; i < races_.size();) {
    SoakJob& s = *races_[i];
    const int outcome = race_outcome(s);
    if (outcome < 0) {
      ++i;
      continue;
    }
    races_.erase(races_.begin() + long(i));
    settle_race(s, outcome == 1);
  }
}

// The hard-decision packet of the job shows that its decision won, which it sends before its
// completion. A completed half of its twin shows that the abort took the job, and so does an
// ABORTED completion.
int Soak::race_outcome(const SoakJob& s) const {
  const JobData& job = *s.job;
  if (s.twin_phase != PHASE_NONE && jobs_[size_t(s.twin)]->job->halves_done > 0) return 0;
  const auto& packets = env_.hard_packets();
  for (size_t i = s.packet_scan; i < packets.size(); ++i) {
    if (packets[i].tag == job.desc.tag) return 1;
  }
  if (job.completed) return job.completion.status == JOB_OK ? 1 : 0;
  return -1;
}

void Soak::settle_race(SoakJob& s, bool decided) {
  JobData& job = *s.job;
  s.race_open = false;
  s.race_result = decided ? 1 : 0;
  SoakJob* twin = s.twin_phase != PHASE_NONE ? jobs_[size_t(s.twin)].get() : nullptr;
  int* tally = s.from_twin ? twin_landed_ : landed_;
  std::vector<std::string> faults;
  if (decided) {
    job.expect_status = JOB_OK;
    s.landed = PHASE_DECIDED;
    ++races_decided_;
    if (s.landed_before_pop) ++decided_before_pop_;
    if (s.race_event) faults.push_back(sticky_.confirm(s.race_event));
    if (twin) {
      for (const auto& event : twin->pending_events) faults.push_back(sticky_.confirm(event));
      twin->abort_landed = true;
      twin->from_twin = true;
      twin->landed_before_pop = !twin->job->completed;
      twin->landed = s.twin_phase;
      expect_aborted(*twin, s.twin_phase);
      ++twin_landed_[s.twin_phase];
    }
  } else {
    s.landed = PHASE_DECODING;
    ++races_aborted_;
    if (s.race_event) faults.push_back(sticky_.cancel(s.race_event));
    if (twin) {
      for (const auto& event : twin->pending_events) faults.push_back(sticky_.cancel(event));
      twin->stale_event.reset();
      twin->drop_event.reset();
    }
  }
  ++tally[s.landed];
  if (twin) twin->pending_events.clear();
  for (const auto& fault : faults) {
    if (fault.empty()) continue;
    env_.error("abort of job " + std::to_string(job.id) + " in the cycle after its last " +
               "write-back, " + (decided ? "decision won: " : "abort won: ") + fault);
  }
}

// Whether the job's status still hangs on an open race
bool Soak::outcome_open(const SoakJob& s) const {
  if (s.race_open) return true;
  if (s.twin_of < 0) return false;
  const SoakJob& first = *jobs_[size_t(s.twin_of)];
  return first.race_open && first.twin_phase != PHASE_NONE;
}

// Cycles from the last write-back of the half in progress at the abort, if it completed, or else of
// the half before it
bool Soak::edge_offset(const SoakJob& s, int& half, int64_t& offset) const {
  if (s.region < REGION_MID_HALF) return false;
  const JobData& job = *s.job;
  for (half = s.halves_at_abort; half >= std::max(0, s.halves_at_abort - 1); --half) {
    const uint64_t cycle = last_write(job, half);
    if (cycle == kNever) continue;
    offset = int64_t(s.abort_cycle) - int64_t(cycle);
    return true;
  }
  return false;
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
  bool timed_pending = false;
  for (const SoakJob* s : active_) timed_pending = timed_pending || (s->timed && s->plan_pending());
  const int gaps = timed_pending ? 0 : env_.random_int(0, 3);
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
  if (!env_.apb_idle() || !env_.chance(apb_rate_) || timed_abort_near()) return;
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
  return next_packet_ == jobs_.size() && races_.empty() && unknown_aborts_inflight_ == 0 &&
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
  sticky_.observe(status, cycle);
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
    if (outcome_open(*jobs_[j])) {
      // OK or ABORTED, and its completion may already be counted
      if (address == REG_STAT_JOBS_OK || address == REG_STAT_JOBS_ABORTED) hi = 1;
      if (address == REG_STAT_CRC_PASS) hi = job.model.crc_pass ? 1 : 0;
    } else if (address == REG_STAT_CRC_PASS) {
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
        // The half in progress counts if its last write-back is performed while the abort takes
        // effect, and after that nothing of the job is issued or written back.
        if (job.halves_done != s.halves_at_abort && job.halves_done != s.halves_at_abort + 1) {
          env_.error(who + " aborted after " + std::to_string(s.halves_at_abort) +
                     " halves at cycle " + std::to_string(s.abort_cycle) + " completed " +
                     std::to_string(job.halves_done));
        }
        const uint64_t reach = s.abort_cycle + kAbortReach;
        for (const HalfRecord& half : job.halves) {
          const bool started = half.start_cycle > reach;
          if (!started && (half.writes == 0 || half.last_write_cycle <= reach)) continue;
          env_.error(who + " aborted at cycle " + std::to_string(s.abort_cycle) +
                     (started ? " started half " : " wrote back half ") +
                     std::to_string(half.half) + " at cycle " +
                     std::to_string(started ? half.start_cycle : half.last_write_cycle));
        }
        break;
      }
      default: break;
    }
  }
  if (!races_.empty()) env_.error("testbench: an abort in the cycle of a decision was not settled");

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
  text << "aborts landed";
  for (int region = 0; region < REGION_COUNT; ++region)
    text << (region ? ", " : " ") << kRegionNames[region] << " " << regions_[region];
  text << "; by the job's state";
  for (int phase = PHASE_QUEUED; phase < PHASE_COUNT; ++phase)
    text << (phase == PHASE_QUEUED ? " " : ", ") << kPhaseNames[phase] << " " << landed_[phase];
  text << "; " << cancelled_ << " plans cancelled, " << unknown_aborts_ << " aborts of unused tags";
  env_.note(text.str());

  // cycles from the last write-back of the half, or write-backs left in a half cut short
  int decision_aborted = 0, decision_won = 0;
  for (int region : {int(REGION_HALF_END), int(REGION_DECISION)}) {
    std::map<int64_t, int> offsets, left;
    for (const auto& s : jobs_) {
      if (!s->abort_landed || s->from_twin || s->region != region) continue;
      if (region == REGION_DECISION) {
        ++(s->landed == PHASE_DECIDED ? decision_won : decision_aborted);
      }
      int half = 0;
      int64_t offset = 0;
      const bool known = edge_offset(*s, half, offset);
      if (known && half == s->halves_at_abort) {
        ++offsets[offset];
      } else if (s->writes_at_abort > 0) {
        ++left[segment_steps(s->job->desc.k) - s->writes_at_abort];
      } else if (known) {
        ++offsets[offset];
      }
    }
    text.str("");
    text << kRegionNames[region] << " aborts by cycles from the last write-back of the half:";
    for (const auto& entry : offsets) text << " " << entry.first << "x" << entry.second;
    if (offsets.empty()) text << " none";
    text << "; halves cut short, by write-backs left:";
    for (const auto& entry : left) text << " " << entry.first << "x" << entry.second;
    if (left.empty()) text << " none";
    env_.note(text.str());
  }
  text.str("");
  text << "near the decision " << decision_aborted << " aborted and " << decision_won
       << " decided, in the cycle after the last write-back " << races_aborted_ << " aborted and "
       << races_decided_ << " decided, " << decided_before_pop_
       << " decided before the completion was read; " << twins_
       << " jobs pushed behind one with the same tag, aborted after its decision while";
  for (int phase = PHASE_QUEUED; phase <= PHASE_DECODING; ++phase)
    text << " " << kPhaseNames[phase] << " " << twin_landed_[phase];
  env_.note(text.str());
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
          "        abort landed at cycle %llu in region %s, monitor: %d halves done, %d of %d "
          "write-backs of the next",
          (unsigned long long)s->abort_cycle, s->region >= 0 ? kRegionNames[s->region] : "-",
          s->halves_at_abort, s->writes_at_abort, segment_steps(d.k));
      int half = 0;
      int64_t offset = 0;
      if (edge_offset(*s, half, offset))
        std::printf(", %+lld cycles from the last write-back of half %d", (long long)offset, half);
      if (s->race_result >= 0)
        std::printf(", in the decision cycle, the %s won", s->race_result ? "decision" : "abort");
      if (s->race_open) std::printf(", in the decision cycle, not settled");
      if (s->from_twin)
        std::printf(", reached after the decision of job %d", jobs_[size_t(s->twin_of)]->job->id);
      if (s->twin >= 0) std::printf(", next job with the tag %d", jobs_[size_t(s->twin)]->job->id);
      std::printf("\n");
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
      if (s.twin_planned) {
        SoakJob& twin = create_job(false, s.job->desc.tag);
        twin.twin_of = s.index;
        s.twin = twin.index;
        push(twin);
        ++twins_;
      }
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
