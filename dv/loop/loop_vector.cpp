#include "loop_vector.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <ctime>
#include <memory>
#include <random>

#include "chb_loop.h"
#include "loop_engine.h"
#include "loop_nav.h"
#include "loop_sky.h"
#include "sky.h"

namespace loopsky {

namespace {

using chb::gen::Sky;

// CASES
struct VectorCase {
  const char* name;
  double weak_cn0;    // dB-Hz of satellite 0, or 0 for 40 to 45 dB-Hz on every satellite
  int blocked;        // satellite blocked, or -1
  double block_at;    // s after the first set
  double block_len;   // s
  int twin;           // satellite also tracked on a scalar channel, or -1
  uint64_t seed;
};

const VectorCase kVectorCases[] = {
    {"vector_track", 0.0, -1, 0.0, 0.0, -1, 0x7EC70001},
    {"vector_blockage", 0.0, 2, 0.8, 0.3, 2, 0x7EC70002},
    {"vector_weak", 27.0, -1, 0.0, 0.0, 0, 0x7EC70003},
};

constexpr int kSatellites = 8;
constexpr int kTwinChannel = 8;
constexpr uint32_t kIntLen = 10;
constexpr double kT = 0.01;
constexpr uint32_t kDelay = 1024;
constexpr double kLeadIn = 0.5;    // s of scalar tracking before the first set
constexpr double kVectorRun = 2.0; // s of vector tracking
constexpr double kSpacing = 0.25;  // chips, E to P
constexpr double kPllHz = 10.0;
constexpr double kDllHz = 2.0;
constexpr double kLatency = 0.0005; // s from the newest dump to TIME_NOW at a commit

// Targets
constexpr double kTrackCode = 0.05;  // chips
constexpr double kBlockCode = 0.1;   // chips
constexpr int kRelockDumps = 20;

// A level turn at 60 m/s entered when vector tracking starts, at 2 g after 0.3 s, and a
// drifting receiver clock. The scalar loops pull in on the straight, because the first dump
// loads no frequency rate and a 10 Hz PLL would slip on a Doppler ramp of 100 Hz/s.
chb::gen::Receiver turning_receiver()
{
  chb::gen::Receiver rx;
  rx.velocity = chb::gen::Vec3{0.0, 60.0, 0.0};
  rx.accel = 2.0 * 9.80665;
  rx.accel_heading = M_PI;
  rx.turn_rate = rx.accel / 60.0;
  rx.onset = kLeadIn;
  rx.ramp = 0.3;
  rx.clock_bias = 1500.0;
  rx.clock_drift = 45.0;
  rx.drift_rate = 0.4;
  return rx;
}

// Per-channel record of a run
struct Trace {
  struct Point {
    double t;    // s, end of the integration
    double code; // chips, replica minus signal
    bool phase_lock, set_used, stale;
  };
  std::vector<Point> points;
};

struct Figures {
  double max_code = 0.0, rms_code = 0.0;
  int unlocked = 0, dumps = 0, used = 0, stale = 0;
};

Figures figures(const Trace& trace, double from, double to)
{
  Figures f;
  double sum2 = 0.0;
  for (const Trace::Point& p : trace.points) {
    if (p.t < from || p.t >= to) continue;
    f.dumps++;
    f.max_code = std::max(f.max_code, std::fabs(p.code));
    sum2 += p.code * p.code;
    f.unlocked += !p.phase_lock;
    f.used += p.set_used;
    f.stale += p.stale;
  }
  f.rms_code = f.dumps ? std::sqrt(sum2 / f.dumps) : 0.0;
  return f;
}

// Dumps after the first one that starts with the signal back until phase lock is set again
int relock_dumps(const Trace& trace, double end)
{
  int count = 0;
  for (size_t k = 1; k < trace.points.size(); k++) {
    if (trace.points[k - 1].t < end) continue;
    count++;
    if (trace.points[k].phase_lock) return count;
  }
  return -1;
}

// SETS
// The host waits for each sweep to end and for the design to free its retired sets, so that
// the model takes every set at the same point of the dump stream.
class SetKeeper {
 public:
  SetKeeper(Engine& engine, chb::LoopEngine& model) : engine_(engine), model_(model) {}

  unsigned errors = 0;

