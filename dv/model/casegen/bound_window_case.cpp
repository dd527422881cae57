#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <exception>
#include <string>
#include <vector>

#include "bound_case.h"
#include "htd_model.h"

using namespace htd_model;

namespace {

// One K per (S, W) with M mod W = 2 and M > W, at the LLR width of the build that runs it
struct Target {
  int num_siso, window_len, llr_width, k;
};

const Target kTargets[] = {
    {16, 32, 6, 544}, {4, 16, 5, 136}, {8, 64, 8, 528}, {16, 16, 6, 544}, {16, 64, 6, 1056},
    {8, 16, 6, 272},  {8, 32, 6, 272}, {4, 32, 6, 264}, {4, 64, 6, 264},
};

constexpr uint64_t kSeed = 17;
constexpr int kRestarts = 6;
constexpr int64_t kScale = 1 << 16;

// Spread of the next lane's B0, then of the first compare of the acquisition it starts a half later
struct Score {
  int64_t vector = 0;
  int64_t feed = 0;
  int64_t value() const { return vector * kScale + feed; }
};

struct Variable {
  int plane;  // 0 sys, 1 par1, 2 par2
  int index;
};

int& value_of(ChannelBlock& block, const Variable& variable) {
  std::vector<int>& plane =
      variable.plane == 0 ? block.sys : (variable.plane == 1 ? block.par1 : block.par2);
  return plane[variable.index];
}

class Searcher {
 public:
  Searcher(const Target& target, int evaluations)
      : target_(target),
        evaluations_(evaluations),
        decoder_(config_of(target)),
        siso_(config_of(target)),
        rng_(kSeed + target.k) {
    config_ = config_of(target);
    job_.k = target.k;
    find_qpp_pair(target.k, kSeed, job_.f1, job_.f2);
    job_.iter_m1 = 5;
    job_.stop_crc = false;
    job_.stop_agree = false;
    chan_max_ = numerics(config_).chan_max;
    lanes_ = select_p(target.k, target.num_siso);
    seg_len_ = target.k / lanes_;
    lane_ = lanes_ / 2 - 1;
    interleaver_ = qpp_table(job_.k, job_.f1, job_.f2);
    if (seg_len_ % target.window_len != 2 || seg_len_ < target.window_len) {
      throw std::runtime_error("target K has no two-step last window");
    }
    collect_variables();
  }

  htd_cases::BoundCase run() {
    htd_cases::BoundCase best;
    int64_t best_score = -1;
    for (int restart = 0; restart < kRestarts; ++restart) {
      std::vector<uint8_t> bits = random_block_with_crc(job_.k, job_.crc_poly, rng_);
      const TurboCodeword word = turbo_encode(bits, job_.f1, job_.f2);
      ChannelBlock block;
      if (restart % 2 == 0) {
        block = saturated_block(word, config_.llr_width);
      } else {
        const double ebn0 = 1.0 + restart;
        block = quantize(bpsk_awgn(word, ebn0, rng_), 4.0 * default_llr_scale(config_.llr_width),
                         config_.llr_width);
      }
      int64_t score = evaluate(block).value();
      for (int step = 0; step < evaluations_ / kRestarts; ++step) {
        const Variable& variable = variables_[rng_.next_u64() % variables_.size()];
        int& slot = value_of(block, variable);
        const int old_value = slot;
        slot = pick_value();
        if (slot == old_value) continue;
        const int64_t candidate = evaluate(block).value();
        if (candidate >= score) {
          score = candidate;
        } else {
          slot = old_value;
        }
      }
      std::printf("  restart %d: B0 spread %lld, compare it feeds %lld\n", restart,
                  static_cast<long long>(score / kScale), static_cast<long long>(score % kScale));
      if (score > best_score) {
        best_score = score;
        best.bits = bits;
        best.block = block;
      }
    }
    finish(best);
    return best;
  }

 private:
  static Config config_of(const Target& target) {
    Config config;
    config.num_siso = target.num_siso;
    config.window_len = target.window_len;
    config.llr_width = target.llr_width;
    return config;
  }

  // Lane's last window and the next lane's first steps, in both sequence orders
  void collect_variables() {
    const int first = lane_ * seg_len_ + seg_len_ - 2 - 8;
    const int last = std::min(job_.k, (lane_ + 1) * seg_len_ + 12);
    for (int j = first; j < last; ++j) {
      variables_.push_back({0, j});
      variables_.push_back({1, j});
      variables_.push_back({2, j});
      if (interleaver_[j] < first || interleaver_[j] >= last) variables_.push_back({0, interleaver_[j]});
    }
  }

  int pick_value() {
    const int roll = static_cast<int>(rng_.next_u64() % 8);
    switch (roll) {
      case 0: case 1: return chan_max_;
      case 2: case 3: return -chan_max_;
      case 4: return 0;
      case 5: return (chan_max_ + 1) / 2;
      case 6: return -(chan_max_ + 1) / 2;
      default: return static_cast<int>(rng_.next_u64() % (2 * chan_max_ + 1)) - chan_max_;
    }
  }

