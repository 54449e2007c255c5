#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "chb_model.h"

namespace chb {

// LOOP ENGINE REGISTERS
constexpr uint32_t kLoopCfgReset = 0x00130A02;
constexpr uint32_t kLoopCn0OfsReset = 7680;
constexpr uint32_t kLoopLockReset = 0x10101000;
constexpr uint32_t kLoopCn0CfgReset = 0x00051A00;
constexpr uint32_t kLoopBsyncReset = 16;

enum LoopCoef : int { kC0 = 0, kC1, kC2, kF0, kF1, kD0, kD1, kAid };

struct LoopChannelRegs {
  uint32_t cfg = kLoopCfgReset;
  uint32_t cn0_ofs = kLoopCn0OfsReset;
  std::array<uint32_t, 8> coef{}; // 15:0 mantissa, 21:16 shift
};

// One update with its record, as the engine produces it from a dump
struct LoopRecord {
  int channel = 0;
  uint32_t stream = 0;      // of the dump; not in the record, but its samples are in the stream's index
  uint32_t generation = 0;
  bool first = false;
  bool phase_lock = false;
  bool code_lock = false;
  bool refused = false;
  bool freewheel = false;
  bool dropped = false;     // update dropped by a stream break or an overrun stop
  uint64_t dump_sample = 0; // X
  uint64_t update_sample = 0; // X + LOOP_DELAY modulo 2^48
  int32_t carr_rate = 0;
  uint32_t code_rate = 0;
  uint32_t cn0 = 0;
  uint32_t bit_offset = 0;
  bool bit_valid = false;
  bool clipped = false;
  int32_t e_phase = 0;
  int32_t e_freq = 0;
  int32_t e_code = 0;
  bool lock_lost = false; // this dump lost code lock
};

std::vector<uint64_t> loop_record(const LoopRecord& rec, uint32_t ring_seq, uint64_t origin = 0);
bool decode_loop_record(const std::vector<uint64_t>& words, LoopRecord& rec, uint64_t origin = 0);

constexpr uint32_t kSignHistory = 1024;

struct SecondarySearch {
  bool valid = false;
  bool tie = false;
  uint32_t offset = 0; // k
  int32_t score = 0;   // M(k)
  uint32_t newest_sec = 0;
  uint32_t count = 0;  // hc

  uint32_t status() const;  // LOOP_SS_STATUS with done set
  uint32_t info() const;    // LOOP_SS_INFO
};

// Per-channel state of the engine, cleared by a dump with first set
struct LoopState {
  bool seen = false;
  uint32_t n = 0;
  uint32_t mean_len = 1;
  std::deque<uint64_t> prompt;
  int32_t ip0 = 0, qp0 = 0;
  int64_t f = 0, g3 = 0, h = 0;
  int32_t rc0 = 0;
  uint32_t phase_cnt = 0, code_cnt = 0;
  bool phase_lock = false, code_lock = false, freewheel = false;
  int64_t a_p = 0, a_n = 0;
  std::array<uint32_t, 32> bins{};
  uint32_t ph = 0, best = 0, bcnt = 0, second = 0;
  bool bit_valid = false;
  int prev_sign = 0;
  // Every sign and secondary index since the dump with first set, oldest
  // first, so that a search can be replayed at any dump boundary
  std::vector<uint8_t> signs;
  std::vector<uint32_t> secs;
  // LOOP_STATUS
  uint32_t cn0 = 0;
  bool lock_lost = false;
  bool refused = false;
};

// Bit-exact loop engine of the interface specification
class LoopEngine {
 public:
  LoopEngine();

  // Register file (offsets from 0x0800)
  void write(uint32_t addr, uint32_t value);
  uint32_t read(uint32_t addr) const;
  LoopChannelRegs& regs(int ch) { return regs_[ch & 63]; }
  void set_delay(uint32_t samples) { delay_ = samples & 0xFFFF; }
  uint32_t delay() const { return delay_; }
  uint32_t lock_reg = kLoopLockReset;
  uint32_t cn0_cfg = kLoopCn0CfgReset;
  uint32_t bsync = kLoopBsyncReset;

  // Processes one dump; the caller judges the update and sets refused
  LoopRecord process(const Dump& dump);
  void note_refused(int ch) { state_[ch & 63].refused = true; }
  const LoopState& state(int ch) const { return state_[ch & 63]; }
  uint32_t status(int ch) const;
  // Search over the snapshot taken after the channel's dumps-th dump since
  // its first (0: the newest), against the secondary chips code[0..SL-1]
  SecondarySearch search(int ch, const std::vector<uint8_t>& code, uint32_t dumps = 0) const;
  uint32_t dumps_since_first(int ch) const { return uint32_t(state_[ch & 63].signs.size()); }

  // Records in production order (the model fills it as it closes dumps)
  std::deque<LoopRecord> records;

  // Single steps, exposed for self-tests
  static int32_t prescale(int32_t v, uint32_t shift, bool& clipped);
  static int32_t cordic(int64_t x, int64_t y, bool four_quadrant, bool& clipped);
  static int64_t term(int32_t e, uint32_t coef);
  static int32_t lg(uint64_t v);

 private:
  std::array<LoopChannelRegs, kChannels> regs_;
  std::array<LoopState, kChannels> state_;
  uint32_t delay_ = 1024;
};

}  // namespace chb
