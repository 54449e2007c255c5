#include <algorithm>
#include <cmath>

#include "tb_common.h"

using namespace tb;

namespace {

constexpr uint64_t seed_itf_registers = 0x17F0'0701;
constexpr uint64_t seed_itf_cw_track = 0x17F0'0702;
constexpr uint64_t seed_itf_two_tones = 0x17F0'0703;
constexpr uint64_t seed_itf_moving_tone = 0x17F0'0704;
constexpr uint64_t seed_itf_pulses = 0x17F0'0705;
constexpr uint64_t seed_itf_time_pps = 0x17F0'0706;
constexpr uint64_t seed_itf_apply_traffic = 0x17F0'0707;
constexpr uint64_t seed_itf_restart = 0x17F0'0708;
constexpr uint64_t seed_itf_notch_clamp = 0x17F0'0709;
constexpr uint64_t seed_itf_blank_index = 0x17F0'070A;
constexpr uint64_t seed_itf_latency = 0x17F0'070B;

constexpr bool HAS_ITF = NUM_STREAMS == 2;

const uint32_t STATUS_REGS[] = {CHB_ITF_NOTCH_FREQ0, CHB_ITF_NOTCH_FREQ1, CHB_ITF_BLANKED, CHB_ITF_LOCK};

uint32_t mu_value(uint32_t step0, uint32_t step1, uint32_t pole0, uint32_t pole1)
{
  return (step0 << CHB_ITF_NOTCH_MU0_SHIFT) | (step1 << CHB_ITF_NOTCH_MU1_SHIFT) |
         (pole0 << CHB_ITF_NOTCH_POLE0_SHIFT) | (pole1 << CHB_ITF_NOTCH_POLE1_SHIFT);
}

uint32_t blank_value(uint32_t threshold, uint32_t hold)
{
  return (threshold << CHB_ITF_BLANK_THRESH_SHIFT) | (hold << CHB_ITF_BLANK_HOLD_SHIFT);
}

// Frequency word of a tone, cycles per sample times 2^32
double freq_cycles(uint32_t word) { return double(int32_t(word)) / 4294967296.0; }

struct ItfRead {
  uint32_t seq = 0;
  std::array<std::array<uint32_t, 4>, 2> status{};  // per stream: FREQ0, FREQ1, BLANKED, LOCK
};

// One consistent read of the status, bracketed by ITF_SEQ
ItfRead read_itf(Env& env)
{
  ItfRead r;
  for (int tries = 0; tries < 4; tries++) {
    r.seq = env.rd(CHB_ITF_SEQ);
    for (unsigned s = 0; s < 2; s++)
      for (unsigned k = 0; k < 4; k++) r.status[s][k] = env.rd(chb_itf_status(s, STATUS_REGS[k]));
    if (env.rd(CHB_ITF_SEQ) == r.seq) return r;
  }
  env.check(false, "ITF_SEQ moved during four reads in a row");
  return r;
}

// The last snapshot against the model: window number, frequency estimates,
// blank counts and lock bits of both streams. In the minimal build every
// register of the unit reads zero.
ItfRead check_itf(Bench& bench, const char* what)
{
  Env& env = bench.env;
  uint64_t before = bench.now();
  ItfRead r = read_itf(env);
  uint64_t after = bench.now();
  if (!HAS_ITF) {
    bool zero = r.seq == 0;
    for (auto& stream : r.status)
      for (uint32_t v : stream) zero = zero && v == 0;
    env.check(zero, strf("%s: an interference register reads non-zero in the minimal build", what));
    return r;
  }
  // A window is readable 16 sample periods and 8 core cycles after its last sample
  uint64_t due = before > 4096 + 20 ? (before - 20) / 4096 : 0;
  env.check(r.seq >= due && r.seq <= after / 4096,
            strf("%s: ITF_SEQ %u read between samples %llu and %llu", what, r.seq, (unsigned long long)before,
                 (unsigned long long)after));
  if (r.seq == 0) return r;
  for (int s = 0; s < NUM_STREAMS; s++) {
    chb::ItfSnapshot snap;
    if (!bench.model.itf_snapshot(s, r.seq, snap)) {
      env.check(false, strf("%s: the model has no window %u", what, r.seq));
      continue;
    }
    const uint32_t want[4] = {snap.freq[0], snap.freq[1], snap.blanked, snap.lock};
    const char* names[4] = {"ITF_NOTCH_FREQ0", "ITF_NOTCH_FREQ1", "ITF_BLANKED", "ITF_LOCK"};
    for (int k = 0; k < 4; k++)
      env.check(r.status[s][k] == want[k], strf("%s: window %u stream %d %s 0x%08x, model 0x%08x", what, r.seq, s,
                                                names[k], r.status[s][k], want[k]));
  }
  return r;
}

// The last histogram window of each stream against the model: the counts see
// the unit's output through the gain
void check_hist(Bench& bench, const char* what)
{
  Env& env = bench.env;
  uint32_t seq = 0;
  std::array<std::array<uint32_t, 8>, 2> counts{};
  bool steady = false;
  for (int tries = 0; tries < 4 && !steady; tries++) {
    seq = env.rd(CHB_FE_HIST_SEQ);
    for (int s = 0; s < NUM_STREAMS; s++)
      for (unsigned b = 0; b < 8; b++) counts[s][b] = env.rd(chb_fe_hist(s, b));
    steady = env.rd(CHB_FE_HIST_SEQ) == seq;
  }
  env.check(steady, strf("%s: FE_HIST_SEQ moved during four reads in a row", what));
  if (!steady || seq == 0) return;
  for (int s = 0; s < NUM_STREAMS; s++) {
    const chb::HistWindow* window = nullptr;
    for (const chb::HistWindow& w : bench.model.hist(s))
      if (w.seq == seq) window = &w;
    if (!window) {
      env.check(false, strf("%s: the model has no histogram window %u", what, seq));
      continue;
    }
    for (unsigned b = 0; b < 8; b++)
      env.check(counts[s][b] == window->count[b], strf("%s: histogram window %u stream %d bin %u: %u, model %u", what,
                                                       seq, s, b, counts[s][b], window->count[b]));
  }
}

// Settings with a short histogram window, so that each check sees a new one
std::array<chb::FeSettings, 2> short_hist()
{
  std::array<chb::FeSettings, 2> st;
  for (auto& s : st) s.hist_log2 = 11;
  return st;
}

// Run in steps, checking the snapshot after each
void run_checking(Bench& bench, uint64_t until, uint64_t step, const char* what)
{
  while (bench.now() < until) {
    bench.run_to(std::min(until, bench.now() + step));
    check_itf(bench, what);
    check_hist(bench, what);
  }
}

void check_near(Env& env, uint32_t word, double hz, double fs, double tolerance_hz, const char* what)
{
  double seen = freq_cycles(word) * fs;
  env.check(std::fabs(seen - hz) <= tolerance_hz,
            strf("%s: estimate %.0f Hz, tone at %.0f Hz", what, seen, hz));
}

// Mean prompt power over noise-arm power in the last half of a channel's dumps
double prompt_ratio(Bench& bench, int ch)
{
  const auto& records = bench.design_dumps(ch);
  double prompt = 0, noise = 0;
  for (size_t k = records.size() / 2; k < records.size(); k++) {
    chb::Dump dump;
    if (!chb::decode_dump(records[k].data, dump)) continue;
    prompt += double(dump.acc[4]) * dump.acc[4] + double(dump.acc[5]) * dump.acc[5];
    noise += double(dump.acc[10]) * dump.acc[10] + double(dump.acc[11]) * dump.acc[11];
  }
  return noise > 0 ? prompt / noise : 0;
}

// Channels on a 64-chip code close a dump every 256 samples, so every
// stretch of samples between two settings is checked
void start_short(Bench& bench, int first, int count, uint64_t at)
{
  bench.hold(at);
  for (int ch = first; ch < first + count; ch++) {
    bench.config_ca(ch, 1 + ch % 32);
    chb::Command cmd = bench.start_for(ch, 0, at + bench.env.rand(256), 1, ch % NUM_STREAMS);
    cmd.code_len = 64;
    cmd.code_rate = 1u << 30;
    cmd.code_phase = uint64_t(bench.env.rand(64)) << 32;
    expect_outcome(bench.env, issue(bench, cmd), chb::kAccepted, "start of a short-code channel");
  }
  bench.release(at);
}

void report(Env& env, Bench& bench)
{
  env.note(strf("%llu dumps checked", (unsigned long long)bench.dumps_checked()));
}

}  // namespace