  void sync(const Block& block)
  {
    VecWait vec = wait_vec_status(engine_, model_, block);
    if (vec.busy) error("VEC_STATUS.busy set long after the last commit");
    if (!vec.freed) error("VEC_STATUS.held differs from the sets the model holds once the retired are freed");
  }

  // Writes S, judges the commit in the model with the outcome the design gives, and returns it
  uint32_t commit(uint64_t s, const Block& block)
  {
    chb::VecCommitContext ctx;
    ctx.time_valid = block.time_valid;
    ctx.time_now_min = ctx.time_now_max = block.time_now & chb::kIndexMask;
    for (int ch = 0; ch < 64; ch++) ctx.generation[ch] = block.gen[ch];
    for (uint32_t addr : {0x0C48u, 0x0C4Cu}) {
      uint32_t value = addr == 0x0C48 ? uint32_t(s) : uint32_t((s >> 32) & 0xFFFF);
      engine_.write(addr, value);
      model_.write(addr, value);
    }
    uint32_t seen = engine_.read(0x0C40) >> 4;
    if (!model_.vec_commit(s & chb::kIndexMask, ctx, seen)) error("commit outcome not allowed by the model");
    sync(block);
    return seen;
  }

 private:
  void error(const char* what)
  {
    if (errors++ < 4) std::printf("%s\n", what);
  }

