#include <algorithm>
#include <cmath>
#include <vector>

#include "tb_acq.h"

using namespace tb;

namespace {
constexpr uint64_t seed_throughput = 0x7490'0401;
constexpr uint64_t seed_throughput_loaded = 0x7490'0402;
constexpr uint64_t seed_acq_target_loaded = 0x7490'0403;
constexpr uint64_t seed_acq_reader_overrun = 0x7490'0404;
constexpr uint64_t seed_acq_reader_load = 0x7490'0405;
constexpr uint64_t seed_vector_loaded = 0x7490'0406;

constexpr bool HAS_LOOP = NUM_STREAMS == 2;
constexpr int kVisible = 12;
constexpr int kLoopChannels = HAS_LOOP ? 16 : 0;  // the highest channels
constexpr uint64_t kAcqBudget = 310000;

int sky_prn(int k) { return 1 + (5 * k) % 32; }

// SKY AND TRACKING

// Satellite 0 is strong enough for the acquisition target's 1 ms search
void add_sky(Env& env, Bench& bench)
{
  for (int k = 0; k < kVisible; k++)
    bench.gen.add(satellite(env, sky_prn(k), k == 0 ? 52.0 : 40.0 + double(env.rand(12))));
}

bool loop_owned(int ch, int loop_channels) { return ch >= 64 - loop_channels; }

// Coefficient word m * 2^-s with a 16-bit mantissa
uint32_t loop_coef(double value)
{
  if (value == 0.0) return 0;
  int s = 0;
  while (s < 63 && std::fabs(value) * std::ldexp(1.0, s + 1) < 32767.0) s++;
  long m = std::lround(value * std::ldexp(1.0, s));
  return chb_loop_coef_value(int(m), unsigned(s));
}

// Third-order 15 Hz PLL and a coherent 1 Hz DLL at 1 ms
void setup_loop(Bench& bench, int ch)
{
  const double pll_hz = 15.0, dll_hz = 1.0, t = 1e-3;
  double fs = 1e12 / double(bench.env.options().clocks.smp_ps);
  bench.loop_write(chb_loop_reg(ch, CHB_LOOP_CFG), 3 | CHB_LOOP_CFG_COHERENT | (10u << CHB_LOOP_CFG_MEAN_LEN_SHIFT) |
                                                       (1u << CHB_LOOP_CFG_PRESCALE_SHIFT) |
                                                       (19u << CHB_LOOP_CFG_BIT_PERIOD_SHIFT));
  bench.loop_write(chb_loop_reg(ch, CHB_LOOP_CN0_OFS), CHB_LOOP_CN0_OFS_RESET);
  double wn = pll_hz / 0.7845;
  double k[8] = {};
  k[chb::kC0] = 2.4 * wn * 65536.0 / fs;
  k[chb::kC1] = 1.1 * wn * wn * t * 65536.0 / fs;
  k[chb::kC2] = wn * wn * wn * t * t * 65536.0 / fs;
  k[chb::kAid] = 1.0 / 1540.0;
  k[chb::kD0] = -4.0 * dll_hz / (1.0 + 2.0 * dll_hz * t) * 4294967296.0 / (fs * 8192.0);
  for (unsigned n = 0; n < 8; n++) bench.loop_write(chb_loop_coef(ch, n), loop_coef(k[n]));
}

// Predicted rates of the satellite at the sample, with random gains and slopes in the
// ranges of the vector tests
void write_geometry(Env& env, Bench& bench, int ch, size_t sat, uint64_t sample)
{
  uint32_t row[8];
  row[CHB_VEC_GEOM_BC] = uint32_t(bench.gen.carr_rate_word(sat, double(sample)));
  row[CHB_VEC_GEOM_BP] = bench.gen.code_rate_word(sat, double(sample));
  row[CHB_VEC_GEOM_SC] = uint32_t(int32_t(env.rand(1u << 21)) - (1 << 20));
  row[CHB_VEC_GEOM_SP] = uint32_t(int32_t(env.rand(1u << 17)) - (1 << 16));
  for (int i = 0; i < 4; i++) row[CHB_VEC_GEOM_G0 + i] = uint32_t(int32_t(env.rand(1u << 27)) - (1 << 26));
  for (uint32_t k = 0; k < 8; k++) bench.loop_write(chb_vec_geom(ch, k), row[k]);
}

void write_common(Env& env, Bench& bench)
{
  for (uint32_t i = 0; i < CHB_VEC_TERMS; i++) {
    bench.loop_write(CHB_VEC_RATE + 4 * i, uint32_t(int32_t(env.rand(1u << 15)) - (1 << 14)));
    bench.loop_write(CHB_VEC_SLOPE + 4 * i, uint32_t(int32_t(env.rand(1u << 28)) - (1 << 27)));
    bench.loop_write(CHB_VEC_CODE + 4 * i, uint32_t(int32_t(env.rand(1u << 15)) - (1 << 14)));
  }
}

// Every channel on stream 0, the loop engine's share included, armed together for a few
// words ahead. Returns the first start sample.
uint64_t start_tracking(Env& env, Bench& bench, int loop_channels = kLoopChannels, uint32_t vec = 0)
{
  if (HAS_LOOP) bench.loop_write(CHB_LOOP_LOCK, (4u << 24) | (4u << 16) | 0x1000);
  uint64_t base = bench.now() + 8000;
  bench.hold(base);
  for (int ch = 0; ch < 64; ch++) {
    chb::ChannelConfig cfg;
    cfg.set_gps_ca(sky_prn(ch % kVisible));
    cfg.owner = loop_owned(ch, loop_channels) ? 1 : 0;
    cfg.vec = loop_owned(ch, loop_channels) ? vec : 0;
    bench.config_channel(ch, cfg);
    if (loop_owned(ch, loop_channels)) setup_loop(bench, ch);
    if (vec && loop_owned(ch, loop_channels)) write_geometry(env, bench, ch, size_t(ch % kVisible), base);
    expect_outcome(env, issue(bench, bench.start_for(ch, ch % kVisible, base + env.rand(1024), 1 + uint32_t(env.rand(2)))),
                   chb::kAccepted, "start");
  }
  bench.release(base);
  return base;
}

// Rate updates on random host-owned channels; returns the number accepted
unsigned random_updates(Env& env, Bench& bench, int count)
{
  unsigned accepted = 0;
  for (int n = 0; n < count; n++) {
    int ch = int(env.rand(64 - kLoopChannels));
    uint64_t at = bench.now() + 400 + env.rand(4000);
    if (issue(bench, jittered_update(bench, ch, ch % kVisible, at)) == chb::kAccepted) accepted++;
  }
  return accepted;
}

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

void check_no_channel_overrun(Env& env)
{
  for (int ch = 0; ch < 64; ch++)
    env.check(!(env.rd(chb_ch_reg(ch, CHB_CH_STATUS)) & CHB_CH_STATUS_OVERRUN), strf("channel %d overran", ch));
  env.check(!(env.rd(CHB_IRQ_STATUS) & CHB_IRQ_CHAN_OVERRUN), "IRQ_STATUS.chan_overrun set");
}

// After the closing stops every dump has reached the model as well
unsigned check_loop_status(Env& env, Bench& bench, int loop_channels = kLoopChannels)
{
  unsigned records = 0;
  for (int ch = 64 - loop_channels; ch < 64; ch++) {
    uint32_t status = env.rd(chb_loop_reg(ch, CHB_LOOP_STATUS));
    env.check(status == bench.model.loop().status(ch),
              strf("channel %d: LOOP_STATUS 0x%08x, model 0x%08x", ch, status, bench.model.loop().status(ch)));
    env.check(!bench.design_loops(ch).empty(), strf("channel %d: no loop record", ch));
    records += unsigned(bench.design_loops(ch).size());
  }
  return records;
}

// Updates the loop engine armed and the judge accepted
uint64_t loop_updates(Bench& bench, int loop_channels)
{
  uint64_t accepted = 0;
  for (int ch = 64 - loop_channels; ch < 64; ch++)
    for (const chb::LoopRecord& loop : bench.design_loops(ch)) accepted += loop.refused ? 0 : 1;
  return accepted;
}

// Core cycle at which a word of the measurement ring reached memory, from the bursts seen
class RecordClock {
 public:
  explicit RecordClock(Env& env) : env_(env)
  {
    env.mem().observe = [this](const Burst& burst) {
      bursts_.push_back(Seen{burst.addr, burst.beats, env_.sim().core_cycle()});
    };
  }
  ~RecordClock() { env_.mem().observe = nullptr; }

