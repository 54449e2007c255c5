#include <algorithm>
#include <cmath>

#include "tb_acq.h"

using namespace tb;

namespace {

constexpr uint64_t seed_wide_track = 0x71DE'0001;
constexpr uint64_t seed_wide_epoch = 0x71DE'0002;
constexpr uint64_t seed_wide_index_wrap = 0x71DE'0003;
constexpr uint64_t seed_wide_short_cycle = 0x71DE'0004;
constexpr uint64_t seed_wide_acq = 0x71DE'0005;
constexpr uint64_t seed_wide_starts_ahead = 0x71DE'0006;
constexpr uint64_t seed_wide_loop = 0x71DE'0007;
constexpr uint64_t seed_wide_itf = 0x71DE'0008;
constexpr uint64_t seed_wide_smp_reset = 0x71DE'0009;
constexpr uint64_t seed_wide_rate_refused = 0x71DE'000A;
constexpr uint64_t seed_wide_mixed_load = 0x71DE'000B;
constexpr uint64_t seed_wide_overload = 0x71DE'000C;
constexpr uint64_t seed_wide_absent = 0x71DE'000D;

constexpr uint32_t WIDE = chb::kStreamWide;
constexpr uint32_t L5_LENGTH = chb::kL5Length;
constexpr uint32_t QUARTER_CHIP = 1u << 30;  // the highest code rate, 0.25 chip per sample
constexpr uint64_t WIDE_RING_WORDS = chb::kWideRingWords;

// WIDE SAMPLES AND THE WIDE RING

uint64_t odd(uint64_t w) { return w | 1; }
uint64_t wide_now(Bench& bench) { return 2 * bench.now(); }
double wide_rate(Env& env) { return 2e12 / double(env.options().clocks.smp_ps); }
chb::gen::SigGen& wide_sky(Bench& bench) { return bench.wide; }

// Oldest wide sample a start may name, and before the ring has filled the run's first one
uint64_t wide_start_old(Env& env)
{
  uint64_t inside = WIDE_RING_WORDS - uint64_t(chb::kWideStartOldWords);
  uint64_t words = env.ring2_wr_word();
  return words > inside ? 16 * (words - inside) : 0;
}

// SKY OF THE SECOND BAND

// Code phase at wide sample 0 that puts the satellite at chip of a period whose number is a
// multiple of 20 at wide sample w, so that a start there sees a code epoch soon
void place_chip(Env& env, chb::gen::Satellite& sat, uint64_t w, double chip)
{
  double per_sample = sat.chip_hz * (1.0 + sat.doppler_hz / sat.carrier_hz) / (2e12 / double(env.options().clocks.smp_ps));
  double length = double(sat.chips.empty() ? 1023 : sat.chips.size());
  sat.code_phase = length * 20.0 * double(2 + env.rand(3)) + chip - per_sample * double(w);
}

// The same for a C/A satellite of the main sky at main sample n
void place_main_chip(Env& env, chb::gen::Satellite& sat, uint64_t n, double chip)
{
  double per_sample = sat.chip_hz * (1.0 + sat.doppler_hz / sat.carrier_hz) / (1e12 / double(env.options().clocks.smp_ps));
  sat.doppler_rate = 0.0;
  sat.code_phase = 1023.0 * 20.0 + chip - per_sample * double(n);
}

// A C/A code at the L5 chipping rate: a 0.1 ms period for short searches and quick dumps
chb::gen::Satellite fast_ca_sat(Env& env, int prn, double cn0, double doppler)
{
  chb::gen::Satellite sat = satellite(env, prn, cn0);
  sat.chip_hz = chb::gen::kL5ChipHz;
  sat.carrier_hz = chb::gen::kL5Hz;
  sat.doppler_hz = doppler;
  sat.doppler_rate = 0.0;
  return sat;
}

void load_bits(Bench& bench, uint32_t base, const std::vector<uint8_t>& bits)
{
  for (uint32_t w = 0; w * 32 < bits.size(); w++) {
    uint32_t word = 0;
    for (uint32_t b = 0; b < 32 && w * 32 + b < bits.size(); b++) word |= uint32_t(bits[w * 32 + b] & 1) << b;
    bench.write_code_ram((base + w) % chb::kCodeRamWords, word);
  }
}

void config_l5(Bench& bench, int ch, int prn, bool pilot, int sec_base = -1, bool loop = false)
{
  chb::ChannelConfig cfg;
  cfg.set_gps_l5(prn, pilot);
  if (sec_base >= 0) {
    load_bits(bench, uint32_t(sec_base), chb::gen::SigGen::nh_code(pilot));
    cfg.sec_en = true;
    cfg.sec_base = uint32_t(sec_base);
  }
  cfg.owner = loop ? 1 : 0;
  bench.config_channel(ch, cfg);
}

void config_memory(Bench& bench, int ch, const std::vector<uint8_t>& chips, uint32_t base)
{
  load_bits(bench, base, chips);
  chb::ChannelConfig cfg;
  cfg.mode = 1;
  cfg.mem_base = base;
  bench.config_channel(ch, cfg);
}

// First odd wide sample from a given one at which the satellite is within two samples' advance past chip
uint64_t at_chip(Bench& bench, size_t sat, uint64_t from, double chip, uint32_t length, uint64_t limit)
{
  const chb::gen::SigGen& sky = wide_sky(bench);
  for (uint64_t w = odd(from); w < from + limit; w += 2) {
    double past = std::fmod(sky.code_phase(sat, double(w)), double(length)) - chip;
    if (past < 0) past += length;
    if (past < 0.16) return w;
  }
  throw Fatal(strf("harness: satellite %zu passes no chip %.2f from wide sample %llu", sat, chip,
                   (unsigned long long)from));
}

// COMMANDS

// A wide start on the satellite's phases, with the secondary index of its code period
chb::Command wide_start(Bench& bench, int ch, size_t sat, uint64_t w, uint32_t int_len, uint32_t length = L5_LENGTH,
                        uint32_t sec_len = 1)
{
  const chb::gen::SigGen& sky = wide_sky(bench);
  chb::Command cmd;
  cmd.op = chb::kOpStart;
  cmd.channel = ch;
  cmd.idx = w;
  cmd.stream = WIDE;
  cmd.carr_phase = sky.carr_phase_word(sat, double(w));
  cmd.carr_rate = sky.carr_rate_word(sat, double(w));
  cmd.code_rate = sky.code_rate_word(sat, double(w));
  cmd.code_len = length;
  cmd.code_phase = sky.code_phase_word(sat, double(w), length);
  int64_t period = int64_t(std::floor(sky.code_phase(sat, double(w)) / length));
  cmd.sec_len = sec_len;
  cmd.sec_index = uint32_t(((period % sec_len) + sec_len) % sec_len);
  cmd.int_len = int_len;
  return cmd;
}

// A 1,023-chip code at a quarter chip per sample closes a dump every 4,092 wide samples
constexpr uint64_t QUICK_PERIOD = 4092;

chb::Command quick_start(Bench& bench, int ch, uint64_t w)
{
  chb::Command cmd = wide_start(bench, ch, 0, w, 1, 1023);
  cmd.code_rate = QUARTER_CHIP;
  cmd.code_phase = uint64_t(bench.env.rand(1023)) << 32 | bench.env.rand(1ull << 32);
  return cmd;
}

// Rates near the satellite's, so that the correlators still see it
chb::Command wide_update(Bench& bench, int ch, size_t sat, uint64_t w)
{
  const chb::gen::SigGen& sky = wide_sky(bench);
  chb::Command cmd;
  cmd.op = chb::kOpUpdate;
  cmd.channel = ch;
  cmd.idx = w;
  cmd.carr_rate = sky.carr_rate_word(sat, double(w)) + int32_t(bench.env.rand(2001)) - 1000;
  cmd.code_rate = sky.code_rate_word(sat, double(w)) + uint32_t(bench.env.rand(64));
  return cmd;
}

bool refused_bit(Env& env, int ch, uint32_t code) { return env.rd(chb_ch_reg(ch, CHB_CH_STATUS)) & chb_ch_status_refused(code); }

uint64_t last_dump_sample(Bench& bench, int ch)
{
  auto& dumps = bench.design_dumps(ch);
  return dumps.empty() ? bench.track(ch).start_sample() - 1 : bench.record_sample(dumps.back());
}

// SEARCHES

int32_t wide_dopp_word(Env& env, double hz, uint32_t dec_step)
{
  return int32_t(std::llround(hz / (wide_rate(env) * double(dec_step) / 4294967296.0) * 4294967296.0));
}

// The peak against the wide sky: 4k + p within three decimated samples, the Doppler bin within one
void expect_wide_found(Bench& bench, const chb::AcqRequest& q, const AcqOutcome& out, size_t sat, uint32_t length,
                       double doppler, const char* what)
{
  Env& env = bench.env;
  const chb::gen::SigGen& sky = wide_sky(bench);
  double frac = std::fmod(sky.code_phase(sat, double(q.c0)), double(length)) / double(length);
  uint32_t cells = 4 * q.bins();
  uint32_t want = uint32_t(std::llround(std::fmod(cells * (1.0 - frac), double(cells)))) % cells;
  uint32_t seen = 4 * out.result.pk_bin + out.result.pk_phase;
  uint32_t d = (seen + cells - want) % cells;
  d = std::min(d, cells - d);
  double bin_hz = wide_rate(env) * double(q.dec_step) / 4294967296.0 * double(q.dopp_step) / 4294967296.0;
  double start_hz = wide_rate(env) * double(q.dec_step) / 4294967296.0 * double(q.dopp_start) / 4294967296.0;
  long dopp = q.dopp_step ? std::lround((doppler - start_hz) / bin_hz) : 0;
  env.check(out.result.detected, strf("%s: not detected (peak %llu, mean %llu)", what,
                                      (unsigned long long)out.result.peak, (unsigned long long)out.result.mean));
  env.check(d <= 3 && std::labs(long(out.result.pk_dopp) - dopp) <= 1,
            strf("%s: peak at offset %u Doppler bin %u, the sky has offset %u Doppler bin %ld", what, seen,
                 out.result.pk_dopp, want, dopp));
}


void report(Env& env, Bench& bench)
{
  env.note(strf("%llu dumps, %llu epoch records and %llu loop records checked", (unsigned long long)bench.dumps_checked(),
                (unsigned long long)bench.epochs_checked(), (unsigned long long)bench.loops_checked()));
}

}  // namespace

