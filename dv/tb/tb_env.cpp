#include "tb_env.h"

#include <algorithm>
#include <cstdio>
#include <sstream>

#include "Vhtd_turbo_decoder.h"
#ifndef HTD_TB_NETLIST
#include "Vhtd_turbo_decoder__Dpi.h"
#include "Vhtd_turbo_decoder___024root.h"
#endif
#include "verilated.h"
#if VM_TRACE
#include "verilated_fst_c.h"
#endif

namespace tb {

namespace {

Env* active_env = nullptr;

constexpr int kPollInterval = 6;

// The clear and the read of a statistic land within this many cycles of the APB access.
constexpr uint64_t kStatEdge = 2;

uint64_t overlap(uint64_t first, uint64_t last, uint64_t low, uint64_t high) {
  const uint64_t from = std::max(first, low);
  const uint64_t to = std::min(last, high);
  return to >= from ? to - from + 1 : 0;
}

int sign_extend(int value, int width) {
  const int mask = (1 << width) - 1;
  value &= mask;
  return (value & (1 << (width - 1))) ? value - (1 << width) : value;
}

template <typename Wide>
void set_field(Wide& wide, int position, int width, uint32_t value) {
  for (int bit = 0; bit < width; ++bit) {
    const int index = position + bit;
    const uint32_t mask = 1u << (index % 32);
    if ((value >> bit) & 1u) {
      wide[index / 32] |= mask;
    } else {
      wide[index / 32] &= ~mask;
    }
  }
}

}  // namespace

// HELPERS

const char* status_name(int status) {
  switch (status) {
    case JOB_OK: return "OK";
    case JOB_REJECTED: return "REJECTED";
    case JOB_INPUT_ERROR: return "INPUT_ERROR";
    case JOB_ABORTED: return "ABORTED";
    default: return "?";
  }
}

int ceil_div(int a, int b) { return (a + b - 1) / b; }

int saturate_chan(int code) {
  const int value = sign_extend(code, kLlrWidth);
  return std::max(-kChanMax, std::min(kChanMax, value));
}

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof(text), "0x%08x", value);
  return text;
}

std::vector<uint8_t> unpack_hard(const HardPacket& packet, int k) {
  std::vector<uint8_t> bits(k, 0);
  for (int i = 0; i < k && i / 64 < int(packet.words.size()); ++i) {
    bits[i] = (packet.words[i / 64] >> (i % 64)) & 1u;
  }
  return bits;
}

uint32_t Descriptor::push_word() const {
  return uint32_t(tag & 0xFF) | (uint32_t(iter_m1 & 7) << 8) | (uint32_t(stop_crc) << 12) |
         (uint32_t(stop_agree) << 13) | (uint32_t(scale_off) << 14);
}

htd_model::Job Descriptor::model_job() const {
  htd_model::Job job;
  job.k = k;
  job.f1 = f1;
  job.f2 = f2;
  job.crc_poly = crc_poly;
  job.iter_m1 = iter_m1;
  job.stop_crc = stop_crc;
  job.stop_agree = stop_agree;
  job.scale_off = scale_off;
  return job;
}

bool descriptor_legal(const Descriptor& desc) {
  return htd_model::is_legal_k(desc.k) && htd_model::is_legal_qpp(desc.k, desc.f1, desc.f2);
}

Completion Completion::decode(uint32_t word) {
  Completion completion;
  completion.tag = word & 0xFF;
  completion.status = (word >> 8) & 3;
  completion.halves = (word >> 10) & 0x1F;
  completion.crc_pass = (word >> 15) & 1;
  completion.stop = (word >> 16) & 3;
  return completion;
}

std::string Completion::str() const {
  std::ostringstream text;
  text << "tag=" << tag << " status=" << status_name(status) << " halves=" << halves
       << " crc_pass=" << crc_pass << " stop=" << stop;
  return text.str();
}

// CONSTRUCTION

Env::Env(int argc, char** argv) {
  for (int i = 1; i < argc; ++i) args_.push_back(argv[i]);
  seed_ = uint64_t(plusarg_int("seed", 1));
  rng_.seed(seed_ * 0x9E3779B97F4A7C15ull + 12345);
  context_ = new VerilatedContext;
  context_->commandArgs(argc, argv);
  context_->fatalOnError(false);
  dut_ = new Vhtd_turbo_decoder{context_};
  active_env = this;
  verbose_ = has_plusarg("verbose");
  max_errors_printed_ = int(plusarg_int("max_errors", 25));
#ifdef HTD_TB_NETLIST
  // The flat netlist has no units to bind the monitors into, so the port checks decide alone.
  monitor_enabled_ = false;
#endif
#if VM_TRACE
  if (has_plusarg("trace")) {
    context_->traceEverOn(true);
    auto* trace = new VerilatedFstC;
    dut_->trace(trace, 99);
    trace->open(plusarg_str("trace", "htd_tb.fst").c_str());
    trace_ = trace;
  }
#endif

  dut_->clk = 0;
  dut_->rst_n = 1;
  dut_->apb_psel = 0;
  dut_->apb_penable = 0;
  dut_->apb_pwrite = 0;
  dut_->apb_paddr = 0;
  dut_->apb_pwdata = 0;
  dut_->apb_pstrb = 0;
  dut_->apb_pprot = 0;
  dut_->llr_tvalid = 0;
  dut_->llr_tuser = 0;
  dut_->llr_tlast = 0;
  dut_->hard_tready = 1;

  // POWER-UP
  // Every flop and RAM word starts random, and rst_n falls from high at time zero so that the
  // asynchronous clear acts before the first clock edge. The model clears a flop only on an edge of
  // its reset, so the synchronizer starts released and the internal reset falls with rst_n.
#ifndef HTD_TB_NETLIST
  dut_->rootp->htd_turbo_decoder__DOT__u_reset_sync__DOT__sync_q = 0x3;
#endif
  dut_->eval();
  dut_->rst_n = 0;
  dut_->eval();
  reset_low_ = true;
  reset_release_edges_ = 0;
  set_watchdog(200000);
}

Env::~Env() {
  active_env = nullptr;
  dut_->final();
#if VM_TRACE
  if (trace_) {
    static_cast<VerilatedFstC*>(trace_)->close();
    delete static_cast<VerilatedFstC*>(trace_);
  }
#endif
  delete dut_;
  delete context_;
}

htd_model::Config Env::model_config() const {
  htd_model::Config config;
  config.num_siso = kNumSiso;
  config.window_len = kWindowLen;
  config.llr_width = kLlrWidth;
  return config;
}

// PLUSARGS

bool Env::has_plusarg(const std::string& name) const {
  for (const auto& arg : args_) {
    if (arg == "+" + name || arg.rfind("+" + name + "=", 0) == 0) return true;
  }
  return false;
}

std::string Env::plusarg_str(const std::string& name, const std::string& fallback) const {
  const std::string prefix = "+" + name + "=";
  for (const auto& arg : args_) {
    if (arg.rfind(prefix, 0) == 0) return arg.substr(prefix.size());
  }
  return fallback;
}

long Env::plusarg_int(const std::string& name, long fallback) const {
  const std::string text = plusarg_str(name, "");
  return text.empty() ? fallback : std::stol(text, nullptr, 0);
}

// CHECKS

