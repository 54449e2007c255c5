#include <algorithm>

#include "tb_common.h"

using namespace tb;

namespace {

constexpr uint64_t seed_ca_one_channel = 0xCA01'0001;
constexpr uint64_t seed_multi_channel = 0x3C8A'0002;
constexpr uint64_t seed_all64_random_updates = 0x6440'0003;
constexpr uint64_t seed_code_epoch_lane15 = 0x1515'0004;
constexpr uint64_t seed_negative_doppler_wrap = 0xD0E9'0005;
constexpr uint64_t seed_data_bit_edge = 0xB17E'0006;
constexpr uint64_t seed_start_stop_every_lane = 0x5757'0007;
constexpr uint64_t seed_same_block_events = 0x5B1C'0008;
constexpr uint64_t seed_two_updates_one_block = 0x2B10'0009;
constexpr uint64_t seed_gain_dc_under_traffic = 0x6A1D'000A;
constexpr uint64_t seed_real_if_track = 0x12EA'000B;

// A code rate whose period is exactly 4,092 blocks, so that every code epoch
// keeps the lane of the first one.
constexpr uint32_t BLOCK_ALIGNED_RATE = 1u << 26;

// A C/A code truncated at 64 chips closes a period every 4,096 samples at the nominal rate
constexpr uint32_t SHORT_LENGTH = 64;
constexpr uint32_t SHORT_PERIOD = SHORT_LENGTH * 64u;

// Code phase at start sample s that puts a code epoch on sample target.
uint64_t phase_for_epoch(uint64_t s, uint64_t target, uint32_t rate, uint32_t length = 1023)
{
  uint64_t period = uint64_t(length) << 32;
  uint64_t span = (uint64_t(rate) * (target - s)) % period;
  return (period - span) % period;
}

uint64_t block_start(uint64_t sample) { return (sample + 15) & ~15ull; }

chb::EpochConfig epochs_at(uint64_t first, uint32_t per_int = 65470, uint32_t num = 2, uint32_t den = 5)
{
  chb::EpochConfig cfg;
  cfg.first = first;
  cfg.per_int = per_int;
  cfg.num = num;
  cfg.den = den;
  return cfg;
}

chb::Command short_code(chb::Command cmd)
{
  cmd.code_len = SHORT_LENGTH;
  cmd.code_phase %= uint64_t(SHORT_LENGTH) << 32;
  return cmd;
}

uint32_t start_short(Bench& bench, int ch, size_t sat, uint64_t sample, uint32_t int_len, uint32_t stream = 0)
{
  return issue(bench, short_code(bench.start_for(ch, sat, sample, int_len, stream)));
}

void report(Env& env, Bench& bench)
{
  env.note(strf("%llu dumps and %llu epoch records checked", (unsigned long long)bench.dumps_checked(),
                (unsigned long long)bench.epochs_checked()));
}

}  // namespace

// ONE CHANNEL

TB_TEST(ca_one_channel, seed_ca_one_channel, true)
{
  Bench bench(env, gen_config(env));
  bench.gen.add(satellite(env, 7, 48.0));
  int ch = int(env.rand(64));
  bench.bring_up();
  bench.config_ca(ch, 7);

  // Epochs are enabled after the start: with every channel idle they would
  // complete ahead of the samples and refuse the start as start_epoch.
  uint64_t start = bench.safe_start(3000);
  bench.hold(start);
  expect_outcome(env, start_channel(bench, ch, 0, start, 1), chb::kAccepted, "start");
  bench.set_epochs(epochs_1ms(env, start + 5000 + env.rand(16)), true);
  bench.release(start);
  env.check(ch_state(env, ch) != CHB_CH_STATE_IDLE, "channel idle after an accepted start");

  uint64_t end = start + run_samples(env, 3.0);
  bench.run_to(end);
  bench.finish();
  uint64_t periods = (end - start) * env.options().clocks.smp_ps / 1000000000ull;
  env.check(bench.dumps_checked() + 1 >= periods, strf("only %llu dumps for about %llu code periods",
                                                      (unsigned long long)bench.dumps_checked(),
                                                      (unsigned long long)periods));
  env.check(bench.epochs_checked() >= 2, "fewer than two epoch records");
  report(env, bench);
}

// SEVERAL CHANNELS