  // The decoder's half loop with the stop rules off, watching the searched lane
  Score evaluate(const ChannelBlock& block) {
    const int k = job_.k;
    const int sum_max = numerics(config_).apri_sum_max;
    auto saturate = [](int value, int limit) { return std::max(-limit, std::min(limit, value)); };
    std::vector<int> ext(k, 0), seq_sys(k), seq_apri(k), seq_par(k), seq_ext(k);
    std::vector<uint8_t> seq_hard(k);
    int tail[12];
    for (int i = 0; i < 12; ++i) tail[i] = saturate(block.tail[i], chan_max_);
    NiiState nii[2];
    Score score;
    for (int half = 0; half < 2 * (job_.iter_m1 + 1); ++half) {
      const int code = half & 1;
      for (int j = 0; j < k; ++j) {
        const int position = code ? interleaver_[j] : j;
        seq_sys[j] = saturate(block.sys[position], chan_max_);
        seq_apri[j] = half == 0 ? 0 : ext[position];
        seq_par[j] = saturate(code ? block.par2[j] : block.par1[j], chan_max_);
      }

      // The acquisition over the two-step window starts from the next lane's B0 of a half earlier
      if (half >= 2) {
        const int64_t* stored = &nii[code].lane_beta[static_cast<size_t>(lane_ + 1) * 8];
        const int j0 = (lane_ + 1) * seg_len_ - 2;
        const int a0 = saturate(seq_sys[j0] + seq_apri[j0], sum_max);
        const int a1 = saturate(seq_sys[j0 + 1] + seq_apri[j0 + 1], sum_max);
        for (int state = 0; state < 8; ++state) {
          int64_t low = INT64_MAX, high = INT64_MIN;
          for (int u0 = 0; u0 < 2; ++u0) {
            const int middle = lte_next_state(state, u0);
            for (int u1 = 0; u1 < 2; ++u1) {
              const int64_t candidate = stored[lte_next_state(middle, u1)] + u0 * a0 +
                                        lte_parity(state, u0) * seq_par[j0] + u1 * a1 +
                                        lte_parity(middle, u1) * seq_par[j0 + 1];
              low = std::min(low, candidate);
              high = std::max(high, candidate);
            }
          }
          score.feed = std::max(score.feed, high - low);
        }
      }

      HalfRequest request;
      request.k = k;
      request.p = lanes_;
      request.half = half;
      request.scale_off = job_.scale_off;
      request.sys = seq_sys.data();
      request.apri = seq_apri.data();
      request.par = seq_par.data();
      request.tail = tail + 6 * code;
      siso_.run_half(request, nii[code], seq_ext.data(), seq_hard.data());

      const int64_t* vector = &nii[code].lane_beta[static_cast<size_t>(lane_ + 1) * 8];
      score.vector =
          std::max(score.vector, *std::max_element(vector, vector + 8) - *std::min_element(vector, vector + 8));
      for (int j = 0; j < k; ++j) ext[code ? interleaver_[j] : j] = seq_ext[j];
    }
    return score;
  }

  // Limited and unlimited runs of the winner
  void finish(htd_cases::BoundCase& best) {
    best.generator = "generated by dv/model/casegen/bound_window_case.cpp (make -C dv/model cases), seed " +
                     std::to_string(kSeed) + ", " + std::to_string(evaluations_) + " evaluations";
    best.config = config_;
    best.job = job_;
    best.lane = lane_;
    const DecodeResult limited = decoder_.decode(job_, best.block, true);
    const Score score = evaluate(best.block);
    if (score.vector != limited.bounds.boundary) {
      throw std::runtime_error("the searched lane does not hold the largest boundary spread");
    }
    best.boundary_spread = limited.bounds.boundary;
    best.window_compare = score.feed;
    best.backward_spread = limited.bounds.backward;

    TurboDecoderModel unlimited_decoder(config_);
    unlimited_decoder.siso().set_boundary_limit(false);
    DecodeResult unlimited;
    try {
      unlimited = unlimited_decoder.decode(job_, best.block, true);
    } catch (const BoundViolation& violation) {
      unlimited = violation.result;
    }
    long changes = 0;
    for (size_t h = 0; h < limited.trace.size() && h < unlimited.trace.size(); ++h) {
      for (int i = 0; i < job_.k; ++i) {
        changes += limited.trace[h].ext[i] != unlimited.trace[h].ext[i];
        changes += limited.trace[h].hard[i] != unlimited.trace[h].hard[i];
      }
    }
    best.limit_changes = changes;
  }

  Target target_;
  int evaluations_;
  Config config_;
  Job job_;
  TurboDecoderModel decoder_;
  SisoArrayModel siso_;
  Rng rng_;
  int chan_max_ = 0, lanes_ = 0, seg_len_ = 0, lane_ = 0;
  std::vector<int> interleaver_;
  std::vector<Variable> variables_;
};

}  // namespace

int main(int argc, char** argv) {
  if (argc < 2) {
    std::printf("usage: %s OUTPUT_DIR [EVALUATIONS]\n", argv[0]);
    return 2;
  }
  const std::string directory = argv[1];
  const int evaluations = argc > 2 ? std::atoi(argv[2]) : 6000;
  try {
    for (const Target& target : kTargets) {
      std::printf("S=%d W=%d LLR_WIDTH=%d K=%d\n", target.num_siso, target.window_len,
                  target.llr_width, target.k);
      Searcher searcher(target, evaluations);
      const htd_cases::BoundCase best = searcher.run();
      const int delta = numerics(best.config).delta;
      std::printf("  DELTA %d, boundary spread %lld, window compare %lld, backward compares up to %lld, "
                  "%ld outputs differ without the limit\n",
                  delta, static_cast<long long>(best.boundary_spread),
                  static_cast<long long>(best.window_compare), static_cast<long long>(best.backward_spread),
                  best.limit_changes);
      htd_cases::write_case(
          directory + "/" + htd_cases::case_file_name(target.num_siso, target.window_len, target.llr_width),
          best);
    }
  } catch (const std::exception& error) {
    std::printf("error: %s\n", error.what());
    return 1;
  }
  return 0;
}