void Env::error(const std::string& message) {
  ++error_count_;
  std::ostringstream text;
  text << "cycle " << cycle_ << ": " << message;
  if (first_error_.empty()) first_error_ = text.str();
  if (error_count_ <= max_errors_printed_) std::printf("  error: %s\n", text.str().c_str());
  if (error_count_ == max_errors_printed_ + 1) std::printf("  error: further errors not printed\n");
}

void Env::check(bool condition, const std::string& message) {
  if (!condition) error(message);
}

void Env::note(const std::string& message) { std::printf("  note: %s\n", message.c_str()); }

int Env::random_int(int low, int high) {
  return std::uniform_int_distribution<int>(low, high)(rng_);
}

bool Env::chance(double probability) {
  if (probability <= 0.0) return false;
  if (probability >= 1.0) return true;
  return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < probability;
}

// CLOCK AND RESET

void Env::set_watchdog(uint64_t cycles) { watchdog_ = cycle_ + cycles; }

void Env::step() {
  sample_outputs();

  dut_->clk = 1;
  context_->timeInc(1);
  dut_->eval();
  ++cycle_;
#if VM_TRACE
  if (trace_) static_cast<VerilatedFstC*>(trace_)->dump(context_->time());
#endif
  if (!reset_low_ && reset_release_edges_ < 2) {
    ++reset_release_edges_;
    if (reset_release_edges_ == 2) busy_window_start_ = cycle_;
  }

  process_monitor_events();
  update_agents();
  if (!busy_reads_.empty()) evaluate_busy_reads(false);
  drive_inputs();
  dut_->eval();

  dut_->clk = 0;
  context_->timeInc(1);
  dut_->eval();
#if VM_TRACE
  if (trace_) static_cast<VerilatedFstC*>(trace_)->dump(context_->time());
#endif

  if (hook_ && !in_hook_) {
    in_hook_ = true;
    hook_();
    in_hook_ = false;
  }
  if (cycle_ > watchdog_) {
    throw TestFailure("watchdog time-out at cycle " + std::to_string(cycle_));
  }
  if (context_->gotError()) {
    throw TestFailure("assertion or $error in the design at cycle " + std::to_string(cycle_));
  }
}

void Env::run(int cycles) {
  for (int i = 0; i < cycles; ++i) step();
}

void Env::run_until(const std::function<bool()>& done, uint64_t max_cycles, const char* what) {
  if (in_hook_) throw std::logic_error("blocking call inside a hook");
  const uint64_t limit = cycle_ + max_cycles;
  while (!done()) {
    if (cycle_ >= limit) {
      throw TestFailure(std::string("time-out after ") + std::to_string(max_cycles) +
                        " cycles waiting for " + what);
    }
    step();
  }
}

void Env::assert_reset() {
  evaluate_busy_reads(true);
  siso_runs_.clear();
  siso_run_open_ = false;
  siso_issues_pending_ = 0;
  reset_low_ = true;
  reset_release_edges_ = 0;
  dut_->rst_n = 0;
  dut_->eval();
  clear_after_reset();
}

void Env::release_reset() {
  reset_low_ = false;
  reset_release_edges_ = 0;
  dut_->rst_n = 1;
  dut_->eval();
}

void Env::reset(int low_cycles) {
  assert_reset();
  run(low_cycles);
  release_reset();
  run_until([this] { return !in_reset(); }, 10, "internal reset release");
}

void Env::clear_after_reset() {
  expected_.clear();
  unmatched_packets_.clear();
  staged_valid_ = false;
  poll_inflight_ = 0;
  monitor_job_.reset();
  monitor_job_pending_ = false;
  monitor_half_open_ = false;
  monitor_half_ = -1;
  job_cfg_seen_ = false;
  pending_writes_.clear();
  pending_cfgs_.clear();
  pending_lanes_.clear();
  for (auto& job : jobs_) {
    if (job->pushed && !job->completed) {
      job->pushed = false;  // lost without a completion
      job->may_decode = false;
    }
  }
  // test transfers cut by the reset are retried, completion reads are dropped
  apb_queue_.erase(std::remove_if(apb_queue_.begin(), apb_queue_.end(),
                                  [](const ApbOp& op) { return op.poll; }),
                   apb_queue_.end());
  if (apb_state_ != ApbState::Idle && !apb_current_.poll) apb_queue_.push_front(apb_current_);
  apb_state_ = ApbState::Idle;
}

// SAMPLING AND DRIVING

void Env::sample_outputs() {
  sampled_pready_ = dut_->apb_pready;
  sampled_prdata_ = dut_->apb_prdata;
  sampled_pslverr_ = dut_->apb_pslverr;
  sampled_llr_ready_ = dut_->llr_tready;
  sampled_hard_valid_ = dut_->hard_tvalid;
  sampled_hard_data_ = dut_->hard_tdata;
  sampled_hard_user_ = dut_->hard_tuser;
  sampled_hard_last_ = dut_->hard_tlast;
  sampled_irq_ = dut_->irq;
  sampled_in_reset_ = in_reset();

  if (sampled_in_reset_) {
    if (sampled_pready_ || sampled_llr_ready_ || sampled_hard_valid_ || sampled_irq_) {
      error("apb_pready, llr_tready, hard_tvalid or irq high during reset");
    }
    held_hard_valid_ = false;
    return;
  }

  // offered output beats stay until taken
  if (held_hard_valid_) {
    if (!sampled_hard_valid_) {
      error("hard_tvalid dropped before the beat was taken");
    } else if (sampled_hard_data_ != held_hard_data_ || sampled_hard_user_ != held_hard_user_ ||
               sampled_hard_last_ != held_hard_last_) {
      error("hard output beat changed while waiting for hard_tready");
    }
  }
}

void Env::update_agents() {
  // input stream
  if (verbose_ && sampled_llr_ready_ != last_llr_ready_) {
    std::printf("%8llu llr_tready %d\n", (unsigned long long)cycle_, int(sampled_llr_ready_));
    last_llr_ready_ = sampled_llr_ready_;
  }
  if (input_presenting_ && sampled_llr_ready_ && !sampled_in_reset_) {
    PendingBeat accepted = input_queue_.front();
    if (verbose_ && (accepted.beat.sop || accepted.beat.last)) {
      std::printf("%8llu llr beat tag %d sop %d last %d\n", (unsigned long long)cycle_,
                  accepted.beat.tag, int(accepted.beat.sop), int(accepted.beat.last));
    }
    input_queue_.pop_front();
    ++beats_accepted_;
    if (accepted.owner && accepted.beat.last) {
      accepted.owner->packet_done = true;
      accepted.owner->packet_accepted_cycle = cycle_;
    }
    input_presenting_ = false;
  }

  // output stream
  if (!sampled_in_reset_ && sampled_hard_valid_) {
    if (output_ready_) {
      on_hard_beat(sampled_hard_data_, sampled_hard_user_, sampled_hard_last_);
      held_hard_valid_ = false;
    } else {
      held_hard_valid_ = true;
      held_hard_data_ = sampled_hard_data_;
      held_hard_user_ = sampled_hard_user_;
      held_hard_last_ = sampled_hard_last_;
    }
  } else {
    held_hard_valid_ = false;
  }

  apb_update();
  poll_update();
}

