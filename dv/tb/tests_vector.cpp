#include <algorithm>
#include <cmath>

#include "tb_acq.h"
#include "tb_common.h"
#include "tb_fast.h"

using namespace tb;

namespace {

constexpr uint64_t seed_vector_commit_rules = 0x7EC7'0001;
constexpr uint64_t seed_vector_reset = 0x7EC7'0002;
constexpr uint64_t seed_vector_absent = 0x7EC7'0003;
constexpr uint64_t seed_vector_restart = 0x7EC7'0004;
constexpr uint64_t seed_vector_mode_entry = 0x7EC7'0005;
constexpr uint64_t seed_vector_stop_queued = 0x7EC7'0006;
constexpr uint64_t seed_vector_wide = 0x7EC7'0007;
constexpr uint64_t seed_vector_handoff_entry = 0x7EC7'0008;
constexpr uint64_t seed_vector_commit_far = 0x7EC7'0009;

// A 256-chip code at 10.23 Mcps on the L1 carrier dumps every 25 us
constexpr uint32_t kCodeLength = 256;
constexpr double kChipRate = 10.23e6;
constexpr uint32_t kWideLength = 512;

// LOOP AND GEOMETRY SETTINGS

// Third-order carrier loop of 40 Hz with coherent code discrimination
void setup_loop(Bench& bench, int ch, double fs, double t, double chip_rate = kChipRate)
{
  uint32_t cfg = 3 | CHB_LOOP_CFG_COHERENT | (10u << CHB_LOOP_CFG_MEAN_LEN_SHIFT) |
                 (1u << CHB_LOOP_CFG_PRESCALE_SHIFT) | (19u << CHB_LOOP_CFG_BIT_PERIOD_SHIFT);
  uint32_t base = chb_loop_reg(ch, 0);
  bench.loop_write(base + CHB_LOOP_CFG, cfg);
  bench.loop_write(base + 0x4, uint32_t(std::lround(-10.0 * std::log10(t) * 256.0)));
  double wn = 40.0 / 0.7845;
  double k[8] = {};
  k[chb::kC0] = 2.4 * wn * 65536.0 / fs;
  k[chb::kC1] = 1.1 * wn * wn * t * 65536.0 / fs;
  k[chb::kC2] = wn * wn * wn * t * t * 65536.0 / fs;
  k[chb::kAid] = chip_rate / 1575.42e6;
  k[chb::kD0] = -4.0 / (1.0 + 2.0 * t) * 4294967296.0 / (fs * 8192.0);
  for (int n = 0; n < 8; n++) bench.loop_write(0x1000 + 0x20 * ch + 4 * n, chb::loop_coef(k[n]));
}

void vec_bring_up(Bench& bench)
{
  bench.bring_up();
  bench.set_loop_delay(CHB_LOOP_DELAY_RESET);
  bench.loop_write(0x0C00, (4u << 24) | (4u << 16) | 0x1000);
}

chb::gen::Satellite vec_sat(Env& env, double doppler)
{
  chb::gen::Satellite sat = satellite(env, 1, 50.0);
  sat.prn = 0;
  sat.chips = chb::gen::SigGen::random_code(kCodeLength, env.rand(1u << 30) + 1);
  sat.code_phase = double(env.rand(kCodeLength * 64)) / 64.0;
  sat.chip_hz = kChipRate;
  sat.doppler_hz = doppler;
  sat.doppler_rate = 0.0;
  return sat;
}

void config_vec(Bench& bench, int ch, const chb::gen::Satellite& sat, uint32_t base, uint32_t vec, bool wide = false)
{
  for (uint32_t w = 0; w * 32 < sat.chips.size(); w++) {
    uint32_t word = 0;
    for (uint32_t b = 0; b < 32 && w * 32 + b < sat.chips.size(); b++) word |= uint32_t(sat.chips[w * 32 + b] & 1) << b;
    bench.write_code_ram(base + w, word);
  }
  chb::ChannelConfig cfg;
  cfg.mode = 1;
  cfg.mem_base = base;
  cfg.owner = 1;
  cfg.vec = vec;
  bench.config_channel(ch, cfg);
  if (wide)
    setup_loop(bench, ch, 2.0 * sample_rate(bench.env), double(sat.chips.size()) / sat.chip_hz);
  else
    setup_loop(bench, ch, sample_rate(bench.env), kCodeLength / kChipRate);
}

// Base rates of the satellite with random gains and slopes. With the common state below,
// dC and dQ reach a few hundred rate units and R1c * t a few units over 20,000 samples, so
// that an error in the sweep shows in the rates after their rounding.
void write_geometry(Bench& bench, int ch, size_t sat, uint64_t sample, bool wide = false)
{
  Env& env = bench.env;
  const chb::gen::SigGen& sky = wide ? bench.wide : bench.gen;
  uint32_t row[8];
  row[CHB_VEC_GEOM_BC] = uint32_t(sky.carr_rate_word(sat, double(sample)));
  row[CHB_VEC_GEOM_BP] = sky.code_rate_word(sat, double(sample));
  row[CHB_VEC_GEOM_SC] = uint32_t(int32_t(env.rand(1u << 21)) - (1 << 20));
  row[CHB_VEC_GEOM_SP] = uint32_t(int32_t(env.rand(1u << 17)) - (1 << 16));
  for (int i = 0; i < 4; i++) row[CHB_VEC_GEOM_G0 + i] = uint32_t(int32_t(env.rand(1u << 27)) - (1 << 26));
  for (uint32_t k = 0; k < 8; k++) bench.loop_write(chb_vec_geom(ch, k), row[k]);
}

void write_common(Bench& bench)
{
  Env& env = bench.env;
  for (uint32_t i = 0; i < CHB_VEC_TERMS; i++) {
    bench.loop_write(CHB_VEC_RATE + 4 * i, uint32_t(int32_t(env.rand(1u << 15)) - (1 << 14)));
    bench.loop_write(CHB_VEC_SLOPE + 4 * i, uint32_t(int32_t(env.rand(1u << 28)) - (1 << 27)));
    bench.loop_write(CHB_VEC_CODE + 4 * i, uint32_t(int32_t(env.rand(1u << 15)) - (1 << 14)));
  }
}

chb::Command start_vec(Bench& bench, int ch, size_t sat, uint64_t sample)
{
  chb::Command cmd = bench.start_for(ch, sat, sample, 1);
  cmd.code_len = kCodeLength;
  cmd.code_phase = bench.gen.code_phase_word(sat, double(sample), kCodeLength);
  return cmd;
}

// On the wide stream, at an odd wide sample
chb::Command start_wide(Bench& bench, int ch, size_t sat, uint64_t w)
{
  w |= 1;
  chb::Command cmd = bench.start_for(ch, sat, w, 1, chb::kStreamWide);
  cmd.code_len = kWideLength;
  cmd.code_phase = bench.wide.code_phase_word(sat, double(w), kWideLength);
  return cmd;
}

bool refused_irq(Env& env)
{
  bool set = (env.rd(CHB_IRQ_STATUS) & CHB_IRQ_VEC_REFUSED) != 0;
  env.wr(CHB_IRQ_STATUS, CHB_IRQ_VEC_REFUSED);
  return set;
}

void expect_refusal(Bench& bench, uint64_t s, uint32_t reason, const char* what)
{
  Env& env = bench.env;
  env.wr(CHB_IRQ_STATUS, CHB_IRQ_VEC_REFUSED);
  uint32_t outcome = bench.vec_commit(s, reason);
  uint32_t status = env.rd(CHB_VEC_STATUS);
  env.check((status >> CHB_VEC_STATUS_RESULT_SHIFT & CHB_VEC_STATUS_RESULT_MASK) == outcome,
            strf("%s: VEC_STATUS 0x%08x after outcome %u", what, status, outcome));
  env.check(refused_irq(env) == (outcome != chb::kVecAccepted),
            strf("%s: IRQ_STATUS.vec_refused does not follow outcome %u", what, outcome));
}

uint32_t held(Env& env) { return env.rd(CHB_VEC_STATUS) & CHB_VEC_STATUS_HELD_MASK; }

// Runs until VEC_STATUS.held reads the count, narrowing the model as it goes
bool run_until_held(Bench& bench, uint32_t count, uint64_t limit)
{
  uint64_t end = bench.now() + limit;
  while (bench.now() < end) {
    if ((bench.vec_observe() & CHB_VEC_STATUS_HELD_MASK) == count) return true;
    bench.run_to(bench.now() + 500);
  }
  return (bench.vec_observe() & CHB_VEC_STATUS_HELD_MASK) == count;
}

size_t sets_used(Bench& bench, int ch)
{
  size_t used = 0;
  for (const chb::LoopRecord& loop : bench.design_loops(ch)) used += loop.set_used;
  return used;
}

// Two wide L5 satellites at 50 dB-Hz on random memory codes, added to the bench
void add_wide_pair(Bench& bench, chb::gen::Satellite (&sats)[2], double doppler0, double doppler1)
{
  Env& env = bench.env;
  for (int k = 0; k < 2; k++) {
    sats[k] = l5_memory_sat(env, 50.0, k ? doppler1 : doppler0);
    sats[k].chips = chb::gen::SigGen::random_code(kWideLength, env.rand(1u << 30) + 1);
    sats[k].code_phase = double(env.rand(kWideLength * 64)) / 64.0;
    bench.add_wide(sats[k]);
  }
}

void report(Env& env, Bench& bench)
{
  env.note(strf("%llu dumps and %llu loop records checked", (unsigned long long)bench.dumps_checked(),
                (unsigned long long)bench.loops_checked()));
}

}  // namespace

