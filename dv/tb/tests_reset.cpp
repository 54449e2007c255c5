#include "tb_common.h"

using namespace tb;

namespace {

constexpr uint64_t seed_smp_reset_mid_traffic = 0x5E57'0201;
constexpr uint64_t seed_core_reset_quiesce = 0xC0E5'0202;
constexpr uint64_t seed_power_on_reset_order = 0x90E0'0203;

// A C/A code truncated at 64 chips closes a period every 4,096 samples
constexpr uint32_t SHORT_LENGTH = 64;

void start_some(Bench& bench, int count, uint64_t at)
{
  bench.hold(at);
  for (int k = 0; k < count; k++) {
    int ch = 3 + 9 * k;
    bench.config_ca(ch, 10 + k);
    chb::Command cmd = bench.start_for(ch, size_t(k), at + bench.env.rand(64), 1, k % NUM_STREAMS);
    cmd.code_len = SHORT_LENGTH;
    cmd.code_phase %= uint64_t(SHORT_LENGTH) << 32;
    expect_outcome(bench.env, issue(bench, cmd), chb::kAccepted, "start");
  }
  bench.release(at);
}

void check_reset_values(Env& env)
{
  struct Value {
    uint32_t addr, value;
    const char* name;
  };
  std::vector<Value> values = {
      {CHB_CTRL, 0, "CTRL"},
      {CHB_FE_CTRL, 0, "FE_CTRL"},
      {CHB_FE_GAIN0, CHB_FE_GAIN_RESET, "FE_GAIN0"},
      {CHB_FE_DC_SHIFT, NUM_STREAMS == 2 ? CHB_FE_DC_SHIFT_RESET : CHB_FE_DC_SHIFT_RESET & 0xFu, "FE_DC_SHIFT"},
      {CHB_RING_TRK + CHB_RING_CTRL, CHB_RING_CTRL_RESET, "tracking RING_CTRL"},
      {CHB_RING_MEAS + CHB_RING_CTRL, CHB_RING_CTRL_RESET, "measurement RING_CTRL"},
      {CHB_FE_HIST_CFG, CHB_FE_HIST_CFG_RESET, "FE_HIST_CFG"},
      {CHB_TIME_CTRL, 0, "TIME_CTRL"},
      {CHB_EPOCH_PER_INT, CHB_EPOCH_PER_INT_RESET, "EPOCH_PER_INT"},
      {CHB_EPOCH_PER_FRAC, (5u << CHB_EPOCH_PER_DEN_SHIFT) | 2u, "EPOCH_PER_FRAC"},
      {CHB_TIME_SUB_STEP, CHB_TIME_SUB_STEP_RESET, "TIME_SUB_STEP"},
      {CHB_PPS_PERIOD_INT, CHB_PPS_PERIOD_INT_RESET, "PPS_PERIOD_INT"},
      {CHB_PPS_WIDTH, CHB_PPS_WIDTH_RESET, "PPS_WIDTH"},
      {CHB_SCHED_MIN_RUN, CHB_SCHED_MIN_RUN_RESET, "SCHED_MIN_RUN"},
      {CHB_IRQ_ENABLE, 0, "IRQ_ENABLE"},
  };
  if (NUM_STREAMS == 2) values.push_back({CHB_FE_GAIN1, CHB_FE_GAIN_RESET, "FE_GAIN1"});
  for (int ch = 0; ch < 64; ch += 21) values.push_back({chb_ch_reg(ch, CHB_CH_SPACING), CHB_CH_SPACING_RESET, "CH_SPACING"});
  for (const auto& v : values) {
    uint32_t seen = env.rd(v.addr);
    env.check(seen == v.value, strf("%s reads 0x%08x after core reset, reset value 0x%08x", v.name, seen, v.value));
  }
  uint32_t status = env.rd(CHB_STATUS);
  env.check(!(status & (CHB_STATUS_TIME_VALID | CHB_STATUS_FE_RUNNING)), strf("STATUS 0x%08x after core reset", status));
  env.check(env.rd(CHB_TIME_STATUS) & CHB_TIME_STATUS_NO_EPOCH, "TIME_STATUS.no_epoch clear after core reset");
  for (int ch = 0; ch < 64; ch += 7)
    env.check(ch_state(env, ch) == CHB_CH_STATE_IDLE, strf("channel %d not idle after core reset", ch));
}

}  // namespace

// SAMPLE-DOMAIN RESET ALONE