// TRACKING BESIDE THE MAIN STREAMS

TB_TEST(wide_track, seed_wide_track, true)
{
  Bench bench(env, gen_config(env));
  for (int prn : {7, 19}) {
    chb::gen::Satellite sat = satellite(env, prn, 47.0);
    place_main_chip(env, sat, 4000, 900.0);
    bench.gen.add(sat);
  }
  // Each start a little before a code epoch, so that the first dump comes early
  const uint64_t planned = 2 * 2000 + 4000;
  chb::gen::Satellite skies[3] = {l5_sat(env, 1, false, 50.0, 1800.0), l5_sat(env, 2, true, 50.0, -2600.0),
                                  l5_memory_sat(env, 50.0, 700.0)};
  for (auto& sat : skies) {
    place_chip(env, sat, planned, 9000.0 + double(env.rand(800)));
    bench.add_wide(sat);
  }
  const chb::gen::Satellite& memory = skies[2];
  bench.bring_up();
  bench.run_to(2000);

  // I5 with NH10, Q5 with NH20 and the memory code, beside a C/A channel on each antenna
  const int wide[3] = {3, 17, 40};
  const uint32_t sec_lens[3] = {10, 20, 1};
  config_l5(bench, wide[0], 1, false, 8000);
  config_l5(bench, wide[1], 2, true, 8001);
  config_memory(bench, wide[2], memory.chips, 6000);
  const int main_channels[2] = {5, 50};
  bench.config_ca(main_channels[0], 7);
  bench.config_ca(main_channels[1], 19);

  uint64_t now = bench.now();
  bench.hold(now);
  for (int k = 0; k < 3; k++) {
    uint64_t at = odd(2 * now + 4000 + env.rand(400));
    chb::Command cmd = wide_start(bench, wide[k], size_t(k), at, 1, L5_LENGTH, sec_lens[k]);
    expect_outcome(env, issue(bench, cmd), chb::kAccepted, "wide start");
  }
  for (int k = 0; k < 2; k++)
    expect_outcome(env, start_channel(bench, main_channels[k], size_t(k), now + 2000 + env.rand(500), 1, k % NUM_STREAMS),
                   chb::kAccepted, "main start");
  bench.set_epochs(epochs_1ms(env, now + 20000 + env.rand(1000)), true);
  bench.release(now);

  // Rate updates walk the lanes of a wide block, beside updates of the main channels
  uint64_t end = now + run_samples(env, 0.6);
  unsigned updates = 0, lane = 0;
  uint32_t lanes = 0;
  while (bench.now() < end) {
    bench.run_cycles(4000 + env.rand(4000));
    unsigned k = unsigned(env.rand(5));
    if (k < 3) {
      uint64_t at = ((wide_now(bench) + 800 + env.rand(4000)) & ~15ull) | (lane % 16);
      if (issue(bench, wide_update(bench, wide[k], k, at)) == chb::kAccepted) {
        updates++;
        lanes |= 1u << (at & 15);
        lane++;
      }
    } else {
      issue(bench, jittered_update(bench, main_channels[k - 3], k - 3, bench.now() + 400 + env.rand(2000)));
    }
  }

  // Stop two wide channels on odd samples and start them again on odd samples
  uint64_t stop = odd(wide_now(bench) + 6000);
  for (int k : {0, 2}) {
    uint32_t discarded = 0;
    expect_outcome(env, issue(bench, Bench::stop_at(wide[k], stop + 2 * k), &discarded), chb::kAccepted, "stop");
  }
  bench.run_to((stop + 6000) / 2);
  uint64_t again = wide_now(bench) + 5000;
  bench.hold(again / 2);
  for (int k : {0, 2}) {
    chb::Command cmd = wide_start(bench, wide[k], size_t(k), odd(again + 8 * k), 1, L5_LENGTH, sec_lens[k]);
    expect_outcome(env, issue(bench, cmd), chb::kAccepted, "second start");
  }
  bench.release(again / 2);
  bench.run_to(bench.now() + run_samples(env, 0.2));
  bench.finish();

  env.check(lanes == 0xFFFF, strf("%u wide updates accepted, lanes hit 0x%04x", updates, lanes));
  for (int ch : wide) env.check(bench.dumps_seen(ch) >= 1, strf("wide channel %d: no dump", ch));
  for (int ch : main_channels) env.check(bench.dumps_seen(ch) >= 1, strf("main channel %d: no dump", ch));
  env.note(strf("%u wide updates accepted", updates));
  report(env, bench);
}

// EPOCHS OF THREE STREAMS

namespace {

// Epoch k of a plain period falls at first + k * period
constexpr uint64_t EPOCH_PERIOD = 12000;

void wide_epoch_body(Env& env, bool real_if)
{
  chb::gen::GenConfig cfg = gen_config(env);
  if (real_if) {
    cfg.real_if = true;
    cfg.if_hz = cfg.fs / 2;
  }
  Bench bench(env, cfg);
  if (real_if) bench.set_real_if(true, 1u << 30);
  bench.gen.add(satellite(env, 12, 47.0));
  bench.gen.add(satellite(env, 24, 46.0));
  chb::gen::Satellite i5_sat = l5_sat(env, 3, false, 49.0, -1100.0), q5_sat = l5_sat(env, 4, true, 49.0, 2300.0);
  place_chip(env, i5_sat, 2 * 16 * 400 + 6000, 9500.0);
  place_chip(env, q5_sat, 2 * 16 * 400 + 6000, 9700.0);
  bench.add_wide(i5_sat);
  bench.add_wide(q5_sat);
  bench.bring_up();
  bench.run_to(16 * 400);

  const int l1_a = 8, l1_b = 9;
  const int i5 = 20, q5 = 21, on_epoch = 22, updated = 23, odd_update = 24, stopped = 25, late_start = 26,
            early_start = 27;
  bench.config_ca(l1_a, 12);
  bench.config_ca(l1_b, 24);
  config_l5(bench, i5, 3, false);
  config_l5(bench, q5, 4, true);
  for (int ch = on_epoch; ch <= early_start; ch++) config_l5(bench, ch, 3, false);

  // Epochs every EPOCH_PERIOD samples; the third one is the instant every event below meets
  uint64_t now = bench.now();
  uint64_t first = now + 8000 + env.rand(16);
  uint64_t special = first + 2 * EPOCH_PERIOD;
  uint64_t latch = 2 * special;  // the wide sample it latches
  bench.hold(now);
  for (int k = 0; k < 2; k++)
    expect_outcome(env, start_channel(bench, k ? l1_b : l1_a, size_t(k), now + 3000 + env.rand(300), 1, k % NUM_STREAMS),
                   chb::kAccepted, "main start");
  expect_outcome(env, issue(bench, wide_start(bench, i5, 0, odd(2 * now + 6000 + env.rand(600)), 1, L5_LENGTH, 10)),
                 chb::kAccepted, "I5 start");
  expect_outcome(env, issue(bench, wide_start(bench, q5, 1, 2 * now + 6000 + 2 * env.rand(300), 1, L5_LENGTH, 20)),
                 chb::kAccepted, "Q5 start");

  // A quick code from code phase 0 closes a period at 2E
  chb::Command epoch_start = quick_start(bench, on_epoch, latch - QUICK_PERIOD * 3);
  epoch_start.code_phase = 0;
  expect_outcome(env, issue(bench, epoch_start), chb::kAccepted, "start with a code epoch at 2E");
  for (int ch : {updated, odd_update, stopped})
    expect_outcome(env, issue(bench, quick_start(bench, ch, 2 * now + 7000 + env.rand(64))), chb::kAccepted,
                   "quick start");
  expect_outcome(env, issue(bench, wide_update(bench, updated, 0, latch)), chb::kAccepted, "update at 2E");
  expect_outcome(env, issue(bench, wide_update(bench, odd_update, 0, latch + 1)), chb::kAccepted,
                 "update at 2E + 1");
  expect_outcome(env, issue(bench, quick_start(bench, late_start, latch + 1)), chb::kAccepted, "start at 2E + 1");
  expect_outcome(env, issue(bench, quick_start(bench, early_start, latch)), chb::kAccepted, "start at 2E");

  chb::EpochConfig epochs;
  epochs.first = first;
  epochs.per_int = EPOCH_PERIOD;
  epochs.num = 0;
  epochs.den = 1;
  bench.set_epochs(epochs, true);
  bench.release(now);

  // A stop is armed once the start's run has been chosen
  bench.run_to(now + 4000);
  expect_outcome(env, issue(bench, Bench::stop_at(stopped, latch + 1)), chb::kAccepted, "stop at 2E + 1");
  bench.run_to(first + 4 * EPOCH_PERIOD + 2000);
  bench.finish();

  // The model's epochs against the phase arithmetic of the commands: main channels at E, wide ones at 2E.
  // The design's records match the model's word for word.
  unsigned wide_entries = 0;
  for (const auto& item : bench.model.epochs()) {
    const chb::Epoch& epoch = item.second;
    if (epoch.sample < first) continue;
    for (int ch = 0; ch < chb::kChannels; ch++) {
      const chb::EpochEntry& entry = epoch.entry[ch];
      const PhaseTrack& track = bench.track(ch);
      bool wide = ch >= i5;
      uint64_t at = wide ? 2 * epoch.sample : epoch.sample;
      bool active = track.active_at(at);
      if (entry.valid != active) {
        env.check(false, strf("epoch at %llu, channel %d: entry valid %d, the commands make it %s at %llu",
                              (unsigned long long)epoch.sample, ch, entry.valid, active ? "active" : "inactive",
                              (unsigned long long)at));
        continue;
      }
      if (!entry.valid) continue;
      wide_entries += wide;
      env.check(entry.stream == (wide ? WIDE : uint32_t(ch == l1_b ? 1 % NUM_STREAMS : 0)) &&
                    entry.code_phase == track.code_phase(at) && entry.code_periods == track.periods(at) &&
                    entry.carr_phase == track.carrier(at),
                strf("epoch at %llu, channel %d: stream %u, phases differ from the commands at %llu",
                     (unsigned long long)epoch.sample, ch, entry.stream, (unsigned long long)at));
    }
  }

  // The events at 2E
  chb::Epoch at_special;
  bool found = false;
  for (const auto& item : bench.model.epochs())
    if (item.second.sample == special) {
      at_special = item.second;
      found = true;
    }
  env.check(found, "the model has no epoch at the chosen instant");
  env.check(bench.track(on_epoch).epoch_at(latch), "harness: no code epoch at 2E");
  env.check(at_special.entry[on_epoch].valid && at_special.entry[stopped].valid && at_special.entry[early_start].valid &&
                !at_special.entry[late_start].valid,
            strf("epoch at 2E: valid entries %d (code epoch), %d (stop at 2E + 1), %d (start at 2E), %d (start at 2E + 1)",
                 at_special.entry[on_epoch].valid, at_special.entry[stopped].valid, at_special.entry[early_start].valid,
                 at_special.entry[late_start].valid));
  env.check(bench.epochs_checked() >= 4, strf("%llu epoch records checked", (unsigned long long)bench.epochs_checked()));
  env.check(wide_entries >= 8, strf("%u wide entries", wide_entries));
  report(env, bench);
}

}  // namespace

