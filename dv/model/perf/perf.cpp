#include <algorithm>
#include <atomic>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <memory>
#include <string>
#include <thread>
#include <vector>

#include "htd_model.h"

using namespace htd_model;

namespace {

struct Variant {
  std::string name = "default";
  Config config;
  double scale = 0.0;  // zero selects the default
};

struct Options {
  std::vector<int> block_lengths = {1024, 6144};
  int max_blocks = 20000;
  int min_errors = 100;
  double start_db = 0.0;
  double stop_db = 2.0;
  double step_db = 0.05;
  double target_fer = 1e-2;
  double max_loss = 0.15;
  int iter_m1 = 5;
  bool scale_off = false;
  bool stop_crc = true;
  uint64_t seed = 1;
  int threads = 1;
  int batch = 16;
  std::vector<Variant> variants;
};

void usage() {
  std::printf(
      "usage: model_perf [options] [--variant NAME [variant options]]...\n"
      "  --k K             block length, repeatable (default 1024 and 6144)\n"
      "  --blocks N        most blocks per Eb/N0 point and decoder (default 20000)\n"
      "  --min-errors E    end a decoder's point at E frame errors (default 100)\n"
      "  --start DB --stop DB --step DB   Eb/N0 grid (default 0.0 to 2.0 by 0.05)\n"
      "  --target FER      frame error rate of the comparison (default 0.01)\n"
      "  --max-loss DB     largest loss of a variant at the target (default 0.15)\n"
      "  --iter-m1 N       iterations minus one (default 5)\n"
      "  --scale-off       no extrinsic scaling in either decoder\n"
      "  --no-crc-stop     run every block to the iteration limit\n"
      "  --seed N          noise and data seed (default 1)\n"
      "  --threads N       worker threads (default 1), results do not depend on it\n"
      "variant options, before the first --variant they set the base of every variant:\n"
      "  --scale S         channel LLR quantizer scale (default per LLR width)\n"
      "  --siso S --window W --width B   fixed-point configuration (default 16, 32, 6)\n"
      "  --no-apri-sat     A = sys + La without saturation\n"
      "  --ext-max N       extrinsic saturation (default 127)\n"
      "  --no-ext-sat      no extrinsic saturation\n"
      "  --ext-frac-bits F keep F more LSBs on La, Le and the metrics (0 to 8)\n"
      "  --rounding R      0.75 rounding: half-up (default), half-away, floor, to-zero\n"
      "  --wide-metrics    start metrics far beyond any path cost instead of IMPOSSIBLE\n"
      "  --tail-exact      tail start far beyond any path cost instead of IMPOSSIBLE\n"
      "  --ext-from-sum    Le = Lambda - (sys + La), never the saturated A\n"
      "  --acquisition-len A  backward acquisition over A trellis steps (default 8)\n"
      "  --no-acquisition  window ends start from the stored window-start vectors\n"
      "  --first-exact     with --no-acquisition, boundary values of halves 0 and 1 from whole-block\n"
      "                    recursions\n"
      "  --first-acquire G with --no-acquisition, boundary values of halves 0 and 1 from G-step\n"
      "                    recursions started at zero\n"
      "  --no-first-lane-start keep the zero forward start of lanes in halves 0 and 1\n");
}

// Pairs of QPP parameters for the default block lengths
void qpp_pair(int k, uint64_t seed, int& f1, int& f2) {
  if (k == 1024) {
    f1 = 31;
    f2 = 64;
  } else if (k == 6144) {
    f1 = 263;
    f2 = 480;
  } else if (k == 40) {
    f1 = 3;
    f2 = 10;
  } else {
    find_qpp_pair(k, seed, f1, f2);
  }
}

uint64_t mix(uint64_t x) {
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

// Every block has its own generator, so a point does not depend on the thread count
uint64_t block_seed(uint64_t seed, int k, long point_mdb, long index) {
  return mix(mix(mix(mix(seed) ^ static_cast<uint64_t>(k)) ^ static_cast<uint64_t>(point_mdb + 1000000)) ^
             static_cast<uint64_t>(index));
}

struct Curve {
  std::vector<double> snr;
  std::vector<long> errors, counts;
  bool finished = false;
  long modulo_violations = 0;
  long range_violations = 0;
  long bound_blocks = 0;
};

struct Crossing {
  double db = NAN;
  long upper_errors = 0, lower_errors = 0;
};

// log FER is taken as linear in dB between the last point at or above the
// target and the first point below it. A point without errors counts as half
// an error to keep the logarithm finite.
Crossing crossing(const Curve& curve, double target) {
  Crossing result;
  for (size_t i = 1; i < curve.snr.size(); ++i) {
    const double upper = static_cast<double>(curve.errors[i - 1]) / curve.counts[i - 1];
    const double lower = (curve.errors[i] > 0 ? curve.errors[i] : 0.5) / curve.counts[i];
    if (upper >= target && lower < target) {
      const double high = std::log(upper), low = std::log(lower);
      result.db = curve.snr[i - 1] + (std::log(target) - high) / (low - high) * (curve.snr[i] - curve.snr[i - 1]);
      result.upper_errors = curve.errors[i - 1];
      result.lower_errors = curve.errors[i];
    }
  }
  return result;
}

bool parse_variant_option(const std::string& arg, const std::function<const char*()>& value, Variant& variant) {
  NumericsOptions& numerics_options = variant.config.options;
  if (arg == "--scale") {
    variant.scale = std::atof(value());
  } else if (arg == "--siso") {
    variant.config.num_siso = std::atoi(value());
  } else if (arg == "--window") {
    variant.config.window_len = std::atoi(value());
  } else if (arg == "--width") {
    variant.config.llr_width = std::atoi(value());
  } else if (arg == "--no-apri-sat") {
    numerics_options.saturate_apri = false;
  } else if (arg == "--ext-max") {
    numerics_options.ext_max = std::atoi(value());
  } else if (arg == "--no-ext-sat") {
    numerics_options.ext_max = UNBOUNDED;
  } else if (arg == "--ext-frac-bits") {
    numerics_options.ext_fraction_bits = std::atoi(value());
  } else if (arg == "--rounding") {
    const std::string mode = value();
    if (mode == "half-up") {
      numerics_options.ext_rounding = ROUND_HALF_UP;
    } else if (mode == "half-away") {
      numerics_options.ext_rounding = ROUND_HALF_AWAY;
    } else if (mode == "floor") {
      numerics_options.ext_rounding = ROUND_FLOOR;
    } else if (mode == "to-zero") {
      numerics_options.ext_rounding = ROUND_TO_ZERO;
    } else {
      std::fprintf(stderr, "unknown rounding %s\n", mode.c_str());
      std::exit(2);
    }
  } else if (arg == "--wide-metrics") {
    numerics_options.finite_impossible = false;
    numerics_options.tail_impossible = false;
  } else if (arg == "--tail-exact") {
    numerics_options.tail_impossible = false;
  } else if (arg == "--first-exact") {
    numerics_options.first_boundary = FIRST_EXACT;
  } else if (arg == "--first-acquire") {
    numerics_options.first_boundary = FIRST_ACQUIRE;
    numerics_options.acquisition_len = std::atoi(value());
  } else if (arg == "--acquisition-len") {
    numerics_options.acquisition_len = std::atoi(value());
  } else if (arg == "--no-acquisition") {
    numerics_options.acquisition = false;
  } else if (arg == "--no-first-lane-start") {
    numerics_options.first_lane_start = false;
  } else if (arg == "--ext-from-sum") {
    numerics_options.extrinsic_from_sum = true;
  } else {
    return false;
  }
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  Options options;
  Variant base;
  bool custom_lengths = false;
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    const std::function<const char*()> value = [&]() -> const char* {
      if (i + 1 >= argc) {
        usage();
        std::exit(2);
      }
      return argv[++i];
    };
    Variant& target = options.variants.empty() ? base : options.variants.back();
    if (arg == "--variant") {
      Variant variant = base;
      variant.name = value();
      options.variants.push_back(variant);
    } else if (parse_variant_option(arg, value, target)) {
    } else if (arg == "--k") {
      if (!custom_lengths) options.block_lengths.clear();
      custom_lengths = true;
      options.block_lengths.push_back(std::atoi(value()));
    } else if (arg == "--blocks") {
      options.max_blocks = std::atoi(value());
    } else if (arg == "--min-errors") {
      options.min_errors = std::atoi(value());
    } else if (arg == "--start") {
      options.start_db = std::atof(value());
    } else if (arg == "--stop") {
      options.stop_db = std::atof(value());
    } else if (arg == "--step") {
      options.step_db = std::atof(value());
    } else if (arg == "--target") {
      options.target_fer = std::atof(value());
    } else if (arg == "--max-loss") {
      options.max_loss = std::atof(value());
    } else if (arg == "--iter-m1") {
      options.iter_m1 = std::atoi(value());
    } else if (arg == "--scale-off") {
      options.scale_off = true;
    } else if (arg == "--no-crc-stop") {
      options.stop_crc = false;
    } else if (arg == "--seed") {
      options.seed = std::strtoull(value(), nullptr, 10);
    } else if (arg == "--threads") {
      options.threads = std::max(1, std::atoi(value()));
    } else {
      usage();
      return arg == "--help" ? 0 : 2;
    }
  }
  if (options.variants.empty()) options.variants.push_back(base);
  for (Variant& variant : options.variants) {
    if (variant.scale <= 0.0) variant.scale = default_llr_scale(variant.config.llr_width);
    try {
      SisoArrayModel checked(variant.config);
    } catch (const std::invalid_argument& error) {
      std::fprintf(stderr, "variant %s: %s\n", variant.name.c_str(), error.what());
      return 2;
    }
  }

  const long start_mdb = std::lround(options.start_db * 1000.0);
  const long stop_mdb = std::lround(options.stop_db * 1000.0);
  const long step_mdb = std::max(1L, std::lround(options.step_db * 1000.0));
  const int variants = static_cast<int>(options.variants.size());
  const int decoders = variants + 1;  // the floating-point decoder is the last
  std::printf(
      "seed %llu, %d iterations, extrinsic scaling %s, %d threads, %d errors or at most %d blocks per point, "
      "loss limit %.3f dB\n",
      static_cast<unsigned long long>(options.seed), options.iter_m1 + 1, options.scale_off ? "off" : "0.75",
      options.threads, options.min_errors, options.max_blocks, options.max_loss);
  for (const Variant& variant : options.variants) {
    const NumericsOptions& n = variant.config.options;
    std::printf(
        "variant %s: S=%d W=%d LLR_WIDTH=%d scale=%.3f apri_sat=%d ext_max=%d ext_frac_bits=%d rounding=%d "
        "finite_impossible=%d tail_impossible=%d ext_from_sum=%d acquisition=%d acquisition_len=%d "
        "first_boundary=%d first_lane_start=%d\n",
        variant.name.c_str(), variant.config.num_siso, variant.config.window_len, variant.config.llr_width,
        variant.scale, n.saturate_apri, n.ext_max, n.ext_fraction_bits, n.ext_rounding, n.finite_impossible,
        n.tail_impossible, n.extrinsic_from_sum, n.acquisition, n.acquisition_len, n.first_boundary,
        n.first_lane_start);
  }

  // Every failure is one line on stderr, and the report goes on
  int failures = 0;
  auto fail = [&](int k, const std::string& name, const char* format, auto... values) {
    std::fflush(stdout);
    std::fprintf(stderr, "FAIL K=%d seed=%llu %s: ", k, static_cast<unsigned long long>(options.seed), name.c_str());
    std::fprintf(stderr, format, values...);
    std::fprintf(stderr, "\n");
    ++failures;
  };

  for (int k : options.block_lengths) {
    Job job;
    job.k = k;
    qpp_pair(k, options.seed, job.f1, job.f2);
    job.iter_m1 = options.iter_m1;
    job.stop_crc = options.stop_crc;
    job.stop_agree = false;
    job.scale_off = options.scale_off;

    // One fixed-point model per thread and variant
    std::vector<std::vector<std::unique_ptr<TurboDecoderModel>>> models(options.threads);
    for (auto& row : models) {
      for (const Variant& variant : options.variants) row.emplace_back(new TurboDecoderModel(variant.config));
    }

    std::vector<Curve> curves(decoders);
    std::printf("K=%d  Eb/N0, then errors/blocks per decoder:", k);
    for (const Variant& variant : options.variants) std::printf(" %s", variant.name.c_str());
    std::printf(" float\n");

    for (long point_mdb = start_mdb; point_mdb <= stop_mdb; point_mdb += step_mdb) {
      const double ebn0 = point_mdb / 1000.0;
      std::vector<long> errors(decoders, 0), counts(decoders, 0), modulo(decoders, 0), range(decoders, 0),
          bound(decoders, 0);
      std::vector<char> done(decoders, 0);
      for (int d = 0; d < decoders; ++d) done[d] = curves[d].finished;
      if (std::all_of(done.begin(), done.end(), [](char flag) { return flag != 0; })) break;

      // Batches of blocks are decoded in parallel and counted in block order
      const int batch = options.batch * options.threads;
      std::vector<char> frame_error(static_cast<size_t>(batch) * decoders);
      std::vector<long> block_modulo(static_cast<size_t>(batch) * decoders), block_range(frame_error.size());
      std::vector<char> block_bound(frame_error.size());
      long next_index = 0;
      while (!std::all_of(done.begin(), done.end(), [](char flag) { return flag != 0; })) {
        std::atomic<int> cursor(0);
        auto work = [&](int thread) {
          for (int slot = cursor++; slot < batch; slot = cursor++) {
            Rng rng(block_seed(options.seed, k, point_mdb, next_index + slot));
            const std::vector<uint8_t> bits = random_block_with_crc(k, job.crc_poly, rng);
            const FloatChannelBlock channel = bpsk_awgn(turbo_encode(bits, job.f1, job.f2), ebn0, rng);
            for (int d = 0; d < variants; ++d) {
              if (done[d]) continue;
              const Variant& variant = options.variants[d];
              const size_t at = static_cast<size_t>(slot) * decoders + d;
              const ChannelBlock quantized = quantize(channel, variant.scale, variant.config.llr_width);
              DecodeResult fixed;
              block_bound[at] = 0;

              // A spread above its bound throws after the job, which is then counted as decoded
              try {
                fixed = models[thread][d]->decode(job, quantized, false);
              } catch (const BoundViolation& error) {
                fixed = error.result;
                block_bound[at] = 1;
              }
              frame_error[at] = fixed.hard != bits;
              block_modulo[at] = fixed.modulo_violations;
              block_range[at] = fixed.range_violations;
            }
            if (!done[variants]) {
              frame_error[static_cast<size_t>(slot) * decoders + variants] = decode_float(job, channel).hard != bits;
            }
          }
        };
        std::vector<std::thread> pool;
        for (int t = 1; t < options.threads; ++t) pool.emplace_back(work, t);
        work(0);
        for (std::thread& thread : pool) thread.join();

        for (int d = 0; d < decoders; ++d) {
          for (int slot = 0; slot < batch && !done[d]; ++slot) {
            const size_t at = static_cast<size_t>(slot) * decoders + d;
            errors[d] += frame_error[at];
            modulo[d] += block_modulo[at];
            range[d] += block_range[at];
            bound[d] += block_bound[at];
            ++counts[d];
            if (errors[d] >= options.min_errors || counts[d] >= options.max_blocks) done[d] = 1;
          }
        }
        next_index += batch;
      }

      std::printf("  %5.2f", ebn0);
      for (int d = 0; d < decoders; ++d) {
        Curve& curve = curves[d];
        if (curve.finished) {
          std::printf("  %13s", "-");
          continue;
        }
        curve.snr.push_back(ebn0);
        curve.errors.push_back(errors[d]);
        curve.counts.push_back(counts[d]);
        curve.modulo_violations += modulo[d];
        curve.range_violations += range[d];
        curve.bound_blocks += bound[d];
        std::printf("  %5ld/%-7ld", errors[d], counts[d]);
        if (static_cast<double>(errors[d]) / counts[d] < options.target_fer) curve.finished = true;
      }
      std::printf("\n");
      std::fflush(stdout);
    }

    // CROSSINGS AND CHECKS
    auto report = [&](const std::string& name, const Crossing& result) {
      std::printf("K=%d seed=%llu %s: ", k, static_cast<unsigned long long>(options.seed), name.c_str());
      if (std::isnan(result.db)) {
        std::printf("FER %g not crossed between %.2f and %.2f dB", options.target_fer, options.start_db,
                    options.stop_db);
      } else {
        std::printf("%.3f dB (bracket errors %ld, %ld%s)", result.db, result.upper_errors, result.lower_errors,
                    std::min(result.upper_errors, result.lower_errors) < options.min_errors ? ", below the minimum"
                                                                                            : "");
      }
    };
    auto check = [&](const std::string& name, const Crossing& result) {
      if (std::isnan(result.db)) {
        fail(k, name, "FER %g not crossed between %.2f and %.2f dB", options.target_fer, options.start_db,
             options.stop_db);
      } else if (std::min(result.upper_errors, result.lower_errors) < options.min_errors) {
        fail(k, name, "crossing bracketed by %ld and %ld errors, below the minimum of %d", result.upper_errors,
             result.lower_errors, options.min_errors);
      }
    };

    const Crossing reference = crossing(curves[variants], options.target_fer);
    report("float", reference);
    std::printf("\n");
    std::vector<Crossing> fixed(variants);
    for (int d = 0; d < variants; ++d) {
      fixed[d] = crossing(curves[d], options.target_fer);
      report(options.variants[d].name, fixed[d]);
      std::printf(", loss %.3f dB, modulo violations %ld, range violations %ld, blocks above a spread bound %ld\n",
                  fixed[d].db - reference.db, curves[d].modulo_violations, curves[d].range_violations,
                  curves[d].bound_blocks);
    }
    std::fflush(stdout);

    check("float", reference);
    for (int d = 0; d < variants; ++d) {
      const std::string& name = options.variants[d].name;
      const Curve& curve = curves[d];
      check(name, fixed[d]);
      const double loss = fixed[d].db - reference.db;
      if (loss > options.max_loss) {
        fail(k, name, "loss %.3f dB above the limit of %.3f dB", loss, options.max_loss);
      }
      if (curve.modulo_violations != 0 || curve.range_violations != 0) {
        fail(k, name, "%ld modulo and %ld range violations", curve.modulo_violations, curve.range_violations);
      }
      if (curve.bound_blocks != 0) {
        fail(k, name, "%ld blocks with a metric spread above its bound", curve.bound_blocks);
      }
    }
  }
  return failures != 0 ? 1 : 0;
}