TB_TEST(smp_reset_mid_traffic, seed_smp_reset_mid_traffic, true)
{
  Bench bench(env, gen_config(env));
  for (int k = 0; k < 4; k++) bench.gen.add(satellite(env, 10 + k, 46.0));
  bench.bring_up();
  bench.run_to(4000);
  start_some(bench, 4, bench.now() + 3000);
  // The sample ring fills and the first histogram window closes before the reset
  bench.run_to(70000);

  // Reset asserted between two sample-clock edges, away from both
  env.wr(CHB_IRQ_STATUS, 0xFFFFFFFFu);
  env.wr(CHB_IRQ_ENABLE, CHB_IRQ_STREAM_BREAK);
  const ClockConfig& clocks = env.sim().clocks();
  uint64_t now_ps = env.sim().now_ps();
  uint64_t edges = (now_ps - clocks.smp_phase_ps) / clocks.smp_ps + 3;
  uint64_t edge_ps = clocks.smp_phase_ps + edges * clocks.smp_ps;
  uint64_t assert_ps = edge_ps - clocks.smp_ps / 4 - env.rand(clocks.smp_ps / 2);
  env.sim().at(assert_ps, [&] { env.samples().set_reset(true); });
  env.sim().wait_until([&] { return env.top().o_irq; }, 200, "o_irq after the sample-domain reset");
  double cycles = double(env.sim().last_core_edge_ps() - edge_ps) / double(clocks.core_ps);
  env.check(cycles <= 16 + 2, strf("stream break seen %.1f core cycles after the reset was sampled", cycles));
  env.check(!env.top().o_smp_run, "o_smp_run high in sample-domain reset");
  env.check(!(env.rd(CHB_STATUS) & CHB_STATUS_TIME_VALID), "time base still valid after the break");

  // Every channel stops with the break flag and no dump for the open integration
  env.sim().cycles(200);
  for (int k = 0; k < 4; k++) {
    uint32_t status = env.rd(chb_ch_reg(3 + 9 * k, CHB_CH_STATUS));
    env.check((status & CHB_CH_STATUS_BREAK) && (status & CHB_CH_STATUS_STATE_MASK) == CHB_CH_STATE_IDLE,
              strf("channel %d: CH_STATUS 0x%08x after the break", 3 + 9 * k, status));
  }
  bench.run_cycles(20000);
  bench.note_break();

  // Release between edges; the core side is accessed in the very next cycle
  env.sim().cycles(env.rand(50));
  env.samples().set_reset(false);
  env.sim().step();
  env.axil().begin_read(CHB_FE_STATUS, true);
  uint64_t issued = env.sim().core_cycle();
  env.axil().wait_done("FE_STATUS read after the reset");
  env.check(env.axil().accept_cycle() == issued + 1, "AXI4-Lite read not accepted in the first cycle");

  // Enable is still set, so the front end restarts at sample 0 once ready
  env.sim().wait_until([&] { return (env.rd(CHB_STATUS) & CHB_STATUS_TIME_VALID) != 0; }, 100000, "restart");
  env.check(env.samples().runs() == 2, strf("%u runs of the front end", env.samples().runs()));
  if (env.samples().runs() != 2)
    for (const auto& change : env.samples().transitions())
      env.note(strf("o_smp_run %s at %llu ps", change.second ? "rose" : "fell", (unsigned long long)change.first));
  env.note(strf("reset asserted at %llu ps, sampled at %llu ps", (unsigned long long)assert_ps, (unsigned long long)edge_ps));
  uint64_t index = env.now_index();
  env.check(index < bench.now() + 64 && index + 64 > bench.now(),
            strf("TIME_NOW %llu after the restart, pins at %llu", (unsigned long long)index, (unsigned long long)bench.now()));
  start_some(bench, 4, bench.now() + 3000);
  bench.run_to(bench.now() + 12000);
  bench.finish();
  env.note(strf("%llu dumps checked across the break", (unsigned long long)bench.dumps_checked()));
}

// CORE RESET AFTER QUIESCE