// COMMIT RULES

TB_TEST(vector_commit_rules, seed_vector_commit_rules, true)
{
  Bench bench(env, gen_config(env));
  chb::gen::Satellite sat_both = vec_sat(env, 1800.0);
  chb::gen::Satellite sat_code = vec_sat(env, -2600.0);
  bench.gen.add(sat_both);
  bench.gen.add(sat_code);
  vec_bring_up(bench);
  const int ch_both = 3;
  const int ch_code = 40;
  config_vec(bench, ch_both, sat_both, 0x400, CHB_CH_CFG_VEC_BOTH);
  config_vec(bench, ch_code, sat_code, 0x480, CHB_CH_CFG_VEC_CODE);
  uint64_t start = bench.now() + 3000;
  write_geometry(bench, ch_both, 0, start);
  write_geometry(bench, ch_code, 1, start);
  write_common(bench);
  expect_outcome(env, issue(bench, start_vec(bench, ch_both, 0, start)), chb::kAccepted, "start, code and carrier");
  expect_outcome(env, issue(bench, start_vec(bench, ch_code, 1, start)), chb::kAccepted, "start, code");
  bench.run_to(start + 12000);
  const uint64_t delay = bench.loop_delay();

  // Late at its edge, then accepted
  uint64_t now = env.now_index();
  expect_refusal(bench, now + delay, chb::kVecLate, "S at TIME_NOW + LOOP_DELAY");
  uint64_t s1 = bench.now() + delay + 12000;
  expect_refusal(bench, s1, chb::kVecAccepted, "first commit");
  uint32_t status = env.rd(CHB_VEC_STATUS);
  env.check((status & CHB_VEC_STATUS_HELD_MASK) == 1, strf("VEC_STATUS 0x%08x after the first commit", status));

  // Busy, and table writes during the sweep
  bool busy = (status & CHB_VEC_STATUS_BUSY) != 0;
  env.check(busy, "no sweep seen after the first commit");
  if (busy) expect_refusal(bench, s1 + 5000, chb::kVecBusy, "commit during a sweep");
  write_common(bench);
  write_geometry(bench, ch_both, 0, s1);
  status = env.rd(CHB_VEC_STATUS);
  env.check(!(status & CHB_VEC_STATUS_BUSY), strf("geometry write answered during the sweep (VEC_STATUS 0x%08x)", status));
  bench.vec_observe();

  // Late against a held set, then four sets and full
  expect_refusal(bench, s1, chb::kVecLate, "S of the held set");
  uint64_t s = s1;
  for (int k = 0; k < 3; k++) {
    s += 6000;
    write_geometry(bench, ch_code, 1, s);
    expect_refusal(bench, s, chb::kVecAccepted, "commit of a further set");
    bench.vec_wait_sweep();
  }
  env.note(strf("sets held at the indices %llu to %llu", (unsigned long long)env.index_of(s1),
                (unsigned long long)env.index_of(s)));
  env.check(held(env) == 4, strf("VEC_STATUS.held %u with four sets", held(env)));
  expect_refusal(bench, s + 6000, chb::kVecFull, "commit with four sets held");

  // Retirement: the newest set stays held
  bench.run_to(s + 2 * delay);
  env.check(run_until_held(bench, 1, 40000), strf("VEC_STATUS.held %u after every S has passed", held(env)));
  bench.run_to(bench.now() + 6000);

  // S walked up to the late edge from TIME_NOW as read, until a commit is accepted
  uint32_t lates = 0;
  uint32_t outcome = chb::kVecLate;
  for (uint64_t k = 0; k < 200 && outcome == chb::kVecLate; k++) {
    env.wr(CHB_IRQ_STATUS, CHB_IRQ_VEC_REFUSED);
    outcome = bench.vec_commit(env.now_index() + delay + k);
    env.check(refused_irq(env) == (outcome != chb::kVecAccepted), "IRQ_STATUS.vec_refused at the late edge");
    lates += outcome == chb::kVecLate;
  }
  env.check(outcome == chb::kVecAccepted && lates > 0,
            strf("late edge: %u refusals, then outcome %u", lates, outcome));
  env.note(strf("%u commits late before the edge", lates));
  bench.vec_wait_sweep();
  bench.run_to(bench.now() + 12000);

  // Stream: time base invalid, then cleared sets still held
  env.fe_stop();
  env.sim().wait_until([&] { return !(env.rd(CHB_STATUS) & CHB_STATUS_FE_RUNNING); }, 20000, "front end stopped");
  bench.run_cycles(20000);
  bench.note_break();
  expect_refusal(bench, bench.now() + 100000, chb::kVecStream, "commit with the time base invalid");
  env.check(run_until_held(bench, 0, 1) || held(env) == 0, "sets held after the break");
  env.fe_start();
  bench.run_to(bench.now() + 4000);
  expect_refusal(bench, bench.now() + delay + 3000, chb::kVecAccepted, "commit after the restart");
  bench.vec_wait_sweep();
  bench.run_to(bench.now() + 4000);
  bench.finish();

  env.check(sets_used(bench, ch_both) > 4 && sets_used(bench, ch_code) > 4,
            strf("updates with a set: %zu and %zu", sets_used(bench, ch_both), sets_used(bench, ch_code)));
  report(env, bench);
}