TB_TEST(multi_channel, seed_multi_channel, true)
{
  Bench bench(env, gen_config(env));
  const int prns[] = {3, 8, 11, 17, 22, 28, 31, 1};
  for (int prn : prns) bench.gen.add(satellite(env, prn, 44.0 + double(env.rand(8))));
  bench.bring_up();
  bench.run_to(20000);

  uint64_t now = bench.now();
  bench.hold(now);
  const uint32_t lengths[] = {1, 2, 3, 5};
  for (int k = 0; k < 8; k++) {
    int ch = 8 * k + int(env.rand(8));
    bench.config_ca(ch, prns[k]);
    // half start in the past and catch up from the ring
    uint64_t at = (k & 1) ? now - 8000 - env.rand(8000) : now + 2000 + env.rand(4000);
    expect_outcome(env, start_short(bench, ch, k, at, lengths[k % 4], k % NUM_STREAMS), chb::kAccepted, "start");
  }
  bench.set_epochs(epochs_at(now + 20000, 16370), true);
  bench.release(now);
  bench.run_to(now + run_samples(env, 1.0));
  bench.finish();
  env.check(bench.dumps_checked() >= 8, "too few dumps");
  report(env, bench);
}

TB_TEST(all64_random_updates, seed_all64_random_updates, true)
{
  Bench bench(env, gen_config(env));
  const int visible = 10;
  for (int k = 0; k < visible; k++) bench.gen.add(satellite(env, 2 + 3 * k % 31, 42.0 + double(env.rand(10))));
  bench.bring_up();
  bench.run_to(8000);

  uint64_t base = bench.now() + 6000;
  bench.hold(bench.now());
  for (int ch = 0; ch < 64; ch++) {
    bench.config_ca(ch, 2 + 3 * (ch % visible) % 31);
    uint32_t int_len = 1 + uint32_t(env.rand(4));
    expect_outcome(env, start_short(bench, ch, ch % visible, base + env.rand(640), int_len, ch % NUM_STREAMS),
                   chb::kAccepted, "start");
  }
  bench.set_epochs(epochs_at(base + 10000 + env.rand(16370), 16370), true);
  bench.release_all();

  uint64_t end = base + run_samples(env, 1.0);
  unsigned updates = 0, on_lane15 = 0;
  while (bench.now() < end) {
    bench.run_cycles(4000 + env.rand(8000));
    for (int n = int(env.rand(4)); n >= 0; n--) {
      int ch = int(env.rand(64));
      uint64_t at = bench.now() + 300 + env.rand(3000);
      if (env.rand(3) == 0) at |= 15;
      chb::Command cmd = jittered_update(bench, ch, ch % visible, at);
      if (env.rand(4) == 0) {
        cmd.set_int = true;
        cmd.int_len = 1 + uint32_t(env.rand(5));
        cmd.restart = env.rand(2);
      }
      uint32_t outcome = issue(bench, cmd);
      if (outcome == chb::kAccepted) {
        updates++;
        on_lane15 += (at & 15) == 15;
      }
    }
  }
  bench.finish();
  env.check(updates > 20 && on_lane15 > 3, strf("%u updates accepted, %u on lane 15", updates, on_lane15));
  env.note(strf("%u updates accepted, %u on lane 15", updates, on_lane15));
  report(env, bench);
}

// DIRECTED CASES

TB_TEST(code_epoch_lane15, seed_code_epoch_lane15, true)
{
  Bench bench(env, gen_config(env));
  bench.gen.add(satellite(env, 12, 47.0));
  bench.bring_up();
  // The lagging channel below then catches up across the wrap of the sample ring
  bench.run_to(40000);

  // One channel alone, code and measurement epochs on lane 15
  int solo = 37;
  bench.config_ca(solo, 12);
  uint64_t start = block_start(bench.now() + 3000);
  uint64_t first_epoch = start + 16 * 40 + 15;
  bench.hold(start);
  chb::Command cmd = short_code(bench.start_for(solo, 0, start, 1));
  cmd.code_rate = BLOCK_ALIGNED_RATE;
  cmd.code_phase = phase_for_epoch(start, first_epoch, BLOCK_ALIGNED_RATE, SHORT_LENGTH);
  expect_outcome(env, issue(bench, cmd), chb::kAccepted, "start on lane 0");
  bench.set_epochs(epochs_at(start + 16 * 300 + 15, 4 * SHORT_PERIOD, 0, 1), true);
  bench.release(start);
  bench.run_to(start + 8 * SHORT_PERIOD);

  // Then channel 0 starts in the past and lags while epochs keep falling on lane 15
  bench.config_ca(0, 12);
  uint64_t done = env.rd48(CHB_TIME_EPOCH_DONE_LO, CHB_TIME_EPOCH_DONE_HI);
  uint64_t past = std::max(bench.now() - 30000, done + 32);
  past = (past & ~15ull) + 3;
  chb::Command lag = short_code(bench.start_for(0, 0, past, 2));
  lag.code_rate = BLOCK_ALIGNED_RATE;
  lag.code_phase = phase_for_epoch(past, past + 16 * 7 + 12, BLOCK_ALIGNED_RATE, SHORT_LENGTH);  // lane 15 again
  expect_outcome(env, issue(bench, lag), chb::kAccepted, "start of the lagging channel");
  bench.run_to(bench.now() + run_samples(env, 0.3));
  bench.finish();

  for (const Record& record : bench.design_dumps(solo)) {
    uint64_t x = record.data[1] & chb::kIndexMask;
    env.check((x & 15) == 15, strf("code epoch at %llu is not on lane 15", (unsigned long long)x));
  }
  env.check(bench.epochs_checked() >= 3, "fewer than three epoch records");
  report(env, bench);
}