void Env::drive_inputs() {
  dut_->rst_n = reset_low_ ? 0 : 1;

  // input stream
  if (!input_presenting_ && !input_queue_.empty() && !chance(input_gap_probability_)) {
    input_presenting_ = true;
  }
  if (input_presenting_) {
    const LlrBeat& beat = input_queue_.front().beat;
    for (int j = 0; j < kLlrsPerBeat; ++j) {
      set_field(dut_->llr_tdata, j * kLlrWidth, kLlrWidth, uint32_t(beat.llr[j]));
    }
    dut_->llr_tuser = uint32_t(beat.tag & 0xFF) | (beat.sop ? 0x100u : 0u);
    dut_->llr_tlast = beat.last;
    dut_->llr_tvalid = 1;
  } else {
    dut_->llr_tvalid = 0;
    dut_->llr_tlast = 0;
    dut_->llr_tuser = 0;
  }

  // output stream
  output_ready_ = chance(output_ready_probability_);
  if (output_hold_ && !in_reset() && output_hold_()) output_ready_ = false;
  dut_->hard_tready = output_ready_;

  // APB
  switch (apb_state_) {
    case ApbState::Idle:
      dut_->apb_psel = 0;
      dut_->apb_penable = 0;
      break;
    case ApbState::Setup:
    case ApbState::Access:
      dut_->apb_psel = 1;
      dut_->apb_penable = apb_state_ == ApbState::Access;
      dut_->apb_pwrite = apb_current_.write;
      dut_->apb_paddr = apb_current_.address & 0xFFF;
      dut_->apb_pwdata = apb_current_.write ? apb_current_.data : 0;
      dut_->apb_pstrb = apb_current_.write ? (apb_current_.strobe & 0xF) : 0;
      dut_->apb_pprot = uint8_t(random_int(0, 7));
      break;
  }
}

// APB MASTER

void Env::apb_update() {
  if (apb_state_ == ApbState::Setup) {
    apb_state_ = ApbState::Access;
    return;
  }
  if (apb_state_ == ApbState::Access) {
    if (!sampled_pready_ || sampled_in_reset_) return;
    ApbResult result;
    result.data = sampled_prdata_;
    result.error = sampled_pslverr_;
    result.cycle = cycle_;
    ApbOp finished = apb_current_;
    if (verbose_ && !(finished.poll && !finished.write && finished.address != REG_COMPLETION)) {
      std::printf("%8llu apb %s %03x data %08x strobe %x err %d\n", (unsigned long long)cycle_,
                  finished.write ? "write" : "read ", finished.address,
                  finished.write ? finished.data : result.data, finished.strobe, int(result.error));
    }
    apb_state_ = ApbState::Idle;
    apb_gap_ = apb_max_gap_ > 0 ? random_int(0, apb_max_gap_) : 0;
    observe_statistics(finished, result);
    if (finished.done) finished.done(result);
  }
  if (apb_state_ == ApbState::Idle) {
    if (apb_gap_ > 0) {
      --apb_gap_;
      return;
    }
    if (!apb_queue_.empty()) {
      apb_current_ = apb_queue_.front();
      apb_queue_.pop_front();
      apb_state_ = ApbState::Setup;
    }
  }
}

void Env::apb_post(bool write, uint32_t address, uint32_t data, uint32_t strobe,
                   std::function<void(const ApbResult&)> done) {
  if (write && (address == REG_DESC_K || address == REG_DESC_F || address == REG_DESC_CRC)) {
    staged_valid_ = false;
  }
  ApbOp op;
  op.write = write;
  op.address = address;
  op.data = data;
  op.strobe = strobe;
  op.done = std::move(done);
  apb_queue_.push_back(std::move(op));
}

Env::ApbResult Env::apb_read(uint32_t address) {
  ApbResult result;
  bool done = false;
  apb_post(false, address, 0, 0, [&](const ApbResult& r) {
    result = r;
    done = true;
  });
  run_until([&] { return done; }, 20000, "APB read");
  return result;
}

Env::ApbResult Env::apb_write(uint32_t address, uint32_t data, uint32_t strobe) {
  ApbResult result;
  bool done = false;
  apb_post(true, address, data, strobe, [&](const ApbResult& r) {
    result = r;
    done = true;
  });
  run_until([&] { return done; }, 20000, "APB write");
  return result;
}

void Env::apb_write_expect(uint32_t address, uint32_t data, bool error_expected,
                           uint32_t strobe) {
  const ApbResult result = apb_write(address, data, strobe);
  if (result.error != error_expected) {
    error("APB write " + hex(address) + " data " + hex(data) + " strobe " +
          std::to_string(strobe) + ": pslverr " + std::to_string(result.error) + ", expected " +
          std::to_string(error_expected));
  }
}

uint32_t Env::apb_read_expect(uint32_t address, bool error_expected) {
  const ApbResult result = apb_read(address);
  if (result.error != error_expected) {
    error("APB read " + hex(address) + ": pslverr " + std::to_string(result.error) +
          ", expected " + std::to_string(error_expected));
  }
  return result.data;
}

// COMPLETION READER

void Env::set_poll_mode(PollMode mode) {
  poll_mode_ = mode;
  apb_write_expect(REG_IRQ_ENABLE, mode == PollMode::Irq ? STATUS_COMP_AVAILABLE : 0, false);
}

void Env::poll_post(uint32_t address, std::function<void(const ApbResult&)> done) {
  ++poll_inflight_;
  ApbOp op;
  op.address = address;
  op.poll = true;
  op.done = [this, done](const ApbResult& r) {
    --poll_inflight_;
    done(r);
  };
  apb_queue_.push_back(std::move(op));
}

void Env::poll_update() {
  if (!polling_ || in_reset() || poll_inflight_ > 0 || expected_.empty()) return;
  if (!apb_queue_.empty() || apb_state_ != ApbState::Idle) return;
  if (cycle_ - last_poll_cycle_ < kPollInterval) return;
  last_poll_cycle_ = cycle_;

  auto read_completion = [this] {
    poll_post(REG_COMPLETION, [this](const ApbResult& r) {
      last_pop_cycle_ = r.cycle;
      on_completion(r.data, r.error);
    });
  };

  switch (poll_mode_) {
    case PollMode::Level:
      poll_post(REG_LEVEL, [this, read_completion](const ApbResult& r) {
        if (r.error) error("LEVEL read returned pslverr");
        const int count = (r.data >> 8) & 0x1F;
        for (int i = 0; i < count; ++i) read_completion();
      });
      break;
    case PollMode::Status:
      poll_post(REG_STATUS, [this, read_completion](const ApbResult& r) {
        if (r.error) error("STATUS read returned pslverr");
        if (r.data & STATUS_COMP_AVAILABLE) read_completion();
      });
      break;
    case PollMode::Irq:
      // irq may lag the pop by a cycle, so wait before trusting it again
      if (sampled_irq_ && cycle_ - last_pop_cycle_ >= 3) read_completion();
      break;
  }
}

void Env::pop_completion() {
  const ApbResult result = apb_read(REG_COMPLETION);
  on_completion(result.data, result.error);
}

