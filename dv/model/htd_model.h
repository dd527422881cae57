// Transaction-level reference model of the turbo decoder.
#pragma once

#include <cstdint>
#include <stdexcept>
#include <string>
#include <vector>

namespace htd_model {

// BUILD CONFIGURATION AND DERIVED NUMERICS

// Departures from the RTL numerics, used by the coding-performance runs.
// The defaults give the RTL decoder.
enum ExtRounding {
  ROUND_HALF_UP = 0,    // (3*Le + 2) >>> 2
  ROUND_HALF_AWAY = 1,  // sign(Le) * ((3*|Le| + 2) >> 2)
  ROUND_FLOOR = 2,      // (3*Le) >>> 2
  ROUND_TO_ZERO = 3     // sign(Le) * ((3*|Le|) >> 2)
};

// Boundary values of halves 0 and 1 without acquisition
enum FirstBoundary {
  FIRST_ZERO = 0,     // all zero
  FIRST_EXACT = 1,    // from recursions over the whole block
  FIRST_ACQUIRE = 2   // from recursions over acquisition_len steps beyond the boundary, started at zero
};

constexpr int UNBOUNDED = 1 << 20;  // saturation limit that is never reached

struct NumericsOptions {
  bool saturate_apri = true;          // A = sat(sys + La), else A = sys + La
  bool extrinsic_from_sum = false;    // Le = Lambda - (sys + La), never the saturated A
  int ext_max = 127;                  // extrinsic saturation, UNBOUNDED for none
  int ext_fraction_bits = 0;          // extra LSBs kept on La, Le and the metrics
  int ext_rounding = ROUND_HALF_UP;   // rounding of the 0.75 scaling
  bool finite_impossible = true;      // IMPOSSIBLE start metrics, else far beyond any path
  bool tail_impossible = true;        // tail start at IMPOSSIBLE, else far beyond any path
  bool acquisition = true;            // backward acquisition before every window, else stored window starts
  int acquisition_len = 8;            // ACQ_LEN in trellis steps, even, 2 to window_len - 2
  int first_boundary = FIRST_ZERO;    // other values need acquisition off
  bool first_lane_start = true;       // false keeps the zero forward start of lanes p > 0 in halves 0 and 1
};

struct Config {
  int num_siso = 16;    // S: 1, 2, 4, 8 or 16
  int window_len = 32;  // W in trellis steps, any even value (build uses 16, 32, 64)
  int llr_width = 6;    // 5 to 8
  NumericsOptions options;
};

struct Numerics {
  int llr_width;
  int chan_max;       // 2^(LLR_WIDTH-1) - 1
  int apri_sum_max;   // 2^LLR_WIDTH - 1
  int ext_max;        // 127
  int delta;          // apri_sum_max + chan_max
  int metric_width;   // LLR_WIDTH + 4
  int lambda_width;   // LLR_WIDTH + 6
  int impossible;     // 2^(METRIC_WIDTH-1) - 1 - 4*DELTA
};

Numerics numerics(const Config& config);

// Throws std::invalid_argument for a configuration the model cannot run.
void check_config(const Config& config);

// True for the build parameter ranges of the RTL.
bool is_build_config(const Config& config);

// Stored metric value of the RTL (metrics are kept modulo 2^METRIC_WIDTH).
uint32_t wrap_metric(int64_t metric, const Config& config);

// Largest candidate spread per compare kind, and the compares above their bounds
struct BoundReport {
  int64_t forward = 0;   // forward radix-4 compares, bound 5*DELTA
  int64_t start = 0;     // lane-0 forward steps 0 and 1 and the tail unit, bound IMPOSSIBLE + 4*DELTA
  int64_t backward = 0;  // backward radix-4 compares, acquisitions included, bound 5*DELTA
  int64_t boundary = 0;  // stored backward vector before the limit, bound 5*DELTA
  long violations = 0;
};

// JOB AND RESULTS

enum StopReason { STOP_NONE = 0, STOP_LIMIT = 1, STOP_CRC = 2, STOP_AGREE = 3 };

constexpr uint32_t CRC24A_POLY = 0x864CFB;
constexpr uint32_t CRC24B_POLY = 0x800063;

struct Job {
  int k = 40;
  int f1 = 3;
  int f2 = 10;
  uint32_t crc_poly = CRC24A_POLY;  // x^24 implied
  int iter_m1 = 5;                  // iterations minus one, 0..7
  bool stop_crc = true;
  bool stop_agree = true;
  bool scale_off = false;
};

// Quantized channel LLRs (ln P(0)/P(1)) as LLR_WIDTH-bit signed values.
// par2 is in interleaver order (par2[j] belongs to c[pi(j)]).
// tail[0..5] = x_K z_K x_K+1 z_K+1 x_K+2 z_K+2 of code 1, tail[6..11] the same for code 2.
struct ChannelBlock {
  std::vector<int> sys, par1, par2;
  int tail[12] = {};
};

// One half-iteration, indexed by natural position i: the values written to position i.
struct HalfTrace {
  int half = 0;
  std::vector<int> ext;
  std::vector<uint8_t> hard;
  std::vector<int> sys;
};

struct DecodeResult {
  std::vector<uint8_t> hard;  // K bits, natural order
  int halves = 0;             // reported half count (h + 1)
  bool crc_pass = false;      // CRC of the output bits
  int stop_reason = STOP_NONE;
  std::vector<HalfTrace> trace;  // filled when keep_trace is set
  long modulo_violations = 0;    // radix-4 compares with a candidate spread >= 2^(METRIC_WIDTH-1)
  long range_violations = 0;     // soft-output terms outside their RTL widths
  BoundReport bounds;
};

// Thrown by the whole-job decoder when a compare or boundary vector exceeds its bound.
// It carries the complete result of the job.
class BoundViolation : public std::runtime_error {
 public:
  BoundViolation(const std::string& message, const DecodeResult& decoded)
      : std::runtime_error(message), result(decoded) {}
  DecodeResult result;
};

// CODE, INTERLEAVER, PARALLELISM

// Binary trellis given as a transition table. Entry [state * 2 + input].
// Branch output bit o of output[] is coded bit o of that branch.
struct Trellis {
  int num_states = 0;
  int num_outputs = 0;
  std::vector<int> next;
  std::vector<uint32_t> output;
};

// Fig. 3.3 code: s = 4*d1 + 2*d2 + d3, output bit 0 systematic, bit 1 parity.
Trellis lte_trellis();
int lte_next_state(int state, int input);
int lte_parity(int state, int input);
int lte_tail_input(int state);  // u = d2 ^ d3

struct TurboCodeword {
  std::vector<uint8_t> sys;   // c[i]
  std::vector<uint8_t> par1;  // z[i], natural order
  std::vector<uint8_t> par2;  // z'[j] of code 2 over c[pi(j)]
  uint8_t tail[12] = {};      // same layout as ChannelBlock::tail
};

// Parity and tail of one constituent code; tail = x_K z_K x_K+1 z_K+1 x_K+2 z_K+2.
void rsc_encode(const std::vector<uint8_t>& bits, std::vector<uint8_t>& parity, uint8_t tail[6]);
TurboCodeword turbo_encode(const std::vector<uint8_t>& bits, int f1, int f2);

int qpp(int k, int f1, int f2, int i);  // 64-bit intermediate arithmetic
std::vector<int> qpp_table(int k, int f1, int f2);
bool qpp_is_permutation(int k, int f1, int f2);

bool is_legal_k(int k);
std::vector<int> legal_k_values();  // 188 values, ascending
bool is_legal_qpp(int k, int f1, int f2);  // f1 odd, f2 even, both below K
// A legal pair that is also a permutation, picked by the seed (deterministic).
void find_qpp_pair(int k, uint64_t seed, int& f1, int& f2);

int select_p(int k, int num_siso);  // largest power of two <= S with K/P even and >= 32

// CRC

// c(x) = sum c[i] x^(n-1-i) mod (x^24 + poly).
uint32_t crc_remainder(const uint8_t* bits, int count, uint32_t poly);
uint32_t crc_remainder(const std::vector<uint8_t>& bits, uint32_t poly);
bool crc_ok(const std::vector<uint8_t>& bits, uint32_t poly);
uint32_t crc_mul_mod(uint32_t a, uint32_t b, uint32_t poly);  // a*b mod g, a and b reduced
uint32_t crc_xpow_mod(uint64_t n, uint32_t poly);              // x^n mod g

class Rng;
// K - 24 random bits followed by the CRC-24 so that the block passes.
std::vector<uint8_t> random_block_with_crc(int k, uint32_t poly, Rng& rng);

// CHANNEL

// xoshiro256** seeded through splitmix64, normal deviates by Box-Muller.
class Rng {
 public:
  explicit Rng(uint64_t seed);
  uint64_t next_u64();
  double uniform();  // (0, 1)
  double normal();
  int bit();

