#include <chrono>
#include <cstdio>
#include <exception>

#include "tb_tests.h"
#include "verilated.h"

namespace tb {

std::vector<TestCase>& test_registry() {
  static std::vector<TestCase> registry;
  return registry;
}

}  // namespace tb

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  tb::Env env(argc, argv);
  const std::string name = env.plusarg_str("test", "");

  const tb::TestCase* selected = nullptr;
  for (const auto& test : tb::test_registry()) {
    if (test.name == name) selected = &test;
  }
  if (!selected) {
    std::printf("unknown test '%s', known tests:\n", name.c_str());
    for (const auto& test : tb::test_registry()) std::printf("  %s\n", test.name.c_str());
    return 2;
  }

  const auto start = std::chrono::steady_clock::now();
  const long watchdog = env.plusarg_int("watchdog", long(selected->watchdog));
  try {
    env.set_watchdog(uint64_t(watchdog));
    selected->run(env);
  } catch (const tb::TestFailure& failure) {
    env.error(failure.what());
  } catch (const std::exception& exception) {
    env.error(std::string("exception: ") + exception.what());
  }
  const double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();

  if (env.errors() == 0) {
    std::printf("PASS %s seed=%llu cycles=%llu time=%.1fs\n", name.c_str(),
                (unsigned long long)env.seed(), (unsigned long long)env.cycle(), seconds);
    return 0;
  }
  std::printf("FAIL %s seed=%llu cycles=%llu time=%.1fs errors=%d: %s\n", name.c_str(),
              (unsigned long long)env.seed(), (unsigned long long)env.cycle(), seconds,
              env.errors(), env.first_error().c_str());
  return 1;
}
