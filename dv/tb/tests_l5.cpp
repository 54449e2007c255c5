#include <algorithm>
#include <cmath>

#include "tb_acq.h"

using namespace tb;

namespace {

constexpr uint64_t seed_l5_track = 0x15F5'0001;
constexpr uint64_t seed_l5_short_cycle = 0x15F5'0002;
constexpr uint64_t seed_l5_acq = 0x15F5'0003;

constexpr uint32_t L5_LENGTH = chb::kL5Length;

uint64_t odd(uint64_t sample) { return sample | 1; }

// Unwrapped chips of a satellite at sample n, from the generator's formula
double chips_at(const chb::gen::Satellite& sat, double fs, double n)
{
  double t = n / fs;
  return sat.code_phase + sat.chip_hz * t * (1.0 + sat.doppler_hz / sat.carrier_hz);
}

void load_bits(Bench& bench, uint32_t base, const std::vector<uint8_t>& bits)
{
  for (uint32_t w = 0; w * 32 < bits.size(); w++) {
    uint32_t word = 0;
    for (uint32_t b = 0; b < 32 && w * 32 + b < bits.size(); b++) word |= uint32_t(bits[w * 32 + b] & 1) << b;
    bench.write_code_ram((base + w) % chb::kCodeRamWords, word);
  }
}

// Gold-code L5 channel, with its Neuman-Hofman code at sec_base when sec_base is given
void config_l5(Bench& bench, int ch, int prn, bool pilot, int sec_base = -1)
{
  chb::ChannelConfig cfg;
  cfg.set_gps_l5(prn, pilot);
  if (sec_base >= 0) {
    load_bits(bench, uint32_t(sec_base), chb::gen::SigGen::nh_code(pilot));
    cfg.sec_en = true;
    cfg.sec_base = uint32_t(sec_base);
  }
  bench.config_channel(ch, cfg);
}

void config_l5_memory(Bench& bench, int ch, const std::vector<uint8_t>& chips, uint32_t base)
{
  load_bits(bench, base, chips);
  chb::ChannelConfig cfg;
  cfg.mode = 1;
  cfg.mem_base = base;
  bench.config_channel(ch, cfg);
}

// First odd sample from a given one at which the satellite is within a sample's advance past chip
uint64_t sample_at_chip(Bench& bench, size_t sat, uint64_t from, double chip, uint64_t limit)
{
  for (uint64_t n = odd(from); n < from + limit; n += 2) {
    double x = std::fmod(bench.gen.code_phase(sat, double(n)), double(L5_LENGTH));
    double past = x - chip;
    if (past < 0) past += L5_LENGTH;
    if (past < 0.32) return n;
  }
  return ~0ull;
}

// Start on the satellite's code phase, with the secondary index of its period
chb::Command start_l5(Bench& bench, int ch, size_t sat, uint64_t sample, uint32_t int_len, uint32_t sec_len)
{
  chb::Command cmd = bench.start_for(ch, sat, sample, int_len);
  cmd.code_len = L5_LENGTH;
  cmd.code_phase = bench.gen.code_phase_word(sat, double(sample), L5_LENGTH);
  int64_t period = int64_t(std::floor(bench.gen.code_phase(sat, double(sample)) / L5_LENGTH));
  cmd.sec_len = sec_len;
  cmd.sec_index = uint32_t(((period % sec_len) + sec_len) % sec_len);
  return cmd;
}

void report(Env& env, Bench& bench)
{
  env.note(strf("%llu dumps and %llu epoch records checked", (unsigned long long)bench.dumps_checked(),
                (unsigned long long)bench.epochs_checked()));
}

}  // namespace

// TRACKING