void Env::on_completion(uint32_t word, bool read_error) {
  if (read_error) {
    error("COMPLETION read returned pslverr although a completion was signalled");
    return;
  }
  const Completion seen = Completion::decode(word);
  completions_.push_back(seen);
  if (seen.status >= 0 && seen.status < 4) ++stat_jobs[seen.status];
  stat_halves += seen.halves;
  if (seen.status == JOB_OK && seen.crc_pass) ++stat_crc_pass;

  if (expected_.empty()) {
    error("unexpected completion " + seen.str());
    return;
  }
  JobPtr job = expected_.front();
  expected_.pop_front();
  job->completed = true;
  job->completion = seen;
  job->completion_cycle = cycle_;

  const std::string who = "job " + std::to_string(job->id) + " (tag " +
                          std::to_string(job->desc.tag) + ", K " + std::to_string(job->desc.k) +
                          ")";
  if (seen.tag != (job->desc.tag & 0xFF) || seen.status != job->expect_status) {
    error(who + ": completion " + seen.str() + ", expected tag " + std::to_string(job->desc.tag) +
          " status " + status_name(job->expect_status));
    // An OK completion owns the next hard packet even when unexpected, so later jobs keep theirs.
    if (seen.status == JOB_OK && !unmatched_packets_.empty()) unmatched_packets_.pop_front();
    return;
  }

  switch (seen.status) {
    case JOB_OK: {
      if (!job->exact) {
        const int limit = 2 * (job->desc.iter_m1 + 1);
        if (seen.halves < 1 || seen.halves > limit) error(who + ": completion " + seen.str());
        if (unmatched_packets_.empty()) {
          error(who + ": OK completion before its hard-decision packet was received");
        } else {
          const int beats = ceil_div(job->desc.k, 64);
          if (int(unmatched_packets_.front().words.size()) != beats) {
            error(who + ": hard packet of wrong length");
          }
          unmatched_packets_.pop_front();
        }
        break;
      }
      if (!job->have_model) {
        error(who + ": OK completion without a model result");
        return;
      }
      const auto& model = job->model;
      if (seen.halves != model.halves || seen.stop != model.stop_reason ||
          seen.crc_pass != model.crc_pass) {
        error(who + ": completion " + seen.str() + ", model halves=" +
              std::to_string(model.halves) + " crc_pass=" + std::to_string(model.crc_pass) +
              " stop=" + std::to_string(model.stop_reason));
      }
      if (monitor_enabled_ && job->decode_started && job->halves_done != seen.halves) {
        error(who + ": completion reports " + std::to_string(seen.halves) +
              " halves, monitor saw " + std::to_string(job->halves_done) + " complete halves");
      }
      if (monitor_enabled_ && !job->decode_started) {
        error(who + ": OK completion but the monitor saw no decode");
      }
      if (unmatched_packets_.empty()) {
        error(who + ": OK completion before its hard-decision packet was received");
        return;
      }
      const HardPacket packet = unmatched_packets_.front();
      unmatched_packets_.pop_front();
      check_job_output(*job, packet);
      if (!job->output_bits.empty()) {
        const bool serial_pass = htd_model::crc_ok(job->output_bits, job->desc.crc_poly);
        if (serial_pass != seen.crc_pass) {
          error(who + ": crc_pass " + std::to_string(seen.crc_pass) +
                " but the serial CRC of the output bits gives " + std::to_string(serial_pass));
        }
      }
      break;
    }
    case JOB_ABORTED:
      if (seen.crc_pass || seen.stop != 0 || seen.halves != job->halves_done) {
        error(who + ": aborted completion " + seen.str() + ", expected halves=" +
              std::to_string(job->halves_done) + " (monitor) crc_pass=0 stop=0");
      }
      break;
    default:
      if (seen.crc_pass || seen.stop != 0 || seen.halves != 0) {
        error(who + ": completion " + seen.str() + ", expected halves=0 crc_pass=0 stop=0");
      }
      if (job->decode_started) error(who + ": " + status_name(seen.status) + " job was decoded");
      break;
  }
}

void Env::check_job_output(JobData& job, const HardPacket& packet) {
  const std::string who = "job " + std::to_string(job.id) + " (tag " +
                          std::to_string(job.desc.tag) + ", K " + std::to_string(job.desc.k) +
                          ")";
  job.output_seen = true;
  job.output_last_cycle = packet.last_cycle;
  if (packet.tag != (job.desc.tag & 0xFF)) {
    error(who + ": hard packet carries tag " + std::to_string(packet.tag));
  }
  const int k = job.desc.k;
  const int beats = ceil_div(k, 64);
  if (int(packet.words.size()) != beats) {
    error(who + ": hard packet has " + std::to_string(packet.words.size()) + " beats, expected " +
          std::to_string(beats));
  }
  if (!packet.words.empty() && (k % 64) != 0 && int(packet.words.size()) == beats) {
    const uint64_t pad = packet.words.back() >> (k % 64);
    if (pad != 0) error(who + ": bits past K in the last output beat are not zero");
  }
  job.output_bits = unpack_hard(packet, k);
  int mismatches = 0;
  int first = -1;
  for (int i = 0; i < k; ++i) {
    if (job.output_bits[i] != job.model.hard[i]) {
      if (first < 0) first = i;
      ++mismatches;
    }
  }
  if (mismatches > 0) {
    error(who + ": " + std::to_string(mismatches) + " hard bits differ from the model, first at " +
          std::to_string(first) + " (seen " + std::to_string(job.output_bits[first]) +
          ", model " + std::to_string(job.model.hard[first]) + ")");
  }
}

// OUTPUT SINK

void Env::on_hard_beat(uint64_t data, int user, bool last) {
  const bool sop = (user >> 8) & 1;
  const int tag = user & 0xFF;
  if (verbose_ && (sop || last)) {
    std::printf("%8llu hard beat tag %d sop %d last %d\n", (unsigned long long)cycle_, tag,
                int(sop), int(last));
  }
  if (sop) {
    if (packet_open_) ++discarded_packets_;
    packet_open_ = true;
    current_packet_ = HardPacket();
    current_packet_.tag = tag;
    current_packet_.first_cycle = cycle_;
  } else if (!packet_open_) {
    error("hard output beat without sop outside a packet");
    return;
  } else if (tag != current_packet_.tag) {
    error("hard output tag changed inside a packet");
  }
  current_packet_.words.push_back(data);
  if (current_packet_.words.size() > 96) error("hard output packet longer than 96 beats");
  if (last) {
    current_packet_.last_cycle = cycle_;
    hard_packets_.push_back(current_packet_);
    unmatched_packets_.push_back(current_packet_);
    packet_open_ = false;
  }
}

// JOBS

JobPtr Env::make_job(const Descriptor& desc, const JobOptions& options) {
  auto job = std::make_shared<JobData>();
  job->id = next_job_id_++;
  job->desc = desc;
  job->legal = descriptor_legal(desc);
  const int k = desc.k;
  htd_model::Rng model_rng(rng_());

  if (options.zero_data || options.channel == ChannelKind::Zero) {
    job->bits.assign(k, 0);
  } else if (options.crc_data && k > 24) {
    job->bits = htd_model::random_block_with_crc(k, desc.crc_poly, model_rng);
  } else {
    job->bits.resize(k);
    for (auto& bit : job->bits) bit = uint8_t(model_rng.bit());
  }

  htd_model::ChannelBlock block;
  if (options.channel == ChannelKind::Zero) {
    block.sys.assign(k, 0);
    block.par1.assign(k, 0);
    block.par2.assign(k, 0);
  } else {
    const htd_model::TurboCodeword word = htd_model::turbo_encode(job->bits, desc.f1, desc.f2);
    if (options.channel == ChannelKind::Saturated) {
      block = htd_model::saturated_block(word, kLlrWidth);
    } else {
      const htd_model::FloatChannelBlock noisy =
          htd_model::bpsk_awgn(word, options.ebn0_db, model_rng);
      block = htd_model::quantize(noisy, htd_model::default_llr_scale(kLlrWidth), kLlrWidth);
    }
  }
  job->sys = block.sys;
  job->par1 = block.par1;
  job->par2 = block.par2;
  for (int i = 0; i < 12; ++i) job->tail[i] = block.tail[i];
  if (job->legal) run_model(*job);
  jobs_.push_back(job);
  return job;
}

