#include <algorithm>
#include <limits>
#include <stdexcept>

#include "htd_model.h"

namespace htd_model {

namespace {

constexpr double INFINITE_COST = std::numeric_limits<double>::infinity();

}  // namespace

// GENERIC TRELLIS SISO

std::vector<double> maxlog_siso(const Trellis& trellis, const std::vector<double>& llr,
                                const std::vector<double>& apriori, int start_state,
                                int end_state) {
  const int states = trellis.num_states;
  const int outputs = trellis.num_outputs;
  if (outputs <= 0 || llr.size() % static_cast<size_t>(outputs) != 0) {
    throw std::invalid_argument("llr size is not a multiple of num_outputs");
  }
  const int steps = static_cast<int>(llr.size()) / outputs;
  if (!apriori.empty() && static_cast<int>(apriori.size()) != steps) {
    throw std::invalid_argument("apriori size differs from the step count");
  }

  auto branch_cost = [&](int step, int state, int input) {
    const uint32_t bits = trellis.output[state * 2 + input];
    double cost = apriori.empty() ? 0.0 : input * apriori[step];
    for (int o = 0; o < outputs; ++o) {
      if ((bits >> o) & 1u) cost += llr[static_cast<size_t>(step) * outputs + o];
    }
    return cost;
  };

  // Forward
  std::vector<double> alpha(static_cast<size_t>(steps + 1) * states, INFINITE_COST);
  for (int s = 0; s < states; ++s) {
    alpha[s] = (start_state < 0 || s == start_state) ? 0.0 : INFINITE_COST;
  }
  for (int step = 0; step < steps; ++step) {
    const double* current = &alpha[static_cast<size_t>(step) * states];
    double* next = &alpha[static_cast<size_t>(step + 1) * states];
    for (int s = 0; s < states; ++s) {
      for (int input = 0; input < 2; ++input) {
        const int target = trellis.next[s * 2 + input];
        next[target] = std::min(next[target], current[s] + branch_cost(step, s, input));
      }
    }
  }

  // Backward with soft output
  std::vector<double> beta(states), previous(states);
  for (int s = 0; s < states; ++s) {
    beta[s] = (end_state < 0 || s == end_state) ? 0.0 : INFINITE_COST;
  }
  std::vector<double> lambda(steps);
  for (int step = steps - 1; step >= 0; --step) {
    const double* current = &alpha[static_cast<size_t>(step) * states];
    double best[2] = {INFINITE_COST, INFINITE_COST};
    for (int s = 0; s < states; ++s) {
      double state_best = INFINITE_COST;
      for (int input = 0; input < 2; ++input) {
        const double cost = branch_cost(step, s, input);
        const int target = trellis.next[s * 2 + input];
        best[input] = std::min(best[input], current[s] + cost + beta[target]);
        state_best = std::min(state_best, cost + beta[target]);
      }
      previous[s] = state_best;
    }
    lambda[step] = best[1] - best[0];
    beta.swap(previous);
  }
  return lambda;
}

// FLOATING-POINT TURBO DECODER

FloatDecodeResult decode_float(const Job& job, const FloatChannelBlock& block) {
  const int k = job.k;
  if (static_cast<int>(block.sys.size()) != k || static_cast<int>(block.par1.size()) != k ||
      static_cast<int>(block.par2.size()) != k) {
    throw std::invalid_argument("channel block size differs from K");
  }
  const Trellis trellis = lte_trellis();
  const std::vector<int> interleaver = qpp_table(k, job.f1, job.f2);
  const int max_halves = 2 * (job.iter_m1 + 1);
  const double scale = job.scale_off ? 1.0 : 0.75;

  std::vector<double> extrinsic(k, 0.0);
  std::vector<uint8_t> hard(k, 0), new_hard(k, 0);
  std::vector<double> llr(static_cast<size_t>(k + 3) * 2), apriori(k + 3, 0.0);

  FloatDecodeResult result;
  for (int half = 0; half < max_halves; ++half) {
    const bool interleaved = (half & 1) != 0;
    const std::vector<double>& parity = interleaved ? block.par2 : block.par1;
    for (int j = 0; j < k; ++j) {
      const int position = interleaved ? interleaver[j] : j;
      llr[2 * j] = block.sys[position];
      llr[2 * j + 1] = parity[j];
      apriori[j] = extrinsic[position];
    }
    for (int step = 0; step < 3; ++step) {
      llr[2 * (k + step)] = block.tail[(interleaved ? 6 : 0) + 2 * step];
      llr[2 * (k + step) + 1] = block.tail[(interleaved ? 6 : 0) + 2 * step + 1];
      apriori[k + step] = 0.0;
    }

    const std::vector<double> lambda = maxlog_siso(trellis, llr, apriori, 0, 0);

    result.lambda.assign(k, 0.0);
    bool agree = half >= 1;
    for (int j = 0; j < k; ++j) {
      const int position = interleaved ? interleaver[j] : j;
      const double apri_sum = block.sys[position] + extrinsic[position];
      const uint8_t bit = lambda[j] < 0.0 ? 1 : 0;
      if (bit != hard[position]) agree = false;
      new_hard[position] = bit;
      extrinsic[position] = scale * (lambda[j] - apri_sum);
      result.lambda[position] = lambda[j];
    }
    hard.swap(new_hard);

    // Stop decision
    int stop = STOP_NONE;
    if (job.stop_crc && !interleaved && crc_ok(hard, job.crc_poly)) {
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
  result.hard = hard;
  result.crc_pass = crc_ok(hard, job.crc_poly);
  return result;
}

}  // namespace htd_model
