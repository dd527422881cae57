#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "htd_model.h"

#ifndef HTD_NUM_SISO
#define HTD_NUM_SISO 16
#endif
#ifndef HTD_WINDOW_LEN
#define HTD_WINDOW_LEN 32
#endif
#ifndef HTD_LLR_WIDTH
#define HTD_LLR_WIDTH 6
#endif

class Vhtd_turbo_decoder;
class VerilatedContext;

namespace tb {

// BUILD PARAMETERS
constexpr int kNumSiso = HTD_NUM_SISO;
constexpr int kWindowLen = HTD_WINDOW_LEN;
constexpr int kLlrWidth = HTD_LLR_WIDTH;
constexpr int kChanMax = (1 << (kLlrWidth - 1)) - 1;
constexpr int kLlrsPerBeat = 32;
constexpr int kSlots = 16;
constexpr int kCompletionDepth = 16;

// REGISTER MAP
enum Register : uint32_t {
  REG_ID = 0x000,
  REG_CONFIG = 0x004,
  REG_STATUS = 0x008,
  REG_IRQ_ENABLE = 0x00C,
  REG_DESC_K = 0x010,
  REG_DESC_F = 0x014,
  REG_DESC_CRC = 0x018,
  REG_DESC_PUSH = 0x01C,
  REG_LEVEL = 0x020,
  REG_COMPLETION = 0x024,
  REG_ABORT = 0x028,
  REG_STAT_JOBS_OK = 0x040,
  REG_STAT_JOBS_REJECTED = 0x044,
  REG_STAT_JOBS_ABORTED = 0x048,
  REG_STAT_JOBS_INPUT_ERROR = 0x04C,
  REG_STAT_CRC_PASS = 0x050,
  REG_STAT_HALVES = 0x054,
  REG_STAT_SISO_BUSY = 0x058,
  REG_STAT_CYCLES = 0x05C,
  REG_STAT_CLEAR = 0x060,
};

constexpr uint32_t kIdValue = 0x48544443;

enum StatusBit : uint32_t {
  STATUS_SLOT_FULL = 1u << 0,
  STATUS_COMP_EMPTY = 1u << 1,
  STATUS_UNKNOWN_PACKET = 1u << 2,
  STATUS_ABORT_NO_MATCH = 1u << 3,
  STATUS_COMP_AVAILABLE = 1u << 8,
};

enum JobStatus { JOB_OK = 0, JOB_REJECTED = 1, JOB_INPUT_ERROR = 2, JOB_ABORTED = 3 };

const char* status_name(int status);

// DESCRIPTOR
struct Descriptor {
  int tag = 0;
  int k = 40;
  int f1 = 3;
  int f2 = 10;
  uint32_t crc_poly = htd_model::CRC24A_POLY;
  int iter_m1 = 5;
  bool stop_crc = false;
  bool stop_agree = false;
  bool scale_off = false;

  uint32_t push_word() const;
  uint32_t f_word() const { return uint32_t(f1 & 0x1FFF) | (uint32_t(f2 & 0x1FFF) << 16); }
  htd_model::Job model_job() const;
};

bool descriptor_legal(const Descriptor& desc);

struct Completion {
  int tag = 0;
  int status = 0;
  int halves = 0;
  bool crc_pass = false;
  int stop = 0;
  static Completion decode(uint32_t word);
  std::string str() const;
};

// STREAM BEATS
struct LlrBeat {
  std::array<int, kLlrsPerBeat> llr{};  // raw LLR_WIDTH-bit codes, sign-extended
  bool sop = false;
  int tag = 0;
  bool last = false;
};
using LlrPacket = std::vector<LlrBeat>;

struct HardPacket {
  int tag = 0;
  std::vector<uint64_t> words;
  uint64_t first_cycle = 0;
  uint64_t last_cycle = 0;
};

// JOB
enum class ChannelKind { Awgn, Saturated, Zero, Custom };

struct HalfRecord {
  int half = 0;
  uint64_t start_cycle = 0;
  uint64_t first_write_cycle = 0;
  uint64_t last_write_cycle = 0;
  int writes = 0;
  bool complete = false;
};

struct JobData {
  int id = 0;  // submission index
  Descriptor desc;
  bool legal = true;
  std::vector<uint8_t> bits;
  std::vector<int> sys, par1, par2;  // raw codes as sent, K each
  std::array<int, 12> tail{};
  htd_model::DecodeResult model;  // of the loader-saturated LLRs
  bool have_model = false;

  // expectation, changed by tests for aborts and framing errors
  int expect_status = JOB_OK;
  bool may_decode = true;   // monitor may see it decode
  bool abort_sent = false;  // tolerates an incomplete half
  bool exact = true;        // false when the polynomial is not a permutation