JobPtr Env::make_job_custom(const Descriptor& desc, const std::vector<uint8_t>& bits,
                            const std::vector<int>& sys, const std::vector<int>& par1,
                            const std::vector<int>& par2, const std::array<int, 12>& tail) {
  auto job = std::make_shared<JobData>();
  job->id = next_job_id_++;
  job->desc = desc;
  job->legal = descriptor_legal(desc);
  job->bits = bits;
  job->sys = sys;
  job->par1 = par1;
  job->par2 = par2;
  job->tail = tail;
  if (job->legal) run_model(*job);
  jobs_.push_back(job);
  return job;
}

JobPtr Env::make_rejected(const Descriptor& desc) {
  auto job = std::make_shared<JobData>();
  job->id = next_job_id_++;
  job->desc = desc;
  job->legal = false;
  job->expect_status = JOB_REJECTED;
  job->may_decode = false;
  const int k = std::max(1, std::min(desc.k, 6144));
  job->sys.assign(k, 0);
  job->par1.assign(k, 0);
  job->par2.assign(k, 0);
  jobs_.push_back(job);
  return job;
}

void Env::run_model(JobData& job) {
  htd_model::ChannelBlock block;
  const int k = job.desc.k;
  block.sys.resize(k);
  block.par1.resize(k);
  block.par2.resize(k);
  for (int i = 0; i < k; ++i) {
    block.sys[i] = saturate_chan(job.sys[i]);
    block.par1[i] = saturate_chan(job.par1[i]);
    block.par2[i] = saturate_chan(job.par2[i]);
  }
  for (int i = 0; i < 12; ++i) block.tail[i] = saturate_chan(job.tail[i]);
  job.model = htd_model::decode_fixed(model_config(), job.desc.model_job(), block, true);
  job.have_model = true;

  // testbench self-check: a corrupted expectation must make the test fail
  const long corrupt = plusarg_int("corrupt_model", -1);
  if (corrupt >= 0 && !job.model.trace.empty()) {
    const int half = int(corrupt % long(job.model.trace.size()));
    const int position = int((corrupt / 16) % k);
    if (has_plusarg("corrupt_hard")) {
      job.model.hard[position] ^= 1;
    } else {
      job.model.trace[half].ext[position] += 1;
    }
  }
  if (job.model.modulo_violations != 0 || job.model.range_violations != 0) {
    note("model reports " + std::to_string(job.model.modulo_violations) + " modulo and " +
         std::to_string(job.model.range_violations) + " range violations for job " +
         std::to_string(job.id));
  }
}

LlrPacket Env::build_packet(const JobData& job, bool junk_padding) {
  const int k = job.desc.k;
  const int plane_beats = ceil_div(k, kLlrsPerBeat);
  const int low = -(1 << (kLlrWidth - 1));
  const int high = (1 << (kLlrWidth - 1)) - 1;
  LlrPacket packet;
  const std::vector<int>* planes[3] = {&job.sys, &job.par1, &job.par2};
  for (const auto* plane : planes) {
    for (int n = 0; n < plane_beats; ++n) {
      LlrBeat beat;
      beat.tag = job.desc.tag & 0xFF;
      for (int j = 0; j < kLlrsPerBeat; ++j) {
        const int element = n * kLlrsPerBeat + j;
        if (element < k && element < int(plane->size())) {
          beat.llr[j] = (*plane)[element];
        } else {
          beat.llr[j] = junk_padding ? random_int(low, high) : 0;
        }
      }
      packet.push_back(beat);
    }
  }
  LlrBeat tail;
  tail.tag = job.desc.tag & 0xFF;
  for (int j = 0; j < kLlrsPerBeat; ++j) {
    tail.llr[j] = j < 12 ? job.tail[j] : (junk_padding ? random_int(low, high) : 0);
  }
  tail.last = true;
  packet.push_back(tail);
  packet.front().sop = true;
  return packet;
}

void Env::stage(const Descriptor& desc) {
  const uint32_t k_word = uint32_t(desc.k) & 0x1FFF;
  const uint32_t f_word = desc.f_word();
  const uint32_t crc_word = desc.crc_poly & 0xFFFFFF;
  if (!staged_valid_ || staged_k_ != k_word) apb_write_expect(REG_DESC_K, k_word, false);
  if (!staged_valid_ || staged_f_ != f_word) apb_write_expect(REG_DESC_F, f_word, false);
  if (!staged_valid_ || staged_crc_ != crc_word) apb_write_expect(REG_DESC_CRC, crc_word, false);
  staged_k_ = k_word;
  staged_f_ = f_word;
  staged_crc_ = crc_word;
  staged_valid_ = true;
}

void Env::push(const JobPtr& job, bool expect_slot_full) {
  // keep a slot free unless the test fills them on purpose
  if (!expect_slot_full && polling_) wait_slots_below(kSlots);
  const Descriptor& desc = job->desc;
  stage(desc);

  if (!expect_slot_full) expected_.push_back(job);
  const ApbResult result = apb_write(REG_DESC_PUSH, desc.push_word());
  if (result.error != expect_slot_full) {
    error("push of job " + std::to_string(job->id) + " (tag " + std::to_string(desc.tag) +
          "): pslverr " + std::to_string(result.error) + ", expected " +
          std::to_string(expect_slot_full));
    if (result.error) {
      auto it = std::find(expected_.begin(), expected_.end(), job);
      if (it != expected_.end()) expected_.erase(it);
    }
  }
  job->pushed = !result.error;
}

// The write lands three cycles after the post when the APB is idle, so a test can place it in a
// chosen cycle. A staging write posted in between would change the pushed descriptor.
void Env::post_push(const JobPtr& job, std::function<void(const ApbResult&)> done) {
  const Descriptor& desc = job->desc;
  if (!staged_valid_ || staged_k_ != (uint32_t(desc.k) & 0x1FFF) || staged_f_ != desc.f_word() ||
      staged_crc_ != (desc.crc_poly & 0xFFFFFF)) {
    throw TestFailure("push of job " + std::to_string(job->id) + " posted without its staging");
  }
  expected_.push_back(job);
  apb_post(true, REG_DESC_PUSH, desc.push_word(), 0xF, [this, job, done](const ApbResult& r) {
    if (r.error) {
      error("push of job " + std::to_string(job->id) + " (tag " + std::to_string(job->desc.tag) +
            ") returned pslverr");
      auto it = std::find(expected_.begin(), expected_.end(), job);
      if (it != expected_.end()) expected_.erase(it);
    }
    job->pushed = !r.error;
    if (done) done(r);
  });
}

void Env::send_packet(const JobPtr& job) {
  LlrPacket packet = build_packet(*job, true);
  send_beats(packet, job);
}

