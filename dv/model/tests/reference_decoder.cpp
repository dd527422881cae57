#include "reference_decoder.h"

#include <algorithm>
#include <stdexcept>

namespace htd_model_tests {

using namespace htd_model;

namespace {

using Metrics = std::vector<long long>;  // 8 states

int clamp(int value, int limit) { return std::max(-limit, std::min(limit, value)); }

long long cost(int input, int parity, int apri_sum, int par) {
  return static_cast<long long>(input) * apri_sum + static_cast<long long>(parity) * par;
}

Metrics forward_step(const Metrics& alpha, int apri_sum, int par) {
  Metrics next(8, 0);
  std::vector<bool> set(8, false);
  for (int s = 0; s < 8; ++s) {
    for (int u = 0; u < 2; ++u) {
      const int target = lte_next_state(s, u);
      const long long value = alpha[s] + cost(u, lte_parity(s, u), apri_sum, par);
      if (!set[target] || value < next[target]) {
        next[target] = value;
        set[target] = true;
      }
    }
  }
  return next;
}

Metrics backward_step(const Metrics& beta, int apri_sum, int par) {
  Metrics previous(8, 0);
  for (int s = 0; s < 8; ++s) {
    const long long zero = beta[lte_next_state(s, 0)] + cost(0, lte_parity(s, 0), apri_sum, par);
    const long long one = beta[lte_next_state(s, 1)] + cost(1, lte_parity(s, 1), apri_sum, par);
    previous[s] = std::min(zero, one);
  }
  return previous;
}

Metrics limited(Metrics beta, int delta) {
  const long long lowest = *std::min_element(beta.begin(), beta.end());
  for (auto& value : beta) value = std::min(value - lowest, 3LL * delta);
  return beta;
}

}  // namespace

ReferenceResult reference_decode(const Config& config, const Job& job, const ChannelBlock& block) {
  const Numerics n = numerics(config);
  const int k = job.k;
  const int lanes = select_p(k, config.num_siso);
  const int seg_len = k / lanes;
  const int window = config.window_len;
  const int windows = (seg_len + window - 1) / window;
  const bool acquire = config.options.acquisition;
  const int acquisition = config.options.acquisition_len;
  const std::vector<int> pi = qpp_table(k, job.f1, job.f2);
  if (acquire && lanes > 1 && std::min(window, seg_len) <= acquisition) {
    throw std::invalid_argument("reference needs a first window longer than the acquisition");
  }

  std::vector<int> ext(k, 0);
  std::vector<uint8_t> hard(k, 0);

  // Per code: lane end alpha [lane], B0 [lane], BA [lane][window], window start beta [lane][window]
  std::vector<std::vector<Metrics>> end_alpha(2), lane_beta(2), acquire_beta(2), start_beta(2);

  ReferenceResult result;
  const int max_halves = 2 * (job.iter_m1 + 1);
  for (int half = 0; half < max_halves; ++half) {
    const int code = half % 2;
    const bool first = half < 2;
    std::vector<int> apri_sum(k), par(k);
    for (int j = 0; j < k; ++j) {
      const int position = code == 1 ? pi[j] : j;
      const int la = half == 0 ? 0 : ext[position];
      apri_sum[j] = clamp(clamp(block.sys[position], n.chan_max) + la, n.apri_sum_max);
      par[j] = clamp(code == 1 ? block.par2[j] : block.par1[j], n.chan_max);
    }

    Metrics tail(8, n.impossible);
    tail[0] = 0;
    for (int step = 2; step >= 0; --step) {
      tail = backward_step(tail, clamp(block.tail[6 * code + 2 * step], n.chan_max),
                           clamp(block.tail[6 * code + 2 * step + 1], n.chan_max));
    }

    // A stored vector of the previous half, all zero in halves 0 and 1
    auto previous = [&](const std::vector<std::vector<Metrics>>& store, int index) {
      return first ? Metrics(8, 0) : store[code][index];
    };

    std::vector<Metrics> new_end_alpha(lanes), new_lane_beta(lanes), new_acquire_beta(lanes * windows);
    std::vector<Metrics> new_start_beta(lanes * windows);
    std::vector<int> seq_ext(k), seq_lambda(k);
    std::vector<uint8_t> seq_hard(k);

    for (int lane = 0; lane < lanes; ++lane) {
      const int base = lane * seg_len;
      std::vector<Metrics> alpha(seg_len + 1);
      if (lane == 0) {
        alpha[0] = Metrics(8, n.impossible);
        alpha[0][0] = 0;
      } else if (first) {
        alpha[0] = Metrics(8, 0);
      } else {
        alpha[0] = end_alpha[code][lane - 1];
      }
      for (int step = 0; step < seg_len; ++step) {
        alpha[step + 1] = forward_step(alpha[step], apri_sum[base + step], par[base + step]);
      }
      new_end_alpha[lane] = alpha[seg_len];

      for (int w = 0; w < windows; ++w) {
        const int begin = w * window;
        const int end = std::min(begin + window, seg_len);
        Metrics beta;
        if (lane == lanes - 1 && w == windows - 1) {
          beta = tail;
        } else if (!acquire) {
          beta = previous(start_beta, w < windows - 1 ? lane * windows + w + 1 : (lane + 1) * windows);
        } else {
          // Acquisition: trellis steps [from, from + count) of the sequence, descending
          int from = 0, count = 0;
          if (w < windows - 1) {
            const int next_len = std::min(window, seg_len - end);
            from = base + end;
            count = std::min(acquisition, next_len);
            if (next_len > acquisition) {
              beta = previous(acquire_beta, lane * windows + w + 1);
            } else if (lane == lanes - 1) {
              beta = tail;
            } else {
              beta = previous(lane_beta, lane + 1);
            }
          } else {
            from = base + seg_len;
            count = acquisition;
            beta = previous(acquire_beta, (lane + 1) * windows);
          }
          for (int j = from + count - 1; j >= from; --j) beta = backward_step(beta, apri_sum[j], par[j]);
        }

        for (int step = end - 1; step >= begin; --step) {
          if (acquire && step + 1 == begin + acquisition && end - begin > acquisition) {
            new_acquire_beta[lane * windows + w] = limited(beta, n.delta);
          }
          const int j = base + step;
          long long best[2] = {0, 0};
          bool set[2] = {false, false};
          for (int s = 0; s < 8; ++s) {
            for (int u = 0; u < 2; ++u) {
              const long long value = alpha[step][s] + cost(u, lte_parity(s, u), apri_sum[j], par[j]) +
                                      beta[lte_next_state(s, u)];
              if (!set[u] || value < best[u]) {
                best[u] = value;
                set[u] = true;
              }
            }
          }
          const long long lambda = best[1] - best[0];
          long long extrinsic = lambda - apri_sum[j];
          if (!job.scale_off) {
            const long long scaled = 3 * extrinsic + 2;
            extrinsic = scaled >= 0 ? scaled / 4 : -((-scaled + 3) / 4);
          }
          seq_ext[j] = static_cast<int>(std::max(-127LL, std::min(127LL, extrinsic)));
          seq_hard[j] = lambda < 0 ? 1 : 0;
          seq_lambda[j] = static_cast<int>(lambda);
          beta = backward_step(beta, apri_sum[j], par[j]);
        }
        new_start_beta[lane * windows + w] = limited(beta, n.delta);
        if (w == 0) new_lane_beta[lane] = limited(beta, n.delta);
      }
    }
    end_alpha[code] = new_end_alpha;
    lane_beta[code] = new_lane_beta;
    acquire_beta[code] = new_acquire_beta;
    start_beta[code] = new_start_beta;

    ReferenceHalf record;
    record.ext.assign(k, 0);
    record.hard.assign(k, 0);
    record.lambda.assign(k, 0);
    bool agree = half >= 1;
    for (int j = 0; j < k; ++j) {
      const int position = code == 1 ? pi[j] : j;
      if (hard[position] != seq_hard[j]) agree = false;
      ext[position] = seq_ext[j];
      hard[position] = seq_hard[j];
      record.lambda[position] = seq_lambda[j];
    }
    record.ext = ext;
    record.hard = hard;
    result.halves.push_back(record);

    if (job.stop_crc && code == 0 && crc_ok(hard, job.crc_poly)) {
      result.stop_reason = STOP_CRC;
      break;
    }
    if (job.stop_agree && agree) {
      result.stop_reason = STOP_AGREE;
      break;
    }
    if (half + 1 == max_halves) {
      result.stop_reason = STOP_LIMIT;
    }
  }
  return result;
}

}  // namespace htd_model_tests
