#pragma once

#include <cstdint>
#include <fstream>
#include <sstream>
#include <stdexcept>
#include <string>
#include <vector>

#include "htd_model.h"

namespace htd_cases {

struct BoundCase {
  std::string generator;  // header line
  htd_model::Config config;
  htd_model::Job job;
  std::vector<uint8_t> bits;  // data the unchanged LLRs were encoded from
  htd_model::ChannelBlock block;
  int lane = 0;                 // lane whose two-step last window was searched
  int64_t boundary_spread = 0;  // largest stored vector spread before the limit, whole job
  int64_t window_compare = 0;   // largest first compare of the window before, fed by that vector
  int64_t backward_spread = 0;  // largest backward compare spread, whole job
  long limit_changes = 0;       // extrinsics and hard bits that differ without the limit
};

inline std::string case_file_name(int num_siso, int window_len, int llr_width) {
  return "bound_window_s" + std::to_string(num_siso) + "_w" + std::to_string(window_len) + "_l" +
         std::to_string(llr_width) + ".txt";
}

inline void write_values(std::ostream& out, const char* key, const std::vector<int>& values) {
  out << key;
  for (int value : values) out << ' ' << value;
  out << '\n';
}

inline void write_case(const std::string& path, const BoundCase& c) {
  std::ofstream out(path);
  if (!out) throw std::runtime_error("cannot write " + path);
  out << "# " << c.generator << '\n';
  out << "num_siso " << c.config.num_siso << '\n';
  out << "window_len " << c.config.window_len << '\n';
  out << "llr_width " << c.config.llr_width << '\n';
  out << "k " << c.job.k << '\n';
  out << "f1 " << c.job.f1 << '\n';
  out << "f2 " << c.job.f2 << '\n';
  out << "crc_poly " << c.job.crc_poly << '\n';
  out << "iter_m1 " << c.job.iter_m1 << '\n';
  out << "stop_crc " << int(c.job.stop_crc) << '\n';
  out << "stop_agree " << int(c.job.stop_agree) << '\n';
  out << "scale_off " << int(c.job.scale_off) << '\n';
  out << "lane " << c.lane << '\n';
  out << "boundary_spread " << c.boundary_spread << '\n';
  out << "window_compare " << c.window_compare << '\n';
  out << "backward_spread " << c.backward_spread << '\n';
  out << "limit_changes " << c.limit_changes << '\n';
  out << "bits ";
  for (uint8_t bit : c.bits) out << int(bit);
  out << '\n';
  write_values(out, "sys", c.block.sys);
  write_values(out, "par1", c.block.par1);
  write_values(out, "par2", c.block.par2);
  write_values(out, "tail", std::vector<int>(c.block.tail, c.block.tail + 12));
  if (!out) throw std::runtime_error("write to " + path + " failed");
}

// Throws std::runtime_error on a missing file, key or value.
inline BoundCase read_case(const std::string& path) {
  std::ifstream in(path);
  if (!in) throw std::runtime_error("cannot open case file " + path);
  BoundCase c;
  std::string line;
  if (!std::getline(in, line) || line.rfind("# ", 0) != 0) {
    throw std::runtime_error(path + ": no generator header line");
  }
  c.generator = line.substr(2);

  unsigned seen = 0;
  const char* keys[] = {"num_siso",  "window_len", "llr_width", "k",    "f1",   "f2",
                        "crc_poly",  "iter_m1",    "stop_crc",  "stop_agree", "scale_off",
                        "lane",      "boundary_spread", "window_compare", "backward_spread", "limit_changes",
                        "bits",      "sys",        "par1",      "par2", "tail"};
  const int key_count = sizeof(keys) / sizeof(keys[0]);
  while (std::getline(in, line)) {
    if (line.empty()) continue;
    std::istringstream words(line);
    std::string key;
    words >> key;
    int index = 0;
    while (index < key_count && key != keys[index]) ++index;
    if (index == key_count) throw std::runtime_error(path + ": unknown key " + key);
    seen |= 1u << index;

    auto number = [&]() {
      long long value = 0;
      if (!(words >> value)) throw std::runtime_error(path + ": bad value for " + key);
      return value;
    };
    auto values = [&](std::vector<int>& out) {
      long long value = 0;
      while (words >> value) out.push_back(int(value));
      if (!words.eof()) throw std::runtime_error(path + ": bad value in " + key);
    };
    switch (index) {
      case 0: c.config.num_siso = int(number()); break;
      case 1: c.config.window_len = int(number()); break;
      case 2: c.config.llr_width = int(number()); break;
      case 3: c.job.k = int(number()); break;
      case 4: c.job.f1 = int(number()); break;
      case 5: c.job.f2 = int(number()); break;
      case 6: c.job.crc_poly = uint32_t(number()); break;
      case 7: c.job.iter_m1 = int(number()); break;
      case 8: c.job.stop_crc = number() != 0; break;
      case 9: c.job.stop_agree = number() != 0; break;
      case 10: c.job.scale_off = number() != 0; break;
      case 11: c.lane = int(number()); break;
      case 12: c.boundary_spread = number(); break;
      case 13: c.window_compare = number(); break;
      case 14: c.backward_spread = number(); break;
      case 15: c.limit_changes = long(number()); break;
      case 16: {
        std::string text;
        words >> text;
        for (char bit : text) {
          if (bit != '0' && bit != '1') throw std::runtime_error(path + ": bad data bit");
          c.bits.push_back(uint8_t(bit - '0'));
        }
        break;
      }
      case 17: values(c.block.sys); break;
      case 18: values(c.block.par1); break;
      case 19: values(c.block.par2); break;
      default: {
        std::vector<int> tail;
        values(tail);
        if (tail.size() != 12) throw std::runtime_error(path + ": tail needs 12 values");
        for (int i = 0; i < 12; ++i) c.block.tail[i] = tail[i];
        break;
      }
    }
  }
  if (seen != (1u << key_count) - 1) throw std::runtime_error(path + ": keys missing");
  const size_t k = size_t(c.job.k);
  if (c.bits.size() != k || c.block.sys.size() != k || c.block.par1.size() != k ||
      c.block.par2.size() != k) {
    throw std::runtime_error(path + ": a plane does not hold K values");
  }
  return c;
}

}  // namespace htd_cases
