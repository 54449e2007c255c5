#pragma once

#include <array>
#include <cmath>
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

// Coefficient word m * 2^-s with a 16-bit mantissa
inline uint32_t loop_coef(double value)
{
  if (value == 0.0) return 0;
  int s = 0;
  while (s < 63 && std::fabs(value) * std::ldexp(1.0, s + 1) < 32767.0) s++;
  long m = std::lround(value * std::ldexp(1.0, s));
  return uint32_t(m & 0xFFFF) | (uint32_t(s) << 16);
}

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
  uint32_t vec_mode = 0;  // CH_CFG.vec as read for the dump
  bool set_used = false;
  uint32_t slot = 0;
  bool stale = false;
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

// VECTOR TRACKING
constexpr uint32_t kVecAgeReset = 2618816;
constexpr uint32_t kVecSlots = 4;

enum VecOutcome : uint32_t { kVecAccepted = 0, kVecLate = 1, kVecStream = 2, kVecFull = 3, kVecBusy = 4 };

// One channel's words of the geometry table
struct VecGeometry {
  int32_t bc = 0;  // carrier base rate
  uint32_t bp = 0; // code base rate
  int32_t sc = 0;  // carrier base slope
  int32_t sp = 0;  // code base slope
  std::array<int32_t, 4> g{};

  uint32_t word(uint32_t k) const;
  void set_word(uint32_t k, uint32_t value);
};

// Common state, or the shadow a commit takes of it
struct VecCommon {
  std::array<int32_t, 4> rate{};  // V
  std::array<int32_t, 4> slope{}; // W
  std::array<int32_t, 4> code{};  // Q
};

// One channel's row of a set
struct VecRow {
  int64_t r0c = 0; // prediction units
  int32_t r1c = 0; // slope units
  int64_t r0p = 0;
  int32_t r1p = 0;
  uint32_t generation = 0;
  bool wide = false;
};

struct VecSet {
  uint64_t number = 0; // commits accepted since the core reset, from 0
  uint32_t slot = 0;
  uint64_t s = 0;
  bool swept = false;   // the sweep has ended, as far as the caller knows
  bool aborted = false;
  bool retired = false; // retired or cleared, so it may be freed at any time
  bool cleared = false; // by a stream break
  std::array<VecRow, kChannels> rows{};
};

// What the engine takes from the rest of the block at a commit. TIME_NOW is
// given as bounds for a caller that cannot name the cycle of the judgment.
struct VecCommitContext {
  bool time_valid = true;
  uint64_t time_now_min = 0;
  uint64_t time_now_max = 0;
  std::array<uint32_t, kChannels> generation{};
  std::array<uint32_t, kChannels> stream{}; // of the start that gave the generation
};

struct VecPrediction {
  bool found = false;  // a held set has S' at or before Y
  bool usable = false;
  uint32_t slot = 0;   // of the set found
  uint64_t age = 0;    // t
  bool stale = false;
  int64_t carr = 0;    // Pc
  int64_t code = 0;    // Pp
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
  bool residual = false; // r: F holds the residual of the carrier rate
  int64_t last_pred = 0; // Pl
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

  // Processes one dump; the caller judges the update and sets refused.
  // A set cleared by a break stays in use until vec_free(), because a dump
  // of a later start never holds its generation. A dump that waited for a
  // sweep the break aborted is therefore processed after vec_break().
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

  // Vector tracking. The model cannot see the sweep end or a set being
  // freed, so it holds a set until vec_free() and counts a sweep as running
  // until vec_sweep_done() or a commit outcome says otherwise. An outcome
  // that depends on such timing shows as more than one bit in the mask of
  // vec_allowed(). A write of VEC_COMMIT_HI through write() only keeps S,
  // because a commit needs the context.
  void set_vec_mode(int ch, uint32_t mode) { vec_mode_[ch & 63] = mode & 3; }
  uint32_t vec_mode(int ch) const { return vec_mode_[ch & 63]; }
  uint32_t vec_allowed(uint64_t s, const VecCommitContext& ctx) const;
  // Takes the design's outcome in, or returns false if it is not allowed
  bool vec_commit(uint64_t s, const VecCommitContext& ctx, uint32_t outcome);
  void vec_sweep_done();
  // The oldest set that is not the newest retires; false if there is none
  bool vec_retire();
  // VEC_STATUS.held as read: frees retired sets, oldest first, down to it
  bool vec_free(uint32_t held);
  void vec_break();
  VecPrediction vec_predict(int ch, uint32_t generation, uint32_t stream, uint64_t y) const;
  uint64_t vec_commit_sample() const { return (uint64_t(commit_hi_) << 32) | commit_lo_; }
  const std::deque<VecSet>& vec_sets() const { return sets_; }
  uint32_t vec_status() const;
  const VecGeometry& geometry(int ch) const { return geom_[ch & 63]; }
  const VecCommon& common() const { return common_; }
  uint32_t vec_age() const { return age_; }
  static VecRow vec_row(const VecGeometry& geom, const VecCommon& shadow, uint32_t coef_a, bool wide);
  // Sticky causes of IRQ_STATUS bits 18 and 19, cleared by the caller
  bool irq_vec_refused = false;
  bool irq_vec_stale = false;

  // Core reset: LOOP_K and the geometry table keep their contents, and
  // LOOP_DELAY, held outside the engine, is left as it was
  void core_reset();

  // Single steps, exposed for self-tests
  static int32_t prescale(int32_t v, uint32_t shift, bool& clipped);
  static int32_t cordic(int64_t x, int64_t y, bool four_quadrant, bool& clipped);
  static int64_t term(int32_t e, uint32_t coef);
  static int32_t lg(uint64_t v);

 private:
  std::array<LoopChannelRegs, kChannels> regs_;
  std::array<LoopState, kChannels> state_;
  uint32_t delay_ = 1024;
  std::array<uint32_t, kChannels> vec_mode_{};
  std::array<VecGeometry, kChannels> geom_{};
  VecCommon common_;
  uint32_t age_ = kVecAgeReset;
  uint32_t commit_lo_ = 0;
  uint32_t commit_hi_ = 0;
  uint32_t result_ = 0;
  uint32_t next_slot_ = 0;
  uint64_t commits_ = 0;
  std::deque<VecSet> sets_;
};

}  // namespace chb
