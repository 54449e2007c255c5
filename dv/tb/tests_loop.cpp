#include <cmath>

#include "tb_common.h"

using namespace tb;

namespace {

constexpr uint64_t seed_loop_phase_lock = 0x100C'0001;
constexpr uint64_t seed_loop_data_bit_edge = 0x100C'0002;
constexpr uint64_t seed_loop_negative_doppler = 0x100C'0003;
constexpr uint64_t seed_loop_bit_sync = 0x100C'0004;
constexpr uint64_t seed_loop_secondary_sync = 0x100C'0005;
constexpr uint64_t seed_loop_all64 = 0x100C'0006;
constexpr uint64_t seed_loop_restart = 0x100C'0007;
constexpr uint64_t seed_loop_lowest_rate = 0x100C'0008;
constexpr uint64_t seed_loop_coherent_rule = 0x100C'0009;
constexpr uint64_t seed_loop_lock_loss = 0x100C'000A;
constexpr uint64_t seed_loop_configs = 0x100C'000B;
constexpr uint64_t seed_loop_min_delay_all64 = 0x100C'000C;

// LOOP SETTINGS

struct LoopSetup {
  double pll_hz = 15.0;
  double dll_hz = 1.0;
  bool coherent = true;
  bool fll = false;
  uint32_t carr_order = 3;
  bool code_order2 = false;
  uint32_t prescale = 1;
  uint32_t mean_len = 10;
  uint32_t bit_period = 20;
  double code_period_s = 1e-3;
  uint32_t int_len = 1;
};

// Coefficient word m * 2^-s with a 16-bit mantissa
uint32_t coef(double value)
{
  if (value == 0.0) return 0;
  int s = 0;
  while (s < 63 && std::fabs(value) * std::ldexp(1.0, s + 1) < 32767.0) s++;
  long m = std::lround(value * std::ldexp(1.0, s));
  return uint32_t(m & 0xFFFF) | (uint32_t(s) << 16);
}

double sample_rate(Env& env) { return 1e12 / double(env.options().clocks.smp_ps); }

void setup_loop(Bench& bench, int ch, const LoopSetup& ls)
{
  double fs = sample_rate(bench.env);
  double t = ls.code_period_s * ls.int_len;
  uint32_t cfg = ls.carr_order | (ls.fll ? CHB_LOOP_CFG_FLL : 0) | (ls.coherent ? CHB_LOOP_CFG_COHERENT : 0) |
                 (ls.code_order2 ? CHB_LOOP_CFG_CODE_ORDER2 : 0) | (ls.mean_len << CHB_LOOP_CFG_MEAN_LEN_SHIFT) |
                 (ls.prescale << CHB_LOOP_CFG_PRESCALE_SHIFT) | ((ls.bit_period - 1) << CHB_LOOP_CFG_BIT_PERIOD_SHIFT);
  uint32_t base = chb_loop_reg(ch, 0);
  bench.loop_write(base + CHB_LOOP_CFG, cfg);
  bench.loop_write(base + 0x4, uint32_t(std::lround(-10.0 * std::log10(ls.code_period_s) * 256.0)));
  double wn = ls.pll_hz / 0.7845;
  double k[8] = {};
  k[chb::kC0] = 2.4 * wn * 65536.0 / fs;
  k[chb::kC1] = 1.1 * wn * wn * t * 65536.0 / fs;
  k[chb::kC2] = wn * wn * wn * t * t * 65536.0 / fs;
  if (ls.carr_order != 3) {
    k[chb::kC0] = 2.0 * 0.707 * wn * 65536.0 / fs;
    k[chb::kC1] = wn * wn * t * 65536.0 / fs;
  }
  // FLL terms of a few hertz, and a code integrator two decades below the proportional term
  if (ls.fll) {
    k[chb::kF0] = 0.5 / t * 65536.0 / fs / 8.0;
    k[chb::kF1] = k[chb::kF0] / 64.0;
  }
  k[chb::kAid] = 1.0 / 1540.0;
  k[chb::kD0] = -4.0 * ls.dll_hz / (1.0 + 2.0 * ls.dll_hz * t) * 4294967296.0 / (fs * (ls.coherent ? 8192.0 : 16384.0));
  if (ls.code_order2) k[chb::kD1] = k[chb::kD0] / 100.0;
  for (int n = 0; n < 8; n++) bench.loop_write(0x1000 + 0x20 * ch + 4 * n, coef(k[n]));
}

void loop_bring_up(Bench& bench, uint32_t delay = CHB_LOOP_DELAY_RESET)
{
  bench.bring_up();
  bench.set_loop_delay(delay);
  // Four passes set a lock flag, so that short runs see it
  bench.loop_write(0x0C00, (4u << 24) | (4u << 16) | 0x1000);
}

void config_loop_ca(Bench& bench, int ch, int prn)
{
  chb::ChannelConfig cfg;
  cfg.set_gps_ca(prn);
  cfg.owner = 1;
  bench.config_channel(ch, cfg);
}

// A memory code in the code RAM at base, for a loop-owned channel
void config_loop_mem(Bench& bench, int ch, const std::vector<uint8_t>& chips, uint32_t base)
{
  for (uint32_t w = 0; w * 32 < chips.size(); w++) {
    uint32_t word = 0;
    for (uint32_t b = 0; b < 32 && w * 32 + b < chips.size(); b++) word |= uint32_t(chips[w * 32 + b] & 1) << b;
    bench.write_code_ram(base + w, word);
  }
  chb::ChannelConfig cfg;
  cfg.mode = 1;
  cfg.mem_base = base;
  cfg.owner = 1;
  bench.config_channel(ch, cfg);
}

chb::Command start_code(Bench& bench, int ch, size_t sat, uint64_t sample, uint32_t int_len, uint32_t length,
                        uint32_t stream = 0)
{
  chb::Command cmd = bench.start_for(ch, sat, sample, int_len, stream);
  cmd.code_len = length;
  cmd.code_phase = bench.gen.code_phase_word(sat, double(sample), length);
  return cmd;
}

chb::gen::Satellite memory_sat(Env& env, uint32_t length, double cn0)
{
  chb::gen::Satellite sat = satellite(env, 1, cn0);
  sat.prn = 0;
  sat.chips = chb::gen::SigGen::random_code(length, env.rand(1u << 30) + 1);
  sat.code_phase = double(env.rand(length * 64)) / 64.0;
  return sat;
}

// Carrier phase of the signal minus the replica at sample n, modulo half a cycle
double phase_error(Bench& bench, int ch, size_t sat, uint64_t n)
{
  double e = bench.gen.carr_phase(sat, double(n)) - double(bench.track(ch).carrier(n)) / 4294967296.0;
  e -= std::floor(e * 2.0 + 0.5) / 2.0;
  return e;
}

void report(Env& env, Bench& bench)
{
  env.note(strf("%llu dumps and %llu loop records checked", (unsigned long long)bench.dumps_checked(),
                (unsigned long long)bench.loops_checked()));
}

void check_loops(Env& env, Bench& bench, int ch, size_t at_least)
{
  // After the closing stops every dump has reached the model as well
  uint32_t status = env.rd(chb_loop_reg(ch, 0x8));
  env.check(status == bench.model.loop().status(ch),
            strf("channel %d: LOOP_STATUS 0x%08x, model 0x%08x", ch, status, bench.model.loop().status(ch)));
  auto& loops = bench.design_loops(ch);
  env.check(loops.size() >= at_least,
            strf("channel %d: %zu loop records, expected at least %zu", ch, loops.size(), at_least));
  // An update at or after the closing stop is refused by the rules
  for (const chb::LoopRecord& loop : loops)
    env.check((!loop.refused || loop.dump_sample + bench.loop_delay() >= bench.track(ch).stop_sample()) &&
                  !loop.freewheel,
              strf("channel %d: loop record for the dump at %llu: refused %d, freewheel %d, C/N0 %.1f dB-Hz, "
                   "code lock %d, ePh %d, eC %d",
                   ch, (unsigned long long)loop.dump_sample, loop.refused, loop.freewheel, loop.cn0 / 256.0,
                   loop.code_lock, loop.e_phase, loop.e_code));
}

}  // namespace

