#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <vector>

#include "chb_loop.h"

namespace loopsky {

// ENGINE PORTS
struct Arm {
  int chan;
  uint32_t op;
  uint64_t idx;
  int32_t carr_rate;
  uint32_t code_rate;
  bool set_int, restart;
  uint32_t int_len, gen;
};

// What the rest of the block shows the engine beside the dumps
struct Block {
  std::array<uint32_t, 64> vec_mode{};
  std::array<uint32_t, 64> gen{};
  std::array<bool, 64> wide{};
  bool time_valid = false;
  uint64_t time_now = 0;
  bool progress_vld = false;
  uint64_t progress_min = 0;  // wide samples
};

class Engine {
 public:
  virtual ~Engine() = default;
  virtual void write(uint32_t addr, uint32_t value) = 0;
  virtual uint32_t read(uint32_t addr) = 0;
  // Offers every dump, returns the arms and records of all of them
  void run(const std::vector<chb::Dump>& dumps, std::vector<Arm>& arms, std::vector<std::vector<uint64_t>>& records)
  {
    offer(dumps);
    finish(dumps.size(), dumps.size(), arms, records);
  }
  // Offers dumps and returns once all have entered the engine
  virtual void offer(const std::vector<chb::Dump>& dumps) = 0;
  // Waits for that many arms and records in all since the last finish
  virtual void finish(size_t arms_wanted, size_t records_wanted, std::vector<Arm>& arms,
                      std::vector<std::vector<uint64_t>>& records) = 0;
  virtual uint64_t cycles() const { return 0; }
  virtual void set_delay(uint32_t samples) = 0;
  virtual void set_block(const Block& block) { block_ = block; }
  const Block& block() const { return block_; }
  // One cycle of i_break
  virtual void stream_break() = 0;
  // Record port held back while set
  virtual void hold_records(bool hold) { (void)hold; }
  // Core reset of the engine
  virtual void reset() = 0;
  // Cycles with no dump and no register access
  virtual void idle(uint64_t cycles) { (void)cycles; }
  // Outcome code the judge gives each arm (0 accepted)
  virtual void set_refusals(std::function<uint32_t(const Arm&)> refuse) { refuse_ = std::move(refuse); }
  // Code RAM word and CH_SEC.base, which the secondary-code search reads
  virtual void write_code(uint32_t word, uint32_t value) { cram_[word & 8191] = value; }
  virtual void set_sec_base(int ch, uint32_t base) { sec_base_[ch & 63] = base & 8191; }

  uint32_t code_word(uint32_t word) const { return cram_[word & 8191]; }
  uint32_t sec_base(int ch) const { return sec_base_[ch & 63]; }
  // Pulses of o_irq_vec_refused and o_irq_vec_stale so far
  uint64_t vec_refused_pulses = 0;
  uint64_t vec_stale_pulses = 0;

 protected:
  std::function<uint32_t(const Arm&)> refuse_;
  std::vector<uint32_t> cram_ = std::vector<uint32_t>(8192, 0);
  std::array<uint32_t, 64> sec_base_{};
  Block block_;
};

// The retirement rule at the engine's ports: each set but the newest retires
// once the progress minimum is past twice the S of the set after it, or no
// channel is busy.
inline void retire(chb::LoopEngine& model, const Block& block)
{
  const auto& sets = model.vec_sets();
  for (size_t k = 0; k + 1 < sets.size(); k++) {
    if (sets[k].retired) continue;
    uint64_t later = (2 * sets[k + 1].s) & chb::kIndexMask;
    if (block.progress_vld && !chb::index_later(block.progress_min, later)) break;
    model.vec_retire();
  }
}

// VEC_STATUS after a sweep, with the model's count of the sets it still holds
struct VecWait {
  uint32_t status = 0;
  uint32_t held = 0;
  size_t sets = 0;    // model sets left after freeing to the design count
  bool busy = false;  // still busy after the wait
  bool freed = true;  // design count equals held and the model freed to it
};

// Waits for the sweep to end, retires in the model and then waits for the design to free
// its retired sets. On a mismatch the model is freed to its own count to keep the run going.
inline VecWait wait_vec_status(Engine& engine, chb::LoopEngine& model, const Block& block)
{
  VecWait vec;
  for (int k = 0; k < 100; k++) {
    vec.status = engine.read(0x0C40);
    if (!(vec.status & 8)) break;
    engine.idle(20);
  }
  vec.busy = vec.status & 8;

  model.vec_sweep_done();
  retire(model, block);
  for (const chb::VecSet& set : model.vec_sets()) vec.held += !set.retired;
  for (int k = 0; k < 100 && (vec.status & 7) != vec.held; k++) {
    engine.idle(20);
    vec.status = engine.read(0x0C40);
  }

  vec.freed = model.vec_free(vec.status & 7) && (vec.status & 7) == vec.held;
  vec.sets = model.vec_sets().size();
  if (!vec.freed) model.vec_free(vec.held);
  return vec;
}

}  // namespace loopsky
