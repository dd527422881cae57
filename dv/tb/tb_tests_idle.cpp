#include <algorithm>
#include <sstream>
#include <string>
#include <vector>

#include "tb_tests.h"

namespace tb {
namespace {

// SISO runs are stamped while the clock edge is evaluated, one cycle before the port and
// write-back events of the same edge.
constexpr uint64_t kRunToPort = 1;

// The tail beat taken in cycle T is placed in T + 1, so the job is loaded from T + 2.
constexpr uint64_t kTailToLoaded = 2;

// An OK job with an odd number of halves finishes two cycles after its last beat is taken.
constexpr uint64_t kLastBeatToFinish = 2;

// The CRC setup of a taken job needs at most 41 one-cycle multiplications (x^M over the 13 bits
// of M and 15 lane weights). With the hand-over around them, 64 cycles after the take covers it.
constexpr uint64_t kSetupMargin = 64;

enum class Cause { Switch, Setup, Buffer, SecondPass };

struct JobTiming {
  JobPtr job;
  uint64_t loaded = 0;
  uint64_t start = 0;  // ctrl_half_start of half 0
  uint64_t first_input = 0;
  uint64_t last_output = 0;
  uint64_t decision = 0;
  uint64_t finish_low = 0;  // earliest finish the ports allow
  uint64_t finish_high = 0;  // latest, the completion read when the second pass hides it
};

struct JobIdle {
  uint64_t idle = 0;
  uint64_t allowed = 0;
  Cause cause = Cause::Switch;
  std::string text;
};

struct IdleFigure {
  uint64_t half_gap = 0;      // SISO idle cycles at a switch between halves of one job
  uint64_t half_latency = 0;  // decision to the next half's first SISO input
  uint64_t total = 0;
  uint64_t allowed = 0;
  uint64_t loading = 0;  // idle while the next job still loads, not counted above
  uint64_t by_cause[4] = {0, 0, 0, 0};
  uint64_t beyond_switch[4] = {0, 0, 0, 0};
  int jobs_by_cause[4] = {0, 0, 0, 0};
  std::vector<JobIdle> jobs;
};

std::string job_name(const JobData& job) {
  return "job " + std::to_string(job.id) + " (K " + std::to_string(job.desc.k) + ", " +
         std::to_string(job.completion.halves) + " halves)";
}

// Decoded jobs in order with their SISO runs on the port cycles. Each half has exactly one run,
// from its first SISO input to its last SISO output.
std::vector<JobTiming> job_timings(Env& env, const std::vector<JobPtr>& jobs, IdleFigure& figure) {
  const auto& runs = env.siso_runs();
  std::vector<JobTiming> timings;
  size_t run = 0;
  for (const auto& job : jobs) {
    if (job->expect_status != JOB_OK || !job->completed || !job->output_seen) {
      throw TestFailure("job " + std::to_string(job->id) + " did not complete OK with output");
    }
    const size_t halves = job->halves.size();
    if (halves == 0 || run + halves > runs.size()) {
      throw TestFailure("job " + std::to_string(job->id) + " has " + std::to_string(halves) +
                        " halves and " + std::to_string(runs.size() - run) + " SISO runs are left");
    }
    for (size_t h = 0; h < halves; ++h) {
      const SisoRun& siso = runs[run + h];
      const HalfRecord& half = job->halves[h];
      if (!siso.closed || !half.complete || siso.first + kRunToPort < half.start_cycle ||
          siso.last + kRunToPort >= half.last_write_cycle) {
        throw TestFailure("SISO run " + std::to_string(run + h) + " lies outside half " +
                          std::to_string(h) + " of job " + std::to_string(job->id));
      }
      if (h > 0) {
        const uint64_t input = siso.first + kRunToPort;
        const uint64_t previous_output = runs[run + h - 1].last + kRunToPort;
        const uint64_t decision = job->halves[h - 1].last_write_cycle + 1;
        figure.half_gap = std::max(figure.half_gap, input - previous_output - 1);
        figure.half_latency = std::max(figure.half_latency, input - decision);
      }
    }

    JobTiming timing;
    timing.job = job;
    timing.loaded = job->packet_accepted_cycle + kTailToLoaded;
    timing.start = job->halves.front().start_cycle;
    timing.first_input = runs[run].first + kRunToPort;
    timing.last_output = runs[run + halves - 1].last + kRunToPort;
    timing.decision = job->halves.back().last_write_cycle + 1;
    timing.finish_low = job->output_last_cycle + kLastBeatToFinish;
    timing.finish_high = timing.finish_low;
    if (job->completion.halves % 2 == 0) {
      timing.finish_high = std::max(timing.finish_high, job->completion_cycle);
    }
    timings.push_back(timing);
    run += halves;
  }
  if (run != runs.size()) {
    throw TestFailure(std::to_string(runs.size() - run) + " SISO runs belong to no job");
  }
  if (figure.half_gap == 0) {
    throw TestFailure("no switch between halves of one job to compare with");
  }
  return timings;
}

// A job starts as a half does, one half latency after the last of three events: the decision of
// the job ahead, the end of its own CRC setup and the release of its hard-decision buffer. Job
// j - 1 holds one buffer until its own output ends, so job j waits for the buffer of job j - 2.
IdleFigure measure_idle(Env& env, const std::vector<JobPtr>& jobs) {
  IdleFigure figure;
  const std::vector<JobTiming> timings = job_timings(env, jobs, figure);

  for (size_t j = 0; j < timings.size(); ++j) {
    const JobTiming& timing = timings[j];
    const JobTiming* ahead = j > 0 ? &timings[j - 1] : nullptr;
    const JobTiming* holder = j > 1 ? &timings[j - 2] : nullptr;
    JobIdle entry;

    uint64_t idle_from = timing.loaded;
    uint64_t take = timing.loaded;
    uint64_t latest = 0;
    if (ahead) {
      idle_from = std::max(idle_from, ahead->last_output + 1);
      if (timing.loaded > ahead->last_output + 1) {
        figure.loading += std::min(timing.loaded, timing.first_input) - ahead->last_output - 1;
      }
      take = std::max(take, ahead->start);
      latest = ahead->decision;
    }
    latest = std::max(latest, take + kSetupMargin);

    // The release is written in the finish cycle, so the buffer reads free from the next one.
    if (holder) latest = std::max(latest, holder->finish_high + 1);
    entry.idle = timing.first_input > idle_from ? timing.first_input - idle_from : 0;
    const uint64_t limit = latest + figure.half_latency;
    entry.allowed = limit > idle_from ? limit - idle_from : 0;

    // Cause of the wait, from the cycle in which the start condition was met
    std::ostringstream text;
    text << job_name(*timing.job) << " waits " << entry.idle << " SISO idle cycles";
    const uint64_t ready = timing.first_input - figure.half_latency;
    const bool after_switch = ahead && timing.loaded <= ahead->last_output;
    uint64_t beyond = entry.idle;
    if (after_switch && entry.idle <= figure.half_gap) {
      entry.cause = Cause::Switch;
      beyond = 0;
    } else {
      if (after_switch) {
        beyond = entry.idle - figure.half_gap;
        text << ", " << beyond << " beyond a job switch, after the decision of the job ahead in "
             << ahead->decision;
      } else {
        text << " from its load in " << timing.loaded;
      }
      if (holder && ready == holder->finish_low + 1) {
        entry.cause = Cause::Buffer;
        text << ", for the buffer of " << job_name(*holder->job)
             << ", whose last beat was taken in " << holder->job->output_last_cycle
             << " and which finished in " << holder->finish_low;
      } else if (holder && ready > holder->finish_low + 1 && ready <= holder->finish_high + 1) {
        entry.cause = Cause::SecondPass;
        text << ", for the buffer of " << job_name(*holder->job)
             << " in its second pass, last beat in " << holder->job->output_last_cycle
             << ", completion read in " << holder->job->completion_cycle;
      } else {
        entry.cause = Cause::Setup;
        text << ", for the take and CRC setup";
      }
    }
    text << ", first SISO input in " << timing.first_input;
    entry.text = text.str();

    const int cause = int(entry.cause);
    figure.total += entry.idle;
    figure.allowed += entry.allowed;
    figure.by_cause[cause] += entry.idle;
    figure.beyond_switch[cause] += beyond;
    ++figure.jobs_by_cause[cause];
    figure.jobs.push_back(entry);
  }
  return figure;
}

void check_idle(Env& env, const std::string& stream, const IdleFigure& figure) {
  for (const JobIdle& entry : figure.jobs) {
    if (entry.cause != Cause::Switch) env.note(entry.text);
    if (entry.idle > entry.allowed) {
      env.error(stream + ": " + entry.text + ", more than the " + std::to_string(entry.allowed) +
                " that the schedule allows");
    }
  }
  const char* names[] = {"job switches", "take and CRC setup", "hard-decision buffer",
                         "hard-decision buffer in a second pass"};
  std::ostringstream text;
  text << stream << ": SISO idle while a loaded job waits " << figure.total << " cycles over "
       << figure.jobs.size() << " jobs, at most " << figure.allowed << " by the schedule";
  for (int cause = 0; cause < 4; ++cause) {
    if (figure.jobs_by_cause[cause] == 0) continue;
    text << "; " << names[cause] << " " << figure.by_cause[cause] << " in "
         << figure.jobs_by_cause[cause];
    if (cause != int(Cause::Switch) && cause != int(Cause::Setup)) {
      text << " (" << figure.beyond_switch[cause] << " beyond a switch)";
    }
  }
  text << "; " << figure.loading << " more while the next job loaded; half switch "
       << figure.half_gap << " idle cycles, decision to first input " << figure.half_latency;
  env.note(text.str());
}

}  // namespace

// IDLE SISO ARRAY WHILE A LOADED JOB WAITS

// Same stream and seed as the listed test, measured afterwards.
HTD_TEST(siso_idle_p_change, 800000) {
  const TestCase* source = nullptr;
  for (const auto& test : test_registry()) {
    if (test.name == "p_change_back_to_back") source = &test;
  }
  if (!source) throw TestFailure("p_change_back_to_back is not registered");
  source->run(env);
  check_idle(env, "p_change_back_to_back", measure_idle(env, env.jobs()));
}

HTD_TEST(siso_idle_short_after_long, 400000) {
  begin(env);
  env.set_input_gaps(0.0);
  env.set_output_ready(1.0);

  std::vector<JobPtr> jobs;
  for (int i = 0; i <= 20; ++i) {
    Descriptor desc = make_desc(env, i == 0 ? 6144 : 40, i);
    desc.iter_m1 = i == 0 ? int(env.plusarg_int("long_iter_m1", 7)) : 7;
    desc.stop_crc = true;
    desc.stop_agree = true;
    jobs.push_back(awgn_job(env, desc, i == 0 ? 0.8 : 2.5));
  }
  submit_stream(env, jobs);
  env.finish();
  check_idle(env, "K=6144 then 20 of K=40", measure_idle(env, jobs));
}

}  // namespace tb
