#include <algorithm>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "tb_tests.h"

namespace tb {
namespace {

int completions_waiting(Env& env) { return int((env.apb_read_expect(REG_LEVEL) >> 8) & 0x1F); }

void wait_completions(Env& env, int count, const std::string& what) {
  for (int i = 0; i < 2000; ++i) {
    if (completions_waiting(env) >= count) return;
    env.run(16);
  }
  throw TestFailure("time-out waiting for " + what);
}

int lane_steps(int k) { return k / htd_model::select_p(k, kNumSiso) / 2; }

// Posts one ABORT write once the monitor has seen `lead` write-backs fewer than the half has, and
// then `delay` cycles more. The last write-backs of a half come one per cycle, so the access phase
// of the write lands at a fixed distance from the last write-back.
struct TimedAbort {
  JobPtr job;
  int half = 0;
  int lead = 0;
  int delay = 0;
  int tag = 0;
  int countdown = -1;
  bool posted = false;
  bool done = false;
  uint64_t cycle = 0;

  void install(Env& env) {
    env.set_hook([this, &env] {
      if (posted) return;
      if (countdown < 0) {
        if (env.decoding_job() != job || env.decoding_half() != half ||
            job->halves_done != half ||
            env.decoding_half_writes() < lane_steps(job->desc.k) - lead) {
          return;
        }
        countdown = delay;
      }
      if (countdown > 0) {
        --countdown;
        return;
      }
      posted = true;
      env.apb_post(true, REG_ABORT, uint32_t(tag), 0xF, [this, &env](const Env::ApbResult& r) {
        done = true;
        cycle = r.cycle;
        if (r.error) env.error("ABORT write returned pslverr");
      });
    });
  }

  // Cycles from the last write-back of the half to the access phase of the abort write
  long offset() const {
    if (job->halves.size() <= size_t(half) || !job->halves[half].complete) return -1000;
    return long(cycle) - long(job->halves[half].last_write_cycle);
  }