TB_TEST(l5_track, seed_l5_track, true)
{
  Bench bench(env, gen_config(env));
  bench.gen.add(l5_sat(env, 1, false, 50.0, 1800.0));
  bench.gen.add(l5_sat(env, 2, true, 50.0, -2600.0));
  chb::gen::Satellite memory = l5_memory_sat(env, 50.0, 700.0);
  bench.gen.add(memory);
  bench.gen.add(l5_sat(env, 4, false, 48.0, -900.0));
  bench.bring_up();
  bench.run_to(16 * 600);

  // I5 with NH10, Q5 with NH20, the memory code and I5 of PRN 4 without its secondary code
  const int channels[4] = {3, 17, 40, 63};
  config_l5(bench, channels[0], 1, false, 8000);
  config_l5(bench, channels[1], 2, true, 8001);
  config_l5_memory(bench, channels[2], memory.chips, 6000);
  config_l5(bench, channels[3], 4, false);
  const uint32_t sec_lens[4] = {10, 20, 1, 1};

  uint64_t now = bench.now();
  bench.hold(now);
  for (int k = 0; k < 4; k++) {
    uint64_t at = odd(now + 2000 + env.rand(3000));
    chb::Command cmd = start_l5(bench, channels[k], size_t(k), at, 1 + uint32_t(k % 2), sec_lens[k]);
    expect_outcome(env, issue(bench, cmd), chb::kAccepted, "start");
  }
  bench.set_epochs(epochs_1ms(env, now + 30000 + env.rand(1000)), true);
  bench.release(now);

  // Rate updates, some on lane 15, while the codes run through their periods
  uint64_t end = now + run_samples(env, 2.0);
  unsigned updates = 0, on_lane15 = 0;
  while (bench.now() < end) {
    bench.run_cycles(6000 + env.rand(6000));
    int k = int(env.rand(4));
    uint64_t at = bench.now() + 400 + env.rand(2000);
    if (env.rand(2)) at |= 15;
    chb::Command cmd = jittered_update(bench, channels[k], size_t(k), at);
    if (issue(bench, cmd) == chb::kAccepted) {
      updates++;
      on_lane15 += (at & 15) == 15;
    }
  }

  // Stop two channels on odd samples and start them again on odd samples
  uint64_t stop = odd(bench.now() + 3000);
  for (int k : {0, 2}) expect_outcome(env, issue(bench, Bench::stop_at(channels[k], stop + 2 * k)), chb::kAccepted, "stop");
  bench.run_to(stop + 3000);
  uint64_t again = odd(bench.now() + 2500);
  bench.hold(again);
  for (int k : {0, 2}) {
    chb::Command cmd = start_l5(bench, channels[k], size_t(k), again + 4 * k, 2, sec_lens[k]);
    expect_outcome(env, issue(bench, cmd), chb::kAccepted, "second start");
  }
  bench.release(again);
  bench.run_to(again + run_samples(env, 2.2));
  bench.finish();

  env.check(updates >= 8 && on_lane15 >= 2, strf("%u updates accepted, %u on lane 15", updates, on_lane15));
  for (int ch : channels) env.check(bench.dumps_seen(ch) >= 2, strf("channel %d: fewer than two dumps", ch));
  env.note(strf("%u updates accepted, %u on lane 15", updates, on_lane15));
  report(env, bench);
}

// SHORT CYCLE

