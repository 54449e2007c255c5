#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <random>
#include <vector>

#include "tb_sim.h"

namespace tb {

struct PinSample {
  std::array<int8_t, NUM_STREAMS> i{};
  std::array<int8_t, NUM_STREAMS> q{};
  std::array<int8_t, 2> wide_i{};  // wide samples 2n and 2n + 1
  std::array<int8_t, 2> wide_q{};
};

// Drives the sample pins. Sample n of a run is taken at the n-th rising edge
// with o_smp_run high, so the source is asked for index n just before it.
class SampleDriver : public Agent {
 public:
  using Source = std::function<PinSample(uint64_t index)>;

  SampleDriver(Sim& sim, uint64_t seed);

  void set_source(Source source) { source_ = std::move(source); }
  // Samples taken in the current run, and the instant of sample 0.
  uint64_t taken() const { return taken_; }
  bool running() const { return running_; }
  uint64_t run_start_ps() const { return run_start_ps_; }
  unsigned runs() const { return runs_; }
  // Edge times at which o_smp_run was first seen high or low
  const std::vector<std::pair<uint64_t, bool>>& transitions() const { return transitions_; }
  // Instant of a sample of the current run, in ps.
  double instant_ps(double index) const { return double(run_start_ps_) + index * double(sim_.clocks().smp_ps); }

  void set_reset(bool asserted);

  void pre_smp() override;
  void post_smp() override;

 private:
  void drive();

  Sim& sim_;
  std::mt19937_64 rng_;
  std::mt19937_64 wide_rng_;
  Source source_;
  bool running_ = false;
  uint64_t taken_ = 0;
  uint64_t run_start_ps_ = 0;
  unsigned runs_ = 0;
  std::vector<std::pair<uint64_t, bool>> transitions_;
};

// Records every rising edge of o_pps and its width in core cycles.
class PpsMonitor : public Agent {
 public:
  explicit PpsMonitor(Sim& sim) : sim_(sim) {}
  struct Edge {
    uint64_t time_ps;
    uint64_t cycle;
    uint64_t width = 0;
  };
  const std::vector<Edge>& edges() const { return edges_; }
  void clear() { edges_.clear(); }
  void post_core() override;

 private:
  Sim& sim_;
  bool level_ = false;
  std::vector<Edge> edges_;
};

}  // namespace tb