// CORE RESET DURING A SWEEP, SAMPLE RESET ALONE

TB_TEST(vector_reset, seed_vector_reset, true)
{
  Bench bench(env, gen_config(env));
  chb::gen::Satellite sat = vec_sat(env, 2100.0);
  bench.gen.add(sat);
  vec_bring_up(bench);
  const int ch = 17;
  config_vec(bench, ch, sat, 0x300, CHB_CH_CFG_VEC_BOTH);
  uint64_t start = bench.now() + 3000;
  write_geometry(bench, ch, 0, start);
  write_common(bench);
  bench.loop_write(CHB_VEC_AGE, 30000);
  expect_outcome(env, issue(bench, start_vec(bench, ch, 0, start)), chb::kAccepted, "start");
  bench.run_to(start + 8000);
  uint64_t delay = bench.loop_delay();
  bench.vec_commit(bench.now() + delay + 4000, chb::kVecAccepted);
  bench.vec_wait_sweep();
  bench.run_to(bench.now() + 12000);

  // Sample reset alone: sets cleared, the tables kept
  bench.vec_commit(bench.now() + delay + 20000, chb::kVecAccepted);
  env.samples().set_reset(true);
  env.sim().wait_until([&] { return !(env.rd(CHB_STATUS) & CHB_STATUS_TIME_VALID); }, 400, "break after the sample reset");
  bench.run_cycles(20000);
  bench.note_break();
  env.samples().set_reset(false);
  env.check(run_until_held(bench, 0, 1) || held(env) == 0, "sets held after the sample reset");
  env.check(env.rd(CHB_VEC_AGE) == 30000, "VEC_AGE lost by the sample reset");
  env.check(env.rd(CHB_VEC_RATE) == uint32_t(bench.model.loop().common().rate[0]), "VEC_RATE lost by the sample reset");
  env.check(((env.rd(chb_ch_reg(ch, CHB_CH_CFG)) >> CHB_CH_CFG_VEC_SHIFT) & CHB_CH_CFG_VEC_MASK) == CHB_CH_CFG_VEC_BOTH,
            "CH_CFG.vec lost by the sample reset");
  env.sim().wait_until([&] { return (env.rd(CHB_STATUS) & CHB_STATUS_TIME_VALID) != 0; }, 100000, "restart");
  start = bench.now() + 3000;
  expect_outcome(env, issue(bench, start_vec(bench, ch, 0, start)), chb::kAccepted, "start after the sample reset");
  bench.run_to(start + 6000);
  bench.vec_commit(bench.now() + delay + 4000, chb::kVecAccepted);
  bench.vec_wait_sweep();
  bench.run_to(bench.now() + 12000);

  // Core reset during a sweep
  bench.vec_commit(bench.now() + delay + 20000, chb::kVecAccepted);
  env.check((env.rd(CHB_VEC_STATUS) & CHB_VEC_STATUS_BUSY) != 0, "no sweep before the core reset");
  env.top().i_core_rst_n = 0;
  env.axil().abandon();
  env.mem().reset();
  env.sim().cycles(8);
  env.top().i_core_rst_n = 1;
  env.sim().step();
  bench.note_core_reset();
  env.check(env.rd(CHB_VEC_STATUS) == 0, strf("VEC_STATUS 0x%08x after the core reset", env.rd(CHB_VEC_STATUS)));
  env.check(env.rd(CHB_VEC_AGE) == CHB_VEC_AGE_RESET, "VEC_AGE after the core reset");
  for (uint32_t i = 0; i < 12; i++)
    env.check(env.rd(CHB_VEC_RATE + 4 * i) == 0, strf("common state word %u after the core reset", i));
  env.check(env.rd(chb_ch_reg(ch, CHB_CH_CFG)) == 0, "CH_CFG after the core reset");
  for (uint32_t k = 0; k < 8; k++)
    env.check(env.rd(chb_vec_geom(ch, k)) == bench.model.loop().geometry(ch).word(k),
              strf("geometry word %u lost by the core reset", k));

  // Slot 0 after the reset, with LOOP_K and the geometry kept
  env.setup_rings();
  env.fe_start();
  bench.set_loop_delay(CHB_LOOP_DELAY_RESET);
  bench.loop_write(0x0C00, (4u << 24) | (4u << 16) | 0x1000);
  chb::ChannelConfig cfg = bench.model.channel_config(ch);
  bench.config_channel(ch, cfg);
  bench.loop_write(chb_loop_reg(ch, 0) + CHB_LOOP_CFG, bench.model.loop().regs(ch).cfg);
  write_common(bench);
  bench.run_to(bench.now() + 4000);
  start = bench.now() + 3000;
  expect_outcome(env, issue(bench, start_vec(bench, ch, 0, start)), chb::kAccepted, "start after the core reset");
  bench.run_to(start + 6000);
  bench.vec_commit(bench.now() + delay + 4000, chb::kVecAccepted);
  env.check(bench.model.loop().vec_sets().size() == 1 && bench.model.loop().vec_sets().back().slot == 0,
            "first commit after the core reset not in slot 0");
  bench.vec_wait_sweep();
  bench.run_to(bench.now() + 12000);
  bench.finish();
  env.check(sets_used(bench, ch) > 4, strf("%zu updates with a set", sets_used(bench, ch)));
  report(env, bench);
}