// Starts on either side of the XA reload at chip 8,190, past it, at the end of the period and on
// generic short cycles, each run over several periods against the model
TB_TEST(l5_short_cycle, seed_l5_short_cycle, true)
{
  Bench bench(env, gen_config(env));
  // Both codes pass chip 8,000 at sample 13,000, just after the starts are issued, so every
  // case starts within 0.2 ms of them
  chb::gen::Satellite l5[2] = {l5_sat(env, 3, false, 52.0, 400.0), l5_sat(env, 1, true, 52.0, -1500.0)};
  for (chb::gen::Satellite& sat : l5) {
    double chip = std::fmod(chips_at(sat, bench.gen.config().fs, 13000.0), double(L5_LENGTH));
    sat.code_phase += std::fmod(8000.0 - chip + L5_LENGTH, double(L5_LENGTH));
    bench.gen.add(sat);
  }

  // A C/A pair whose G1 restarts every 600 chips, for the acquisition code row
  chb::ChannelConfig shortened;
  shortened.set_gps_ca(6);
  shortened.short_cycle = 600;
  chb::gen::Satellite ca = satellite(env, 6, 54.0);
  ca.prn = 0;
  ca.chips = chb::gold_code(shortened, 1023);
  ca.doppler_hz = 0.0;
  ca.doppler_rate = 0.0;
  bench.gen.add(ca);
  bench.bring_up();
  bench.run_to(16 * 600);

  struct Case {
    int ch;
    size_t sat;
    uint64_t chip_phase;  // 14.32 chips at the start
    const char* what;
  };
  const uint64_t one = uint64_t(1) << 32;
  const Case cases[] = {
      {5, 0, 8189 * one + 0xFFFFFFF0u, "end of chip 8,189"},
      {6, 0, 8190 * one, "chip 8,190"},
      {7, 0, 8190 * one - 1, "one step before chip 8,190"},
      {8, 1, 8189 * one, "chip 8,189"},
      {9, 1, 9876 * one + (one / 3), "chip 9,876, past the reload"},
      {10, 0, 10229 * one + (one / 2), "chip 10,229, end of the period"},
      {11, 1, 8191 * one + 5, "chip 8,191"},
      {12, 0, 0, "chip 0"},
  };
  for (const Case& c : cases) config_l5(bench, c.ch, c.sat == 0 ? 3 : 1, c.sat == 1);
  config_l5(bench, 13, 3, false);

  // Generic short cycles on a 14-bit pair: SC of 1, of 100, at L (none) and above L (none)
  struct Generic {
    int ch;
    uint32_t short_cycle;
    uint32_t length;
    uint64_t chip_phase;
  };
  const Generic generic[] = {{20, 100, 5000, 4321 * one + 77}, {21, 1, 3000, 2999 * one}, {22, 5000, 5000, 250 * one},
                             {23, 9000, 5000, 4999 * one + 1}, {24, 0, 16383, 16200 * one}};
  for (const Generic& g : generic) {
    chb::ChannelConfig cfg;
    cfg.mode = 0;
    cfg.g1_fb = 0x2A03;
    cfg.g1_init = 0x1234;
    cfg.g1_out = 0x2000;
    cfg.g2_fb = chb::kL5XbFb;
    cfg.g2_init = 0x0ACE;
    cfg.g2_out = 0x1001;
    cfg.short_cycle = g.short_cycle;
    bench.config_channel(g.ch, cfg);
  }

  // Registers read back as written
  chb::ChannelConfig back = bench.model.channel_config(20);
  uint32_t cfg_word = env.rd(chb_ch_reg(20, CHB_CH_CFG));
  env.check(cfg_word == back.read(0x00), strf("CH_CFG reads 0x%08x, written 0x%08x", cfg_word, back.read(0x00)));

  // Each Gold-code case starts where the sky passes its chip, and takes that chip exactly
  uint64_t now = bench.now();
  bench.hold(now);
  for (const Case& c : cases) {
    double chip = double(c.chip_phase) / double(one);
    uint64_t at = sample_at_chip(bench, c.sat, now + 3000 + env.rand(400), chip, 70000);
    env.check(at != ~0ull, strf("harness: no sample at %s", c.what));
    chb::Command cmd = start_l5(bench, c.ch, c.sat, at, 1, 1);
    cmd.code_phase = c.chip_phase;
    expect_outcome(env, issue(bench, cmd), chb::kAccepted, c.what);
  }
  uint64_t at = odd(now + 3000);
  for (const Generic& g : generic) {
    chb::Command cmd = bench.start_for(g.ch, 0, at, 1);
    cmd.code_len = g.length;
    cmd.code_phase = g.chip_phase;
    cmd.code_rate = 1u << 29;  // half a chip per sample
    expect_outcome(env, issue(bench, cmd), chb::kAccepted, strf("generic SC %u", g.short_cycle).c_str());
    at += 2 + 2 * env.rand(20);
  }
  chb::EpochConfig epochs = epochs_1ms(env, now + 40000);
  bench.set_epochs(epochs, true);
  bench.release(now);
  uint64_t limit = now + run_samples(env, 2.0);
  while (bench.dumps_seen(6) == 0 && bench.now() < limit) bench.run_cycles(2000);

  // Channel 6 stops 1,000 samples after its code epoch X, the one after its first dump, and is
  // started again before X, just before the reload. The start must fall after the last measurement epoch and be judged
  // before the next one completes, so both epochs are kept outside the overlap.
  uint64_t from = bench.now() + 4000;
  uint64_t x = from;
  while (!bench.track(6).epoch_at(x) && x < from + 80000) x++;
  env.check(bench.track(6).epoch_at(x), "harness: no code epoch of channel 6");
  uint64_t before = 0, after = 0;
  for (uint64_t k = 0; after < x; k++) {
    before = after;
    after = chb::EpochStepper::sample_of(epochs, k);
  }
  uint64_t stop = after > x + 3500 ? odd(x + 1000) : odd(std::max(before + 1000, after - 2500));
  uint64_t earliest = std::max(before + 64, x > 16 * 3700 ? x - 16 * 3700 : 0);
  uint64_t restart_at = sample_at_chip(bench, 0, earliest, 8189.5, x - earliest);
  bool at_reload = restart_at != ~0ull;
  if (!at_reload) restart_at = odd(earliest);
  env.note(strf("channel 6: code epoch at %llu, measurement epochs at %llu and %llu, stop at %llu, start at %llu%s",
                (unsigned long long)x, (unsigned long long)before, (unsigned long long)after,
                (unsigned long long)stop, (unsigned long long)restart_at, at_reload ? " before chip 8,190" : ""));
  expect_outcome(env, issue(bench, Bench::stop_at(6, stop)), chb::kAccepted, "stop of chip 8,190");

  // Start as soon as the run that holds the stop is chosen, trying from four words before it.
  // Until then the channel is not stopping and the start is refused as state. The old dump at X
  // is read first, because the phase arithmetic of the harness follows the latest start.
  auto ready = [&] {
    const std::vector<Record>& dumps = bench.design_dumps(6);
    bool old_read = stop < x || (!dumps.empty() && bench.record_sample(dumps.back()) >= x);
    return old_read && env.ring_wr_word() + 4 >= stop / 16;
  };
  bench.run_to(stop - 16 * 40);
  for (int k = 0; k < 4000 && !ready(); k++) bench.run_cycles(50);
  env.check(ready(), "harness: the ring never reached the stop of channel 6");
  chb::Command restart = start_l5(bench, 6, 0, restart_at, 1, 1);
  if (at_reload) restart.code_phase = 8190 * one - 0x80000000u;
  unsigned refused = 0;
  uint32_t outcome = issue(bench, restart);
  while (outcome == chb::kState && refused < 400) {
    refused++;
    bench.run_cycles(20);
    outcome = issue(bench, restart);
  }
  expect_outcome(env, outcome, chb::kAccepted, "start before the pending stop");
  const uint32_t generation = bench.model.channel(6).generation;

  // An idle channel takes the same start, primed while the writer moves on
  chb::Command idle = restart;
  idle.channel = 13;
  expect_outcome(env, issue(bench, idle), chb::kAccepted, "start in the past on an idle channel");
  env.note(strf("start %llu samples behind, %llu before the stop, after %u refusals as state",
                (unsigned long long)(bench.now() - restart_at), (unsigned long long)(stop - restart_at), refused));

  // Both channels catch up to the writer before a search takes the reader
  auto new_dump = [&] {
    for (const Record& r : bench.design_dumps(6))
      if (((r.data[0] >> 54) & 15) == generation) return true;
    return false;
  };
  limit = bench.now() + run_samples(env, 1.5);
  while (!(new_dump() && bench.dumps_seen(13) >= 1) && bench.now() < limit) bench.run_cycles(2000);

  // The acquisition code row takes ACQ_SHORT, and the cache tags it as written: SC of 0 and of
  // L both mean none, yet the second misses
  AcqDriver acq(bench);
  chb::AcqRequest q = acq.gps(6, acq.behind(3900), 0, 1, 0.0);
  q.phases = 1;
  q.code.short_cycle = 600;
  AcqOutcome out = acq.search(q, "C/A pair with SC 600");
  acq.expect_found(q, out, 2, "C/A pair with SC 600");
  const uint32_t others[3] = {0, 1023, 0};
  const bool hits[3] = {false, false, true};
  for (int k = 0; k < 3; k++) {
    q.code.short_cycle = others[k];
    q.c0 = acq.behind(3900);
    out = acq.search(q, strf("C/A pair searched with SC %u", others[k]));
    env.check(out.hit == hits[k], strf("search with SC %u: cache %s", others[k], out.hit ? "hit" : "missed"));
  }

  // Every case runs on to its second dump
  auto two_dumps = [&] {
    for (const Case& c : cases)
      if (bench.dumps_seen(c.ch) < 2) return false;
    return true;
  };
  limit = bench.now() + run_samples(env, 1.5);
  while (!two_dumps() && bench.now() < limit) bench.run_cycles(2000);
  bench.finish();

  for (const Case& c : cases)
    env.check(bench.dumps_seen(c.ch) >= 2, strf("channel %d (%s): fewer than two dumps", c.ch, c.what));
  env.check(bench.dumps_seen(13) >= 1, "channel 13 (start in the past): no dump");

  // The new generation runs the overlap again, and matches the idle channel but for the noise tap
  std::map<uint64_t, const Record*> alone;
  for (const Record& r : bench.design_dumps(13)) alone[r.data[1] & chb::kIndexMask] = &r;
  unsigned again = 0, matched = 0;
  for (const Record& r : bench.design_dumps(6)) {
    if (((r.data[0] >> 54) & 15) != generation) continue;
    uint64_t sample = bench.record_sample(r);
    again += sample < stop;
    auto twin = alone.find(r.data[1] & chb::kIndexMask);
    bool same = twin != alone.end();
    for (int w = 2; same && w <= 8; w++) same = r.data[w] == twin->second->data[w];
    env.check(same, strf("channel 6 dump at %llu differs from channel 13's", (unsigned long long)sample));
    matched += same;
  }
  env.check(matched >= 1 && (stop < x || again >= 1),
            strf("channel 6: %u dumps of the new generation match channel 13, %u of them before the stop", matched,
                 again));
  report(env, bench);
}