// REGISTERS

TB_TEST(itf_registers, seed_itf_registers, true)
{
  Bench bench(env, gen_config(env));
  bench.bring_up();
  env.check(bool(env.rd(CHB_BUILD) & CHB_BUILD_HAS_ITF) == HAS_ITF, "BUILD.HAS_ITF");

  // Reset values, field masks and the pole clamp
  uint32_t mu_reset = HAS_ITF ? CHB_ITF_NOTCH_MU_RESET : 0;
  env.check(env.rd(CHB_ITF_CTRL) == 0 && env.rd(CHB_ITF_BLANK) == 0 && env.rd(CHB_ITF_NOTCH_MU) == mu_reset,
            strf("reset values 0x%08x 0x%08x 0x%08x", env.rd(CHB_ITF_CTRL), env.rd(CHB_ITF_BLANK),
                 env.rd(CHB_ITF_NOTCH_MU)));
  struct Case {
    uint32_t addr, write, read;
  };
  const Case cases[] = {
      {CHB_ITF_CTRL, 0xFFFFFFFF, HAS_WIDE ? 0x777u : 0x77u},
      {CHB_ITF_CTRL, 0x00000025, 0x25},
      {CHB_ITF_BLANK, 0xFFFFFFFF, 0x00FFFFFF}, {CHB_ITF_BLANK, 0x12345678, 0x00345678},
      {CHB_ITF_NOTCH_MU, 0xFFFFFFFF, 0xAAFF},  {CHB_ITF_NOTCH_MU, 0x00000000, 0x2200},
      {CHB_ITF_NOTCH_MU, 0x000019C3, 0x29C3},  {CHB_ITF_NOTCH_MU, 0x0000A2B1, 0xA2B1},
  };
  for (const Case& c : cases) {
    env.wr(c.addr, c.write);
    uint32_t seen = env.rd(c.addr);
    uint32_t want = HAS_ITF ? c.read : 0;
    env.check(seen == want, strf("0x%03x written 0x%08x reads 0x%08x, expected 0x%08x", c.addr, c.write, seen, want));
  }
  // The status registers ignore writes
  for (uint32_t addr = 0x210; addr <= 0x230; addr += 4) {
    env.wr(addr, 0xFFFFFFFF);
    env.check(env.rd(addr) == 0, strf("0x%03x reads 0x%08x after a write before any window", addr, env.rd(addr)));
  }
  env.wr(CHB_ITF_CTRL, 0);
  env.wr(CHB_ITF_BLANK, 0);
  env.wr(CHB_ITF_NOTCH_MU, CHB_ITF_NOTCH_MU_RESET);

  // Traffic with every function applied: the minimal build is unchanged and reads zero
  bench.gen.add(satellite(env, 5, 47.0));
  chb::gen::Tone tone;
  tone.freq_hz = 0.9e6;
  tone.power = 900.0;
  bench.gen.add(tone);
  bench.run_to(3000);
  std::array<chb::FeSettings, 2> st = short_hist();
  for (auto& s : st) {
    s.itf_ctrl = 7;
    s.itf_blank = blank_value(60, 8);
    s.itf_mu = mu_value(13, 13, 6, 6);
  }
  bench.fe_apply(st);
  bench.config_ca(9, 5);
  uint64_t start = bench.now() + 2500;
  expect_outcome(env, start_channel(bench, 9, 0, start, 1), chb::kAccepted, "start");
  start_short(bench, 10, 2, start + 50);
  run_checking(bench, bench.now() + run_samples(env, 0.4), 8192, "traffic");
  bench.finish();
  check_itf(bench, "end");
  report(env, bench);
}

// A STRONG CW IN THE BAND

