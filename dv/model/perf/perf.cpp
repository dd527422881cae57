#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "htd_model.h"

using namespace htd_model;

namespace {

struct Options {
  std::vector<int> block_lengths = {1024, 6144};
  int blocks = 1000;
  int min_errors = 100;
  double start_db = 0.0;
  double stop_db = 2.0;
  double step_db = 0.1;
  double target_fer = 1e-2;
  int iter_m1 = 5;
  double scale = 0.0;  // zero selects the default
  bool scale_off = false;
  bool stop_crc = true;
  uint64_t seed = 1;
  Config config;
};

void usage() {
  std::printf(
      "usage: model_perf [options]\n"
      "  --k K             block length, repeatable (default 1024 and 6144)\n"
      "  --blocks N        blocks per Eb/N0 point (default 1000)\n"
      "  --min-errors E    stop a point early once both decoders have E frame errors (default 100)\n"
      "  --start DB --stop DB --step DB   Eb/N0 sweep (default 0.0 to 2.0 by 0.1)\n"
      "  --target FER      frame error rate of the comparison (default 0.01)\n"
      "  --iter-m1 N       iterations minus one (default 5)\n"
      "  --scale S         channel LLR quantizer scale (default per LLR width)\n"
      "  --scale-off       no extrinsic scaling in either decoder\n"
      "  --no-crc-stop     run every block to the iteration limit\n"
      "  --siso S --window W --width B   fixed-point configuration (default 16, 32, 6)\n"
      "  --seed N\n");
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

// Eb/N0 where the FER curve crosses the target, interpolated in log FER.
// A point without errors counts as half an error to keep the logarithm finite.
double crossing(const std::vector<double>& snr, const std::vector<int>& errors, const std::vector<int>& counts,
                double target) {
  for (size_t i = 1; i < snr.size(); ++i) {
    const double upper = static_cast<double>(errors[i - 1]) / counts[i - 1];
    const double lower = (errors[i] > 0 ? errors[i] : 0.5) / counts[i];
    if (upper >= target && lower < target) {
      const double high = std::log(upper), low = std::log(lower);
      return snr[i - 1] + (std::log(target) - high) / (low - high) * (snr[i] - snr[i - 1]);
    }
  }
  return NAN;
}

}  // namespace

int main(int argc, char** argv) {
  Options options;
  bool custom_lengths = false;
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    auto value = [&]() -> const char* {
      if (i + 1 >= argc) {
        usage();
        std::exit(2);
      }
      return argv[++i];
    };
    if (arg == "--k") {
      if (!custom_lengths) options.block_lengths.clear();
      custom_lengths = true;
      options.block_lengths.push_back(std::atoi(value()));
    } else if (arg == "--blocks") {
      options.blocks = std::atoi(value());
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
    } else if (arg == "--iter-m1") {
      options.iter_m1 = std::atoi(value());
    } else if (arg == "--scale") {
      options.scale = std::atof(value());
    } else if (arg == "--scale-off") {
      options.scale_off = true;
    } else if (arg == "--no-crc-stop") {
      options.stop_crc = false;
    } else if (arg == "--siso") {
      options.config.num_siso = std::atoi(value());
    } else if (arg == "--window") {
      options.config.window_len = std::atoi(value());
    } else if (arg == "--width") {
      options.config.llr_width = std::atoi(value());
    } else if (arg == "--seed") {
      options.seed = std::strtoull(value(), nullptr, 10);
    } else {
      usage();
      return arg == "--help" ? 0 : 2;
    }
  }
  const double scale = options.scale > 0.0 ? options.scale : default_llr_scale(options.config.llr_width);
  std::printf("S=%d W=%d LLR_WIDTH=%d scale=%.3f iterations=%d extrinsic scaling %s\n", options.config.num_siso,
              options.config.window_len, options.config.llr_width, scale, options.iter_m1 + 1,
              options.scale_off ? "off" : "0.75");

  TurboDecoderModel fixed_decoder(options.config);
  for (int k : options.block_lengths) {
    Job job;
    job.k = k;
    qpp_pair(k, options.seed, job.f1, job.f2);
    job.iter_m1 = options.iter_m1;
    job.stop_crc = options.stop_crc;
    job.stop_agree = false;
    job.scale_off = options.scale_off;

    std::vector<double> snr;
    std::vector<int> fixed_errors_at, float_errors_at, counts;
    std::printf("K=%d\n  Eb/N0   blocks  FER fixed  FER float\n", k);
    for (double ebn0 = options.start_db; ebn0 <= options.stop_db + 1e-9; ebn0 += options.step_db) {
      Rng rng(options.seed * 1000003ull + static_cast<uint64_t>(k) * 7919ull +
              static_cast<uint64_t>(std::llround(ebn0 * 1000.0 + 100000.0)));
      int fixed_errors = 0, float_errors = 0, count = 0;
      long modulo = 0;
      while (count < options.blocks && (fixed_errors < options.min_errors || float_errors < options.min_errors)) {
        const std::vector<uint8_t> bits = random_block_with_crc(k, job.crc_poly, rng);
        const FloatChannelBlock channel = bpsk_awgn(turbo_encode(bits, job.f1, job.f2), ebn0, rng);
        const DecodeResult fixed = fixed_decoder.decode(job, quantize(channel, scale, options.config.llr_width), false);
        const FloatDecodeResult floating = decode_float(job, channel);
        fixed_errors += fixed.hard != bits;
        float_errors += floating.hard != bits;
        modulo += fixed.modulo_violations;
        ++count;
      }
      snr.push_back(ebn0);
      fixed_errors_at.push_back(fixed_errors);
      float_errors_at.push_back(float_errors);
      counts.push_back(count);
      const double fixed_fer = static_cast<double>(fixed_errors) / count;
      const double float_fer = static_cast<double>(float_errors) / count;
      std::printf("  %5.2f  %6d  %9.5f  %9.5f%s\n", ebn0, count, fixed_fer, float_fer,
                  modulo ? "  modulo violations" : "");
      std::fflush(stdout);
      if (fixed_fer < options.target_fer / 4 && float_fer < options.target_fer / 4) break;
    }
    const double fixed_db = crossing(snr, fixed_errors_at, counts, options.target_fer);
    const double float_db = crossing(snr, float_errors_at, counts, options.target_fer);
    std::printf("K=%d FER %.0e at Eb/N0: fixed %.3f dB, float %.3f dB, loss %.3f dB\n", k, options.target_fer,
                fixed_db, float_db, fixed_db - float_db);
  }
  return 0;
}