TB_TEST(negative_doppler_wrap, seed_negative_doppler_wrap, true)
{
  Bench bench(env, gen_config(env));
  chb::gen::Satellite sat = satellite(env, 19, 47.0);
  sat.doppler_hz = -4321.5;
  sat.doppler_rate = -2.0;
  bench.gen.add(sat);
  bench.bring_up();
  bench.run_to(10000);

  int ch = 19;
  bench.config_ca(ch, 19);
  uint64_t start = bench.now() + 3000;
  bench.hold(start);
  chb::Command cmd = short_code(bench.start_for(ch, 0, start, 1));
  cmd.carr_phase = 0x00000400;  // a few samples before the phase crosses zero downwards
  env.check(cmd.carr_rate < 0, "generator gave a positive carrier rate");
  expect_outcome(env, issue(bench, cmd), chb::kAccepted, "start");
  bench.set_epochs(epochs_at(start + 100, 16384, 0, 1), true);
  bench.release(start);
  bench.run_to(start + run_samples(env, 1.0));
  bench.finish();
  env.check(bench.track(ch).carrier(start + 100) >> 63, "carrier cycle count did not go negative");
  env.check(bench.epochs_checked() >= 4, "fewer than four epoch records");
  report(env, bench);
}

TB_TEST(data_bit_edge, seed_data_bit_edge, true)
{
  Bench bench(env, gen_config(env));
  chb::gen::Satellite sat = satellite(env, 24, 50.0);
  sat.prn = 0;
  sat.chips = chb::gen::SigGen::ca_code(24);
  sat.chips.resize(SHORT_LENGTH);
  sat.code_phase = 100.0;
  sat.data = {0, 1, 1, 0, 1, 0, 0, 1};
  sat.bit_periods = 3;
  sat.data_offset = 0;
  bench.gen.add(sat);
  bench.bring_up();
  bench.run_to(5000);

  // Integrations of 2 periods against bits of 3 periods: the edge at period 3 falls inside
  // the second integration
  int ch = 50;
  bench.config_ca(ch, 24);
  uint64_t start = bench.now() + 2500;
  chb::Command cmd = bench.start_for(ch, 0, start, 2);
  cmd.code_len = SHORT_LENGTH;
  cmd.code_phase = bench.gen.code_phase_word(0, double(start), SHORT_LENGTH);
  expect_outcome(env, issue(bench, cmd), chb::kAccepted, "start");
  bench.run_to(start + run_samples(env, 0.75));
  bench.finish();
  env.check(bench.dumps_checked() >= 2, "too few dumps");

  // Data edges strictly inside the dumped integrations
  auto bit = [&](int64_t period) {
    return sat.data[size_t((period + sat.data_offset) / sat.bit_periods) % sat.data.size()];
  };
  auto period_at = [&](uint64_t n) { return int64_t(std::floor(bench.gen.code_phase(0, double(n)) / SHORT_LENGTH)); };
  unsigned inside = 0;
  uint64_t from = start;
  for (const Record& record : bench.design_dumps(ch)) {
    uint64_t to = bench.record_sample(record);
    for (int64_t p = period_at(from) + 1; p <= period_at(to - 1); p++) inside += bit(p) != bit(p - 1);
    from = to;
  }
  env.check(inside > 0, "no data edge inside a dumped integration");
  env.note(strf("%u data edges inside dumped integrations", inside));
  report(env, bench);
}

