#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <random>
#include <unordered_map>
#include <vector>

#include "tb_sim.h"

namespace tb {

enum : unsigned { RESP_OKAY = 0, RESP_SLVERR = 2, RESP_DECERR = 3 };

struct Burst {
  uint64_t number = 0;  // bursts accepted since reset
  uint64_t addr = 0;
  unsigned beats = 0;
  unsigned resp = RESP_OKAY;
  std::vector<uint64_t> data;
};

// AXI4 write slave over a sparse 64-bit memory, with random backpressure on
// AW, W and B and error responses chosen per burst.
class AxiMem : public Agent {
 public:
  AxiMem(Sim& sim, uint64_t seed);

  uint64_t read64(uint64_t addr) const;
  void write64(uint64_t addr, uint64_t value);

  // Percent of cycles each ready or valid is held back.
  void set_backpressure(unsigned aw, unsigned w, unsigned b)
  {
    stall_aw_ = aw;
    stall_w_ = w;
    stall_b_ = b;
  }
  // Hold every channel of the port until released.
  void set_hold(bool hold) { hold_ = hold; }
  // Response chosen for each complete burst; data of a failed burst is not stored.
  std::function<unsigned(const Burst&)> inject;
  // Seen for every burst after its response is chosen.
  std::function<void(const Burst&)> observe;

  unsigned outstanding() const { return unsigned(aw_.size() + bresp_.size()) + (w_open_ ? 1u : 0u); }
  uint64_t bursts() const { return bursts_; }
  uint64_t beats() const { return beats_; }
  uint64_t errors() const { return errors_; }
  void reset();  // interconnect reset with the core

  void pre_core() override;
  void post_core() override;

 private:
  struct Aw {
    uint64_t addr;
    unsigned beats;
  };
  struct Bresp {
    unsigned resp;
    uint64_t ready_cycle;
  };

  bool stall(unsigned percent) { return hold_ || (rng_() % 100) < percent; }
  void complete();

  Sim& sim_;
  std::mt19937_64 rng_;
  unsigned stall_aw_ = 30, stall_w_ = 30, stall_b_ = 30;
  bool hold_ = false;

  std::unordered_map<uint64_t, std::vector<uint64_t>> pages_;
  std::deque<Aw> aw_;
  std::deque<std::vector<uint64_t>> w_done_;
  std::vector<uint64_t> w_cur_;
  bool w_open_ = false;
  std::deque<Bresp> bresp_;
  uint64_t bursts_ = 0, beats_ = 0, errors_ = 0;
  uint64_t reset_edges_ = 0;

  // at the edge
  bool aw_fire_ = false, w_fire_ = false, b_fire_ = false;
  bool aw_wait_ = false, w_wait_ = false;  // valid without ready: payload must hold
  uint64_t aw_addr_ = 0, w_data_ = 0;
  unsigned aw_len_ = 0;
  bool w_last_ = false;
};

}  // namespace tb