// PHASE LOCK THROUGH A DOPPLER RATE
TB_TEST(loop_phase_lock, seed_loop_phase_lock, true)
{
  Bench bench(env, gen_config(env));
  chb::gen::Satellite sat = satellite(env, 9, 48.0);
  sat.doppler_rate = 400.0;
  bench.gen.add(sat);
  loop_bring_up(bench);
  int ch = 21;
  config_loop_ca(bench, ch, 9);
  setup_loop(bench, ch, LoopSetup());
  uint64_t start = bench.now() + 3000;
  expect_outcome(env, start_channel(bench, ch, 0, start, 1), chb::kAccepted, "start");
  bench.run_to(start + run_samples(env, 8.0));
  bench.finish();

  auto& loops = bench.design_loops(ch);
  check_loops(env, bench, ch, 6);
  for (size_t k = 1; k < loops.size(); k++) {
    double e = phase_error(bench, ch, 0, loops[k].dump_sample);
    env.check(std::fabs(e) < 0.08, strf("carrier phase error %.3f cycles at the dump at %llu", e,
                                        (unsigned long long)loops[k].dump_sample));
  }
  env.check(!loops.empty() && loops.back().phase_lock, "phase lock flag not set in the last loop record");
  report(env, bench);
}

// DATA-BIT EDGE INSIDE AN INTEGRATION
TB_TEST(loop_data_bit_edge, seed_loop_data_bit_edge, true)
{
  Bench bench(env, gen_config(env));
  chb::gen::Satellite sat = memory_sat(env, 256, 50.0);
  sat.data = {0, 1, 1, 0, 1, 0, 0, 1};
  sat.bit_periods = 3;
  sat.data_offset = 1;
  bench.gen.add(sat);
  loop_bring_up(bench);
  int ch = 5;
  config_loop_mem(bench, ch, sat.chips, 0x100);
  LoopSetup ls;
  ls.code_period_s = 256.0 / 1.023e6;
  ls.int_len = 2;
  ls.pll_hz = 40.0;
  setup_loop(bench, ch, ls);
  // Integrations of two periods against bits of three: edges fall inside
  uint64_t start = bench.now() + 3000;
  expect_outcome(env, issue(bench, start_code(bench, ch, 0, start, 2, 256)), chb::kAccepted, "start");
  bench.run_to(start + run_samples(env, 4.0));
  bench.finish();
  check_loops(env, bench, ch, 6);
  report(env, bench);
}