  Engine& engine_;
  chb::LoopEngine& model_;
};

// RUN
int run(const VectorCase& vc, Engine& engine, uint64_t seed)
{
  std::clock_t cpu_start = std::clock();
  const Band band;
  const uint32_t coef_a = chb::loop_coef(1.0 / 1540.0);

  auto sky = std::make_shared<Sky>(turning_receiver(), Sky::spread(kSatellites, vc.seed));
  std::vector<double> cn0(kSatellites);
  for (int k = 0; k < kSatellites; k++) cn0[k] = vc.weak_cn0 > 0 ? (k == 0 ? vc.weak_cn0 : 45.0) : 40.0 + 5.0 * k / 7.0;

  // Loop settings: the FLL on for its discriminator alone, and a first-order 2 Hz DLL aided by
  // the carrier. Scalar channels have a third-order 10 Hz PLL. Vector channels have a
  // second-order one, because the prediction carries the dynamics, and a third order's rate
  // integrator walks further on noise while a signal is blocked.
  chb::LoopEngine model;
  model.set_delay(kDelay);
  engine.set_delay(kDelay);
  auto both = [&](uint32_t addr, uint32_t value) {
    engine.write(addr, value);
    model.write(addr, value);
  };
  struct Settings {
    uint32_t cfg;
    std::array<uint32_t, 8> k;
  };
  auto settings_for = [&](int order, double bn) {
    Settings st{};
    st.cfg = (order == 3 ? 3u : 2u) | (1u << 2) | (1u << 3) | (10u << 8) | (5u << 12) | (1u << 16);
    if (order == 3) {
      double wn = bn / 0.7845;
      st.k[chb::kC0] = chb::loop_coef(2.4 * wn * 65536.0 / band.fs);
      st.k[chb::kC1] = chb::loop_coef(1.1 * wn * wn * kT * 65536.0 / band.fs);
      st.k[chb::kC2] = chb::loop_coef(wn * wn * wn * kT * kT * 65536.0 / band.fs);
    } else {
      double wn = bn * 8.0 * 0.707 / (1.0 + 4.0 * 0.707 * 0.707);
      st.k[chb::kC0] = chb::loop_coef(2.0 * 0.707 * wn * 65536.0 / band.fs);
      st.k[chb::kC1] = chb::loop_coef(wn * wn * kT * 65536.0 / band.fs);
    }
    st.k[chb::kD0] = chb::loop_coef(-4.0 * kDllHz / (1.0 + 2.0 * kDllHz * kT) * 4294967296.0 / (band.fs * 8192.0));
    st.k[chb::kAid] = coef_a;
    return st;
  };
  const Settings scalar_loops = settings_for(3, kPllHz);
  const Settings vector_loops = settings_for(2, kPllHz);
  // Phase lock after 8 passes of 1/16 cycle, code lock above 20 dB-Hz
  both(0x0C00, 0x1000u | (8u << 16) | (16u << 24));
  both(0x0C04, (5u << 16) | (20u << 8));

  const double first_set = kLeadIn;
  const double end = kLeadIn + kVectorRun;
  if (vc.blocked >= 0) sky->block(size_t(vc.blocked), first_set + vc.block_at, first_set + vc.block_at + vc.block_len);

  std::mt19937_64 rng(seed ^ vc.seed);
  std::uniform_real_distribution<double> uni(-1.0, 1.0);
  std::vector<SkyChannel> chans;
  std::vector<size_t> sat_of;
  Block block;
  int channels = kSatellites + (vc.twin >= 0 ? 1 : 0);
  for (int ch = 0; ch < channels; ch++) {
    size_t sat = ch < kSatellites ? size_t(ch) : size_t(vc.twin);
    Statistics stats;
    stats.cn0_dbhz = cn0[sat];
    stats.spacing = kSpacing;
    Handoff start;
    start.sample = 1000000 + uint64_t(ch) * 977;
    start.code = 0.05 * uni(rng);
    start.freq = 3.0 * uni(rng);
    start.phase = 0.1 * uni(rng);
    chans.emplace_back(ch, sky, sat, stats, band, start, kIntLen, kDelay, seed * 1000003ull + uint64_t(ch));
    sat_of.push_back(sat);
    const Settings& st = ch < kSatellites ? vector_loops : scalar_loops;
    both(0x0800 + 0x10 * ch, st.cfg);
    for (int w = 0; w < 8; w++) both(0x1000 + 0x20 * ch + 4 * w, st.k[w]);
    block.vec_mode[ch] = ch < kSatellites ? 2 : 0;
    block.gen[ch] = 1;
    model.set_vec_mode(ch, block.vec_mode[ch]);
  }
  block.time_valid = true;
  block.progress_vld = true;
  engine.set_block(block);

  // The filter starts from a scalar fix with a few metres and a few tenths of m/s of error
  NavState start;
  chb::gen::Kinematics truth = sky->receiver(0.0);
  start.position = truth.position + chb::gen::Vec3{12.0, -8.0, 20.0};
  start.velocity = truth.velocity + chb::gen::Vec3{0.3, -0.2, 0.1};
  start.bias = sky->clock_bias(0.0) + 25.0;
  start.drift = sky->clock_drift(0.0) - 0.5;
  NavSettings settings;
  NavFilter nav(sky, start, settings);
  for (int ch = 0; ch < kSatellites; ch++) {
    NavChannel nc;
    nc.channel = ch;
    nc.satellite = size_t(ch);
    nc.band = band;
    nc.spacing = kSpacing;
    nav.add(nc);
  }

  // Rows from the first fix before the starts, as the host order of the interface has it
  nav.solve(0.0, 0);
  for (const auto& w : nav.row_writes()) both(w.first, w.second);
  SetKeeper sets(engine, model);

  std::vector<Trace> traces(channels);
  struct Held {
    uint64_t s;
    std::vector<GeometryRow> rows;
    CommonState common;
  };
  std::vector<Held> held;
  unsigned refused = 0, mismatches = 0, commits = 0, losses = 0, differences = 0;
  double pred2 = 0.0, pred_max = 0.0, vel2 = 0.0;
  uint64_t pred_count = 0, vel_count = 0;
  double next_solve = 0.02;
  while (true) {
    std::vector<chb::Dump> dumps;
    for (SkyChannel& c : chans) dumps.push_back(c.next());
    uint64_t newest = 0, progress = ~0ull;
    for (const chb::Dump& d : dumps) {
      newest = std::max(newest, d.epoch_sample);
      progress = std::min(progress, d.epoch_sample);
    }
    if (double(newest) / band.fs >= end) break;

    std::vector<Arm> arms;
    std::vector<std::vector<uint64_t>> records;
    engine.run(dumps, arms, records);
    if (arms.size() != dumps.size() || records.size() != dumps.size()) {
      std::printf("FAIL: %zu arms and %zu records for %zu dumps\n", arms.size(), records.size(), dumps.size());
      return 1;
    }
    for (int ch = 0; ch < channels; ch++) {
      const chb::Dump& d = dumps[ch];
      chb::LoopRecord rec = model.process(d);
      std::vector<uint64_t> want = chb::loop_record(rec, 0);
      const std::vector<uint64_t>& words = records[ch];
      const Arm& a = arms[ch];

      // Arm and record against the model, the ring sequence left out
      bool same = a.chan == rec.channel && a.op == 3 && a.idx == rec.update_sample && a.carr_rate == rec.carr_rate &&
                  a.code_rate == rec.code_rate && !a.set_int && !a.restart && a.gen == rec.generation &&
                  words.size() == 4;
      for (size_t w = 0; same && w < 4; w++) {
        uint64_t mask = w == 0 ? ~(0xFFFFull << 32) : ~0ull;
        same = (words[w] & mask) == (want[w] & mask);
      }
      if (!same && differences++ < 8) {
        std::printf("channel %d at %llu: arm ch %d at %llu rates %d %u, model %llu rates %d %u\n", ch,
                    (unsigned long long)d.epoch_sample, a.chan, (unsigned long long)a.idx, a.carr_rate, a.code_rate,
                    (unsigned long long)rec.update_sample, rec.carr_rate, rec.code_rate);
        for (size_t w = 0; w < words.size() && w < 4; w++)
          std::printf("  record word %zu 0x%016llx, model 0x%016llx\n", w, (unsigned long long)words[w],
                      (unsigned long long)want[w]);
      }

      // The loop closes through what the engine armed
      chans[a.chan & 63].arm(a.carr_rate, a.code_rate);
      losses += rec.lock_lost;
      if (ch < kSatellites) nav.take(d, words);
      LoopFields f = decode_loop(words);
      double t = double(d.epoch_sample) / band.fs;
      traces[ch].points.push_back(Trace::Point{t, chans[ch].last_code_error(), f.phase_lock, f.set_used, f.stale});

      // The host's own sweep and prediction of the set in force, against the Doppler at Y
      if (f.set_used && !held.empty()) {
        const Held* set = nullptr;
        for (const Held& h : held)
          if (chb::index_diff(rec.update_sample, h.s) >= 0) set = &h;
        if (set) {
          int64_t rate = predict(set->rows[ch], set->common, coef_a, rec.update_sample, set->s).first;
          double error = double(rate) / 18446744073709551616.0 * band.fs - chans[ch].doppler(double(rec.update_sample));
          pred2 += error * error;
          pred_max = std::max(pred_max, std::fabs(error));
          pred_count++;
        }
      }
    }
    block.progress_min = (2 * progress) & chb::kIndexMask;
    engine.set_block(block);
    sets.sync(block);

    // A solution and a set every period, with S a few milliseconds past the newest dump
    double now = double(newest) / band.fs;
    if (now >= next_solve) {
      next_solve += settings.period;
      uint64_t s = newest + uint64_t(settings.lead * band.fs);
      nav.solve(now, s);
      if (now >= first_set) {
        chb::gen::Vec3 dv = nav.state().velocity - sky->receiver(now).velocity;
        vel2 += chb::gen::dot(dv, dv);
        vel_count++;
        for (const auto& w : nav.commit_writes(s))
          if (w.first != 0x0C48 && w.first != 0x0C4C) both(w.first, w.second);
        block.time_now = newest + uint64_t(kLatency * band.fs);
        engine.set_block(block);
        uint32_t result = sets.commit(s, block);
        commits++;
        if (result != 0) {
          if (refused++ < 4) std::printf("commit at %llu refused with %u\n", (unsigned long long)s, result);
        } else {
          held.push_back(Held{s, nav.rows(), nav.common()});
          if (held.size() > 4) held.erase(held.begin());
          // The model's prediction from the new set against the host's own arithmetic
          uint64_t y = s + 100000;
          for (int ch = 0; ch < kSatellites; ch++) {
            chb::VecPrediction expect = model.vec_predict(ch, 1, 0, y);
            auto mine = predict(nav.rows()[ch], nav.common(), coef_a, y, s);
            if ((!expect.usable || expect.carr != mine.first || expect.code != mine.second) && mismatches++ < 4)
              std::printf("channel %d: model predicts %lld %lld, host %lld %lld\n", ch, (long long)expect.carr,
                          (long long)expect.code, (long long)mine.first, (long long)mine.second);
          }
        }
      }
    }
  }

  // FIGURES
  double cpu = double(std::clock() - cpu_start) / CLOCKS_PER_SEC;
  std::printf("%s: loop closed through the %s, %d channels, %.1f s scalar then %.1f s vector, %llu engine cycles\n",
              vc.name, engine.cycles() ? "design" : "model's loop engine", channels, kLeadIn, kVectorRun,
              (unsigned long long)engine.cycles());
  bool pass = refused == 0 && mismatches == 0 && commits > 0 && differences == 0 && sets.errors == 0;
  double worst_code = 0.0;
  int unlocked = 0;
  for (int ch = 0; ch < channels; ch++) {
    Figures f = figures(traces[ch], first_set, end);
    std::printf("  channel %d satellite %zu %.1f dB-Hz %s: code error max %.4f rms %.4f chips, %d of %d dumps "
                "without phase lock, %d with a set, %d stale\n",
                ch, sat_of[ch], cn0[sat_of[ch]], ch < kSatellites ? "vector" : "scalar", f.max_code, f.rms_code,
                f.unlocked, f.dumps, f.used, f.stale);
    if (ch < kSatellites && int(sat_of[ch]) != vc.blocked) {
      worst_code = std::max(worst_code, f.max_code);
      unlocked += f.unlocked;
      if (f.used < f.dumps - 1) pass = false;
    }
  }
  std::printf("  navigation: velocity error rms %.3f m/s, predicted carrier rate against the Doppler at Y rms %.3f "
              "max %.3f Hz over %llu vector updates\n",
              vel_count ? std::sqrt(vel2 / vel_count) : 0.0, pred_count ? std::sqrt(pred2 / pred_count) : 0.0, pred_max,
              (unsigned long long)pred_count);
  std::printf("  %u commits, %u refused, %u predictions unlike the host's arithmetic, %u lock losses, %u arms or "
              "records unlike the model, %u set mismatches\n",
              commits, refused, mismatches, losses, differences, sets.errors);

  if (vc.blocked < 0 && vc.weak_cn0 == 0.0) {
    bool ok = worst_code <= kTrackCode && unlocked == 0;
    std::printf("  every vector channel: code error max %.4f chips (limit %.2f), %d dumps without phase lock (limit "
                "0)\n",
                worst_code, kTrackCode, unlocked);
    pass = pass && ok;
  }
  if (vc.blocked >= 0) {
    double from = first_set + vc.block_at, to = from + vc.block_len;
    for (int ch = 0; ch < channels; ch++) {
      if (int(sat_of[ch]) != vc.blocked) continue;
      Figures during = figures(traces[ch], from, to + kT);
      int relock = relock_dumps(traces[ch], to);
      bool is_vector = ch < kSatellites;
      std::printf("  %s channel %d, blocked %.2f to %.2f s: code error max %.4f chips through the blockage (limit "
                  "%.2f), phase lock %s\n",
                  is_vector ? "vector" : "scalar", ch, from, to, during.max_code, kBlockCode,
                  relock < 0 ? "not back by the end of the run" : (std::to_string(relock) + " dumps after its end (limit " +
                                                                    std::to_string(kRelockDumps) + ")").c_str());
      if (is_vector) pass = pass && during.max_code <= kBlockCode && relock >= 0 && relock <= kRelockDumps;
    }
  }
  if (vc.weak_cn0 > 0) {
    Figures vec = figures(traces[0], first_set, end), sca = figures(traces[kTwinChannel], first_set, end);
    std::printf("  %.0f dB-Hz satellite: code error rms %.4f chips in vector mode, %.4f chips in scalar mode\n",
                vc.weak_cn0, vec.rms_code, sca.rms_code);
  }
  std::printf("  cpu %.2f s\n", cpu);
  std::printf("%s %s\n", pass ? "PASS" : "FAIL", vc.name);
  return pass ? 0 : 1;
}

}  // namespace

std::vector<std::string> vector_cases()
{
  std::vector<std::string> names;
  for (const VectorCase& c : kVectorCases) names.push_back(c.name);
  return names;
}

bool is_vector_case(const std::string& name)
{
  for (const VectorCase& c : kVectorCases)
    if (name == c.name) return true;
  return false;
}

int run_vector_case(const std::string& name, Engine& engine, uint64_t seed)
{
  for (const VectorCase& c : kVectorCases)
    if (name == c.name) return run(c, engine, seed);
  return 2;
}

}  // namespace loopsky
