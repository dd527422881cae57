#include <algorithm>

#include "tb_tests.h"

namespace tb {

Env::PollMode default_poll_mode(Env& env) {
  const std::string mode = env.plusarg_str("poll", "");
  if (mode == "level") return Env::PollMode::Level;
  if (mode == "status") return Env::PollMode::Status;
  if (mode == "irq") return Env::PollMode::Irq;
  return Env::PollMode(env.seed() % 3);
}

void begin(Env& env) {
  env.reset();
  env.set_poll_mode(default_poll_mode(env));
  env.set_apb_idle_gaps(int(env.plusarg_int("apb_gaps", 0)));
}

Descriptor make_desc(Env& env, int k, int tag) {
  Descriptor desc;
  desc.k = k;
  desc.tag = tag & 0xFF;
  htd_model::find_qpp_pair(k, env.rng()(), desc.f1, desc.f2);
  desc.iter_m1 = 5;
  return desc;
}

JobPtr awgn_job(Env& env, const Descriptor& desc, double ebn0_db) {
  JobOptions options;
  options.channel = ChannelKind::Awgn;
  options.ebn0_db = ebn0_db;
  return env.make_job(desc, options);
}

JobPtr saturated_job(Env& env, const Descriptor& desc, bool zero_data) {
  JobOptions options;
  options.channel = ChannelKind::Saturated;
  options.zero_data = zero_data;
  return env.make_job(desc, options);
}

void submit_stream(Env& env, const std::vector<JobPtr>& jobs) {
  for (const auto& job : jobs) {
    env.wait_slots_below(kSlots);
    if (job->expect_status == JOB_REJECTED) {
      env.push(job);
    } else {
      env.submit(job);
    }
  }
}

JobPtr small_job(Env& env, int tag) {
  static const int sizes[] = {40, 64, 200, 512, 1024};
  Descriptor desc = make_desc(env, sizes[env.random_int(0, 4)], tag);
  desc.iter_m1 = env.random_int(0, 2);
  return awgn_job(env, desc, 1.0);
}

void expect_abort(const JobPtr& job, bool may_decode) {
  job->expect_status = JOB_ABORTED;
  job->may_decode = may_decode;
}

void expect_input_error(const JobPtr& job) {
  job->expect_status = JOB_INPUT_ERROR;
  job->may_decode = false;
}

void good_jobs(Env& env, int count, int first_tag) {
  static const int sizes[] = {40, 48, 104, 256, 512, 1008, 1024, 2048, 4096, 6144};
  std::vector<JobPtr> jobs;
  for (int i = 0; i < count; ++i) {
    const int k = sizes[env.random_int(0, 9)];
    Descriptor desc = make_desc(env, k, first_tag + i);
    desc.iter_m1 = env.random_int(0, 3);
    desc.stop_crc = env.chance(0.5);
    desc.stop_agree = env.chance(0.5);
    jobs.push_back(awgn_job(env, desc, 0.5 + env.random_int(0, 4) * 0.5));
  }
  submit_stream(env, jobs);
}

int job_cycles(const Descriptor& desc) {
  const int p = htd_model::select_p(std::max(40, desc.k), kNumSiso);
  const int steps = std::max(40, desc.k) / p / 2;
  return 2 * (desc.iter_m1 + 1) * (steps + 96) + 3 * ceil_div(desc.k, 32) + 1000;
}

uint32_t config_value() {
  return uint32_t(kNumSiso & 0x1F) | (uint32_t(kWindowLen & 0xFF) << 8) |
         (uint32_t(kLlrWidth & 0xF) << 16) | (uint32_t(kSlots & 0x1F) << 24);
}

uint32_t strobe_mask(uint32_t strobe) {
  uint32_t mask = 0;
  for (int byte = 0; byte < 4; ++byte) {
    if (strobe & (1u << byte)) mask |= 0xFFu << (8 * byte);
  }
  return mask;
}

std::string cycle_text(long offset) { return (offset < 0 ? "" : "+") + std::to_string(offset); }

uint32_t take_sticky(Env& env) {
  const uint32_t sticky = env.apb_read_expect(REG_STATUS) & 0xF;
  if (sticky) env.apb_write_expect(REG_STATUS, sticky, false);
  return sticky;
}

void settle(Env& env) {
  env.set_polling(true);
  env.drain();
  env.set_polling(false);
  env.run_until([&env] { return env.apb_idle(); }, 200, "an idle APB");
  env.run(4);
}

JobPtr rejected_job(Env& env, int tag) {
  Descriptor bad;
  bad.k = 41;
  bad.tag = tag & 0xFF;
  return env.make_rejected(bad);
}

int packet_beats(const Descriptor& desc) { return 3 * ceil_div(desc.k, kLlrsPerBeat) + 1; }

LlrPacket cut_packet(Env& env, const JobPtr& job, const PacketCut& cut) {
  LlrPacket packet = env.build_packet(*job, true);
  if (int(packet.size()) != packet_beats(job->desc)) {
    throw TestFailure("packet of " + std::to_string(packet.size()) + " beats at K=" +
                      std::to_string(job->desc.k));
  }
  if (cut.beats == 0 || cut.beats > int(packet.size())) {
    throw TestFailure("cut of " + std::to_string(cut.beats) + " beats from a packet of " +
                      std::to_string(packet.size()));
  }
  if (cut.beats > 0) packet.resize(size_t(cut.beats));
  if (cut.tag_from >= 0) {
    for (size_t i = size_t(cut.tag_from); i < packet.size(); ++i) packet[i].tag = cut.tag;
  }
  const LlrBeat final_beat = packet.back();
  packet.insert(packet.end(), size_t(cut.repeats), final_beat);
  for (LlrBeat& beat : packet) beat.last = false;
  packet.back().last = cut.last;
  return packet;
}

}  // namespace tb