// NEGATIVE DOPPLER THROUGH A CARRIER-PHASE WRAP
TB_TEST(loop_negative_doppler, seed_loop_negative_doppler, true)
{
  Bench bench(env, gen_config(env));
  chb::gen::Satellite sat = memory_sat(env, 256, 50.0);
  sat.doppler_hz = -4321.5;
  sat.doppler_rate = -2.0;
  bench.gen.add(sat);
  loop_bring_up(bench);
  int ch = 40;
  config_loop_mem(bench, ch, sat.chips, 0x200);
  LoopSetup ls;
  ls.code_period_s = 256.0 / 1.023e6;
  ls.pll_hz = 40.0;
  setup_loop(bench, ch, ls);
  uint64_t start = bench.now() + 3000;
  chb::Command cmd = start_code(bench, ch, 0, start, 1, 256);
  cmd.carr_phase = 0x00000400;  // a few samples before the phase crosses zero downwards
  expect_outcome(env, issue(bench, cmd), chb::kAccepted, "start");
  bench.run_to(start + run_samples(env, 3.0));
  bench.finish();
  check_loops(env, bench, ch, 8);
  env.check(bench.track(ch).carrier(start + 100) >> 63, "carrier cycle count did not go negative");
  for (const chb::LoopRecord& loop : bench.design_loops(ch))
    env.check(loop.carr_rate < 0, strf("loop carrier rate %d not negative", loop.carr_rate));
  report(env, bench);
}