  // Cycles from the start of the half to the access phase of the abort write
  long start_offset() const {
    if (job->halves.size() <= size_t(half)) return -1000;
    return long(cycle) - long(job->halves[half].start_cycle);
  }
};

// K=40 at the limit of one iteration, so the decision follows the last write-back of half 1.
JobPtr short_job(Env& env, int tag) {
  Descriptor desc = make_desc(env, 40, tag);
  desc.iter_m1 = 0;
  JobPtr job = awgn_job(env, desc, 3.0);
  job->abort_sent = true;
  return job;
}

TimedAbort timed_abort(const JobPtr& job, int lead, int delay) {
  TimedAbort abort;
  abort.job = job;
  abort.half = 2 * (job->desc.iter_m1 + 1) - 1;
  abort.lead = lead;
  abort.delay = delay;
  abort.tag = job->desc.tag;
  return abort;
}

// Posts the abort `delay` cycles after the monitor sees the half start.
TimedAbort start_abort(const JobPtr& job, int half, int delay) {
  TimedAbort abort;
  abort.job = job;
  abort.half = half;
  abort.lead = lane_steps(job->desc.k);
  abort.delay = delay;
  abort.tag = job->desc.tag;
  return abort;
}

bool abort_no_match(Env& env) {
  return (env.apb_read_expect(REG_STATUS) & STATUS_ABORT_NO_MATCH) != 0;
}

}  // namespace

// ABORT AT THE LAST-HALF DECISION

namespace {

// The controller decides a half in the cycle after its last write-back, when the memory reports
// the half done with its agreement flag. A decision in the cycle of the abort write wins, so the
// abort takes the job only when its access cycle is at or before the last write-back. A half that
// the abort cut short keeps the offset -1000 of an abort before its last write-back.
constexpr long kDecisionLag = 1;

long decision_offset(const TimedAbort& abort) {
  const long offset = abort.offset();
  return offset == -1000 ? offset : offset - kDecisionLag;
}

std::string decision_text(long offset) {
  if (offset == -1000) return "before the last write-back";
  return std::to_string(offset) + " cycles after the decision";
}

}  // namespace

// The access phase of the abort write sweeps from the cycle before the last write-back of the
// final half to four cycles after the decision. The job's tag is its own, so before the decision
// the job completes ABORTED, and from the decision cycle on it completes OK and the abort, finding
// no other job, sets ABORT_NO_MATCH.
HTD_TEST(abort_at_decision, 200000) {
  begin(env);
  env.set_poll_mode(Env::PollMode::Level);
  env.set_polling(false);
  std::set<long> offsets;
  for (int delay = 0; delay < 7; ++delay) {
    JobPtr job = short_job(env, 100 + delay);
    TimedAbort abort = timed_abort(job, 4, delay);
    abort.install(env);
    const size_t packets = env.hard_packets().size();
    env.submit(job);
    env.run_until([&] { return abort.done; }, 20000, "the abort write");
    env.set_hook(nullptr);
    wait_completions(env, 1, "the completion of tag " + std::to_string(job->desc.tag));

    const long offset = decision_offset(abort);
    offsets.insert(offset);
    const bool decision_wins = offset >= 0;
    const bool sent = env.hard_packets().size() > packets;
    const bool no_match = abort_no_match(env);
    job->expect_status = decision_wins ? JOB_OK : JOB_ABORTED;
    env.pop_completion();
    env.apb_write_expect(REG_STATUS, STATUS_ABORT_NO_MATCH, false);
    const std::string where = "tag " + std::to_string(job->desc.tag) + ", abort access " +
                              decision_text(offset) + ": ";
    const std::string outcome = std::string(sent ? "decoded and sent" : "not sent") +
                                ", ABORT_NO_MATCH " + (no_match ? "set" : "clear");
    env.note(where + outcome);
    if (sent != decision_wins || no_match != decision_wins) {
      env.error(where + outcome + ", expected " +
                (decision_wins ? "OK with ABORT_NO_MATCH" : "ABORTED without ABORT_NO_MATCH"));
    }
  }
  env.set_polling(true);
  env.finish();
  for (long offset : {-2L, -1L, 0L, 1L}) {
    env.check(offsets.count(offset) != 0,
              "no abort landed " + std::to_string(offset) + " cycles after the decision");
  }
}

// Two jobs share a tag. The abort meets the first at its decision, so before the decision cycle
// it aborts the first, and from that cycle on the decision wins and the abort takes the second.
// ABORT_NO_MATCH stays clear throughout.
HTD_TEST(abort_at_decision_same_tag, 200000) {
  begin(env);
  env.set_poll_mode(Env::PollMode::Level);
  env.set_polling(false);
  std::set<long> offsets;
  for (int delay = 0; delay < 7; ++delay) {
    const int tag = 120 + delay;
    JobPtr first = short_job(env, tag);
    JobPtr second = short_job(env, tag);
    TimedAbort abort = timed_abort(first, 4, delay);
    abort.install(env);
    env.submit(first);
    env.submit(second);
    env.run_until([&] { return abort.done; }, 20000, "the abort write");
    env.set_hook(nullptr);
    wait_completions(env, 2, "the completions of tag " + std::to_string(tag));

    const long offset = decision_offset(abort);
    offsets.insert(offset);
    const bool decision_wins = offset >= 0;
    const bool no_match = abort_no_match(env);
    first->expect_status = decision_wins ? JOB_OK : JOB_ABORTED;
    second->expect_status = decision_wins ? JOB_ABORTED : JOB_OK;
    env.pop_completion();
    env.pop_completion();
    env.apb_write_expect(REG_STATUS, STATUS_ABORT_NO_MATCH, false);
    const std::string where = "tag " + std::to_string(tag) + ", abort access " +
                              decision_text(offset) + " of the first job: ";
    env.note(where + "first " + status_name(first->completion.status) + ", second " +
             status_name(second->completion.status) + ", ABORT_NO_MATCH " +
             (no_match ? "set" : "clear"));
    if (no_match) env.error(where + "ABORT_NO_MATCH set although the second job was open");
  }
  env.set_polling(true);
  env.finish();
  for (long offset : {-2L, -1L, 0L, 1L}) {
    env.check(offsets.count(offset) != 0,
              "no abort landed " + std::to_string(offset) + " cycles after the decision");
  }
}

// ABORT AT THE LAST WRITE-BACK OF A HALF

// The controller sees an abort in the cycle after its write. The write is placed one cycle before
// the last write-back of half 1 and in its cycle, so the abort reaches the controller in the cycle
// of that write-back, which the flush one cycle later no longer stops, and one cycle later. Both
// writes precede the decision, so the job completes ABORTED and must count both halves.
HTD_TEST(abort_at_last_write, 200000) {
  begin(env);
  env.set_poll_mode(Env::PollMode::Level);
  env.set_polling(false);
  std::vector<std::string> faults;
  for (int delay = 0; delay < 2; ++delay) {
    JobPtr job = short_job(env, 140 + delay);
    job->expect_status = JOB_ABORTED;
    TimedAbort abort = timed_abort(job, 4, delay);
    abort.install(env);
    env.submit(job);
    env.run_until([&] { return abort.done; }, 20000, "the abort write");
    env.set_hook(nullptr);
    wait_completions(env, 1, "the completion of tag " + std::to_string(job->desc.tag));
    env.pop_completion();
    const long offset = abort.offset();
    const std::string where =
        "tag " + std::to_string(job->desc.tag) + ", abort access " +
        (offset == -1000 ? std::string("before the last write-back")
                         : std::to_string(offset) + " cycles after the last write-back") +
        ": ";
    env.note(where + job->completion.str() + ", " + std::to_string(job->halves_done) +
             " halves fully written");
    if (offset != delay - 1) {
      env.error(where + "the abort was meant for " + std::to_string(delay - 1) +
                " cycles after the last write-back");
    }
    const int halves = 2 * (job->desc.iter_m1 + 1);
    if (job->halves_done != halves || job->completion.halves != halves) {
      faults.push_back(where + "reports " + std::to_string(job->completion.halves) + " halves, " +
                       std::to_string(job->halves_done) + " were fully written, expected " +
                       std::to_string(halves));
    }
  }
  env.set_polling(true);
  env.finish();
  for (const auto& line : faults) env.error("aborted job miscounts its halves, " + line);
}

// ABORT AT AN INPUT ERROR

// The packet of a later job fails the queued jobs before it with INPUT_ERROR while an abort of the
// last of them is written around the same cycle. With an empty input buffer the sop beat taken in
// cycle N is placed in N + 1, which fails the first skipped job in N + 2 and each further one a
// cycle later. An abort whose access cycle is before the input error of its job takes the job. A
// lone skipped job then finishes ABORTED two cycles after the write, or in N + 2 for a write in
// the placement cycle, and a second one finishes in its own input error cycle. From the cycle of
// the input error on, the abort finds no open job and sets ABORT_NO_MATCH. The first completion
// enters the FIFO the cycle after its job finishes, and irq shows it a cycle later again.
HTD_TEST(abort_at_input_error, 300000) {
  begin(env);
  env.set_poll_mode(Env::PollMode::Level);
  env.set_polling(false);
  env.set_input_gaps(0.0);
  std::set<std::pair<int, long>> swept;
  int tag = 100;
  for (int skipped_count = 1; skipped_count <= 2; ++skipped_count) {
    for (int lag = -3; lag <= 3; ++lag) {
      std::vector<JobPtr> skipped;
      for (int i = 0; i < skipped_count; ++i) {
        skipped.push_back(short_job(env, tag++));
        skipped.back()->may_decode = false;
        env.push(skipped.back());
      }
      JobPtr later = short_job(env, tag++);
      later->abort_sent = false;
      env.push(later);
      const JobPtr target = skipped.back();
      const int target_tag = target->desc.tag;
      const uint32_t aborted_before = env.apb_read_expect(REG_STAT_JOBS_ABORTED);
      const uint32_t failed_before = env.apb_read_expect(REG_STAT_JOBS_INPUT_ERROR);
      env.apb_write_expect(REG_IRQ_ENABLE, STATUS_COMP_AVAILABLE, false);
      env.run(2);
      if (env.irq()) env.error("irq high with the completion FIFO empty");

      // the abort is queued lag cycles after the later packet, or before it for a negative lag
      bool done = false;
      uint64_t abort_cycle = 0;
      uint64_t sop_cycle = 0;
      uint64_t irq_cycle = 0;
      const uint64_t beats_before = env.beats_accepted();
      env.set_hook([&] {
        if (sop_cycle == 0 && env.beats_accepted() > beats_before) sop_cycle = env.cycle();
        if (irq_cycle == 0 && env.irq()) irq_cycle = env.cycle();
      });
      auto post_abort = [&] {
        env.apb_post(true, REG_ABORT, uint32_t(target_tag), 0xF, [&](const Env::ApbResult& r) {
          done = true;
          abort_cycle = r.cycle;
          if (r.error) env.error("ABORT write returned pslverr");
        });
      };
      if (lag < 0) post_abort();
      env.run(lag < 0 ? -lag : 0);
      env.send_packet(later);
      env.run(lag > 0 ? lag : 0);
      if (lag >= 0) post_abort();
      env.run_until([&] { return done && later->packet_done && irq_cycle != 0; }, 20000,
                    "the abort, the packet and the first completion");
      env.set_hook(nullptr);
      wait_completions(env, skipped_count + 1, "the completions up to tag " +
                                                   std::to_string(later->desc.tag));

      // expected finish cycles from the sop beat and the abort
      const long offset = long(abort_cycle) - long(sop_cycle);
      const uint64_t placed = sop_cycle + 1;
      const uint64_t target_error = placed + uint64_t(skipped_count);
      const bool abort_wins = abort_cycle < target_error;
      const uint64_t first_finish =
          skipped_count == 1 && abort_wins ? std::min(abort_cycle + 2, placed + 1) : placed + 1;
      for (const JobPtr& job : skipped) expect_input_error(job);
      if (abort_wins) expect_abort(target, false);
      swept.insert({skipped_count, offset});

      // the completions are not read yet, so the statistics and STATUS tell the outcome
      const uint32_t aborted = env.apb_read_expect(REG_STAT_JOBS_ABORTED) - aborted_before;
      const uint32_t failed = env.apb_read_expect(REG_STAT_JOBS_INPUT_ERROR) - failed_before;
      const bool no_match = abort_no_match(env);
      const std::string where = std::to_string(skipped_count) + " skipped, abort of tag " +
                                std::to_string(target_tag) + " in access cycle N" +
                                (offset < 0 ? "" : "+") + std::to_string(offset) +
                                " of the sop beat: ";
      env.note(where + std::to_string(aborted) + " ABORTED, " + std::to_string(failed) +
               " INPUT_ERROR, ABORT_NO_MATCH " + (no_match ? "set" : "clear") +
               ", irq from N+" + std::to_string(long(irq_cycle) - long(sop_cycle)));
      const uint32_t aborted_expected = abort_wins ? 1 : 0;
      if (aborted != aborted_expected || failed != uint32_t(skipped_count) - aborted_expected) {
        env.error(where + std::to_string(aborted) + " ABORTED and " + std::to_string(failed) +
                  " INPUT_ERROR, expected " + std::to_string(aborted_expected) + " and " +
                  std::to_string(uint32_t(skipped_count) - aborted_expected));
      }
      if (no_match == abort_wins) {
        env.error(where + "ABORT_NO_MATCH " + (no_match ? "set" : "clear") + ", expected " +
                  (abort_wins ? "clear" : "set"));
      }
      if (irq_cycle != first_finish + 2) {
        env.error(where + "irq rose in cycle N+" +
                  std::to_string(long(irq_cycle) - long(sop_cycle)) + ", expected N+" +
                  std::to_string(long(first_finish + 2) - long(sop_cycle)));
      }
      for (int i = 0; i <= skipped_count; ++i) env.pop_completion();
      if (no_match) env.apb_write_expect(REG_STATUS, STATUS_ABORT_NO_MATCH, false);
      env.apb_write_expect(REG_IRQ_ENABLE, 0, false);
    }
  }
  env.set_polling(true);
  env.finish();
  for (int skipped_count = 1; skipped_count <= 2; ++skipped_count) {
    for (long offset = -2; offset <= 4; ++offset) {
      env.check(swept.count({skipped_count, offset}) != 0,
                "no abort landed " + std::to_string(offset) + " cycles after the sop beat with " +
                    std::to_string(skipped_count) + " skipped");
    }
  }
}

// ABORT OF A CLOSED JOB

namespace {

void expect_no_match(Env& env, bool expected, const std::string& what) {
  env.run(8);
  const bool seen = abort_no_match(env);
  if (seen != expected) {
    env.error(what + ": ABORT_NO_MATCH " + (seen ? "set" : "clear") + ", expected " +
              (expected ? "set" : "clear"));
  }
  if (seen) env.apb_write_expect(REG_STATUS, STATUS_ABORT_NO_MATCH, false);
}

}  // namespace

// A job waits for its packet at the head of the ring, so every later completion waits behind it.
// Behind it, an abort must skip a rejected job and a job that an earlier abort already took, and
// set ABORT_NO_MATCH when no other open job has the tag, or take the open job of the tag when one
// follows. Nothing enters the FIFO until the head job's packet is sent, and then every job
// completes in order with the status of its own abort or descriptor.
HTD_TEST(abort_closed_job, 300000) {
  begin(env);
  env.set_poll_mode(Env::PollMode::Level);
  env.set_polling(false);
  std::vector<JobPtr> jobs;
  auto open_job = [&](int tag) {
    Descriptor desc = make_desc(env, 40, tag);
    desc.iter_m1 = 0;
    JobPtr job = awgn_job(env, desc, 2.0);
    env.push(job);
    jobs.push_back(job);
    return job;
  };
  auto rejected_job = [&](int tag) {
    Descriptor desc = make_desc(env, 40, tag);
    desc.k = 41;
    JobPtr job = env.make_rejected(desc);
    env.push(job);
    jobs.push_back(job);
    return job;
  };

  JobPtr head = open_job(1);
  expect_no_match(env, false, "after the pushes");

  // rejected, alone with its tag
  rejected_job(10);
  env.abort(10);
  expect_no_match(env, true, "abort of a rejected job");

  // rejected, followed by an open job of the tag
  rejected_job(11);
  expect_abort(open_job(11), false);
  env.abort(11);
  expect_no_match(env, false, "abort of a rejected job with an open one behind it");

  // aborted, aborted again
  expect_abort(open_job(12), false);
  env.abort(12);
  expect_no_match(env, false, "first abort of tag 12");
  env.abort(12);
  expect_no_match(env, true, "second abort of tag 12");

  // aborted, then again with an open job of the tag
  expect_abort(open_job(13), false);
  expect_abort(open_job(13), false);
  env.abort(13);
  expect_no_match(env, false, "first abort of tag 13");
  env.abort(13);
  expect_no_match(env, false, "second abort of tag 13, a second job open");
  env.abort(13);
  expect_no_match(env, true, "third abort of tag 13");

  // every completion still waits behind the head job
  env.run(200);
  const uint32_t level = env.apb_read_expect(REG_LEVEL);
  const uint32_t level_expected = uint32_t(jobs.size());
  if (level != level_expected) {
    env.error("LEVEL " + hex(level) + " behind the head job, expected " + hex(level_expected));
  }
  for (uint32_t address : {uint32_t(REG_STAT_JOBS_REJECTED), uint32_t(REG_STAT_JOBS_ABORTED)}) {
    const uint32_t value = env.apb_read_expect(address);
    if (value != 0) env.error("statistics " + hex(address) + " reads " + hex(value) + " too early");
  }

  env.send_packet(head);
  env.set_polling(true);
  env.finish();
  expect_no_match(env, false, "after the completions");
  int count[4] = {0, 0, 0, 0};
  for (const auto& job : jobs) ++count[job->expect_status];
  const uint32_t addresses[4] = {REG_STAT_JOBS_OK, REG_STAT_JOBS_REJECTED, REG_STAT_JOBS_INPUT_ERROR,
                                 REG_STAT_JOBS_ABORTED};
  for (int status = 0; status < 4; ++status) {
    const uint32_t value = env.apb_read_expect(addresses[status]);
    if (value != uint32_t(count[status])) {
      env.error(std::string("statistics for ") + status_name(status) + " read " +
                std::to_string(value) + ", expected " + std::to_string(count[status]));
    }
  }
}

// ABORT AT A SOP CUT

namespace {

constexpr int kCutBeats = 40;  // beats of the cut packet ahead of the sop beat
constexpr int kTriggerBeats = kCutBeats - 5;
constexpr int kFirstOffset = -3;
constexpr int kLastOffset = 3;

struct SopCutPoint {
  uint64_t sop_cycle = 0;    // the sop beat that cuts the packet is accepted
  uint64_t abort_cycle = 0;  // access cycle of the ABORT write
  uint64_t abort_beats = 0;  // beats accepted up to the abort, that cycle included
  long offset() const { return long(abort_cycle) - long(sop_cycle); }
};

// The cut job's packet stops after kCutBeats beats and the next job's packet follows without a
// gap, so its sop beat cuts the packet. The ABORT write is posted `delay` cycles after beat
// kTriggerBeats is taken. Beats stream at one per cycle and the write reaches its access cycle
// three cycles after it is posted, so delays 0 to 6 put it from three cycles before to three
// cycles after the sop beat.
SopCutPoint abort_at_cut(Env& env, const JobPtr& cut, const std::vector<JobPtr>& later,
                         int delay) {
  SopCutPoint point;
  PacketCut packet_cut;
  packet_cut.beats = kCutBeats;
  packet_cut.last = false;
  const LlrPacket packet = cut_packet(env, cut, packet_cut);
  const uint64_t start = env.beats_accepted();
  int countdown = -1;
  bool posted = false;
  bool done = false;
  env.set_hook([&] {
    const uint64_t taken = env.beats_accepted() - start;
    if (point.sop_cycle == 0 && taken == uint64_t(kCutBeats + 1)) point.sop_cycle = env.cycle();
    if (posted) return;
    if (countdown < 0) {
      if (taken < uint64_t(kTriggerBeats)) return;
      countdown = delay;
    }
    if (countdown > 0) {
      --countdown;
      return;
    }
    posted = true;
    env.apb_post(true, REG_ABORT, uint32_t(cut->desc.tag), 0xF,
                 [&](const Env::ApbResult& r) {
                   done = true;
                   point.abort_cycle = r.cycle;
                   point.abort_beats = env.beats_accepted() - start;
                   if (r.error) env.error("ABORT write returned pslverr");
                 });
  });
  env.send_beats(packet);
  for (const auto& job : later) env.send_packet(job);
  env.run_until([&] { return done && point.sop_cycle != 0; }, 20000,
                "the abort write and the sop beat");
  env.set_hook(nullptr);
  return point;
}

}  // namespace

// A sop beat cuts the packet of a loading job while an abort of that job is written from three
// cycles before to three cycles after the beat is taken in N. The beat reaches the head and is
// placed as the cut in N + 1, which is the job's input error in N + 2, so the job completes
// ABORTED up to an abort in N + 1 and INPUT_ERROR from N + 2 on. Alone, the abort then sets
// ABORT_NO_MATCH. With a later queued job of the same tag, the abort takes that job instead, and
// its packet is dropped as stale. The new packet loads its own job.
HTD_TEST(abort_at_sop_cut, 300000) {
  begin(env);
  env.set_poll_mode(Env::PollMode::Level);
  env.set_polling(false);
  env.set_input_gaps(0.0);
  std::vector<std::string> faults;
  int tag = 20;
  for (int twin_run = 0; twin_run < 2; ++twin_run) {
    const bool with_twin = twin_run == 1;
    std::set<long> offsets;
    for (int delay = 0; delay <= kLastOffset - kFirstOffset; ++delay) {
      Descriptor desc = make_desc(env, 1024, tag);
      desc.iter_m1 = 0;
      JobPtr cut = awgn_job(env, desc, 1.0);
      cut->may_decode = false;
      JobPtr next = small_job(env, tag + 1);
      JobPtr twin = with_twin ? small_job(env, tag) : nullptr;
      JobPtr after = small_job(env, tag + 2);
      std::vector<JobPtr> later = {next};
      if (twin) later.push_back(twin);
      later.push_back(after);
      env.push(cut);
      for (const auto& job : later) env.push(job);
      const SopCutPoint point = abort_at_cut(env, cut, later, delay);
      const long offset = point.offset();
      offsets.insert(offset);

      // the twin's packet comes after the new one, so the twin is still queued at the abort
      const int next_beats = 3 * ceil_div(next->desc.k, kLlrsPerBeat) + 1;
      if (twin && point.abort_beats > uint64_t(kCutBeats + next_beats)) {
        env.error("tag " + std::to_string(tag) + ": the twin's packet started before the abort");
      }

      const bool cut_wins = offset >= 2;
      if (cut_wins) {
        expect_input_error(cut);
        if (twin) expect_abort(twin, false);
      } else {
        expect_abort(cut, false);
      }
      const uint32_t sticky_expected =
          cut_wins ? (twin ? STATUS_UNKNOWN_PACKET : STATUS_ABORT_NO_MATCH) : 0;
      env.set_polling(true);
      env.drain();
      env.set_polling(false);
      const uint32_t sticky = env.apb_read_expect(REG_STATUS) & 0xF;
      env.apb_write_expect(REG_STATUS, sticky, false);

      const std::string where =
          "tag " + std::to_string(tag) + (twin ? " with a twin" : "") + ", sop beat in cycle " +
          std::to_string(point.sop_cycle) + ", abort access " + std::to_string(offset) +
          " cycles after it: ";
      std::string outcome = std::string(status_name(cut->completion.status)) + ", STATUS " +
                            hex(sticky);
      if (twin) outcome += ", twin " + std::string(status_name(twin->completion.status));
      env.note(where + outcome);
      if (sticky != sticky_expected) {
        faults.push_back(where + outcome + ", expected STATUS " + hex(sticky_expected));
      }
      tag += 3;
    }

    // the sweep must hold the cut and the input error after it
    for (long offset = kFirstOffset; offset <= kLastOffset; ++offset) {
      if (!offsets.count(offset)) {
        env.error(std::string(with_twin ? "with" : "without") +
                  " a twin, no abort landed " + std::to_string(offset) +
                  " cycles after the sop beat");
      }
    }
  }
  env.set_polling(true);
  good_jobs(env, 2, tag);
  env.finish();
  for (const auto& line : faults) env.error("sticky bits after an abort at a sop cut, " + line);
}

// ABORT WHILE AN ACQUISITION RUNS

// Lanes hold two full windows and a last window of one to three radix-4 steps (K=1056 at S=16,
// W=32). Counted from the first issue of a half, window 0's acquisition runs in cycles W/2 + 7
// to W/2 + 11 (branch costs, then four steps). The acquisitions of window 1, over the short last
// window, and of the last window, over lane p+1's first steps, are both queued as the half's last
// step arrives in cycle L + 2. The first runs from L + 3, and the second waits until window 1's
// backward pass has taken its result, near the end of the half. Aborts in every cycle of half 2,
// whose acquisitions start from stored vectors, therefore meet each of them, also one of a single
// step, wherever the half start and the abort latency place it. Aborts in every cycle around the
// last write-back of half 3 follow. Each victim is followed by a job of the same K at the
// iteration limit, whose half 2 reads the vectors that its halves 0 and 1 stored, and by a
// random job.
HTD_TEST(acq_abort_flush, 600000) {
  begin(env);
  int k = 0;
  for (int size : htd_model::legal_k_values()) {
    const int lanes = htd_model::select_p(size, kNumSiso);
    const int rest = size / lanes % kWindowLen;
    if (lanes == kNumSiso && size / lanes > 2 * kWindowLen && rest >= 2 && rest < kAcqLen) {
      k = size;
      break;
    }
  }
  if (k == 0) throw TestFailure("no K with three windows and a short last window per lane");
  int tag = 0;
  auto follower = [&env, k, &tag] {
    Descriptor desc = make_desc(env, k, tag++);
    desc.iter_m1 = 2;
    return awgn_job(env, desc, 0.8);
  };

  // Half timing of this K
  JobPtr reference = follower();
  env.submit(reference);
  env.drain();
  if (reference->halves.size() < 4 || !reference->halves[3].complete) {
    throw TestFailure("reference job ran " + std::to_string(reference->halves.size()) + " halves");
  }
  const int period = int(reference->halves[3].start_cycle - reference->halves[2].start_cycle);
  const int last_write =
      int(reference->halves[3].last_write_cycle - reference->halves[3].start_cycle);

  struct Point {
    int half;
    int delay;
  };
  std::vector<Point> points;
  for (int delay = 0; delay < period; ++delay) points.push_back({2, delay});
  for (int delay = last_write - 8; delay <= last_write + 2; ++delay) points.push_back({3, delay});

  // Access offsets from the half start by half and outcome (aborted within the half, or after it
  // completed)
  std::vector<long> offsets[2][2];
  for (const Point& point : points) {
    env.drain();
    env.set_polling(false);
    Descriptor desc = make_desc(env, k, tag++);
    desc.iter_m1 = 3;
    JobPtr victim = awgn_job(env, desc, 0.5);
    expect_abort(victim, true);
    victim->abort_sent = true;
    TimedAbort abort = start_abort(victim, point.half, point.delay);
    abort.install(env);
    env.submit(victim);
    env.submit(follower());
    good_jobs(env, 1, tag++);
    env.run_until([&] { return abort.done; }, 50000, "the abort write");
    env.set_hook(nullptr);
    env.set_polling(true);
    env.drain();

    const bool completed = victim->halves_done > point.half;
    offsets[point.half - 2][completed].push_back(abort.start_offset());
  }
  env.finish();

  std::ostringstream text;
  text << "K " << k << ", half period " << period << ", last write-back " << last_write;
  for (int i = 0; i < 2; ++i) {
    for (int completed = 0; completed < 2; ++completed) {
      std::vector<long>& list = offsets[i][completed];
      std::sort(list.begin(), list.end());
      text << (completed ? ", completed " : "; half " + std::to_string(i + 2) + " aborted ");
      if (list.empty()) {
        text << "never";
      } else {
        text << "at " << list.size() << " offsets from " << list.front() << " to " << list.back();
      }
    }
  }
  env.note(text.str());

  // The access phases must step through half 2 cycle by cycle and cross the end of both halves
  std::vector<long> start_offsets = offsets[0][0];
  start_offsets.insert(start_offsets.end(), offsets[0][1].begin(), offsets[0][1].end());
  std::sort(start_offsets.begin(), start_offsets.end());
  bool dense = !start_offsets.empty() && start_offsets.front() >= 0 &&
               start_offsets.front() <= 3 && start_offsets.back() >= period - 1;
  for (size_t i = 1; dense && i < start_offsets.size(); ++i) {
    dense = start_offsets[i] - start_offsets[i - 1] <= 1;
  }
  env.check(dense, "abort writes did not step through half 2 cycle by cycle");
  for (int i = 0; i < 2; ++i) {
    env.check(!offsets[i][0].empty() && !offsets[i][1].empty(),
              "the aborts did not cross the end of half " + std::to_string(i + 2));
  }
}

}  // namespace tb