TB_TEST(wide_epoch, seed_wide_epoch, true) { wide_epoch_body(env, false); }

TB_TEST(wide_epoch_real_if, seed_wide_epoch, true) { wide_epoch_body(env, true); }

// THROUGH THE WRAP OF BOTH INDICES

// With +chb_index_start near 2^48 both indices wrap on one instant, and near 2^47 the wide
// index wraps alone.
TB_TEST(wide_index_wrap, seed_wide_index_wrap, true)
{
  Bench bench(env, gen_config(env));
  uint64_t origin = (2 * env.first_index()) & chb::kIndexMask;
  uint64_t wrap = (chb::kIndexMask + 1 - origin) & chb::kIndexMask;  // wide sample
  if (env.first_index() == 0 || wrap < 50000 || wrap > 100000 || wrap % 32 != 0)
    throw Fatal(strf("+chb_index_start=%llu puts the wide wrap at wide sample %llu, the test needs it from 50000 to "
                     "100000", (unsigned long long)env.first_index(), (unsigned long long)wrap));
  bool main_wraps = env.index_of(wrap / 2) == 0;
  env.note(strf("index starts at %llu, the wide index wraps at wide sample %llu, the main index %s",
                (unsigned long long)env.first_index(), (unsigned long long)wrap, main_wraps ? "with it" : "not"));

  // An I5 satellite whose code epoch falls 3,000 samples after the wrap, and a fast C/A code for the search
  chb::gen::Satellite i5 = l5_sat(env, 1, false, 50.0, 900.0);
  i5.doppler_rate = 0.0;
  double chips_per_sample = i5.chip_hz * (1.0 + i5.doppler_hz / i5.carrier_hz) / wide_rate(env);
  i5.code_phase = L5_LENGTH * 20.0 - std::fmod(chips_per_sample * double(wrap + 3000), double(L5_LENGTH));
  bench.add_wide(i5);
  // The search has one 0.1 ms period, so the C/A signal is at 64 dB-Hz. At 58 dB-Hz its peak is as
  // little as 3.2 times the mean on some seeds, under the threshold of 3.25.
  bench.add_wide(fast_ca_sat(env, 14, 64.0, 1500.0));
  // The main channel starts near sample 2,550, and its first dump needs a code epoch within the run
  chb::gen::Satellite ca = satellite(env, 4, 47.0);
  place_main_chip(env, ca, 2600, 1000.0);
  bench.gen.add(ca);
  bench.bring_up();
  program_sub_step(env);

  const int steady = 5, stopped = 22, short_lived = 33, later = 47, probe = 60, handed = 9, main_ch = 12;
  for (int ch : {steady, stopped, short_lived, later, probe}) config_l5(bench, ch, 1, false);
  chb::ChannelConfig fast;
  fast.set_gps_ca(14);
  bench.config_channel(handed, fast);
  bench.config_ca(main_ch, 4);

  // Starts before the wrap, and epochs with one at the wrap
  uint64_t now = bench.now();
  bench.hold(now);
  expect_outcome(env, issue(bench, wide_start(bench, steady, 0, odd(2 * now + 5000), 1, L5_LENGTH, 10)),
                 chb::kAccepted, "start before the wrap");
  expect_outcome(env, issue(bench, wide_start(bench, stopped, 0, 2 * now + 5000 + 16 * 37 + 6, 1, L5_LENGTH, 10)),
                 chb::kAccepted, "second start before the wrap");
  expect_outcome(env, issue(bench, wide_start(bench, short_lived, 0, 2 * now + 7001, 1, L5_LENGTH, 10)),
                 chb::kAccepted, "third start before the wrap");
  expect_outcome(env, start_channel(bench, main_ch, 0, now + 2500, 1), chb::kAccepted, "main start");
  chb::EpochConfig epochs;
  epochs.first = wrap / 2 - 16000;
  epochs.per_int = 16000;
  epochs.num = 1;
  epochs.den = 2;
  bench.set_epochs(epochs, true);
  bench.release(now);

  // A search whose capture straddles the wrap and whose handoff comes after it
  AcqDriver acq(bench);
  chb::AcqRequest q = acq.l5(1, false, wrap - 6000, 1);
  q.code = chb::AcqCode();
  q.code.set_gps_ca(14);
  q.code.size = 0;
  q.dec_step = uint32_t(std::llround(4.0 * 1024 * chb::gen::kL5ChipHz / 1023.0 / wide_rate(env) * 4294967296.0));
  q.dopp_start = wide_dopp_word(env, 1500.0, q.dec_step);
  q.dopp_step = wide_dopp_word(env, 5000.0, q.dec_step);
  q.hand_en = true;
  q.hand_chan = handed;
  q.hand_int = 1;
  q.hand_lead = 150;
  uint32_t refusal = acq.start(q, "wide capture across the wrap");
  env.check(refusal == chb::kAcqAccepted, strf("wide capture across the wrap: refusal %u (%s)", refusal,
                                               chb::acq_refusal_name(refusal)));

  // Updates on the last sample before the wrap (lane 15), on it and after it, out of order across it
  bench.run_to(wrap / 2 - 2500);
  bench.hold(wrap / 2 - 1);
  expect_outcome(env, issue(bench, wide_update(bench, steady, 0, wrap - 1)), chb::kAccepted,
                 "update on the last wide sample before the wrap");
  expect_outcome(env, issue(bench, wide_update(bench, steady, 0, wrap + 1)), chb::kAccepted,
                 "update on the wide sample after the wrap");
  expect_outcome(env, issue(bench, wide_update(bench, stopped, 0, wrap)), chb::kAccepted, "update on the wrap");
  expect_outcome(env, issue(bench, wide_update(bench, stopped, 0, wrap - 5)), chb::kOrder,
                 "update before a queued one across the wrap");
  expect_outcome(env, issue(bench, wide_update(bench, stopped, 0, wrap + 15)), chb::kAccepted,
                 "update on lane 15 after the wrap");
  uint32_t discarded = 0;
  expect_outcome(env, issue(bench, Bench::stop_at(stopped, wrap + 3001), &discarded), chb::kAccepted,
                 "stop after the wrap");
  env.check(discarded == 0, strf("stop after the wrap discarded %u updates before it", discarded));
  expect_outcome(env, issue(bench, wide_update(bench, short_lived, 0, wrap + 5)), chb::kAccepted,
                 "update after the wrap");
  expect_outcome(env, issue(bench, Bench::stop_at(short_lived, wrap - 11), &discarded), chb::kAccepted,
                 "stop before the wrap");
  env.check(discarded == 1, strf("stop before the wrap discarded %u updates, expected the one after it", discarded));
  expect_outcome(env, issue(bench, wide_start(bench, later, 0, odd(wrap + 1000), 1, L5_LENGTH, 10)),
                 chb::kAccepted, "start after the wrap armed before it");
  bench.release(wrap / 2 - 1);

  // Late updates on both sides once the channel has run past them
  bench.run_to(wrap / 2 + 5000);
  expect_outcome(env, issue(bench, wide_update(bench, steady, 0, wrap - 1)), chb::kLate,
                 "late update on the last wide sample before the wrap");
  expect_outcome(env, issue(bench, wide_update(bench, steady, 0, wrap + 1)), chb::kLate,
                 "late update on the wide sample after the wrap");

  // start_epoch against the epoch at the wrap, which latched wide sample 0
  uint64_t done = env.rd48(CHB_TIME_EPOCH_DONE_LO, CHB_TIME_EPOCH_DONE_HI);
  env.check(env.sample_of(done) == wrap / 2 && !(env.rd(CHB_TIME_STATUS) & CHB_TIME_STATUS_NO_EPOCH),
            strf("TIME_EPOCH_DONE %llu, expected the epoch at the wrap", (unsigned long long)done));
  expect_outcome(env, issue(bench, wide_start(bench, probe, 0, wrap, 1, L5_LENGTH, 10)), chb::kStartEpoch,
                 "wide start on 2E at the wrap");
  expect_outcome(env, issue(bench, wide_start(bench, probe, 0, wrap - 1, 1, L5_LENGTH, 10)), chb::kStartEpoch,
                 "wide start on the sample before 2E");
  expect_outcome(env, issue(bench, wide_start(bench, probe, 0, wrap + 1, 1, L5_LENGTH, 10)), chb::kAccepted,
                 "wide start on the sample after 2E");
  env.check(refused_bit(env, probe, chb::kStartEpoch), "CH_STATUS.refused has no start_epoch bit");

  // The search, its handoff after the wrap and the dumps of the handed-off channel
  acq.wait_done(3000000, "wide capture across the wrap");
  AcqOutcome out = acq.check_result("wide capture across the wrap", chb::kAcqErrNone);
  env.check(out.result.detected && out.result.hand_armed && out.result.s_h > wrap,
            strf("wide capture across the wrap: detected %d, handoff armed %d at wide sample %llu, outcome %u",
                 out.result.detected, out.result.hand_armed, (unsigned long long)out.result.s_h,
                 out.result.hand_outcome));
  while (bench.dumps_seen(handed) < 2 && bench.now() < wrap / 2 + 60000) bench.run_cycles(20000);
  bench.run_to(std::max(bench.now(), wrap / 2 + 9000));
  bench.finish();

  for (int ch : {steady, later, probe, handed, main_ch})
    env.check(bench.dumps_seen(ch) >= 1, strf("channel %d: no dump", ch));
  uint64_t after = 0;
  for (const Record& record : bench.design_dumps(steady)) after += bench.record_sample(record) > wrap;
  env.check(after >= 1, "no dump of the steady channel after the wrap");
  env.check(bench.epochs_checked() >= 2, "fewer than two epoch records");
  report(env, bench);
}