// BIT SYNC AT THE GENERATOR'S EDGE
TB_TEST(loop_bit_sync, seed_loop_bit_sync, true)
{
  Bench bench(env, gen_config(env));
  const uint32_t length = 128, period = 5;
  chb::gen::Satellite sat = memory_sat(env, length, 50.0);
  sat.data = {0, 1};
  sat.bit_periods = period;
  sat.data_offset = int64_t(env.rand(period));
  bench.gen.add(sat);
  loop_bring_up(bench);
  bench.loop_write(0x0C08, 6);
  int ch = 62;
  config_loop_mem(bench, ch, sat.chips, 0x300);
  LoopSetup ls;
  ls.code_period_s = length / 1.023e6;
  ls.pll_hz = 40.0;
  ls.bit_period = period;
  setup_loop(bench, ch, ls);
  uint64_t start = bench.now() + 3000;
  expect_outcome(env, issue(bench, start_code(bench, ch, 0, start, 1, length)), chb::kAccepted, "start");
  bench.run_to(start + run_samples(env, 5.0));
  bench.finish();
  check_loops(env, bench, ch, 30);

  // Dump n (n = 1 first) ends code period m0 + n - 1; an edge at its start
  // needs (m0 + n - 1 + data_offset) to be a multiple of the bit period
  int64_t m0 = int64_t(std::floor(bench.gen.code_phase(0, double(start)) / length));
  uint32_t want = uint32_t((((-(m0 + sat.data_offset)) % int64_t(period)) + period) % period);
  auto& loops = bench.design_loops(ch);
  env.check(!loops.empty() && loops.back().bit_valid, "bit sync not found");
  if (!loops.empty())
    env.check(loops.back().bit_offset == want,
              strf("bit-sync offset %u, the generator's edges give %u", loops.back().bit_offset, want));
  uint32_t status = env.rd(chb_loop_reg(ch, 0x8));
  env.check(status == bench.model.loop().status(ch),
            strf("LOOP_STATUS 0x%08x, model 0x%08x", status, bench.model.loop().status(ch)));
  report(env, bench);
}

// SECONDARY-CODE SYNC ON A MEMORY CODE
TB_TEST(loop_secondary_sync, seed_loop_secondary_sync, true)
{
  Bench bench(env, gen_config(env));
  const uint32_t length = 128, sl = 20;
  chb::gen::Satellite sat = memory_sat(env, length, 50.0);
  uint64_t code = 0;
  for (uint32_t j = 0; j < sl; j++) {
    sat.secondary.push_back(uint8_t(env.rand(2)));
    code |= uint64_t(sat.secondary.back()) << j;
  }
  bench.gen.add(sat);
  loop_bring_up(bench);
  int ch = 33;
  // The channel tracks the primary code alone, so the secondary chips stay in the prompt signs
  config_loop_mem(bench, ch, sat.chips, 0x400);
  LoopSetup ls;
  ls.code_period_s = length / 1.023e6;
  ls.pll_hz = 40.0;
  setup_loop(bench, ch, ls);
  uint64_t start = bench.now() + 3000;
  expect_outcome(env, issue(bench, start_code(bench, ch, 0, start, 1, length)), chb::kAccepted, "start");
  bench.run_to(start + run_samples(env, 4.0));
  bench.finish();
  check_loops(env, bench, ch, 24);

  env.wr(CHB_LOOP_BASE + 0x424, uint32_t(code));
  env.wr(CHB_LOOP_BASE + 0x428, uint32_t(code >> 32));
  env.wr(CHB_LOOP_BASE + 0x420, uint32_t(ch) | ((sl - 1) << 8) | (1u << 31));
  env.sim().wait_until([&] { return (env.rd(CHB_LOOP_BASE + 0x42C) & 2) != 0; }, 20000, "LOOP_SS_STATUS.done");
  uint32_t status = env.rd(CHB_LOOP_BASE + 0x42C);
  uint32_t info = env.rd(CHB_LOOP_BASE + 0x430);
  chb::SecondarySearch want = bench.model.loop().search(ch, sl - 1, code);
  uint32_t want_status = 2u | (uint32_t(want.valid) << 2) | (want.offset << 8) | ((uint32_t(want.score) & 0xFF) << 16);
  uint32_t want_info = (want.newest_sec & 0x3FF) | ((want.count & 0x7F) << 16);
  env.check(status == want_status, strf("LOOP_SS_STATUS 0x%08x, model 0x%08x", status, want_status));
  env.check(info == want_info, strf("LOOP_SS_INFO 0x%08x, model 0x%08x", info, want_info));

  // The newest dump ends code period m0 + n - 1 of the generator
  auto& loops = bench.design_loops(ch);
  int64_t m0 = int64_t(std::floor(bench.gen.code_phase(0, double(start)) / length));
  uint32_t truth = uint32_t((m0 + int64_t(loops.size()) - 1) % sl);
  env.check(want.valid && want.offset == truth && std::abs(want.score) == int(sl),
            strf("search offset %u score %d, the generator's secondary chip is %u", want.offset, want.score, truth));
  report(env, bench);
}

