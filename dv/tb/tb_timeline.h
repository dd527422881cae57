#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "tb_env.h"

namespace tb {

constexpr uint64_t kApbLatency = 3;   // posted write to its access cycle on an idle APB
constexpr uint64_t kSendLatency = 2;  // queued beat to the cycle it is taken

// TRIAL TIMELINE

// Runs planned steps from the per-cycle hook and records the cycle in which every input beat is
// taken and the first cycle with irq high. A planned write that misses its cycle ends the test,
// because every expectation of the trial hangs on it.
class Timeline {
 public:
  explicit Timeline(Env& env) : env_(env), start_beats_(env.beats_accepted()) {
    if (env_.irq()) throw TestFailure("irq high at the start of a trial");
    env_.set_hook([this] { tick(); });
  }
  ~Timeline() { env_.set_hook(nullptr); }
  Timeline(const Timeline&) = delete;
  Timeline& operator=(const Timeline&) = delete;

  void at(uint64_t cycle, std::function<void()> step) {
    if (cycle <= env_.cycle()) {
      throw TestFailure("step planned for cycle " + std::to_string(cycle) + " at cycle " +
                        std::to_string(env_.cycle()));
    }
    steps_.emplace(cycle, std::move(step));
  }

  // The first queued beat is taken in `cycle` while llr_tready is high.
  void send_at(uint64_t cycle, std::function<void()> send) {
    at(cycle - kSendLatency, std::move(send));
  }

  void on_take(size_t beat, std::function<void(uint64_t)> step) {
    take_steps_.emplace(beat, std::move(step));
  }

  void write_at(uint64_t cycle, uint32_t address, uint32_t data, const std::string& what) {
    ++open_;
    at(cycle - kApbLatency, [this, cycle, address, data, what] {
      env_.apb_post(true, address, data, 0xF,
                    [this, cycle, what](const Env::ApbResult& r) { landed(cycle, r, what); });
    });
  }

  void push_at(uint64_t cycle, const JobPtr& job, const std::string& what) {
    ++open_;
    at(cycle - kApbLatency, [this, cycle, job, what] {
      env_.post_push(job, [this, cycle, what](const Env::ApbResult& r) { landed(cycle, r, what); });
    });
  }

  void run(const std::function<bool()>& done) {
    env_.run_until([&] { return finished(done); }, 50000, "the planned steps of the trial");
  }

  // False when the steps and `done` are not through by cycle `limit`, so that the caller can
  // report what the input stream did
  bool run_within(const std::function<bool()>& done, uint64_t limit) {
    while (!finished(done)) {
      if (env_.cycle() >= limit) return false;
      env_.step();
    }
    return true;
  }

  const std::vector<uint64_t>& takes() const { return takes_; }
  uint64_t irq_rise() const { return irq_rise_; }

 private:
  bool finished(const std::function<bool()>& done) const {
    return steps_.empty() && take_steps_.empty() && open_ == 0 && done();
  }

  void tick() {
    while (env_.beats_accepted() - start_beats_ > takes_.size()) {
      takes_.push_back(env_.cycle());
      auto found = take_steps_.find(takes_.size() - 1);
      if (found != take_steps_.end()) {
        auto step = std::move(found->second);
        take_steps_.erase(found);
        step(env_.cycle());
      }
    }
    if (irq_rise_ == 0 && env_.irq()) irq_rise_ = env_.cycle();
    while (!steps_.empty() && steps_.begin()->first <= env_.cycle()) {
      auto step = std::move(steps_.begin()->second);
      steps_.erase(steps_.begin());
      step();
    }
  }

  void landed(uint64_t cycle, const Env::ApbResult& result, const std::string& what) {
    --open_;
    if (result.error) env_.error(what + " returned pslverr");
    if (result.cycle != cycle) {
      throw TestFailure(what + " landed in cycle " + std::to_string(result.cycle) + " instead of " +
                        std::to_string(cycle));
    }
  }

  Env& env_;
  uint64_t start_beats_;
  std::multimap<uint64_t, std::function<void()>> steps_;
  std::map<size_t, std::function<void(uint64_t)>> take_steps_;
  int open_ = 0;
  std::vector<uint64_t> takes_;
  uint64_t irq_rise_ = 0;
};

}  // namespace tb