  void clear() { bursts_.clear(); }
  // Last word of a record of the measurement ring
  uint64_t landed(uint32_t offset, size_t words) const
  {
    RingReader& ring = env_.meas();
    uint64_t addr = ring.base() + (offset + 8 * (words - 1)) % ring.size();
    for (const Seen& seen : bursts_)
      if (addr >= seen.addr && addr < seen.addr + 8ull * seen.beats) return seen.cycle;
    return 0;
  }

 private:
  struct Seen {
    uint64_t addr;
    unsigned beats;
    uint64_t cycle;
  };
  Env& env_;
  std::vector<Seen> bursts_;
};

std::string describe(const AcqOutcome& out)
{
  const chb::AcqResult& r = out.result;
  return strf("ACQ_CYCLES %u, error %u, %s, peak bin %u phase %u Doppler bin %u, peak %llu over mean %llu",
              out.acq_cycles, r.error, r.detected ? "detected" : "not detected", r.pk_bin, r.pk_phase, r.pk_dopp,
              (unsigned long long)r.peak, (unsigned long long)r.mean);
}

}  // namespace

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

namespace {

// The same load with every other unit at work: back-to-back searches of 64 Doppler bins and
// four phases on the tracked stream, measurement epochs every millisecond, and in the default
// build a share of loop-owned channels and the interference unit. With vec set every channel
// is loop-owned in that vector mode, and commits take the place of the host's rate updates.
void run_loaded(Env& env, uint32_t vec)
{
  const int loop_channels = vec ? 64 : kLoopChannels;
  Bench bench(env, gen_config(env));
  add_sky(env, bench);
  bench.bring_up();
  bench.run_to(3000);

  // Notches and blanker of both streams, with no tone to take. The notches are the narrowest,
  // because a wide notch wandering over the noise takes enough of the signal to fail a detection.
  if (NUM_STREAMS == 2) {
    std::array<chb::FeSettings, 2> settings;
    for (auto& s : settings) {
      s.itf_ctrl = CHB_ITF_CTRL_BLANK_EN | CHB_ITF_CTRL_NOTCH0_EN | CHB_ITF_CTRL_NOTCH1_EN;
      s.itf_blank = (60u << CHB_ITF_BLANK_THRESH_SHIFT) | (8u << CHB_ITF_BLANK_HOLD_SHIFT);
      s.itf_mu = (13u << CHB_ITF_NOTCH_MU0_SHIFT) | (13u << CHB_ITF_NOTCH_MU1_SHIFT) |
                 (10u << CHB_ITF_NOTCH_POLE0_SHIFT) | (10u << CHB_ITF_NOTCH_POLE1_SHIFT);
    }
    bench.fe_apply(settings);
  }
  bench.run_to(bench.now() + 1000);

  bench.set_epochs(epochs_1ms(env, bench.now() + 12000), true);
  if (vec) write_common(env, bench);
  uint64_t base = start_tracking(env, bench, loop_channels, vec);
  // The first capture starts once the ring is full
  bench.run_to(std::max(base + 16 * 200, uint64_t(16 * 4200)));
  env.wr(CHB_STAT_CTRL, CHB_STAT_CTRL_CLEAR);
  env.wr(CHB_IRQ_STATUS, CHB_IRQ_CHAN_OVERRUN);

  AcqDriver acq(bench);
  auto request = [&] {
    chb::AcqRequest q = acq.gps(sky_prn(0), acq.behind(3900), 0, 64, 0.0);
    q.conf_n = 0;
    return q;
  };
  unsigned searches = 0, detected = 0;
  uint32_t fewest = ~0u, most = 0;
  chb::AcqRequest q = request();
  env.check(acq.start(q, "search 1") == chb::kAcqAccepted, "search 1 refused");

  uint64_t end = bench.now() + run_samples(env, 1.0);
  unsigned updates = 0;
  unsigned commits = 0, commits_refused = 0;
  uint64_t next_commit = bench.now();
  while (bench.now() < end) {
    bench.run_cycles(2000 + env.rand(6000));
    if (!vec) {
      updates += random_updates(env, bench, 4);
    } else if (bench.now() >= next_commit) {
      uint64_t s = bench.now() + bench.loop_delay() + 4000 + env.rand(4000);
      for (int ch = 0; ch < 64; ch++) write_geometry(env, bench, ch, size_t(ch % kVisible), s);
      write_common(env, bench);
      if (bench.vec_commit(s) == chb::kVecAccepted) {
        commits++;
        bench.vec_wait_sweep();
        next_commit = s;
      } else {
        commits_refused++;
      }
    }
    if (env.rd(chb::acq_reg::kStatus) & chb::acq_reg::kStatusBusy) continue;
    std::string what = strf("search %u", searches + 1);
    acq.wait_done(1, what);
    AcqOutcome out = acq.check_result(what, chb::kAcqErrNone);
    searches++;
    detected += out.result.detected ? 1 : 0;
    fewest = std::min(fewest, out.acq_cycles);
    most = std::max(most, out.acq_cycles);
    env.note(strf("%s: %s", what.c_str(), describe(out).c_str()));
    acq.expect_found(q, out, 0, what);
    q = request();
    env.check(acq.start(q, strf("search %u", searches + 1)) == chb::kAcqAccepted,
              strf("search %u refused", searches + 1));
  }

  // Statistics before the closing stops change the load
  Occupancy o = read_occupancy(env);
  env.note(strf("occupancy %.2f%% (%u busy of %u cycles), %u runs, %u updates from the host", 100 * o.fraction(),
                o.busy, o.cycles, o.runs, updates));
  if (vec) {
    env.note(strf("%u commits accepted, %u refused", commits, commits_refused));
    env.check(commits >= 3, strf("%u commits accepted, fewer than 3", commits));
  }
  env.check(o.fraction() <= 0.70, strf("occupancy %.2f%% above 70%%", 100 * o.fraction()));
  check_no_channel_overrun(env);
  env.check(env.rd(CHB_RING_OVERRUNS) == 0, "RING_OVERRUNS not zero");

  // The last search runs to its end
  acq.wait_done(2000000, "last search");
  AcqOutcome last = acq.check_result("last search", chb::kAcqErrNone);
  acq.expect_found(q, last, 0, "last search");
  searches++;
  detected += last.result.detected ? 1 : 0;
  fewest = std::min(fewest, last.acq_cycles);
  most = std::max(most, last.acq_cycles);
  env.note(strf("last search: %s", describe(last).c_str()));

  bench.finish();
  unsigned loops = HAS_LOOP ? check_loop_status(env, bench, loop_channels) : 0;
  env.note(strf("%u searches, %u detected, %u to %u cycles by ACQ_CYCLES", searches, detected, fewest, most));
  env.note(strf("%llu dumps, %llu epochs and %llu loop records checked", (unsigned long long)bench.dumps_checked(),
                (unsigned long long)bench.epochs_checked(), (unsigned long long)bench.loops_checked()));
  if (HAS_LOOP)
    env.note(strf("%u loop records on %d loop-owned channels, %llu updates armed by the loop engine", loops,
                  loop_channels, (unsigned long long)loop_updates(bench, loop_channels)));
  if (vec) {
    unsigned with_set = 0;
    for (int ch = 0; ch < 64; ch++)
      for (const chb::LoopRecord& loop : bench.design_loops(ch)) with_set += loop.set_used;
    env.note(strf("%u loop records with a set", with_set));
    env.check(with_set > 0, "no loop record used a set");
  }
  env.check(bench.epochs_checked() > 0, "no epoch record checked");
}

}  // namespace