 private:
  uint64_t state_[4];
  bool have_spare_ = false;
  double spare_ = 0.0;
};

struct FloatChannelBlock {
  std::vector<double> sys, par1, par2;
  double tail[12] = {};
};

// Rate R = K / (3K + 12): the tail is counted as rate loss.
double code_rate(int k);
double awgn_sigma(double ebn0_db, int k);

// BPSK (0 -> +1, 1 -> -1), y = s + n, LLR = 2y / sigma^2.
FloatChannelBlock bpsk_awgn(const TurboCodeword& word, double ebn0_db, Rng& rng);
// Noiseless LLRs of +-amplitude.
FloatChannelBlock noiseless_llrs(const TurboCodeword& word, double amplitude);

// round(LLR * scale) to nearest (halves away from zero), saturated to +-CHAN_MAX.
int quantize_llr(double llr, double scale, int llr_width);
ChannelBlock quantize(const FloatChannelBlock& block, double scale, int llr_width);
double default_llr_scale(int llr_width);
// Noiseless input at +-CHAN_MAX.
ChannelBlock saturated_block(const TurboCodeword& word, int llr_width);

// FLOATING-POINT MAX-LOG-MAP

// Cost form over any trellis. Branch cost at step n is the sum of
// llr[n * num_outputs + o] over its set output bits o, plus input * apriori[n]
// (apriori may be empty). start_state or end_state of -1 means unknown.
// Returns Lambda[n] = min over input-1 branches - min over input-0 branches.
std::vector<double> maxlog_siso(const Trellis& trellis, const std::vector<double>& llr,
                                const std::vector<double>& apriori, int start_state,
                                int end_state);

struct FloatDecodeResult {
  std::vector<uint8_t> hard;
  std::vector<double> lambda;  // last half, natural order
  int halves = 0;
  bool crc_pass = false;
  int stop_reason = STOP_NONE;
};

// Full-block turbo decoder with the same half schedule, stop rules and
// extrinsic scaling (0.75 unless job.scale_off), no windows and no saturation.
FloatDecodeResult decode_float(const Job& job, const FloatChannelBlock& block);

// BIT-EXACT FIXED-POINT DECODER

// Boundary metrics of one code, carried from one half of that code to the next
// within a job. Metrics are exact integers (take wrap_metric for RTL values).
// Stored backward vectors are normalized and limited.
struct NiiState {
  int k = 0, p = 0, window_len = 0, num_windows = 0;
  bool filled = false;
  std::vector<int64_t> lane_end_alpha;  // [lane][state], alpha at step M
  std::vector<int64_t> lane_beta;       // [lane][state], B0: beta at step 0 (acquisition)
  std::vector<int64_t> acquire_beta;    // [lane][window][state], BA: beta at step w*W + ACQ_LEN (acquisition)
  std::vector<int64_t> window_beta;     // [lane][window][state], beta at step w*W (no acquisition)
};

// One half of one code at SISO-array level, all arrays in that code's
// sequence order j = 0..K-1. apri is the stored extrinsic (zero in half 0).
struct HalfRequest {
  int k = 0;
  int p = 1;
  int half = 0;
  bool scale_off = false;
  const int* sys = nullptr;
  const int* apri = nullptr;
  const int* par = nullptr;
  const int* tail = nullptr;  // 6 LLRs of this code
};

class SisoArrayModel {
 public:
  explicit SisoArrayModel(const Config& config);

