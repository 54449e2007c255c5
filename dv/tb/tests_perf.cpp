#include "tb_common.h"

using namespace tb;

namespace {
constexpr uint64_t seed_throughput = 0x7490'0401;
}

// 64 channels on one stream at the full sample rate with random rate updates.
// The length is an option: CI runs a short one, the full 20 ms is a target of its own.
TB_TEST(throughput, seed_throughput, true)
{
  Bench bench(env, gen_config(env));
  const int visible = 12;
  for (int k = 0; k < visible; k++) bench.gen.add(satellite(env, 1 + (5 * k) % 32, 40.0 + double(env.rand(12))));
  bench.bring_up();
  bench.run_to(4000);

  uint64_t base = bench.now() + 8000;
  bench.hold(base);
  for (int ch = 0; ch < 64; ch++) {
    bench.config_ca(ch, 1 + (5 * (ch % visible)) % 32);
    expect_outcome(env, issue(bench, bench.start_for(ch, ch % visible, base + env.rand(1024), 1 + uint32_t(env.rand(2)))),
                   chb::kAccepted, "start");
  }
  bench.release(base);
  bench.run_to(base + 16 * 200);
  env.wr(CHB_STAT_CTRL, CHB_STAT_CTRL_CLEAR);
  env.wr(CHB_IRQ_STATUS, CHB_IRQ_CHAN_OVERRUN);

  uint64_t end = base + run_samples(env, 1.0);
  unsigned updates = 0;
  while (bench.now() < end) {
    bench.run_cycles(2000 + env.rand(6000));
    for (int n = 0; n < 4; n++) {
      int ch = int(env.rand(64));
      uint64_t at = bench.now() + 400 + env.rand(4000);
      if (issue(bench, jittered_update(bench, ch, ch % visible, at)) == chb::kAccepted) updates++;
    }
  }

  // Statistics before the closing stops change the load
  uint32_t cycles = env.rd(CHB_STAT_CYCLES);
  uint32_t busy = env.rd(CHB_STAT_BUSY);
  uint32_t runs = env.rd(CHB_STAT_RUNS);
  uint32_t hist[CHB_STAT_RUN_HIST_BINS];
  for (unsigned b = 0; b < CHB_STAT_RUN_HIST_BINS; b++) hist[b] = env.rd(chb_stat_run_hist(b));
  double occupancy = cycles ? double(busy) / double(cycles) : 1.0;
  env.note(strf("occupancy %.2f%% (%u busy of %u cycles), %u runs, %u updates", 100 * occupancy, busy, cycles, runs,
                updates));
  env.note(strf("run lengths  1: %u  2-3: %u  4-7: %u  8-15: %u  16-31: %u  32-63: %u  64: %u", hist[0], hist[1],
                hist[2], hist[3], hist[4], hist[5], hist[6]));
  env.check(occupancy <= 0.70, strf("occupancy %.2f%% above 70%%", 100 * occupancy));
  uint32_t hist_total = 0;
  for (uint32_t h : hist) hist_total += h;
  // The counters run on while they are read, so they may differ by a few runs
  env.check(hist_total + 16 >= runs && runs + 16 >= hist_total,
            strf("run-length histogram holds %u runs, STAT_RUNS %u", hist_total, runs));

  for (int ch = 0; ch < 64; ch++)
    env.check(!(env.rd(chb_ch_reg(ch, CHB_CH_STATUS)) & CHB_CH_STATUS_OVERRUN), strf("channel %d overran", ch));
  env.check(!(env.rd(CHB_IRQ_STATUS) & CHB_IRQ_CHAN_OVERRUN), "IRQ_STATUS.chan_overrun set");
  env.check(env.rd(CHB_RING_OVERRUNS) == 0, "RING_OVERRUNS not zero");
  bench.finish();
  env.note(strf("%llu dumps checked", (unsigned long long)bench.dumps_checked()));
}