TB_TEST(itf_cw_track, seed_itf_cw_track, true)
{
  chb::gen::GenConfig cfg = gen_config(env);
  Bench bench(env, cfg);
  bench.gen.add(satellite(env, 14, 48.0));
  chb::gen::Tone tone;
  tone.freq_hz = 1.2e6 + double(env.rand(200000));
  tone.power = 1600.0;  // 16 dB over the noise of each component
  tone.phase = double(env.rand(1000)) / 1000.0;
  bench.gen.add(tone);
  bench.bring_up();
  bench.run_to(2000);

  // Notch 0 of both streams; the second stream sees the tone at minus its frequency
  std::array<chb::FeSettings, 2> st = short_hist();
  for (auto& s : st) {
    s.itf_ctrl = CHB_ITF_CTRL_NOTCH0_EN;
    s.itf_mu = mu_value(15, 10, 6, 6);
  }
  bench.fe_apply(st);
  bench.config_ca(20, 14);
  bench.config_ca(45, 14);
  uint64_t start = bench.now() + 3000;
  bench.hold(start);
  expect_outcome(env, start_channel(bench, 20, 0, start, 1, 0), chb::kAccepted, "start on stream 0");
  expect_outcome(env, start_channel(bench, 45, 0, start + 7, 1, NUM_STREAMS - 1), chb::kAccepted,
                 "start on the last stream");
  bench.release(start);
  start_short(bench, 60, 2, start + 300);
  run_checking(bench, start + run_samples(env, 1.2), 16384, "tone");
  ItfRead last = check_itf(bench, "last window");
  bench.finish();

  if (HAS_ITF) {
    check_near(env, last.status[0][0], tone.freq_hz, cfg.fs, 20e3, "stream 0 notch 0");
    check_near(env, last.status[1][0], -tone.freq_hz, cfg.fs, 20e3, "stream 1 notch 0");
    env.check(last.status[0][3] == 1 && last.status[1][3] == 1,
              strf("ITF_LOCK 0x%x and 0x%x, expected notch 0 locked alone", last.status[0][3], last.status[1][3]));
    // The second stream swaps I and Q, which mirrors the Doppler, so only the
    // first one is expected to correlate
    double ratio = prompt_ratio(bench, 20);
    env.check(ratio > 4, strf("prompt over noise %.1f behind the notch", ratio));
    env.note(strf("prompt over noise %.1f", ratio));
  }
  report(env, bench);
}

// TWO TONES ON TWO NOTCHES

TB_TEST(itf_two_tones, seed_itf_two_tones, true)
{
  chb::gen::GenConfig cfg = gen_config(env);
  Bench bench(env, cfg);
  bench.gen.add(satellite(env, 23, 47.0));
  chb::gen::Tone strong, weak;
  strong.freq_hz = 2.1e6 + double(env.rand(100000));
  strong.power = 2500.0;
  weak.freq_hz = -3.4e6 - double(env.rand(100000));
  weak.power = 900.0;
  weak.phase = 0.37;
  bench.gen.add(strong);
  bench.gen.add(weak);
  bench.bring_up();
  bench.run_to(2000);

  std::array<chb::FeSettings, 2> st = short_hist();
  for (auto& s : st) {
    s.itf_ctrl = CHB_ITF_CTRL_NOTCH0_EN | CHB_ITF_CTRL_NOTCH1_EN;
    s.itf_mu = mu_value(15, 15, 6, 7);
  }
  bench.fe_apply(st);
  bench.config_ca(3, 23);
  uint64_t start = bench.now() + 3000;
  expect_outcome(env, start_channel(bench, 3, 0, start, 1, 0), chb::kAccepted, "start");
  start_short(bench, 4, 2, start + 50);
  run_checking(bench, bench.now() + run_samples(env, 1.0), 16384, "two tones");
  ItfRead last = check_itf(bench, "last window");
  bench.finish();

  if (HAS_ITF) {
    for (int s = 0; s < 2; s++) {
      double sign = s ? -1.0 : 1.0;
      double f0 = freq_cycles(last.status[s][0]) * cfg.fs, f1 = freq_cycles(last.status[s][1]) * cfg.fs;
      bool straight = std::fabs(f0 - sign * strong.freq_hz) < 20e3 && std::fabs(f1 - sign * weak.freq_hz) < 20e3;
      bool crossed = std::fabs(f1 - sign * strong.freq_hz) < 20e3 && std::fabs(f0 - sign * weak.freq_hz) < 20e3;
      env.check(straight || crossed, strf("stream %d: estimates %.0f and %.0f Hz, tones at %.0f and %.0f Hz", s, f0,
                                          f1, sign * strong.freq_hz, sign * weak.freq_hz));
      env.check(last.status[s][3] & 1, strf("stream %d: notch 0 not locked (ITF_LOCK 0x%x)", s, last.status[s][3]));
    }
  }
  report(env, bench);
}

// A TONE THAT MOVES

TB_TEST(itf_moving_tone, seed_itf_moving_tone, true)
{
  chb::gen::GenConfig cfg = gen_config(env);
  Bench bench(env, cfg);
  bench.gen.add(satellite(env, 30, 47.0));
  chb::gen::Tone tone;
  tone.freq_hz = -1.5e6;
  tone.rate_hz_s = 6e8 + double(env.rand(100)) * 1e6;  // about 0.6 MHz per millisecond
  tone.power = 1600.0;
  bench.gen.add(tone);
  bench.bring_up();
  bench.run_to(2000);

  std::array<chb::FeSettings, 2> st = short_hist();
  for (auto& s : st) {
    s.itf_ctrl = CHB_ITF_CTRL_NOTCH0_EN;
    s.itf_mu = mu_value(14, 10, 5, 6);
  }
  bench.fe_apply(st);
  bench.config_ca(50, 30);
  uint64_t start = bench.now() + 3000;
  expect_outcome(env, start_channel(bench, 50, 0, start, 1), chb::kAccepted, "start");
  start_short(bench, 51, 2, start + 50);
  uint64_t end = bench.now() + run_samples(env, 1.0);
  unsigned followed = 0, windows = 0;
  while (bench.now() < end) {
    bench.run_to(bench.now() + 8192);
    ItfRead r = check_itf(bench, "moving tone");
    if (!HAS_ITF || r.seq < 8) continue;
    // The tone at the end of the window
    double n = double(uint64_t(r.seq) * 4096);
    double hz = tone.freq_hz + tone.rate_hz_s * n / cfg.fs;
    double seen = freq_cycles(r.status[0][0]) * cfg.fs;
    windows++;
    followed += std::fabs(seen - hz) < 40e3;
  }
  bench.finish();
  if (HAS_ITF)
    env.check(windows >= 4 && followed == windows, strf("estimate followed the tone in %u of %u windows", followed,
                                                        windows));
  report(env, bench);
}

// PULSES

