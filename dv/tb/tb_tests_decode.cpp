#include <algorithm>
#include <cmath>
#include <fstream>
#include <sstream>

#include "casegen/bound_case.h"
#include "tb_tests.h"

namespace tb {
namespace {

// Gap between halves at W=32, from "Half-iteration schedule" (microarchitecture)
constexpr uint64_t kHalfGapCycles = 39;

bool all_zero(const std::vector<uint8_t>& bits) {
  return std::all_of(bits.begin(), bits.end(), [](uint8_t bit) { return bit == 0; });
}

std::vector<int> clipped_llrs(const std::vector<double>& llrs, double scale, int limit) {
  std::vector<int> out(llrs.size());
  for (size_t i = 0; i < llrs.size(); ++i) {
    out[i] = std::max(-limit, std::min(limit, int(std::lround(llrs[i] * scale))));
  }
  return out;
}

// Copy of a job with one systematic LLR replaced.
JobPtr perturbed(Env& env, const JobPtr& base, int tag, int position, int value) {
  Descriptor desc = base->desc;
  desc.tag = tag;
  std::vector<int> sys = base->sys;
  sys[position] = value;
  return env.make_job_custom(desc, base->bits, sys, base->par1, base->par2, base->tail);
}

void check_ext_equal(Env& env, const JobPtr& a, const JobPtr& b, int half, int position) {
  if (a->ext_seen.size() <= size_t(half) || b->ext_seen.size() <= size_t(half)) {
    env.error("no extrinsics recorded for half " + std::to_string(half));
    return;
  }
  const int seen_a = a->ext_seen[half][position];
  const int seen_b = b->ext_seen[half][position];
  if (seen_a == 1000 || seen_b == 1000 || seen_a != seen_b) {
    env.error("own input: extrinsic at " + std::to_string(position) + " in half " +
              std::to_string(half) + " is " + std::to_string(seen_a) + " and " +
              std::to_string(seen_b) + " for jobs " + std::to_string(a->id) + " and " +
              std::to_string(b->id));
  }
}

}  // namespace

// SMOKE

HTD_TEST(smoke, 100000) {
  begin(env);
  Descriptor small = make_desc(env, 40, 1);
  small.iter_m1 = 1;
  Descriptor large = make_desc(env, 6144, 2);
  large.iter_m1 = 1;
  env.submit(saturated_job(env, small));
  env.submit(saturated_job(env, large));
  env.finish();
}

// USE CASE 1: STREAMED THROUGHPUT

HTD_TEST(uc1_throughput, 100000) {
  begin(env);
  const int blocks = int(env.plusarg_int("blocks", 12));
  if (blocks < 6) throw TestFailure("+blocks must be at least 6");
  const uint64_t block_cycles = 12 * (6144 / kNumSiso / 2 + 64) + 600;
  env.set_watchdog(uint64_t(blocks) * block_cycles + 20000);
  env.set_output_ready(1.0);
  env.set_input_gaps(0.0);

  const size_t window_start = 2;
  const size_t window_end = size_t(blocks - 1);
  bool clear_posted = false;
  bool read_posted = false;
  bool read_done = false;
  uint32_t busy = 0;
  uint32_t cycles = 0;
  env.set_hook([&] {
    const size_t packets = env.hard_packets().size();
    if (!clear_posted && packets >= window_start) {
      clear_posted = true;
      env.apb_post(true, REG_STAT_CLEAR, 1, 0xF, nullptr);
    }
    if (!read_posted && packets >= window_end) {
      read_posted = true;
      env.apb_post(false, REG_STAT_SISO_BUSY, 0, 0, [&](const Env::ApbResult& r) { busy = r.data; });
      env.apb_post(false, REG_STAT_CYCLES, 0, 0, [&](const Env::ApbResult& r) {
        cycles = r.data;
        read_done = true;
      });
    }
  });

  for (int i = 0; i < blocks; ++i) {
    Descriptor desc = make_desc(env, 6144, i);
    desc.f1 = 263;
    desc.f2 = 480;
    desc.iter_m1 = 5;
    JobPtr job = awgn_job(env, desc, 0.6);
    env.wait_slots_below(kSlots);
    env.submit(job);
  }
  env.finish();
  env.set_hook(nullptr);

  const auto& packets = env.hard_packets();
  if (packets.size() != size_t(blocks)) throw TestFailure("not every block was output");
  uint64_t largest = 0;
  uint64_t total = 0;
  int count = 0;
  for (size_t i = window_start; i + 1 < packets.size(); ++i) {
    const uint64_t spacing = packets[i + 1].last_cycle - packets[i].last_cycle;
    largest = std::max(largest, spacing);
    total += spacing;
    ++count;
  }
  const double mean = count ? double(total) / count : 0.0;

  // The design's count must lie within the testbench's bounds (checked in the environment), and
  // the ratio takes the testbench's lower bound over the same window.
  const BusyFigure& figure = env.last_busy_figure();
  const double ratio = figure.valid ? double(figure.lower) / double(figure.cycles()) : 0.0;

  // Half period from start to start, and the gap left after the L issue cycles, across halves
  // and jobs alike
  const auto& starts = env.half_start_cycles();
  const uint64_t issue_cycles = 6144 / kNumSiso / 2;
  uint64_t largest_period = 0;
  for (size_t i = 12 * window_start; i + 1 < starts.size() && i + 1 < 12 * window_end; ++i) {
    largest_period = std::max(largest_period, starts[i + 1] - starts[i]);
  }
  const uint64_t largest_gap = largest_period > issue_cycles ? largest_period - issue_cycles : 0;
  std::ostringstream text;
  text << "completion spacing max " << largest << " mean " << mean << " cycles over " << count
       << " blocks, SISO busy " << busy << "/" << cycles << " read, testbench at least "
       << figure.lower << "/" << figure.cycles() << " = " << ratio << ", largest half period "
       << largest_period << " cycles, gap " << largest_gap << " cycles";
  env.note(text.str());
  env.check(read_done && figure.valid, "statistics were not read");
  env.check(cycles > 0 && busy <= cycles, "SISO busy count above the cycle count");
  if (kNumSiso == 16 && kWindowLen == 32) {
    env.check(largest <= 2900, "completion spacing " + std::to_string(largest) + " above 2900");
    env.check(ratio >= 0.85, "SISO busy ratio below 0.85");
    env.check(largest_period <= 232,
              "half period " + std::to_string(largest_period) + " above 232 cycles");
    env.check(largest_gap > 0 && largest_gap <= kHalfGapCycles,
              "half gap " + std::to_string(largest_gap) + " outside 1 to " +
                  std::to_string(kHalfGapCycles) + " cycles");
  } else {
    env.note("spacing and busy limits apply to the default build only");
  }
}

// USE CASE 2: BIT-EXACT EXTRINSICS AROUND THE WATERFALL

HTD_TEST(uc2_bitexact, 400000) {
  begin(env);
  const int per_point = int(env.plusarg_int("per_point", 2));
  struct Point {
    int k;
    double ebn0;
  };
  const Point points[] = {{1024, 0.4}, {1024, 0.8}, {1024, 1.2},
                          {6144, 0.2}, {6144, 0.5}, {6144, 0.8}};
  // A K=6144 job takes about 2700 cycles at 16 lanes and scales with 16/S.
  env.set_watchdog(uint64_t(per_point) * 6 * 3200 * (16 / kNumSiso) + 50000);
  env.set_input_gaps(0.1);
  env.set_output_ready(0.8);
  std::vector<JobPtr> jobs;
  int tag = 0;
  for (const Point& point : points) {
    for (int i = 0; i < per_point; ++i) {
      Descriptor desc = make_desc(env, point.k, tag++);
      desc.f1 = point.k == 1024 ? 31 : 263;  // interleavers of the LTE table
      desc.f2 = point.k == 1024 ? 64 : 480;
      desc.iter_m1 = 5;
      desc.stop_crc = (i % 3) != 0;
      desc.stop_agree = (i % 3) == 2;
      jobs.push_back(awgn_job(env, desc, point.ebn0));
    }
  }
  submit_stream(env, jobs);
  env.finish();

  for (size_t p = 0; p < 6; ++p) {
    int block_errors = 0;
    for (int i = 0; i < per_point; ++i) {
      const JobPtr& job = jobs[p * per_point + i];
      if (job->output_bits != job->bits) ++block_errors;
    }
    env.note("K " + std::to_string(points[p].k) + " at " + std::to_string(points[p].ebn0) +
             " dB: " + std::to_string(block_errors) + " of " + std::to_string(per_point) +
             " blocks in error");
  }
}

// INVARIANTS

HTD_TEST(inv_own_input, 200000) {
  begin(env);
  Descriptor desc = make_desc(env, 1024, 1);
  desc.iter_m1 = 1;
  JobPtr base = awgn_job(env, desc, 1.0);
  const int m = desc.k / htd_model::select_p(desc.k, kNumSiso);
  std::vector<JobPtr> variants;
  std::vector<int> positions = {0, m - 1, m, env.random_int(0, desc.k - 1)};
  int tag = 2;
  for (int position : positions) {
    const int old_value = saturate_chan(base->sys[position]);
    const int value = old_value >= 0 ? old_value - kChanMax : old_value + kChanMax;
    variants.push_back(perturbed(env, base, tag++, position, value));
  }

  env.submit(base);
  for (const auto& job : variants) env.submit(job);
  env.finish();

  // Only half 0 sees identical inputs elsewhere in the block, and its a priori is
  // zero, so the saturated case is checked at SISO level (model and SISO unit testbench).
  for (size_t i = 0; i < variants.size(); ++i) check_ext_equal(env, base, variants[i], 0, positions[i]);
}

HTD_TEST(inv_one_iteration, 100000) {
  begin(env);
  const int sizes[] = {40, 1024, 6144};
  std::vector<JobPtr> crc_jobs, agree_jobs;
  int tag = 0;
  for (int k : sizes) {
    Descriptor desc = make_desc(env, k, tag++);
    desc.iter_m1 = 7;
    desc.stop_crc = true;
    desc.stop_agree = true;
    crc_jobs.push_back(saturated_job(env, desc));
    desc.tag = tag++;
    desc.stop_crc = false;
    agree_jobs.push_back(saturated_job(env, desc));
  }
  for (size_t i = 0; i < crc_jobs.size(); ++i) {
    env.submit(crc_jobs[i]);
    env.submit(agree_jobs[i]);
  }
  env.finish();
  for (const auto& job : crc_jobs) {
    const Completion& c = job->completion;
    env.check(c.status == JOB_OK && c.halves == 1 && c.stop == htd_model::STOP_CRC && c.crc_pass,
              "noiseless block with CRC stop: " + c.str() + ", expected 1 half, CRC stop");
    env.check(job->output_bits == job->bits, "noiseless block decoded with errors");
  }
  for (const auto& job : agree_jobs) {
    const Completion& c = job->completion;
    env.check(c.status == JOB_OK && c.halves == 2 && c.stop == htd_model::STOP_AGREE,
              "noiseless block with agreement stop: " + c.str() + ", expected 2 halves");
    env.check(job->output_bits == job->bits, "noiseless block decoded with errors");
  }
}

HTD_TEST(inv_llr_doubling, 200000) {
  begin(env);
  const int sizes[] = {40, 1024, 6144};
  std::vector<std::pair<JobPtr, JobPtr>> pairs;
  int tag = 0;
  for (int k : sizes) {
    Descriptor desc = make_desc(env, k, tag);
    desc.iter_m1 = 0;
    desc.scale_off = true;
    JobPtr single, twice;
    for (int attempt = 0; attempt < 6 && !twice; ++attempt) {
      const int limit = std::max(1, 3 - attempt / 2);
      htd_model::Rng rng(env.rng()());
      std::vector<uint8_t> bits(k);
      for (auto& bit : bits) bit = uint8_t(rng.bit());
      const auto word = htd_model::turbo_encode(bits, desc.f1, desc.f2);
      const auto noisy = htd_model::bpsk_awgn(word, 0.0, rng);
      const double scale = 0.6 / (1 + attempt);
      std::vector<int> sys = clipped_llrs(noisy.sys, scale, limit);
      std::vector<int> par1 = clipped_llrs(noisy.par1, scale, limit);
      std::vector<int> par2 = clipped_llrs(noisy.par2, scale, limit);
      std::array<int, 12> tail{};
      for (int i = 0; i < 12; ++i) {
        tail[i] = std::max(-limit, std::min(limit, int(std::lround(noisy.tail[i] * scale))));
      }
      auto doubled = [](std::vector<int> values) {
        for (auto& v : values) v *= 2;
        return values;
      };
      std::array<int, 12> tail2{};
      for (int i = 0; i < 12; ++i) tail2[i] = 2 * tail[i];
      desc.tag = tag;
      JobPtr a = env.make_job_custom(desc, bits, sys, par1, par2, tail);
      desc.tag = tag + 1;
      JobPtr b = env.make_job_custom(desc, bits, doubled(sys), doubled(par1), doubled(par2), tail2);
      // the model must show the pair free of saturation
      bool linear = a->model.trace.size() == 2 && b->model.trace.size() == 2;
      for (int h = 0; linear && h < 2; ++h) {
        for (int i = 0; i < k && linear; ++i) {
          const int ext = b->model.trace[h].ext[i];
          if (ext != 2 * a->model.trace[h].ext[i] || std::abs(ext) >= 127) linear = false;
          if (h == 1 && std::abs(b->sys[i] + b->model.trace[0].ext[i]) > (1 << kLlrWidth) - 1) {
            linear = false;
          }
        }
      }
      if (linear) {
        single = a;
        twice = b;
      } else {
        a->may_decode = false;
        b->may_decode = false;
      }
    }
    if (!twice) throw TestFailure("no saturation-free LLR set found for K " + std::to_string(k));
    pairs.emplace_back(single, twice);
    tag += 2;
  }
  for (auto& pair : pairs) {
    env.submit(pair.first);
    env.submit(pair.second);
  }
  env.finish();
  for (auto& pair : pairs) {
    const JobPtr& a = pair.first;
    const JobPtr& b = pair.second;
    int differences = 0;
    for (int h = 0; h < 2; ++h) {
      if (a->ext_seen.size() < 2 || b->ext_seen.size() < 2) {
        env.error("extrinsics not recorded for the doubling pair");
        break;
      }
      for (int i = 0; i < a->desc.k; ++i) {
        if (a->ext_seen[h][i] == 1000 || b->ext_seen[h][i] != 2 * a->ext_seen[h][i]) {
          if (++differences <= 3) {
            env.error("doubling: K " + std::to_string(a->desc.k) + " half " + std::to_string(h) +
                      " position " + std::to_string(i) + ": " + std::to_string(a->ext_seen[h][i]) +
                      " and " + std::to_string(b->ext_seen[h][i]));
          }
        }
      }
    }
  }
}

// CORNER CASES

HTD_TEST(corner_k40_p1, 100000) {
  begin(env);
  std::vector<JobPtr> jobs;
  int tag = 0;
  for (int k : {40, 48}) {
    Descriptor desc = make_desc(env, k, tag++);
    desc.iter_m1 = 0;
    jobs.push_back(saturated_job(env, desc));
    desc = make_desc(env, k, tag++);
    desc.iter_m1 = 7;
    jobs.push_back(awgn_job(env, desc, 2.0));
    desc = make_desc(env, k, tag++);
    desc.stop_crc = desc.stop_agree = true;
    jobs.push_back(awgn_job(env, desc, 0.0));
  }
  submit_stream(env, jobs);
  env.finish();
  for (const auto& job : jobs) {
    env.check(job->log2p_seen == 0, "K " + std::to_string(job->desc.k) + " decoded with log2p " +
                                        std::to_string(job->log2p_seen));
  }
}

HTD_TEST(corner_all_zero, 200000) {
  begin(env);
  std::vector<JobPtr> crc_jobs, other_jobs;
  const int sizes[] = {40, 1024, 2112, 6144};
  int tag = 0;
  for (int k : sizes) {
    Descriptor desc = make_desc(env, k, tag++);
    desc.crc_poly = uint32_t(env.rng()()) & 0xFFFFFF;
    desc.stop_crc = true;
    JobOptions options;
    options.channel = ChannelKind::Zero;
    crc_jobs.push_back(env.make_job(desc, options));
  }
  Descriptor agree = make_desc(env, 1024, tag++);
  agree.stop_agree = true;
  JobOptions zero;
  zero.channel = ChannelKind::Zero;
  other_jobs.push_back(env.make_job(agree, zero));
  Descriptor limit = make_desc(env, 6144, tag++);
  limit.iter_m1 = 1;
  other_jobs.push_back(env.make_job(limit, zero));
  submit_stream(env, crc_jobs);
  submit_stream(env, other_jobs);
  env.finish();

  for (const auto& job : crc_jobs) {
    const Completion& c = job->completion;
    env.check(c.halves == 1 && c.stop == htd_model::STOP_CRC && c.crc_pass,
              "all-zero K " + std::to_string(job->desc.k) + ": " + c.str() +
                  ", expected 1 half, CRC stop, CRC pass");
  }
  env.check(other_jobs[0]->completion.halves == 2 &&
                other_jobs[0]->completion.stop == htd_model::STOP_AGREE,
            "all-zero with agreement stop: " + other_jobs[0]->completion.str());
  env.check(other_jobs[1]->completion.halves == 4 && other_jobs[1]->completion.crc_pass,
            "all-zero at the limit: " + other_jobs[1]->completion.str());
  for (const auto& list : {crc_jobs, other_jobs}) {
    for (const auto& job : list) {
      env.check(all_zero(job->output_bits) && int(job->output_bits.size()) == job->desc.k,
                "all-zero input did not decode to zeros");
    }
  }
}

HTD_TEST(corner_tail_saturated, 200000) {
  begin(env);
  const int most_negative = -(1 << (kLlrWidth - 1));
  std::vector<JobPtr> jobs;
  int tag = 0;
  for (int k : {40, 1024, 6144}) {
    for (int variant = 0; variant < 4; ++variant) {
      Descriptor desc = make_desc(env, k, tag++);
      desc.iter_m1 = 2;
      desc.stop_agree = variant == 3;
      JobPtr job = awgn_job(env, desc, 1.0);
      const auto word = htd_model::turbo_encode(job->bits, desc.f1, desc.f2);
      for (int i = 0; i < 12; ++i) {
        const bool one = word.tail[i] != 0;
        switch (variant) {
          case 0: job->tail[i] = most_negative; break;
          case 1: job->tail[i] = kChanMax; break;
          case 2: job->tail[i] = one ? most_negative : kChanMax; break;
          default: job->tail[i] = one ? kChanMax : most_negative; break;
        }
      }
      env.run_model(*job);
      jobs.push_back(job);
    }
  }
  submit_stream(env, jobs);
  env.finish();
}

HTD_TEST(corner_p_change, 300000) {
  begin(env);
  env.set_output_ready(1.0);
  const int sizes[] = {6144, 1008, 4096, 40, 1008, 104, 256, 6144, 48, 4096};
  std::vector<JobPtr> jobs;
  int tag = 0;
  for (int k : sizes) {
    Descriptor desc = make_desc(env, k, tag++);
    desc.iter_m1 = env.random_int(0, 2);
    jobs.push_back(awgn_job(env, desc, 0.8));
  }
  submit_stream(env, jobs);
  env.finish();
}

HTD_TEST(corner_k544, 200000) {
  begin(env);
  std::vector<JobPtr> jobs;
  int tag = 0;
  for (int k : {544, 1056, 2112, 4160, 6080, 528, 1088}) {
    Descriptor desc = make_desc(env, k, tag++);
    desc.iter_m1 = 2;
    jobs.push_back(awgn_job(env, desc, 0.8));
  }
  submit_stream(env, jobs);
  env.finish();
}

namespace {

int segment_len(int k) { return k / htd_model::select_p(k, kNumSiso); }

uint64_t stream_cycles(const std::vector<JobPtr>& jobs) {
  uint64_t cycles = 0;
  for (const auto& job : jobs) cycles += job_cycles(job->desc);
  return cycles;
}

// Noisy job at the iteration limit, 3 or 4 iterations, so that halves 2 on start their
// acquisitions from stored vectors
JobPtr limit_job(Env& env, int k, int tag) {
  Descriptor desc = make_desc(env, k, tag);
  desc.iter_m1 = env.random_int(2, 3);
  return awgn_job(env, desc, 0.8);
}

void check_all_halves(Env& env, const std::vector<JobPtr>& jobs) {
  for (const auto& job : jobs) {
    env.check(job->completion.halves == 2 * (job->desc.iter_m1 + 1),
              "K " + std::to_string(job->desc.k) + ": " + job->completion.str());
  }
}

}  // namespace

// Every K whose lanes end in a window of at most kAcqLen trellis steps, so the window before it
// acquires over fewer steps than usual, or over the whole last window from the lane end.
HTD_TEST(acq_short_windows, 400000) {
  begin(env);
  std::vector<JobPtr> jobs;
  int per_rest[kAcqLen / 2] = {};
  for (int k : htd_model::legal_k_values()) {
    const int rest = segment_len(k) % kWindowLen;
    if (rest < 2 || rest > kAcqLen) continue;
    ++per_rest[rest / 2 - 1];
    jobs.push_back(limit_job(env, k, int(jobs.size())));
  }
  if (per_rest[0] == 0) throw TestFailure("no K with a one-step last window in this build");
  env.set_watchdog(stream_cycles(jobs) + 20000);
  submit_stream(env, jobs);
  env.finish();

  std::ostringstream text;
  text << jobs.size() << " sizes, with last windows of 1 to " << kAcqLen / 2
       << " radix-4 steps:";
  for (int i = 0; i < kAcqLen / 2; ++i) text << (i ? ", " : " ") << per_rest[i];
  env.note(text.str());
  check_all_halves(env, jobs);
}

// P steps down and up between consecutive jobs, through P=1, one window per lane and idle lanes,
// and then between random sizes.
HTD_TEST(acq_p_sweep, 400000) {
  begin(env);
  env.set_output_ready(1.0);
  env.set_input_gaps(0.0);

  // Smallest and largest K of every P
  std::vector<int> lanes;
  for (int p = 1; p <= kNumSiso; p *= 2) lanes.push_back(p);
  std::vector<int> smallest(lanes.size(), 0);
  std::vector<int> largest(lanes.size(), 0);
  for (int k : htd_model::legal_k_values()) {
    const int p = htd_model::select_p(k, kNumSiso);
    const size_t index = std::find(lanes.begin(), lanes.end(), p) - lanes.begin();
    if (smallest[index] == 0) smallest[index] = k;
    largest[index] = k;
  }

  // Highest and lowest P in turn, first with the smallest K of each, then from the lowest P with
  // the largest, so that no two neighbours share a P
  std::vector<size_t> order;
  for (int low = 0, high = int(lanes.size()) - 1; low <= high;) {
    order.push_back(size_t(high--));
    if (low <= high) order.push_back(size_t(low++));
  }
  std::vector<int> sizes;
  for (size_t index : order) sizes.push_back(smallest[index]);
  for (int low = 0, high = int(lanes.size()) - 1; low <= high;) {
    sizes.push_back(largest[size_t(low++)]);
    if (low <= high) sizes.push_back(largest[size_t(high--)]);
  }
  sizes.push_back(48);
  const int full_window = kNumSiso * kWindowLen;
  if (full_window != smallest.back() && segment_len(full_window) == kWindowLen) {
    sizes.push_back(full_window);
  }

  // Random sizes, each with another P than the one before
  const std::vector<int> legal = htd_model::legal_k_values();
  while (sizes.size() < 24) {
    const int k = legal[size_t(env.random_int(0, int(legal.size()) - 1))];
    const int p = htd_model::select_p(k, kNumSiso);
    if (p != htd_model::select_p(sizes.back(), kNumSiso)) sizes.push_back(k);
  }

  std::vector<JobPtr> jobs;
  for (int k : sizes) jobs.push_back(limit_job(env, k, int(jobs.size())));
  env.set_watchdog(stream_cycles(jobs) + 20000);
  submit_stream(env, jobs);
  env.finish();

  // Neighbours whose input was in before the earlier job's last write-back ran back to back
  std::ostringstream text;
  int one_window = 0;
  int up = 0;
  int down = 0;
  for (size_t i = 0; i < jobs.size(); ++i) {
    const JobData& job = *jobs[i];
    const int p = htd_model::select_p(job.desc.k, kNumSiso);
    text << (i ? ", " : "P and K: ") << p << "/" << job.desc.k;
    if (segment_len(job.desc.k) <= kWindowLen) ++one_window;
    if (i == 0 || job.halves.empty() || jobs[i - 1]->halves.empty()) continue;
    const JobData& previous = *jobs[i - 1];
    if (job.packet_accepted_cycle >= previous.halves.back().last_write_cycle) continue;
    const int previous_p = htd_model::select_p(previous.desc.k, kNumSiso);
    up += int(p > previous_p);
    down += int(p < previous_p);
  }
  text << "; back to back, P up " << up << " and down " << down << "; one window per lane "
       << one_window;
  env.note(text.str());
  check_all_halves(env, jobs);
  env.check(up > 0 && down > 0, "no change of P in both directions between back-to-back jobs");
  if (kWindowLen < 32) {
    env.note("no K runs one window per lane at W=" + std::to_string(kWindowLen));
  } else {
    env.check(one_window > 0, "no job with one window per lane");
  }
}

namespace {

// Case files sit in dv/tests/cases, found from this file's path unless +case_dir is given.
std::string case_path(Env& env, int llr_width) {
  std::string directory = env.plusarg_str("case_dir", "");
  if (directory.empty()) {
    const std::string source = __FILE__;
    const size_t slash = source.rfind('/');
    directory = (slash == std::string::npos ? std::string(".") : source.substr(0, slash)) + "/../tests/cases";
  }
  return directory + "/" + htd_cases::case_file_name(kNumSiso, kWindowLen, llr_width);
}

}  // namespace

HTD_TEST(bound_two_step_window, 200000) {
  begin(env);

  // Case of this build, else the case of the same (S, W) at another LLR width
  int case_width = 0;
  for (int width : {kLlrWidth, 6, 5, 7, 8}) {
    if (std::ifstream(case_path(env, width)).good()) {
      case_width = width;
      break;
    }
  }
  if (case_width == 0) throw TestFailure("no case file " + case_path(env, kLlrWidth));
  const htd_cases::BoundCase bound_case = htd_cases::read_case(case_path(env, case_width));
  if (bound_case.config.num_siso != kNumSiso || bound_case.config.window_len != kWindowLen ||
      bound_case.config.llr_width != case_width) {
    throw TestFailure("case file " + case_path(env, case_width) + " is for another build");
  }
  const int k = bound_case.job.k;
  const int seg_len = k / htd_model::select_p(k, kNumSiso);
  if (seg_len % kWindowLen != 2 || seg_len < kWindowLen) {
    throw TestFailure("case K " + std::to_string(k) + " has no two-step last window in this build");
  }

  // Rescaled LLRs keep saturated values saturated
  const int case_max = (1 << (case_width - 1)) - 1;
  auto rescale = [&](int value) {
    if (case_width == kLlrWidth) return value;
    return int(std::lround(double(std::max(-case_max, std::min(case_max, value))) * kChanMax / case_max));
  };
  auto rescaled = [&](const std::vector<int>& values) {
    std::vector<int> out(values.size());
    std::transform(values.begin(), values.end(), out.begin(), rescale);
    return out;
  };
  std::array<int, 12> tail{};
  for (int i = 0; i < 12; ++i) tail[i] = rescale(bound_case.block.tail[i]);

  Descriptor desc;
  desc.tag = 1;
  desc.k = k;
  desc.f1 = bound_case.job.f1;
  desc.f2 = bound_case.job.f2;
  desc.crc_poly = bound_case.job.crc_poly;
  desc.iter_m1 = bound_case.job.iter_m1;
  desc.stop_crc = bound_case.job.stop_crc;
  desc.stop_agree = bound_case.job.stop_agree;
  desc.scale_off = bound_case.job.scale_off;
  JobPtr job = env.make_job_custom(desc, bound_case.bits, rescaled(bound_case.block.sys),
                                   rescaled(bound_case.block.par1), rescaled(bound_case.block.par2), tail);
  const htd_model::BoundReport& bounds = job->model.bounds;
  std::ostringstream text;
  text << "case " << htd_cases::case_file_name(kNumSiso, kWindowLen, case_width) << ", K " << k
       << ", lane " << bound_case.lane << ", model spreads: boundary " << bounds.boundary << ", backward "
       << bounds.backward << ", forward " << bounds.forward << ", start " << bounds.start;
  env.note(text.str());
  if (case_width == kLlrWidth) {
    env.check(bounds.boundary == bound_case.boundary_spread,
              "model boundary spread " + std::to_string(bounds.boundary) + ", case records " +
                  std::to_string(bound_case.boundary_spread));
    env.check(bounds.backward == bound_case.backward_spread,
              "model backward spread " + std::to_string(bounds.backward) + ", case records " +
                  std::to_string(bound_case.backward_spread));
  } else {
    env.note("LLRs rescaled from width " + std::to_string(case_width) +
             ", the recorded spreads apply to that width only");
  }

  env.submit(job);
  env.finish();
  env.check(job->completion.halves == 2 * (desc.iter_m1 + 1),
            "case ran " + std::to_string(job->completion.halves) + " halves");
}

HTD_TEST(corner_noiseless_6iter, 200000) {
  begin(env);
  std::vector<JobPtr> jobs;
  int tag = 0;
  for (int k : {6144, 40, 1024}) {
    Descriptor desc = make_desc(env, k, tag++);
    desc.iter_m1 = 5;
    jobs.push_back(saturated_job(env, desc, true));
    desc.tag = tag++;
    jobs.push_back(saturated_job(env, desc, false));
  }
  submit_stream(env, jobs);
  env.finish();
  for (const auto& job : jobs) {
    env.check(job->completion.halves == 12 && job->output_bits == job->bits,
              "noiseless K " + std::to_string(job->desc.k) + ": " + job->completion.str());
  }
}

// EARLY STOP

namespace {

void stop_run(Env& env, bool crc, bool agree, const std::vector<double>& points, bool crc_data,
              int per_point) {
  std::vector<JobPtr> jobs;
  int tag = 0;
  for (double point : points) {
    for (int k : {1024, 6144}) {
      for (int i = 0; i < per_point; ++i) {
        Descriptor desc = make_desc(env, k, tag++);
        desc.iter_m1 = 7;
        desc.stop_crc = crc;
        desc.stop_agree = agree;
        JobOptions options;
        options.ebn0_db = point;
        options.crc_data = crc_data;
        jobs.push_back(env.make_job(desc, options));
      }
    }
  }
  submit_stream(env, jobs);
  env.finish();
  int reasons[4] = {0, 0, 0, 0};
  for (const auto& job : jobs) {
    const Completion& c = job->completion;
    ++reasons[c.stop & 3];
    const int limit = 2 * (job->desc.iter_m1 + 1);
    switch (c.stop) {
      case htd_model::STOP_CRC:
        env.check(crc && (c.halves % 2) == 1 && c.crc_pass, "CRC stop: " + c.str());
        break;
      case htd_model::STOP_AGREE:
        env.check(agree && c.halves >= 2, "agreement stop: " + c.str());
        break;
      case htd_model::STOP_LIMIT:
        env.check(c.halves == limit, "limit stop: " + c.str());
        break;
      default:
        env.error("stop reason 0 for an OK job");
    }
  }
  env.note("stops: limit " + std::to_string(reasons[1]) + ", CRC " + std::to_string(reasons[2]) +
           ", agreement " + std::to_string(reasons[3]));
  if (crc && crc_data) env.check(reasons[2] > 0, "no CRC stop happened");
  if (agree && !crc) env.check(reasons[3] > 0, "no agreement stop happened");
  if (!crc_data) env.check(reasons[2] == 0, "CRC stop on data without a valid CRC");
}

}  // namespace

HTD_TEST(stop_crc, 400000) {
  begin(env);
  stop_run(env, true, false, {0.6, 1.2}, true, 2);
}

HTD_TEST(stop_agree, 400000) {
  begin(env);
  stop_run(env, false, true, {0.6, 1.2}, true, 2);
}

HTD_TEST(stop_both, 400000) {
  begin(env);
  stop_run(env, true, true, {0.0, 0.7, 1.5}, true, 1);
}

HTD_TEST(stop_crc_fail, 400000) {
  begin(env);
  stop_run(env, true, true, {0.3, 1.5}, false, 1);
}

// Random 24-bit polynomials other than CRC24A and CRC24B, on random data. Each polynomial gets
// blocks built to pass it with the CRC stop on, blocks that fail it, blocks that pass it and end
// at the limit on an interleaved half, and blocks built for the next polynomial. The common checks
// compare the half count, stop reason and CRC result of every completion with the model, and the
// CRC result with a serial CRC of the output bits.
HTD_TEST(stop_crc_custom_poly, 600000) {
  begin(env);
  std::vector<uint32_t> polys;
  while (polys.size() < 4) {
    const uint32_t poly = uint32_t(env.rng()()) & 0xFFFFFF;
    if (poly == htd_model::CRC24A_POLY || poly == htd_model::CRC24B_POLY || poly < 2) continue;
    polys.push_back(poly);
  }
  struct Entry {
    JobPtr job;
    bool data_passes = false;
  };
  std::vector<Entry> entries;
  int tag = 0;
  for (size_t i = 0; i < polys.size(); ++i) {
    const uint32_t poly = polys[i];
    const uint32_t other = polys[(i + 1) % polys.size()];
    for (int k : {1024, 4096}) {
      // passing data, CRC stop
      Descriptor desc = make_desc(env, k, tag++);
      desc.crc_poly = poly;
      desc.iter_m1 = 5;
      desc.stop_crc = true;
      entries.push_back({awgn_job(env, desc, 1.0), true});

      // failing data, CRC stop enabled
      desc = make_desc(env, k, tag++);
      desc.crc_poly = poly;
      desc.iter_m1 = 2;
      desc.stop_crc = true;
      JobOptions random_data;
      random_data.ebn0_db = 1.5;
      random_data.crc_data = false;
      JobPtr failing = env.make_job(desc, random_data);
      while (htd_model::crc_ok(failing->bits, poly)) failing = env.make_job(desc, random_data);
      entries.push_back({failing, false});

      // passing data at the limit, ending on an interleaved half
      desc = make_desc(env, k, tag++);
      desc.crc_poly = poly;
      desc.iter_m1 = 1;
      entries.push_back({awgn_job(env, desc, 3.0), true});

      // data built for the next polynomial
      desc = make_desc(env, k, tag++);
      desc.crc_poly = other;
      desc.stop_crc = true;
      desc.iter_m1 = 2;
      JobPtr crossed = awgn_job(env, desc, 1.5);
      crossed->desc.crc_poly = poly;
      env.run_model(*crossed);
      entries.push_back({crossed, htd_model::crc_ok(crossed->bits, poly)});
    }
  }
  std::vector<JobPtr> jobs;
  for (const Entry& entry : entries) jobs.push_back(entry.job);
  submit_stream(env, jobs);
  env.finish();

  // every case must have been reached, with the model's result
  int crc_stops = 0, passes_at_limit = 0, fails = 0;
  for (const Entry& entry : entries) {
    const JobData& job = *entry.job;
    const Completion& c = job.completion;
    const std::string who = "K " + std::to_string(job.desc.k) + " polynomial " +
                            hex(job.desc.crc_poly) + ": " + c.str();
    env.check(c.status == JOB_OK && c.halves == job.model.halves &&
                  c.stop == job.model.stop_reason && c.crc_pass == job.model.crc_pass,
              who + ", model halves=" + std::to_string(job.model.halves) +
                  " stop=" + std::to_string(job.model.stop_reason) +
                  " crc_pass=" + std::to_string(job.model.crc_pass));
    const bool decoded = job.output_bits == job.bits;
    if (decoded) {
      env.check(c.crc_pass == entry.data_passes,
                who + ", decoded exactly, data " + (entry.data_passes ? "passes" : "fails"));
    }
    if (c.stop == htd_model::STOP_CRC) ++crc_stops;
    if (c.stop == htd_model::STOP_LIMIT && c.crc_pass && c.halves % 2 == 0) ++passes_at_limit;
    if (decoded && !entry.data_passes && !c.crc_pass) ++fails;
  }
  env.note("CRC stops " + std::to_string(crc_stops) + ", passes at the limit on an interleaved half " +
           std::to_string(passes_at_limit) + ", exact blocks failing their polynomial " +
           std::to_string(fails));
  env.check(crc_stops >= 4, "fewer than four CRC stops");
  env.check(passes_at_limit >= 2, "fewer than two passes on an interleaved last half");
  env.check(fails >= 4, "fewer than four exact blocks that fail their polynomial");
}

HTD_TEST(stop_no_bubble, 400000) {
  begin(env);
  env.set_output_ready(1.0);
  std::vector<JobPtr> jobs;
  for (int i = 0; i < 8; ++i) {
    Descriptor desc = make_desc(env, 6144, i);
    desc.iter_m1 = 7;
    desc.stop_crc = true;
    desc.stop_agree = i % 2 == 0;
    jobs.push_back(awgn_job(env, desc, 0.7));
  }
  submit_stream(env, jobs);
  env.finish();

  uint64_t half_gap = 0;
  for (const auto& job : jobs) {
    for (size_t h = 1; h < job->halves.size(); ++h) {
      half_gap = std::max(half_gap, job->halves[h].start_cycle - job->halves[h - 1].last_write_cycle);
    }
  }
  int measured = 0;
  uint64_t job_gap = 0;
  for (size_t i = 1; i < jobs.size(); ++i) {
    const JobData& previous = *jobs[i - 1];
    const JobData& next = *jobs[i];
    if (previous.halves.empty() || next.halves.empty()) continue;
    // only pairs whose input was in before the previous job ended
    if (next.packet_accepted_cycle >= previous.halves.back().last_write_cycle) continue;
    ++measured;
    job_gap = std::max(job_gap, next.halves.front().start_cycle - previous.halves.back().last_write_cycle);
  }
  env.note("largest gap between halves " + std::to_string(half_gap) + ", between jobs " +
           std::to_string(job_gap) + " over " + std::to_string(measured) + " job pairs");
  env.check(half_gap > 0, "no half gap measured");
  env.check(measured > 0, "no job pair with its input ahead");
  env.check(job_gap <= half_gap + 8, "bubble between jobs: job gap " + std::to_string(job_gap) +
                                         " against half gap " + std::to_string(half_gap));
}

}  // namespace tb