TB_TEST(throughput_loaded, seed_throughput_loaded, true) { run_loaded(env, 0); }

// Every channel in code-and-carrier vector mode under the same load
TB_TEST(vector_loaded, seed_vector_loaded, true)
{
  env.check(HAS_LOOP, "vector tracking needs the loop engine");
  if (HAS_LOOP) run_loaded(env, CHB_CH_CFG_VEC_BOTH);
}

// The acquisition target with every channel tracking on the searched stream. The cycles run
// from the write of ACQ_CTRL.start to the burst that brings the last word of the result
// record into memory.
TB_TEST(acq_target_loaded, seed_acq_target_loaded, true)
{
  Bench bench(env, gen_config(env));
  add_sky(env, bench);
  bench.bring_up();
  bench.run_to(4000);
  uint64_t base = start_tracking(env, bench);
  bench.run_to(std::max(base + 16 * 400, uint64_t(16 * 4200)));
  env.wr(CHB_STAT_CTRL, CHB_STAT_CTRL_CLEAR);

  AcqDriver acq(bench);
  RecordClock clock(env);
  auto measure = [&](const char* what) {
    chb::AcqRequest q = acq.gps(sky_prn(0), acq.behind(3900), 0, 64, 0.0);
    q.conf_n = 0;
    clock.clear();
    AcqOutcome out = acq.search(q, what);
    acq.expect_found(q, out, 0, what);
    uint64_t landed = out.recorded ? clock.landed(out.offset, out.words.size()) : 0;
    env.check(landed > acq.start_cycle(), strf("%s: no burst seen for the last word of the result record", what));
    uint64_t to_memory = landed > acq.start_cycle() ? landed - acq.start_cycle() : ~0ull;
    std::printf("%s: %u cycles by ACQ_CYCLES, %llu to ACQ_STATUS.busy clear, %llu to the record in memory "
                "(budget %llu)\n",
                what, out.acq_cycles, (unsigned long long)out.harness_cycles, (unsigned long long)to_memory,
                (unsigned long long)kAcqBudget);
    env.note(strf("%s: %s", what, describe(out).c_str()));
    env.check(out.acq_cycles <= kAcqBudget && to_memory <= kAcqBudget,
              strf("%s took %llu cycles to the record in memory (ACQ_CYCLES %u), budget %llu", what,
                   (unsigned long long)to_memory, out.acq_cycles, (unsigned long long)kAcqBudget));
    return out;
  };
  measure("loaded target search, cold");
  AcqOutcome warm = measure("loaded target search, warm");
  env.check(warm.hit, "warm search missed the cache");

  Occupancy o = read_occupancy(env);
  env.note(strf("occupancy %.2f%% (%u busy of %u cycles) during the searches", 100 * o.fraction(), o.busy, o.cycles));
  check_no_channel_overrun(env);
  env.check(env.rd(CHB_RING_OVERRUNS) == 0, "RING_OVERRUNS not zero");
  bench.finish();
  if (HAS_LOOP) check_loop_status(env, bench);
  env.note(strf("%llu dumps checked", (unsigned long long)bench.dumps_checked()));
}