// SHORT CYCLE OF THE L5 CODES

// Starts on either side of the XA reload at chip 8,190, past it and at the end of the period, each
// run over several periods at a quarter chip per sample, and one on the sky at its own rate
TB_TEST(wide_short_cycle, seed_wide_short_cycle, true)
{
  Bench bench(env, gen_config(env));
  chb::gen::Satellite i5 = l5_sat(env, 3, false, 52.0, 400.0);
  place_chip(env, i5, 2 * 16 * 600 + 5000, 8150.0);
  bench.add_wide(i5);
  bench.add_wide(l5_sat(env, 1, true, 52.0, -1500.0));
  bench.bring_up();
  bench.run_to(16 * 600);

  struct Case {
    int ch;
    int prn;
    bool pilot;
    uint64_t chip_phase;  // 14.32 chips at the start
    const char* what;
  };
  const uint64_t one = uint64_t(1) << 32;
  const Case cases[] = {
      {5, 3, false, 8189 * one + 0xFFFFFFF0u, "end of chip 8,189"},
      {6, 3, false, 8190 * one, "chip 8,190"},
      {7, 1, true, 8190 * one - 1, "one step before chip 8,190"},
      {8, 1, true, 9876 * one + (one / 3), "chip 9,876, past the reload"},
      {9, 3, false, 10229 * one + (one / 2), "chip 10,229, end of the period"},
      {10, 1, true, 8191 * one + 5, "chip 8,191"},
  };
  for (const Case& c : cases) config_l5(bench, c.ch, c.prn, c.pilot);
  const int on_sky = 11, in_past = 13;
  config_l5(bench, on_sky, 3, false);
  config_l5(bench, in_past, 1, true);
  env.check(bench.model.channel_config(6).short_cycle == chb::kL5ShortCycle,
            strf("harness: L5 channel has short cycle %u", bench.model.channel_config(6).short_cycle));

  uint64_t now = bench.now();
  bench.hold(now);
  uint64_t at = odd(2 * now + 5000);
  for (const Case& c : cases) {
    chb::Command cmd = wide_start(bench, c.ch, c.pilot ? 1 : 0, at, 1);
    cmd.code_phase = c.chip_phase;
    cmd.code_rate = QUARTER_CHIP;
    expect_outcome(env, issue(bench, cmd), chb::kAccepted, c.what);
    at += 2 + 2 * env.rand(40);
  }
  // On the sky, a start a little past chip 8,190
  uint64_t sky_at = at_chip(bench, 0, 2 * now + 5000, 8190.5, L5_LENGTH, 140000);
  expect_outcome(env, issue(bench, wide_start(bench, on_sky, 0, sky_at, 1, L5_LENGTH, 10)), chb::kAccepted,
                 "start on the sky past chip 8,190");
  bench.release(now);
  bench.run_to(now + run_samples(env, 0.55));

  // A start in the past just before the reload, primed while the writer moves on
  uint64_t oldest = wide_start_old(env) + 16 * 300;
  chb::Command redo = wide_start(bench, in_past, 1, odd(oldest), 1);
  redo.code_phase = 8190 * one - 0x80000000u;
  redo.code_rate = QUARTER_CHIP;
  expect_outcome(env, issue(bench, redo), chb::kAccepted, "start in the past half a chip before 8,190");
  bench.run_cycles(60000);
  uint32_t status = env.rd(chb_ch_reg(in_past, CHB_CH_STATUS));
  env.check(!(status & CHB_CH_STATUS_OVERRUN) && (status & CHB_CH_STATUS_STATE_MASK) == CHB_CH_STATE_ACTIVE,
            strf("start in the past 300 wide words inside start_old: CH_STATUS 0x%08x", status));
  if ((status & CHB_CH_STATUS_STATE_MASK) == CHB_CH_STATE_IDLE) bench.forget_channel(in_past, last_dump_sample(bench, in_past));
  bench.run_to(bench.now() + run_samples(env, 0.4));
  bench.finish();

  // Periods of 40,920 wide samples, a dump at each code epoch
  for (const Case& c : cases)
    env.check(bench.dumps_seen(c.ch) >= 3, strf("channel %d (%s): %llu dumps", c.ch, c.what,
                                                (unsigned long long)bench.dumps_seen(c.ch)));
  env.check(bench.dumps_seen(on_sky) >= 1 && bench.dumps_seen(in_past) >= 2,
            strf("%llu dumps on the sky, %llu from the start in the past", (unsigned long long)bench.dumps_seen(on_sky),
                 (unsigned long long)bench.dumps_seen(in_past)));
  report(env, bench);
}

// WIDE SEARCH