TB_TEST(itf_pulses, seed_itf_pulses, true)
{
  chb::gen::GenConfig cfg = gen_config(env);
  Bench bench(env, cfg);
  bench.gen.add(satellite(env, 9, 47.0));
  chb::gen::Pulse pulse;
  pulse.start = 20000;
  pulse.length = 40 + env.rand(40);
  pulse.period = 2900 + env.rand(300);
  pulse.power = 8000.0;
  pulse.freq_hz = 0.7e6;
  pulse.random_phase = true;
  bench.gen.add(pulse);
  bench.bring_up();
  bench.run_to(2000);

  const uint32_t hold = 12 + uint32_t(env.rand(20));
  std::array<chb::FeSettings, 2> st = short_hist();
  st[0].itf_ctrl = CHB_ITF_CTRL_BLANK_EN;
  st[1].itf_ctrl = CHB_ITF_CTRL_BLANK_EN | CHB_ITF_CTRL_NOTCH0_EN;
  for (auto& s : st) s.itf_blank = blank_value(45, hold);
  bench.fe_apply(st);
  bench.config_ca(33, 9);
  bench.config_ca(34, 9);
  uint64_t start = bench.now() + 3000;
  bench.hold(start);
  expect_outcome(env, start_channel(bench, 33, 0, start, 1, 0), chb::kAccepted, "start");
  expect_outcome(env, start_channel(bench, 34, 0, start, 1, NUM_STREAMS - 1), chb::kAccepted, "start");
  bench.release(start);
  start_short(bench, 40, 4, start + 100);
  run_checking(bench, start + run_samples(env, 0.8), 12288, "pulses");
  ItfRead last = check_itf(bench, "last window");

  // With the DC estimate held, d takes few values and some sit exactly on the
  // threshold, which does not blank
  std::array<chb::FeSettings, 2> edge = st;
  for (auto& s : edge) {
    s.dc_shift = 0;
    s.itf_blank = blank_value(12, uint32_t(env.rand(3)));
  }
  bench.fe_apply(edge);
  run_checking(bench, bench.now() + 3 * 4096, 4096, "threshold edge");
  bench.finish();

  if (HAS_ITF) {
    // Each pulse blanks at least its length plus the hold, less a few edge samples near zero
    uint64_t end = uint64_t(last.seq) * 4096;
    uint64_t pulses = end > pulse.start ? (end - pulse.start) / pulse.period : 0;
    uint64_t least = pulses * (pulse.length + hold - 4);
    for (int s = 0; s < 2; s++)
      env.check(last.status[s][2] >= least, strf("stream %d: %u blanked, expected at least %llu", s,
                                                  last.status[s][2], (unsigned long long)least));
    env.note(strf("%u and %u samples blanked over %llu pulses", last.status[0][2], last.status[1][2],
                  (unsigned long long)pulses));
  }
  report(env, bench);
}

// TIME MARK AND PPS WITH THE UNIT ON AND BYPASSED

TB_TEST(itf_time_pps, seed_itf_time_pps, true)
{
  Bench bench(env, gen_config(env));
  chb::gen::Tone tone;
  tone.freq_hz = 0.6e6;
  tone.power = 1600.0;
  bench.gen.add(tone);
  bench.bring_up();
  const ClockConfig& clocks = env.sim().clocks();
  env.wr(CHB_TIME_SUB_STEP, uint32_t(std::llround(std::ldexp(double(clocks.core_ps) / double(clocks.smp_ps), 32))));
  bench.run_to(3000);
  env.wr(CHB_IRQ_STATUS, CHB_IRQ_TIME_MARK | CHB_IRQ_PPS);

  const double pps_tolerance = double(clocks.core_ps) / 2 + double(clocks.smp_ps) / 65536.0;
  std::vector<uint64_t> marks;
  for (int pass = 0; pass < 4; pass++) {
    bool on = !(pass & 1);
    std::array<chb::FeSettings, 2> st = short_hist();
    for (auto& s : st) {
      s.itf_ctrl = on ? 7 : 0;
      s.itf_blank = blank_value(200, 4);
      s.itf_mu = mu_value(12, 12, 6, 6);
    }
    bench.fe_apply(st);
    const char* mode = on ? "unit enabled" : "unit bypassed";

    // A time mark in the middle of a sample period: its index is exact
    uint64_t n = bench.now() + 500 + env.rand(500);
    uint64_t at = uint64_t(env.samples().instant_ps(double(n) + 0.5));
    env.sim().at(at, [&] { env.top().i_time_mark = 1; });
    env.sim().at(at + 6 * clocks.core_ps, [&] { env.top().i_time_mark = 0; });
    marks.push_back(n);
    env.sim().wait_until([&] { return env.sim().now_ps() > at + 40 * clocks.core_ps; }, 0, "time mark");
    env.check(env.rd(CHB_TMARK_STATUS) & CHB_TMARK_STATUS_VALID, strf("%s: TMARK_STATUS.valid not set", mode));
    uint32_t lo = env.rd(CHB_TMARK_IDX_LO);
    uint32_t hi = env.rd(CHB_TMARK_IDX_HI);
    uint64_t index = (uint64_t(hi & 0xFFFF) << 32) | lo;
    env.check(index == n, strf("%s: time mark in sample %llu stamped %llu+%u/65536", mode, (unsigned long long)n,
                               (unsigned long long)index, hi >> 16));

    // One PPS edge at a chosen receiver time
    env.wr(CHB_TIME_CTRL, 0);
    env.sim().cycles(40);
    uint64_t next = bench.now() + 3000 + env.rand(500);
    uint32_t frac = uint32_t(env.rand(65536));
    env.wr(CHB_PPS_NEXT_LO, uint32_t(next));
    env.wr(CHB_PPS_NEXT_HI, uint32_t(next >> 32) | (frac << CHB_PPS_NEXT_FRAC_SHIFT));
    env.wr(CHB_PPS_PERIOD_INT, 1000000);
    env.wr(CHB_PPS_PERIOD_FRAC, 0);
    env.wr(CHB_PPS_WIDTH, 30);
    env.pps().clear();
    env.wr(CHB_TIME_CTRL, CHB_TIME_CTRL_PPS_EN);
    env.sim().wait_until([&] { return !env.pps().edges().empty(); }, 0, "PPS edge");
    double error = double(env.pps().edges()[0].time_ps) - env.samples().instant_ps(double(next) + frac / 65536.0);
    env.check(std::fabs(error) <= pps_tolerance,
              strf("%s: PPS edge %.0f ps from receiver time %llu+%u/65536", mode, error, (unsigned long long)next, frac));
    env.wr(CHB_TIME_CTRL, 0);
    bench.run_cycles(2000);
    check_itf(bench, mode);
  }
  bench.run_cycles(20000);
  auto& records = bench.tmarks();
  env.check(records.size() == marks.size(), strf("%zu time-mark records for %zu marks", records.size(), marks.size()));
  for (size_t k = 0; k < records.size() && k < marks.size(); k++) {
    uint64_t index = records[k].data[1] & chb::kIndexMask;
    env.check(index == marks[k], strf("time-mark record %zu: index %llu, mark in sample %llu", k,
                                      (unsigned long long)index, (unsigned long long)marks[k]));
  }
  bench.finish();
}