// The acquisition reader with the correlator issuing a block in every cycle. The core clock
// runs at 66 cycles per ring word (--core-ps 3700), and the 64 channels start in the past,
// spread over 3,600 words, so that they are still catching up when the search ends. The
// correlator holds one of the 16 ring banks in a cycle, so the reader still finds its own bank
// free and the search must end with its result.
TB_TEST(acq_reader_load, seed_acq_reader_load, true)
{
  double cycles_per_word = 16.0 * double(env.options().clocks.smp_ps) / double(env.options().clocks.core_ps);
  env.check(cycles_per_word < 68.0,
            strf("%.1f core cycles per ring word let the channels catch up during the search (run with --core-ps 3700)",
                 cycles_per_word));
  Bench bench(env, gen_config(env));
  add_sky(env, bench);
  bench.bring_up();
  bench.run_to(16 * 4400);

  // The most lagging start is armed first, so that its code prime comes first
  uint64_t wr = env.ring_wr_word();
  std::vector<uint64_t> samples;
  for (int ch = 0; ch < 64; ch++) samples.push_back(16 * (wr - 3600 + 56 * uint64_t(ch)) + env.rand(16));
  bench.hold(samples.front());
  for (int ch = 0; ch < 64; ch++) {
    chb::ChannelConfig cfg;
    cfg.set_gps_ca(sky_prn(ch % kVisible));
    bench.config_channel(ch, cfg);
    expect_outcome(env, bench.command(bench.start_for(ch, ch % kVisible, samples[ch], 1)), chb::kAccepted,
                   "start in the past");
  }
  bench.release(samples.front());
  env.wr(CHB_STAT_CTRL, CHB_STAT_CTRL_CLEAR);
  env.wr(CHB_IRQ_STATUS, CHB_IRQ_CHAN_OVERRUN);
  env.check(env.rd(CHB_RING_OVERRUNS) == 0, "RING_OVERRUNS not zero before the search");

  // The capture starts a few words inside the oldest word the start rule allows, because the
  // writer moves while the start is judged
  AcqDriver acq(bench);
  chb::AcqRequest q = acq.gps(sky_prn(0), 0, 0, 64, 0.0);
  q.conf_n = 0;
  q.c0 = 16 * (env.ring_wr_word() - 4096 + 72 + 3);
  env.check(acq.start(q, "loaded search") == chb::kAcqAccepted, "loaded search refused");
  unsigned updates = 0;
  uint64_t limit = env.sim().core_cycle() + 4000000;
  while ((env.rd(chb::acq_reg::kStatus) & chb::acq_reg::kStatusBusy) && env.sim().core_cycle() < limit) {
    bench.run_cycles(2000 + env.rand(6000));
    updates += random_updates(env, bench, 2);
  }
  Occupancy o = read_occupancy(env);
  acq.wait_done(1, "loaded search");
  AcqOutcome out = acq.check_result("loaded search", chb::kAcqErrNone);
  acq.expect_found(q, out, 0, "loaded search");
  std::printf("loaded search: %s, RING_OVERRUNS %u\n", describe(out).c_str(), env.rd(CHB_RING_OVERRUNS));
  std::printf("occupancy %.2f%% (%u busy of %u cycles) at %.1f cycles per ring word\n", 100 * o.fraction(), o.busy,
              o.cycles, cycles_per_word);
  env.check(o.fraction() >= 0.999, strf("occupancy %.2f%% during the search, the correlator was not fully loaded",
                                        100 * o.fraction()));

  check_no_channel_overrun(env);
  bench.finish();
  env.note(strf("%u updates, %llu dumps checked", updates, (unsigned long long)bench.dumps_checked()));
}