TB_TEST(wide_acq, seed_wide_acq, true)
{
  Bench bench(env, gen_config(env));
  AcqDriver acq(bench);
  double fs = wide_rate(env);
  const uint64_t capture = 16 * 1200 + 3;

  // Q5 of PRN 2 at 45 dB-Hz on a Doppler bin centre, in the all-zero first five periods of its
  // NH20 from the capture on, so that four periods add coherently. One period is not enough at
  // 45 dB-Hz, as for the main stream's L5 search.
  double doppler = 125.0 * 9;
  chb::AcqRequest q = acq.l5(2, true, capture, 1, doppler);
  q.coh = 4;
  q.dopp_step = wide_dopp_word(env, 125.0, q.dec_step);
  q.dopp_start = wide_dopp_word(env, doppler, q.dec_step);
  q.thresh = 11 * 256;
  q.excl = 1;
  chb::gen::Satellite weak = l5_sat(env, 2, true, 45.0, doppler);
  weak.code_phase = 0.0;
  double rate = weak.chip_hz * (1.0 + doppler / weak.carrier_hz) / fs;
  weak.code_phase = 20.0 * L5_LENGTH * 3 + 300.0 - rate * double(capture);
  bench.add_wide(weak);
  // I5 of PRN 3 at 55 dB-Hz for the bin-edge search
  bench.add_wide(l5_sat(env, 3, false, 55.0, 0.0));
  bench.bring_up();

  const int handed = 33;
  config_l5(bench, handed, 2, true);
  q.hand_en = true;
  q.hand_chan = handed;
  q.hand_int = 1;
  q.hand_lead = 300;

  // A handoff request on one phase, a grid of 2.5 chips, is refused
  bench.run_to(16 * 400);
  chb::AcqRequest coarse = q;
  coarse.phases = 1;
  uint32_t refusal = acq.start(coarse, "wide handoff with one phase");
  if (refusal == chb::kAcqAccepted) {
    acq.wait_done(30000000, "wide handoff with one phase");
    acq.check_result("wide handoff with one phase");
  }
  env.check(refusal == chb::kAcqGrid, strf("wide handoff with one phase: refusal %u (%s), expected grid", refusal,
                                           chb::acq_refusal_name(refusal)));

  // The search reads its capture live, detects and hands off
  AcqOutcome out = acq.search(q, "Q5 at 45 dB-Hz", 30000000);
  expect_wide_found(bench, q, out, 0, L5_LENGTH, doppler, "Q5 at 45 dB-Hz");
  env.check(out.result.hand_armed, strf("handoff not armed (outcome %u)", out.result.hand_outcome));
  env.note(strf("Q5 at 45 dB-Hz: bin %u phase %u Doppler bin %u, peak %llu mean %llu, %u cycles, handoff at %llu",
                out.result.pk_bin, out.result.pk_phase, out.result.pk_dopp, (unsigned long long)out.result.peak,
                (unsigned long long)out.result.mean, out.acq_cycles, (unsigned long long)out.result.s_h));
  uint64_t handoff = out.result.s_h;

  // One phase, no handoff: a capture start that puts the code halfway between two bins, so that the
  // peak's neighbour holds about as much as the peak and the exclusion must pass it over. The capture
  // starts about a chip into a period and ends with it, so no NH10 or data edge falls inside.
  uint64_t from = 16 * (env.ring2_wr_word() - 7000);
  uint64_t best = from;
  double best_error = 4.0;
  for (uint64_t c0 = from; c0 < from + 140000; c0++) {
    double chip = std::fmod(bench.wide.code_phase(1, double(c0)), double(L5_LENGTH));
    if (chip > 2.0) continue;
    double offset = std::fmod(4.0 * 4096 * (1.0 - chip / L5_LENGTH), 4.0);
    if (std::fabs(offset - 2.0) < best_error) {
      best_error = std::fabs(offset - 2.0);
      best = c0;
    }
  }
  chb::AcqRequest e = acq.l5(3, false, best, 1);
  e.phases = 1;
  e.excl = 1;
  out = acq.search(e, "I5 on a bin edge", 12000000);
  expect_wide_found(bench, e, out, 1, L5_LENGTH, 0.0, "I5 on a bin edge");
  uint32_t apart = chb::acq::bin_distance(out.result.second_bin, out.result.pk_bin, 4096);
  env.check(apart > 1, strf("I5 on a bin edge: second peak %u bins from the peak", apart));
  env.note(strf("I5 on a bin edge: offset error %.3f samples, peak %llu at bin %u, second %llu at bin %u", best_error,
                (unsigned long long)out.result.peak, out.result.pk_bin, (unsigned long long)out.result.second,
                out.result.second_bin));

  // The handed-off channel tracks: a dump that spans at least half a period holds the signal in
  // the prompt arm
  auto spanned = [&](const Record& record) { return bench.record_sample(record) >= handoff + 65000; };
  auto tracked = [&] {
    for (const Record& record : bench.design_dumps(handed))
      if (spanned(record)) return true;
    return false;
  };
  while (!tracked() && wide_now(bench) < handoff + 2 * 140000) bench.run_cycles(20000);
  bench.finish();
  env.check(tracked(), "no dump from the handed-off channel half a period after the handoff");
  double prompt = 0, noise = 0;
  for (const Record& record : bench.design_dumps(handed)) {
    chb::Dump dump;
    if (!spanned(record) || !chb::decode_dump(record.data, dump)) continue;
    prompt += double(dump.acc[4]) * dump.acc[4] + double(dump.acc[5]) * dump.acc[5];
    noise += double(dump.acc[10]) * dump.acc[10] + double(dump.acc[11]) * dump.acc[11];
  }
  env.check(prompt > 4 * noise, strf("handed-off channel: prompt power %.3g, noise arm %.3g", prompt, noise));
  report(env, bench);
}

// STARTS ARMED AHEAD AND THE PRIME LIMIT

TB_TEST(wide_starts_ahead, seed_wide_starts_ahead, true)
{
  Bench bench(env, gen_config(env));
  const int prns[3] = {5, 17, 29};
  for (int prn : prns) bench.add_wide(fast_ca_sat(env, prn, 50.0, double(int64_t(env.rand(6001)) - 3000)));
  bench.add_wide(l5_sat(env, 1, false, 48.0, 600.0));
  bench.add_wide(l5_sat(env, 2, true, 48.0, -800.0));
  bench.bring_up();
  bench.run_to(16 * 300);

  // Sixteen starts armed together, each about a millisecond ahead, on every lane and both pair elements
  uint64_t base = wide_now(bench) + uint64_t(std::llround(wide_rate(env) * 1e-3));
  std::array<uint64_t, 16> at{};
  bench.hold(bench.now());
  for (int ch = 0; ch < 16; ch++) {
    chb::ChannelConfig cfg;
    cfg.set_gps_ca(prns[ch % 3]);
    bench.config_channel(ch, cfg);
    at[ch] = base + 16 * uint64_t(5 * ch) + uint64_t(ch);
    expect_outcome(env, issue(bench, wide_start(bench, ch, size_t(ch % 3), at[ch], 1, 1023)), chb::kAccepted,
                   "start a millisecond ahead");
  }
  bench.release_all();
  bench.run_to(base / 2 - 200);
  for (int ch = 0; ch < 16; ch++)
    env.check(ch_state(env, ch) == CHB_CH_STATE_ARMED, strf("channel %d: state %u before its start", ch, ch_state(env, ch)));
  bench.run_to((at[15] + 2 * 13100) / 2);
  for (int ch = 0; ch < 16; ch++) {
    env.check(ch_state(env, ch) == CHB_CH_STATE_ACTIVE, strf("channel %d: state %u after its start", ch, ch_state(env, ch)));
    env.check(bench.dumps_seen(ch) >= 1, strf("channel %d: no dump a period after its start", ch));
  }

  // The k-th of several pending Gold-code starts placed exactly at its margin inside start_old: 53 k
  // wide words for the 10,230-chip codes, 84 k for 16,383 chips. One word more covers the writer's
  // progress while a command is written.
  struct Group {
    uint32_t length;
    uint64_t per_start;
    int first, count;
  };
  const Group groups[2] = {{L5_LENGTH, 53, 16, 6}, {16383, 84, 24, 4}};
  for (const Group& g : groups) {
    for (int k = 1; k <= g.count; k++) {
      int ch = g.first + k - 1;
      size_t sat = size_t(3 + k % 2);
      config_l5(bench, ch, 1 + k % 2, k % 2 != 0);
      uint64_t sample = wide_start_old(env) + 16 * (g.per_start * uint64_t(k) + 1) + env.rand(16);
      bench.hold(sample / 2);
      // The last chips of the code take the longest prime
      chb::Command cmd = wide_start(bench, ch, sat, sample, 1);
      cmd.code_len = g.length;
      cmd.code_phase = uint64_t(g.length - 1 - env.rand(4)) << 32 | env.rand(1ull << 32);
      expect_outcome(env, bench.command(cmd), chb::kAccepted, strf("start %d of %u words a start", k, unsigned(g.per_start)).c_str());
    }
    bench.release_all();
    bench.run_cycles(60000);
    for (int ch = g.first; ch < g.first + g.count; ch++) {
      uint32_t status = env.rd(chb_ch_reg(ch, CHB_CH_STATUS));
      env.check(!(status & CHB_CH_STATUS_OVERRUN) && (status & CHB_CH_STATUS_STATE_MASK) == CHB_CH_STATE_ACTIVE,
                strf("channel %d, %u-chip start at its margin: CH_STATUS 0x%08x", ch, g.length, status));
      if (status & CHB_CH_STATUS_OVERRUN) bench.forget_channel(ch, last_dump_sample(bench, ch));
    }
  }
  env.check(!(env.rd(CHB_IRQ_STATUS) & CHB_IRQ_CHAN_OVERRUN), "IRQ_STATUS.chan_overrun set");
  bench.run_to(bench.now() + 2000);
  bench.finish();
  report(env, bench);
}

// CLOSED LOOP

