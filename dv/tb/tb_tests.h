#pragma once

#include <functional>
#include <string>
#include <vector>

#include "tb_env.h"

namespace tb {

struct TestCase {
  std::string name;
  uint64_t watchdog;  // cycles
  std::function<void(Env&)> run;
};

std::vector<TestCase>& test_registry();

struct TestRegistration {
  TestRegistration(const char* name, uint64_t watchdog, std::function<void(Env&)> run) {
    test_registry().push_back({name, watchdog, std::move(run)});
  }
};

#define HTD_TEST(name, watchdog)                                          \
  static void test_##name(::tb::Env& env);                                \
  static ::tb::TestRegistration registration_##name(#name, watchdog, test_##name); \
  static void test_##name(::tb::Env& env)

// Length of the backward acquisition in trellis steps
constexpr int kAcqLen = 8;

// COMMON STEPS
void begin(Env& env);
Env::PollMode default_poll_mode(Env& env);  // +poll, else by seed
Descriptor make_desc(Env& env, int k, int tag);
JobPtr awgn_job(Env& env, const Descriptor& desc, double ebn0_db);
JobPtr saturated_job(Env& env, const Descriptor& desc, bool zero_data = false);
void submit_stream(Env& env, const std::vector<JobPtr>& jobs);
void good_jobs(Env& env, int count, int first_tag);
JobPtr small_job(Env& env, int tag);
void expect_abort(const JobPtr& job, bool may_decode);
void expect_input_error(const JobPtr& job);
int job_cycles(const Descriptor& desc);

// REGISTER ACCESS
uint32_t config_value();                  // CONFIG of this build
uint32_t strobe_mask(uint32_t strobe);    // bytes enabled by apb_pstrb
std::string cycle_text(long offset);      // signed cycle offset, "+3" or "-2"
void settle(Env& env);                    // every completion read, polling off, APB idle
uint32_t take_sticky(Env& env);           // sticky STATUS bits, cleared after the read
JobPtr rejected_job(Env& env, int tag);   // push that the engine rejects (K=41)

// BROKEN PACKETS
struct PacketCut {
  int beats = -1;     // beats kept from the start, every beat when negative
  int tag_from = -1;  // first beat sent with `tag`, none when negative
  int tag = 0;
  int repeats = 0;    // copies of the final kept beat sent after it
  bool last = true;   // llr_tlast on the final beat sent, clear on every other
};
int packet_beats(const Descriptor& desc);
LlrPacket cut_packet(Env& env, const JobPtr& job, const PacketCut& cut);

}  // namespace tb