TB_TEST(start_stop_every_lane, seed_start_stop_every_lane, true)
{
  Bench bench(env, gen_config(env));
  for (int k = 0; k < 4; k++) bench.gen.add(satellite(env, 5 + k, 46.0));
  bench.bring_up();
  bench.run_to(5000);

  // A 64-chip Gold code closes a period every 256 blocks, so every channel dumps before its stop
  const uint32_t length = 64;
  for (int round = 0; round < 2; round++) {
    uint64_t base = block_start(bench.now() + 6000);
    uint64_t stop_base = base + 16 * (600 + 200 * round);
    for (int lane = 0; lane < 16; lane++) {
      int ch = 4 * lane + round;
      if (round == 0) bench.config_ca(ch, 5 + lane % 4);
      chb::Command cmd = bench.start_for(ch, lane % 4, base + 16 * lane + lane, 1 + lane % 2, lane % NUM_STREAMS);
      cmd.code_len = length;
      cmd.code_phase %= uint64_t(length) << 32;
      expect_outcome(env, issue(bench, cmd), chb::kAccepted, "start");
    }
    // A stop waits until its start has left the control slot
    bench.run_to(base + 16 * 40);
    for (int lane = 0; lane < 16; lane++)
      expect_outcome(env, issue(bench, Bench::stop_at(4 * lane + round, stop_base + 16 * lane + (15 - lane))),
                     chb::kAccepted, "stop");
    bench.run_to(stop_base + 16 * 20);
    bench.run_cycles(40000);
    for (int lane = 0; lane < 16; lane++)
      env.check(ch_state(env, 4 * lane + round) == CHB_CH_STATE_IDLE, strf("channel %d not idle after its stop", 4 * lane + round));
  }
  bench.finish();
  report(env, bench);
}

TB_TEST(same_block_events, seed_same_block_events, true)
{
  Bench bench(env, gen_config(env));
  for (int k = 0; k < 4; k++) bench.gen.add(satellite(env, 9 + k, 46.0));
  bench.bring_up();
  bench.run_to(5000);
  for (int ch = 10; ch <= 14; ch++) bench.config_ca(ch, 9 + (ch - 10) % 4);

  // Block w0 takes events on scattered lanes, block w1 takes them all on lane 15
  uint64_t early = bench.now() + 3000;
  uint64_t w0 = block_start(early + 16 * 3000);
  uint64_t w1 = w0 + 96000;
  bench.hold(early);
  expect_outcome(env, issue(bench, bench.start_for(11, 1, early, 1)), chb::kAccepted, "start of the stopped channel");
  chb::Command coder = bench.start_for(12, 2, early + 5, 1);
  coder.code_rate = BLOCK_ALIGNED_RATE;
  coder.code_phase = phase_for_epoch(early + 5, w0 + 12, BLOCK_ALIGNED_RATE);
  expect_outcome(env, issue(bench, coder), chb::kAccepted, "start of the first epoch channel");
  expect_outcome(env, issue(bench, bench.start_for(13, 3, early + 9, 1)), chb::kAccepted, "start of the updated channel");
  chb::Command coder15 = bench.start_for(14, 0, early + 14, 2);
  coder15.code_rate = BLOCK_ALIGNED_RATE;
  coder15.code_phase = phase_for_epoch(early + 14, w1 + 15, BLOCK_ALIGNED_RATE);
  expect_outcome(env, issue(bench, coder15), chb::kAccepted, "start of the second epoch channel");
  bench.set_epochs(epochs_at(w0 + 11, uint32_t(w1 + 15 - (w0 + 11)), 0, 1), true);
  bench.run_to(early + 2000);
  expect_outcome(env, issue(bench, bench.start_for(10, 0, w0 + 2, 1)), chb::kAccepted, "start in block w0");
  expect_outcome(env, issue(bench, Bench::stop_at(11, w0 + 6)), chb::kAccepted, "stop in block w0");
  expect_outcome(env, issue(bench, jittered_update(bench, 13, 3, w0 + 9)), chb::kAccepted, "update in block w0");
  bench.release(early);
  bench.run_to(w0 + 16 * 200);

  expect_outcome(env, issue(bench, Bench::stop_at(10, bench.now() + 2000)), chb::kAccepted, "stop of channel 10");
  expect_outcome(env, issue(bench, bench.start_for(11, 1, bench.now() + 3000, 1)), chb::kAccepted, "restart of channel 11");
  bench.run_to(bench.now() + 6000);
  expect_outcome(env, issue(bench, bench.start_for(10, 0, w1 + 15, 1)), chb::kAccepted, "start in block w1");
  expect_outcome(env, issue(bench, Bench::stop_at(11, w1 + 15)), chb::kAccepted, "stop in block w1");
  expect_outcome(env, issue(bench, jittered_update(bench, 13, 3, w1 + 15)), chb::kAccepted, "update in block w1");
  bench.run_to(w1 + 40000);
  bench.finish();
  env.check(bench.track(12).epoch_at(w0 + 12) && bench.track(14).epoch_at(w1 + 15), "harness: code epochs misplaced");
  env.check(bench.epochs_checked() >= 2, "fewer than two epoch records");
  report(env, bench);
}