TB_TEST(wide_loop, seed_wide_loop, true)
{
  Bench bench(env, gen_config(env));
  chb::gen::Satellite q5 = l5_sat(env, 2, true, 48.0, 1200.0);
  place_chip(env, q5, 2 * 16 * 300 + 6000, 9700.0);
  q5.doppler_rate = 150.0;
  bench.add_wide(q5);
  bench.bring_up();
  bench.run_to(16 * 300);
  bench.set_loop_delay(1024);
  bench.loop_write(CHB_LOOP_LOCK, (4u << 24) | (4u << 16) | 0x1000);

  // Q5 with its NH20 wiped in the correlator, a third-order 15 Hz PLL and a coherent 1 Hz DLL at 1 ms
  const int ch = 21;
  config_l5(bench, ch, 2, true, 7000, true);
  double fs = wide_rate(env);
  double wn = 15.0 / 0.7845, t = 1e-3;
  double k[8] = {};
  k[chb::kC0] = 2.4 * wn * 65536.0 / fs;
  k[chb::kC1] = 1.1 * wn * wn * t * 65536.0 / fs;
  k[chb::kC2] = wn * wn * wn * t * t * 65536.0 / fs;
  k[chb::kAid] = 1.0 / 115.0;
  k[chb::kD0] = -4.0 / (1.0 + 2.0 * t) * 4294967296.0 / (fs * 8192.0);
  bench.loop_write(chb_loop_reg(ch, CHB_LOOP_CFG), 3 | CHB_LOOP_CFG_COHERENT | (10u << CHB_LOOP_CFG_MEAN_LEN_SHIFT) |
                                                       (1u << CHB_LOOP_CFG_PRESCALE_SHIFT) |
                                                       (19u << CHB_LOOP_CFG_BIT_PERIOD_SHIFT));
  bench.loop_write(chb_loop_reg(ch, CHB_LOOP_CN0_OFS), CHB_LOOP_CN0_OFS_RESET);
  for (unsigned n = 0; n < 8; n++) {
    uint32_t word = 0;
    if (k[n] != 0.0) {
      int s = 0;
      while (s < 63 && std::fabs(k[n]) * std::ldexp(1.0, s + 1) < 32767.0) s++;
      word = chb_loop_coef_value(int(std::lround(k[n] * std::ldexp(1.0, s))), unsigned(s));
    }
    bench.loop_write(chb_loop_coef(ch, n), word);
  }

  // A start shortly before a code epoch, so that the first update comes early
  uint64_t at = odd(wide_now(bench) + 6000);
  expect_outcome(env, issue(bench, wide_start(bench, ch, 0, at, 1, L5_LENGTH, 20)), chb::kAccepted, "start");
  bench.run_to(at / 2 + run_samples(env, 1.5));
  bench.finish();

  auto& loops = bench.design_loops(ch);
  uint32_t status = env.rd(chb_loop_reg(ch, CHB_LOOP_STATUS));
  env.check(status == bench.model.loop().status(ch),
            strf("LOOP_STATUS 0x%08x, model 0x%08x", status, bench.model.loop().status(ch)));
  env.check(loops.size() >= 2, strf("%zu loop records", loops.size()));
  for (const chb::LoopRecord& loop : loops) {
    bool closing = loop.dump_sample + bench.loop_delay() >= bench.track(ch).stop_sample();
    env.check((!loop.refused || closing) && !loop.dropped && !loop.freewheel,
              strf("loop record for the dump at %llu: refused %d, dropped %d, freewheel %d",
                   (unsigned long long)loop.dump_sample, loop.refused, loop.dropped, loop.freewheel));
  }
  for (size_t n = 1; n < loops.size(); n++) {
    uint64_t x = loops[n].dump_sample;
    double e = wide_sky(bench).carr_phase(0, double(x)) - double(bench.track(ch).carrier(x)) / 4294967296.0;
    e -= std::floor(e * 2.0 + 0.5) / 2.0;
    env.check(std::fabs(e) < 0.08, strf("carrier phase error %.3f cycles at the dump at %llu", e, (unsigned long long)x));
  }
  report(env, bench);
}

// INTERFERENCE UNIT ON THE WIDE STREAM

namespace {

const uint32_t ITF_REGS[4] = {CHB_ITF_NOTCH_FREQ0, CHB_ITF_NOTCH_FREQ1, CHB_ITF_BLANKED, CHB_ITF_LOCK};

struct WideItfRead {
  uint32_t seq = 0;
  std::array<std::array<uint32_t, 4>, 3> status{};
};

// Every stream's status in one snapshot, bracketed by ITF_SEQ, against the model
WideItfRead check_wide_itf(Bench& bench, const char* what)
{
  Env& env = bench.env;
  WideItfRead r;
  bool steady = false;
  for (int tries = 0; tries < 4 && !steady; tries++) {
    r.seq = env.rd(CHB_ITF_SEQ);
    for (unsigned s = 0; s < 3; s++)
      for (unsigned k = 0; k < 4; k++)
        r.status[s][k] = env.rd(s == WIDE ? wide_reg::kItfNotchFreq0 + 4 * k : chb_itf_status(s, ITF_REGS[k]));
    steady = env.rd(CHB_ITF_SEQ) == r.seq;
  }
  env.check(steady, strf("%s: ITF_SEQ moved during four reads in a row", what));
  if (!steady || r.seq == 0) return r;
  const char* names[4] = {"ITF_NOTCH_FREQ0", "ITF_NOTCH_FREQ1", "ITF_BLANKED", "ITF_LOCK"};
  for (int s : {0, 1, int(WIDE)}) {
    chb::ItfSnapshot snap;
    if (!bench.model.itf_snapshot(s, r.seq, snap)) {
      env.check(false, strf("%s: the model has no window %u of stream %d", what, r.seq, s));
      continue;
    }
    const uint32_t want[4] = {snap.freq[0], snap.freq[1], snap.blanked, snap.lock};
    for (int k = 0; k < 4; k++)
      env.check(r.status[s][k] == want[k], strf("%s: window %u stream %d %s 0x%08x, model 0x%08x", what, r.seq, s,
                                                names[k], r.status[s][k], want[k]));
  }
  return r;
}

// The last histogram window of every stream against the model, FE_HIST2 counting wide components
void check_wide_hist(Bench& bench, const char* what)
{
  Env& env = bench.env;
  uint32_t seq = 0;
  std::array<std::array<uint32_t, 8>, 3> counts{};
  bool steady = false;
  for (int tries = 0; tries < 4 && !steady; tries++) {
    seq = env.rd(CHB_FE_HIST_SEQ);
    for (unsigned s = 0; s < 3; s++)
      for (unsigned b = 0; b < 8; b++)
        counts[s][b] = env.rd(s == WIDE ? wide_reg::kFeHist2 + 4 * b : chb_fe_hist(s, b));
    steady = env.rd(CHB_FE_HIST_SEQ) == seq;
  }
  env.check(steady, strf("%s: FE_HIST_SEQ moved during four reads in a row", what));
  if (!steady || seq == 0) return;
  for (int s : {0, 1, int(WIDE)}) {
    const chb::HistWindow* window = nullptr;
    for (const chb::HistWindow& w : bench.model.hist(s))
      if (w.seq == seq) window = &w;
    if (!window) {
      env.check(false, strf("%s: the model has no histogram window %u of stream %d", what, seq, s));
      continue;
    }
    for (unsigned b = 0; b < 8; b++)
      env.check(counts[s][b] == window->count[b], strf("%s: histogram window %u stream %d bin %u: %u, model %u", what,
                                                       seq, s, b, counts[s][b], window->count[b]));
  }
}

}  // namespace

TB_TEST(wide_itf, seed_wide_itf, true)
{
  Bench bench(env, gen_config(env));
  double fs = wide_rate(env);
  bench.add_wide(l5_sat(env, 1, false, 49.0, -700.0));

  // DME-like pulse pairs 12 us apart, odd lengths from odd samples, and a CW tone
  const uint64_t spacing = uint64_t(std::llround(12e-6 * fs));
  for (int second = 0; second < 2; second++) {
    chb::gen::Pulse pulse;
    pulse.start = 30001 + second * spacing;
    pulse.length = 27;
    pulse.period = 9001;
    pulse.power = 9000.0;
    pulse.freq_hz = 1.1e6;
    pulse.random_phase = true;
    bench.add_wide(pulse);
  }
  chb::gen::Tone tone;
  tone.freq_hz = 3.3e6;
  tone.power = 900.0;
  bench.add_wide(tone);
  bench.gen.add(satellite(env, 9, 47.0));
  bench.bring_up();
  bench.run_to(2000);

  // The wide stream blanks and notches, the main streams pass. The threshold lies above the tone
  // and the noise and below every pulse.
  const uint32_t hold = 13;
  std::array<chb::FeSettings, 2> main_settings;
  chb::FeSettings wide;
  wide.itf_ctrl = CHB_ITF_CTRL_BLANK_EN | CHB_ITF_CTRL_NOTCH0_EN;
  wide.itf_blank = (85u << CHB_ITF_BLANK_THRESH_SHIFT) | (hold << CHB_ITF_BLANK_HOLD_SHIFT);
  wide.itf_mu = (15u << CHB_ITF_NOTCH_MU0_SHIFT) | (10u << CHB_ITF_NOTCH_MU1_SHIFT) | (6u << CHB_ITF_NOTCH_POLE0_SHIFT) |
                (6u << CHB_ITF_NOTCH_POLE1_SHIFT);
  for (auto& s : main_settings) {
    s.itf_blank = wide.itf_blank;
    s.itf_mu = wide.itf_mu;
    s.hist_log2 = 12;
  }
  bench.fe_apply(main_settings, wide);

  const int tracked = 10, quick = 11, main_ch = 12;
  config_l5(bench, tracked, 1, false);
  config_l5(bench, quick, 2, false);
  bench.config_ca(main_ch, 9);
  uint64_t now = bench.now();
  bench.hold(now);
  expect_outcome(env, issue(bench, wide_start(bench, tracked, 0, odd(2 * now + 5000), 1, L5_LENGTH, 10)),
                 chb::kAccepted, "I5 start");
  expect_outcome(env, issue(bench, quick_start(bench, quick, 2 * now + 5100)), chb::kAccepted, "quick start");
  expect_outcome(env, start_channel(bench, main_ch, 0, now + 2600, 1), chb::kAccepted, "main start");
  bench.release(now);

  uint64_t end = now + run_samples(env, 1.2);
  WideItfRead last;
  while (bench.now() < end) {
    bench.run_to(std::min(end, bench.now() + 8192));
    last = check_wide_itf(bench, "wide interference");
    check_wide_hist(bench, "wide interference");
  }
  bench.finish();

  // Each pulse blanks at least its length plus the hold, less a few samples near zero
  uint64_t window_end = uint64_t(last.seq) * 8192;
  uint64_t pulses = window_end > 30001 ? 2 * ((window_end - 30001) / 9001) : 0;
  uint64_t least = pulses * (27 + hold - 4);
  env.check(last.status[WIDE][2] >= least,
            strf("%u wide samples blanked, expected at least %llu", last.status[WIDE][2], (unsigned long long)least));
  double seen = double(int32_t(last.status[WIDE][0])) / 4294967296.0 * fs;
  env.check(std::fabs(seen - tone.freq_hz) < 50e3, strf("notch 0 at %.0f Hz, tone at %.0f Hz", seen, tone.freq_hz));
  env.check(last.status[0][2] == 0 && last.status[1][2] == 0, "a main stream blanked with its blanker off");
  env.check(bench.dumps_seen(tracked) >= 1 && bench.dumps_seen(quick) >= 20,
            strf("%llu and %llu wide dumps", (unsigned long long)bench.dumps_seen(tracked),
                 (unsigned long long)bench.dumps_seen(quick)));
  env.note(strf("%u wide samples blanked over %llu pulses, notch at %.0f Hz", last.status[WIDE][2],
                (unsigned long long)pulses, seen));
  report(env, bench);
}

