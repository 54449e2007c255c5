#include <cmath>
#include <functional>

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
constexpr uint64_t seed_loop_break_overrun = 0x100C'000D;
constexpr uint64_t seed_loop_delay_fixed = 0x100C'000E;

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
  for (int n = 0; n < 8; n++) bench.loop_write(0x1000 + 0x20 * ch + 4 * n, chb::loop_coef(k[n]));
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

// A dropped update needs a stream break or an overrun stop, which only the
// tests that make one allow
void check_loops(Env& env, Bench& bench, int ch, size_t at_least, bool drops = false)
{
  // After the closing stops every dump has reached the model as well
  uint32_t status = env.rd(chb_loop_reg(ch, 0x8));
  env.check(status == bench.model.loop().status(ch),
            strf("channel %d: LOOP_STATUS 0x%08x, model 0x%08x", ch, status, bench.model.loop().status(ch)));
  auto& loops = bench.design_loops(ch);
  env.check(loops.size() >= at_least,
            strf("channel %d: %zu loop records, expected at least %zu", ch, loops.size(), at_least));
  for (const chb::LoopRecord& loop : loops)
    env.check(drops || !loop.dropped, strf("channel %d: update of the dump at %llu dropped", ch,
                                           (unsigned long long)loop.dump_sample));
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
  const uint32_t length = 256;
  chb::gen::Satellite sat = memory_sat(env, length, 48.0);
  sat.doppler_rate = 400.0;
  bench.gen.add(sat);
  loop_bring_up(bench);
  int ch = 21;
  config_loop_mem(bench, ch, sat.chips, 0x100);
  LoopSetup ls;
  ls.code_period_s = length / 1.023e6;
  setup_loop(bench, ch, ls);
  uint64_t start = bench.now() + 3000;
  expect_outcome(env, issue(bench, start_code(bench, ch, 0, start, 1, length)), chb::kAccepted, "start");
  bench.run_to(start + run_samples(env, 2.2));
  bench.finish();

  auto& loops = bench.design_loops(ch);
  check_loops(env, bench, ch, 6);
  for (size_t k = 1; k < loops.size(); k++) {
    double e = phase_error(bench, ch, 0, loops[k].dump_sample);
    env.check(std::fabs(e) < 0.08, strf("carrier phase error %.3f cycles at the dump at %llu", e,
                                        (unsigned long long)loops[k].dump_sample));
  }
  env.check(!loops.empty() && loops.back().phase_lock, "phase lock flag not set in the last loop record");

  // An update after the closing stop is refused: loop_refused with cmd_refused, and no lock_lost
  bool refused = false;
  for (const chb::LoopRecord& loop : loops) refused = refused || loop.refused;
  uint32_t irq = env.rd(CHB_IRQ_STATUS);
  env.check(bool(irq & CHB_IRQ_LOOP_REFUSED) == refused && (!refused || (irq & CHB_IRQ_CMD_REFUSED)) &&
                !(irq & CHB_IRQ_LOCK_LOST),
            strf("IRQ_STATUS 0x%08x, refused loop record %d", irq, refused));
  env.note(strf("%s refused loop update after the closing stop", refused ? "a" : "no"));
  env.wr(CHB_IRQ_STATUS, CHB_IRQ_LOOP_REFUSED);
  env.check(!(env.rd(CHB_IRQ_STATUS) & CHB_IRQ_LOOP_REFUSED), "IRQ_STATUS.loop_refused not cleared by writing 1");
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
  const uint32_t length = 64;
  chb::gen::Satellite sat = memory_sat(env, length, 50.0);
  sat.doppler_hz = -4321.5;
  sat.doppler_rate = -2.0;
  bench.gen.add(sat);
  loop_bring_up(bench);
  int ch = 40;
  config_loop_mem(bench, ch, sat.chips, 0x200);
  LoopSetup ls;
  ls.code_period_s = length / 1.023e6;
  ls.pll_hz = 40.0;
  setup_loop(bench, ch, ls);
  uint64_t start = bench.now() + 3000;
  chb::Command cmd = start_code(bench, ch, 0, start, 1, length);
  cmd.carr_phase = 0x00000400;  // a few samples before the phase crosses zero downwards
  expect_outcome(env, issue(bench, cmd), chb::kAccepted, "start");
  bench.run_to(start + run_samples(env, 0.75));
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
  const uint32_t length = 64, period = 5;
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
  bench.run_to(start + run_samples(env, 2.5));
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

// SECONDARY-CODE SYNC
// Each channel tracks its primary code alone with zero loop coefficients, so
// every update keeps the start's rates and the prompt signs carry the data
// and the secondary chips.
struct SyncChannel {
  int ch = 0;
  size_t sat = 0;
  uint32_t sl = 0;
  int64_t first_period = 0;  // generator code period of the first dump
  std::vector<uint8_t> code;
  chb::gen::Satellite signal;
};

// The channel's secondary code into the code RAM from word base, 32 chips a word
void write_secondary(Bench& bench, const SyncChannel& sc, uint32_t base)
{
  for (uint32_t w = 0; w * 32 < sc.sl; w++) {
    uint32_t word = 0;
    for (uint32_t b = 0; b < 32 && w * 32 + b < sc.sl; b++) word |= uint32_t(sc.code[w * 32 + b]) << b;
    bench.write_code_ram(base + w, word);
  }
}

struct SyncSearch {
  size_t channel = 0;  // index into the list of SyncChannel
  uint32_t status = 0, info = 0;
  uint32_t lowest = 0, highest = 0;  // bounds on the snapshot's dump count
};

// Galileo E1-C secondary code and the 20-chip Neumann-Hoffman code
const char* const kCs25 = "0011100000001010110110010";
const char* const kNh20 = "00000100110101001110";

std::vector<uint8_t> code_bits(const char* text)
{
  std::vector<uint8_t> code;
  for (const char* c = text; *c; c++) code.push_back(uint8_t(*c - '0'));
  return code;
}

uint32_t dumps_since_first(Bench& bench, int ch)
{
  auto& loops = bench.design_loops(ch);
  uint32_t count = 0;
  for (size_t k = loops.size(); k-- > 0;) {
    count++;
    if (loops[k].first) break;
  }
  return count;
}

SyncSearch start_search(Bench& bench, const std::vector<SyncChannel>& channels, size_t index)
{
  Env& env = bench.env;
  const SyncChannel& sc = channels[index];
  SyncSearch search;
  search.channel = index;
  bench.sync();
  search.lowest = dumps_since_first(bench, sc.ch);
  env.wr(CHB_LOOP_SS_CTRL, uint32_t(sc.ch) | ((sc.sl - 1) << CHB_LOOP_SS_CTRL_LEN_SHIFT) | CHB_LOOP_SS_CTRL_START);
  env.sim().wait_until([&] { return (env.rd(CHB_LOOP_SS_STATUS) & CHB_LOOP_SS_STATUS_DONE) != 0; }, 40000,
                       "LOOP_SS_STATUS.done");
  search.status = env.rd(CHB_LOOP_SS_STATUS);
  search.info = env.rd(CHB_LOOP_SS_INFO);
  bench.sync();
  search.highest = dumps_since_first(bench, sc.ch) + 4;
  return search;
}

// The snapshot is the dump whose count and secondary index the result names.
// Against the model at that dump, and against a search over the generator's
// noise-free signs.
bool check_search(Bench& bench, const std::vector<SyncChannel>& channels, const SyncSearch& search)
{
  Env& env = bench.env;
  const SyncChannel& sc = channels[search.channel];
  uint32_t hc = CHB_FIELD_GET(search.info, CHB_LOOP_SS_INFO_HC_SHIFT, CHB_LOOP_SS_INFO_HC_MASK);
  uint32_t sec = search.info & CHB_LOOP_SS_INFO_SEC_MASK;
  const chb::LoopState& state = bench.model.loop().state(sc.ch);
  uint32_t found = 0, candidates = 0;
  for (uint32_t n = std::max(1u, search.lowest); n <= search.highest && n <= state.secs.size(); n++) {
    if (std::min(n, chb::kSignHistory) != hc || state.secs[n - 1] != sec) continue;
    found = n;
    candidates++;
  }
  env.check(candidates == 1, strf("channel %d: %u model dumps between %u and %u match LOOP_SS_INFO 0x%08x", sc.ch,
                                  candidates, search.lowest, search.highest, search.info));
  if (candidates != 1) return false;
  chb::SecondarySearch want = bench.model.loop_search(sc.ch, sc.sl - 1, found);
  env.check(search.status == want.status() && search.info == want.info(),
            strf("channel %d, SL %u, dump %u: LOOP_SS_STATUS 0x%08x INFO 0x%08x, model 0x%08x 0x%08x", sc.ch, sc.sl,
                 found, search.status, search.info, want.status(), want.info()));

  // Dump n ends generator code period first_period + n - 1
  const chb::gen::Satellite& sat = sc.signal;
  uint32_t width = std::min(hc, sc.sl);
  std::vector<int> truth(width);
  int polarity = 0;  // M at the true offset
  for (uint32_t i = 0; i < width; i++) {
    int64_t period = sc.first_period + int64_t(found) - 1 - int64_t(i);
    int64_t bit = (period + sat.data_offset) / int64_t(sat.bit_periods);
    uint8_t data = sat.data[size_t(bit % int64_t(sat.data.size()))];
    truth[i] = data ^ sat.secondary[size_t(period % int64_t(sat.secondary.size()))];
    polarity += data ? -1 : 1;
  }
  int best = -1, score = 0;
  uint32_t offset = 0;
  bool tie = false;
  for (uint32_t k = 0; k < sc.sl; k++) {
    int m = 0;
    for (uint32_t i = 0; i < width; i++) m += truth[i] == sc.code[(k + sc.sl - i % sc.sl) % sc.sl] ? 1 : -1;
    if (std::abs(m) > best) {
      best = std::abs(m);
      offset = k;
      score = m;
      tie = false;
    } else if (std::abs(m) == best) {
      tie = true;
    }
  }
  // The carrier replica decides which sign stands for a chip of 1
  env.check(want.offset == offset && std::abs(want.score) == std::abs(score) && want.tie == tie,
            strf("channel %d, SL %u, W %u: offset %u M %d tie %d, the generator's signs give %u %d %d", sc.ch, sc.sl,
                 width, want.offset, want.score, want.tie, offset, score, tie));
  // Data flips lower the true offset's |M|, and a short code's sidelobes can
  // then beat it, so the chip is checked where the data holds over the window
  // or, for the long code, where |M| is at least half the window
  uint32_t chip = uint32_t((sc.first_period + int64_t(found) - 1) % int64_t(sc.sl));
  bool clear = uint32_t(std::abs(polarity)) == width || (sc.sl >= 512 && uint32_t(2 * std::abs(polarity)) >= width);
  if (!tie && width == sc.sl && clear) {
    env.check(offset == chip, strf("channel %d: search offset %u, the newest dump's chip is %u", sc.ch, offset, chip));
    return true;
  }
  return false;
}

TB_TEST(loop_secondary_sync, seed_loop_secondary_sync, true)
{
  chb::gen::GenConfig cfg = gen_config(env);
  Bench bench(env, cfg);
  const uint32_t length = 64, dump = 4 * length;
  std::vector<SyncChannel> channels(3);
  const uint32_t lengths[3] = {1024, 25, 20};
  for (size_t k = 0; k < channels.size(); k++) {
    SyncChannel& sc = channels[k];
    sc.ch = 10 + int(k);
    sc.sat = k;
    sc.sl = lengths[k];
    if (sc.sl == 25) sc.code = code_bits(kCs25);
    else if (sc.sl == 20) sc.code = code_bits(kNh20);
    else
      for (uint32_t j = 0; j < sc.sl; j++) sc.code.push_back(uint8_t(env.rand(2)));
    chb::gen::Satellite sat = memory_sat(env, length, 50.0);
    // A dump every 256 samples, with the aided code rate just under its 2^30 limit
    sat.chip_hz = cfg.fs / 4.0 * (1.0 - 1e-5);
    sat.amplitude = 12.0;
    sat.doppler_hz = k == 0 ? 0.0 : (k == 1 ? 1500.0 : -2500.0);
    sat.doppler_rate = 0.0;
    sat.secondary = sc.code;
    // One data bit in seven or eight flipped, 128 periods long for the long
    // code and 20 for the short ones
    if (sc.sl == 1024)
      sat.data = {0, 0, 0, 0, 0, 0, 0, 1};
    else
      sat.data = {0, 0, 0, 0, 0, 0, 1};
    sat.bit_periods = sc.sl == 1024 ? 128 : 20;
    sat.data_offset = int64_t(env.rand(sat.bit_periods));
    sc.signal = sat;
    bench.gen.add(sat);
  }
  loop_bring_up(bench, 192);
  for (SyncChannel& sc : channels) {
    config_loop_mem(bench, sc.ch, sc.signal.chips, 0x100 + 0x10 * uint32_t(sc.ch));
    chb::ChannelConfig c = bench.model.channel_config(sc.ch);
    c.sec_base = 0x800 + 0x40 * uint32_t(sc.sat);
    write_secondary(bench, sc, c.sec_base);
    bench.config_channel(sc.ch, c);
    LoopSetup ls;
    ls.code_period_s = double(dump) / cfg.fs;
    setup_loop(bench, sc.ch, ls);
    for (int n = 0; n < 8; n++) bench.loop_write(0x1000 + 0x20 * sc.ch + 4 * n, 0);
  }

  uint64_t start = bench.now() + 3000;
  bench.hold(start);
  for (SyncChannel& sc : channels) {
    chb::Command cmd = start_code(bench, sc.ch, sc.sat, start, 1, length);
    int64_t period = int64_t(std::floor(bench.gen.code_phase(sc.sat, double(start)) / length));
    sc.first_period = period;
    cmd.sec_len = sc.sl;
    cmd.sec_index = uint32_t(period % int64_t(sc.sl));
    expect_outcome(env, bench.command(cmd), chb::kAccepted, "start");
  }
  bench.release(start);

  // Searches while the history is shorter than the code, then longer, then
  // after the stop
  std::vector<SyncSearch> searches;
  const uint32_t early[3] = {300, 9, 6};
  const uint32_t late[3] = {1040, 70, 64};
  for (size_t k = 3; k-- > 0;) {
    bench.run_to(start + dump * uint64_t(early[k]) + env.rand(dump));
    searches.push_back(start_search(bench, channels, k));
  }
  for (size_t k = 3; k-- > 0;) {
    bench.run_to(std::max(bench.now(), start + dump * uint64_t(late[k]) + env.rand(dump)));
    searches.push_back(start_search(bench, channels, k));
  }
  bench.finish();
  for (size_t k = 0; k < 3; k++) searches.push_back(start_search(bench, channels, k));
  unsigned chips = 0;
  for (const SyncSearch& search : searches) chips += check_search(bench, channels, search);
  for (const SyncChannel& sc : channels) check_loops(env, bench, sc.ch, 60);
  env.check(chips >= 2, strf("the newest dump's chip was checked in %u searches", chips));
  env.note(strf("%zu searches, %u of them checked against the newest dump's chip", searches.size(), chips));
  report(env, bench);
}

// ALL 64 CHANNELS LOOP-OWNED
TB_TEST(loop_all64, seed_loop_all64, true)
{
  Bench bench(env, gen_config(env));
  const int visible = 10;
  const uint32_t length = 256;
  for (int k = 0; k < visible; k++) {
    chb::gen::Satellite sat = satellite(env, 2 + 3 * k % 31, 44.0 + double(env.rand(8)));
    chb::ChannelConfig gold;
    gold.set_gps_ca(sat.prn);
    sat.chips = chb::gold_code(gold, length);
    sat.prn = 0;
    bench.gen.add(sat);
  }
  loop_bring_up(bench);
  LoopSetup ls;
  ls.code_period_s = length / 1.023e6;
  bench.run_to(4000);
  uint64_t base = bench.now() + 8000;
  bench.hold(base);
  for (int ch = 0; ch < 64; ch++) {
    config_loop_ca(bench, ch, 2 + 3 * (ch % visible) % 31);
    setup_loop(bench, ch, ls);
    expect_outcome(env,
                   issue(bench, start_code(bench, ch, ch % visible, base + env.rand(1024), 1, length, ch % NUM_STREAMS)),
                   chb::kAccepted, "start");
  }
  bench.release(base);
  bench.run_to(base + 16 * 200);
  env.wr(CHB_STAT_CTRL, CHB_STAT_CTRL_CLEAR);
  bench.run_to(base + run_samples(env, 0.6));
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
  env.check(!(env.rd(CHB_IRQ_STATUS) & (CHB_IRQ_LOCK_LOST | CHB_IRQ_LOOP_REFUSED)),
            "IRQ_STATUS.lock_lost or loop_refused set");
  bench.finish(delay + 3000);
  check_loops(env, bench, ch, 2);
  report(env, bench);
}

// COHERENT RULE: SAME CODE ERROR AT TWO AMPLITUDES, AND UNDER A DATA BIT -1
TB_TEST(loop_coherent_rule, seed_loop_coherent_rule, true)
{
  Bench bench(env, gen_config(env));
  const uint32_t length = 256;
  // 71 dB-Hz over 256 chips gives each dump the SNR of 65 dB-Hz over a millisecond
  chb::gen::Satellite sat = memory_sat(env, length, 71.0);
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
  bench.run_to(start + run_samples(env, 2.5));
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
  env.check(irq & CHB_IRQ_LOCK_LOST, "IRQ_STATUS.lock_lost not set by the lock loss");
  env.check(!(irq & CHB_IRQ_LOOP_REFUSED), "IRQ_STATUS.loop_refused set by a lock loss");
  env.check((status & (1u << 9)) && (status & (1u << 2)), strf("LOOP_STATUS 0x%08x without lock_lost and freewheel", status));
  env.check((lost >> (ch & 31)) & 1, "LOOP_LOST bit of the channel not set");
  report(env, bench);
}

// EVERY LOOP SETTING UNDER TRAFFIC
TB_TEST(loop_configs, seed_loop_configs, true)
{
  Bench bench(env, gen_config(env));
  const uint32_t length = 128;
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
  bench.run_to(start + run_samples(env, 1.5));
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

// STREAM BREAK AND OVERRUN STOP UNDER LOOP-OWNED CHANNELS
namespace {

const int kBreakChannels[4] = {3, 17, 38, 52};

// Dropped updates belong to the last dumps a channel closed before the
// event, and never set LOOP_STATUS.refused or IRQ_STATUS.loop_refused
unsigned check_drops(Env& env, Bench& bench, int ch, size_t from, uint64_t event, const char* what)
{
  auto& loops = bench.design_loops(ch);
  unsigned dropped = 0;
  for (size_t k = from; k < loops.size(); k++) {
    const chb::LoopRecord& loop = loops[k];
    if (!loop.dropped) continue;
    dropped++;
    env.check(!loop.refused, strf("%s: channel %d: dropped loop record with the refused bit", what, ch));
    env.check(loop.dump_sample + 20000 >= event,
              strf("%s: channel %d: update of the dump at %llu dropped, the event came after %llu", what, ch,
                   (unsigned long long)loop.dump_sample, (unsigned long long)event));
  }
  env.check(dropped <= 2, strf("%s: channel %d: %u dropped updates", what, ch, dropped));
  uint32_t status = env.rd(chb_loop_reg(ch, 0x8));
  env.check(!(status & (1u << 10)), strf("%s: channel %d: LOOP_STATUS.refused set", what, ch));
  env.note(strf("%s: channel %d, %u dropped updates", what, ch, dropped));
  return dropped;
}

}  // namespace

TB_TEST(loop_break_overrun, seed_loop_break_overrun, true)
{
  Bench bench(env, gen_config(env));
  const uint32_t length = 64;
  std::vector<chb::gen::Satellite> sats;
  for (int k = 0; k < 4; k++) {
    sats.push_back(memory_sat(env, length, 50.0));
    sats.back().doppler_hz = -3000.0 + 2000.0 * k;
    bench.gen.add(sats.back());
  }
  loop_bring_up(bench, 600);
  LoopSetup ls;
  ls.code_period_s = length / 1.023e6;
  ls.pll_hz = 40.0;
  for (int k = 0; k < 4; k++) {
    config_loop_mem(bench, kBreakChannels[k], sats[k].chips, 0x100 * uint32_t(k + 1));
    setup_loop(bench, kBreakChannels[k], ls);
  }
  auto start_all = [&](uint64_t at, const char* what) {
    bench.hold(at);
    for (int k = 0; k < 4; k++)
      expect_outcome(env, bench.command(start_code(bench, kBreakChannels[k], size_t(k), at + 64 * uint64_t(k), 1,
                                                   length)),
                     chb::kAccepted, what);
    bench.release(at);
  };
  env.wr(CHB_IRQ_STATUS, CHB_IRQ_ALL);
  start_all(bench.now() + 3000, "first start");
  bench.run_to(bench.now() + run_samples(env, 0.25));

  // Stream break in the middle of the loop traffic, with the memory port held
  // for a dump interval first so that dumps wait in the engine
  std::array<size_t, 4> before{};
  for (int k = 0; k < 4; k++) before[k] = bench.design_loops(kBreakChannels[k]).size();
  env.mem().set_hold(true);
  bench.run_to(bench.now() + 4500);
  uint64_t event = bench.now();
  env.fe_stop();
  env.sim().wait_until([&] { return !(env.rd(CHB_STATUS) & CHB_STATUS_FE_RUNNING); }, 20000, "front end stopped");
  env.mem().set_hold(false);
  bench.run_cycles(20000);
  bench.note_break();
  unsigned drops = 0;
  for (int k = 0; k < 4; k++) {
    int ch = kBreakChannels[k];
    env.check(env.rd(chb_ch_reg(ch, CHB_CH_STATUS)) & CHB_CH_STATUS_BREAK,
              strf("channel %d: CH_STATUS.break not set", ch));
    drops += check_drops(env, bench, ch, before[k], event, "break");
  }
  env.check(!(env.rd(CHB_IRQ_STATUS) & CHB_IRQ_LOOP_REFUSED), "IRQ_STATUS.loop_refused set by the break");

  // Restart of the same channels at once in the new run
  env.fe_start(0);
  for (int k = 0; k < 4; k++) before[k] = bench.design_loops(kBreakChannels[k]).size();
  start_all(bench.now() + 2000, "start after the break");
  bench.run_to(bench.now() + run_samples(env, 0.375));
  for (int k = 0; k < 4; k++) {
    auto& loops = bench.design_loops(kBreakChannels[k]);
    env.check(loops.size() > before[k] + 3 && loops[before[k]].first && !loops[before[k]].dropped,
              strf("channel %d: no fresh loop records after the restart", kBreakChannels[k]));
  }

  // Overrun stop: dumps held on the memory port stop the correlator until the
  // ring passes every channel. The model waits at the hold.
  for (int k = 0; k < 4; k++) before[k] = bench.design_loops(kBreakChannels[k]).size();
  uint64_t held = bench.now();
  bench.hold(held);
  env.mem().set_hold(true);
  bench.run_to(bench.now() + 16 * 4096 + 32768);
  env.mem().set_hold(false);
  bench.run_cycles(100000);
  unsigned overrun = 0;
  for (int k = 0; k < 4; k++) {
    int ch = kBreakChannels[k];
    uint32_t status = env.rd(chb_ch_reg(ch, CHB_CH_STATUS));
    if (!(status & CHB_CH_STATUS_OVERRUN)) continue;
    overrun++;
    auto& dumps = bench.design_dumps(ch);
    uint64_t last = dumps.empty() ? bench.track(ch).start_sample() - 1 : dumps.back().data[1] & chb::kIndexMask;
    bench.forget_channel(ch, last);
  }
  env.check(overrun == 4, strf("%u of 4 loop-owned channels stopped by overrun", overrun));
  bench.release(held);
  bench.sync();
  for (int k = 0; k < 4; k++) drops += check_drops(env, bench, kBreakChannels[k], before[k], held, "overrun");
  env.check(drops > 0, "no update dropped at the break or the overrun stops");
  env.check(!(env.rd(CHB_IRQ_STATUS) & CHB_IRQ_LOOP_REFUSED), "IRQ_STATUS.loop_refused set by the overrun stops");

  // Restart right after the overrun stops
  for (int k = 0; k < 4; k++) before[k] = bench.design_loops(kBreakChannels[k]).size();
  start_all(bench.now() + 2000, "start after the overrun");
  bench.run_to(bench.now() + run_samples(env, 0.375));
  bench.finish();
  for (int k = 0; k < 4; k++) {
    int ch = kBreakChannels[k];
    auto& loops = bench.design_loops(ch);
    env.check(loops.size() > before[k] + 3 && loops[before[k]].first && !loops[before[k]].dropped,
              strf("channel %d: no fresh loop records after the overrun restart", ch));
    check_loops(env, bench, ch, 8, true);
  }
  report(env, bench);
}

// LOOP_DELAY WRITTEN UNDER TRAFFIC
TB_TEST(loop_delay_fixed, seed_loop_delay_fixed, true)
{
  Bench bench(env, gen_config(env));
  const uint32_t length = 256;
  chb::gen::Satellite a = memory_sat(env, length, 50.0);
  chb::gen::Satellite b = memory_sat(env, length, 50.0);
  a.doppler_hz = 1200.0;
  b.doppler_hz = -2700.0;
  bench.gen.add(a);
  bench.gen.add(b);
  bench.gen.add(satellite(env, 7, 46.0));
  loop_bring_up(bench, 1024);
  LoopSetup ls;
  ls.code_period_s = length / 1.023e6;
  ls.pll_hz = 40.0;
  const int loop_a = 9, loop_b = 44, host = 30;
  config_loop_mem(bench, loop_a, a.chips, 0x300);
  config_loop_mem(bench, loop_b, b.chips, 0x400);
  setup_loop(bench, loop_a, ls);
  setup_loop(bench, loop_b, ls);
  bench.config_ca(host, 7);

  // Host-owned traffic alone: a write is taken
  expect_outcome(env, start_channel(bench, host, 2, bench.now() + 3000, 1), chb::kAccepted, "host start");
  bench.run_to(bench.now() + 6000);
  bench.set_loop_delay(900);
  env.check(env.rd(CHB_LOOP_DELAY) == 900, strf("LOOP_DELAY 0x%08x with host channels alone", env.rd(CHB_LOOP_DELAY)));

  // Armed, then active: every write is ignored and the loop keeps its delay
  uint64_t start = bench.now() + 6000;
  expect_outcome(env, issue(bench, start_code(bench, loop_a, 0, start, 1, length)), chb::kAccepted, "start A");
  env.wr(CHB_LOOP_DELAY, 300);
  env.check(env.rd(CHB_LOOP_DELAY) == (900 | CHB_LOOP_DELAY_IGNORED),
            strf("LOOP_DELAY 0x%08x after a write while a loop-owned channel is armed", env.rd(CHB_LOOP_DELAY)));
  expect_outcome(env, issue(bench, start_code(bench, loop_b, 1, start + 100, 1, length)), chb::kAccepted,
                 "start B");
  uint64_t end = start + run_samples(env, 1.75);
  unsigned writes = 0;
  while (bench.now() < end) {
    bench.run_to(bench.now() + 2000 + env.rand(6000));
    uint32_t value = 128 + uint32_t(env.rand(4000));
    env.wr(CHB_LOOP_DELAY, value);
    writes++;
    env.check(env.rd(CHB_LOOP_DELAY) == (900 | CHB_LOOP_DELAY_IGNORED),
              strf("LOOP_DELAY 0x%08x after writing %u under traffic", env.rd(CHB_LOOP_DELAY), value));
  }

  // Stopped: a write is taken and clears ignored, and the next run uses it
  bench.finish();
  env.sim().wait_until(
      [&] { return ch_state(env, loop_a) == CHB_CH_STATE_IDLE && ch_state(env, loop_b) == CHB_CH_STATE_IDLE; },
      200000, "loop channels idle");
  bench.set_loop_delay(640);
  env.check(env.rd(CHB_LOOP_DELAY) == 640, strf("LOOP_DELAY 0x%08x after the stop", env.rd(CHB_LOOP_DELAY)));
  size_t before = bench.design_loops(loop_a).size();
  start = bench.now() + 3000;
  expect_outcome(env, issue(bench, start_code(bench, loop_a, 0, start, 1, length)), chb::kAccepted, "restart A");
  bench.run_to(start + run_samples(env, 1.3));
  bench.finish();
  check_loops(env, bench, loop_a, 10);
  check_loops(env, bench, loop_b, 6);
  env.check(bench.design_loops(loop_a).size() > before + 4, "no loop records after the delay change");
  env.note(strf("%u writes ignored under traffic", writes));
  report(env, bench);
}

// SECONDARY-CODE SEARCH AT ITS BOUNDS
namespace {

constexpr uint64_t seed_loop_ss_bounds = 0x100C'000F;
constexpr uint64_t seed_loop_drop_last = 0x100C'0010;
constexpr uint64_t seed_loop_delay_stop_edge = 0x100C'0011;
constexpr uint64_t seed_loop_irq_causes = 0x100C'0012;

uint32_t ss_metric(uint32_t status)
{
  uint32_t field = CHB_FIELD_GET(status, CHB_LOOP_SS_STATUS_METRIC_SHIFT, CHB_LOOP_SS_STATUS_METRIC_MASK);
  return field;
}

int ss_score(uint32_t status)
{
  uint32_t field = ss_metric(status);
  return field & 0x800 ? int(field) - 0x1000 : int(field);
}

uint32_t ss_offset(uint32_t status)
{
  return CHB_FIELD_GET(status, CHB_LOOP_SS_STATUS_OFFSET_SHIFT, CHB_LOOP_SS_STATUS_OFFSET_MASK);
}

uint32_t ss_count(uint32_t info) { return CHB_FIELD_GET(info, CHB_LOOP_SS_INFO_HC_SHIFT, CHB_LOOP_SS_INFO_HC_MASK); }

// Start a search and poll until done. Returns the core cycles from the end of
// the start write to the start of the last poll that still saw the search
// running, which bounds the search time from below.
uint64_t run_search(Env& env, int ch, uint32_t sl, uint32_t& status, uint32_t& info)
{
  env.wr(CHB_LOOP_SS_CTRL, uint32_t(ch) | ((sl - 1) << CHB_LOOP_SS_CTRL_LEN_SHIFT) | CHB_LOOP_SS_CTRL_START);
  uint64_t written = env.sim().core_cycle();
  uint64_t running = written;
  for (;;) {
    uint64_t poll = env.sim().core_cycle();
    status = env.rd(CHB_LOOP_SS_STATUS);
    if (status & CHB_LOOP_SS_STATUS_DONE) break;
    running = poll;
    if (poll > written + 40000) {
      env.check(false, strf("channel %d: secondary search of %u chips not done after 40,000 cycles", ch, sl));
      break;
    }
  }
  info = env.rd(CHB_LOOP_SS_INFO);
  return running - written;
}

// A search whose snapshot holds fewer than 1,024 signs names its dump by hc
void check_short_search(Bench& bench, int ch, uint32_t sl, uint32_t status, uint32_t info, const char* what)
{
  Env& env = bench.env;
  uint32_t hc = ss_count(info);
  env.check(hc >= 1 && hc < chb::kSignHistory && hc <= bench.model.loop().dumps_since_first(ch),
            strf("%s: channel %d: LOOP_SS_INFO 0x%08x, the model has %u dumps", what, ch, info,
                 bench.model.loop().dumps_since_first(ch)));
  if (hc < 1 || hc >= chb::kSignHistory || hc > bench.model.loop().dumps_since_first(ch)) return;
  chb::SecondarySearch want = bench.model.loop_search(ch, sl - 1, hc);
  env.check(status == want.status() && info == want.info(),
            strf("%s: channel %d, SL %u, dump %u: LOOP_SS_STATUS 0x%08x INFO 0x%08x, model 0x%08x 0x%08x", what, ch, sl,
                 hc, status, info, want.status(), want.info()));
  // Rules that hold whatever the signs: W = min(hc, SL) bounds |M|, a
  // single sign ties every offset of a longer code, and a short history is
  // never valid
  uint32_t width = std::min(hc, sl);
  int score = ss_score(status);
  env.check(uint32_t(std::abs(score)) <= width && (std::abs(score) % 2) == int(width % 2),
            strf("%s: channel %d: M %d over %u signs", what, ch, score, width));
  if (width == 1 && sl > 1)
    env.check((status & CHB_LOOP_SS_STATUS_TIE) && ss_offset(status) == 0 && std::abs(score) == 1,
              strf("%s: channel %d: one sign against %u chips gives LOOP_SS_STATUS 0x%08x", what, ch, sl, status));
  if (hc < sl)
    env.check(!(status & CHB_LOOP_SS_STATUS_VALID),
              strf("%s: channel %d: valid with %u signs for %u chips", what, ch, hc, sl));
}

}  // namespace

TB_TEST(loop_ss_bounds, seed_loop_ss_bounds, true)
{
  chb::gen::GenConfig cfg = gen_config(env);
  Bench bench(env, cfg);
  const uint32_t length = 64, dump = 4 * length;

  // One chip, two chips (every offset ties), 1,024 chips under steady data,
  // and the 25-chip code over four periods per dump
  std::vector<SyncChannel> channels(4);
  const uint32_t lengths[4] = {1, 2, 1024, 25};
  const uint32_t periods[4] = {1, 1, 1, 4};
  for (size_t k = 0; k < channels.size(); k++) {
    SyncChannel& sc = channels[k];
    sc.ch = 20 + int(k);
    sc.sat = k;
    sc.sl = lengths[k];
    if (sc.sl == 1) sc.code = {1};
    else if (sc.sl == 2) sc.code = {0, 1};
    else if (sc.sl == 25) sc.code = code_bits(kCs25);
    else
      for (uint32_t j = 0; j < sc.sl; j++) sc.code.push_back(uint8_t(env.rand(2)));
    chb::gen::Satellite sat = memory_sat(env, length, 50.0);
    sat.chip_hz = cfg.fs / 4.0 * (1.0 - 1e-5);
    sat.amplitude = 12.0;
    sat.doppler_hz = k == 2 ? 0.0 : 700.0 * double(k) - 1100.0;
    sat.doppler_rate = 0.0;
    sat.secondary = sc.code;
    sat.data = {0};
    sat.bit_periods = 1;
    sat.data_offset = 0;
    sc.signal = sat;
    bench.gen.add(sat);
  }
  loop_bring_up(bench, 192);
  for (size_t k = 0; k < channels.size(); k++) {
    SyncChannel& sc = channels[k];
    config_loop_mem(bench, sc.ch, sc.signal.chips, 0x100 + 0x10 * uint32_t(sc.ch));
    chb::ChannelConfig c = bench.model.channel_config(sc.ch);
    c.sec_base = 0x800 + 0x40 * uint32_t(sc.sat);
    write_secondary(bench, sc, c.sec_base);
    bench.config_channel(sc.ch, c);
    LoopSetup ls;
    ls.code_period_s = double(dump) / cfg.fs;
    ls.int_len = periods[k];
    setup_loop(bench, sc.ch, ls);
    for (int n = 0; n < 8; n++) bench.loop_write(0x1000 + 0x20 * sc.ch + 4 * n, 0);
  }

  // The control register reads back without start
  env.wr(CHB_LOOP_SS_CTRL, 0x2Au | (0x155u << CHB_LOOP_SS_CTRL_LEN_SHIFT));
  env.check(env.rd(CHB_LOOP_SS_CTRL) == (0x2Au | (0x155u << CHB_LOOP_SS_CTRL_LEN_SHIFT)),
            strf("LOOP_SS_CTRL reads 0x%08x", env.rd(CHB_LOOP_SS_CTRL)));

  uint64_t start = bench.now() + 3000;
  bench.hold(start);
  for (size_t k = 0; k < channels.size(); k++) {
    SyncChannel& sc = channels[k];
    chb::Command cmd = start_code(bench, sc.ch, sc.sat, start, periods[k], length);
    int64_t period = int64_t(std::floor(bench.gen.code_phase(sc.sat, double(start)) / length));
    sc.first_period = period;
    cmd.sec_len = sc.sl;
    cmd.sec_index = uint32_t(period % int64_t(sc.sl));
    expect_outcome(env, bench.command(cmd), chb::kAccepted, "start");
  }
  bench.release(start);
  env.check((env.rd(CHB_LOOP_SS_CTRL) & CHB_LOOP_SS_CTRL_START) == 0, "LOOP_SS_CTRL.start reads 1");

  // The four-period channel after its first dump and after its third
  const SyncChannel& wide = channels[3];
  uint64_t first_dump = start;
  for (uint32_t epochs = 0; epochs < 4;) {
    first_dump++;
    if (bench.track(wide.ch).epoch_at(first_dump)) epochs++;
  }
  // The model trails the pins, so results are checked after the closing stops
  std::vector<std::function<void()>> checks;
  uint32_t status = 0, info = 0;
  bench.run_to(first_dump + 900);
  run_search(env, wide.ch, wide.sl, status, info);
  env.check(ss_count(info) == 1, strf("search 900 samples after the first dump: LOOP_SS_INFO 0x%08x", info));
  checks.push_back([&bench, &wide, status, info] {
    check_short_search(bench, wide.ch, wide.sl, status, info, "first dump");
  });
  bench.run_to(first_dump + 2 * 4 * dump + 900);
  run_search(env, wide.ch, wide.sl, status, info);
  checks.push_back([&bench, &wide, status, info] {
    check_short_search(bench, wide.ch, wide.sl, status, info, "third dump");
  });

  // One and two chips early in the history, with the generator's signs
  std::vector<SyncSearch> searches;
  bench.run_to(start + dump * 7 + env.rand(dump));
  searches.push_back(start_search(bench, channels, 0));
  searches.push_back(start_search(bench, channels, 1));
  for (size_t k = 0; k < 2; k++) {
    const SyncSearch& search = searches[k];
    env.check(!(search.status & CHB_LOOP_SS_STATUS_TIE) == (channels[k].sl == 1) &&
                  ss_offset(search.status) == 0 && bool(search.status & CHB_LOOP_SS_STATUS_VALID) == (channels[k].sl == 1),
              strf("SL %u: LOOP_SS_STATUS 0x%08x", channels[k].sl, search.status));
  }

  // 1,024 chips with fewer signs than chips
  bench.run_to(start + dump * 600 + env.rand(dump));
  searches.push_back(start_search(bench, channels, 2));
  env.check(!(searches.back().status & CHB_LOOP_SS_STATUS_VALID), "1,024 chips over about 600 signs is valid");

  // A full history, with a second start written while the search is busy
  bench.run_to(start + dump * 1040 + env.rand(dump));
  {
    const SyncChannel& sc = channels[2];
    SyncSearch search;
    search.channel = 2;
    bench.sync();
    search.lowest = dumps_since_first(bench, sc.ch);
    env.wr(CHB_LOOP_SS_CTRL, uint32_t(sc.ch) | ((sc.sl - 1) << CHB_LOOP_SS_CTRL_LEN_SHIFT) | CHB_LOOP_SS_CTRL_START);
    env.wr(CHB_LOOP_SS_CTRL, uint32_t(channels[0].ch) | CHB_LOOP_SS_CTRL_START);
    uint32_t busy = env.rd(CHB_LOOP_SS_STATUS);
    env.check((busy & (CHB_LOOP_SS_STATUS_BUSY | CHB_LOOP_SS_STATUS_DONE | CHB_LOOP_SS_STATUS_VALID |
                       CHB_LOOP_SS_STATUS_TIE)) == CHB_LOOP_SS_STATUS_BUSY,
              strf("LOOP_SS_STATUS 0x%08x a few cycles into a search of 1,024 chips", busy));
    env.sim().wait_until([&] { return (env.rd(CHB_LOOP_SS_STATUS) & CHB_LOOP_SS_STATUS_DONE) != 0; }, 40000,
                         "LOOP_SS_STATUS.done");
    search.status = env.rd(CHB_LOOP_SS_STATUS);
    search.info = env.rd(CHB_LOOP_SS_INFO);
    bench.sync();
    search.highest = dumps_since_first(bench, sc.ch) + 4;
    searches.push_back(search);
    checks.push_back([&bench, &channels, search] {
      bool chip = check_search(bench, channels, search);
      bench.env.check(chip, strf("full search of 1,024 chips: LOOP_SS_STATUS 0x%08x INFO 0x%08x not checked against "
                                 "the newest dump's chip", search.status, search.info));
    });
    // Steady data and clean signs agree at every chip, so |M| is the window
    env.check(ss_count(search.info) == chb::kSignHistory && std::abs(ss_score(search.status)) == 1024 &&
                  (search.status & CHB_LOOP_SS_STATUS_VALID),
              strf("full search of 1,024 chips: LOOP_SS_STATUS 0x%08x INFO 0x%08x", search.status, search.info));
  }
  bench.finish();
  for (size_t k = 0; k + 1 < searches.size(); k++) check_search(bench, channels, searches[k]);
  for (auto& check : checks) check();

  // With every channel idle nothing else reads the code RAM, so the search
  // time is within SL + 128 cycles of the start write
  for (uint32_t sl : {1024u, 1u}) {
    size_t index = sl == 1 ? 3 : 2;
    const SyncChannel& sc = channels[index];
    uint64_t lowest = run_search(env, sc.ch, sl, status, info);
    env.check(lowest <= sl + 128,
              strf("channel %d: search of %u chips still running %llu cycles after the start write", sc.ch, sl,
                   (unsigned long long)lowest));
    if (sl == 1) {
      check_short_search(bench, sc.ch, 1, status, info, "one chip of the 25-chip code after the stop");
    } else {
      SyncSearch search;
      search.channel = index;
      search.status = status;
      search.info = info;
      search.lowest = search.highest = dumps_since_first(bench, sc.ch);
      check_search(bench, channels, search);
    }
    env.note(strf("search of %u chips seen running %llu cycles after the start write", sl, (unsigned long long)lowest));
  }
  for (const SyncChannel& sc : channels) check_loops(env, bench, sc.ch, 20);
  env.note(strf("%zu searches of 1, 2 and 1,024 chips", searches.size()));
  report(env, bench);
}

// DROPPED UPDATES OVER MANY BREAKS
// Eight loop-owned channels on 64-chip codes meet six stream breaks at random
// points of their dump interval, every other one with the memory port held
// first so that dumps wait in the engine. The harness allows a drop only on
// the last loop record of a generation that a break ended.
TB_TEST(loop_drop_last, seed_loop_drop_last, true)
{
  Bench bench(env, gen_config(env));
  const uint32_t length = 64;
  const int count = 8;
  std::vector<chb::gen::Satellite> sats;
  for (int k = 0; k < count; k++) {
    sats.push_back(memory_sat(env, length, 50.0));
    sats.back().doppler_hz = -2000.0 + 500.0 * k;
    bench.gen.add(sats.back());
  }
  // The correlator is held back while dumps wait, so at a break the channels
  // can trail the pins by the hold
  bench.expect.break_lag = 8192;
  loop_bring_up(bench, 128 + 64 * uint32_t(env.rand(16)));
  LoopSetup ls;
  ls.code_period_s = length / 1.023e6;
  ls.pll_hz = 60.0;
  ls.dll_hz = 5.0;
  ls.prescale = 0;
  std::vector<int> chans;
  for (int k = 0; k < count; k++) {
    chans.push_back(8 * k + int(env.rand(8)));
    config_loop_mem(bench, chans[k], sats[k].chips, 0x200 + 2 * uint32_t(k));
    setup_loop(bench, chans[k], ls);
  }
  std::vector<size_t> fresh(count);
  auto start_all = [&](const char* what) {
    for (int k = 0; k < count; k++) fresh[k] = bench.design_loops(chans[k]).size();
    uint64_t at = bench.now() + 2000;
    bench.hold(at);
    for (int k = 0; k < count; k++)
      expect_outcome(env, bench.command(start_code(bench, chans[k], size_t(k), at + env.rand(4096), 1, length)),
                     chb::kAccepted, what);
    bench.release(at);
  };
  env.wr(CHB_IRQ_STATUS, CHB_IRQ_ALL);
  start_all("first start");
  bench.run_to(bench.now() + 12000);

  unsigned drops = 0, held_drops = 0;
  const int breaks = 6;
  for (int b = 0; b < breaks; b++) {
    bench.run_to(bench.now() + 12000 + env.rand(4096));
    bool held = b % 2 == 1;
    if (held) {
      env.mem().set_hold(true);
      bench.run_cycles(4000 + env.rand(20000));
    } else {
      bench.run_cycles(env.rand(4000));
    }
    env.fe_stop();
    env.sim().wait_until([&] { return !(env.rd(CHB_STATUS) & CHB_STATUS_FE_RUNNING); }, 20000, "front end stopped");
    env.mem().set_hold(false);
    bench.run_cycles(20000);
    bench.note_break();
    for (int k = 0; k < count; k++) {
      int ch = chans[k];
      uint32_t status = env.rd(chb_ch_reg(ch, CHB_CH_STATUS));
      env.check(status & CHB_CH_STATUS_BREAK, strf("break %d: channel %d: CH_STATUS 0x%08x without break", b, ch, status));
      env.wr(chb_ch_reg(ch, CHB_CH_STATUS), CHB_CH_STATUS_BREAK);
      auto& loops = bench.design_loops(ch);
      env.check(loops.size() > fresh[k] + 2, strf("break %d: channel %d: %zu loop records in the run", b, ch,
                                                  loops.size() - fresh[k]));
      unsigned dropped = 0;
      for (size_t n = fresh[k]; n < loops.size(); n++) dropped += loops[n].dropped;
      env.check(dropped <= 1, strf("break %d: channel %d: %u dropped updates", b, ch, dropped));
      drops += dropped;
      held_drops += held ? dropped : 0;
      uint32_t loop_status = env.rd(chb_loop_reg(ch, 0x8));
      env.check(!(loop_status & CHB_LOOP_STATUS_REFUSED),
                strf("break %d: channel %d: LOOP_STATUS 0x%08x with refused", b, ch, loop_status));
    }
    env.check(!(env.rd(CHB_IRQ_STATUS) & CHB_IRQ_LOOP_REFUSED), strf("break %d: IRQ_STATUS.loop_refused set", b));

    // Restart at once in the new run
    env.fe_start(0);
    start_all("start after a break");
    bench.run_to(bench.now() + 12000);
    for (int k = 0; k < count; k++) {
      auto& loops = bench.design_loops(chans[k]);
      env.check(loops.size() > fresh[k] && loops[fresh[k]].first && !loops[fresh[k]].dropped,
                strf("break %d: channel %d: no fresh loop record after the restart", b, chans[k]));
    }
  }
  bench.run_to(bench.now() + 20000);
  bench.finish();

  // Every record was compared with the model as it came. Tracking quality is
  // not checked here, so a freewheeling record is left to that comparison.
  for (int ch : chans) {
    uint32_t status = env.rd(chb_loop_reg(ch, 0x8));
    env.check(status == bench.model.loop().status(ch),
              strf("channel %d: LOOP_STATUS 0x%08x, model 0x%08x", ch, status, bench.model.loop().status(ch)));
    env.check(bench.design_loops(ch).size() >= 20, strf("channel %d: %zu loop records", ch, bench.design_loops(ch).size()));
  }
  env.check(drops > 0, strf("no update dropped over %d breaks", breaks));
  env.note(strf("%u updates dropped over %d breaks, %u of them after a hold of the memory port", drops, breaks,
                held_drops));
  report(env, bench);
}

// LOOP_DELAY WRITES AS THE LAST LOOP-OWNED CHANNEL STOPS
namespace {

// Writes LOOP_DELAY back to back while the loop-owned channels go idle. A
// write is ignored while one of them is armed or active, so each write must
// read back as taken or as ignored with the last taken value, must be taken
// once a status read before it saw every channel idle, and must be ignored
// if a status read after it still saw one busy. Returns the delay in force.
bool loop_channels_busy(Env& env, const std::vector<int>& chans)
{
  bool any = false;
  for (int ch : chans) any |= ch_state(env, ch) != CHB_CH_STATE_IDLE;
  return any;
}

uint32_t delay_writes_at_stop(Env& env, const std::vector<int>& chans, uint32_t delay, uint32_t first_value,
                              uint64_t cycles, const char* what)
{
  auto busy = [&] { return loop_channels_busy(env, chans); };
  bool busy_before = true;
  bool taken_seen = false;
  unsigned writes = 0, edge = 0;
  uint64_t end = env.sim().core_cycle() + cycles;
  uint32_t value = first_value;
  while (env.sim().core_cycle() < end || !taken_seen) {
    env.wr(CHB_LOOP_DELAY, value);
    uint32_t read = env.rd(CHB_LOOP_DELAY);
    bool busy_after = busy();
    writes++;
    bool taken = read == value;
    bool ignored = read == (delay | CHB_LOOP_DELAY_IGNORED);
    env.check(taken || ignored, strf("%s: LOOP_DELAY 0x%08x after writing %u, %u in force", what, read, value, delay));
    env.check(!(taken_seen && ignored), strf("%s: write of %u ignored after an earlier write was taken", what, value));
    env.check(!(!busy_before && ignored), strf("%s: write of %u ignored with every loop-owned channel idle", what, value));
    env.check(!(busy_after && taken), strf("%s: write of %u taken while a loop-owned channel was busy", what, value));
    if (busy_before && !busy_after) edge++;
    if (taken) {
      delay = value;
      taken_seen = true;
    }
    busy_before = busy_after;
    value = value + 1 == 4096 ? 128 : value + 1;
    if (writes > 4000) {
      env.check(false, strf("%s: no write taken in %u", what, writes));
      break;
    }
  }
  env.check(edge == 1, strf("%s: the channels went idle %u times", what, edge));
  env.note(strf("%s: %u writes, %u in force", what, writes, delay));
  return delay;
}

}  // namespace

TB_TEST(loop_delay_stop_edge, seed_loop_delay_stop_edge, true)
{
  Bench bench(env, gen_config(env));
  const uint32_t length = 64;
  chb::gen::Satellite a = memory_sat(env, length, 50.0);
  chb::gen::Satellite b = memory_sat(env, length, 50.0);
  a.doppler_hz = -1700.0;
  b.doppler_hz = 2300.0;
  bench.gen.add(a);
  bench.gen.add(b);
  loop_bring_up(bench, 1024);
  LoopSetup ls;
  ls.code_period_s = length / 1.023e6;
  ls.pll_hz = 40.0;
  const int loop_a = 27, loop_b = 58;
  config_loop_mem(bench, loop_a, a.chips, 0x700);
  config_loop_mem(bench, loop_b, b.chips, 0x780);
  setup_loop(bench, loop_a, ls);
  setup_loop(bench, loop_b, ls);
  const std::vector<int> chans = {loop_a, loop_b};
  uint32_t delay = 1024;

  auto start_both = [&](const char* what) {
    uint64_t at = bench.now() + 3000;
    bench.hold(at);
    expect_outcome(env, bench.command(start_code(bench, loop_a, 0, at, 1, length)), chb::kAccepted, what);
    expect_outcome(env, bench.command(start_code(bench, loop_b, 1, at + 37, 1, length)), chb::kAccepted, what);
    bench.release(at);
  };

  // Host stops: A first, then B, the last loop-owned channel
  start_both("first start");
  bench.run_to(bench.now() + run_samples(env, 0.5));
  uint64_t stop_a = bench.now() + 2500;
  expect_outcome(env, issue(bench, Bench::stop_at(loop_a, stop_a)), chb::kAccepted, "stop A");
  bench.run_to(stop_a + 600);
  env.sim().wait_until([&] { return ch_state(env, loop_a) == CHB_CH_STATE_IDLE; }, 200000, "channel A idle");
  env.wr(CHB_LOOP_DELAY, 700);
  env.check(env.rd(CHB_LOOP_DELAY) == (delay | CHB_LOOP_DELAY_IGNORED),
            strf("LOOP_DELAY 0x%08x after a write with A idle and B active", env.rd(CHB_LOOP_DELAY)));
  uint64_t stop_b = bench.now() + 2500;
  expect_outcome(env, issue(bench, Bench::stop_at(loop_b, stop_b)), chb::kAccepted, "stop B");
  bench.run_to(stop_b - 200);
  env.check(loop_channels_busy(env, chans), "B idle before its stop");
  delay = delay_writes_at_stop(env, chans, delay, 300 + uint32_t(env.rand(200)), 4000, "host stop");
  bench.finish();
  bench.note_loop_delay(delay);
  env.check(env.rd(CHB_LOOP_DELAY) == delay, strf("LOOP_DELAY 0x%08x after the host stops", env.rd(CHB_LOOP_DELAY)));

  // The next run tracks with the delay in force
  start_both("start after the host stops");
  bench.run_to(bench.now() + run_samples(env, 0.5));

  // A stream break stops both at once
  bench.sync();
  env.check(loop_channels_busy(env, chans), "loop-owned channels idle before the break");
  env.fe_stop();
  delay = delay_writes_at_stop(env, chans, delay, 900 + uint32_t(env.rand(200)), 2000, "break");
  env.sim().wait_until([&] { return !(env.rd(CHB_STATUS) & CHB_STATUS_FE_RUNNING); }, 20000, "front end stopped");
  bench.run_cycles(20000);
  bench.note_break();
  bench.note_loop_delay(delay);
  env.fe_start(0);
  start_both("start after the break");
  bench.run_to(bench.now() + run_samples(env, 0.5));
  bench.finish();

  // Records are compared with the model as they come, so only the lock and
  // the register state are left
  for (int ch : chans) {
    uint32_t status = env.rd(chb_loop_reg(ch, 0x8));
    env.check(status == bench.model.loop().status(ch),
              strf("channel %d: LOOP_STATUS 0x%08x, model 0x%08x", ch, status, bench.model.loop().status(ch)));
    unsigned freewheel = 0;
    for (const chb::LoopRecord& loop : bench.design_loops(ch)) freewheel += loop.freewheel;
    env.check(freewheel == 0 && bench.design_loops(ch).size() >= 20,
              strf("channel %d: %zu loop records, %u in freewheel", ch, bench.design_loops(ch).size(), freewheel));
  }
  report(env, bench);
}

// INTERRUPT CAUSES OF THE LOOP ENGINE AND THE TIME BASE TOGETHER
// A refused loop update, lost epochs and lost time-mark records in one hold
// of the memory port, and a lock loss, leave four cause bits set at once.
// Each must then clear alone by its own write of one, without touching the
// others, and o_irq must follow.
TB_TEST(loop_irq_causes, seed_loop_irq_causes, true)
{
  Bench bench(env, gen_config(env));
  const uint32_t length = 256;
  chb::gen::Satellite a = memory_sat(env, length, 50.0);
  chb::gen::Satellite b = memory_sat(env, length, 50.0);
  a.doppler_hz = 1900.0;
  b.doppler_hz = -800.0;
  bench.gen.add(a);
  bench.gen.add(b);
  loop_bring_up(bench, 1024);
  const ClockConfig& clocks = env.sim().clocks();
  env.wr(CHB_TIME_SUB_STEP, uint32_t(std::llround(std::ldexp(double(clocks.core_ps) / double(clocks.smp_ps), 32))));
  LoopSetup ls;
  ls.code_period_s = length / 1.023e6;
  ls.pll_hz = 40.0;
  const int loop_a = 5, loop_b = 40;
  config_loop_mem(bench, loop_a, a.chips, 0x900);
  config_loop_mem(bench, loop_b, b.chips, 0x980);
  setup_loop(bench, loop_a, ls);
  setup_loop(bench, loop_b, ls);

  uint64_t start = bench.now() + 3000;
  chb::EpochConfig epochs;
  epochs.first = start + 3000;
  epochs.per_int = 1000;
  epochs.num = 0;
  epochs.den = 1;
  bench.set_epochs(epochs, true);
  bench.hold(start);
  expect_outcome(env, bench.command(start_code(bench, loop_a, 0, start, 1, length)), chb::kAccepted, "start A");
  expect_outcome(env, bench.command(start_code(bench, loop_b, 1, start + 50, 1, length)), chb::kAccepted, "start B");
  bench.release(start);
  bench.run_to(start + run_samples(env, 0.75));
  env.wr(CHB_IRQ_STATUS, CHB_IRQ_ALL);

  // Refused loop update: B stops half a loop delay after its next dump
  uint64_t x = bench.now() + 2000;
  while (!bench.track(loop_b).epoch_at(x)) x++;
  uint64_t stop = x + bench.loop_delay() / 2;
  expect_outcome(env, issue(bench, Bench::stop_at(loop_b, stop)), chb::kAccepted, "stop B");
  bench.run_to(stop + 64);
  env.sim().wait_until([&] { return ch_state(env, loop_b) == CHB_CH_STATE_IDLE; }, 200000, "channel B idle");
  bench.run_cycles(5000);
  auto& loops_b = bench.design_loops(loop_b);
  env.check(!loops_b.empty() && loops_b.back().dump_sample == x && loops_b.back().refused,
            strf("B: last loop record for the dump at %llu, refused %d, expected the dump at %llu refused",
                 (unsigned long long)(loops_b.empty() ? 0 : loops_b.back().dump_sample),
                 int(!loops_b.empty() && loops_b.back().refused), (unsigned long long)x));

  // Lost epochs and lost time-mark records while the memory port is held
  const unsigned marks = chb::kTimeMarkRecordsWaiting + 6;
  env.mem().set_hold(true);
  for (unsigned k = 0; k < marks; k++) {
    uint64_t at = env.sim().now_ps() + 10000 + env.rand(200000);
    env.sim().at(at, [&env] { env.top().i_time_mark = 1; });
    env.sim().at(at + 6 * clocks.core_ps, [&env] { env.top().i_time_mark = 0; });
    env.sim().wait_until([&] { return env.sim().now_ps() > at + 40 * clocks.core_ps; }, 0, "time mark");
    env.rd(CHB_TMARK_IDX_LO);
  }
  bench.run_cycles(60000);
  env.mem().set_hold(false);
  bench.run_to(bench.now() + 20000);
  env.check(env.rd(CHB_TMARK_LOST) > 0, "TMARK_LOST still zero");
  env.check((env.rd(CHB_TIME_STATUS) & CHB_TIME_STATUS_MEAS_OVERRUNS_MASK) > 0, "TIME_STATUS.meas_overruns still zero");
  env.wr(CHB_TIME_CTRL, env.rd(CHB_TIME_CTRL) & ~CHB_TIME_CTRL_EPOCH_EN);

  // Lock loss of A: the code-lock threshold is raised between two of its dumps
  auto& loops_a = bench.design_loops(loop_a);
  env.check(!loops_a.empty() && loops_a.back().code_lock, "A: no code lock before the threshold change");
  uint64_t last = loops_a.empty() ? start : loops_a.back().dump_sample;
  for (int tries = 0; tries < 4 && !loops_a.empty() && bench.now() > last + 8000; tries++) {
    bench.run_to(last + 16384 + 3000);
    last = loops_a.back().dump_sample;
  }
  bench.run_to(last + 4000);
  env.check(bench.design_loops(loop_a).back().dump_sample == last, "harness: a dump closed during the threshold change");
  // Four failing dumps take the code lock count of 4 to zero
  bench.loop_write_at(last + 1, CHB_LOOP_CN0_CFG, (5u << 16) | (60u << 8));
  bench.run_to(last + run_samples(env, 1.25));

  // Four causes at once, with cmd_refused and time_mark beside them
  const uint32_t causes[4] = {CHB_IRQ_EPOCH_LOST, CHB_IRQ_LOCK_LOST, CHB_IRQ_TMARK_LOST, CHB_IRQ_LOOP_REFUSED};
  const uint32_t all = CHB_IRQ_EPOCH_LOST | CHB_IRQ_LOCK_LOST | CHB_IRQ_TMARK_LOST | CHB_IRQ_LOOP_REFUSED;
  uint32_t irq = env.rd(CHB_IRQ_STATUS);
  env.check((irq & all) == all, strf("IRQ_STATUS 0x%08x lacks one of 0x%08x", irq, all));
  env.check((irq & (CHB_IRQ_CMD_REFUSED | CHB_IRQ_TIME_MARK)) == (CHB_IRQ_CMD_REFUSED | CHB_IRQ_TIME_MARK),
            strf("IRQ_STATUS 0x%08x without cmd_refused and time_mark", irq));

  // The channel flags clear alone and leave IRQ_STATUS as it is
  uint32_t status_a = env.rd(chb_loop_reg(loop_a, 0x8));
  uint32_t status_b = env.rd(chb_loop_reg(loop_b, 0x8));
  env.check((status_a & (CHB_LOOP_STATUS_LOCK_LOST | CHB_LOOP_STATUS_REFUSED | CHB_LOOP_STATUS_FREEWHEEL)) ==
                (CHB_LOOP_STATUS_LOCK_LOST | CHB_LOOP_STATUS_FREEWHEEL),
            strf("A: LOOP_STATUS 0x%08x after the lock loss", status_a));
  env.check((status_b & (CHB_LOOP_STATUS_LOCK_LOST | CHB_LOOP_STATUS_REFUSED)) == CHB_LOOP_STATUS_REFUSED,
            strf("B: LOOP_STATUS 0x%08x after the refused update", status_b));
  env.check(env.rd(CHB_LOOP_LOST_LO) == (1u << loop_a) && env.rd(CHB_LOOP_LOST_HI) == 0,
            strf("LOOP_LOST 0x%08x 0x%08x", env.rd(CHB_LOOP_LOST_LO), env.rd(CHB_LOOP_LOST_HI)));
  bench.loop_write_at(bench.now(), chb_loop_reg(loop_a, 0x8), CHB_LOOP_STATUS_REFUSED);
  bench.loop_write_at(bench.now(), chb_loop_reg(loop_b, 0x8), CHB_LOOP_STATUS_LOCK_LOST);
  env.check(env.rd(chb_loop_reg(loop_a, 0x8)) & CHB_LOOP_STATUS_LOCK_LOST, "A: lock_lost cleared by writing refused");
  env.check(env.rd(chb_loop_reg(loop_b, 0x8)) & CHB_LOOP_STATUS_REFUSED, "B: refused cleared by writing lock_lost");
  bench.loop_write_at(bench.now(), chb_loop_reg(loop_a, 0x8), CHB_LOOP_STATUS_LOCK_LOST);
  bench.loop_write_at(bench.now(), chb_loop_reg(loop_b, 0x8), CHB_LOOP_STATUS_REFUSED);
  env.check(!(env.rd(chb_loop_reg(loop_a, 0x8)) & CHB_LOOP_STATUS_LOCK_LOST) && env.rd(CHB_LOOP_LOST_LO) == 0,
            "A: lock_lost not cleared by writing 1");
  env.check(!(env.rd(chb_loop_reg(loop_b, 0x8)) & CHB_LOOP_STATUS_REFUSED), "B: refused not cleared by writing 1");
  env.check((env.rd(CHB_IRQ_STATUS) & all) == all, strf("IRQ_STATUS 0x%08x after clearing LOOP_STATUS", env.rd(CHB_IRQ_STATUS)));

  // Each cause alone, in a random order
  uint32_t left = all;
  std::vector<uint32_t> order(causes, causes + 4);
  for (size_t k = order.size(); k > 1; k--) std::swap(order[k - 1], order[env.rand(k)]);
  for (uint32_t cause : order) {
    env.wr(CHB_IRQ_ENABLE, cause);
    env.sim().cycles(3);
    env.check(env.top().o_irq, strf("o_irq low with IRQ_ENABLE 0x%08x", cause));
    env.wr(CHB_IRQ_STATUS, 0);
    env.check((env.rd(CHB_IRQ_STATUS) & left) == left, "writing 0 to IRQ_STATUS cleared a cause");
    env.wr(CHB_IRQ_STATUS, cause);
    left &= ~cause;
    irq = env.rd(CHB_IRQ_STATUS);
    env.check((irq & all) == left, strf("IRQ_STATUS 0x%08x after clearing 0x%08x, expected causes 0x%08x", irq, cause, left));
    env.sim().cycles(3);
    env.check(!env.top().o_irq, strf("o_irq high after clearing 0x%08x, its only enabled bit", cause));
    if (left) {
      env.wr(CHB_IRQ_ENABLE, cause | left);
      env.sim().cycles(3);
      env.check(env.top().o_irq, strf("o_irq low with causes 0x%08x left and enabled", left));
    }
  }
  env.wr(CHB_IRQ_ENABLE, 0);
  env.check(!(env.rd(CHB_IRQ_STATUS) & all), strf("IRQ_STATUS 0x%08x after clearing the four", env.rd(CHB_IRQ_STATUS)));

  env.wr(CHB_TIME_CTRL, 0);
  bench.finish();
  for (int ch : {loop_a, loop_b}) {
    uint32_t status = env.rd(chb_loop_reg(ch, 0x8));
    env.check(status == bench.model.loop().status(ch),
              strf("channel %d: LOOP_STATUS 0x%08x, model 0x%08x", ch, status, bench.model.loop().status(ch)));
  }
  report(env, bench);
}

// SECONDARY-CODE SEARCH AFTER A CORE RESET
// A channel with a history, a core reset with the search start as the first
// access, then searches of that channel and of one that never had a dump.
namespace {

constexpr uint64_t seed_loop_ss_after_reset = 0x100C'0013;

}  // namespace

TB_TEST(loop_ss_after_reset, seed_loop_ss_after_reset, true)
{
  chb::gen::GenConfig cfg = gen_config(env);
  Bench bench(env, cfg);
  const uint32_t length = 64;
  SyncChannel sc;
  sc.ch = 12;
  sc.sl = 25;
  sc.code = code_bits(kCs25);
  chb::gen::Satellite sat = memory_sat(env, length, 50.0);
  sat.chip_hz = cfg.fs / 5.0;
  sat.amplitude = 12.0;
  sat.doppler_hz = 400.0;
  sat.doppler_rate = 0.0;
  sat.secondary = sc.code;
  sat.data = {0};
  sat.bit_periods = 1;
  sat.data_offset = 0;
  bench.gen.add(sat);

  loop_bring_up(bench, 192);
  config_loop_mem(bench, sc.ch, sat.chips, 0x100);
  chb::ChannelConfig c = bench.model.channel_config(sc.ch);
  c.sec_base = 0x800;
  write_secondary(bench, sc, c.sec_base);
  bench.config_channel(sc.ch, c);
  LoopSetup ls;
  ls.code_period_s = 5.0 * length / cfg.fs;
  setup_loop(bench, sc.ch, ls);
  for (int n = 0; n < 8; n++) bench.loop_write(0x1000 + 0x20 * sc.ch + 4 * n, 0);

  uint64_t start = bench.now() + 3000;
  chb::Command cmd = start_code(bench, sc.ch, 0, start, 1, length);
  int64_t period = int64_t(std::floor(bench.gen.code_phase(0, double(start)) / length));
  cmd.sec_len = sc.sl;
  cmd.sec_index = uint32_t(period % int64_t(sc.sl));
  expect_outcome(env, bench.command(cmd), chb::kAccepted, "start");

  // The history before the reset
  uint32_t status = 0, info = 0;
  bench.run_to(start + 320 * 40 + env.rand(320));
  run_search(env, sc.ch, sc.sl, status, info);
  bench.finish();
  check_short_search(bench, sc.ch, sc.sl, status, info, "before the reset");
  check_loops(env, bench, sc.ch, 30);

  // Core reset with every channel stopped, and the start written in the
  // first cycle after it, inside the 64-cycle sweep
  env.top().i_core_rst_n = 0;
  env.axil().abandon();
  env.mem().reset();
  env.sim().cycles(8);
  env.top().i_core_rst_n = 1;
  env.sim().step();
  uint64_t released = env.sim().core_cycle();
  env.axil().begin_write(CHB_LOOP_SS_CTRL,
                         uint32_t(sc.ch) | ((sc.sl - 1) << CHB_LOOP_SS_CTRL_LEN_SHIFT) | CHB_LOOP_SS_CTRL_START, true);
  env.axil().wait_done("search start after the core reset");
  env.check(env.axil().accept_cycle() < released + 64,
            strf("start accepted %llu cycles after the reset", (unsigned long long)(env.axil().accept_cycle() - released)));
  bench.note_core_reset();
  uint32_t busy = env.rd(CHB_LOOP_SS_STATUS);
  env.check((busy & (CHB_LOOP_SS_STATUS_BUSY | CHB_LOOP_SS_STATUS_DONE)) == CHB_LOOP_SS_STATUS_BUSY,
            strf("LOOP_SS_STATUS 0x%08x right after the start in the sweep", busy));

  // The model, rebuilt at the reset, has no sign of any channel. An empty
  // history gives k = 0 and M = 0, with a tie when the code has two chips or
  // more.
  auto expect_empty = [&](int ch, uint32_t sl, const char* what) {
    chb::SecondarySearch want = bench.model.loop_search(ch, sl - 1);
    uint32_t rule = CHB_LOOP_SS_STATUS_DONE | (sl > 1 ? CHB_LOOP_SS_STATUS_TIE : 0);
    env.check(status == want.status() && info == want.info() && status == rule && info == 0,
              strf("%s: channel %d, SL %u: LOOP_SS_STATUS 0x%08x INFO 0x%08x, model 0x%08x 0x%08x", what, ch, sl,
                   status, info, want.status(), want.info()));
  };
  env.sim().wait_until([&] { return (env.rd(CHB_LOOP_SS_STATUS) & CHB_LOOP_SS_STATUS_DONE) != 0; }, 40000,
                       "LOOP_SS_STATUS.done");
  status = env.rd(CHB_LOOP_SS_STATUS);
  info = env.rd(CHB_LOOP_SS_INFO);
  expect_empty(sc.ch, sc.sl, "started in the sweep");

  for (uint32_t sl : {1024u, 1u}) {
    run_search(env, sc.ch, sl, status, info);
    expect_empty(sc.ch, sl, "after the sweep");
  }
  run_search(env, 50, 20, status, info);
  expect_empty(50, 20, "never a dump");
  report(env, bench);
}