// EVERY SETTING CHANGED UNDER TRAFFIC

TB_TEST(itf_apply_traffic, seed_itf_apply_traffic, true)
{
  chb::gen::GenConfig cfg = gen_config(env);
  Bench bench(env, cfg);
  for (int k = 0; k < 3; k++) bench.gen.add(satellite(env, 2 + 5 * k, 46.0));
  chb::gen::Tone tone;
  tone.freq_hz = 1.7e6;
  tone.power = 1200.0;
  bench.gen.add(tone);
  chb::gen::Tone second;
  second.freq_hz = -0.8e6;
  second.power = 500.0;
  bench.gen.add(second);
  chb::gen::Pulse pulse;
  pulse.start = 9000;
  pulse.length = 30;
  pulse.period = 1700;
  pulse.power = 6000.0;
  pulse.freq_hz = -2.2e6;
  pulse.random_phase = true;
  bench.gen.add(pulse);
  bench.bring_up();
  bench.run_to(3000);
  uint64_t start = bench.now() + 3000;
  bench.hold(start);
  for (int k = 0; k < 3; k++) {
    bench.config_ca(10 + 20 * k, 2 + 5 * k);
    expect_outcome(env, start_channel(bench, 10 + 20 * k, k, start + env.rand(64), 1, k % NUM_STREAMS),
                   chb::kAccepted, "start");
  }
  bench.release(start);
  start_short(bench, 56, 4, start + 200);

  // One setting at a time, then all at random
  struct Step {
    uint32_t ctrl0, ctrl1, threshold, hold, step0, step1, pole0, pole1;
  };
  const Step steps[] = {
      {2, 2, 0, 0, 10, 10, 6, 6},      // notch 0 on
      {3, 2, 0, 0, 10, 10, 6, 6},      // blanking on stream 0, threshold 0
      {3, 3, 50, 0, 10, 10, 6, 6},     // threshold
      {3, 3, 50, 40, 10, 10, 6, 6},    // hold
      {3, 7, 50, 40, 10, 10, 6, 6},    // notch 1 on stream 1
      {7, 7, 50, 40, 15, 10, 6, 6},    // step of notch 0
      {7, 7, 50, 40, 15, 13, 6, 6},    // step of notch 1
      {7, 7, 50, 40, 15, 13, 3, 6},    // pole of notch 0
      {7, 7, 50, 40, 15, 13, 3, 15},   // pole of notch 1, clamped to 10
      {5, 7, 50, 40, 15, 13, 3, 10},   // notch 0 off on stream 0: its estimate holds
      {7, 6, 50, 40, 15, 13, 3, 10},   // on again, blanking off on stream 1
      {1, 0, 20, 3, 0, 0, 2, 2},       // notches off
  };
  std::vector<Step> plan(std::begin(steps), std::end(steps));
  for (int k = 0; k < 4; k++) {
    Step s;
    s.ctrl0 = uint32_t(env.rand(8));
    s.ctrl1 = uint32_t(env.rand(8));
    s.threshold = uint32_t(env.rand(256));
    s.hold = uint32_t(env.rand(3) ? env.rand(100) : env.rand(65536));
    s.step0 = uint32_t(env.rand(16));
    s.step1 = uint32_t(env.rand(16));
    s.pole0 = uint32_t(env.rand(16));
    s.pole1 = uint32_t(env.rand(16));
    plan.push_back(s);
  }

  uint64_t per_step = run_samples(env, 0.07);
  for (const Step& s : plan) {
    std::array<chb::FeSettings, 2> st = short_hist();
    st[0].itf_ctrl = s.ctrl0;
    st[1].itf_ctrl = s.ctrl1;
    for (auto& f : st) {
      f.itf_blank = blank_value(s.threshold, s.hold);
      f.itf_mu = mu_value(s.step0, s.step1, s.pole0, s.pole1);
    }
    bench.run_cycles(env.rand(20000));
    check_itf(bench, "before an apply");
    bench.fe_apply(st);
    if (HAS_ITF)
      env.check(env.rd(CHB_ITF_NOTCH_MU) == chb::ItfUnit::mu_write(st[0].itf_mu),
                strf("ITF_NOTCH_MU reads 0x%08x after writing 0x%08x", env.rd(CHB_ITF_NOTCH_MU), st[0].itf_mu));
    run_checking(bench, bench.now() + per_step, 8192, "after an apply");
  }
  bench.finish();
  check_itf(bench, "end");
  report(env, bench);
}

// STOP, RESTART AND CORE RESET