TB_TEST(two_updates_one_block, seed_two_updates_one_block, true)
{
  Bench bench(env, gen_config(env));
  bench.gen.add(satellite(env, 30, 47.0));
  bench.bring_up();
  bench.run_to(5000);
  int ch = 63;
  bench.config_ca(ch, 30);

  // A 64-chip Gold code at the aligned rate has a code epoch on the same lane every 4,096 samples
  const uint32_t length = 64;
  uint64_t start = block_start(bench.now() + 3000);
  chb::Command cmd = bench.start_for(ch, 0, start, 1);
  cmd.code_len = length;
  cmd.code_rate = BLOCK_ALIGNED_RATE;
  cmd.code_phase = phase_for_epoch(start, start + 16 * 500 + 6, BLOCK_ALIGNED_RATE, length);
  expect_outcome(env, issue(bench, cmd), chb::kAccepted, "start");

  // The block holds a code epoch on lane 6; one pair meets it
  const unsigned pairs[][2] = {{4, 13}, {0, 15}, {6, 7}, {14, 15}};
  uint64_t block = start + 16 * 500;
  for (auto& pair : pairs) {
    chb::Command first = jittered_update(bench, ch, 0, block + pair[0]);
    chb::Command second = jittered_update(bench, ch, 0, block + pair[1]);
    first.code_rate = second.code_rate = BLOCK_ALIGNED_RATE;
    expect_outcome(env, issue(bench, first), chb::kAccepted, "first update");
    expect_outcome(env, issue(bench, second), chb::kAccepted, "second update");
    bench.run_to(block + 16 * 10);
    env.check(bench.track(ch).epoch_at(block + 6), "harness: no code epoch on lane 6 of the block");
    block += 64 * length;
  }
  bench.run_to(bench.now() + 20000);
  bench.finish();
  env.check(bench.dumps_checked() >= 3, "too few dumps");
  report(env, bench);
}

// FRONT-END SETTINGS UNDER TRAFFIC

TB_TEST(gain_dc_under_traffic, seed_gain_dc_under_traffic, true)
{
  Bench bench(env, gen_config(env));
  for (int k = 0; k < 6; k++) bench.gen.add(satellite(env, 13 + k, 45.0));
  bench.bring_up();
  bench.run_to(5000);
  uint64_t start = bench.now() + 3000;
  bench.hold(start);
  for (int k = 0; k < 6; k++) {
    bench.config_ca(k * 11, 13 + k);
    expect_outcome(env, start_short(bench, k * 11, k, start + env.rand(100), 1, k % NUM_STREAMS), chb::kAccepted,
                   "start");
  }
  bench.release(start);
  uint64_t end = start + run_samples(env, 1.2);
  while (bench.now() < end) {
    bench.run_cycles(50000 + env.rand(100000));
    std::array<chb::FeSettings, 2> settings;
    for (auto& s : settings) {
      s.gain = 256 + uint32_t(env.rand(1024));
      s.dc_shift = uint32_t(env.rand(16));
      s.hist_log2 = 10 + uint32_t(env.rand(11));
    }
    bench.fe_apply(settings);
  }
  bench.finish();
  report(env, bench);
}

TB_TEST(real_if_track, seed_real_if_track, true)
{
  chb::gen::GenConfig cfg = gen_config(env);
  cfg.real_if = true;
  cfg.if_hz = cfg.fs / 2;  // a quarter of the input rate
  Bench bench(env, cfg);
  bench.set_real_if(true, 1u << 30);
  bench.gen.add(satellite(env, 4, 48.0));
  bench.bring_up();
  bench.run_to(5000);
  bench.config_ca(2, 4);
  expect_outcome(env, start_short(bench, 2, 0, bench.now() + 2500, 1), chb::kAccepted, "start");
  bench.run_to(bench.now() + run_samples(env, 0.75));
  bench.finish();
  report(env, bench);
}
