#include <algorithm>
#include <functional>
#include <string>
#include <vector>

#include "Vhtd_turbo_decoder.h"
#include "tb_tests.h"
#include "tb_timeline.h"

namespace tb {
namespace {

// SMALL STEPS

// The first beat of `packets` is taken in `take`
void send_packets(Env& env, Timeline& plan, uint64_t take, const std::vector<LlrPacket>& packets) {
  plan.send_at(take, [&env, packets] {
    for (const LlrPacket& packet : packets) env.send_beats(packet);
  });
}

void quiet_bus(Env& env) {
  env.set_poll_mode(Env::PollMode::Level);
  env.set_polling(false);
  env.set_input_gaps(0.0);
  env.set_output_ready(1.0);
}

void check_sticky(Env& env, const std::string& where, uint32_t expected) {
  const uint32_t seen = take_sticky(env);
  if (seen != expected) {
    env.error(where + "sticky STATUS bits " + hex(seen) + ", expected " + hex(expected));
  }
}

void check_register(Env& env, uint32_t address, uint32_t expected, const std::string& what) {
  const uint32_t seen = env.apb_read_expect(address);
  if (seen != expected) env.error(what + " reads " + hex(seen) + ", expected " + hex(expected));
}

void check_irq_rise(Env& env, const std::string& where, const Timeline& plan, uint64_t expected,
                    const char* cause) {
  if (plan.irq_rise() == expected) return;
  const std::string seen =
      plan.irq_rise() ? "rose in cycle " + std::to_string(plan.irq_rise()) : "stayed low";
  const std::string wanted =
      expected ? "expected in cycle " + std::to_string(expected) : "expected to stay low";
  env.error(where + "irq " + seen + ", " + wanted + " (" + cause + ")");
}

// Every beat from `first` on is taken in `take` plus its index plus `delay`
void check_takes(Env& env, const std::string& where, const Timeline& plan, uint64_t take, size_t first,
                 size_t count, uint64_t delay) {
  const std::vector<uint64_t>& takes = plan.takes();
  for (size_t beat = first; beat < count && beat < takes.size(); ++beat) {
    const uint64_t expected = take + beat + delay;
    if (takes[beat] != expected) {
      env.error(where + "beat " + std::to_string(beat) + " taken in cycle " +
                std::to_string(takes[beat]) + ", expected " + std::to_string(expected));
      return;
    }
  }
}

void check_ready(Env& env, const std::string& where) {
  env.run(2);
  if (!env.input_idle() || !env.dut()->llr_tready) {
    env.error(where + "llr_tready low with the input idle");
  }
}

[[noreturn]] void held_input(Env& env, const std::string& where, const Timeline& plan, size_t count) {
  throw TestFailure(where + "input held: " + std::to_string(plan.takes().size()) + " of " +
                    std::to_string(count) + " beats taken by cycle " + std::to_string(env.cycle()) +
                    ", llr_tready " + (env.dut()->llr_tready ? "high" : "low"));
}

JobPtr stale_job(Env& env, int k, int tag) {
  Descriptor desc = make_desc(env, k, tag);
  desc.iter_m1 = 0;
  const JobPtr job = awgn_job(env, desc, 2.0);
  expect_abort(job, false);
  job->abort_sent = true;
  return job;
}

// same descriptor, its own data
JobPtr fresh_job(Env& env, const JobPtr& job) { return awgn_job(env, job->desc, 2.0); }

}  // namespace

// IN-ORDER STALE PACKET

// Tag 42 is aborted while queued with no other job in the engine, and its stale packet arrives
// after the ABORTED completion was read. The packet is dropped without an expected job, which
// sets UNKNOWN_PACKET and ends the reservation in the cycle after its placement, so a push of 42
// in that cycle is rejected and one two cycles later is accepted and decodes its own packet.
HTD_TEST(stale_after_abort, 100000) {
  begin(env);
  quiet_bus(env);
  Descriptor desc = make_desc(env, 1024, 42);
  desc.iter_m1 = 1;
  desc.stop_crc = true;
  const JobPtr aborted = awgn_job(env, desc, 1.5);
  expect_abort(aborted, false);
  aborted->abort_sent = true;
  const JobPtr refused = env.make_rejected(desc);
  const JobPtr fresh = awgn_job(env, desc, 1.5);
  env.stage(desc);
  env.apb_write_expect(REG_IRQ_ENABLE, STATUS_COMP_AVAILABLE, false);

  // push and abort
  {
    Timeline plan(env);
    const uint64_t push_cycle = env.cycle() + 8;
    const uint64_t abort_cycle = push_cycle + 6;
    plan.push_at(push_cycle, aborted, "push of tag 42");
    plan.write_at(abort_cycle, REG_ABORT, 42, "ABORT write");
    if (!plan.run_within([&] { return env.cycle() >= abort_cycle + 12; }, abort_cycle + 100)) {
      throw TestFailure("push and abort of tag 42 not done by cycle " + std::to_string(env.cycle()));
    }
    check_irq_rise(env, "", plan, abort_cycle + 4, "ABORTED in A + 2, entry in A + 3");
  }
  env.pop_completion();
  check_register(env, REG_LEVEL, 0, "LEVEL after the ABORTED completion was read");
  check_register(env, REG_STATUS, 0, "STATUS before the stale packet");
  env.apb_write_expect(REG_IRQ_ENABLE, STATUS_UNKNOWN_PACKET, false);

  // stale packet, then the pushes
  const LlrPacket stale = env.build_packet(*aborted, true);
  const LlrPacket own = env.build_packet(*fresh, true);
  const size_t count = stale.size() + own.size();
  Timeline plan(env);
  const uint64_t take = env.cycle() + 10;
  const uint64_t placed = take + 1;
  const std::string where = "stale sop placed in D=" + std::to_string(placed) + ": ";
  send_packets(env, plan, take, {stale});
  plan.push_at(placed + 1, refused, "push of tag 42 in D + 1");
  plan.push_at(placed + 3, fresh, "push of tag 42 in D + 3");
  plan.at(placed + 4, [&] { env.send_beats(own, fresh); });
  if (!plan.run_within([&] { return plan.takes().size() >= count; }, placed + 800)) {
    held_input(env, where, plan, count);
  }
  check_takes(env, where, plan, take, 0, count, 0);
  check_irq_rise(env, where, plan, placed + 2, "UNKNOWN_PACKET set in D + 1");
  check_ready(env, where);
  check_sticky(env, where, STATUS_UNKNOWN_PACKET);

  env.apb_write_expect(REG_IRQ_ENABLE, 0, false);
  env.set_polling(true);
  env.finish();
  env.note(where + "push in D + 1 " + status_name(refused->completion.status) +
           ", push in D + 3 " + status_name(fresh->completion.status));
}

// STALE PACKET AHEAD OF AN OLDER JOB'S PACKET

// X (K=40, tag 1) and Y (K=1024, tag 2) are queued and Y is aborted. Y's stale packet arrives
// ahead of X's, so its sop beat placed in D is Y's own stale packet and is dropped, and X loads
// right after it. The loader's step for Y follows X's tail beat and reserves nothing, so a push
// of tag 2 in the cycle in which Y completes ABORTED, the first one in which a reservation made
// by that step would show, is accepted.
HTD_TEST(stale_ahead_of_older, 100000) {
  begin(env);
  quiet_bus(env);
  Descriptor x_desc = make_desc(env, 40, 1);
  x_desc.iter_m1 = 1;
  x_desc.stop_crc = true;
  const JobPtr x = awgn_job(env, x_desc, 2.0);
  Descriptor y_desc = make_desc(env, 1024, 2);
  y_desc.iter_m1 = 1;
  y_desc.stop_crc = true;
  const JobPtr y = awgn_job(env, y_desc, 1.5);
  const JobPtr probe = awgn_job(env, y_desc, 1.5);
  env.push(x);
  env.push(y);
  expect_abort(y, false);
  env.abort(2);
  check_register(env, REG_LEVEL, 2, "LEVEL with X and Y queued");
  env.apb_write_expect(REG_IRQ_ENABLE, STATUS_UNKNOWN_PACKET, false);

  // Y's stale packet, X's packet
  const LlrPacket stale = env.build_packet(*y, true);
  const LlrPacket own = env.build_packet(*x, true);
  const size_t count = stale.size() + own.size();
  Timeline plan(env);
  const uint64_t take = env.cycle() + 10;
  const uint64_t placed = take + 1;
  const uint64_t x_tail = placed + count - 1;
  const uint64_t y_finish = x_tail + 2;
  const std::string where = "Y's sop placed in D=" + std::to_string(placed) + ": ";
  send_packets(env, plan, take, {stale});
  plan.at(take - kSendLatency, [&] { env.send_beats(own, x); });
  plan.push_at(y_finish, probe, "push of tag 2 as Y completes");
  if (!plan.run_within([&] { return plan.takes().size() >= count; }, placed + 800)) {
    held_input(env, where, plan, count);
  }
  check_takes(env, where, plan, take, 0, count, 0);
  check_irq_rise(env, where, plan, placed + 2, "UNKNOWN_PACKET set in D + 1");
  check_ready(env, where);
  env.send_packet(probe);
  settle(env);
  check_sticky(env, where, STATUS_UNKNOWN_PACKET);
  env.note(where + "X " + status_name(x->completion.status) + ", Y " +
           status_name(y->completion.status) + ", push of tag 2 in cycle " +
           std::to_string(y_finish) + " " + status_name(probe->completion.status));

  // tag 2 again
  env.apb_write_expect(REG_IRQ_ENABLE, 0, false);
  env.set_polling(true);
  const JobPtr again = awgn_job(env, y_desc, 1.5);
  env.submit(again);
  env.finish();
}

// ARRIVAL OF THE STALE PACKET AROUND THE ABORT

// A job is aborted in A while it is the expected job, its tag is pushed again in A + 2, the first
// access after the abort, and the job's packet reaches the head of the input buffer in H = A + k
// for k from -3 to 8, followed by the new job's packet. Up to k = 0 the packet loads the aborted
// job, whose rest is dropped without UNKNOWN_PACKET. At k = 1 the packet is dropped in the
// loader's step for the aborted job as its stale packet, so nothing is reserved and the push in
// A + 2 is accepted. From k = 2 on the step reserves the tag and the job completes ABORTED in
// A + 2, so that push is rejected, the packet is dropped as stale and the tag is pushed again in
// H + 2. A dropped packet sets UNKNOWN_PACKET in H + 1. The accepted job decodes its own packet.
HTD_TEST(stale_arrival_sweep, 300000) {
  begin(env);
  quiet_bus(env);
  env.apb_write_expect(REG_IRQ_ENABLE, STATUS_UNKNOWN_PACKET, false);
  int tag = 100;
  for (long k = -3; k <= 8; ++k) {
    settle(env);
    take_sticky(env);
    const JobPtr aborted = stale_job(env, 104, tag++);
    const JobPtr fresh = fresh_job(env, aborted);
    env.stage(aborted->desc);
    const LlrPacket stale = env.build_packet(*aborted, true);
    const LlrPacket own = env.build_packet(*fresh, true);
    const size_t count = stale.size() + own.size();

    Timeline plan(env);
    const uint64_t push_cycle = env.cycle() + 8;
    const uint64_t abort_cycle = push_cycle + 8;
    const uint64_t head = uint64_t(long(abort_cycle) + k);
    const bool reserved = k >= 2;
    const bool dropped = k >= 1;
    const std::string where = "sop at the head in A" + cycle_text(k) + ": ";
    plan.push_at(push_cycle, aborted, "first push");
    plan.write_at(abort_cycle, REG_ABORT, uint32_t(aborted->desc.tag), "ABORT write");
    JobPtr refused;
    if (reserved) {
      refused = env.make_rejected(aborted->desc);
      plan.push_at(abort_cycle + 2, refused, "push in A + 2");
      plan.push_at(head + 2, fresh, "push in H + 2");
    } else {
      plan.push_at(abort_cycle + 2, fresh, "push in A + 2");
    }
    send_packets(env, plan, head - 1, {stale, own});
    if (!plan.run_within([&] { return plan.takes().size() >= count && env.cycle() >= head + 40; },
                  head + 400)) {
      held_input(env, where, plan, count);
    }
    check_takes(env, where, plan, head - 1, 0, count, 0);
    check_irq_rise(env, where, plan, dropped ? head + 2 : 0,
                   dropped ? "UNKNOWN_PACKET set in H + 1" : "the packet loads the aborted job");
    check_ready(env, where);
    settle(env);
    check_sticky(env, where, dropped ? STATUS_UNKNOWN_PACKET : 0);
    env.note(where + "aborted job " + status_name(aborted->completion.status) +
             (reserved ? ", push in A + 2 " + std::string(status_name(refused->completion.status))
                       : std::string()) +
             ", new job " + status_name(fresh->completion.status));
  }
  env.apb_write_expect(REG_IRQ_ENABLE, 0, false);
  env.set_polling(true);
  good_jobs(env, 2, 200);
  env.finish();
}

// PUSH AROUND THE DROP

// A job aborted as the expected job leaves its tag reserved, and its stale packet is placed in
// D = A + 12 with no job in the engine. The drop ends the reservation in D + 1, so a push of the
// tag in P is rejected up to D + 1 and accepted from D + 2. After a rejected push the tag is
// pushed again two cycles later, but not before D + 2. The accepted job decodes its own packet.
HTD_TEST(stale_drop_push_sweep, 200000) {
  begin(env);
  quiet_bus(env);
  env.apb_write_expect(REG_IRQ_ENABLE, STATUS_UNKNOWN_PACKET, false);
  int tag = 150;
  for (long offset = -3; offset <= 3; ++offset) {
    settle(env);
    take_sticky(env);
    const JobPtr aborted = stale_job(env, 104, tag++);
    const JobPtr fresh = fresh_job(env, aborted);
    const JobPtr refused = env.make_rejected(aborted->desc);
    env.stage(aborted->desc);
    const LlrPacket stale = env.build_packet(*aborted, true);
    const LlrPacket own = env.build_packet(*fresh, true);
    const size_t count = stale.size() + own.size();

    Timeline plan(env);
    const uint64_t push_cycle = env.cycle() + 8;
    const uint64_t abort_cycle = push_cycle + 6;
    const uint64_t placed = abort_cycle + 12;
    const uint64_t probe_cycle = uint64_t(long(placed) + offset);
    const bool rejected = probe_cycle <= placed + 1;
    const std::string where = "stale sop placed in D=" + std::to_string(placed) + ", push in D" +
                              cycle_text(offset) + ": ";
    plan.push_at(push_cycle, aborted, "first push");
    plan.write_at(abort_cycle, REG_ABORT, uint32_t(aborted->desc.tag), "ABORT write");
    send_packets(env, plan, placed - 1, {stale, own});
    if (rejected) {
      plan.push_at(probe_cycle, refused, "push of the reserved tag");
      plan.push_at(std::max(probe_cycle + 2, placed + 2), fresh, "push after the rejected one");
    } else {
      plan.push_at(probe_cycle, fresh, "push after the drop");
    }
    if (!plan.run_within([&] { return plan.takes().size() >= count && env.cycle() >= placed + 40; },
                  placed + 400)) {
      held_input(env, where, plan, count);
    }
    check_takes(env, where, plan, placed - 1, 0, count, 0);
    check_irq_rise(env, where, plan, placed + 2, "UNKNOWN_PACKET set in D + 1");
    check_ready(env, where);
    settle(env);
    check_sticky(env, where, STATUS_UNKNOWN_PACKET);
    env.note(where + "push " + (rejected ? "expected REJECTED, " : "expected OK, ") +
             (rejected ? status_name(refused->completion.status)
                       : status_name(fresh->completion.status)));
  }
  env.apb_write_expect(REG_IRQ_ENABLE, 0, false);
  env.set_polling(true);
  good_jobs(env, 2, 200);
  env.finish();
}

// ABORT DURING A SKIP

// J1, J2 and J3 wait for input and J3's packet arrives, so its sop beat is placed in D, fails J1
// and J2 in their steps in D and D + 1 and would go into J3 in D + 2. An abort of J3 in A = D + m:
//  - m <= -1: the loader sees it by D, so the beat is dropped in D as J3's stale packet, J1 and J2
//    keep waiting, and the later step for J3 reserves nothing
//  - m = 0 or 1: the skip stops with the step in A, so only the jobs stepped by A fail, and the
//    held beat is dropped in A + 1 as J3's stale packet, which leaves J3's tag free
//  - m >= 2: the beat goes into J3, which completes ABORTED as a loading job
// The drop sets UNKNOWN_PACKET in the cycle after it. J3's tag is pushed in the cycle in which J3
// completes, two cycles after an abort from D + 1 on, and otherwise once the jobs left open have
// had their packets.
// The first two beats are taken one per cycle, and the rest from the cycle after the sop beat
// leaves the head.
HTD_TEST(stale_held_skip, 200000) {
  begin(env);
  quiet_bus(env);
  env.apb_write_expect(REG_IRQ_ENABLE, STATUS_UNKNOWN_PACKET, false);
  int tag = 60;
  for (long m = -2; m <= 3; ++m) {
    settle(env);
    take_sticky(env);
    std::vector<JobPtr> skipped;
    for (int i = 0; i < 2; ++i) {
      Descriptor desc = make_desc(env, 40, tag++);
      desc.iter_m1 = 0;
      skipped.push_back(awgn_job(env, desc, 2.0));
      env.push(skipped.back());
    }
    const JobPtr target = stale_job(env, 40, tag++);
    env.push(target);
    const JobPtr probe = fresh_job(env, target);
    const LlrPacket packet = env.build_packet(*target, true);
    const size_t count = packet.size();

    // outcome of the abort
    Timeline plan(env);
    const uint64_t take = env.cycle() + 10;
    const uint64_t placed = take + 1;
    const uint64_t abort_cycle = uint64_t(long(placed) + m);
    size_t failed = 2;
    uint64_t leaves = placed + 2;
    if (m <= -1) {
      failed = 0;
      leaves = placed;
    } else if (m <= 1) {
      failed = size_t(m) + 1;
      leaves = abort_cycle + 1;
    }
    const bool loads = m >= 2;
    const bool target_done = m >= 1;
    const std::string where = "sop placed in D=" + std::to_string(placed) + ", abort of J3 in D" +
                              cycle_text(m) + ": ";
    for (size_t i = 0; i < failed; ++i) expect_input_error(skipped[i]);

    // stream and writes
    send_packets(env, plan, take, {packet});
    plan.write_at(abort_cycle, REG_ABORT, uint32_t(target->desc.tag), "ABORT write");
    if (target_done) plan.push_at(abort_cycle + 2, probe, "push of J3's tag");
    if (!plan.run_within([&] { return plan.takes().size() >= count && env.cycle() >= placed + 24; },
                  placed + 400)) {
      held_input(env, where, plan, count);
    }
    check_takes(env, where, plan, take, 0, 2, 0);
    check_takes(env, where, plan, take, 2, count, leaves - placed);
    check_irq_rise(env, where, plan, loads ? 0 : leaves + 2,
                   loads ? "the beat loads J3" : "UNKNOWN_PACKET set after the drop");
    check_ready(env, where);
    const uint32_t fifo = uint32_t(failed) + (target_done ? 1 : 0);
    const uint32_t slots = 3 - fifo + (target_done ? 1 : 0);
    check_register(env, REG_LEVEL, (fifo << 8) | slots, where + "LEVEL");

    // open jobs and J3's tag
    for (size_t i = failed; i < skipped.size(); ++i) env.send_packet(skipped[i]);
    if (!target_done) {
      settle(env);
      env.push(probe);
    }
    env.send_packet(probe);
    settle(env);
    check_sticky(env, where, loads ? 0 : STATUS_UNKNOWN_PACKET);
    env.note(where + "J1 " + status_name(skipped[0]->completion.status) + ", J2 " +
             status_name(skipped[1]->completion.status) + ", J3 " +
             status_name(target->completion.status) + ", push of J3's tag " +
             status_name(probe->completion.status));
  }
  env.apb_write_expect(REG_IRQ_ENABLE, 0, false);
  env.set_polling(true);
  good_jobs(env, 2, 200);
  env.finish();
}

// ONE-BEAT STALE PACKETS

// A stale packet of a single beat, sop and llr_tlast together, is dropped like a longer one: for
// a reserved tag with no job in the engine, and for a job aborted while queued behind a live job
// whose packet follows it. Each sets UNKNOWN_PACKET and leaves no reservation, so a later job with
// the tag is accepted and decodes its own packet.
HTD_TEST(stale_one_beat, 200000) {
  begin(env);
  LlrBeat lone;
  lone.sop = true;
  lone.last = true;

  // reserved tag, no job in the engine
  const JobPtr alone = small_job(env, 60);
  expect_abort(alone, false);
  env.push(alone);
  env.abort(60);
  settle(env);
  lone.tag = 60;
  env.send_beats({lone});
  settle(env);
  check_sticky(env, "one-beat stale packet of reserved tag 60: ", STATUS_UNKNOWN_PACKET);
  env.set_polling(true);
  env.submit(small_job(env, 60));
  settle(env);

  // aborted job behind a live one
  const JobPtr live = small_job(env, 61);
  const JobPtr pending = small_job(env, 62);
  expect_abort(pending, false);
  env.push(live);
  env.push(pending);
  env.abort(62);
  lone.tag = 62;
  env.send_beats({lone});
  env.send_packet(live);
  settle(env);
  check_sticky(env, "one-beat stale packet of queued aborted tag 62: ", STATUS_UNKNOWN_PACKET);
  env.set_polling(true);
  env.submit(small_job(env, 62));
  env.finish();
}

}  // namespace tb
