#pragma once

#include <cstdint>
#include <random>

#include "tb_sim.h"

namespace tb {

// AXI4-Lite master with random valid and ready delays. One access at a time.
class AxilDriver : public Agent {
 public:
  AxilDriver(Sim& sim, uint64_t seed);

  uint32_t read(uint32_t addr);
  void write(uint32_t addr, uint32_t data);

  // Start an access without waiting; with no_delay the valids rise at once.
  void begin_read(uint32_t addr, bool no_delay = false);
  void begin_write(uint32_t addr, uint32_t data, bool no_delay = false);
  bool busy() const { return state_ != State::idle; }
  uint32_t rdata() const { return rdata_; }
  // Core cycle at which the address handshake of the last access happened.
  uint64_t accept_cycle() const { return accept_cycle_; }
  void wait_done(const char* what);

  // Percent of cycles each valid or ready is held back.
  void set_stall(unsigned percent) { stall_percent_ = percent; }
  uint64_t accesses() const { return accesses_; }
  void abandon();  // core reset: drop the access in flight

  void pre_core() override;
  void post_core() override;

 private:
  enum class State { idle, read, write };

  bool stall() { return (rng_() % 100) < stall_percent_; }

  Sim& sim_;
  std::mt19937_64 rng_;
  unsigned stall_percent_ = 30;
  State state_ = State::idle;
  uint32_t addr_ = 0;
  uint32_t wdata_ = 0;
  uint32_t rdata_ = 0;
  bool addr_done_ = false;
  bool data_done_ = false;
  uint64_t accept_cycle_ = 0;
  uint64_t accesses_ = 0;
  uint64_t reset_edges_ = 0;

  // handshakes seen at the edge
  bool aw_fire_ = false, w_fire_ = false, b_fire_ = false, ar_fire_ = false, r_fire_ = false;
  uint32_t r_seen_ = 0;
  unsigned b_resp_ = 0, r_resp_ = 0;
};

}  // namespace tb
