#include "tb_pins.h"

namespace tb {

SampleDriver::SampleDriver(Sim& sim, uint64_t seed) : sim_(sim), rng_(seed), wide_rng_(seed ^ 0x77696465ull)
{
  drive();
}

void SampleDriver::set_reset(bool asserted)
{
  sim_.top().i_smp_rst_n = !asserted;
}

void SampleDriver::pre_smp()
{
  // o_smp_run means nothing until the reset has been sampled
  auto& top = sim_.top();
  bool run = top.o_smp_run && top.i_smp_rst_n;
  if (run && !running_) {
    running_ = true;
    taken_ = 0;
    run_start_ps_ = sim_.now_ps();
    runs_++;
    transitions_.push_back({sim_.now_ps(), true});
  } else if (!run && running_) {
    running_ = false;
    transitions_.push_back({sim_.now_ps(), false});
  }
  if (run) taken_++;
}

void SampleDriver::post_smp() { drive(); }

void SampleDriver::drive()
{
  auto& top = sim_.top();
  PinSample sample;
  if (top.o_smp_run && source_) {
    sample = source_(running_ ? taken_ : 0);
  } else {
    // Junk while not running: the front end must ignore it
    for (int s = 0; s < NUM_STREAMS; s++) {
      sample.i[s] = int8_t(rng_());
      sample.q[s] = int8_t(rng_());
    }
    // The junk of the wide pins comes from a generator of its own, so that the main
    // pins see the same junk with or without them
    if (TB_WIDE_PORTS)
      for (int e = 0; e < 2; e++) {
        sample.wide_i[e] = int8_t(wide_rng_());
        sample.wide_q[e] = int8_t(wide_rng_());
      }
  }
  uint64_t i_bus = 0, q_bus = 0;
  for (int s = 0; s < NUM_STREAMS; s++) {
    i_bus |= uint64_t(uint8_t(sample.i[s])) << (8 * s);
    q_bus |= uint64_t(uint8_t(sample.q[s])) << (8 * s);
  }
  top.i_smp_i = i_bus;
  top.i_smp_q = q_bus;
#if TB_WIDE_PORTS
  top.i_wide_i = uint16_t(uint8_t(sample.wide_i[0]) | (uint16_t(uint8_t(sample.wide_i[1])) << 8));
  top.i_wide_q = uint16_t(uint8_t(sample.wide_q[0]) | (uint16_t(uint8_t(sample.wide_q[1])) << 8));
#endif
}

void PpsMonitor::post_core()
{
  bool level = sim_.top().o_pps;
  if (level && !level_) edges_.push_back(Edge{sim_.last_core_edge_ps(), sim_.core_cycle()});
  if (level && !edges_.empty()) edges_.back().width++;
  level_ = level;
}

}  // namespace tb