// SAMPLE-DOMAIN RESET WITH WIDE CHANNELS

TB_TEST(wide_smp_reset, seed_wide_smp_reset, true)
{
  Bench bench(env, gen_config(env));
  for (int k = 0; k < 2; k++) bench.gen.add(satellite(env, 10 + k, 46.0));
  bench.add_wide(l5_sat(env, 1, false, 49.0, 300.0));
  bench.add_wide(l5_sat(env, 2, true, 49.0, -300.0));
  bench.bring_up();
  bench.run_to(4000);

  // Wide gain and DC shift away from their start values
  std::array<chb::FeSettings, 2> main_settings;
  chb::FeSettings wide;
  wide.gain = 700;
  wide.dc_shift = 11;
  bench.fe_apply(main_settings, wide);

  const int wide_channels[4] = {30, 31, 32, 33}, main_channels[2] = {3, 12};
  auto start_all = [&](uint64_t now) {
    bench.hold(now);
    for (int k = 0; k < 2; k++) {
      bench.config_ca(main_channels[k], 10 + k);
      expect_outcome(env, issue(bench, bench.start_for(main_channels[k], size_t(k), now + 3000 + env.rand(64), 1,
                                                       k % NUM_STREAMS)),
                     chb::kAccepted, "main start");
      config_l5(bench, wide_channels[k], 1 + k, k != 0);
      expect_outcome(env, issue(bench, wide_start(bench, wide_channels[k], size_t(k), 2 * now + 6001 + 2 * env.rand(64), 1)),
                     chb::kAccepted, "wide start");
      config_l5(bench, wide_channels[2 + k], 1, false);
      expect_outcome(env, issue(bench, quick_start(bench, wide_channels[2 + k], 2 * now + 6000 + env.rand(64))),
                     chb::kAccepted, "quick start");
    }
    bench.release(now);
  };
  start_all(bench.now());
  bench.run_to(bench.now() + 25000);

  // Reset asserted between two sample-clock edges, away from both
  env.wr(CHB_IRQ_STATUS, 0xFFFFFFFFu);
  env.wr(CHB_IRQ_ENABLE, CHB_IRQ_STREAM_BREAK);
  const ClockConfig& clocks = env.sim().clocks();
  uint64_t edges = (env.sim().now_ps() - clocks.smp_phase_ps) / clocks.smp_ps + 3;
  uint64_t edge_ps = clocks.smp_phase_ps + edges * clocks.smp_ps;
  uint64_t assert_ps = edge_ps - clocks.smp_ps / 4 - env.rand(clocks.smp_ps / 2);
  env.sim().at(assert_ps, [&] { env.samples().set_reset(true); });
  env.sim().wait_until([&] { return env.top().o_irq; }, 200, "o_irq after the sample-domain reset");

  // Every channel of every stream stops with the break flag
  env.sim().cycles(200);
  for (int ch : {wide_channels[0], wide_channels[1], wide_channels[2], wide_channels[3], main_channels[0],
                 main_channels[1]}) {
    uint32_t status = env.rd(chb_ch_reg(ch, CHB_CH_STATUS));
    env.check((status & CHB_CH_STATUS_BREAK) && (status & CHB_CH_STATUS_STATE_MASK) == CHB_CH_STATE_IDLE,
              strf("channel %d: CH_STATUS 0x%08x after the break", ch, status));
  }
  bench.run_cycles(20000);
  bench.note_break();
  env.sim().cycles(env.rand(50));
  env.samples().set_reset(false);
  env.sim().wait_until([&] { return (env.rd(CHB_STATUS) & CHB_STATUS_TIME_VALID) != 0; }, 100000, "restart");
  env.check(env.samples().runs() == 2, strf("%u runs of the front end", env.samples().runs()));

  // The wide ring counts from zero again. The dumps after the restart show the wide path back at
  // gain 512 and DC shift 8.
  uint64_t words = env.ring2_wr_word();
  env.check(words <= 2 * (bench.now() / 16) + 8, strf("RING2_WR_WORD %llu after the restart, pins at sample %llu",
                                                      (unsigned long long)words, (unsigned long long)bench.now()));
  start_all(bench.now());
  bench.run_to(bench.now() + 25000);
  bench.finish();
  for (int ch : {wide_channels[2], wide_channels[3]})
    env.check(bench.dumps_seen(ch) >= 2, strf("wide channel %d: fewer than two dumps", ch));
  report(env, bench);
}

// CODE RATE ABOVE A QUARTER CHIP PER WIDE SAMPLE

TB_TEST(wide_rate_refused, seed_wide_rate_refused, true)
{
  Bench bench(env, gen_config(env));
  bench.add_wide(l5_sat(env, 1, false, 48.0, 0.0));
  bench.bring_up();
  bench.run_to(4000);
  for (int ch = 40; ch < 44; ch++) config_l5(bench, ch, 1, false);

  uint64_t ahead = wide_now(bench) + 8001;
  bench.hold(ahead / 2);
  auto refused = [&](const chb::Command& cmd, uint32_t want, const char* what) {
    uint32_t outcome = bench.command(cmd);
    expect_outcome(env, outcome, want, what);
    if (want != chb::kAccepted)
      env.check(refused_bit(env, cmd.channel, want), strf("%s: CH_STATUS.refused lacks the bit", what));
  };
  chb::Command fast = wide_start(bench, 40, 0, ahead, 1);
  fast.code_rate = QUARTER_CHIP + 1;
  refused(fast, chb::kRange, "wide start at 2^30 + 1");
  fast.code_rate = 0xFFFFFFFFu;
  refused(fast, chb::kRange, "wide start at the largest code rate word");
  fast.code_rate = QUARTER_CHIP;
  refused(fast, chb::kAccepted, "wide start at 2^30");
  chb::Command update = wide_update(bench, 40, 0, ahead + 4000);
  update.code_rate = QUARTER_CHIP + 1;
  refused(update, chb::kRange, "wide update at 2^30 + 1");
  update.code_rate = QUARTER_CHIP;
  refused(update, chb::kAccepted, "wide update at 2^30");
  refused(wide_start(bench, 41, 0, ahead + 1, 1), chb::kAccepted, "wide start at the sky's rate");
  bench.release(ahead / 2);
  bench.run_to(bench.now() + 30000);
  bench.finish();
  report(env, bench);
}

// LOAD

namespace {

struct Occupancy {
  uint32_t cycles = 0, busy = 0, runs = 0;
  double fraction() const { return cycles ? double(busy) / double(cycles) : 1.0; }
};

Occupancy read_occupancy(Env& env)
{
  Occupancy o;
  o.cycles = env.rd(CHB_STAT_CYCLES);
  o.busy = env.rd(CHB_STAT_BUSY);
  o.runs = env.rd(CHB_STAT_RUNS);
  return o;
}

// L1 sky of twelve satellites for the main streams, an L5 sky of four for the wide stream
void add_load_sky(Env& env, Bench& bench)
{
  for (int k = 0; k < 12; k++) bench.gen.add(satellite(env, 1 + (5 * k) % 32, 40.0 + double(env.rand(12))));
  for (int k = 0; k < 4; k++) bench.add_wide(l5_sat(env, 1 + k, k % 2 != 0, 44.0 + double(env.rand(6)), double(int64_t(env.rand(8001)) - 4000)));
}

void config_wide_load(Bench& bench, int ch) { config_l5(bench, ch, 1 + ch % 4, ch % 2 != 0); }

}  // namespace

TB_TEST(wide_mixed_load, seed_wide_mixed_load, true)
{
  Bench bench(env, gen_config(env));
  add_load_sky(env, bench);
  bench.bring_up();
  bench.run_to(4000);

  // Channels 0 to 31 on stream 0, 32 to 47 wide
  uint64_t base = bench.now() + 6000;
  bench.hold(bench.now());
  for (int ch = 0; ch < 32; ch++) {
    bench.config_ca(ch, 1 + (5 * (ch % 12)) % 32);
    expect_outcome(env, issue(bench, bench.start_for(ch, size_t(ch % 12), base + env.rand(1024), 1 + uint32_t(env.rand(2)))),
                   chb::kAccepted, "main start");
  }
  for (int ch = 32; ch < 48; ch++) {
    config_wide_load(bench, ch);
    expect_outcome(env, issue(bench, wide_start(bench, ch, size_t(ch % 4), 2 * base + env.rand(2048), 1)),
                   chb::kAccepted, "wide start");
  }
  bench.release_all();
  bench.run_to(base + 16 * 200);
  env.wr(CHB_STAT_CTRL, CHB_STAT_CTRL_CLEAR);
  env.wr(CHB_IRQ_STATUS, CHB_IRQ_CHAN_OVERRUN);

  uint64_t end = base + run_samples(env, 1.0);
  unsigned updates = 0;
  while (bench.now() < end) {
    bench.run_cycles(2000 + env.rand(6000));
    for (int n = 0; n < 4; n++) {
      int ch = int(env.rand(48));
      uint32_t outcome = ch < 32
                             ? issue(bench, jittered_update(bench, ch, size_t(ch % 12), bench.now() + 400 + env.rand(4000)))
                             : issue(bench, wide_update(bench, ch, size_t(ch % 4), wide_now(bench) + 800 + env.rand(8000)));
      updates += outcome == chb::kAccepted;
    }
  }

  Occupancy o = read_occupancy(env);
  env.note(strf("occupancy %.2f%% (%u busy of %u cycles), %u runs, %u updates", 100 * o.fraction(), o.busy, o.cycles,
                o.runs, updates));
  env.check(o.fraction() <= 0.70, strf("occupancy %.2f%% above 70%%", 100 * o.fraction()));
  for (int ch = 0; ch < 48; ch++)
    env.check(!(env.rd(chb_ch_reg(ch, CHB_CH_STATUS)) & CHB_CH_STATUS_OVERRUN), strf("channel %d overran", ch));
  env.check(!(env.rd(CHB_IRQ_STATUS) & CHB_IRQ_CHAN_OVERRUN), "IRQ_STATUS.chan_overrun set");
  env.check(env.rd(CHB_RING_OVERRUNS) == 0, "RING_OVERRUNS not zero");
  bench.finish();
  report(env, bench);
}