// MINIMAL BUILD

TB_TEST(vector_absent, seed_vector_absent, true)
{
  Bench bench(env, gen_config(env));
  bench.bring_up();
  uint32_t build = env.rd(CHB_BUILD);
  bool present = (build & CHB_BUILD_HAS_LOOP) != 0;
  env.check(bool(build & CHB_BUILD_HAS_VEC) == present, strf("BUILD 0x%08x", build));
  if (present) {
    env.note("vector tracking present, nothing to check");
    return;
  }
  for (uint32_t addr = CHB_VEC_STATUS; addr < 0x0C80; addr += 4) {
    env.wr(addr, 0xFFFFFFFFu);
    env.check(env.rd(addr) == 0, strf("0x%04x reads 0x%08x after a write", addr, env.rd(addr)));
  }
  for (int ch : {0, 9, 63})
    for (uint32_t k = 0; k < 8; k++) {
      env.wr(chb_vec_geom(ch, k), 0x5A5A5A5Au);
      env.check(env.rd(chb_vec_geom(ch, k)) == 0, strf("geometry word %u of channel %d", k, ch));
    }
  env.wr(chb_ch_reg(5, CHB_CH_CFG), 0x30);
  env.check(env.rd(chb_ch_reg(5, CHB_CH_CFG)) == 0, "CH_CFG.vec without the loop engine");
  env.check(!(env.rd(CHB_IRQ_STATUS) & (CHB_IRQ_VEC_REFUSED | CHB_IRQ_VEC_STALE)), "vector interrupt set");
}

// MODE ENTRY

// The rebase comes before the filter step, so the first update with a set moves the
// carrier rate by one filter step only. Adding the prediction on top of the whole rate
// would move it by the Doppler, at least 700 Hz here.
void check_entry(Bench& bench, int ch, double limit_hz)
{
  Env& env = bench.env;
  const auto& loops = bench.design_loops(ch);
  double hz = sample_rate(env) / 4294967296.0;
  for (size_t k = 1; k < loops.size(); k++) {
    if (!loops[k].set_used || loops[k - 1].set_used || loops[k].first) continue;
    double step = double(loops[k].carr_rate - loops[k - 1].carr_rate) * hz;
    env.check(std::fabs(step) < limit_hz, strf("channel %d: carrier rate steps by %.1f Hz at the first update with a "
                                               "set (dump at %llu)", ch, step, (unsigned long long)loops[k].dump_sample));
    return;
  }
  env.check(false, strf("channel %d: no update entered vector mode", ch));
}

// A channel started after a commit never uses that commit's set for an update before its S
void check_no_set_before(Bench& bench, int ch, uint64_t delay, uint64_t s, const char* what)
{
  for (const chb::LoopRecord& loop : bench.design_loops(ch))
    bench.env.check(!loop.set_used || loop.dump_sample + delay >= s,
                    strf("channel %d: set used at %llu by %s", ch, (unsigned long long)loop.dump_sample, what));
}

