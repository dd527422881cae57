#include <algorithm>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "tb_tests.h"
#include "tb_timeline.h"

namespace tb {
namespace {

constexpr long kSweep = 5;            // cycles swept on each side of a meet
constexpr int kStrayTag = 255;        // carried by no job
constexpr size_t kAnchorBeat = 6;     // from here on a loading packet is taken one beat per cycle

// SMALL STEPS

int next_tag(int& counter) { return counter++ % 250; }

JobPtr k40_job(Env& env, int tag) {
  Descriptor desc = make_desc(env, 40, tag);
  desc.iter_m1 = 0;
  return awgn_job(env, desc, 2.0);
}

JobPtr k512_job(Env& env, int tag) {
  Descriptor desc = make_desc(env, 512, tag);
  desc.iter_m1 = 0;
  return awgn_job(env, desc, 1.0);
}

std::string sticky_text(uint32_t sticky) {
  std::string text;
  if (sticky & STATUS_SLOT_FULL) text += " SLOT_FULL";
  if (sticky & STATUS_COMP_EMPTY) text += " COMP_EMPTY";
  if (sticky & STATUS_UNKNOWN_PACKET) text += " UNKNOWN_PACKET";
  if (sticky & STATUS_ABORT_NO_MATCH) text += " ABORT_NO_MATCH";
  return text.empty() ? " none" : text;
}

void check_sticky(Env& env, const std::string& where, const char* when, uint32_t expected) {
  const uint32_t seen = take_sticky(env);
  if (seen != expected) {
    env.error(where + "sticky bits " + when + ":" + sticky_text(seen) + ", expected" +
              sticky_text(expected));
  }
}

// Input beats drained, and the last of them placed and acted on
void wait_input(Env& env) {
  env.run_until([&env] { return env.input_idle(); }, 50000, "the queued input beats");
  env.run(8);
}

void check_irq(Env& env, const std::string& where, const Timeline& timeline, uint64_t finish) {
  if (timeline.irq_rise() != finish + 2) {
    env.error(where + "irq rose in cycle " + std::to_string(timeline.irq_rise()) +
              ", expected " + std::to_string(finish + 2) + " from the first finish in cycle " +
              std::to_string(finish));
  }
}

struct Named {
  const char* name;
  JobPtr job;
};

std::string check_statuses(Env& env, const std::string& where, const std::vector<Named>& jobs) {
  std::string text;
  for (const Named& named : jobs) {
    if (!named.job) continue;
    const JobData& job = *named.job;
    const char* seen = job.completed ? status_name(job.completion.status) : "none";
    text += std::string(text.empty() ? "" : ", ") + named.name + " " + seen;
    if (!job.completed || job.completion.status != job.expect_status) {
      env.error(where + named.name + " (tag " + std::to_string(job.desc.tag) + ") completed " +
                seen + ", expected " + status_name(job.expect_status));
    }
  }
  return text;
}

// A probe keeps may_decode even when it is expected REJECTED, so that a wrongly accepted probe
// shows as one wrong completion rather than as write-backs of no job.
void expect_probe(const JobPtr& job, bool refused) {
  job->expect_status = refused ? JOB_REJECTED : JOB_OK;
  job->may_decode = true;
}

void expect_status(const JobPtr& job, int status) {
  switch (status) {
    case JOB_OK:
      job->expect_status = JOB_OK;
      job->may_decode = true;
      break;
    case JOB_ABORTED: expect_abort(job, false); break;
    case JOB_INPUT_ERROR: expect_input_error(job); break;
    default:
      job->expect_status = JOB_REJECTED;
      job->may_decode = false;
      break;
  }
}

// A beat reaches the head of the input buffer in the cycle after it is taken, or in the cycle
// after the beat ahead of it leaves, and while a packet loads or is dropped it is placed there.
uint64_t head_cycle(const std::vector<uint64_t>& takes, size_t beat, uint64_t ahead_placed) {
  return std::max(takes[beat] + 1, ahead_placed + 1);
}

void check_sweep(Env& env, const std::string& what, const std::set<long>& offsets, long low,
                 long high) {
  for (long offset = low; offset <= high; ++offset) {
    if (!offsets.count(offset)) {
      env.error(what + ": no trial at offset " + std::to_string(offset));
      return;
    }
  }
}

// ABORT ACROSS AN INPUT ERROR

enum Fault { FAULT_EARLY_LAST, FAULT_MISSING_LAST, FAULT_TAG_CHANGE, FAULT_SOP_INSIDE, FAULT_COUNT };
const char* const kFaultNames[FAULT_COUNT] = {"early llr_tlast", "missing llr_tlast", "tag change",
                                              "sop inside"};

constexpr size_t kFaultBeat = 20;

struct FaultyStream {
  LlrPacket beats;   // up to the next packet
  size_t error = 0;  // beat whose placement shows the error, the next sop for a cut
};

FaultyStream faulty_stream(Env& env, const JobPtr& job, Fault fault) {
  FaultyStream stream;
  PacketCut cut;
  stream.error = kFaultBeat;
  switch (fault) {
    case FAULT_EARLY_LAST: cut.beats = int(kFaultBeat) + 1; break;
    case FAULT_MISSING_LAST:
      cut.repeats = 2;
      stream.error = size_t(packet_beats(job->desc) - 1);
      break;
    case FAULT_TAG_CHANGE:
      cut.tag_from = int(kFaultBeat);
      cut.tag = kStrayTag;
      break;
    default:
      cut.beats = int(kFaultBeat);
      cut.last = false;
      break;
  }
  stream.beats = cut_packet(env, job, cut);
  return stream;
}

struct FaultSweep {
  std::set<long> offsets[FAULT_COUNT][2];
};

// The faulty job loads a K=512 packet that shows its error in the placement of beat `error` in
// cycle D, and the next job's packet follows without a gap. An abort of the faulty job in access
// cycle A completes it ABORTED up to A = D, in cycle A + 2 or, at A = D, in D + 1. From A = D + 1
// on the input error in D + 1 wins, and the abort takes the queued twin of the same tag or sets
// ABORT_NO_MATCH. The faulty job placed beats, so no outcome reserves its tag. The aborted twin is
// completed when the loader reaches it after the next job's last beat (Tn), and its tag is
// reserved from Tn + 2 until its stale packet is dropped, so a push of the tag in Tn + 3 is
// rejected exactly when the twin was aborted.
void fault_trial(Env& env, Fault fault, bool with_twin, long offset, int& tag, FaultSweep& sweep) {
  const JobPtr faulty = k512_job(env, next_tag(tag));
  faulty->abort_sent = true;
  const int fault_tag = faulty->desc.tag;
  const JobPtr next = k40_job(env, next_tag(tag));
  const JobPtr twin = with_twin ? k40_job(env, fault_tag) : nullptr;
  const JobPtr after = k40_job(env, next_tag(tag));
  const JobPtr probe = k40_job(env, fault_tag);
  for (const JobPtr& job : {faulty, next, twin, after}) {
    if (job) env.push(job);
  }
  env.stage(probe->desc);

  const FaultyStream stream = faulty_stream(env, faulty, fault);
  const size_t next_sop = stream.beats.size();
  const size_t next_tail = next_sop + size_t(packet_beats(next->desc)) - 1;
  const bool cut = fault == FAULT_SOP_INSIDE;

  // planned steps
  Timeline timeline(env);
  uint64_t planned_error = 0;
  uint64_t abort_cycle = 0;
  uint64_t probe_cycle = 0;
  std::vector<uint64_t> placed;
  timeline.send_at(env.cycle() + 8, [&] {
    env.send_beats(stream.beats);
    env.send_packet(next);
  });
  timeline.on_take(kAnchorBeat, [&](uint64_t cycle) {
    planned_error = cycle + (stream.error - kAnchorBeat) + 1;
    abort_cycle = uint64_t(long(planned_error) + offset);
    timeline.write_at(abort_cycle, REG_ABORT, uint32_t(fault_tag), "ABORT write");
    if (!twin) {
      probe_cycle = std::max(planned_error, abort_cycle) + 2;
      timeline.push_at(probe_cycle, probe, "push of the faulty job's tag");
    }
  });
  timeline.on_take(next_tail, [&](uint64_t) {
    const std::vector<uint64_t>& takes = timeline.takes();
    placed.assign(takes.size(), 0);
    placed[0] = takes[0] + 1;
    for (size_t beat = 1; beat < takes.size(); ++beat) {
      placed[beat] = head_cycle(takes, beat, placed[beat - 1]);
      if (cut && beat == next_sop) ++placed[beat];  // a cutting sop waits a cycle at the head
    }
    if (twin) {
      probe_cycle = placed[next_tail] + 3;
      timeline.push_at(probe_cycle, probe, "push of the twin's tag");
    }
  });
  timeline.run([&] { return timeline.irq_rise() != 0; });

  // expected outcome
  const uint64_t error_placed = cut ? placed[next_sop] - 1 : placed[stream.error];
  const long actual = long(abort_cycle) - long(error_placed);
  sweep.offsets[fault][with_twin].insert(actual);
  const std::string where = std::string(kFaultNames[fault]) + (twin ? " with a twin" : "") +
                            ", error placed in cycle " + std::to_string(error_placed) +
                            ", abort at " + (actual < 0 ? "" : "+") + std::to_string(actual) + ": ";
  if (error_placed != planned_error) {
    env.error(where + "the error beat was placed in cycle " + std::to_string(error_placed) +
              ", planned for " + std::to_string(planned_error) +
              " from one beat per cycle while the packet loads");
  }
  const bool abort_takes_faulty = actual <= 0;
  expect_status(faulty, abort_takes_faulty ? JOB_ABORTED : JOB_INPUT_ERROR);
  if (twin) expect_status(twin, abort_takes_faulty ? JOB_OK : JOB_ABORTED);
  const bool probe_refused = twin && !abort_takes_faulty;
  expect_probe(probe, probe_refused);
  check_irq(env, where, timeline, std::min(abort_cycle + 2, error_placed + 1));

  // rest of the stream
  const JobPtr closer = k40_job(env, next_tag(tag));
  env.push(closer);
  if (twin) env.send_packet(twin);
  env.send_packet(after);
  wait_input(env);
  const uint32_t first_sticky = twin ? (abort_takes_faulty ? 0 : STATUS_UNKNOWN_PACKET)
                                     : (abort_takes_faulty ? 0 : STATUS_ABORT_NO_MATCH);
  check_sticky(env, where, "after the stale packet", first_sticky);
  env.send_packet(probe);
  env.send_packet(closer);
  settle(env);
  check_sticky(env, where, "after the probe's packet", probe_refused ? STATUS_UNKNOWN_PACKET : 0);
  const std::string outcome = check_statuses(
      env, where, {{"faulty", faulty}, {"next", next}, {"twin", twin}, {"after", after},
                   {"probe", probe}, {"closer", closer}});
  env.note(where + outcome + ", probe pushed in cycle " + std::to_string(probe_cycle));
}

}  // namespace

// An abort of a loading job is swept from five cycles before to five after the placement of the
// beat that shows its input error, for every kind of input error, alone and with a queued twin
// of the same tag. The jobs behind decode exactly.
HTD_TEST(abort_sweep_input_error, 1500000) {
  begin(env);
  env.set_poll_mode(Env::PollMode::Level);
  env.set_input_gaps(0.0);
  env.set_output_ready(1.0);
  env.apb_write_expect(REG_IRQ_ENABLE, STATUS_COMP_AVAILABLE, false);
  int tag = 0;
  FaultSweep sweep;
  for (int fault = 0; fault < FAULT_COUNT; ++fault) {
    for (int twin = 0; twin < 2; ++twin) {
      for (long offset = -kSweep; offset <= kSweep; ++offset) {
        settle(env);
        fault_trial(env, Fault(fault), twin == 1, offset, tag, sweep);
      }
      check_sweep(env, std::string(kFaultNames[fault]) + (twin ? " with a twin" : ""),
                  sweep.offsets[fault][twin], -kSweep, kSweep);
    }
  }
  env.set_polling(true);
  env.apb_write_expect(REG_IRQ_ENABLE, 0, false);
  good_jobs(env, 2, 200);
  env.finish();
}

namespace {

// ABORT ACROSS A LATER JOB'S PLACEMENT

// Queued jobs J0 to Jn-1 wait for input and the packet of the later job L arrives. Its sop beat
// is taken in N and placed in D = N + 1, which completes Jj with INPUT_ERROR in D + 1 + j and
// places the beat into L in D + n. An abort of Jt in access cycle A completes it ABORTED up to
// A = D + t, and then its tag is reserved from its finish until the cycle after L's placement.
// J0 aborted before D - 1 finishes in A + 2 and is not passed over, so every later step comes a
// cycle earlier. The probe push of Jt's tag lands one or two cycles after L's placement, or two
// after the abort if that is later.
void later_tag_trial(Env& env, int count, int target, long offset, uint64_t probe_delay, int& tag,
                     std::set<long>& offsets) {
  std::vector<JobPtr> queued;
  for (int i = 0; i < count; ++i) {
    queued.push_back(k40_job(env, next_tag(tag)));
    env.push(queued.back());
  }
  const JobPtr later = k40_job(env, next_tag(tag));
  env.push(later);
  const JobPtr victim = queued[size_t(target)];
  victim->abort_sent = true;
  const JobPtr probe = k40_job(env, victim->desc.tag);
  env.stage(probe->desc);

  // planned steps
  Timeline timeline(env);
  const uint64_t sop_taken = env.cycle() + 12;
  const uint64_t sop_placed = sop_taken + 1;
  const uint64_t abort_cycle = uint64_t(long(sop_placed) + target + offset);
  const bool aborted = abort_cycle <= sop_placed + uint64_t(target);
  const bool early = target == 0 && abort_cycle + 2 <= sop_placed;
  const uint64_t later_placed = sop_placed + uint64_t(count) - (early ? 1 : 0);
  const uint64_t probe_cycle = std::max(later_placed + probe_delay, abort_cycle + 2);
  timeline.send_at(sop_taken, [&] { env.send_packet(later); });
  timeline.write_at(abort_cycle, REG_ABORT, uint32_t(victim->desc.tag), "ABORT write");
  timeline.push_at(probe_cycle, probe, "push of the victim's tag");
  timeline.run([&] { return timeline.irq_rise() != 0; });
  if (timeline.takes().empty() || timeline.takes()[0] != sop_taken) {
    throw TestFailure("sop beat of the later job taken in cycle " +
                      std::to_string(timeline.takes().empty() ? 0 : timeline.takes()[0]) +
                      ", planned for " + std::to_string(sop_taken) + " with llr_tready high");
  }
  offsets.insert(offset);

  // expected outcome
  const std::string where = std::to_string(count) + " passed over, abort of J" +
                            std::to_string(target) + " at D" + (offset + target < 0 ? "" : "+") +
                            std::to_string(offset + target) + ", probe at L+" +
                            std::to_string(long(probe_cycle) - long(later_placed)) + ": ";
  for (const JobPtr& job : queued) expect_status(job, JOB_INPUT_ERROR);
  if (aborted) expect_status(victim, JOB_ABORTED);
  const bool probe_refused = aborted && probe_cycle <= later_placed + 1;
  expect_probe(probe, probe_refused);
  const uint64_t first_finish =
      target == 0 && aborted ? std::min(abort_cycle + 2, sop_placed + 1) : sop_placed + 1;
  check_irq(env, where, timeline, first_finish);

  // rest of the stream
  const JobPtr closer = k40_job(env, next_tag(tag));
  env.push(closer);
  wait_input(env);
  check_sticky(env, where, "after the placement", aborted ? 0 : STATUS_ABORT_NO_MATCH);
  env.send_packet(probe);
  env.send_packet(closer);
  settle(env);
  check_sticky(env, where, "after the probe's packet", probe_refused ? STATUS_UNKNOWN_PACKET : 0);
  std::vector<Named> named;
  static const char* const kNames[] = {"J0", "J1", "J2"};
  for (int i = 0; i < count; ++i) named.push_back({kNames[i], queued[size_t(i)]});
  named.push_back({"later", later});
  named.push_back({"probe", probe});
  named.push_back({"closer", closer});
  env.note(where + check_statuses(env, where, named));
}

}  // namespace

// A later job's packet passes over two or three queued jobs while an abort of each of them in
// turn is swept from five cycles before to five after the placement that shows its input error.
HTD_TEST(abort_sweep_later_tag, 1500000) {
  begin(env);
  env.set_poll_mode(Env::PollMode::Level);
  env.set_input_gaps(0.0);
  env.set_output_ready(1.0);
  env.apb_write_expect(REG_IRQ_ENABLE, STATUS_COMP_AVAILABLE, false);
  int tag = 0;
  for (int count = 2; count <= 3; ++count) {
    for (int target = 0; target < count; ++target) {
      std::set<long> offsets;
      for (long offset = -kSweep; offset <= kSweep; ++offset) {
        for (uint64_t probe_delay = 1; probe_delay <= 2; ++probe_delay) {
          settle(env);
          later_tag_trial(env, count, target, offset, probe_delay, tag, offsets);
        }
      }
      check_sweep(env, std::to_string(count) + " passed over, target J" + std::to_string(target),
                  offsets, -kSweep, kSweep);
    }
  }
  env.set_polling(true);
  env.apb_write_expect(REG_IRQ_ENABLE, 0, false);
  good_jobs(env, 2, 200);
  env.finish();
}

namespace {

// STALE PACKET OF A QUEUED ABORT

// The job `aborted` is aborted while queued behind the loading job `ahead`, whose last beat is
// placed in T. The loader's step for it is T + 1, so it finishes ABORTED in S = T + 2. Its stale
// packet follows with a gap of `gap` cycles, and its sop beat is placed in D, the cycle in which
// it reaches the head. Without a gap D = T + 1, the cycle of the step, so the packet is the
// aborted job's own stale packet and the step reserves nothing. With a gap the tag is reserved
// from S, and the loader drops the packet as stale even when a pushed job of the tag waits. Either
// way the drop sets UNKNOWN_PACKET in D + 1, which also ends a reservation, so a push of the tag
// in P is rejected only for a reservation and S <= P <= D + 1. The stale packet never loads the
// pushed job, and `behind` and the pushed job decode their own packets.
void stale_trial(Env& env, uint64_t gap, long push_offset, int& tag, std::set<long>& from_finish,
                 std::set<long>& from_drop) {
  const JobPtr ahead = k512_job(env, next_tag(tag));
  const JobPtr aborted = k40_job(env, next_tag(tag));
  const JobPtr behind = k40_job(env, next_tag(tag));
  env.push(ahead);
  env.push(aborted);
  env.push(behind);
  expect_status(aborted, JOB_ABORTED);
  env.abort(aborted->desc.tag);
  const JobPtr reuse = awgn_job(env, aborted->desc, 2.0);
  env.stage(reuse->desc);
  const LlrPacket stale = env.build_packet(*aborted, true);
  const size_t ahead_beats = size_t(packet_beats(ahead->desc));

  // planned steps
  Timeline timeline(env);
  uint64_t planned_done = 0;
  uint64_t push_cycle = 0;
  timeline.send_at(env.cycle() + 8, [&] {
    env.send_packet(ahead);
    if (gap == 0) env.send_beats(stale);
  });
  timeline.on_take(kAnchorBeat, [&](uint64_t cycle) {
    planned_done = cycle + (ahead_beats - 1 - kAnchorBeat) + 1;
    push_cycle = uint64_t(long(planned_done) + push_offset);
    timeline.push_at(push_cycle, reuse, "push of the aborted tag");
    if (gap > 0) timeline.send_at(planned_done + gap, [&] { env.send_beats(stale); });
  });
  timeline.run([&] { return timeline.takes().size() > ahead_beats; });

  // expected outcome
  const std::vector<uint64_t>& takes = timeline.takes();
  uint64_t placed = takes[0] + 1;
  for (size_t beat = 1; beat < ahead_beats; ++beat) placed = head_cycle(takes, beat, placed);
  const uint64_t done = placed;
  const uint64_t finish = done + 2;
  const uint64_t stale_placed = head_cycle(takes, ahead_beats, done);
  const uint64_t drop = stale_placed + 1;
  const bool reserved = stale_placed > done + 1;
  const bool refused = reserved && push_cycle >= finish && push_cycle <= drop;
  from_finish.insert(long(push_cycle) - long(finish));
  from_drop.insert(long(push_cycle) - long(drop));
  const std::string where = "gap " + std::to_string(gap) + ", aborted job finished in S=" +
                            std::to_string(finish) + ", stale sop placed in " +
                            std::to_string(stale_placed) + ", push at S" +
                            (push_cycle < finish ? "-" : "+") +
                            std::to_string(push_cycle < finish ? finish - push_cycle
                                                               : push_cycle - finish) +
                            ": ";
  if (done != planned_done) {
    env.error(where + "the last beat ahead was placed in cycle " + std::to_string(done) +
              ", planned for " + std::to_string(planned_done) +
              " from one beat per cycle while the packet loads");
  }
  expect_status(behind, JOB_OK);
  expect_probe(reuse, refused);
  env.run_until([&] { return env.cycle() > drop + 2; }, 100, "the stale placement");

  // rest of the stream
  check_sticky(env, where, "after the stale sop", STATUS_UNKNOWN_PACKET);
  const JobPtr closer = k40_job(env, next_tag(tag));
  env.push(closer);
  env.send_packet(behind);
  env.send_packet(reuse);
  env.send_packet(closer);
  settle(env);
  check_sticky(env, where, "after the later packets", refused ? STATUS_UNKNOWN_PACKET : 0);
  env.note(where + check_statuses(env, where,
                                  {{"ahead", ahead}, {"aborted", aborted}, {"behind", behind},
                                   {"push", reuse}, {"closer", closer}}));
}

}  // namespace

// A push of a job's tag swept around the start and the end of the reservation that its abort
// while queued makes, with the stale packet arriving in the loader's step for the job, which then
// reserves nothing, and twelve cycles later.
HTD_TEST(tag_reserve_stale_sweep, 1500000) {
  begin(env);
  env.set_poll_mode(Env::PollMode::Level);
  env.set_input_gaps(0.0);
  env.set_output_ready(1.0);
  int tag = 0;
  for (uint64_t gap : {uint64_t(0), uint64_t(12)}) {
    std::set<long> from_finish, from_drop;
    const long last = gap == 0 ? 8 : 19;
    for (long offset = -3; offset <= last; ++offset) {
      settle(env);
      stale_trial(env, gap, offset, tag, from_finish, from_drop);
    }
    const std::string what = "stale packet after a gap of " + std::to_string(gap);
    check_sweep(env, what + ", push from the reservation start", from_finish, -kSweep, kSweep);
    check_sweep(env, what + ", push from the reservation end", from_drop, -kSweep, kSweep);
  }
  env.set_polling(true);
  good_jobs(env, 2, 200);
  env.finish();
}

// ONE-BEAT PACKET AND RESERVATIONS

namespace {

// Two queued jobs are aborted, so both tags are reserved. The expected job then gets a packet of
// one beat, placed in D, which completes it with INPUT_ERROR in D + 1 and ends every reservation
// in D + 1. A push of a reserved tag is rejected up to D + 1 and accepted from D + 2. With an
// abort of the expected job in D the job completes ABORTED in D + 1 instead, and its own tag is
// not reserved because the beat was placed into it. `probed` selects the tag of the push, 2 for
// the expected job's own.
void one_beat_trial(Env& env, int probed, long offset, bool abort_single, int& tag,
                    std::set<long>& offsets) {
  const JobPtr reserved[2] = {k40_job(env, next_tag(tag)), k40_job(env, next_tag(tag))};
  const JobPtr single = k40_job(env, next_tag(tag));
  for (const JobPtr& job : reserved) env.push(job);
  env.push(single);
  for (const JobPtr& job : reserved) {
    expect_status(job, JOB_ABORTED);
    env.abort(job->desc.tag);
  }
  env.run_until([&] { return ((env.apb_read_expect(REG_LEVEL) >> 8) & 0x1F) == 2; }, 2000,
                "the completions of the aborted jobs");
  env.pop_completion();
  env.pop_completion();
  env.run(4);
  const JobPtr probe = k40_job(env, probed < 2 ? reserved[probed]->desc.tag : single->desc.tag);
  env.stage(probe->desc);
  PacketCut cut;
  cut.beats = 1;
  const LlrPacket beat = cut_packet(env, single, cut);

  // planned steps
  Timeline timeline(env);
  const uint64_t taken = env.cycle() + 12;
  const uint64_t placed = taken + 1;
  const uint64_t push_cycle = uint64_t(long(placed) + offset);
  timeline.send_at(taken, [&] { env.send_beats(beat); });
  if (abort_single) {
    single->abort_sent = true;
    timeline.write_at(placed, REG_ABORT, uint32_t(single->desc.tag), "ABORT write");
  }
  timeline.push_at(push_cycle, probe, "push of a reserved tag");
  timeline.run([&] { return timeline.irq_rise() != 0; });
  if (timeline.takes().empty() || timeline.takes()[0] != taken) {
    throw TestFailure("one-beat packet taken in cycle " +
                      std::to_string(timeline.takes().empty() ? 0 : timeline.takes()[0]) +
                      ", planned for " + std::to_string(taken) + " with llr_tready high");
  }
  offsets.insert(offset);

  // expected outcome
  const std::string where = std::string(abort_single ? "abort in D, " : "") + "push of " +
                            (probed < 2 ? "reserved tag " + std::to_string(probed) : "its own tag") +
                            ", one beat placed in D=" + std::to_string(placed) + ", push at D" +
                            (offset < 0 ? "" : "+") + std::to_string(offset) + ": ";
  expect_status(single, abort_single ? JOB_ABORTED : JOB_INPUT_ERROR);
  const bool refused = probed < 2 && push_cycle <= placed + 1;
  expect_probe(probe, refused);
  check_irq(env, where, timeline, placed + 1);
  wait_input(env);
  check_sticky(env, where, "after the one-beat packet", 0);

  // the tags not probed are free as well
  std::vector<Named> named = {{"single", single}, {"probe", probe}};
  std::vector<JobPtr> later;
  for (int index = 0; index < 2; ++index) {
    if (index != probed) later.push_back(k40_job(env, reserved[index]->desc.tag));
  }
  later.push_back(k40_job(env, next_tag(tag)));
  for (const JobPtr& job : later) env.push(job);
  env.send_packet(probe);
  for (const JobPtr& job : later) env.send_packet(job);
  settle(env);
  check_sticky(env, where, "after the later packets", refused ? STATUS_UNKNOWN_PACKET : 0);
  for (const JobPtr& job : later) named.push_back({"later", job});
  env.note(where + check_statuses(env, where, named));
}

}  // namespace

// A push of a reserved tag swept around the end of every reservation by a one-beat packet, and a
// push of the expected job's own tag after an abort that meets its one-beat packet.
HTD_TEST(tag_reserve_one_beat, 600000) {
  begin(env);
  env.set_poll_mode(Env::PollMode::Level);
  env.set_input_gaps(0.0);
  env.set_output_ready(1.0);
  env.apb_write_expect(REG_IRQ_ENABLE, STATUS_COMP_AVAILABLE, false);
  int tag = 0;
  for (int probed = 0; probed < 2; ++probed) {
    std::set<long> offsets;
    for (long offset = -kSweep; offset <= kSweep + 1; ++offset) {
      settle(env);
      one_beat_trial(env, probed, offset, false, tag, offsets);
    }
    check_sweep(env, "one-beat packet, push of reserved tag " + std::to_string(probed), offsets,
                -kSweep, kSweep + 1);
  }
  std::set<long> offsets;
  for (long offset = 2; offset <= 3; ++offset) {
    settle(env);
    one_beat_trial(env, 2, offset, true, tag, offsets);
  }
  env.set_polling(true);
  env.apb_write_expect(REG_IRQ_ENABLE, 0, false);
  good_jobs(env, 2, 200);
  env.finish();
}

// STATUS WRITE AT A SET

// A one-beat packet for no waiting job is placed in the cycle after it is taken and sets
// UNKNOWN_PACKET in U, the cycle after. A STATUS read shows the bit from access cycle U + 1 on.
// A STATUS write that clears the bit is swept from U - 3 to U + 3, and the bit must read set
// after every write up to U.
HTD_TEST(reg_status_clear_at_set, 100000) {
  begin(env);
  env.set_poll_mode(Env::PollMode::Level);
  env.set_polling(false);
  env.set_input_gaps(0.0);
  const JobPtr waiting = k40_job(env, 1);
  env.push(waiting);
  LlrBeat stray;
  stray.sop = true;
  stray.last = true;
  stray.tag = kStrayTag;
  std::set<long> read_offsets, write_offsets;
  for (int clear = 0; clear < 2; ++clear) {
    for (long offset = -3; offset <= 3; ++offset) {
      env.run(8);
      Timeline timeline(env);
      const uint64_t taken = env.cycle() + 12;
      const uint64_t set_cycle = taken + 2;
      const uint64_t access = uint64_t(long(set_cycle) + offset);
      Env::ApbResult read;
      timeline.send_at(taken, [&] { env.send_beats({stray}); });
      if (clear) {
        timeline.write_at(access, REG_STATUS, STATUS_UNKNOWN_PACKET, "STATUS write");
      } else {
        timeline.at(access - kApbLatency, [&] {
          env.apb_post(false, REG_STATUS, 0, 0, [&](const Env::ApbResult& r) { read = r; });
        });
      }
      timeline.run([&] { return !timeline.takes().empty() && env.apb_idle(); });
      if (timeline.takes()[0] != taken) {
        throw TestFailure("stray packet taken in cycle " + std::to_string(timeline.takes()[0]) +
                          ", planned for " + std::to_string(taken) + " with llr_tready high");
      }
      env.run(4);
      const std::string where = std::string(clear ? "STATUS clear" : "STATUS read") + " in U" +
                                (offset < 0 ? "" : "+") + std::to_string(offset) +
                                " of UNKNOWN_PACKET set in U=" + std::to_string(set_cycle) + ": ";
      if (!clear) {
        read_offsets.insert(offset);
        if (read.cycle != access) throw TestFailure(where + "read landed in " + std::to_string(read.cycle));
        const bool shown = offset >= 1;
        if (bool(read.data & STATUS_UNKNOWN_PACKET) != shown) {
          env.error(where + "read " + hex(read.data) + ", UNKNOWN_PACKET expected " +
                    (shown ? "set" : "clear"));
        }
      } else {
        write_offsets.insert(offset);
      }
      const bool kept = !clear || offset <= 0;
      const uint32_t status = env.apb_read_expect(REG_STATUS) & 0xF;
      if (status != (kept ? STATUS_UNKNOWN_PACKET : 0)) {
        env.error(where + "STATUS " + hex(status) + " afterwards, expected " +
                  hex(kept ? STATUS_UNKNOWN_PACKET : 0));
      }
      if (status) env.apb_write_expect(REG_STATUS, status, false);
    }
  }
  check_sweep(env, "STATUS read around UNKNOWN_PACKET", read_offsets, -3, 3);
  check_sweep(env, "STATUS clear around UNKNOWN_PACKET", write_offsets, -3, 3);
  env.send_packet(waiting);
  env.set_polling(true);
  env.finish();
}

// STATUS STROBES

// Every strobe pattern writes STATUS with all sticky bits set. Only a write with apb_pstrb[0]
// clears the bits it writes as 1, and irq follows with every sticky bit enabled.
HTD_TEST(reg_status_strobes, 400000) {
  begin(env);
  env.set_poll_mode(Env::PollMode::Level);
  env.set_polling(false);
  env.apb_write_expect(REG_IRQ_ENABLE, 0xF, false);

  // slots filled by jobs that wait for input
  std::vector<JobPtr> jobs;
  for (int i = 0; i < kSlots; ++i) {
    jobs.push_back(k40_job(env, i));
    env.push(jobs.back());
  }
  const JobPtr refused = k40_job(env, 99);
  LlrBeat stray;
  stray.tag = kStrayTag;
  stray.last = true;

  auto set_sticky = [&] {
    env.push(refused, true);
    env.apb_read_expect(REG_COMPLETION, true);
    const uint64_t before = env.beats_accepted();
    env.send_beats({stray});
    env.run_until([&] { return env.beats_accepted() > before; }, 200, "the stray beat");
    env.apb_write_expect(REG_ABORT, 200, false);
    env.run(6);
  };

  int patterns = 0;
  for (uint32_t strobe = 0; strobe < 16; ++strobe) {
    for (int trial = 0; trial < 3; ++trial) {
      set_sticky();
      const uint32_t before = env.apb_read_expect(REG_STATUS);
      if (before != 0xF) {
        env.error("STATUS " + hex(before) + " before the strobe write, expected 0x0000000f");
      }
      const uint32_t written = trial == 0 ? 0xFu : uint32_t(env.random_int(1, 14));
      const uint32_t data = written | (env.chance(0.5) ? STATUS_COMP_AVAILABLE : 0);
      env.apb_write_expect(REG_STATUS, data, false, strobe);
      const uint32_t expected = (strobe & 1) ? 0xFu & ~written : 0xFu;
      const uint32_t after = env.apb_read_expect(REG_STATUS);
      if (after != expected) {
        env.error("STATUS write of " + hex(data) + " with strobes " + std::to_string(strobe) +
                  " left " + hex(after) + ", expected " + hex(expected));
      }
      env.run(2);
      if (env.irq() != (expected != 0)) {
        env.error("irq " + std::string(env.irq() ? "high" : "low") + " with STATUS " +
                  hex(expected) + " and every sticky bit enabled");
      }
      ++patterns;
    }
  }
  env.note(std::to_string(patterns) + " STATUS writes checked");

  env.apb_write_expect(REG_STATUS, 0xF, false);
  env.apb_write_expect(REG_IRQ_ENABLE, 0, false);
  for (const JobPtr& job : jobs) env.send_packet(job);
  env.set_polling(true);
  env.finish();
  const uint32_t status = env.apb_read_expect(REG_STATUS);
  if (status != 0) env.error("STATUS " + hex(status) + " after every pop");
}

// LATER TAG PAST A REJECTED OR ABORTED JOB

namespace {

constexpr uint64_t kNever = ~0ull;

enum Between { BETWEEN_REJECTED, BETWEEN_ABORTED };
const char* const kBetweenNames[2] = {"J2 rejected", "J2 aborted"};

// What becomes of J3 and of the sop beat of its packet
enum Fate { FATE_LOADS, FATE_DROPPED, FATE_HELD, FATE_ABORTED_LOADING };
const char* const kFateNames[4] = {"J3 loads", "sop dropped in D",
                                   "held sop dropped after the abort", "J3 aborted while loading"};

struct Reservation {
  uint64_t start = kNever;  // cycle in which the tag becomes reserved, 0 before the trial
  uint64_t end = kNever;    // cycle in which the reservation ends
  bool refuses(uint64_t push) const { return start != kNever && push >= start && push <= end; }
};

struct PassPlan {
  Between between = BETWEEN_REJECTED;
  bool abort = false;  // abort of J3 in D + offset, else a single probe push in D + offset
  long offset = 0;
  bool probe_between = false;  // probe J2's tag instead of the older reservation
};

JobPtr clone_job(Env& env, const JobPtr& job, int tag) {
  Descriptor desc = job->desc;
  desc.tag = tag;
  return env.make_job_custom(desc, job->bits, job->sys, job->par1, job->par2, job->tail);
}

std::string offset_text(const char* base, long offset) {
  return base + std::string(offset < 0 ? "" : "+") + std::to_string(offset);
}

// A queued job aborted ahead of the trial holds a reservation of the older tag. J1 waits for
// input, J2 was rejected at push or aborted while queued, and J3's packet arrives on an idle
// input, so its sop beat is placed in D. The placement is the step for J1, which completes
// INPUT_ERROR in D + 1, J2 takes its own step in D + 1 and the beat goes into J3 in D + 2, which
// ends every reservation in D + 3. An aborted J2 completes in D + 2 and is reserved from then.
// An abort of J3 reaches the loader in the cycle after its access cycle:
//  - written before D, it is seen by the placement, which finds the packet to be J3's stale
//    packet, so the packet is dropped, J1 keeps waiting and the later step for J3 reserves nothing
//  - written in D or D + 1, during the skip, it stops the skip, and the held beat is dropped in
//    the cycle after the write as J3's stale packet. J3 completes in D + 3 and its tag is not
//    reserved
//  - written from D + 2 on, it finds the beat placed into loading J3, which completes ABORTED two
//    cycles after the write
// The third beat is taken in the cycle after the sop beat leaves the head.
// With an abort the older tag is pushed in D + 4 or two cycles after the abort, whichever is
// later, and J3's tag two cycles after that.
void pass_over_trial(Env& env, const PassPlan& plan, int& tag, std::set<long>& offsets) {
  const JobPtr older = k40_job(env, next_tag(tag));
  env.push(older);
  expect_status(older, JOB_ABORTED);
  env.abort(older->desc.tag);
  settle(env);

  // jobs of the pass-over
  const JobPtr first = k40_job(env, next_tag(tag));
  Descriptor between_desc = make_desc(env, 40, next_tag(tag));
  between_desc.iter_m1 = 0;
  JobPtr between;
  if (plan.between == BETWEEN_REJECTED) {
    between_desc.f1 = between_desc.f1 > 1 ? between_desc.f1 - 1 : 2;
    if (descriptor_legal(between_desc)) throw TestFailure("descriptor with an even f1 is legal");
    between = env.make_rejected(between_desc);
  } else {
    between = awgn_job(env, between_desc, 2.0);
  }
  const JobPtr matched = k40_job(env, next_tag(tag));
  for (const JobPtr& job : {first, between, matched}) env.push(job);
  if (plan.between == BETWEEN_ABORTED) {
    expect_status(between, JOB_ABORTED);
    env.abort(between->desc.tag);
  }
  const int older_tag = older->desc.tag;
  const int between_tag = between->desc.tag;
  const int matched_tag = matched->desc.tag;

  std::vector<JobPtr> probes;
  if (plan.abort) {
    probes = {clone_job(env, matched, older_tag), clone_job(env, matched, matched_tag)};
  } else {
    probes = {clone_job(env, matched, plan.probe_between ? between_tag : older_tag)};
  }
  env.stage(probes.front()->desc);

  // planned steps
  Timeline timeline(env);
  const uint64_t sop_taken = env.cycle() + 12;
  const uint64_t placed = sop_taken + 1;
  uint64_t abort_cycle = 0;
  std::vector<uint64_t> push_cycles;
  timeline.send_at(sop_taken, [&] { env.send_packet(matched); });
  if (plan.abort) {
    matched->abort_sent = true;
    abort_cycle = uint64_t(long(placed) + plan.offset);
    timeline.write_at(abort_cycle, REG_ABORT, uint32_t(matched_tag), "ABORT write");
    const uint64_t older_push = std::max(placed + 4, abort_cycle + 2);
    push_cycles = {older_push, older_push + 2};
  } else {
    push_cycles = {uint64_t(long(placed) + plan.offset)};
  }
  for (size_t i = 0; i < probes.size(); ++i) {
    timeline.push_at(push_cycles[i], probes[i],
                     "push of tag " + std::to_string(probes[i]->desc.tag));
  }
  timeline.run([&] { return env.cycle() >= placed + 12; });
  if (timeline.takes().empty() || timeline.takes()[0] != sop_taken) {
    throw TestFailure("sop beat of J3 taken in cycle " +
                      std::to_string(timeline.takes().empty() ? 0 : timeline.takes()[0]) +
                      ", planned for " + std::to_string(sop_taken) + " with llr_tready high");
  }
  offsets.insert(plan.offset);

  // expected outcome
  const uint64_t into_matched = placed + 2;
  Fate fate = FATE_LOADS;
  if (plan.abort) {
    if (abort_cycle + 1 <= placed) {
      fate = FATE_DROPPED;
    } else if (abort_cycle + 1 <= into_matched) {
      fate = FATE_HELD;
    } else {
      fate = FATE_ABORTED_LOADING;
    }
  }
  const bool passed_over = fate != FATE_DROPPED;
  const bool beat_into_matched = fate == FATE_LOADS || fate == FATE_ABORTED_LOADING;
  uint64_t leaves = into_matched;
  if (fate == FATE_DROPPED) leaves = placed;
  if (fate == FATE_HELD) leaves = abort_cycle + 1;
  const uint64_t every_end = beat_into_matched ? into_matched + 1 : kNever;
  Reservation older_reservation{0, every_end};
  Reservation between_reservation;
  if (plan.between == BETWEEN_ABORTED && passed_over) {
    between_reservation = {placed + 2, every_end};
  }
  Reservation matched_reservation;
  auto reservation_of = [&](int probe_tag) {
    if (probe_tag == older_tag) return older_reservation;
    if (probe_tag == between_tag) return between_reservation;
    return matched_reservation;
  };

  std::string where = std::string(kBetweenNames[plan.between]) + ", ";
  if (plan.abort) {
    where += offset_text("abort of J3 at D", plan.offset);
  } else {
    where += std::string("push of ") + (plan.probe_between ? "J2's tag" : "the older tag") +
             offset_text(" at D", plan.offset);
  }
  where += ", D=" + std::to_string(placed) + ": ";

  const std::vector<uint64_t>& takes = timeline.takes();
  if (takes.size() < 3 || takes[2] != leaves + 1) {
    env.error(where + "third beat taken in cycle " +
              std::to_string(takes.size() < 3 ? 0 : takes[2]) + ", expected " +
              std::to_string(leaves + 1) + " after the sop beat leaves the head in " +
              std::to_string(leaves));
  }
  expect_status(first, passed_over ? JOB_INPUT_ERROR : JOB_OK);
  expect_status(matched, fate == FATE_LOADS ? JOB_OK : JOB_ABORTED);
  bool any_refused = false;
  for (size_t i = 0; i < probes.size(); ++i) {
    const bool refused = reservation_of(probes[i]->desc.tag).refuses(push_cycles[i]);
    expect_probe(probes[i], refused);
    any_refused = any_refused || refused;
  }
  if (passed_over) {
    check_irq(env, where, timeline, placed + 1);
  } else if (timeline.irq_rise() != 0) {
    env.error(where + "irq rose in cycle " + std::to_string(timeline.irq_rise()) +
              ", expected no completion while J1 waits for its packet");
  }

  // rest of the stream
  wait_input(env);
  check_sticky(env, where, "after the trial", beat_into_matched ? 0 : STATUS_UNKNOWN_PACKET);
  const JobPtr closer = k40_job(env, next_tag(tag));
  env.push(closer);
  if (fate == FATE_DROPPED) env.send_packet(first);
  for (const JobPtr& probe : probes) env.send_packet(probe);
  env.send_packet(closer);
  settle(env);
  check_sticky(env, where, "after the later packets", any_refused ? STATUS_UNKNOWN_PACKET : 0);

  // no reservation outlives the trial
  std::vector<Named> named = {{"J1", first}, {"J2", between}, {"J3", matched}};
  for (const JobPtr& probe : probes) named.push_back({"probe", probe});
  named.push_back({"closer", closer});
  for (int reused : {older_tag, between_tag, matched_tag}) {
    const JobPtr job = clone_job(env, matched, reused);
    env.push(job);
    env.send_packet(job);
    named.push_back({"reuse", job});
  }
  settle(env);
  check_sticky(env, where, "after the reuse", 0);
  env.note(where + kFateNames[fate] + ", " + check_statuses(env, where, named));
}

}  // namespace

// A later job's packet passes over the expected job and a job rejected at push or aborted while
// queued, with an older tag reservation pending. A push of the older tag, and of the aborted
// job's tag, is swept from D - 2 to D + 6 around the placement D of the sop beat, and an abort of
// the matching job from D - 2 to D + 4.
HTD_TEST(later_tag_with_rejected, 1000000) {
  begin(env);
  env.set_poll_mode(Env::PollMode::Level);
  env.set_input_gaps(0.0);
  env.set_output_ready(1.0);
  env.apb_write_expect(REG_IRQ_ENABLE, STATUS_COMP_AVAILABLE, false);
  int tag = 0;
  for (Between between : {BETWEEN_REJECTED, BETWEEN_ABORTED}) {
    const int probe_kinds = between == BETWEEN_ABORTED ? 2 : 1;
    for (int kind = 0; kind < probe_kinds; ++kind) {
      std::set<long> offsets;
      for (long offset = -2; offset <= 6; ++offset) {
        PassPlan plan;
        plan.between = between;
        plan.offset = offset;
        plan.probe_between = kind == 1;
        settle(env);
        pass_over_trial(env, plan, tag, offsets);
      }
      check_sweep(env, std::string(kBetweenNames[between]) + ", push of " +
                           (kind == 1 ? "J2's tag" : "the older tag"),
                  offsets, -2, 6);
    }
    std::set<long> offsets;
    for (long offset = -2; offset <= 4; ++offset) {
      PassPlan plan;
      plan.between = between;
      plan.abort = true;
      plan.offset = offset;
      settle(env);
      pass_over_trial(env, plan, tag, offsets);
    }
    check_sweep(env, std::string(kBetweenNames[between]) + ", abort of J3", offsets, -2, 4);
  }
  env.set_polling(true);
  env.apb_write_expect(REG_IRQ_ENABLE, 0, false);
  good_jobs(env, 2, 200);
  env.finish();
}

// ABORT OF THE NEXT JOB AT A SOP CUT

namespace {

constexpr size_t kCutKept = 20;  // beats of J1's packet ahead of J2's sop beat

// J1 loads a K=512 packet that stops after kCutKept beats, and J2's packet follows without a gap,
// so J2's sop beat reaches the head in H and the cut is placed there. J1 completes INPUT_ERROR in
// H + 1, and the sop beat is placed again from H + 1, into J2 once the loader reaches it.
//  - An abort of J2 up to H is seen by the placement in H + 1, the cycle of the loader's step
//    for J2, so the beat placed there is J2's stale packet. It is dropped, UNKNOWN_PACKET is
//    set in H + 2, and J2 completes ABORTED in H + 2 without a reservation of its tag. A push of
//    J2's tag from H + 2 to H + 4 is accepted, and it lands too late to take the dropped packet.
//  - From H + 1 on the abort meets loading J2, which completes ABORTED two cycles after the write
//    with no reservation, and J2's tag is pushed two cycles after the abort.
void cut_abort_trial(Env& env, long offset, uint64_t push_delay, int& tag,
                     std::set<long>& offsets) {
  const JobPtr cut = k512_job(env, next_tag(tag));
  Descriptor next_desc = make_desc(env, 104, next_tag(tag));
  next_desc.iter_m1 = 0;
  const JobPtr next = awgn_job(env, next_desc, 2.0);
  const JobPtr third = k40_job(env, next_tag(tag));
  for (const JobPtr& job : {cut, next, third}) env.push(job);
  next->abort_sent = true;
  const JobPtr probe = clone_job(env, next, next->desc.tag);
  env.stage(probe->desc);

  PacketCut kept;
  kept.beats = int(kCutKept);
  kept.last = false;
  const LlrPacket beats = cut_packet(env, cut, kept);
  const size_t sop = beats.size();
  const size_t next_tail = sop + size_t(packet_beats(next->desc)) - 1;

  // planned steps
  Timeline timeline(env);
  uint64_t planned_head = 0;
  uint64_t abort_cycle = 0;
  uint64_t push_cycle = 0;
  timeline.send_at(env.cycle() + 8, [&] {
    env.send_beats(beats);
    env.send_packet(next);
  });
  timeline.on_take(kAnchorBeat, [&](uint64_t cycle) {
    planned_head = cycle + (sop - kAnchorBeat) + 1;
    abort_cycle = uint64_t(long(planned_head) + offset);
    timeline.write_at(abort_cycle, REG_ABORT, uint32_t(next->desc.tag), "ABORT write");
    push_cycle = offset <= 0 ? planned_head + push_delay : abort_cycle + 2;
    timeline.push_at(push_cycle, probe, "push of J2's tag");
  });
  timeline.run([&] {
    return timeline.takes().size() > next_tail && env.cycle() >= planned_head + 12;
  });

  // placements
  const std::vector<uint64_t>& takes = timeline.takes();
  std::vector<uint64_t> placed(takes.size(), 0);
  placed[0] = takes[0] + 1;
  for (size_t beat = 1; beat < sop; ++beat) {
    placed[beat] = head_cycle(takes, beat, placed[beat - 1]);
  }
  const uint64_t head = head_cycle(takes, sop, placed[sop - 1]);
  const uint64_t into_next = head + 1;
  placed[sop] = into_next;
  for (size_t beat = sop + 1; beat <= next_tail; ++beat) {
    placed[beat] = head_cycle(takes, beat, placed[beat - 1]);
  }
  const long actual = long(abort_cycle) - long(head);
  offsets.insert(actual);
  const std::string where = offset_text("abort of J2 at H", actual) +
                            offset_text(", push of its tag at H", long(push_cycle) - long(head)) +
                            ", cut placed in H=" + std::to_string(head) + ": ";
  if (head != planned_head) {
    env.error(where + "J2's sop beat reached the head in cycle " + std::to_string(head) +
              ", planned for " + std::to_string(planned_head) +
              " from one beat per cycle while the packet loads");
  }

  // expected outcome
  const bool queued = abort_cycle + 1 <= into_next;
  if (!queued && abort_cycle >= placed[next_tail]) {
    env.error(where + "J2's last beat was placed in cycle " + std::to_string(placed[next_tail]) +
              ", not after the abort");
  }
  expect_status(cut, JOB_INPUT_ERROR);
  expect_status(next, JOB_ABORTED);
  expect_status(third, JOB_OK);
  expect_probe(probe, false);
  check_irq(env, where, timeline, head + 1);

  // rest of the stream
  wait_input(env);
  check_sticky(env, where, "after J2's packet", queued ? STATUS_UNKNOWN_PACKET : 0);
  const JobPtr closer = k40_job(env, next_tag(tag));
  env.push(closer);
  env.send_packet(third);
  env.send_packet(probe);
  env.send_packet(closer);
  settle(env);
  check_sticky(env, where, "after the later packets", 0);

  // J2's tag is free after the trial
  const JobPtr reuse = clone_job(env, next, next->desc.tag);
  env.push(reuse);
  env.send_packet(reuse);
  settle(env);
  check_sticky(env, where, "after the reuse", 0);
  env.note(where + check_statuses(env, where,
                                  {{"J1", cut}, {"J2", next}, {"J3", third}, {"probe", probe},
                                   {"closer", closer}, {"reuse", reuse}}));
}

}  // namespace

// J2's sop beat cuts the packet of loading J1 while an abort of J2 is swept from H - 3 to H + 4
// around the cut placement H. A push of J2's tag lands from H + 2 to H + 4 after each abort up to
// H, and two cycles after each later one.
HTD_TEST(sop_cut_abort_next, 600000) {
  begin(env);
  env.set_poll_mode(Env::PollMode::Level);
  env.set_input_gaps(0.0);
  env.set_output_ready(1.0);
  env.apb_write_expect(REG_IRQ_ENABLE, STATUS_COMP_AVAILABLE, false);
  int tag = 0;
  std::set<long> offsets;
  for (long offset = -3; offset <= 4; ++offset) {
    const uint64_t last_delay = offset <= 0 ? 4 : 2;
    for (uint64_t delay = 2; delay <= last_delay; ++delay) {
      settle(env);
      cut_abort_trial(env, offset, delay, tag, offsets);
    }
  }
  check_sweep(env, "abort of J2 around the cut", offsets, -3, 4);
  env.set_polling(true);
  env.apb_write_expect(REG_IRQ_ENABLE, 0, false);
  good_jobs(env, 2, 200);
  env.finish();
}

}  // namespace tb
