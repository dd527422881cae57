#include <algorithm>
#include <set>

#include "Vhtd_turbo_decoder.h"
#include "tb_tests.h"

namespace tb {
namespace {

void expect_read(Env& env, uint32_t address, uint32_t expected, const char* what) {
  const uint32_t value = env.apb_read_expect(address);
  if (value != expected) {
    env.error(std::string(what) + " reads " + hex(value) + ", expected " + hex(expected));
  }
}

void check_sticky(Env& env, uint32_t bit, const char* what) {
  const uint32_t status = env.apb_read_expect(REG_STATUS);
  if (!(status & bit)) env.error(std::string("STATUS ") + hex(status) + ": " + what + " not set");
  env.apb_write_expect(REG_STATUS, bit, false);
}

// apb_pready must be high in every cycle outside reset.
void watch_pready(Env& env, int& low_cycles) {
  env.set_hook([&env, &low_cycles] {
    if (!env.in_reset() && !env.dut()->apb_pready && ++low_cycles == 1) {
      env.error("apb_pready low outside reset");
    }
  });
}

htd_model::ChannelBlock loader_view(const JobData& job) {
  htd_model::ChannelBlock block;
  for (int value : job.sys) block.sys.push_back(saturate_chan(value));
  for (int value : job.par1) block.par1.push_back(saturate_chan(value));
  for (int value : job.par2) block.par2.push_back(saturate_chan(value));
  for (int i = 0; i < 12; ++i) block.tail[i] = saturate_chan(job.tail[i]);
  return block;
}

// Waits for the testbench count of accepted beats, recording the cycle of every acceptance.
std::vector<uint64_t> accept_cycles(Env& env, uint64_t beats) {
  std::vector<uint64_t> cycles;
  uint64_t seen = env.beats_accepted();
  const uint64_t target = seen + beats;
  env.run_until(
      [&] {
        while (seen < env.beats_accepted()) {
          cycles.push_back(env.cycle());
          ++seen;
        }
        return seen >= target;
      },
      20000, "input beats");
  return cycles;
}

}  // namespace

// K RANGE

HTD_TEST(mixed_all_sizes, 200000) {
  begin(env);
  int pready_low = 0;
  watch_pready(env, pready_low);
  std::vector<int> sizes = htd_model::legal_k_values();
  if (sizes.size() != 188) {
    throw TestFailure("legal K list has " + std::to_string(sizes.size()) + " values");
  }
  std::shuffle(sizes.begin(), sizes.end(), env.rng());

  std::vector<JobPtr> jobs;
  for (size_t i = 0; i < sizes.size(); ++i) {
    Descriptor desc = make_desc(env, sizes[i], int(i));
    desc.iter_m1 = 0;
    desc.crc_poly = env.chance(0.5) ? htd_model::CRC24A_POLY : htd_model::CRC24B_POLY;
    jobs.push_back(awgn_job(env, desc, 1.5));
  }
  submit_stream(env, jobs);
  env.finish();
  env.set_hook(nullptr);

  std::set<int> decoded;
  std::set<int> lanes;
  for (const auto& job : jobs) {
    if (job->completion.status == JOB_OK && job->output_seen && job->log2p_seen >= 0) {
      decoded.insert(job->desc.k);
      lanes.insert(job->log2p_seen);
    }
  }
  env.note(std::to_string(decoded.size()) + " sizes decoded with " + std::to_string(lanes.size()) +
           " values of P");
  env.check(decoded.size() == 188, "only " + std::to_string(decoded.size()) + " of 188 sizes decoded");
}

// LLR CONVENTION

HTD_TEST(corner_most_negative, 200000) {
  begin(env);
  const int most_negative = -(kChanMax + 1);
  std::vector<JobPtr> jobs;
  long replaced = 0;
  int tag = 0;
  for (int k : {40, 1024, 6144}) {
    for (int variant = 0; variant < 2; ++variant) {
      Descriptor desc = make_desc(env, k, tag++);
      desc.iter_m1 = 2;
      desc.stop_crc = variant == 1;
      htd_model::Rng rng(env.rng()());
      const auto bits = htd_model::random_block_with_crc(k, desc.crc_poly, rng);
      const auto word = htd_model::turbo_encode(bits, desc.f1, desc.f2);

      // Noiseless at full scale, or noisy with a raised scale so that many values clip
      const htd_model::ChannelBlock block =
          variant == 0 ? htd_model::saturated_block(word, kLlrWidth)
                       : htd_model::quantize(htd_model::bpsk_awgn(word, 1.0, rng),
                                             4 * htd_model::default_llr_scale(kLlrWidth), kLlrWidth);
      auto lowest = [&](std::vector<int> values) {
        for (auto& value : values) {
          if (value == -kChanMax) {
            value = most_negative;
            ++replaced;
          }
        }
        return values;
      };
      std::array<int, 12> tail{};
      for (int i = 0; i < 12; ++i) tail[i] = block.tail[i] == -kChanMax ? most_negative : block.tail[i];
      jobs.push_back(env.make_job_custom(desc, bits, lowest(block.sys), lowest(block.par1),
                                         lowest(block.par2), tail));
    }
  }
  env.check(replaced > 0, "no LLR was sent as the most negative code");
  env.note(std::to_string(replaced) + " LLRs sent as " + std::to_string(most_negative));
  submit_stream(env, jobs);
  env.finish();
}

// EARLY STOP

// Blocks on which the CRC and agreement rules both hold after the same half, found with the model.
HTD_TEST(stop_same_half, 300000) {
  begin(env);
  std::vector<JobPtr> jobs;
  int tag = 0;
  int tried = 0;
  while (jobs.size() < 4 && tried < 400) {
    ++tried;
    Descriptor desc = make_desc(env, env.chance(0.5) ? 512 : 1024, tag);
    desc.iter_m1 = 7;
    desc.stop_crc = true;
    desc.stop_agree = true;
    JobPtr job = awgn_job(env, desc, 0.6 + 0.1 * env.random_int(0, 6));
    if (job->model.stop_reason != htd_model::STOP_CRC || job->model.halves < 3) continue;
    htd_model::Job agree_only = desc.model_job();
    agree_only.stop_crc = false;
    const auto alone = htd_model::decode_fixed(env.model_config(), agree_only, loader_view(*job), false);
    if (alone.stop_reason != htd_model::STOP_AGREE || alone.halves != job->model.halves) continue;
    jobs.push_back(job);
    ++tag;
  }
  env.note(std::to_string(jobs.size()) + " blocks found in " + std::to_string(tried) + " tries");
  if (jobs.size() < 4) throw TestFailure("too few blocks with both stop rules after one half");
  submit_stream(env, jobs);
  env.finish();
  for (const auto& job : jobs) {
    const Completion& c = job->completion;
    env.check(c.status == JOB_OK && c.stop == htd_model::STOP_CRC && c.halves == job->model.halves,
              "both rules after half " + std::to_string(job->model.halves - 1) + ": " + c.str() +
                  ", expected CRC stop");
  }
}

// INPUT FRAMING

HTD_TEST(frame_sop_ends_drop, 300000) {
  begin(env);

  // drop of a packet for no waiting job
  JobPtr first = small_job(env, 1);
  env.push(first);
  JobPtr stranger = small_job(env, 200);
  PacketCut stray_cut;
  stray_cut.beats = packet_beats(stranger->desc) / 2;
  stray_cut.last = false;
  env.send_beats(cut_packet(env, stranger, stray_cut));
  env.send_packet(first);
  env.drain();
  check_sticky(env, STATUS_UNKNOWN_PACKET, "UNKNOWN_PACKET after the unfinished stray packet");

  // drop after a tail beat without llr_tlast
  JobPtr missing = small_job(env, 2);
  expect_input_error(missing);
  JobPtr after_missing = small_job(env, 3);
  env.push(missing);
  env.push(after_missing);
  PacketCut missing_cut;
  missing_cut.repeats = 1;
  missing_cut.last = false;
  env.send_beats(cut_packet(env, missing, missing_cut));
  env.send_packet(after_missing);

  // drop after a tag change
  JobPtr changed = small_job(env, 4);
  expect_input_error(changed);
  JobPtr after_change = small_job(env, 5);
  env.push(changed);
  env.push(after_change);
  PacketCut changed_cut;
  changed_cut.tag_from = packet_beats(changed->desc) / 2;
  changed_cut.tag = 101;
  changed_cut.last = false;
  env.send_beats(cut_packet(env, changed, changed_cut));
  env.send_packet(after_change);
  good_jobs(env, 2, 6);
  env.finish();
}

HTD_TEST(frame_unknown_one_beat, 300000) {
  begin(env);
  LlrBeat lone;
  lone.sop = true;
  lone.last = true;
  lone.tag = 200;

  // ahead of the packet of a waiting job
  JobPtr first = small_job(env, 1);
  env.push(first);
  env.send_beats({lone});
  env.send_packet(first);
  env.drain();
  check_sticky(env, STATUS_UNKNOWN_PACKET, "UNKNOWN_PACKET after a one-beat packet ahead of a job");

  // between two packets
  JobPtr second = small_job(env, 2);
  JobPtr third = small_job(env, 3);
  env.push(second);
  env.push(third);
  env.send_packet(second);
  env.send_beats({lone});
  env.send_packet(third);
  good_jobs(env, 2, 4);
  env.finish();
  check_sticky(env, STATUS_UNKNOWN_PACKET, "UNKNOWN_PACKET after a one-beat packet between jobs");
}

HTD_TEST(input_full_rate, 100000) {
  begin(env);
  env.set_input_gaps(0.0);
  const int beats = 3 * ceil_div(6144, kLlrsPerBeat) + 1;

  // A packet for no waiting job is dropped, then the job's packet loads, at one beat per cycle
  // once its first beat is placed.
  Descriptor desc = make_desc(env, 6144, 1);
  desc.iter_m1 = 0;
  JobPtr job = awgn_job(env, desc, 1.0);
  env.push(job);
  env.send_beats(env.build_packet(*awgn_job(env, make_desc(env, 6144, 200), 1.0), true));
  env.send_packet(job);
  const std::vector<uint64_t> cycles = accept_cycles(env, uint64_t(2 * beats));
  for (int packet = 0; packet < 2; ++packet) {
    const uint64_t from = cycles[size_t(packet * beats + 2)];
    const uint64_t to = cycles[size_t(packet * beats + beats - 1)];
    env.check(to - from == uint64_t(beats - 3),
              std::string(packet ? "load" : "drop") + " of beats 2 to " + std::to_string(beats - 1) +
                  " took " + std::to_string(to - from + 1) + " cycles");
  }
  env.finish();
  check_sticky(env, STATUS_UNKNOWN_PACKET, "UNKNOWN_PACKET after the dropped packet");
}

// ABORT AND TAGS

// The abort lands while the packet streams without gaps, so a beat waits at the head of the
// input buffer and beats are taken in the cycle of the abort.
HTD_TEST(abort_loading_stream, 300000) {
  begin(env);
  env.set_input_gaps(0.0);
  const int cuts[] = {1, 3, 40, 300, 571, 574, 576};
  int tag = 0;
  for (int cut : cuts) {
    Descriptor desc = make_desc(env, 6144, tag++);
    desc.iter_m1 = 1;
    JobPtr victim = awgn_job(env, desc, 1.0);
    JobPtr next = small_job(env, tag++);
    victim->expect_status = JOB_ABORTED;
    victim->abort_sent = true;
    env.push(victim);
    env.push(next);
    const uint64_t start = env.beats_accepted();
    uint64_t abort_beats = 0;
    uint64_t taken = 0;         // up to the cycle before
    uint64_t taken_before = 0;  // up to the cycle before the access
    bool posted = false;
    env.set_hook([&] {
      if (!posted && env.beats_accepted() >= start + uint64_t(cut)) {
        posted = true;
        env.apb_post(true, REG_ABORT, uint32_t(victim->desc.tag), 0xF, [&](const Env::ApbResult&) {
          abort_beats = env.beats_accepted() - start;
          taken_before = taken;
        });
      }
      taken = env.beats_accepted() - start;
    });
    env.send_packet(victim);
    env.send_packet(next);
    env.drain();
    env.set_hook(nullptr);
    const std::string where =
        "abort after " + std::to_string(cut) + " beats landed after " + std::to_string(abort_beats);
    env.note(where);

    // A third beat is taken only after the sop beat has left the two-entry input buffer, so the
    // job was no longer queued when the abort came.
    env.check(taken_before >= 3, where + ", before the packet was placed");
    const uint32_t status = env.apb_read_expect(REG_STATUS);
    if (status & STATUS_UNKNOWN_PACKET) {
      env.error(where + ": STATUS " + hex(status) + " has UNKNOWN_PACKET");
      env.apb_write_expect(REG_STATUS, STATUS_UNKNOWN_PACKET, false);
    }
  }
  good_jobs(env, 2, tag);
  env.finish();
}

HTD_TEST(tag_duplicate, 300000) {
  begin(env);

  // packets load the oldest job with their tag
  Descriptor desc = make_desc(env, 512, 7);
  desc.iter_m1 = 1;
  JobPtr first = awgn_job(env, desc, 1.0);
  desc = make_desc(env, 1024, 7);
  desc.iter_m1 = 1;
  JobPtr second = awgn_job(env, desc, 1.0);
  env.push(first);
  env.push(second);
  env.send_packet(first);
  env.send_packet(second);
  env.finish();

  // an abort during decoding acts on the oldest
  desc = make_desc(env, 6144, 9);
  desc.iter_m1 = 7;
  JobPtr decoding = awgn_job(env, desc, 0.5);
  JobPtr waiting = small_job(env, 9);
  env.submit(decoding);
  env.submit(waiting);
  env.run_until([&] { return env.decoding_job() == decoding && env.decoding_half() >= 1; }, 50000,
                "decoding of the older job");
  decoding->expect_status = JOB_ABORTED;
  env.abort(9);
  env.finish();

  // an abort during loading acts on the oldest, and the next packet with the tag loads the newer
  desc = make_desc(env, 6144, 12);
  desc.iter_m1 = 1;
  JobPtr loading = awgn_job(env, desc, 1.0);
  JobPtr queued = small_job(env, 12);
  env.push(loading);
  env.push(queued);
  LlrPacket packet = env.build_packet(*loading, true);
  env.send_beats(LlrPacket(packet.begin(), packet.begin() + 100));
  env.run_until([&] { return env.input_idle(); }, 20000, "first beats of the older packet");
  expect_abort(loading, false);
  env.abort(12);
  env.send_beats(LlrPacket(packet.begin() + 100, packet.end()));
  env.send_packet(queued);
  good_jobs(env, 2, 13);
  env.finish();
}

// STATISTICS

HTD_TEST(reg_stats_on_entry, 200000) {
  begin(env);
  env.set_poll_mode(Env::PollMode::Level);
  env.set_polling(false);
  int pready_low = 0;
  watch_pready(env, pready_low);

  auto wait_level = [&](uint32_t count) {
    uint32_t level = 0;
    for (int i = 0; i < 500 && ((level >> 8) & 0x1F) != count; ++i) {
      env.run(20);
      level = env.apb_read_expect(REG_LEVEL);
    }
    if (((level >> 8) & 0x1F) != count) {
      throw TestFailure("LEVEL " + hex(level) + ", waiting for " + std::to_string(count) + " completions");
    }
  };

  // counted when the completion enters the FIFO, before it is read
  Descriptor desc = make_desc(env, 1024, 1);
  desc.iter_m1 = 1;
  JobPtr good = awgn_job(env, desc, 1.5);
  env.submit(good);
  wait_level(1);
  expect_read(env, REG_STAT_JOBS_OK, 1, "STAT_JOBS_OK with the completion in the FIFO");
  expect_read(env, REG_STAT_HALVES, uint32_t(good->model.halves),
              "STAT_HALVES with the completion in the FIFO");
  expect_read(env, REG_STAT_CRC_PASS, good->model.crc_pass ? 1 : 0,
              "STAT_CRC_PASS with the completion in the FIFO");

  Descriptor bad;
  bad.k = 41;
  bad.tag = 2;
  env.push(env.make_rejected(bad));
  wait_level(2);
  expect_read(env, REG_STAT_JOBS_REJECTED, 1, "STAT_JOBS_REJECTED with the completion in the FIFO");

  JobPtr aborted = small_job(env, 3);
  expect_abort(aborted, false);
  env.push(aborted);
  env.abort(3);
  wait_level(3);
  expect_read(env, REG_STAT_JOBS_ABORTED, 1, "STAT_JOBS_ABORTED with the completion in the FIFO");

  JobPtr broken = small_job(env, 4);
  expect_input_error(broken);
  env.push(broken);
  PacketCut cut;
  cut.beats = 2;
  env.send_beats(cut_packet(env, broken, cut));
  wait_level(4);
  expect_read(env, REG_STAT_JOBS_INPUT_ERROR, 1, "STAT_JOBS_INPUT_ERROR with the completion in the FIFO");

  // reading the completions changes no counter
  env.set_polling(true);
  env.finish();
  env.set_hook(nullptr);
  expect_read(env, REG_STAT_JOBS_OK, 1, "STAT_JOBS_OK after the reads");
  expect_read(env, REG_STAT_JOBS_REJECTED, 1, "STAT_JOBS_REJECTED after the reads");
  expect_read(env, REG_STAT_JOBS_ABORTED, 1, "STAT_JOBS_ABORTED after the reads");
  expect_read(env, REG_STAT_JOBS_INPUT_ERROR, 1, "STAT_JOBS_INPUT_ERROR after the reads");
  expect_read(env, REG_STAT_HALVES, env.stat_halves, "STAT_HALVES after the reads");
}

// RESET

// Reset with every counter, sticky bit, enable, staging register and a tag reservation set, a full
// job ring and an output packet half sent.
HTD_TEST(reset_clears_state, 400000) {
  begin(env);
  env.set_poll_mode(Env::PollMode::Level);
  env.apb_write_expect(REG_IRQ_ENABLE, 0x10F, false);

  std::vector<JobPtr> jobs;
  for (int k : {40, 1024}) {
    Descriptor desc = make_desc(env, k, k == 40 ? 1 : 2);
    desc.iter_m1 = 1;
    desc.stop_crc = true;
    jobs.push_back(awgn_job(env, desc, 2.0));
  }
  Descriptor bad;
  bad.k = 39;
  bad.tag = 3;
  jobs.push_back(env.make_rejected(bad));
  submit_stream(env, jobs);
  JobPtr broken = small_job(env, 4);
  expect_input_error(broken);
  env.push(broken);
  PacketCut broken_cut;
  broken_cut.beats = 3;
  env.send_beats(cut_packet(env, broken, broken_cut));
  env.finish();
  env.abort(99);

  // tag 5 stays reserved
  JobPtr reserved = small_job(env, 5);
  expect_abort(reserved, false);
  env.push(reserved);
  env.abort(5);
  env.push(env.make_rejected(small_job(env, 5)->desc));
  env.finish();
  env.apb_read_expect(REG_COMPLETION, true);
  LlrBeat stray;
  stray.tag = 6;
  env.send_beats({stray});
  env.run_until([&] { return env.input_idle(); }, 200, "stray beat");
  for (uint32_t address = REG_STAT_JOBS_OK; address <= REG_STAT_CYCLES; address += 4) {
    env.check(env.apb_read_expect(address) != 0, "statistics " + hex(address) + " zero before reset");
  }
  env.run(4);
  env.check((env.apb_read_expect(REG_STATUS) & 0xE) == 0xE, "sticky bits not set before reset");

  // output stalled after a few beats, then the ring filled
  env.set_polling(false);
  Descriptor desc = make_desc(env, 6144, 10);
  desc.iter_m1 = 0;
  JobPtr cut = awgn_job(env, desc, 1.0);
  env.set_output_ready(0.0);
  env.submit(cut);
  env.run_until([&] { return cut->halves_done == 2; }, 50000, "decode of the output job");
  env.run(20);
  env.set_output_ready(1.0);
  env.run(4);
  env.set_output_ready(0.0);
  for (int i = 1; i < kSlots; ++i) env.push(small_job(env, 10 + i));
  env.push(small_job(env, 30), true);
  env.check(env.irq(), "irq low before reset");

  env.reset(3);
  const uint64_t release = env.cycle();
  env.check(!env.irq(), "irq high after reset");
  expect_read(env, REG_ID, kIdValue, "ID after reset");
  expect_read(env, REG_STATUS, 0, "STATUS after reset");
  expect_read(env, REG_IRQ_ENABLE, 0, "IRQ_ENABLE after reset");
  expect_read(env, REG_LEVEL, 0, "LEVEL after reset");
  expect_read(env, REG_DESC_K, 0, "DESC_K after reset");
  expect_read(env, REG_DESC_F, 0, "DESC_F after reset");
  expect_read(env, REG_DESC_CRC, 0, "DESC_CRC after reset");
  for (uint32_t address = REG_STAT_JOBS_OK; address <= REG_STAT_SISO_BUSY; address += 4) {
    expect_read(env, address, 0, ("statistics " + hex(address) + " after reset").c_str());
  }
  const Env::ApbResult cycles = env.apb_read(REG_STAT_CYCLES);
  const int64_t offset = int64_t(cycles.data) - int64_t(cycles.cycle - release);
  env.check(offset >= -4 && offset <= 4,
            "STAT_CYCLES " + std::to_string(cycles.data) + " read " +
                std::to_string(cycles.cycle - release) + " cycles after reset");

  // the reservation is gone, and the unfinished output packet is discarded at the next sop
  env.set_poll_mode(Env::PollMode::Level);
  env.set_polling(true);
  env.set_output_ready(1.0);
  env.submit(small_job(env, 5));
  good_jobs(env, 2, 20);
  env.finish();
  env.check(env.discarded_packets() == 1,
            std::to_string(env.discarded_packets()) + " unfinished output packets, expected 1");
}

HTD_TEST(reset_first_beat, 100000) {
  begin(env);
  env.assert_reset();
  LlrBeat lone;
  lone.tag = 77;
  env.send_beats({lone});
  env.run(3);
  env.release_reset();
  const uint64_t release = env.cycle();
  const std::vector<uint64_t> cycles = accept_cycles(env, 1);
  env.check(cycles[0] == release + 3, "beat waiting through reset taken " +
                                          std::to_string(cycles[0] - release) +
                                          " cycles after release, expected 3");
  env.run(4);
  check_sticky(env, STATUS_UNKNOWN_PACKET, "UNKNOWN_PACKET after the beat");
  env.set_poll_mode(Env::PollMode::Level);
  good_jobs(env, 2, 1);
  env.finish();
}

}  // namespace tb