TB_TEST(itf_restart, seed_itf_restart, true)
{
  chb::gen::GenConfig cfg = gen_config(env);
  Bench bench(env, cfg);
  bench.gen.add(satellite(env, 17, 46.0));
  chb::gen::Tone tone;
  tone.freq_hz = -2.6e6;
  tone.power = 1600.0;
  bench.gen.add(tone);
  chb::gen::Pulse pulse;
  pulse.start = 3000;
  pulse.length = 25;
  pulse.period = 1100;
  pulse.power = 7000.0;
  pulse.freq_hz = 1.1e6;
  pulse.random_phase = true;
  bench.gen.add(pulse);
  bench.bring_up();
  bench.run_to(2000);

  std::array<chb::FeSettings, 2> st = short_hist();
  st[0].itf_ctrl = 7;
  st[1].itf_ctrl = 3;
  for (auto& s : st) {
    s.itf_blank = blank_value(50, 10);
    s.itf_mu = mu_value(14, 12, 6, 8);
  }
  bench.fe_apply(st);
  start_short(bench, 0, 2, bench.now() + 2000);
  run_checking(bench, 3 * 4096 + 1500, 4096, "first run");
  bench.finish(200);

  // A stop within a window gives no snapshot for it and keeps the registers
  uint64_t mid = (bench.now() / 4096 + 1) * 4096 + 1500;
  bench.run_to(mid);
  ItfRead first = check_itf(bench, "first run");
  if (HAS_ITF)
    env.check(first.seq == mid / 4096, strf("ITF_SEQ %u at sample %llu", first.seq, (unsigned long long)mid));
  env.fe_stop();
  bench.note_break();
  env.sim().wait_until([&] { return !(env.rd(CHB_STATUS) & CHB_STATUS_FE_RUNNING); }, 20000, "front end stopped");
  env.sim().cycles(20000);
  ItfRead stopped = read_itf(env);
  env.check(stopped.seq == first.seq && stopped.status == first.status,
            strf("registers changed across the stop: ITF_SEQ %u, was %u", stopped.seq, first.seq));

  // The next run, in real-IF mode, starts with every function disabled and
  // every state cleared although the shadows still hold the first settings
  env.wr(CHB_FE_IF_STEP, 0x3C000000u);
  bench.set_real_if(true, 0x3C000000u);
  env.fe_start(CHB_FE_CTRL_MODE_REAL_IF);
  bench.run_to(4096 + 200);
  ItfRead fresh = check_itf(bench, "second run before its apply");
  if (HAS_ITF) {
    env.check(fresh.seq == 1, strf("ITF_SEQ %u after the restart, expected 1", fresh.seq));
    bool zero = true;
    for (auto& stream : fresh.status)
      for (uint32_t v : stream) zero = zero && v == 0;
    env.check(zero, "window 1 of a restart shows an enabled function or an old state");
    env.check(env.rd(CHB_ITF_CTRL) == 0x37, strf("ITF_CTRL shadow 0x%08x after the restart", env.rd(CHB_ITF_CTRL)));
  }
  bench.fe_apply(st);
  start_short(bench, 2, 2, bench.now() + 2000);
  run_checking(bench, bench.now() + 3 * 4096, 4096, "second run");
  bench.finish(200);
  env.fe_stop();
  bench.note_break();
  env.sim().wait_until([&] { return !(env.rd(CHB_STATUS) & CHB_STATUS_FE_RUNNING); }, 20000, "front end stopped");

  // A core reset clears the status and returns the shadows to their reset values
  env.top().i_core_rst_n = 0;
  env.axil().abandon();
  env.mem().reset();
  env.sim().cycles(10);
  env.release_core_reset();
  bench.note_core_reset();
  ItfRead cleared = read_itf(env);
  bool zero = cleared.seq == 0;
  for (auto& stream : cleared.status)
    for (uint32_t v : stream) zero = zero && v == 0;
  env.check(zero, "an interference status register is not zero after a core reset");
  uint32_t mu_reset = HAS_ITF ? CHB_ITF_NOTCH_MU_RESET : 0;
  env.check(env.rd(CHB_ITF_CTRL) == 0 && env.rd(CHB_ITF_BLANK) == 0 && env.rd(CHB_ITF_NOTCH_MU) == mu_reset,
            "interference shadows not at their reset values after a core reset");
}

// NOTCH OUTPUT CLAMP
// A notch at pole shift 10 under a constant input builds its state to 1,024
// times the input. Applying pole shift 2 then makes q a quarter of that state,
// far past the 17-bit range of y, until the state decays. A gain of 64 maps
// the clamped output to magnitude 4 and anything wider to 8.
namespace {

constexpr int kClampLevel = 40;

struct ClampPlan {
  uint64_t rise = 6000;    // input goes to +level
  uint64_t fall = 46000;   // input goes to -level
  uint64_t end = 86000;
};

// Reads the histogram window that holds sample n, just after it closes
std::array<uint32_t, 8> hist_after(Bench& bench, uint64_t n, uint32_t log2_window, const char* what)
{
  uint64_t size = uint64_t(1) << log2_window;
  uint64_t last = (n / size + 1) * size - 1;
  bench.run_to(last + 200);
  check_hist(bench, what);
  std::array<uint32_t, 8> counts{};
  for (unsigned b = 0; b < 8; b++) counts[b] = bench.env.rd(chb_fe_hist(0, b));
  return counts;
}

}  // namespace

TB_TEST(itf_notch_clamp, seed_itf_notch_clamp, true)
{
  Bench bench(env, gen_config(env));
  bench.gen.add(satellite(env, 5));  // truth for the channel starts only
  ClampPlan plan;
  env.samples().set_source([plan](uint64_t n) {
    PinSample sample;
    int8_t level = n < plan.rise ? 0 : (n < plan.fall ? kClampLevel : -kClampLevel);
    for (int s = 0; s < NUM_STREAMS; s++) {
      sample.i[s] = level;
      sample.q[s] = level;
    }
    return sample;
  });
  bench.bring_up();
  bench.run_to(1000);

  // The DC estimate stays at zero: the input is zero until the hold applies
  std::array<chb::FeSettings, 2> st;
  for (auto& f : st) {
    f.gain = 64;
    f.dc_shift = 0;
    f.hist_log2 = 12;
    f.itf_ctrl = CHB_ITF_CTRL_NOTCH0_EN;
    f.itf_mu = mu_value(0, 0, 10, 10);
  }
  bench.fe_apply(st);
  env.check(env.rd48(CHB_FE_APPLIED_IDX_LO, CHB_FE_APPLIED_IDX_HI) < plan.rise, "harness: first apply too late");
  start_short(bench, 0, 2, plan.rise - 2000);

  for (int pass = 0; pass < 2; pass++) {
    uint64_t settle = pass ? plan.fall : plan.rise;
    const char* what = pass ? "clamp at +65535" : "clamp at -65536";
    bench.run_to(settle + 36000);
    for (auto& f : st) f.itf_mu = mu_value(0, 0, 2, 10);
    bench.fe_apply(st);
    uint64_t applied = env.rd48(CHB_FE_APPLIED_IDX_LO, CHB_FE_APPLIED_IDX_HI);
    std::array<uint32_t, 8> counts = hist_after(bench, applied, 12, what);
    if (HAS_ITF) {
      env.check(counts[4] >= 2 && counts[7] == 0,
                strf("%s: window of sample %llu has %u components at magnitude 4 and %u at 7 or more", what,
                     (unsigned long long)applied, counts[4], counts[7]));
      env.note(strf("%s: %u clamped components after the apply at %llu", what, counts[4],
                    (unsigned long long)applied));
    }
    check_itf(bench, what);

    // Back to pole shift 10 before the input changes sign
    if (pass == 0) {
      bench.run_to(plan.fall - 3000);
      for (auto& f : st) f.itf_mu = mu_value(0, 0, 10, 10);
      bench.fe_apply(st);
    }
  }
  run_checking(bench, plan.end, 4096, "after the clamps");
  bench.finish();
  check_itf(bench, "end");
  report(env, bench);
}

