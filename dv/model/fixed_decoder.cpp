#include <algorithm>
#include <cstdint>
#include <stdexcept>
#include <string>

#include "htd_model.h"

namespace htd_model {

namespace {

constexpr int STATES = 8;

// RADIX-4 TRELLIS TABLES
// Pair index i = 2*u0 + u1, u0 the earlier step.

struct Radix4Tables {
  int succ_state[STATES][4];
  int succ_code[STATES][4];  // 4-bit branch code u0 c0 u1 c1
  int pred_state[STATES][4];
  int pred_code[STATES][4];
  int radix2_next[STATES][2];
  int radix2_parity[STATES][2];

  Radix4Tables() {
    for (int s = 0; s < STATES; ++s) {
      for (int u = 0; u < 2; ++u) {
        radix2_next[s][u] = lte_next_state(s, u);
        radix2_parity[s][u] = lte_parity(s, u);
      }
    }
    for (int s = 0; s < STATES; ++s) {
      for (int i = 0; i < 4; ++i) {
        const int u0 = i >> 1;
        const int u1 = i & 1;
        const int middle = radix2_next[s][u0];
        const int target = radix2_next[middle][u1];
        const int code = (u0 << 3) | (radix2_parity[s][u0] << 2) | (u1 << 1) | radix2_parity[middle][u1];
        succ_state[s][i] = target;
        succ_code[s][i] = code;
        pred_state[target][i] = s;
        pred_code[target][i] = code;
      }
    }
  }
};

const Radix4Tables& tables() {
  static const Radix4Tables instance;
  return instance;
}

int saturate(int value, int limit) { return std::max(-limit, std::min(limit, value)); }

int64_t floor_div4(int64_t value) { return value >= 0 ? value / 4 : -((-value + 3) / 4); }

int64_t scale_extrinsic(int64_t value, int rounding) {
  const int64_t magnitude = value < 0 ? -value : value;
  switch (rounding) {
    case ROUND_HALF_AWAY:
      return value < 0 ? -((3 * magnitude + 2) / 4) : (3 * magnitude + 2) / 4;
    case ROUND_FLOOR:
      return floor_div4(3 * value);
    case ROUND_TO_ZERO:
      return value < 0 ? -(3 * magnitude / 4) : 3 * magnitude / 4;
    default:
      return floor_div4(3 * value + 2);
  }
}

// Costs of the 16 branch codes of one radix-4 step
void branch_costs(const int* inputs, int64_t* cost) {
  const int a0 = inputs[0], p0 = inputs[1], a1 = inputs[2], p1 = inputs[3];
  for (int code = 0; code < 16; ++code) {
    cost[code] = ((code >> 3) & 1) * a0 + ((code >> 2) & 1) * p0 + ((code >> 1) & 1) * a1 + (code & 1) * p1;
  }
}

}  // namespace

// SISO ARRAY

SisoArrayModel::SisoArrayModel(const Config& config) : config_(config) {
  check_config(config);
  numerics_ = numerics(config);
  const NumericsOptions& options = config.options;
  if (options.ext_fraction_bits < 0 || options.ext_fraction_bits > 8) {
    throw std::invalid_argument("ext_fraction_bits must be 0 to 8");
  }
  if (options.ext_max < 1 || options.ext_max > UNBOUNDED) {
    throw std::invalid_argument("ext_max must be 1 to UNBOUNDED");
  }
  if (options.acquisition_len < 2 || options.acquisition_len % 2 != 0) {
    throw std::invalid_argument("acquisition_len must be even and positive");
  }
  if (options.acquisition && options.acquisition_len > config.window_len - 2) {
    throw std::invalid_argument("acquisition_len must be below window_len");
  }
  if (options.acquisition && options.first_boundary != FIRST_ZERO) {
    throw std::invalid_argument("first_boundary needs acquisition off");
  }
  alpha_rows_.resize(static_cast<size_t>(config.window_len / 2) * STATES);
  step_inputs_.resize(static_cast<size_t>(config.window_len / 2) * 4);
}

void SisoArrayModel::clear_counts() {
  modulo_violations_ = 0;
  range_violations_ = 0;
  bounds_ = BoundReport();
}

void SisoArrayModel::run_half(const HalfRequest& request, NiiState& state, int* ext, uint8_t* hard,
                              int* lambda_out) {
  const Radix4Tables& trellis = tables();
  const int k = request.k;
  const int lanes = request.p;
  if (lanes < 1 || k <= 0 || k % lanes != 0 || (k / lanes) % 2 != 0) {
    throw std::invalid_argument("K / P must be a positive even number");
  }
  if (!request.sys || !request.apri || !request.par || !request.tail) {
    throw std::invalid_argument("missing half input");
  }
  const int seg_len = k / lanes;
  const int window = config_.window_len;
  const int window_steps = window / 2;
  const int num_windows = (seg_len + window - 1) / window;
  const int radix4_steps = seg_len / 2;
  const bool first_of_code = request.half < 2;

  if (first_of_code) {
    state.k = k;
    state.p = lanes;
    state.window_len = window;
    state.num_windows = num_windows;
    state.filled = false;
  } else if (!state.filled || state.k != k || state.p != lanes || state.window_len != window) {
    throw std::invalid_argument("boundary state does not belong to this job");
  }

  // Fraction bits scale every metric by 2^ext_fraction_bits
  const NumericsOptions& options = config_.options;
  const int unit = 1 << options.ext_fraction_bits;
  const int64_t far_cost = int64_t{1} << 40;
  const int acquire_steps = options.acquisition_len / 2;

  const int chan_max = numerics_.chan_max;
  const int sum_max = numerics_.apri_sum_max * unit;
  const int ext_max = options.ext_max * unit;
  const int64_t impossible = options.finite_impossible ? numerics_.impossible * unit : far_cost;
  const int64_t tail_impossible = options.tail_impossible ? impossible : far_cost;
  const int64_t compare_limit = (int64_t{1} << (numerics_.metric_width - 1)) * unit;
  const int64_t lambda_limit = (int64_t{1} << (numerics_.lambda_width - 1)) * unit;
  const int64_t compare_bound = 5 * int64_t{numerics_.delta} * unit;
  const int64_t start_bound = impossible + 4 * int64_t{numerics_.delta} * unit;
  const int64_t boundary_max = 3 * int64_t{numerics_.delta} * unit;

  // The spread bounds belong to the RTL's saturations and start values. Perf variants that drop
  // them are still tracked but count no violation.
  const bool check_bounds = options.saturate_apri && !options.extrinsic_from_sum &&
                            options.ext_max == numerics_.ext_max &&
                            options.ext_fraction_bits == 0 && options.finite_impossible &&
                            options.tail_impossible;

  auto track = [&](int64_t& largest, int64_t spread, int64_t bound) {
    largest = std::max(largest, spread);
    if (check_bounds && spread > bound) ++bounds_.violations;
  };

  const size_t vectors = static_cast<size_t>(lanes) * num_windows * STATES;
  new_end_alpha_.assign(static_cast<size_t>(lanes) * STATES, 0);
  new_lane_beta_.assign(options.acquisition ? static_cast<size_t>(lanes) * STATES : 0, 0);
  new_acquire_beta_.assign(options.acquisition ? vectors : 0, 0);
  new_window_beta_.assign(options.acquisition ? 0 : vectors, 0);

  auto raw_sum = [&](int j) { return saturate(request.sys[j], chan_max) * unit + request.apri[j]; };
  auto apri_sum = [&](int j) { return options.saturate_apri ? saturate(raw_sum(j), sum_max) : raw_sum(j); };
  auto load_inputs = [&](int j0, int* inputs) {
    inputs[0] = apri_sum(j0);
    inputs[1] = saturate(request.par[j0], chan_max) * unit;
    inputs[2] = apri_sum(j0 + 1);
    inputs[3] = saturate(request.par[j0 + 1], chan_max) * unit;
  };

  // Radix-4 backward step of the window passes and the acquisitions
  auto backward_step = [&](int64_t* beta, const int64_t* cost) {
    int64_t previous[STATES];
    for (int s = 0; s < STATES; ++s) {
      int64_t low = 0, high = 0;
      for (int i = 0; i < 4; ++i) {
        const int64_t candidate = beta[trellis.succ_state[s][i]] + cost[trellis.succ_code[s][i]];
        if (i == 0 || candidate < low) low = candidate;
        if (i == 0 || candidate > high) high = candidate;
      }
      if (high - low >= compare_limit) ++modulo_violations_;
      track(bounds_.backward, high - low, compare_bound);
      previous[s] = low;
    }
    std::copy(previous, previous + STATES, beta);
  };

  // Boundary store, normalized to the minimum and limited to 3*DELTA
  auto store = [&](const int64_t* beta, int64_t* stored) {
    const int64_t low = *std::min_element(beta, beta + STATES);
    track(bounds_.boundary, *std::max_element(beta, beta + STATES) - low, compare_bound);
    for (int s = 0; s < STATES; ++s) stored[s] = boundary_limit_ ? std::min(beta[s] - low, boundary_max) : beta[s];
  };

  // Tail metrics, three radix-2 backward steps over both branches of every state
  int64_t tail_beta[STATES];
  for (int s = 0; s < STATES; ++s) tail_beta[s] = s == 0 ? 0 : tail_impossible;
  for (int step = 2; step >= 0; --step) {
    const int x = saturate(request.tail[2 * step], chan_max) * unit;
    const int z = saturate(request.tail[2 * step + 1], chan_max) * unit;
    int64_t previous[STATES];
    for (int s = 0; s < STATES; ++s) {
      int64_t best = 0, worst = 0;
      for (int u = 0; u < 2; ++u) {
        const int64_t candidate =
            tail_beta[trellis.radix2_next[s][u]] + u * x + trellis.radix2_parity[s][u] * z;
        if (u == 0 || candidate < best) best = candidate;
        if (u == 0 || candidate > worst) worst = candidate;
      }
      track(bounds_.start, worst - best, start_bound);
      previous[s] = best;
    }
    std::copy(previous, previous + STATES, tail_beta);
  }

  int64_t cost[16];

  // Exact or acquired boundary values of halves 0 and 1
  const bool first_values = first_of_code && options.first_boundary != FIRST_ZERO;
  if (first_values) {
    const int total_steps = k / 2;
    auto step_costs = [&](int g) {
      int in[4];
      load_inputs(2 * g, in);
      branch_costs(in, cost);
    };
    auto forward = [&](int64_t* metrics, int from, int to) {
      for (int g = from; g < to; ++g) {
        step_costs(g);
        int64_t next[STATES];
        for (int target = 0; target < STATES; ++target) {
          next[target] = INT64_MAX;
          for (int i = 0; i < 4; ++i) {
            const int64_t candidate = metrics[trellis.pred_state[target][i]] + cost[trellis.pred_code[target][i]];
            next[target] = std::min(next[target], candidate);
          }
        }
        std::copy(next, next + STATES, metrics);
      }
    };
    auto backward = [&](int64_t* metrics, int from, int to) {
      for (int g = from - 1; g >= to; --g) {
        step_costs(g);
        int64_t previous[STATES];
        for (int s = 0; s < STATES; ++s) {
          previous[s] = INT64_MAX;
          for (int i = 0; i < 4; ++i) {
            const int64_t candidate = metrics[trellis.succ_state[s][i]] + cost[trellis.succ_code[s][i]];
            previous[s] = std::min(previous[s], candidate);
          }
        }
        std::copy(previous, previous + STATES, metrics);
      }
    };
    auto start_alpha = [&](int64_t* metrics, int g) {
      for (int s = 0; s < STATES; ++s) metrics[s] = g > 0 ? 0 : (s == 0 ? 0 : impossible);
    };
    auto start_beta = [&](int64_t* metrics, int g) {
      for (int s = 0; s < STATES; ++s) metrics[s] = g < total_steps ? 0 : tail_beta[s];
    };
    const bool exact = options.first_boundary == FIRST_EXACT;
    const int reach = options.acquisition_len / 2;

    // Exact values come from one pass each way, acquired values from a short run per boundary
    first_alpha_.assign(static_cast<size_t>(lanes) * STATES, 0);
    int64_t running[STATES];
    start_alpha(running, 0);
    int position = 0;
    for (int lane = 1; lane < lanes && options.first_lane_start; ++lane) {
      const int boundary = lane * radix4_steps;
      if (!exact) {
        position = std::max(0, boundary - reach);
        start_alpha(running, position);
      }
      forward(running, position, boundary);
      position = boundary;
      std::copy(running, running + STATES, &first_alpha_[static_cast<size_t>(lane) * STATES]);
    }
    first_beta_.assign(vectors, 0);
    start_beta(running, total_steps);
    position = total_steps;
    for (int lane = lanes - 1; lane >= 0; --lane) {
      for (int w = num_windows - 1; w >= 0; --w) {
        const int boundary = lane * radix4_steps + std::min((w + 1) * window_steps, radix4_steps);
        if (!exact) {
          position = std::min(total_steps, boundary + reach);
          start_beta(running, position);
        }
        backward(running, position, boundary);
        position = boundary;
        std::copy(running, running + STATES, &first_beta_[(static_cast<size_t>(lane) * num_windows + w) * STATES]);
      }
    }
  }

  for (int lane = 0; lane < lanes; ++lane) {
    const int base = lane * seg_len;

    // Lane start
    int64_t alpha[STATES];
    for (int s = 0; s < STATES; ++s) {
      if (lane == 0) {
        alpha[s] = s == 0 ? 0 : impossible;
      } else if (first_of_code) {
        alpha[s] = first_values ? first_alpha_[static_cast<size_t>(lane) * STATES + s] : 0;
      } else {
        alpha[s] = state.lane_end_alpha[static_cast<size_t>(lane - 1) * STATES + s];
      }
    }

    for (int w = 0; w < num_windows; ++w) {
      const int first_step = w * window_steps;
      const int end_step = std::min((w + 1) * window_steps, radix4_steps);
      const size_t vector = (static_cast<size_t>(lane) * num_windows + w) * STATES;

      // Forward over the window
      for (int t = first_step; t < end_step; ++t) {
        int64_t* row = &alpha_rows_[static_cast<size_t>(t - first_step) * STATES];
        std::copy(alpha, alpha + STATES, row);
        int* inputs = &step_inputs_[static_cast<size_t>(t - first_step) * 4];
        load_inputs(base + 2 * t, inputs);
        branch_costs(inputs, cost);

        for (int target = 0; target < STATES; ++target) {
          int64_t low = 0, high = 0;
          for (int i = 0; i < 4; ++i) {
            const int64_t candidate = row[trellis.pred_state[target][i]] + cost[trellis.pred_code[target][i]];
            if (i == 0 || candidate < low) low = candidate;
            if (i == 0 || candidate > high) high = candidate;
          }
          if (high - low >= compare_limit) ++modulo_violations_;
          if (lane == 0 && t < 2) {
            track(bounds_.start, high - low, start_bound);
          } else {
            track(bounds_.forward, high - low, compare_bound);
          }
          alpha[target] = low;
        }
      }

      // Backward start
      int64_t beta[STATES];
      const bool last_window = w == num_windows - 1;
      if (lane == lanes - 1 && last_window) {
        std::copy(tail_beta, tail_beta + STATES, beta);
      } else if (options.acquisition) {
        // Acquisition over the first steps of the next window, which is window 0 of the next
        // lane after a lane's last window
        const int next_lane = last_window ? lane + 1 : lane;
        const int next_window = last_window ? 0 : w + 1;
        const int next_first = next_window * window_steps;
        const int next_len = std::min(window_steps, radix4_steps - next_first);
        const int steps = std::min(acquire_steps, next_len);

        // ACQ_LEN < W, so a range that covers the whole next window ends at its lane's end
        const size_t next_vector = (static_cast<size_t>(next_lane) * num_windows + next_window) * STATES;
        const int64_t* start = nullptr;
        if (steps < next_len) {
          if (!first_of_code) start = &state.acquire_beta[next_vector];
        } else if (next_lane == lanes - 1) {
          start = tail_beta;
        } else if (!first_of_code) {
          start = &state.lane_beta[static_cast<size_t>(next_lane + 1) * STATES];
        }
        if (start) {
          std::copy(start, start + STATES, beta);
        } else {
          std::fill(beta, beta + STATES, 0);
        }

        for (int t = next_first + steps - 1; t >= next_first; --t) {
          int inputs[4];
          load_inputs(next_lane * seg_len + 2 * t, inputs);
          branch_costs(inputs, cost);
          backward_step(beta, cost);
        }
      } else if (first_of_code) {
        std::fill(beta, beta + STATES, 0);
        if (first_values) std::copy(&first_beta_[vector], &first_beta_[vector] + STATES, beta);
      } else if (!last_window) {
        const int64_t* stored = &state.window_beta[vector + STATES];
        std::copy(stored, stored + STATES, beta);
      } else {
        const int64_t* stored = &state.window_beta[static_cast<size_t>(lane + 1) * num_windows * STATES];
        std::copy(stored, stored + STATES, beta);
      }

      // Backward with soft output, descending steps
      const bool acquire_point = options.acquisition && end_step - first_step > acquire_steps;
      for (int t = end_step - 1; t >= first_step; --t) {
        if (acquire_point && t + 1 == first_step + acquire_steps) store(beta, &new_acquire_beta_[vector]);
        const int64_t* row = &alpha_rows_[static_cast<size_t>(t - first_step) * STATES];
        const int* inputs = &step_inputs_[static_cast<size_t>(t - first_step) * 4];
        branch_costs(inputs, cost);

        // Soft output from alpha[2t], beta[2t+2] and the 32 radix-4 branches
        int64_t beta_rel[STATES];
        for (int s = 0; s < STATES; ++s) {
          beta_rel[s] = beta[s] - beta[0];
          const int64_t alpha_rel = row[s] - row[0];
          if (beta_rel[s] < -compare_limit || beta_rel[s] >= compare_limit) ++range_violations_;
          if (alpha_rel < -compare_limit || alpha_rel >= compare_limit) ++range_violations_;
        }
        int64_t best[2][2] = {{INT64_MAX, INT64_MAX}, {INT64_MAX, INT64_MAX}};  // [bit of pair][value]
        int64_t total_low = INT64_MAX, total_high = INT64_MIN;
        for (int s = 0; s < STATES; ++s) {
          const int64_t alpha_rel = row[s] - row[0];
          for (int i = 0; i < 4; ++i) {
            const int64_t total = alpha_rel + cost[trellis.succ_code[s][i]] + beta_rel[trellis.succ_state[s][i]];
            total_low = std::min(total_low, total);
            total_high = std::max(total_high, total);
            int64_t& first = best[0][i >> 1];
            int64_t& second = best[1][i & 1];
            first = std::min(first, total);
            second = std::min(second, total);
          }
        }
        if (total_low < -lambda_limit || total_high >= lambda_limit) ++range_violations_;

        for (int b = 0; b < 2; ++b) {
          const int j = base + 2 * t + b;
          const int64_t lambda = best[b][1] - best[b][0];
          if (lambda < -lambda_limit || lambda >= lambda_limit) ++range_violations_;
          int64_t extrinsic = lambda - (options.extrinsic_from_sum ? raw_sum(j) : inputs[2 * b]);
          if (!request.scale_off) extrinsic = scale_extrinsic(extrinsic, options.ext_rounding);
          ext[j] = static_cast<int>(std::max<int64_t>(-ext_max, std::min<int64_t>(ext_max, extrinsic)));
          hard[j] = lambda < 0 ? 1 : 0;
          if (lambda_out) lambda_out[j] = static_cast<int>(lambda);
        }

        backward_step(beta, cost);
      }

      // Window start vector, kept only for window 0 with acquisition
      if (!options.acquisition) {
        store(beta, &new_window_beta_[vector]);
      } else if (w == 0) {
        store(beta, &new_lane_beta_[static_cast<size_t>(lane) * STATES]);
      }
    }

    std::copy(alpha, alpha + STATES, &new_end_alpha_[static_cast<size_t>(lane) * STATES]);
  }

  state.lane_end_alpha.swap(new_end_alpha_);
  state.lane_beta.swap(new_lane_beta_);
  state.acquire_beta.swap(new_acquire_beta_);
  state.window_beta.swap(new_window_beta_);
  state.filled = true;
}

HalfOutput decode_half(const Config& config, const HalfRequest& request, NiiState& state) {
  SisoArrayModel model(config);
  HalfOutput output;
  output.ext.resize(request.k);
  output.hard.resize(request.k);
  output.lambda.resize(request.k);
  model.run_half(request, state, output.ext.data(), output.hard.data(), output.lambda.data());
  output.modulo_violations = model.modulo_violations();
  output.range_violations = model.range_violations();
  output.bounds = model.bounds();
  return output;
}

// TURBO DECODER

TurboDecoderModel::TurboDecoderModel(const Config& config) : siso_(config) {}

DecodeResult TurboDecoderModel::decode(const Job& job, const ChannelBlock& block, bool keep_trace) {
  const int k = job.k;
  if (!is_legal_k(k)) throw std::invalid_argument("illegal K");
  if (!is_legal_qpp(k, job.f1, job.f2)) throw std::invalid_argument("illegal QPP pair");
  if (job.iter_m1 < 0 || job.iter_m1 > 7) throw std::invalid_argument("iter_m1 out of range");
  if (static_cast<int>(block.sys.size()) != k || static_cast<int>(block.par1.size()) != k ||
      static_cast<int>(block.par2.size()) != k) {
    throw std::invalid_argument("channel block size differs from K");
  }

  const Config& config = siso_.config();
  const int chan_max = numerics(config).chan_max;
  const int lanes = select_p(k, config.num_siso);
  const int max_halves = 2 * (job.iter_m1 + 1);
  siso_.clear_counts();

  // Loader saturation
  auto load = [&](const std::vector<int>& in, std::vector<int>& out) {
    out.resize(k);
    for (int i = 0; i < k; ++i) out[i] = saturate(in[i], chan_max);
  };
  load(block.sys, sys_);
  load(block.par1, par1_);
  load(block.par2, par2_);
  int tail[12];
  for (int i = 0; i < 12; ++i) tail[i] = saturate(block.tail[i], chan_max);

  interleaver_ = qpp_table(k, job.f1, job.f2);
  ext_mem_.assign(k, 0);
  hard_mem_.assign(k, 0);
  seq_sys_.resize(k);
  seq_apri_.resize(k);
  seq_ext_.resize(k);
  seq_hard_.resize(k);
  NiiState nii[2];

  DecodeResult result;
  for (int half = 0; half < max_halves; ++half) {
    const int code = half & 1;
    for (int j = 0; j < k; ++j) {
      const int position = code ? interleaver_[j] : j;
      seq_sys_[j] = sys_[position];
      seq_apri_[j] = half == 0 ? 0 : ext_mem_[position];
    }

    HalfRequest request;
    request.k = k;
    request.p = lanes;
    request.half = half;
    request.scale_off = job.scale_off;
    request.sys = seq_sys_.data();
    request.apri = seq_apri_.data();
    request.par = code ? par2_.data() : par1_.data();
    request.tail = tail + 6 * code;
    siso_.run_half(request, nii[code], seq_ext_.data(), seq_hard_.data());

    // Write-back in natural order
    bool agree = half >= 1;
    for (int j = 0; j < k; ++j) {
      const int position = code ? interleaver_[j] : j;
      if (seq_hard_[j] != hard_mem_[position]) agree = false;
      ext_mem_[position] = seq_ext_[j];
      hard_mem_[position] = seq_hard_[j];
    }
    if (keep_trace) {
      HalfTrace trace;
      trace.half = half;
      trace.ext = ext_mem_;
      trace.hard = hard_mem_;
      trace.sys = sys_;
      result.trace.push_back(std::move(trace));
    }

    // Stop decision
    int stop = STOP_NONE;
    if (job.stop_crc && code == 0 && crc_remainder(hard_mem_, job.crc_poly) == 0) {
      stop = STOP_CRC;
    } else if (job.stop_agree && agree) {
      stop = STOP_AGREE;
    } else if (half + 1 == max_halves) {
      stop = STOP_LIMIT;
    }
    if (stop != STOP_NONE) {
      result.halves = half + 1;
      result.stop_reason = stop;
      break;
    }
  }

  result.hard = hard_mem_;
  result.crc_pass = crc_remainder(hard_mem_, job.crc_poly) == 0;
  result.modulo_violations = siso_.modulo_violations();
  result.range_violations = siso_.range_violations();
  result.bounds = siso_.bounds();
  if (result.bounds.violations != 0) {
    const BoundReport& b = result.bounds;
    throw BoundViolation("K " + std::to_string(k) + ": " + std::to_string(b.violations) +
                             " spreads above their bounds, largest forward " +
                             std::to_string(b.forward) + ", start " + std::to_string(b.start) +
                             ", backward " + std::to_string(b.backward) + ", boundary " +
                             std::to_string(b.boundary),
                         result);
  }
  return result;
}

DecodeResult decode_fixed(const Config& config, const Job& job, const ChannelBlock& block,
                          bool keep_trace) {
  TurboDecoderModel model(config);
  return model.decode(job, block, keep_trace);
}

}  // namespace htd_model