// ALL 64 CHANNELS LOOP-OWNED
TB_TEST(loop_all64, seed_loop_all64, true)
{
  Bench bench(env, gen_config(env));
  const int visible = 10;
  for (int k = 0; k < visible; k++) bench.gen.add(satellite(env, 2 + 3 * k % 31, 44.0 + double(env.rand(8))));
  loop_bring_up(bench);
  bench.run_to(4000);
  uint64_t base = bench.now() + 8000;
  bench.hold(base);
  for (int ch = 0; ch < 64; ch++) {
    config_loop_ca(bench, ch, 2 + 3 * (ch % visible) % 31);
    setup_loop(bench, ch, LoopSetup());
    expect_outcome(env, issue(bench, bench.start_for(ch, ch % visible, base + env.rand(1024), 1, ch % NUM_STREAMS)),
                   chb::kAccepted, "start");
  }
  bench.release(base);
  bench.run_to(base + 16 * 200);
  env.wr(CHB_STAT_CTRL, CHB_STAT_CTRL_CLEAR);
  bench.run_to(base + run_samples(env, 2.2));
  uint32_t cycles = env.rd(CHB_STAT_CYCLES);
  uint32_t busy = env.rd(CHB_STAT_BUSY);
  double occupancy = cycles ? double(busy) / double(cycles) : 1.0;
  env.note(strf("occupancy %.2f%% (%u busy of %u cycles)", 100 * occupancy, busy, cycles));
  env.check(occupancy <= 0.70, strf("occupancy %.2f%% above 70%%", 100 * occupancy));
  for (int ch = 0; ch < 64; ch++)
    env.check(!(env.rd(chb_ch_reg(ch, CHB_CH_STATUS)) & CHB_CH_STATUS_OVERRUN), strf("channel %d overran", ch));
  env.check(env.rd(CHB_RING_OVERRUNS) == 0, "RING_OVERRUNS not zero");
  bench.finish();
  for (int ch = 0; ch < 64; ch++) check_loops(env, bench, ch, 2);
  report(env, bench);
}

// RESTART ON ANOTHER SATELLITE
TB_TEST(loop_restart, seed_loop_restart, true)
{
  Bench bench(env, gen_config(env));
  const uint32_t length = 256;
  chb::gen::Satellite a = memory_sat(env, length, 50.0);
  chb::gen::Satellite b = memory_sat(env, length, 50.0);
  a.doppler_hz = 2500.0;
  b.doppler_hz = -3100.0;
  bench.gen.add(a);
  bench.gen.add(b);
  loop_bring_up(bench);
  int ch = 12;
  LoopSetup ls;
  ls.code_period_s = length / 1.023e6;
  ls.pll_hz = 40.0;
  config_loop_mem(bench, ch, a.chips, 0x500);
  setup_loop(bench, ch, ls);
  uint64_t start = bench.now() + 3000;
  expect_outcome(env, issue(bench, start_code(bench, ch, 0, start, 1, length)), chb::kAccepted, "start on A");
  bench.run_to(start + run_samples(env, 1.5));

  // Stop after the update of the next dump and before the dump after it
  uint64_t x = bench.now() + 2000;
  while (!bench.track(ch).epoch_at(x)) x++;
  uint64_t stop = x + bench.loop_delay() + 200;
  expect_outcome(env, issue(bench, Bench::stop_at(ch, stop)), chb::kAccepted, "stop");
  bench.run_to(stop + 64);
  env.sim().wait_until([&] { return ch_state(env, ch) == CHB_CH_STATE_IDLE; }, 200000, "channel idle");
  size_t old_records = bench.design_loops(ch).size();

  config_loop_mem(bench, ch, b.chips, 0x600);
  setup_loop(bench, ch, ls);
  uint64_t restart = bench.now() + 3000;
  expect_outcome(env, issue(bench, start_code(bench, ch, 1, restart, 1, length)), chb::kAccepted, "start on B");
  bench.run_to(restart + run_samples(env, 1.5));
  bench.finish();

  auto& loops = bench.design_loops(ch);
  env.check(loops.size() > old_records + 2, "no loop records after the restart");
  if (loops.size() > old_records) {
    const chb::LoopRecord& first = loops[old_records];
    int32_t want_b = bench.gen.carr_rate_word(1, double(first.dump_sample));
    int32_t want_a = bench.gen.carr_rate_word(0, double(first.dump_sample));
    double hz = 1.0 / 4294967296.0 * sample_rate(env);
    env.check(first.first && std::fabs(double(first.carr_rate - want_b) * hz) < 30.0,
              strf("first update after the restart: %.1f Hz, satellite B %.1f Hz, A %.1f Hz", first.carr_rate * hz,
                   want_b * hz, want_a * hz));
  }
  report(env, bench);
}