// The writer overtakes the acquisition reader on the reader's own rate. At a core period near
// 81 ns a ring word is written every three core cycles, and the reader takes at most one every
// four, so a capture that starts near the oldest legal word is lost before it is read. Two
// channels track on the same stream meanwhile.
TB_TEST(acq_reader_overrun, seed_acq_reader_overrun, true)
{
  const int tracked = 2;
  double cycles_per_word = 16.0 * double(env.options().clocks.smp_ps) / double(env.options().clocks.core_ps);
  env.check(cycles_per_word < 3.5,
            strf("%.2f core cycles per ring word let the reader keep up (run with --core-ps 81000)", cycles_per_word));
  Bench bench(env, gen_config(env));
  add_sky(env, bench);
  bench.bring_up();
  bench.run_to(4000);

  bench.set_epochs(epochs_1ms(env, bench.now() + 12000), true);
  uint64_t base = bench.now() + 8000;
  bench.hold(base);
  for (int ch = 0; ch < tracked; ch++) {
    bench.config_ca(ch, sky_prn(ch));
    expect_outcome(env, issue(bench, bench.start_for(ch, size_t(ch), base + env.rand(1024), 1)), chb::kAccepted,
                   "start");
  }
  bench.release(base);
  bench.run_to(16 * 4400);
  env.wr(CHB_STAT_CTRL, CHB_STAT_CTRL_CLEAR);
  env.wr(CHB_IRQ_STATUS, CHB_IRQ_CHAN_OVERRUN);
  env.check(env.rd(CHB_RING_OVERRUNS) == 0, "RING_OVERRUNS not zero before the search");

  // Lead for the writer's progress while the start is written. The request writes are timed
  // once and scaled to the accesses of the driver's start up to ACQ_CTRL.start (27).
  AcqDriver acq(bench);
  chb::AcqRequest q = acq.gps(sky_prn(0), 0, 0, 8, 0.0);
  q.conf_n = 0;
  uint64_t before = env.sim().core_cycle();
  acq.write_request(q);
  double start_cycles = double(env.sim().core_cycle() - before) * 27.0 / 18.0;
  uint64_t lead = uint64_t(std::ceil(start_cycles / cycles_per_word)) + 3;
  q.c0 = 16 * (env.ring_wr_word() + lead - 4096 + 72);
  env.check(acq.start(q, "search near the oldest word") == chb::kAcqAccepted, "search near the oldest word refused");
  uint64_t wr_after = env.ring_wr_word();

  // Words left before the writer reaches the first word of the capture. The start rule leaves at
  // least 72, and the writer positions read around the start bound it.
  uint64_t first = q.c0 / 16;
  double slack_min = std::max(72.0, double(first + 4096) - double(wr_after));
  double slack_max = double(first + 4096) - double(acq.start_wr_word());
  // A reader at its full rate loses word first + j once 4j cycles exceed (slack + j) words of
  // the writer, so the capture is lost after slack / (4 / cycles_per_word - 1) words. A slower
  // reader only fails earlier.
  double lost_after = slack_max / (4.0 / cycles_per_word - 1.0);
  uint64_t stored = acq.start_wr_word() - first;
  env.check(cycles_per_word < 4.0 && lost_after < double(stored),
            strf("the reader can keep up: lost after %.0f words of %llu stored", lost_after, (unsigned long long)stored));
  std::printf("capture from word %llu, %.0f to %.0f words inside the ring at the start, %.3f cycles per word\n",
              (unsigned long long)first, slack_min, slack_max, cycles_per_word);
  std::printf("a reader at full rate is overtaken after %.0f words, %.0f cycles\n", lost_after, 4.0 * lost_after);

  uint64_t limit = env.sim().core_cycle() + 400000;
  while ((env.rd(chb::acq_reg::kStatus) & chb::acq_reg::kStatusBusy) && env.sim().core_cycle() < limit)
    bench.run_cycles(200);
  acq.wait_done(1, "search near the oldest word");
  uint32_t irq = env.rd(CHB_IRQ_STATUS);
  uint32_t status = env.rd(chb::acq_reg::kStatus);
  env.check((irq & CHB_IRQ_ACQ_ERROR) && !(irq & CHB_IRQ_ACQ_DONE), strf("IRQ_STATUS 0x%08x after the overrun", irq));
  env.check(chb::acq_reg::status_error(status) == chb::kAcqErrOverrun && (status & chb::acq_reg::kStatusDone) &&
                !(status & chb::acq_reg::kStatusBusy) && !(status & chb::acq_reg::kStatusDetected),
            strf("ACQ_STATUS 0x%08x after the overrun", status));

  // The record against the model with the overrun end, so every search field is zero
  AcqOutcome out = acq.check_result("search near the oldest word", chb::kAcqErrOverrun);
  uint32_t overruns = env.rd(CHB_RING_OVERRUNS);
  std::printf("search near the oldest word: %s, ACQ_STATUS 0x%08x, RING_OVERRUNS %u\n", describe(out).c_str(), status,
              overruns);
  env.check(overruns >= 1, "RING_OVERRUNS zero after the overrun");
  env.check(double(out.acq_cycles) >= (slack_min - 1.0) * cycles_per_word,
            strf("ACQ_CYCLES %u, before the writer could reach the capture (%.0f cycles)", out.acq_cycles,
                 (slack_min - 1.0) * cycles_per_word));
  env.check(out.acq_cycles < 4 * stored,
            strf("ACQ_CYCLES %u, enough for the whole stored part of the capture", out.acq_cycles));

  // A capture 300 words behind the writer is read in time. The reader may fall to one word in
  // 5.8 cycles before the writer overtakes it.
  chb::AcqRequest late = acq.gps(sky_prn(0), acq.behind(300), 0, 8, 0.0);
  late.conf_n = 0;
  late.dopp_start = int32_t(acq.dopp_word(bench.gen.doppler(0, double(late.c0)), late.dec_step) -
                            int64_t(late.dopp_count / 2) * late.dopp_step);
  AcqOutcome found = acq.search(late, "search 300 words behind");
  acq.expect_found(late, found, 0, "search 300 words behind");
  std::printf("search 300 words behind: %s\n", describe(found).c_str());

  // Tracking goes on with updates, and no further read fails
  unsigned updates = 0;
  uint64_t end = bench.now() + run_samples(env, 4.0);
  while (bench.now() < end) {
    bench.run_cycles(400 + env.rand(1200));
    for (int ch = 0; ch < tracked; ch++) {
      uint64_t at = bench.now() + 2000 + env.rand(4000);
      if (issue(bench, jittered_update(bench, ch, size_t(ch), at)) == chb::kAccepted) updates++;
    }
  }
  Occupancy o = read_occupancy(env);
  std::printf("occupancy %.2f%% (%u busy of %u cycles), %u runs\n", 100 * o.fraction(), o.busy, o.cycles, o.runs);
  check_no_channel_overrun(env);
  env.check(env.rd(CHB_RING_OVERRUNS) == overruns,
            strf("RING_OVERRUNS went from %u to %u after the search", overruns, env.rd(CHB_RING_OVERRUNS)));
  bench.finish();
  env.check(bench.epochs_checked() > 0, "no epoch record checked");
  env.note(strf("%u updates, %llu dumps and %llu epochs checked", updates, (unsigned long long)bench.dumps_checked(),
                (unsigned long long)bench.epochs_checked()));
}