TB_TEST(vector_mode_entry, seed_vector_mode_entry, true)
{
  Bench bench(env, gen_config(env));
  chb::gen::Satellite sats[3] = {vec_sat(env, 1200.0), vec_sat(env, -700.0), vec_sat(env, 3300.0)};
  for (const auto& sat : sats) bench.gen.add(sat);
  vec_bring_up(bench);
  const int chans[3] = {6, 7, 50};
  for (int k = 0; k < 3; k++) config_vec(bench, chans[k], sats[k], 0x200 + 0x10 * k, CHB_CH_CFG_VEC_BOTH);
  uint64_t start = bench.now() + 3000;
  for (int k = 0; k < 3; k++) write_geometry(bench, chans[k], k, start + 20000);
  write_common(bench);
  const uint64_t delay = bench.loop_delay();

  // Before the first commit, then between a commit and its S
  expect_outcome(env, issue(bench, start_vec(bench, chans[0], 0, start)), chb::kAccepted, "start before a commit");
  bench.run_to(start + 8000);
  uint64_t s1 = bench.now() + delay + 8000;
  bench.vec_commit(s1, chb::kVecAccepted);
  bench.vec_wait_sweep();
  expect_outcome(env, issue(bench, start_vec(bench, chans[1], 1, bench.now() + 2000)), chb::kAccepted,
                 "start between a commit and its S");
  bench.run_to(s1 + 2 * delay);

  // After S, with the second commit latching the later starts
  expect_outcome(env, issue(bench, start_vec(bench, chans[2], 2, bench.now() + 2000)), chb::kAccepted,
                 "start after S");
  bench.run_to(bench.now() + 4000);
  uint64_t s2 = bench.now() + delay + 6000;
  bench.vec_commit(s2, chb::kVecAccepted);
  bench.vec_wait_sweep();
  bench.run_to(s2 + 12000);
  bench.finish();

  for (int ch : chans) check_entry(bench, ch, 100.0);
  check_no_set_before(bench, chans[1], delay, s2, "a start after its commit");
  report(env, bench);
}

// HANDOFF INTO VECTOR MODE

// Acquisition handoffs of GPS C/A into loop-owned code-and-carrier channels, the first
// before the commit whose set its updates take and the second after that set's S
TB_TEST(vector_handoff_entry, seed_vector_handoff_entry, true)
{
  Bench bench(env, gen_config(env));
  const int prns[2] = {19, 7};
  const double dopplers[2] = {-2400.0, 1500.0};
  for (int k = 0; k < 2; k++) bench.gen.add(fast_sat(env, prns[k], 54.0, dopplers[k]));
  vec_bring_up(bench);
  bench.run_to(16 * (kFastPeriodWords + 30));
  const int chans[2] = {5, 44};
  for (int k = 0; k < 2; k++) {
    chb::ChannelConfig cfg;
    cfg.set_gps_ca(prns[k]);
    cfg.owner = 1;
    cfg.vec = CHB_CH_CFG_VEC_BOTH;
    bench.config_channel(chans[k], cfg);
    setup_loop(bench, chans[k], sample_rate(env), 1e-3 / kFast, kFast * chb::gen::kChipHz);
    write_geometry(bench, chans[k], size_t(k), bench.now() + 40000);
  }
  write_common(bench);
  const uint64_t delay = bench.loop_delay();
  const uint64_t code_period = 16 * kFastPeriodWords;

  AcqDriver acq(bench);
  auto handoff = [&](int k, const char* what) {
    chb::AcqRequest q = fast_gps(acq, prns[k], acq.behind(kFastPeriodWords - 48), 0, 4, dopplers[k]);
    q.hand_en = true;
    q.hand_chan = uint32_t(chans[k]);
    q.hand_int = 1;
    q.hand_lead = 200;
    AcqOutcome out = acq.search(q, what);
    acq.expect_found(q, out, size_t(k), what);
    env.check(out.result.hand_armed, strf("%s: not armed (outcome %u)", what, out.result.hand_outcome));
  };

  // Handoff, then a commit that the second update takes. The first dump closes a code
  // period after S_h, which is 200 words ahead of the writer.
  handoff(0, "handoff before a commit");
  uint64_t s1 = bench.now() + delay + 3 * code_period / 2;
  bench.vec_commit(s1, chb::kVecAccepted);
  bench.vec_wait_sweep();
  bench.run_to(s1 + 2 * delay);

  // Handoff after S, latched by the next commit
  handoff(1, "handoff after S");
  uint64_t s2 = bench.now() + delay + 3 * code_period / 2;
  bench.vec_commit(s2, chb::kVecAccepted);
  bench.vec_wait_sweep();
  bench.run_to(s2 + code_period);
  bench.finish();

  for (int ch : chans) check_entry(bench, ch, 100.0);
  check_no_set_before(bench, chans[1], delay, s2, "a handoff after its S");
  report(env, bench);
}

// RESTART ON ANOTHER SATELLITE

// Updates of the start at or after from run scalar, flagged with the mode, until the set
// committed at s applies
void check_restart(Bench& bench, int ch, uint64_t from, uint64_t s, const char* what)
{
  Env& env = bench.env;
  size_t scalar = 0, vector = 0;
  for (const chb::LoopRecord& loop : bench.design_loops(ch)) {
    if (loop.dump_sample < from) continue;
    env.check(loop.vec_mode == CHB_CH_CFG_VEC_BOTH, strf("%s: mode %u in the record", what, loop.vec_mode));
    if (loop.dump_sample + bench.loop_delay() < s) {
      env.check(!loop.set_used, strf("%s: set used by the dump at %llu before the set of its generation", what,
                                     (unsigned long long)loop.dump_sample));
      scalar++;
    } else {
      vector += loop.set_used;
    }
  }
  env.check(scalar > 2 && vector > 2, strf("%s: %zu scalar and %zu vector updates", what, scalar, vector));
}