void Env::send_beats(const LlrPacket& beats, const JobPtr& owner) {
  for (size_t i = 0; i < beats.size(); ++i) {
    PendingBeat pending;
    pending.beat = beats[i];
    if (i + 1 == beats.size()) pending.owner = owner;
    input_queue_.push_back(pending);
  }
}

void Env::abort(int tag) {
  for (auto& job : jobs_) {
    if (job->desc.tag == tag && job->pushed && !job->completed) job->abort_sent = true;
  }
  apb_write_expect(REG_ABORT, uint32_t(tag & 0xFF), false);
}

int Env::outstanding() const { return int(expected_.size()); }

void Env::wait_slots_below(int limit) {
  run_until([&] { return int(expected_.size()) < limit; }, 2000000, "a free job slot");
}

JobPtr Env::find_job(int tag, bool decodable_only) const {
  for (const auto& job : jobs_) {
    if (job->desc.tag != tag || !job->pushed || job->completed) continue;
    if (decodable_only && (!job->may_decode || job->decode_started)) continue;
    return job;
  }
  return nullptr;
}

void Env::drain(uint64_t max_cycles) {
  if (max_cycles == 0) max_cycles = 400000;
  run_until([this] { return expected_.empty() && input_queue_.empty() && !packet_open_; },
            max_cycles, "every expected completion");
}

void Env::finish() {
  drain();
  run(64);
  evaluate_busy_reads(true);
  if (!unmatched_packets_.empty()) {
    error(std::to_string(unmatched_packets_.size()) +
          " hard packets received for no OK completion, first tag " +
          std::to_string(unmatched_packets_.front().tag));
  }
  if (packet_open_) error("hard output packet left unfinished");
  note("completions OK " + std::to_string(stat_jobs[JOB_OK]) + ", rejected " +
       std::to_string(stat_jobs[JOB_REJECTED]) + ", input error " +
       std::to_string(stat_jobs[JOB_INPUT_ERROR]) + ", aborted " +
       std::to_string(stat_jobs[JOB_ABORTED]) + ", write-backs checked " +
       std::to_string(monitor_writes_total_));
  const uint32_t level = apb_read_expect(REG_LEVEL);
  if (level != 0) error("LEVEL is " + hex(level) + " after every completion was read");
  if (monitor_half_open_ && !(monitor_job_ && monitor_job_->abort_sent)) {
    error("a half is still open at the end of the test");
  }
  for (const auto& job : jobs_) {
    if (job->pushed && job->expect_status == JOB_OK && !job->completed && job->may_decode) {
      error("job " + std::to_string(job->id) + " never completed");
    }
  }
}

// MONITOR

void Env::monitor_lane(int lane, int sys_even, int ext_even, int hard_even, int sys_odd,
                       int ext_odd, int hard_odd) {
  if (lane == 0) pending_lanes_.clear();
  pending_lanes_.push_back({sys_even, ext_even, hard_even, sys_odd, ext_odd, hard_odd});
}

void Env::monitor_write(int row_even, int row_odd, int last) {
  WriteEvent event;
  event.row_even = row_even;
  event.row_odd = row_odd;
  event.last = last;
  event.lanes = pending_lanes_;
  pending_lanes_.clear();
  pending_writes_.push_back(std::move(event));
}

void Env::monitor_job_cfg(const std::array<int, 16>& fields) {
  CfgEvent event;
  event.job = true;
  event.fields = fields;
  pending_cfgs_.push_back(event);
}

void Env::monitor_half_cfg(const std::array<int, 6>& fields) {
  half_start_cycles_.push_back(cycle_);
  CfgEvent event;
  event.job = false;
  std::copy(fields.begin(), fields.end(), event.fields.begin());
  pending_cfgs_.push_back(event);
}

void Env::process_monitor_events() {
  // A half's writes end before the next half starts, so writes go first.
  std::vector<WriteEvent> writes;
  writes.swap(pending_writes_);
  std::vector<CfgEvent> cfgs;
  cfgs.swap(pending_cfgs_);
  if (in_reset()) return;
  for (const auto& write : writes) apply_write(write);
  for (const auto& cfg : cfgs) {
    if (cfg.job) {
      apply_job_cfg(cfg);
    } else {
      apply_half_cfg(cfg);
    }
  }
}

void Env::apply_job_cfg(const CfgEvent& event) {
  if (!monitor_enabled_) return;
  const bool start = event.fields[0] != 0;
  if (start) {
    if (verbose_) {
      std::printf("%8llu job start slot %d tag %d k %d\n", (unsigned long long)cycle_,
                  event.fields[1], event.fields[2], event.fields[3]);
    }
    if (monitor_half_open_) close_half(true);
    monitor_job_.reset();
    monitor_job_pending_ = true;
    monitor_half_ = -1;
    job_cfg_ = event.fields;
    job_cfg_cycle_ = cycle_;
    job_cfg_seen_ = true;
    return;
  }
  // a configuration that lags its start pulse by a cycle is accepted
  if (monitor_job_pending_ && cycle_ - job_cfg_cycle_ <= 2) {
    job_cfg_ = event.fields;
    return;
  }
  if (job_cfg_seen_ && monitor_error_budget_ > 0) {
    --monitor_error_budget_;
    error("ctrl_job_cfg changed without ctrl_job_start");
  }
  job_cfg_ = event.fields;
}

void Env::resolve_monitor_job() {
  monitor_job_pending_ = false;
  const int tag = job_cfg_[2];
  JobPtr job = find_job(tag, true);
  if (!job) {
    error("decode started for tag " + std::to_string(tag) + " with no job that may decode");
    monitor_job_.reset();
    return;
  }
  monitor_job_ = job;
  job->decode_started = true;
  const Descriptor& desc = job->desc;
  const int p = htd_model::select_p(desc.k, kNumSiso);
  int log2p = 0;
  while ((1 << log2p) < p) ++log2p;
  const int m = desc.k / p;
  job->log2p_seen = job_cfg_[11];
  std::ostringstream diff;
  auto compare = [&](const char* name, long seen, long expected) {
    if (seen != expected) diff << " " << name << "=" << seen << " (expected " << expected << ")";
  };
  compare("k", job_cfg_[3], desc.k);
  compare("f1", job_cfg_[4], desc.f1);
  compare("f2", job_cfg_[5], desc.f2);
  compare("crc_poly", uint32_t(job_cfg_[6]) & 0xFFFFFF, desc.crc_poly);
  compare("iter_m1", job_cfg_[7], desc.iter_m1);
  compare("stop_crc_en", job_cfg_[8], desc.stop_crc);
  compare("stop_agree_en", job_cfg_[9], desc.stop_agree);
  compare("scale_off", job_cfg_[10], desc.scale_off);
  compare("log2p", job_cfg_[11], log2p);
  compare("seg_len", job_cfg_[12], m);
  compare("last_step", job_cfg_[13], m / 2 - 1);
  if (!diff.str().empty()) {
    error("ctrl_job_cfg of job " + std::to_string(job->id) + ":" + diff.str());
  }
  const size_t halves = job->have_model ? job->model.trace.size() : 0;
  job->ext_seen.assign(halves, std::vector<int>(desc.k, 1000));
}