// LOWEST SAMPLE RATE WITH THE LONGEST LOOP DELAY
TB_TEST(loop_lowest_rate, seed_loop_lowest_rate, true)
{
  // At 4.092 Msps the C/A code rate is a quarter chip per sample, the most the
  // code NCO takes, so negative Doppler keeps it inside
  env.check(env.options().clocks.smp_ps >= 244378, "run this test at 4.092 Msps (--smp-ps 244378)");
  Bench bench(env, gen_config(env));
  chb::gen::Satellite sat = satellite(env, 14, 48.0);
  sat.doppler_hz = -1500.0;
  sat.doppler_rate = 0.0;
  bench.gen.add(sat);
  const uint32_t delay = 0xFFFF, int_len = 17;
  loop_bring_up(bench, delay);
  int ch = 3;
  config_loop_ca(bench, ch, 14);
  LoopSetup ls;
  ls.int_len = int_len;
  ls.prescale = 1;
  setup_loop(bench, ch, ls);
  uint64_t start = bench.now() + 3000;
  expect_outcome(env, start_channel(bench, ch, 0, start, int_len), chb::kAccepted, "start");
  bench.run_to(start + run_samples(env, 1.1 * int_len));
  // Before the closing stop, which refuses the update that would follow it
  uint32_t refused = CHB_FIELD_GET(env.rd(chb_ch_reg(ch, CHB_CH_STATUS)), CHB_CH_STATUS_REFUSED_SHIFT,
                                   CHB_CH_STATUS_REFUSED_MASK);
  env.check(refused == 0, strf("CH_STATUS.refused 0x%03x", refused));
  env.check(!(env.rd(CHB_IRQ_STATUS) & CHB_IRQ_LOOP), "IRQ_STATUS.loop set");
  bench.finish(delay + 3000);
  check_loops(env, bench, ch, 2);
  report(env, bench);
}

// COHERENT RULE: SAME CODE ERROR AT TWO AMPLITUDES, AND UNDER A DATA BIT -1
TB_TEST(loop_coherent_rule, seed_loop_coherent_rule, true)
{
  Bench bench(env, gen_config(env));
  const uint32_t length = 1023;
  chb::gen::Satellite sat = memory_sat(env, length, 65.0);
  sat.data = {0, 1, 1};
  sat.bit_periods = 2;
  bench.gen.add(sat);
  loop_bring_up(bench);
  // Stream 1 is stream 0 with I and Q swapped; twice the gain doubles its amplitude
  std::array<chb::FeSettings, 2> fe;
  fe[1].gain = 1024;
  bench.fe_apply(fe);

  LoopSetup ls;
  ls.code_period_s = length / 1.023e6;
  ls.pll_hz = 40.0;
  ls.dll_hz = 0.2;
  ls.mean_len = 1;
  const int a = 7, b = 8;
  config_loop_mem(bench, a, sat.chips, 0x700);
  config_loop_mem(bench, b, sat.chips, 0x700);
  setup_loop(bench, a, ls);
  setup_loop(bench, b, ls);
  uint64_t start = bench.now() + 3000;
  bench.hold(start);
  // The replica leads the signal by a quarter chip on both
  chb::Command ca = start_code(bench, a, 0, start, 1, length, 0);
  ca.code_phase = (ca.code_phase + (1ull << 30)) % (uint64_t(length) << 32);
  chb::Command cb = ca;
  cb.channel = b;
  cb.stream = 1;
  cb.carr_rate = -ca.carr_rate;
  cb.carr_phase = 0x40000000u - ca.carr_phase;
  expect_outcome(env, bench.command(ca), chb::kAccepted, "start at the first amplitude");
  expect_outcome(env, bench.command(cb), chb::kAccepted, "start at twice the amplitude");
  bench.release(start);
  bench.run_to(start + run_samples(env, 9.0));
  bench.finish();

  auto& la = bench.design_loops(a);
  auto& lb = bench.design_loops(b);
  check_loops(env, bench, a, 8);
  check_loops(env, bench, b, 8);
  env.note(strf("data bits every %u periods", sat.bit_periods));
  for (size_t k = 1; k < 8 && k < la.size() && k < lb.size(); k++) {
    env.note(strf("dump %zu: eC %d and %d", k, la[k].e_code, lb[k].e_code));
    int32_t ea = la[k].e_code, eb = lb[k].e_code;
    env.check(ea > 0 && eb > 0, strf("dump %zu: code discriminators %d and %d, a leading replica gives positive", k,
                                     ea, eb));
    env.check(std::abs(ea - eb) <= 40 + std::abs(ea) / 8,
              strf("dump %zu: code discriminator %d at one amplitude and %d at twice it", k, ea, eb));
  }
  // The prompt changed sign with the data bits meanwhile
  unsigned negative = 0;
  for (const Record& r : bench.design_dumps(a)) negative += int32_t(uint32_t(r.data[6])) < 0;
  env.check(negative >= 2, strf("only %u dumps with a negative prompt", negative));
  report(env, bench);
}