  // monitor view
  bool decode_started = false;
  int halves_done = 0;
  int log2p_seen = -1;
  std::vector<HalfRecord> halves;
  std::vector<std::vector<int>> ext_seen;  // [half][position], RTL extrinsics
  long ext_mismatches = 0;

  // scoreboard view
  bool pushed = false;
  bool completed = false;
  Completion completion;
  uint64_t completion_cycle = 0;
  bool output_seen = false;
  uint64_t output_last_cycle = 0;
  std::vector<uint8_t> output_bits;
  uint64_t packet_accepted_cycle = 0;  // tail beat accepted
  bool packet_done = false;
};
using JobPtr = std::shared_ptr<JobData>;

struct JobOptions {
  ChannelKind channel = ChannelKind::Awgn;
  double ebn0_db = 1.0;
  bool crc_data = true;   // random data ending in a valid CRC
  bool zero_data = false; // all-zero data
  int junk_padding = 1;   // random values in ignored LLR fields
};

// SISO BUSY
struct SisoRun {
  uint64_t first = 0;  // first SISO input of a half
  uint64_t last = 0;   // last SISO output, or the flush
  uint64_t least = 0;  // steps of the half plus those of its last window
  bool closed = false;
};

struct BusyFigure {
  bool valid = false;
  uint64_t window_start = 0;  // cycles the counter covered, nominal
  uint64_t window_end = 0;
  uint64_t lower = 0;  // testbench bounds on the busy cycles in the window
  uint64_t upper = 0;
  int whole_halves = 0;
  uint32_t counter = 0;  // STAT_SISO_BUSY as read
  uint64_t cycles() const { return window_end + 1 - window_start; }
};

class TestFailure : public std::runtime_error {
 public:
  using std::runtime_error::runtime_error;
};

// ENVIRONMENT
class Env {
 public:
  Env(int argc, char** argv);
  ~Env();

  // run control
  void step();
  void run(int cycles);
  void run_until(const std::function<bool()>& done, uint64_t max_cycles, const char* what);
  void set_watchdog(uint64_t cycles);  // from now
  uint64_t cycle() const { return cycle_; }
  void reset(int low_cycles = 4);
  void assert_reset();    // rst_n low now, no waiting
  void release_reset();   // rst_n high now, no waiting
  bool in_reset() const { return reset_low_ || reset_release_edges_ < 2; }

  // checks
  void error(const std::string& message);
  void check(bool condition, const std::string& message);
  int errors() const { return error_count_; }
  const std::string& first_error() const { return first_error_; }
  void note(const std::string& message);  // printed with the result

  // randomness
  std::mt19937_64& rng() { return rng_; }
  uint64_t seed() const { return seed_; }
  int random_int(int low, int high);  // inclusive
  bool chance(double probability);

  // plusargs
  bool has_plusarg(const std::string& name) const;
  long plusarg_int(const std::string& name, long fallback) const;
  std::string plusarg_str(const std::string& name, const std::string& fallback) const;

  // APB master
  struct ApbResult {
    uint32_t data = 0;
    bool error = false;
    uint64_t cycle = 0;
  };
  ApbResult apb_read(uint32_t address);
  ApbResult apb_write(uint32_t address, uint32_t data, uint32_t strobe = 0xF);
  void apb_write_expect(uint32_t address, uint32_t data, bool error_expected, uint32_t strobe = 0xF);
  uint32_t apb_read_expect(uint32_t address, bool error_expected = false);
  void apb_post(bool write, uint32_t address, uint32_t data, uint32_t strobe,
                std::function<void(const ApbResult&)> done);
  bool apb_idle() const { return apb_queue_.empty() && apb_state_ == ApbState::Idle; }
  void set_apb_idle_gaps(int max_gap) { apb_max_gap_ = max_gap; }

  // jobs
  JobPtr make_job(const Descriptor& desc, const JobOptions& options);
  JobPtr make_job_custom(const Descriptor& desc, const std::vector<uint8_t>& bits,
                         const std::vector<int>& sys, const std::vector<int>& par1,
                         const std::vector<int>& par2, const std::array<int, 12>& tail);
  JobPtr make_rejected(const Descriptor& desc);
  void run_model(JobData& job);
  LlrPacket build_packet(const JobData& job, bool junk_padding);
  void push(const JobPtr& job, bool expect_slot_full = false);  // descriptor only
  void stage(const Descriptor& desc);  // DESC_K, DESC_F and DESC_CRC as the push needs them
  void post_push(const JobPtr& job,
                 std::function<void(const ApbResult&)> done = nullptr);  // staged already
  void send_packet(const JobPtr& job);                          // queue its packet
  void send_beats(const LlrPacket& beats, const JobPtr& owner = nullptr);
  void submit(const JobPtr& job) {
    push(job);
    send_packet(job);
  }
  void abort(int tag);
  int outstanding() const;  // pushed, completion not yet read
  void wait_slots_below(int limit);
  void drain(uint64_t max_cycles = 0);  // every expectation met, streams idle
  void finish();                        // drain and final checks
  const std::vector<JobPtr>& jobs() const { return jobs_; }
  JobPtr find_job(int tag, bool decodable_only) const;