// ACQUISITION

TB_TEST(l5_acq, seed_l5_acq, true)
{
  Bench bench(env, gen_config(env));
  double fs = bench.gen.config().fs;
  const uint64_t capture = 16 * 1200 + 3;

  // Q5 of PRN 2 at 49 dB-Hz, in the first five periods of its NH20 (all zero) from the capture
  // on, so that four periods add coherently
  AcqDriver probe(bench);
  uint32_t ds = probe.dec_step(4096);
  double bin_hz = 125.0;
  double doppler = bin_hz * 9.0;
  chb::gen::Satellite weak = l5_sat(env, 2, true, 49.0, doppler);
  weak.code_phase = 0.0;
  weak.code_phase = 20.0 * L5_LENGTH * 3 + 300.0 - chips_at(weak, fs, double(capture));
  bench.gen.add(weak);

  // I5 of PRN 3 at 55 dB-Hz for the bin-edge search
  chb::gen::Satellite edge = l5_sat(env, 3, false, 55.0, 0.0);
  bench.gen.add(edge);
  bench.bring_up();

  AcqDriver acq(bench);
  chb::AcqRequest q;
  q.code.set_gps_l5(2, true);
  q.code.size = 2;
  q.c0 = capture;
  q.dec_step = ds;
  q.quant = 3;
  q.coh = 4;
  q.ncoh = 1;
  q.dopp_count = 3;
  q.phases = 4;
  q.dopp_step = acq.dopp_word(bin_hz, ds);
  q.dopp_start = int32_t(acq.dopp_word(doppler, ds) - q.dopp_step);
  // From the model's noise searches of exactly this setting (make acq-sensitivity)
  q.thresh = 14 * 256;
  q.conf_n = 0;
  q.conf_m = 0;
  q.excl = 1;
  q.chip_rate = uint32_t(std::llround(chb::gen::kL5ChipHz / fs * 4294967296.0));
  q.aid = uint32_t(4294967296.0 / 115.0);
  q.hand_en = true;
  q.hand_chan = 33;
  q.hand_int = 1;
  q.hand_lead = 300;
  config_l5(bench, 33, 2, true);

  // A handoff request on a grid coarser than a chip is refused
  bench.run_to(16 * 3000);
  for (uint32_t phases : {1u, 2u}) {
    chb::AcqRequest coarse = q;
    coarse.phases = phases;
    coarse.c0 = acq.behind(2000);
    uint32_t refusal = acq.start(coarse, strf("handoff with %u phases", phases));
    if (refusal == chb::kAcqAccepted) {
      acq.wait_done(20000000, "handoff on a coarse grid");
      acq.check_result("handoff on a coarse grid");
    }
    env.check(refusal == chb::kAcqGrid, strf("handoff with %u phases: refusal %u (%s), expected grid", phases, refusal,
                                             chb::acq_refusal_name(refusal)));
  }

  // Search and handoff. The first 3,800 words of the capture are read from the ring.
  bench.run_to(capture + 16 * 3800);
  AcqOutcome out = acq.search(q, "Q5 at 49 dB-Hz", 20000000);
  acq.expect_found(q, out, 0, "Q5 at 49 dB-Hz", L5_LENGTH);
  // The shared check allows a Doppler bin either side, which any of the three rows meets
  uint32_t truth_bin = acq.truth_dopp(q, 0);
  env.check(out.result.pk_dopp == truth_bin,
            strf("Q5 at 49 dB-Hz: peak in Doppler bin %u, the sky's is %u", out.result.pk_dopp, truth_bin));
  env.check(out.result.hand_armed, strf("handoff not armed (outcome %u)", out.result.hand_outcome));
  env.note(strf("Q5 at 49 dB-Hz: bin %u phase %u Doppler bin %u, peak %llu mean %llu, %u cycles", out.result.pk_bin,
                out.result.pk_phase, out.result.pk_dopp, (unsigned long long)out.result.peak,
                (unsigned long long)out.result.mean, out.acq_cycles));

  // One phase, no handoff: a capture start that puts the code halfway between two bins, so that
  // the peak's neighbour holds about as much as the peak and the exclusion must pass it over. The
  // capture starts about a chip into a period and ends with it, so no NH10 or data edge falls inside.
  uint64_t from = 16 * (env.ring_wr_word() - 3800);
  uint64_t best = from;
  double best_error = 4.0;
  for (uint64_t c0 = from; c0 < from + 70000; c0++) {
    double chip = std::fmod(bench.gen.code_phase(1, double(c0)), double(L5_LENGTH));
    if (chip > 2.0) continue;
    double offset = std::fmod(4.0 * 4096 * (1.0 - chip / L5_LENGTH), 4.0);
    if (std::fabs(offset - 2.0) < best_error) {
      best_error = std::fabs(offset - 2.0);
      best = c0;
    }
  }
  chb::AcqRequest e = q;
  e.code.set_gps_l5(3, false);
  e.code.size = 2;
  e.c0 = best;
  e.coh = 1;
  e.dopp_count = 1;
  e.phases = 1;
  e.dopp_start = 0;
  e.thresh = 13 * 256;
  e.hand_en = false;
  out = acq.search(e, "I5 on a bin edge");
  acq.expect_found(e, out, 1, "I5 on a bin edge", L5_LENGTH);
  uint32_t apart = chb::acq::bin_distance(out.result.second_bin, out.result.pk_bin, 4096);
  env.check(apart > 1, strf("I5 on a bin edge: second peak %u bins from the peak", apart));
  env.note(strf("I5 on a bin edge: offset error %.3f samples, peak %llu at bin %u, second %llu at bin %u", best_error,
                (unsigned long long)out.result.peak, out.result.pk_bin, (unsigned long long)out.result.second,
                out.result.second_bin));

  // The handed-off channel runs through the second search, and on to its first dump if it has none yet
  uint64_t limit = bench.now() + run_samples(env, 1.5);
  while (bench.dumps_seen(33) == 0 && bench.now() < limit) bench.run_cycles(20000);
  bench.finish();
  env.check(bench.dumps_seen(33) >= 1, "no dump from the handed-off channel");
  env.note(strf("%llu dumps from the handed-off channel", (unsigned long long)bench.dumps_seen(33)));
  report(env, bench);
}