// LOCK LOSS AND FREEWHEEL
TB_TEST(loop_lock_loss, seed_loop_lock_loss, true)
{
  Bench bench(env, gen_config(env));
  const uint32_t length = 256;
  chb::gen::Satellite sat = memory_sat(env, length, 50.0);
  bench.gen.add(sat);
  loop_bring_up(bench);
  int ch = 44;
  config_loop_mem(bench, ch, sat.chips, 0x800);
  LoopSetup ls;
  ls.code_period_s = length / 1.023e6;
  ls.pll_hz = 40.0;
  setup_loop(bench, ch, ls);
  uint64_t start = bench.now() + 3000;
  expect_outcome(env, issue(bench, start_code(bench, ch, 0, start, 1, length)), chb::kAccepted, "start");
  bench.run_to(start + run_samples(env, 1.5));

  // Raise the code-lock threshold between two dumps, well clear of both
  auto& loops = bench.design_loops(ch);
  env.check(!loops.empty() && loops.back().code_lock, "no code lock before the threshold change");
  uint64_t last = loops.empty() ? start : loops.back().dump_sample;
  for (int tries = 0; tries < 4 && !loops.empty() && bench.now() > last + 8000; tries++) {
    bench.run_to(last + 16384 + 3000);
    last = loops.back().dump_sample;
  }
  bench.run_to(last + 4000);
  env.check(bench.design_loops(ch).back().dump_sample == last, "harness: a dump closed during the threshold change");
  bench.loop_write_at(last + 1, CHB_LOOP_BASE + 0x404, (5u << 16) | (60u << 8));
  env.check(bench.now() + 4000 < last + 16384, "harness: the threshold change came too late");
  bench.run_to(last + run_samples(env, 2.0));

  uint32_t irq = env.rd(CHB_IRQ_STATUS);
  uint32_t status = env.rd(chb_loop_reg(ch, 0x8));
  uint32_t lost = env.rd(CHB_LOOP_BASE + (ch < 32 ? 0x410 : 0x414));
  bench.finish();
  bool freewheel = false;
  for (const chb::LoopRecord& loop : bench.design_loops(ch)) {
    if (loop.freewheel) {
      env.check(loop.carr_rate == bench.track(ch).carr_rate_at(loop.dump_sample) &&
                    loop.code_rate == bench.track(ch).code_rate_at(loop.dump_sample),
                "a freewheeling update does not carry the dump's rates");
      freewheel = true;
    }
  }
  env.check(freewheel, "no freewheeling loop record after the lock loss");
  env.check(irq & CHB_IRQ_LOOP, "IRQ_STATUS.loop not set by the lock loss");
  env.check((status & (1u << 9)) && (status & (1u << 2)), strf("LOOP_STATUS 0x%08x without lock_lost and freewheel", status));
  env.check((lost >> (ch & 31)) & 1, "LOOP_LOST bit of the channel not set");
  report(env, bench);
}