TB_TEST(vector_restart, seed_vector_restart, true)
{
  Bench bench(env, gen_config(env));
  chb::gen::Satellite sats[3] = {vec_sat(env, 2200.0), vec_sat(env, -1500.0), vec_sat(env, 400.0)};
  for (const auto& sat : sats) bench.gen.add(sat);
  vec_bring_up(bench);
  const int ch = 21;
  const int other = 22;
  config_vec(bench, ch, sats[0], 0x100, CHB_CH_CFG_VEC_BOTH);
  config_vec(bench, other, sats[2], 0x140, CHB_CH_CFG_VEC_CODE);
  uint64_t start = bench.now() + 3000;
  write_geometry(bench, ch, 0, start);
  write_geometry(bench, other, 2, start);
  write_common(bench);
  const uint64_t delay = bench.loop_delay();
  expect_outcome(env, issue(bench, start_vec(bench, ch, 0, start)), chb::kAccepted, "start on A");
  expect_outcome(env, issue(bench, start_vec(bench, other, 2, start)), chb::kAccepted, "start of the other channel");
  bench.run_to(start + 6000);
  uint64_t s1 = bench.now() + delay + 3000;
  bench.vec_commit(s1, chb::kVecAccepted);
  bench.vec_wait_sweep();
  bench.run_to(s1 + 6000);

  // Restart before the older set retires
  uint64_t s2 = bench.now() + delay + 14000;
  bench.vec_commit(s2, chb::kVecAccepted);
  bench.vec_wait_sweep();
  uint64_t stop = bench.now() + 2000;
  expect_outcome(env, issue(bench, Bench::stop_at(ch, stop)), chb::kAccepted, "stop on A");
  bench.run_to(stop + 64);
  env.sim().wait_until([&] { return ch_state(env, ch) == CHB_CH_STATE_IDLE; }, 200000, "channel idle");
  config_vec(bench, ch, sats[1], 0x180, CHB_CH_CFG_VEC_BOTH);
  write_geometry(bench, ch, 1, s2);
  uint64_t restart1 = bench.now() + 2000;
  env.check(held(env) == 2, strf("VEC_STATUS.held %u at the first restart", held(env)));
  expect_outcome(env, issue(bench, start_vec(bench, ch, 1, restart1)), chb::kAccepted, "restart on B");
  bench.run_to(s2 + 4000);
  uint64_t s3 = bench.now() + delay + 10000;
  bench.vec_commit(s3, chb::kVecAccepted);
  bench.vec_wait_sweep();
  bench.run_to(s3 + 8000);

  // Restart after the older set is freed
  env.check(run_until_held(bench, 1, 20000), strf("VEC_STATUS.held %u after S3", held(env)));
  uint64_t s4 = bench.now() + delay + 14000;
  bench.vec_commit(s4, chb::kVecAccepted);
  bench.vec_wait_sweep();
  stop = bench.now() + 2000;
  expect_outcome(env, issue(bench, Bench::stop_at(ch, stop)), chb::kAccepted, "stop on B");
  bench.run_to(stop + 64);
  env.sim().wait_until([&] { return ch_state(env, ch) == CHB_CH_STATE_IDLE; }, 200000, "channel idle");
  config_vec(bench, ch, sats[0], 0x100, CHB_CH_CFG_VEC_BOTH);
  write_geometry(bench, ch, 0, s4);
  uint64_t restart2 = bench.now() + 2000;
  expect_outcome(env, issue(bench, start_vec(bench, ch, 0, restart2)), chb::kAccepted, "restart on A");
  bench.run_to(s4 + 4000);
  uint64_t s5 = bench.now() + delay + 6000;
  bench.vec_commit(s5, chb::kVecAccepted);
  bench.vec_wait_sweep();
  bench.run_to(s5 + 10000);
  bench.finish();

  check_restart(bench, ch, restart2, s5, "restart after the retirement");
  std::vector<chb::LoopRecord> loops = bench.design_loops(ch);
  bench.design_loops(ch).erase(std::remove_if(bench.design_loops(ch).begin(), bench.design_loops(ch).end(),
                                              [&](const chb::LoopRecord& loop) { return loop.dump_sample >= restart2; }),
                               bench.design_loops(ch).end());
  check_restart(bench, ch, restart1, s3, "restart before the retirement");
  bench.design_loops(ch) = loops;
  report(env, bench);
}

// STOP AND BREAK WITH DUMPS QUEUED