  // stream agents
  void set_input_gaps(double probability) { input_gap_probability_ = probability; }
  void set_output_ready(double probability) { output_ready_probability_ = probability; }
  void set_output_hold(std::function<bool()> hold) { output_hold_ = std::move(hold); }
  int open_packet_beats() const { return packet_open_ ? int(current_packet_.words.size()) : 0; }
  bool input_idle() const { return input_queue_.empty(); }
  void clear_input() {
    input_queue_.clear();
    input_presenting_ = false;
  }
  size_t input_pending() const { return input_queue_.size(); }
  uint64_t beats_accepted() const { return beats_accepted_; }
  const std::vector<HardPacket>& hard_packets() const { return hard_packets_; }
  int discarded_packets() const { return discarded_packets_; }

  // completions
  enum class PollMode { Level, Status, Irq };
  void set_polling(bool enabled) { polling_ = enabled; }
  void set_poll_mode(PollMode mode);
  const std::vector<Completion>& completions() const { return completions_; }
  bool irq() const { return sampled_irq_; }
  void pop_completion();  // one COMPLETION read into the scoreboard

  // per-cycle hook for tests
  void set_hook(std::function<void()> hook) { hook_ = std::move(hook); }

  // monitor hooks
  void monitor_lane(int lane, int sys_even, int ext_even, int hard_even, int sys_odd, int ext_odd,
                    int hard_odd);
  void monitor_write(int row_even, int row_odd, int last);
  void monitor_job_cfg(const std::array<int, 16>& fields);
  void monitor_half_cfg(const std::array<int, 6>& fields);
  void monitor_siso_step(bool issue, bool input, bool input_last, bool output, bool output_last,
                         bool output_win_end, bool flush);
  bool monitor_enabled() const { return monitor_enabled_; }
  void set_monitor(bool enabled) { monitor_enabled_ = enabled; }
  JobPtr decoding_job() const { return monitor_job_; }
  int decoding_half() const { return monitor_half_; }
  const std::vector<uint64_t>& half_start_cycles() const { return half_start_cycles_; }
  int decoding_half_writes() const { return monitor_half_writes_; }
  uint64_t monitor_writes() const { return monitor_writes_total_; }
  const BusyFigure& last_busy_figure();  // of the latest STAT_SISO_BUSY read
  const std::vector<SisoRun>& siso_runs() const { return siso_runs_; }  // one per half since reset

  // statistics
  uint32_t stat_jobs[4] = {0, 0, 0, 0};
  uint32_t stat_crc_pass = 0;
  uint32_t stat_halves = 0;

  htd_model::Config model_config() const;

  Vhtd_turbo_decoder* dut() { return dut_; }

 private:
  enum class ApbState { Idle, Setup, Access };
  struct ApbOp {
    bool write = false;
    uint32_t address = 0;
    uint32_t data = 0;
    uint32_t strobe = 0xF;
    bool poll = false;  // completion reader, dropped at reset
    std::function<void(const ApbResult&)> done;
  };
  struct PendingBeat {
    LlrBeat beat;
    JobPtr owner;  // set on the tail beat of a job's packet
  };
  struct CfgEvent {
    bool job = false;
    std::array<int, 16> fields{};
  };
  struct LaneEntry {
    int sys_even, ext_even, hard_even, sys_odd, ext_odd, hard_odd;
  };
  struct WriteEvent {
    int row_even, row_odd, last;
    std::vector<LaneEntry> lanes;
  };

  void drive_inputs();
  void sample_outputs();
  void update_agents();
  void apb_update();
  void poll_update();
  void poll_post(uint32_t address, std::function<void(const ApbResult&)> done);
  void on_completion(uint32_t word, bool error);
  void on_hard_beat(uint64_t data, int user, bool last);
  void process_monitor_events();
  void apply_job_cfg(const CfgEvent& event);
  void apply_half_cfg(const CfgEvent& event);
  void apply_write(const WriteEvent& event);
  void close_half(bool final_check);
  void resolve_monitor_job();
  void check_job_output(JobData& job, const HardPacket& packet);
  void clear_after_reset();
  void observe_statistics(const ApbOp& op, const ApbResult& result);
  void evaluate_busy_reads(bool force);
  BusyFigure busy_bounds(uint64_t start, uint64_t end) const;