  // Writes ext[j], hard[j] and, when not null, lambda[j]; updates state.
  void run_half(const HalfRequest& request, NiiState& state, int* ext, uint8_t* hard,
                int* lambda = nullptr);

  long modulo_violations() const { return modulo_violations_; }
  long range_violations() const { return range_violations_; }
  const BoundReport& bounds() const { return bounds_; }
  void clear_counts();
  // Off stores boundary vectors unchanged, as the design did before the limit.
  void set_boundary_limit(bool enabled) { boundary_limit_ = enabled; }
  const Config& config() const { return config_; }

 private:
  Config config_;
  Numerics numerics_;
  long modulo_violations_ = 0;
  long range_violations_ = 0;
  BoundReport bounds_;
  bool boundary_limit_ = true;
  std::vector<int64_t> alpha_rows_;
  std::vector<int> step_inputs_;
  std::vector<int64_t> new_end_alpha_;
  std::vector<int64_t> new_lane_beta_;
  std::vector<int64_t> new_acquire_beta_;
  std::vector<int64_t> new_window_beta_;
  std::vector<int64_t> first_alpha_;  // [lane][state]
  std::vector<int64_t> first_beta_;   // [lane][window][state]
};

struct HalfOutput {
  std::vector<int> ext;
  std::vector<uint8_t> hard;
  std::vector<int> lambda;
  long modulo_violations = 0;
  long range_violations = 0;
  BoundReport bounds;
};

HalfOutput decode_half(const Config& config, const HalfRequest& request, NiiState& state);

// Whole-job decoder keeping its buffers between calls.
class TurboDecoderModel {
 public:
  explicit TurboDecoderModel(const Config& config);
  // Throws BoundViolation after the job when any bound was exceeded.
  DecodeResult decode(const Job& job, const ChannelBlock& block, bool keep_trace);
  SisoArrayModel& siso() { return siso_; }

 private:
  SisoArrayModel siso_;
  std::vector<int> sys_, par1_, par2_, ext_mem_, seq_sys_, seq_apri_, seq_ext_;
  std::vector<uint8_t> hard_mem_, seq_hard_;
  std::vector<int> interleaver_;
};

// Throws std::invalid_argument for an illegal K or (f1, f2).
DecodeResult decode_fixed(const Config& config, const Job& job, const ChannelBlock& block,
                          bool keep_trace);

}  // namespace htd_model