TB_TEST(core_reset_quiesce, seed_core_reset_quiesce, true)
{
  Bench bench(env, gen_config(env));
  for (int k = 0; k < 4; k++) bench.gen.add(satellite(env, 10 + k, 46.0));
  bench.expect.allow_gaps = true;  // records made while quiesced are dropped
  bench.bring_up();
  bench.run_to(4000);
  start_some(bench, 4, bench.now() + 3000);
  // The sample ring fills and the first histogram window closes before the quiesce
  bench.run_to(70000);

  env.wr(CHB_CTRL, CHB_CTRL_QUIESCE);
  env.sim().wait_until([&] { return (env.rd(CHB_STATUS) & CHB_STATUS_IDLE) != 0; }, 50000, "STATUS.idle");
  env.check(env.mem().outstanding() == 0, "memory port busy while STATUS.idle");
  bench.run_cycles(60000);
  env.check(env.mem().outstanding() == 0, "memory port used while quiesced");
  uint32_t drops = env.rd(CHB_RING_TRK + CHB_RING_DROPS);
  env.check(drops > 0, "no tracking record dropped while quiesced");

  // Core reset in mid-traffic: samples keep coming
  for (int round = 0; round < 2; round++) {
    env.top().i_core_rst_n = 0;
    env.axil().abandon();
    env.mem().reset();
    env.sim().cycles(5 + env.rand(20));
    env.top().i_core_rst_n = 1;
    env.sim().step();  // the edge that samples the reset high
    uint64_t released = env.sim().core_cycle();
    if (round == 0)
      env.axil().begin_read(CHB_ID, true);
    else
      env.axil().begin_write(CHB_IRQ_ENABLE, 0, true);
    env.axil().wait_done("first access after core reset");
    env.check(env.axil().accept_cycle() == released + 1,
              strf("first access accepted %llu cycles after reset", (unsigned long long)(env.axil().accept_cycle() - released)));
    if (round == 0) env.check(env.axil().rdata() == CHB_ID_VALUE, "ID wrong in the first access after reset");
  }
  bench.note_core_reset();
  check_reset_values(env);

  // Bring the block back and track again
  env.setup_rings();
  env.fe_start();
  start_some(bench, 4, bench.now() + 3000);
  bench.run_to(bench.now() + 12000);
  bench.finish();
  env.note(strf("%llu dumps checked", (unsigned long long)bench.dumps_checked()));
}

// POWER-ON WITH THE RESETS RELEASED APART

TB_TEST(power_on_reset_order, seed_power_on_reset_order, true)
{
  Bench bench(env, gen_config(env));
  bench.gen.add(satellite(env, 11, 46.0));

  // From power-on, which leaves every register at a random value, the sample
  // domain leaves reset first while the core stays in reset
  unsigned high = 0;
  env.sim().cycles(20);
  uint64_t smp_start = env.sim().smp_edges();
  while (env.sim().smp_edges() < smp_start + 4) {
    env.sim().step();
    high += env.top().o_smp_run;
  }
  env.check(high == 0, strf("o_smp_run high for %u core cycles in sample-domain reset", high));
  env.samples().set_reset(false);
  uint64_t wait = 40 + env.rand(80);
  for (uint64_t k = 0; k < wait; k++) {
    env.sim().step();
    high += env.top().o_smp_run;
  }
  env.check(high == 0, strf("o_smp_run high for %u core cycles while the core was in reset", high));

  // Core out of reset: the first access is taken at once, and the front end
  // stays stopped until FE_CTRL.enable is written
  env.release_core_reset();
  env.axil().begin_read(CHB_FE_CTRL, true);
  uint64_t issued = env.sim().core_cycle();
  env.axil().wait_done("first access after power-on");
  env.check(env.axil().accept_cycle() == issued + 1, "first access not accepted in the first cycle");
  env.check(env.axil().rdata() == 0, strf("FE_CTRL 0x%08x after reset", env.axil().rdata()));
  for (uint64_t k = 0; k < 2000; k++) {
    env.sim().step();
    high += env.top().o_smp_run;
  }
  env.check(high == 0, strf("o_smp_run high for %u core cycles with FE_CTRL.enable clear", high));
  uint32_t status = env.rd(CHB_STATUS);
  env.check(!(status & (CHB_STATUS_TIME_VALID | CHB_STATUS_FE_RUNNING)), strf("STATUS 0x%08x before the start", status));
  env.check(env.rd(CHB_IRQ_STATUS) & CHB_IRQ_STREAM_BREAK, "IRQ_STATUS.stream_break not set after power-on");

  // Then a normal start tracks bit-exactly from sample 0
  env.setup_rings();
  env.fe_start();
  env.check(env.samples().runs() == 1, strf("%u runs of the front end", env.samples().runs()));
  bench.run_to(4000);
  bench.config_ca(9, 11);
  expect_outcome(env, issue(bench, bench.start_for(9, 0, bench.now() + 3000, 1)), chb::kAccepted, "start");
  bench.run_to(bench.now() + 72000);
  bench.finish();
  env.check(bench.dumps_checked() >= 1, "no dump checked");
  env.note(strf("%llu dumps checked", (unsigned long long)bench.dumps_checked()));
}