void Env::apply_half_cfg(const CfgEvent& event) {
  if (!monitor_enabled_) return;
  const bool start = event.fields[0] != 0;
  if (start) {
    if (monitor_half_open_) close_half(true);
    if (monitor_job_pending_) resolve_monitor_job();
    if (verbose_) {
      std::printf("%8llu half start %d\n", (unsigned long long)cycle_, event.fields[1]);
    }
    std::copy(event.fields.begin(), event.fields.begin() + 6, half_cfg_.begin());
    half_cfg_cycle_ = cycle_;
    monitor_half_ = half_cfg_[1];
    monitor_half_open_ = true;
    monitor_half_writes_ = 0;
    if (monitor_job_) {
      monitor_seen_.assign(monitor_job_->desc.k, 0);
      HalfRecord record;
      record.half = monitor_half_;
      record.start_cycle = cycle_;
      monitor_job_->halves.push_back(record);
    }
    return;
  }
  if (monitor_half_open_ && monitor_half_writes_ == 0 && cycle_ - half_cfg_cycle_ <= 2) {
    std::copy(event.fields.begin(), event.fields.begin() + 6, half_cfg_.begin());
    monitor_half_ = half_cfg_[1];
    if (monitor_job_ && !monitor_job_->halves.empty()) {
      monitor_job_->halves.back().half = monitor_half_;
    }
    return;
  }
  if (job_cfg_seen_ && monitor_error_budget_ > 0) {
    --monitor_error_budget_;
    error("ctrl_half_cfg changed without ctrl_half_start");
  }
  std::copy(event.fields.begin(), event.fields.begin() + 6, half_cfg_.begin());
}

void Env::close_half(bool final_check) {
  if (!monitor_half_open_) return;
  monitor_half_open_ = false;
  if (!final_check || !monitor_job_ || !monitor_job_->exact) return;
  const int steps = monitor_job_->desc.k / htd_model::select_p(monitor_job_->desc.k, kNumSiso) / 2;
  if (monitor_half_writes_ < steps && !monitor_job_->abort_sent) {
    error("job " + std::to_string(monitor_job_->id) + " half " + std::to_string(monitor_half_) +
          " ended after " + std::to_string(monitor_half_writes_) + " of " +
          std::to_string(steps) + " write-backs");
  }
}

void Env::apply_write(const WriteEvent& event) {
  if (!monitor_enabled_) return;
  ++monitor_writes_total_;
  if (monitor_job_pending_) resolve_monitor_job();
  if (!monitor_job_) {
    if (monitor_error_budget_ > 0) {
      --monitor_error_budget_;
      error("extrinsic write-back with no decoding job");
    }
    return;
  }
  JobData& job = *monitor_job_;
  if (!job.exact) return;
  if (!monitor_half_open_) {
    if (monitor_error_budget_ > 0) {
      --monitor_error_budget_;
      error("extrinsic write-back outside a half of job " + std::to_string(job.id));
    }
    return;
  }
  const int k = job.desc.k;
  const int p = htd_model::select_p(k, kNumSiso);
  const int m = k / p;
  const int steps = m / 2;
  const int half = monitor_half_;
  const std::string where =
      "job " + std::to_string(job.id) + " half " + std::to_string(half) + " write " +
      std::to_string(monitor_half_writes_);

  if (monitor_half_writes_ == 0) {
    const int expected_half = job.halves_done;
    std::ostringstream diff;
    if (half != expected_half) diff << " half=" << half << " (expected " << expected_half << ")";
    if (half_cfg_[2] != (half & 1)) diff << " interleaved=" << half_cfg_[2];
    if (half_cfg_[3] != (half == 0)) diff << " first_half=" << half_cfg_[3];
    if (half_cfg_[4] != (half < 2)) diff << " first_of_code=" << half_cfg_[4];
    if (!diff.str().empty()) error("ctrl_half_cfg of job " + std::to_string(job.id) + ":" + diff.str());
    if (!job.halves.empty()) job.halves.back().first_write_cycle = cycle_;
  }
  ++monitor_half_writes_;
  if (!job.halves.empty()) {
    job.halves.back().last_write_cycle = cycle_;
    job.halves.back().writes = monitor_half_writes_;
  }

  if (event.row_even >= steps || event.row_odd >= steps) {
    error(where + ": row_even " + std::to_string(event.row_even) + " row_odd " +
          std::to_string(event.row_odd) + " outside the " + std::to_string(steps) +
          " rows of a lane");
    return;
  }
  if (int(event.lanes.size()) != kNumSiso) {
    error(where + ": lane data incomplete");
    return;
  }
  const bool have_trace = job.have_model && half < int(job.model.trace.size());
  if (!have_trace && monitor_half_writes_ == 1) {
    error("job " + std::to_string(job.id) + " runs half " + std::to_string(half) +
          " but the model ran " + std::to_string(job.model.trace.size()) + " halves");
  }
  for (int lane = 0; lane < p; ++lane) {
    const LaneEntry& entry = event.lanes[lane];
    for (int parity = 0; parity < 2; ++parity) {
      const int position = lane * m + 2 * (parity ? event.row_odd : event.row_even) + parity;
      const int sys = sign_extend(parity ? entry.sys_odd : entry.sys_even, kLlrWidth);
      const int ext = sign_extend(parity ? entry.ext_odd : entry.ext_even, 8);
      const int hard = parity ? entry.hard_odd : entry.hard_even;
      if (monitor_seen_.size() == size_t(k)) {
        if (monitor_seen_[position]) {
          error(where + ": position " + std::to_string(position) + " written twice in the half");
        }
        monitor_seen_[position] = 1;
      }
      if (!have_trace) continue;
      if (half < int(job.ext_seen.size())) job.ext_seen[half][position] = ext;
      const auto& trace = job.model.trace[half];
      if (ext != trace.ext[position] || hard != trace.hard[position] ||
          sys != trace.sys[position]) {
        ++job.ext_mismatches;
        if (job.ext_mismatches <= 5) {
          error(where + ": position " + std::to_string(position) + " (lane " +
                std::to_string(lane) + ") ext/hard/sys " + std::to_string(ext) + "/" +
                std::to_string(hard) + "/" + std::to_string(sys) + ", model " +
                std::to_string(trace.ext[position]) + "/" + std::to_string(trace.hard[position]) +
                "/" + std::to_string(trace.sys[position]));
        } else if (job.ext_mismatches == 6) {
          error("job " + std::to_string(job.id) + ": further extrinsic mismatches not printed");
        }
      }
    }
  }

  if (event.last) {
    if (monitor_half_writes_ != steps) {
      error(where + ": last write-back after " + std::to_string(monitor_half_writes_) + " of " +
            std::to_string(steps) + " steps");
    }
    if (monitor_seen_.size() == size_t(k)) {
      const long covered = std::count(monitor_seen_.begin(), monitor_seen_.end(), 1);
      if (covered != k) {
        error(where + ": half wrote " + std::to_string(covered) + " of " + std::to_string(k) +
              " positions");
      }
    }
    if (!job.halves.empty()) job.halves.back().complete = true;
    ++job.halves_done;
    monitor_half_open_ = false;
  } else if (monitor_half_writes_ >= steps) {
    error(where + ": write-back past the last step without last");
  }
}

// SISO BUSY