// Sixteen channels on one satellite dump on the same sample, so that the engine holds a
// backlog of their dumps right after each epoch.
TB_TEST(vector_stop_queued, seed_vector_stop_queued, true)
{
  Bench bench(env, gen_config(env));
  chb::gen::Satellite sat = vec_sat(env, -1900.0);
  bench.gen.add(sat);
  vec_bring_up(bench);
  const int count = 16;
  int chans[count];
  for (int k = 0; k < count; k++) {
    chans[k] = 4 * k + 1;
    config_vec(bench, chans[k], sat, 0x700, k % 2 ? CHB_CH_CFG_VEC_CODE : CHB_CH_CFG_VEC_BOTH);
  }
  uint64_t start = bench.now() + 4000;
  for (int ch : chans) write_geometry(bench, ch, 0, start);
  write_common(bench);
  for (int ch : chans) expect_outcome(env, issue(bench, start_vec(bench, ch, 0, start)), chb::kAccepted, "start");
  const uint64_t delay = bench.loop_delay();
  bench.run_to(start + 6000);
  uint64_t s1 = bench.now() + delay + 3000;
  bench.vec_commit(s1, chb::kVecAccepted);
  bench.vec_wait_sweep();
  bench.run_to(s1 + 4000);

  // Every channel stops just after an epoch whose updates still need the first set, which
  // retires with the stops; the next commit follows at once
  uint64_t x = bench.now() + 3000;
  while (!bench.track(chans[0]).epoch_at(x)) x++;
  uint64_t s2 = x + delay + 40;
  bench.vec_commit(s2, chb::kVecAccepted);
  bench.vec_wait_sweep();
  for (int ch : chans) expect_outcome(env, issue(bench, Bench::stop_at(ch, x + 8)), chb::kAccepted, "stop");
  bench.run_to(x + 8);
  uint32_t status = bench.vec_commit(bench.now() + delay + 2000);
  env.check(status == chb::kVecAccepted, strf("commit after the stops: outcome %u", status));
  env.sim().wait_until([&] { return ch_state(env, chans[count - 1]) == CHB_CH_STATE_IDLE; }, 200000, "channels idle");
  bench.vec_wait_sweep();
  env.check(run_until_held(bench, 1, 20000), strf("VEC_STATUS.held %u after the stops", held(env)));

  // Restart, then break with dumps queued and a sweep running
  start = bench.now() + 4000;
  for (int ch : chans) expect_outcome(env, issue(bench, start_vec(bench, ch, 0, start)), chb::kAccepted, "restart");
  bench.run_to(start + 6000);
  uint64_t s3 = bench.now() + delay + 3000;
  bench.vec_commit(s3, chb::kVecAccepted);
  bench.vec_wait_sweep();
  bench.run_to(s3 + 6000);
  x = bench.now() + 3000;
  while (!bench.track(chans[0]).epoch_at(x)) x++;
  bench.run_to(x - 24);
  bench.vec_commit(x + delay - 8, chb::kVecAccepted);
  bool busy = (env.rd(CHB_VEC_STATUS) & CHB_VEC_STATUS_BUSY) != 0;
  env.fe_stop();
  env.check(busy, "sweep ended before the break");
  env.check(!(env.rd(CHB_VEC_STATUS) & CHB_VEC_STATUS_BUSY), "sweep still running after the break");
  env.sim().wait_until([&] { return !(env.rd(CHB_STATUS) & CHB_STATUS_FE_RUNNING); }, 20000, "front end stopped");
  bench.run_cycles(20000);
  bench.note_break();
  env.check(run_until_held(bench, 0, 1) || held(env) == 0, "sets held after the break");
  env.fe_start();
  bench.run_to(bench.now() + 4000);
  start = bench.now() + 4000;
  for (int ch : chans)
    expect_outcome(env, issue(bench, start_vec(bench, ch, 0, start)), chb::kAccepted, "start after the break");
  bench.run_to(start + 4000);
  bench.vec_commit(bench.now() + delay + 2000, chb::kVecAccepted);
  bench.vec_wait_sweep();
  bench.run_to(bench.now() + 8000);
  bench.finish();
  for (int ch : chans) env.check(sets_used(bench, ch) > 4, strf("channel %d: %zu updates with a set", ch, sets_used(bench, ch)));
  report(env, bench);
}

// WIDE CHANNELS

TB_TEST(vector_wide, seed_vector_wide, true)
{
  Bench bench(env, gen_config(env));
  chb::gen::Satellite main_sat = vec_sat(env, 900.0);
  bench.gen.add(main_sat);
  chb::gen::Satellite wide_sats[2];
  add_wide_pair(bench, wide_sats, 2600.0, -1700.0);
  vec_bring_up(bench);
  const int main_ch = 2;
  const int wide_chans[2] = {33, 34};
  config_vec(bench, main_ch, main_sat, 0x800, CHB_CH_CFG_VEC_BOTH);
  config_vec(bench, wide_chans[0], wide_sats[0], 0x900, CHB_CH_CFG_VEC_BOTH, true);
  config_vec(bench, wide_chans[1], wide_sats[1], 0x980, CHB_CH_CFG_VEC_CODE, true);
  uint64_t start = bench.now() + 4000;
  write_geometry(bench, main_ch, 0, start);
  for (int k = 0; k < 2; k++) write_geometry(bench, wide_chans[k], k, 2 * start, true);
  write_common(bench);
  bench.loop_write(CHB_VEC_AGE, 16000);
  const uint64_t delay = bench.loop_delay();
  expect_outcome(env, issue(bench, start_vec(bench, main_ch, 0, start)), chb::kAccepted, "main start");
  for (int k = 0; k < 2; k++)
    expect_outcome(env, issue(bench, start_wide(bench, wide_chans[k], k, 2 * start)), chb::kAccepted, "wide start");
  bench.run_to(start + 8000);

  // S' = 2S on the wide stream, with the age limit doubled
  for (int round = 0; round < 3; round++) {
    uint64_t s = bench.now() + delay + 4000;
    for (int k = 0; k < 2; k++) write_geometry(bench, wide_chans[k], k, 2 * s, true);
    write_geometry(bench, main_ch, 0, s);
    write_common(bench);
    bench.vec_commit(s, chb::kVecAccepted);
    bench.vec_wait_sweep();
    bench.run_to(s + 12000 + 8000 * round);
  }
  bench.finish();

  size_t stale = 0;
  for (int ch : {main_ch, wide_chans[0], wide_chans[1]}) {
    env.check(sets_used(bench, ch) > 4, strf("channel %d: %zu updates with a set", ch, sets_used(bench, ch)));
    for (const chb::LoopRecord& loop : bench.design_loops(ch)) stale += loop.stale;
  }
  env.check(stale > 0, "no stale update");
  report(env, bench);
}

// COMMITS FAR AHEAD

namespace {

constexpr uint64_t FAR_GUARD = 48;  // samples past the window edge, more than a commit takes after the read

}  // namespace