// Every channel in use, 56 of them wide on a memory code (no prime) and started just inside the
// start_old limit: more work than the correlator can do, so the channels, whose lag the scheduler
// keeps equal, reach the ring's depth together and some are stopped by overrun. A break then ends
// the run, and channels that still lag may miss the dumps of their last millisecond.
TB_TEST(wide_overload, seed_wide_overload, true)
{
  Bench bench(env, gen_config(env));
  add_load_sky(env, bench);
  std::vector<uint8_t> chips = chb::gen::SigGen::random_code(1023, 0x5EED);
  bench.bring_up();
  bench.run_to(16 * WIDE_RING_WORDS / 2 + 3000);
  load_bits(bench, 4000, chips);

  // The model waits at the oldest start until the overruns are known
  uint64_t oldest = wide_start_old(env) + 16 * 20;
  bench.hold(oldest / 2);
  for (int ch = 0; ch < 8; ch++) {
    bench.config_ca(ch, 1 + (5 * (ch % 12)) % 32);
    expect_outcome(env, issue(bench, bench.start_for(ch, size_t(ch % 12), bench.now() + 2000 + env.rand(1024), 1,
                                                     ch % NUM_STREAMS)),
                   chb::kAccepted, "main start");
  }
  for (int ch = 8; ch < 64; ch++) {
    chb::ChannelConfig cfg;
    cfg.mode = 1;
    cfg.mem_base = 4000;
    bench.config_channel(ch, cfg);
    uint64_t at = std::max(oldest, wide_start_old(env) + 16 * 10) + env.rand(16 * 40);
    chb::Command cmd = wide_start(bench, ch, size_t(ch % 4), at, 1, 1023);
    cmd.code_phase = uint64_t(env.rand(1023)) << 32;
    expect_outcome(env, bench.command(cmd), chb::kAccepted, "wide start far behind");
  }
  env.wr(CHB_IRQ_STATUS, CHB_IRQ_CHAN_OVERRUN);

  // Every channel that stopped on its own did so by overrun, reported in its status and the interrupt
  std::array<bool, 64> stopped{};
  unsigned overrun = 0, running = 0;
  uint64_t end = bench.now() + run_samples(env, 0.4);
  while (bench.now() < end) {
    bench.run_to(bench.now() + 16 * 400);
    running = 0;
    for (int ch = 0; ch < 64; ch++) {
      if (stopped[ch]) continue;
      uint32_t status = env.rd(chb_ch_reg(ch, CHB_CH_STATUS));
      bool idle = (status & CHB_CH_STATUS_STATE_MASK) == CHB_CH_STATE_IDLE;
      env.check(idle == bool(status & CHB_CH_STATUS_OVERRUN), strf("channel %d: CH_STATUS 0x%08x", ch, status));
      if (!idle) {
        running++;
        continue;
      }
      stopped[ch] = true;
      overrun++;
      bench.forget_channel(ch, last_dump_sample(bench, ch));
    }
  }
  env.check(overrun > 0 && running > 0, strf("%u channels overran, %u still run", overrun, running));
  env.check(overrun == 0 || (env.rd(CHB_IRQ_STATUS) & CHB_IRQ_CHAN_OVERRUN), "IRQ_STATUS.chan_overrun not set");
  env.note(strf("%u channels overran, %u still run, RING_OVERRUNS %u", overrun, running, env.rd(CHB_RING_OVERRUNS)));

  // The break, with every record written before it against the model
  bench.run_cycles(20000);
  bench.expect.break_lag = 2 * uint64_t(1e9 / double(env.options().clocks.smp_ps));
  env.fe_stop();
  env.sim().wait_until([&] { return !(env.rd(CHB_STATUS) & CHB_STATUS_FE_RUNNING); }, 20000, "front end stopped");
  bench.run_cycles(20000);
  bench.note_break();
  for (int ch = 0; ch < 64; ch++)
    env.check(ch_state(env, ch) == CHB_CH_STATE_IDLE, strf("channel %d not idle after the break", ch));
  env.check(bench.dumps_checked() >= 64, strf("%llu dumps checked", (unsigned long long)bench.dumps_checked()));
  report(env, bench);
}

// BUILD WITHOUT THE WIDE STREAM

// The default build shows the stream in BUILD and refuses stream 3; the minimal build refuses a wide
// start and search as stream and reads every wide register as zero
TB_TEST(wide_absent, seed_wide_absent, true)
{
  Bench bench(env, gen_config(env));
  bench.gen.add(satellite(env, 6, 46.0));
  bench.bring_up();
  bench.run_to(16 * 500);
  uint32_t build = env.rd(CHB_BUILD);
  env.check(bool(build & wide_reg::kBuildHasWide) == HAS_WIDE, strf("BUILD 0x%08x, HAS_WIDE %d", build, HAS_WIDE));

  struct Reg {
    uint32_t addr;
    uint32_t value;  // in the default build
    const char* name;
  };
  std::vector<Reg> regs = {{wide_reg::kFeGain2, CHB_FE_GAIN_RESET, "FE_GAIN2"}};
  for (unsigned b = 0; b < 8; b++) regs.push_back({wide_reg::kFeHist2 + 4 * b, ~0u, "FE_HIST2"});
  regs.push_back({wide_reg::kRing2WrWordLo, ~0u, "RING2_WR_WORD_LO"});
  regs.push_back({wide_reg::kRing2WrWordHi, ~0u, "RING2_WR_WORD_HI"});
  for (unsigned k = 0; k < 4; k++) regs.push_back({wide_reg::kItfNotchFreq0 + 4 * k, ~0u, "wide ITF status"});
  if (!HAS_WIDE) env.wr(wide_reg::kFeGain2, 700);
  for (const Reg& r : regs) {
    uint32_t seen = env.rd(r.addr);
    if (!HAS_WIDE)
      env.check(seen == 0, strf("%s (0x%03x) reads 0x%08x in a build without the wide stream", r.name, r.addr, seen));
    else if (r.value != ~0u)
      env.check(seen == r.value, strf("%s reads 0x%08x, reset value 0x%08x", r.name, seen, r.value));
  }
  if (HAS_WIDE) {
    env.wr(wide_reg::kFeGain2, 0xFFFFF123u);
    env.check(env.rd(wide_reg::kFeGain2) == 0x123, strf("FE_GAIN2 reads 0x%08x after writing 0xFFFFF123", env.rd(wide_reg::kFeGain2)));
    env.wr(wide_reg::kFeGain2, CHB_FE_GAIN_RESET);
    env.check(env.ring2_wr_word() >= 2 * (bench.now() / 16) - 40 && env.ring2_wr_word() <= 2 * (bench.now() / 16) + 8,
              strf("RING2_WR_WORD %llu with the pins at sample %llu", (unsigned long long)env.ring2_wr_word(),
                   (unsigned long long)bench.now()));
  }

  // Starts and searches on streams this build lacks
  config_l5(bench, 7, 1, false);
  uint64_t ahead = bench.now() + 6000;
  bench.hold(ahead);
  std::vector<uint32_t> absent = {3};
  if (!HAS_WIDE) absent.push_back(WIDE);
  if (NUM_STREAMS == 1) absent.push_back(1);
  for (uint32_t stream : absent) {
    chb::Command cmd = bench.start_for(7, 0, ahead, 1);
    cmd.stream = stream;
    expect_outcome(env, bench.command(cmd), chb::kStream, strf("start on stream %u", stream).c_str());
    env.check(refused_bit(env, 7, chb::kStream), strf("start on stream %u: CH_STATUS.refused lacks stream", stream));
  }
  bench.release(ahead);
  AcqDriver acq(bench);
  for (uint32_t stream : absent) {
    chb::AcqRequest q = acq.gps(6, acq.behind(300), 0, 2, 0.0);
    q.stream = stream;
    uint32_t refusal = acq.start(q, strf("search on stream %u", stream));
    if (refusal == chb::kAcqAccepted) {
      acq.wait_done(4000000, "search on an absent stream");
      acq.check_result("search on an absent stream");
    }
    env.check(refusal == chb::kAcqStream, strf("search on stream %u: refusal %u (%s), expected stream", stream, refusal,
                                               chb::acq_refusal_name(refusal)));
  }
  bench.finish();
}