  VerilatedContext* context_ = nullptr;
  Vhtd_turbo_decoder* dut_ = nullptr;
  std::vector<std::string> args_;
  uint64_t seed_ = 1;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint64_t watchdog_ = 0;
  int error_count_ = 0;
  int max_errors_printed_ = 25;
  std::string first_error_;
  std::function<void()> hook_;
  bool in_hook_ = false;

  // reset
  bool reset_low_ = true;
  int reset_release_edges_ = 0;

  // APB
  std::deque<ApbOp> apb_queue_;
  ApbState apb_state_ = ApbState::Idle;
  ApbOp apb_current_;
  int apb_gap_ = 0;
  int apb_max_gap_ = 0;
  bool sampled_pready_ = false;
  uint32_t sampled_prdata_ = 0;
  bool sampled_pslverr_ = false;

  // staging registers as last written
  uint32_t staged_k_ = 0, staged_f_ = 0, staged_crc_ = 0;
  bool staged_valid_ = false;

  // input stream
  std::deque<PendingBeat> input_queue_;
  double input_gap_probability_ = 0.0;
  bool input_presenting_ = false;
  bool sampled_llr_ready_ = false;
  uint64_t beats_accepted_ = 0;

  // output stream
  double output_ready_probability_ = 1.0;
  bool output_ready_ = true;
  std::function<bool()> output_hold_;  // true holds hard_tready low in the coming cycle
  bool sampled_hard_valid_ = false;
  uint64_t sampled_hard_data_ = 0;
  int sampled_hard_user_ = 0;
  bool sampled_hard_last_ = false;
  bool held_hard_valid_ = false;  // offered and not taken
  uint64_t held_hard_data_ = 0;
  int held_hard_user_ = 0;
  bool held_hard_last_ = false;
  bool packet_open_ = false;
  HardPacket current_packet_;
  std::vector<HardPacket> hard_packets_;
  std::deque<HardPacket> unmatched_packets_;
  int discarded_packets_ = 0;
  bool sampled_irq_ = false;
  bool sampled_in_reset_ = true;

  // jobs and completions
  std::vector<JobPtr> jobs_;
  std::deque<JobPtr> expected_;  // pushed, completion not yet read
  std::vector<Completion> completions_;
  bool polling_ = true;
  PollMode poll_mode_ = PollMode::Level;
  uint64_t last_poll_cycle_ = 0;
  uint64_t last_pop_cycle_ = 0;
  int poll_inflight_ = 0;
  int next_job_id_ = 0;

  // monitor
  bool monitor_enabled_ = true;
  std::vector<LaneEntry> pending_lanes_;
  std::vector<WriteEvent> pending_writes_;
  std::vector<CfgEvent> pending_cfgs_;
  std::array<int, 16> job_cfg_{};
  std::array<int, 6> half_cfg_{};
  uint64_t job_cfg_cycle_ = 0;
  uint64_t half_cfg_cycle_ = 0;
  bool job_cfg_seen_ = false;
  JobPtr monitor_job_;
  bool monitor_job_pending_ = false;  // start seen, job not yet resolved
  int monitor_half_ = -1;
  std::vector<uint64_t> half_start_cycles_;
  bool monitor_half_open_ = false;
  int monitor_half_writes_ = 0;
  std::vector<uint8_t> monitor_seen_;
  uint64_t monitor_writes_total_ = 0;
  int monitor_error_budget_ = 20;

  // SISO busy
  struct BusyRead {
    uint64_t start = 0;
    uint64_t end = 0;
    uint32_t counter = 0;
  };
  std::vector<SisoRun> siso_runs_;
  bool siso_run_open_ = false;
  uint64_t siso_run_inputs_ = 0;
  uint64_t siso_issues_pending_ = 0;
  uint64_t siso_run_outputs_ = 0;
  uint64_t siso_window_outputs_ = 0;
  bool siso_run_inputs_done_ = false;
  uint64_t busy_window_start_ = 0;
  std::vector<BusyRead> busy_reads_;
  BusyFigure busy_figure_;

  // debug
  bool verbose_ = false;
  bool last_llr_ready_ = false;
  void* trace_ = nullptr;
};

// SMALL HELPERS
std::vector<uint8_t> unpack_hard(const HardPacket& packet, int k);
int ceil_div(int a, int b);
int saturate_chan(int code);  // loader view of a raw code
std::string hex(uint32_t value);

}  // namespace tb