// The forward recursion takes one step per cycle as the inputs arrive, and the backward recursion
// of a window starts once the window is complete, so the busy cycles of a half form one run that
// starts at or after its first SISO input and ends at or before its last SISO output. The run is at
// least as long as the steps of the half plus the steps of its last window, whose backward pass
// follows the last forward step. How much longer depends on the SISO pipeline, which the
// specification leaves open, so the testbench bounds the count rather than predicting it.
void Env::monitor_siso_step(bool issue, bool input, bool input_last, bool output,
                            bool output_last, bool output_win_end, bool flush) {
  if (in_reset()) return;
  if (flush) {
    if (siso_run_open_) {
      siso_runs_.back().last = cycle_;
      siso_runs_.back().least = 0;
      siso_runs_.back().closed = true;
      siso_run_open_ = false;
    }
    siso_issues_pending_ = 0;
    return;
  }
  if (issue) ++siso_issues_pending_;
  if (input) {
    if (siso_issues_pending_ == 0) {
      error("SISO input step without an issued step");
    } else {
      --siso_issues_pending_;
    }
    if (!siso_run_open_) {
      SisoRun run;
      run.first = cycle_;
      siso_runs_.push_back(run);
      siso_run_open_ = true;
      siso_run_inputs_ = 0;
      siso_run_outputs_ = 0;
      siso_window_outputs_ = 0;
      siso_run_inputs_done_ = false;
    }
    ++siso_run_inputs_;
    if (input_last) siso_run_inputs_done_ = true;
  }
  if (output) {
    if (!siso_run_open_) {
      error("SISO output step outside a half");
      return;
    }
    ++siso_run_outputs_;
    ++siso_window_outputs_;
    if (output_last) {
      SisoRun& run = siso_runs_.back();
      if (!siso_run_inputs_done_ || siso_run_outputs_ != siso_run_inputs_) {
        error("SISO half ended after " + std::to_string(siso_run_outputs_) + " outputs for " +
              std::to_string(siso_run_inputs_) + " input steps" +
              (siso_run_inputs_done_ ? "" : " and no last input"));
      }
      run.last = cycle_;
      run.least = siso_run_inputs_ + siso_window_outputs_;
      run.closed = true;
      siso_run_open_ = false;
      if (siso_issues_pending_ != 0) error("steps issued during the last output of a half");
    } else if (output_win_end) {
      siso_window_outputs_ = 0;
    }
  }
}

void Env::observe_statistics(const ApbOp& op, const ApbResult& result) {
  if (result.error) return;
  if (op.write && op.address == REG_STAT_CLEAR && (op.strobe & 0xF) == 0xF && (op.data & 1)) {
    busy_window_start_ = result.cycle;
  }
  if (!op.write && op.address == REG_STAT_SISO_BUSY) {
    BusyRead read;
    read.start = busy_window_start_;
    read.end = result.cycle - 2;
    // Testbench self-check. Only reads that counted busy cycles are corrupted, so that the bounds
    // must reject a wrong count taken over real decoding rather than over an idle window.
    read.counter = result.data;
    if (result.data != 0) read.counter += uint32_t(plusarg_int("corrupt_busy", 0));
    busy_reads_.push_back(read);
  }
  // runs that no window can reach any more
  uint64_t oldest = busy_window_start_;
  for (const auto& read : busy_reads_) oldest = std::min(oldest, read.start);
  size_t stale = 0;
  while (stale + 1 < siso_runs_.size() && siso_runs_[stale].closed &&
         siso_runs_[stale].last + kStatEdge < oldest) {
    ++stale;
  }
  if (stale > 0) siso_runs_.erase(siso_runs_.begin(), siso_runs_.begin() + stale);
}

BusyFigure Env::busy_bounds(uint64_t start, uint64_t end) const {
  BusyFigure figure;
  figure.window_start = start;
  figure.window_end = end;
  const uint64_t outer_low = start > kStatEdge ? start - kStatEdge : 0;
  const uint64_t outer_high = end + kStatEdge;
  const uint64_t inner_low = start + kStatEdge;
  const uint64_t inner_high = end > kStatEdge ? end - kStatEdge : 0;
  for (const auto& run : siso_runs_) {
    const uint64_t last = run.closed ? run.last : std::max(run.first, outer_high);
    figure.upper += overlap(run.first, last, outer_low, outer_high);
    if (!run.closed) continue;
    const uint64_t length = run.last - run.first + 1;
    const uint64_t slack = length > run.least ? length - run.least : 0;
    const uint64_t inside = overlap(run.first, run.last, inner_low, inner_high);
    if (inside > slack) figure.lower += inside - slack;
    if (run.least > 0 && run.first >= inner_low && run.last <= inner_high) ++figure.whole_halves;
  }
  return figure;
}

void Env::evaluate_busy_reads(bool force) {
  size_t done = 0;
  for (const auto& read : busy_reads_) {
    const bool settled =
        cycle_ > read.end + kStatEdge + 1 &&
        (!siso_run_open_ || siso_runs_.back().first > read.end + kStatEdge);
    if (!settled && !force) break;
    BusyFigure figure = busy_bounds(read.start, read.end);
    figure.valid = true;
    figure.counter = read.counter;
    busy_figure_ = figure;
    ++done;
    const std::string bounds = std::to_string(figure.lower) + " to " +
                               std::to_string(figure.upper) + " over cycles " +
                               std::to_string(read.start) + " to " + std::to_string(read.end);
    if (read.counter < figure.lower || read.counter > figure.upper) {
      error("STAT_SISO_BUSY reads " + std::to_string(read.counter) +
            ", the testbench counts " + bounds);
    } else {
      note("STAT_SISO_BUSY " + std::to_string(read.counter) + " within the testbench count " +
           bounds + " (" + std::to_string(figure.whole_halves) + " whole halves)");
    }
  }
  busy_reads_.erase(busy_reads_.begin(), busy_reads_.begin() + done);
}

const BusyFigure& Env::last_busy_figure() {
  evaluate_busy_reads(true);
  return busy_figure_;
}

}  // namespace tb

// DPI ENTRY POINTS

void htd_tb_ext_lane(int lane, int sys_even, int ext_even, int hard_even, int sys_odd,
                     int ext_odd, int hard_odd) {
  if (tb::active_env) {
    tb::active_env->monitor_lane(lane, sys_even, ext_even, hard_even, sys_odd, ext_odd, hard_odd);
  }
}

void htd_tb_ext_write(int row_even, int row_odd, int last) {
  if (tb::active_env) tb::active_env->monitor_write(row_even, row_odd, last);
}

void htd_tb_job_cfg(int start, int slot, int tag, int k, int f1, int f2, int crc_poly,
                    int iter_m1, int stop_crc_en, int stop_agree_en, int scale_off, int log2p,
                    int seg_len, int last_step, int side,
                    int hd_buf) {
  if (tb::active_env) {
    tb::active_env->monitor_job_cfg({start, slot, tag, k, f1, f2, crc_poly, iter_m1, stop_crc_en,
                                     stop_agree_en, scale_off, log2p, seg_len, last_step, side,
                                     hd_buf});
  }
}

void htd_tb_half_cfg(int start, int half, int interleaved, int first_half, int first_of_code,
                     int nii_sel) {
  if (tb::active_env) {
    tb::active_env->monitor_half_cfg({start, half, interleaved, first_half, first_of_code, nii_sel});
  }
}

void htd_tb_siso_step(int issue_valid, int input_valid, int input_last, int output_valid,
                      int output_last, int output_win_end, int flush) {
  if (tb::active_env) {
    tb::active_env->monitor_siso_step(issue_valid != 0, input_valid != 0, input_last != 0,
                                      output_valid != 0, output_last != 0, output_win_end != 0,
                                      flush != 0);
  }
}