// BLANKING AT A KNOWN SAMPLE
// The input is zero apart from pulses placed on window boundaries, so the
// blank count of each snapshot tells on which side of the boundary every
// blanked sample fell.
namespace {

struct PulseAt {
  uint64_t index;
  int8_t i, q;
};

struct BlankPhase {
  uint64_t from;  // first window boundary of the phase
  uint32_t threshold, hold;
};

}  // namespace

TB_TEST(itf_blank_index, seed_itf_blank_index, true)
{
  Bench bench(env, gen_config(env));
  bench.gen.add(satellite(env, 5));  // truth for the channel starts only
  auto edge = [](uint64_t q) { return 4096 * q; };  // first sample of window q + 1
  std::vector<PulseAt> pulses = {
      {edge(3) - 1, 100, -90}, {edge(4), 100, -90},   {edge(5) - 1, -70, 80}, {edge(5), -70, 80},
      {edge(6) - 1, 50, 50},   {edge(6), 50, 51},     {edge(7) - 2, 120, 0},  {edge(8) - 4, 0, -120},
      {edge(9) - 1, 90, 90},   {edge(9) + 1, 90, 90}, {edge(10) - 1, 1, 0},   {edge(10), 0, -1},
      {edge(11) - 1, 0, 0},    {edge(11), -1, -1},
  };
  // Threshold 100 (12800 in d) with no hold, then a hold of 3, then
  // threshold 0; every apply lands between two pulse groups
  const BlankPhase phases[3] = {{0, 100, 0}, {edge(6) + 2000, 100, 3}, {edge(9) + 2000, 0, 0}};
  env.samples().set_source([pulses](uint64_t n) {
    PinSample sample;
    for (const PulseAt& p : pulses) {
      if (p.index != n) continue;
      for (int s = 0; s < NUM_STREAMS; s++) {
        sample.i[s] = p.i;
        sample.q[s] = p.q;
      }
    }
    return sample;
  });
  bench.bring_up();
  bench.run_to(1000);
  start_short(bench, 0, 2, 6000);

  std::vector<uint64_t> applied;
  auto apply_phase = [&](size_t k) {
    std::array<chb::FeSettings, 2> st;
    for (auto& f : st) {
      f.dc_shift = 0;
      f.hist_log2 = 12;
      f.itf_ctrl = CHB_ITF_CTRL_BLANK_EN;
      f.itf_blank = blank_value(phases[k].threshold, phases[k].hold);
    }
    bench.fe_apply(st);
    applied.push_back(env.rd48(CHB_FE_APPLIED_IDX_LO, CHB_FE_APPLIED_IDX_HI));
  };

  // The blanker of the interface specification on this sparse input
  std::vector<uint64_t> blanked;
  auto blank_through = [&](uint64_t end) {
    blanked.clear();
    uint32_t hold = 0;
    size_t phase = 0;
    for (uint64_t n = applied[0]; n < end; n++) {
      while (phase + 1 < applied.size() && n >= applied[phase + 1]) phase++;
      int magnitude = 0;
      for (const PulseAt& p : pulses)
        if (p.index == n) magnitude = 128 * (std::abs(int(p.i)) + std::abs(int(p.q)));
      if (magnitude > int(128 * phases[phase].threshold)) {
        blanked.push_back(n);
        hold = phases[phase].hold;
      } else if (hold > 0) {
        blanked.push_back(n);
        hold--;
      }
    }
  };

  apply_phase(0);
  size_t next = 1;
  for (uint32_t q = 3; q < 12; q++) {
    bench.run_to(edge(q) + 300);
    ItfRead r = check_itf(bench, "pulse windows");
    blank_through(edge(q));
    if (HAS_ITF) {
      env.check(r.seq == q, strf("ITF_SEQ %u read after window %u", r.seq, q));
      for (int s = 0; s < 2; s++)
        env.check(r.status[s][2] == blanked.size(), strf("window %u stream %d: ITF_BLANKED %u, the pulses give %zu",
                                                         q, s, r.status[s][2], blanked.size()));
    }
    if (next < 3 && phases[next].from < edge(q + 1)) {
      bench.run_to(phases[next].from);
      apply_phase(next++);
    }
  }
  env.check(applied.size() == 3 && applied[0] < edge(3) - 100 && applied[1] < edge(7) - 100 &&
                applied[2] < edge(10) - 100,
            "harness: an apply landed after the pulses it was meant for");
  bench.finish();
  env.note(strf("%zu samples blanked at known indices", blanked.size()));
  report(env, bench);
}

// FIXED LATENCY
// The same sky from sample 0 in two runs, with the unit enabled in a setting
// that leaves every sample unchanged and with every function disabled. The
// records of both runs must be equal bit for bit. The digest line lets the
// default build be compared with the minimal build, which has no unit.
namespace {

uint64_t digest(const std::vector<std::vector<uint64_t>>& records)
{
  uint64_t h = 1469598103934665603ull;
  for (const auto& record : records)
    for (uint64_t word : record)
      for (int b = 0; b < 8; b++) h = (h ^ ((word >> (8 * b)) & 0xFF)) * 1099511628211ull;
  return h;
}

}  // namespace