// S that lies 2^45 samples or more after TIME_NOW + LOOP_DELAY is refused as late and changes
// no set, with main and wide channels in vector mode. S walked down to the edge is accepted
// just inside it, and that set is never used by an update before its S.
TB_TEST(vector_commit_far, seed_vector_commit_far, true)
{
  Bench bench(env, gen_config(env));
  chb::gen::Satellite main_sats[2] = {vec_sat(env, 1300.0), vec_sat(env, -2100.0)};
  for (const auto& sat : main_sats) bench.gen.add(sat);
  chb::gen::Satellite wide_sats[2];
  add_wide_pair(bench, wide_sats, 2200.0, -900.0);
  vec_bring_up(bench);
  const int main_chans[2] = {6, 7};
  const int wide_chans[2] = {50, 51};
  config_vec(bench, main_chans[0], main_sats[0], 0x600, CHB_CH_CFG_VEC_BOTH);
  config_vec(bench, main_chans[1], main_sats[1], 0x680, CHB_CH_CFG_VEC_CODE);
  config_vec(bench, wide_chans[0], wide_sats[0], 0xA00, CHB_CH_CFG_VEC_BOTH, true);
  config_vec(bench, wide_chans[1], wide_sats[1], 0xA80, CHB_CH_CFG_VEC_CODE, true);
  uint64_t start = bench.now() + 3000;
  for (int k = 0; k < 2; k++) {
    write_geometry(bench, main_chans[k], size_t(k), start);
    write_geometry(bench, wide_chans[k], size_t(k), 2 * start, true);
  }
  write_common(bench);
  for (int k = 0; k < 2; k++) {
    expect_outcome(env, issue(bench, start_vec(bench, main_chans[k], size_t(k), start)), chb::kAccepted, "main start");
    expect_outcome(env, issue(bench, start_wide(bench, wide_chans[k], size_t(k), 2 * start)), chb::kAccepted,
                   "wide start");
  }
  bench.run_to(start + 4000);
  const uint64_t delay = bench.loop_delay();

  // One set in use
  uint64_t near = bench.now() + delay + 2000;
  bench.vec_commit(near, chb::kVecAccepted);
  bench.vec_wait_sweep();
  bench.run_to(near + 3000);
  env.check(held(env) == 1, strf("VEC_STATUS.held %u with one set", held(env)));

  auto refused_unchanged = [&](uint64_t s, const std::string& what) {
    uint32_t before = held(env);
    expect_refusal(bench, s, chb::kVecLate, what.c_str());
    uint32_t status = env.rd(CHB_VEC_STATUS);
    env.check((status & CHB_VEC_STATUS_HELD_MASK) == before && !(status & CHB_VEC_STATUS_BUSY),
              strf("%s: VEC_STATUS 0x%08x after the refusal, %u sets held before", what.c_str(), status, before));
    if (status & CHB_VEC_STATUS_BUSY) bench.vec_wait_sweep();
  };

  // Far refusals, each followed by dumps whose updates the model checks
  refused_unchanged(env.now_index() + delay + chb::kAheadWindow + FAR_GUARD,
                    strf("S 2^45 + %llu after TIME_NOW + LOOP_DELAY", (unsigned long long)FAR_GUARD));
  bench.run_to(bench.now() + 1500);
  refused_unchanged(env.now_index() + delay + (uint64_t(1) << 46) + 10, "S 2^46 + 10 after TIME_NOW + LOOP_DELAY");
  bench.run_to(bench.now() + 2000);
  size_t used_before_walk = 0;
  for (int ch : {main_chans[0], main_chans[1], wide_chans[0], wide_chans[1]}) used_before_walk += sets_used(bench, ch);

  // S walked down to the window edge from TIME_NOW as read, until a commit is accepted
  uint32_t lates = 0;
  uint32_t outcome = chb::kVecLate;
  uint64_t offset = 0;
  for (uint64_t k = 0; k < 2 * FAR_GUARD + 40 && outcome == chb::kVecLate; k++) {
    uint32_t before = held(env);
    env.wr(CHB_IRQ_STATUS, CHB_IRQ_VEC_REFUSED);
    offset = chb::kAheadWindow + FAR_GUARD - k;
    outcome = bench.vec_commit(env.now_index() + delay + offset);
    env.check(refused_irq(env) == (outcome != chb::kVecAccepted), "IRQ_STATUS.vec_refused at the window edge");
    if (outcome == chb::kVecLate)
      env.check(held(env) == before, strf("VEC_STATUS.held %u after a late commit, %u before", held(env), before));
    lates += outcome == chb::kVecLate;
  }
  std::string edge = strf("%u commits late, then outcome %u at 2^45 %+lld after the TIME_NOW read + LOOP_DELAY", lates,
                          outcome, (long long)offset - (long long)chb::kAheadWindow);
  env.check(outcome == chb::kVecAccepted && lates > 0, "window edge: " + edge);
  env.note("window edge: " + edge);
  if (outcome == chb::kVecAccepted) {
    bench.vec_wait_sweep();
    env.check(held(env) == 2, strf("VEC_STATUS.held %u with the far set", held(env)));
  }

  // A refusal with two sets held, the far one the newest
  bench.run_to(bench.now() + 1500);
  refused_unchanged(env.now_index() + delay + (uint64_t(1) << 46) + 10,
                    "S 2^46 + 10 after TIME_NOW + LOOP_DELAY, far set held");
  bench.run_to(bench.now() + 3000);
  env.check(held(env) == (outcome == chb::kVecAccepted ? 2u : 1u),
            strf("VEC_STATUS.held %u at the end, the far set never retires", held(env)));
  bench.finish();

  size_t used = 0;
  for (int ch : {main_chans[0], main_chans[1], wide_chans[0], wide_chans[1]}) {
    env.check(sets_used(bench, ch) > 2, strf("channel %d: %zu updates with a set", ch, sets_used(bench, ch)));
    used += sets_used(bench, ch);
  }
  env.check(used > used_before_walk, strf("%zu updates with a set after the walk, %zu before", used, used_before_walk));
  report(env, bench);
}
