#pragma once

#include <cstdint>
#include <functional>
#include <memory>
#include <queue>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vchb_top.h"
#include "verilated.h"

#ifndef TB_NUM_STREAMS
#define TB_NUM_STREAMS 2
#endif
// The build's HAS_WIDE, and whether the top has the wide pins at all
#ifndef TB_HAS_WIDE
#define TB_HAS_WIDE 0
#endif
#ifndef TB_WIDE_PORTS
#define TB_WIDE_PORTS 0
#endif

namespace tb {

constexpr int NUM_STREAMS = TB_NUM_STREAMS;
constexpr bool HAS_WIDE = TB_HAS_WIDE != 0;

struct Fatal : std::runtime_error {
  using std::runtime_error::runtime_error;
};

std::string strf(const char* fmt, ...) __attribute__((format(printf, 1, 2)));

// Harness parts that act on clock edges. pre_* runs before the edge with the
// inputs as they were sampled, post_* right after it to drive new inputs.
class Agent {
 public:
  virtual ~Agent() = default;
  virtual void pre_core() {}
  virtual void post_core() {}
  virtual void pre_smp() {}
  virtual void post_smp() {}
};

struct ClockConfig {
  uint64_t core_ps = 2500;
  uint64_t smp_ps = 15274;
  uint64_t smp_phase_ps = 0;  // first sample-clock rising edge
};

class Sim {
 public:
  Sim(const ClockConfig& clocks, uint64_t seed, const std::vector<std::string>& plusargs);
  ~Sim();

  Vchb_top& top() { return *top_; }
  const ClockConfig& clocks() const { return clocks_; }

  void add(Agent* agent) { agents_.push_back(agent); }

  // Advance to just after the next core rising edge.
  void step();
  void cycles(uint64_t n);
  // Step until pred holds; a limit of zero uses the watchdog alone.
  void wait_until(const std::function<bool()>& pred, uint64_t limit, const std::string& what);

  // Callback at an absolute simulated time between clock edges.
  void at(uint64_t time_ps, std::function<void()> action);

  uint64_t now_ps() const { return now_ps_; }
  uint64_t core_cycle() const { return core_cycle_; }
  uint64_t smp_edges() const { return smp_edges_; }
  uint64_t last_core_edge_ps() const { return last_core_edge_ps_; }
  uint64_t last_smp_edge_ps() const { return last_smp_edge_ps_; }

  // Watchdog on core cycles since the last kick.
  void set_watchdog(uint64_t limit) { watchdog_limit_ = limit; }
  void kick() { watchdog_mark_ = core_cycle_; }

  void finish();

 private:
  struct Timed {
    uint64_t time_ps;
    uint64_t order;
    std::function<void()> action;
    bool operator>(const Timed& other) const
    {
      return time_ps != other.time_ps ? time_ps > other.time_ps : order > other.order;
    }
  };

  void advance();

  ClockConfig clocks_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vchb_top> top_;
  std::vector<Agent*> agents_;
  std::priority_queue<Timed, std::vector<Timed>, std::greater<Timed>> timed_;
  uint64_t timed_order_ = 0;

  uint64_t now_ps_ = 0;
  uint64_t core_next_ps_ = 0;
  uint64_t smp_next_ps_ = 0;
  bool core_level_ = false;
  bool smp_level_ = false;
  uint64_t core_cycle_ = 0;
  uint64_t smp_edges_ = 0;
  uint64_t last_core_edge_ps_ = 0;
  uint64_t last_smp_edge_ps_ = 0;
  uint64_t watchdog_limit_ = 2000000;
  uint64_t watchdog_mark_ = 0;
};

}  // namespace tb