TB_TEST(itf_latency, seed_itf_latency, true)
{
  chb::gen::GenConfig cfg = gen_config(env);
  Bench bench(env, cfg);
  for (int k = 0; k < 3; k++) bench.gen.add(satellite(env, 4 + 7 * k, 47.0));
  const uint64_t length = 90000;
  std::vector<chb::gen::Edge> sky = bench.gen.generate(length);
  for (auto& e : sky) {
    e.i = int8_t(std::max(-60, std::min(60, int(e.i))));
    e.q = int8_t(std::max(-60, std::min(60, int(e.q))));
  }
  env.samples().set_source([&sky](uint64_t n) {
    const chb::gen::Edge& e = sky[std::min<uint64_t>(n, sky.size() - 1)];
    PinSample sample;
    for (int s = 0; s < NUM_STREAMS; s++) {
      sample.i[s] = s ? e.q : e.i;
      sample.q[s] = s ? e.i : e.q;
    }
    return sample;
  });

  // Every record of both rings, per run
  std::array<std::vector<std::vector<uint64_t>>, 2> logs;
  int pass = 0;
  auto trk = env.trk().on_record;
  auto meas = env.meas().on_record;
  env.trk().on_record = [&](const Record& record) {
    logs[pass].push_back(record.data);
    trk(record);
  };
  // A time mark is stamped within two core cycles, and the core clock meets
  // the sample clock at another phase in each run, so its fraction is
  // checked against that bound and left out of the comparison
  std::vector<uint32_t> fractions;
  env.meas().on_record = [&](const Record& record) {
    std::vector<uint64_t> data = record.data;
    if (record.type == CHB_REC_TMARK && data.size() > 1) {
      fractions.push_back(uint32_t(data[1] >> 48));
      data[1] &= chb::kIndexMask;
    }
    logs[pass].push_back(data);
    meas(record);
  };

  // Channels on 64-chip codes dump every 256 samples; they stop at a fixed
  // sample, and the epochs end between two epoch samples
  const ClockConfig& clocks = env.sim().clocks();
  const int channels = 6;
  std::array<uint64_t, channels> starts{}, phases{};
  for (int k = 0; k < channels; k++) {
    starts[k] = 5000 + env.rand(3000);
    phases[k] = uint64_t(env.rand(64)) << 32;
  }
  const uint64_t mark = 31000 + env.rand(1000);
  const uint64_t stop = 80000;
  chb::EpochConfig epochs;
  epochs.first = 9100;
  epochs.per_int = 3000;
  epochs.num = 0;
  epochs.den = 1;
  for (pass = 0; pass < 2; pass++) {
    if (pass == 0) {
      bench.bring_up();
    } else {
      env.fe_stop();
      env.sim().wait_until([&] { return !(env.rd(CHB_STATUS) & CHB_STATUS_FE_RUNNING); }, 20000, "front end stopped");
      bench.run_cycles(5000);
      env.top().i_core_rst_n = 0;
      env.axil().abandon();
      env.mem().reset();
      env.sim().cycles(10);
      env.release_core_reset();
      bench.note_core_reset();
      env.setup_rings(16, 16);
      env.fe_start(0);
    }
    env.wr(CHB_TIME_SUB_STEP, uint32_t(std::llround(std::ldexp(double(clocks.core_ps) / double(clocks.smp_ps), 32))));
    bench.run_to(1500);
    std::array<chb::FeSettings, 2> st;
    for (auto& f : st) {
      f.itf_ctrl = pass == 0 ? CHB_ITF_CTRL_BLANK_EN : 0;
      f.itf_blank = blank_value(255, 65535);
    }
    bench.fe_apply(st);
    env.check(env.rd48(CHB_FE_APPLIED_IDX_LO, CHB_FE_APPLIED_IDX_HI) < 4000, "harness: apply after the first start");
    bench.set_epochs(epochs, true);
    bench.hold(5000);
    for (int k = 0; k < channels; k++) {
      bench.config_ca(20 + k, 4 + 7 * (k % 3));
      chb::Command cmd = bench.start_for(20 + k, size_t(k % 3), starts[k], 1 + k % 2);
      cmd.code_len = 64;
      cmd.code_rate = 1u << 30;
      cmd.code_phase = phases[k];
      expect_outcome(env, bench.command(cmd), chb::kAccepted, "start");
    }
    bench.release(5000);

    bench.run_to(mark - 300);
    uint64_t at = uint64_t(env.samples().instant_ps(double(mark) + 0.5));
    env.sim().at(at, [&] { env.top().i_time_mark = 1; });
    env.sim().at(at + 6 * clocks.core_ps, [&] { env.top().i_time_mark = 0; });
    bench.run_to(70000);
    for (int k = 0; k < channels; k++)
      expect_outcome(env, issue(bench, Bench::stop_at(20 + k, stop)), chb::kAccepted, "stop");
    bench.run_to(82600);
    env.wr(CHB_TIME_CTRL, 0);
    bench.finish(500);
    bench.run_cycles(20000);
    ItfRead r = check_itf(bench, pass == 0 ? "pass-through" : "bypassed");
    if (HAS_ITF) env.check(r.status[0][2] == 0 && r.status[1][2] == 0, "a pass-through setting blanked samples");
  }

  for (auto& log : logs) std::sort(log.begin(), log.end());
  env.check(logs[0].size() == logs[1].size(),
            strf("%zu records with the unit in pass-through, %zu bypassed", logs[0].size(), logs[1].size()));
  unsigned differ = 0;
  for (size_t k = 0; k < std::min(logs[0].size(), logs[1].size()); k++) {
    if (logs[0][k] == logs[1][k]) continue;
    for (size_t w = 0; w < logs[0][k].size() && w < logs[1][k].size(); w++) {
      if (logs[0][k][w] == logs[1][k][w] || differ++ >= 4) continue;
      env.check(false, strf("record type 0x%02x, word %zu: 0x%016llx in pass-through, 0x%016llx bypassed",
                            unsigned(logs[0][k][0] & 0xFF), w, (unsigned long long)logs[0][k][w],
                            (unsigned long long)logs[1][k][w]));
    }
  }
  unsigned dumps = 0, epoch_records = 0, marks = 0;
  for (const auto& record : logs[0]) {
    unsigned type = unsigned(record[0] & 0xFF);
    dumps += type == CHB_REC_DUMP;
    epoch_records += type == CHB_REC_EPOCH;
    marks += type == CHB_REC_TMARK;
  }
  env.check(dumps > 1000 && epoch_records > 20 && marks == 1,
            strf("%u dumps, %u epoch records and %u time marks per run", dumps, epoch_records, marks));
  for (uint32_t fraction : fractions) {
    double error_ps = (double(fraction) / 65536.0 - 0.5) * double(clocks.smp_ps);
    env.check(std::fabs(error_ps) <= 2.0 * double(clocks.core_ps),
              strf("time mark stamped %.0f ps from its instant", error_ps));
  }
  env.note(strf("records digest %016llx (%u dumps, %u epochs, %u time marks)", (unsigned long long)digest(logs[0]),
                dumps, epoch_records, marks));
}