// EVERY LOOP SETTING UNDER TRAFFIC
TB_TEST(loop_configs, seed_loop_configs, true)
{
  Bench bench(env, gen_config(env));
  const uint32_t length = 256;
  const int count = 8;
  std::vector<chb::gen::Satellite> sats;
  for (int k = 0; k < count; k++) {
    sats.push_back(memory_sat(env, length, 44.0 + 2.0 * k));
    bench.gen.add(sats.back());
  }
  loop_bring_up(bench);
  bench.loop_write(0x0C04, (3u << 16) | (30u << 8));
  bench.loop_write(0x0C08, 3);
  uint64_t start = bench.now() + 4000;
  bench.hold(start);
  for (int k = 0; k < count; k++) {
    LoopSetup ls;
    ls.code_period_s = length / 1.023e6;
    ls.pll_hz = 30.0 + 5.0 * k;
    ls.dll_hz = 2.0;
    ls.coherent = k & 1;
    ls.fll = (k >> 1) & 1;
    ls.carr_order = (k >> 2) & 1 ? 2 : 3;
    ls.code_order2 = k % 3 == 0;
    ls.mean_len = 1 + uint32_t(env.rand(15));
    ls.prescale = uint32_t(env.rand(3));
    ls.bit_period = 2 + uint32_t(env.rand(30));
    ls.int_len = 1 + uint32_t(k % 2);
    int chan = 8 * k + k % 8;
    chb::ChannelConfig cfg;
    cfg.mode = 1;
    cfg.mem_base = 0x900 + 16 * k;
    cfg.owner = 1;
    cfg.spacing = uint32_t(1638 + env.rand(32768 - 1638));
    for (uint32_t w = 0; w < length / 32; w++) {
      uint32_t word = 0;
      for (uint32_t b = 0; b < 32; b++) word |= uint32_t(sats[k].chips[w * 32 + b]) << b;
      bench.write_code_ram(cfg.mem_base + w, word);
    }
    bench.config_channel(chan, cfg);
    setup_loop(bench, chan, ls);
    expect_outcome(env, bench.command(start_code(bench, chan, k, start + env.rand(256), ls.int_len, length, k % 2)),
                   chb::kAccepted, "start");
  }
  bench.release(start);
  bench.run_to(start + run_samples(env, 3.0));
  bench.finish();
  for (int k = 0; k < count; k++) check_loops(env, bench, 8 * k + k % 8, 4);
  report(env, bench);
}

// ALL 64 CHANNELS ON SHORT CODES AT THE SHORTEST LOOP DELAY
TB_TEST(loop_min_delay_all64, seed_loop_min_delay_all64, true)
{
  Bench bench(env, gen_config(env));
  const uint32_t length = 64;
  const int visible = 8;
  std::vector<chb::gen::Satellite> sats;
  for (int k = 0; k < visible; k++) {
    sats.push_back(memory_sat(env, length, 48.0));
    bench.gen.add(sats.back());
  }
  loop_bring_up(bench, 128);
  bench.run_to(4000);
  uint64_t base = bench.now() + 8000;
  bench.hold(base);
  for (int ch = 0; ch < 64; ch++) {
    int k = ch % visible;
    chb::ChannelConfig cfg;
    cfg.mode = 1;
    cfg.mem_base = 0xA00 + 2 * k;
    cfg.owner = 1;
    if (ch < visible)
      for (uint32_t w = 0; w < 2; w++) {
        uint32_t word = 0;
        for (uint32_t b = 0; b < 32; b++) word |= uint32_t(sats[k].chips[w * 32 + b]) << b;
        bench.write_code_ram(cfg.mem_base + w, word);
      }
    bench.config_channel(ch, cfg);
    LoopSetup ls;
    ls.code_period_s = length / 1.023e6;
    ls.pll_hz = 60.0;
    ls.dll_hz = 5.0;
    ls.prescale = 0;
    setup_loop(bench, ch, ls);
    expect_outcome(env, bench.command(start_code(bench, ch, k, base + env.rand(1024), 1, length, ch % NUM_STREAMS)),
                   chb::kAccepted, "start");
  }
  bench.release(base);
  bench.run_to(base + run_samples(env, 1.0));
  for (int ch = 0; ch < 64; ch++)
    env.check(!(env.rd(chb_ch_reg(ch, CHB_CH_STATUS)) & CHB_CH_STATUS_OVERRUN), strf("channel %d overran", ch));
  env.check(env.rd(CHB_RING_OVERRUNS) == 0, "RING_OVERRUNS not zero");
  bench.finish();
  for (int ch = 0; ch < 64; ch++) check_loops(env, bench, ch, 10);
  report(env, bench);
}
