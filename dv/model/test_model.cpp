#include <algorithm>
#include <cinttypes>
#include <climits>
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>

#include "../gen/siggen.h"
#include "chb_acq.h"
#include "chb_loop.h"
#include "chb_model.h"

using namespace chb;

namespace {

int passed = 0;
int failed = 0;

void check(bool ok, const std::string& name, const std::string& detail = "") {
  if (ok) {
    ++passed;
    if (std::getenv("VERBOSE")) std::printf("ok   %s %s\n", name.c_str(), detail.c_str());
  } else {
    ++failed;
    std::printf("FAIL %s %s\n", name.c_str(), detail.c_str());
  }
}

std::string fmt(const char* f, double a = 0, double b = 0, double c = 0) {
  char buf[256];
  std::snprintf(buf, sizeof buf, f, a, b, c);
  return buf;
}

JudgeContext running_context(uint64_t wr_word) {
  JudgeContext ctx;
  ctx.ring_wr_word_min = wr_word;
  ctx.ring_wr_word_max = wr_word;
  return ctx;
}

Command start_command(int ch, uint64_t idx, uint32_t length = 1023) {
  Command c;
  c.op = kOpStart;
  c.channel = ch;
  c.idx = idx;
  c.code_len = length;
  c.code_rate = 67108864;  // 1/64 chip per sample
  c.int_len = 1;
  c.sec_len = 1;
  return c;
}

// CODES

void test_ca_codes() {
  ChannelConfig cfg;
  cfg.set_gps_ca(1);
  std::vector<uint8_t> prn1 = gold_code(cfg, 1023);
  std::string first;
  for (int x = 0; x < 10; ++x) first += char('0' + prn1[x]);
  check(first == "1100100000", "ca_prn1_first_chips", first);

  for (int prn = 1; prn <= 32; ++prn) {
    cfg.set_gps_ca(prn);
    std::vector<uint8_t> a = gold_code(cfg, 1023);
    std::vector<uint8_t> ref = gen::SigGen::ca_code(prn);
    check(a == ref, "ca_matches_generator", fmt("prn %g", prn));
    bool lobes = true;
    int peak = 0;
    for (int lag = 0; lag < 1023; ++lag) {
      int sum = 0;
      for (int x = 0; x < 1023; ++x) sum += (a[x] ^ a[(x + lag) % 1023]) ? -1 : 1;
      if (lag == 0)
        peak = sum;
      else if (sum != -65 && sum != -1 && sum != 63)
        lobes = false;
    }
    check(peak == 1023 && lobes, "ca_autocorrelation", fmt("prn %g peak %g", prn, peak));
  }
}

// XB code advances and initial XB states of PRN 1..4, I5 then Q5. Interface Specification,
// Navstar GPS Space Segment/User Segment L5 Interfaces, table of code phase assignments.
const uint32_t kL5Advance[2][4] = {{266, 365, 804, 1138}, {1701, 323, 5292, 2020}};
const char* const kL5Initial[2][4] = {
    {"0101011100100", "1100000110101", "0100000001000", "1011000100110"},
    {"1001011001100", "0100011110110", "1111000100011", "0011101101010"}};

std::string bit_string(const std::vector<uint8_t>& bits, size_t from, size_t count) {
  std::string s;
  for (size_t k = from; k < from + count && k < bits.size(); ++k) s += char('0' + bits[k]);
  return s;
}

void test_l5_codes() {
  for (int q = 0; q < 2; ++q) {
    bool pilot = q == 1;
    for (int prn = 1; prn <= 4; ++prn) {
      std::string name = fmt(pilot ? "Q5 prn %g" : "I5 prn %g", prn);
      std::string table = kL5Initial[q][prn - 1];
      std::string advanced = bit_string(gen::SigGen::l5_xb_advanced(kL5Advance[q][prn - 1]), 0, 13);
      check(advanced == table, "l5_xb_advance_matches_initial_state", name + " " + advanced);
      check(bit_string(gen::SigGen::l5_xb_initial(prn, pilot), 0, 13) == table, "l5_generator_initial_state", name);

      // XA starts at all ones, so the first 13 chips are XB's stages 13 down to 1, inverted
      std::string first;
      for (int k = 12; k >= 0; --k) first += table[k] == '1' ? '0' : '1';
      std::vector<uint8_t> chips = gen::SigGen::l5_code(prn, pilot);
      check(chips.size() == 10230 && bit_string(chips, 0, 13) == first, "l5_first_chips",
            name + " " + bit_string(chips, 0, 13));

      ChannelConfig cfg;
      cfg.set_gps_l5(prn, pilot);
      check(cfg.short_cycle == 8190 && gold_code(cfg, kL5Length) == chips, "l5_registers_match_generator", name);
      int ones = 0;
      for (uint8_t c : chips) ones += c;
      check(std::abs(ones - 5115) < 200, "l5_balance", fmt("%g ones", ones));
    }
  }
  std::string nh10 = bit_string(gen::SigGen::nh_code(false), 0, 20);
  std::string nh20 = bit_string(gen::SigGen::nh_code(true), 0, 30);
  check(nh10 == "0000110101" && nh20 == "00000100110101001110", "l5_neuman_hofman", nh10 + " " + nh20);

  // I5 and Q5 of one PRN are nearly orthogonal, a code with itself is not
  std::vector<uint8_t> i5 = gen::SigGen::l5_code(1, false);
  std::vector<uint8_t> q5 = gen::SigGen::l5_code(1, true);
  int worst = 0;
  for (int lag = 0; lag < 10230; lag += 37) {
    int sum = 0;
    for (int x = 0; x < 10230; ++x) sum += (i5[x] ^ q5[(x + lag) % 10230]) ? -1 : 1;
    worst = std::max(worst, std::abs(sum));
  }
  check(worst < 600, "l5_cross_correlation", fmt("worst %g", worst));
}

// G1 reloads at chip 0 and after every SC chips; SC of 0 or at least L has no effect
void test_short_cycle() {
  ChannelConfig cfg;
  cfg.set_gps_ca(5);
  cfg.g1_init = 0x2A5;
  std::vector<uint8_t> plain = gold_code(cfg, 1023);
  cfg.short_cycle = 1023;
  bool same = gold_code(cfg, 1023) == plain;
  cfg.short_cycle = 5000;
  same = same && gold_code(cfg, 1023) == plain;
  check(same, "short_cycle_off_at_length");

  for (uint32_t sc : {1u, 2u, 7u, 100u, 1022u}) {
    cfg.short_cycle = sc;
    std::vector<uint8_t> chips = gold_code(cfg, 1023);
    bool ok = true;
    for (uint32_t x = 0; x < 1023; ++x) {
      uint32_t s1 = cfg.g1_init, s2 = cfg.g2_init;
      for (uint32_t k = 0; k < x % sc; ++k) s1 = ((s1 << 1) | uint32_t(__builtin_parity(s1 & cfg.g1_fb))) & 0x3FFF;
      for (uint32_t k = 0; k < x; ++k) s2 = ((s2 << 1) | uint32_t(__builtin_parity(s2 & cfg.g2_fb))) & 0x3FFF;
      uint32_t want = uint32_t(__builtin_parity(s1 & cfg.g1_out) ^ __builtin_parity(s2 & cfg.g2_out));
      if (chips[x] != want) ok = false;
    }
    check(ok, "short_cycle_chips", fmt("SC %g", sc));
  }

  ChannelConfig reg;
  reg.write(0x00, 0x3FFF0001u | (1u << 3), true);
  check(reg.short_cycle == 0x3FFF && reg.read(0x00) == 0x3FFF0009u, "short_cycle_register");
}

void test_memory_code() {
  std::vector<uint32_t> ram(kCodeRamWords, 0);
  ram[100] = 0x80000001u;
  ram[101] = 0x2u;
  std::vector<uint8_t> c = memory_code(ram, 100, 64);
  check(c[0] == 1 && c[31] == 1 && c[33] == 1 && c[1] == 0 && c[32] == 0, "memory_code_bits");
}

// EPOCHS

void test_epoch_stepping() {
  EpochConfig cfg;  // 65,470 2/5 samples
  cfg.first = 1000;
  EpochStepper step(cfg);
  const uint64_t expect_steps[5] = {65470, 65470, 65471, 65470, 65471};
  bool ok = true;
  for (int k = 0; k < 5; ++k) {
    uint64_t before = step.sample();
    step.next();
    ok = ok && step.sample() - before == expect_steps[k];
  }
  check(ok && step.sample() == 1000 + 327352, "epoch_steps_65470_2_5");
  bool closed = true;
  EpochStepper walk(cfg);
  for (uint64_t k = 0; k < 200000; ++k) {
    if (walk.sample() != EpochStepper::sample_of(cfg, k)) closed = false;
    walk.next();
  }
  check(closed, "epoch_closed_form");
  check(EpochStepper::sample_of(cfg, 1000) == 1000 + 65470400, "epoch_one_second");
}

// FRONT END

void test_fe_basics() {
  check(FrontEnd::requant(16256, 512) == 7, "requant_full_scale");
  check(FrontEnd::requant(-16384, 512) == -8, "requant_negative_full_scale");
  check(FrontEnd::requant(1024, 512) == 1 && FrontEnd::requant(1023, 512) == 0, "requant_half_rounds_up");
  check(FrontEnd::if_cos(0) == 125 && FrontEnd::if_sin(0) == 25 && FrontEnd::if_cos(4) == -25, "if_table");

  FrontEnd fe;
  fe.start(false, 0);
  FeSettings s;
  s.dc_shift = 0;
  s.hist_log2 = 10;
  fe.schedule_apply(0, s);
  uint8_t b = fe.step(16, -32);  // u = 2048, -4096 at gain 512 gives 1, -2
  check(b == 0xE1, "ring_byte_packing", fmt("%g", b));
  for (int n = 1; n < 1024; ++n) fe.step(static_cast<int8_t>(n), static_cast<int8_t>(-n));
  check(fe.hist().size() == 1 && fe.hist()[0].seq == 1 && fe.hist()[0].last_sample == 1023, "hist_window");
  uint32_t total = 0;
  for (uint32_t c : fe.hist()[0].count) total += c;
  check(total == 2048, "hist_counts_both_components");

  // DC removal converges on a constant input
  FrontEnd dc;
  dc.start(false, 0);
  uint8_t last = 0;
  for (int n = 0; n < 20000; ++n) last = dc.step(100, -100);
  check(last == 0, "dc_removal_settles", fmt("%g", last));

  // settings take effect at their index, not before
  FrontEnd ap;
  ap.start(false, 0);
  FeSettings plain;
  plain.dc_shift = 0;
  ap.schedule_apply(0, plain);
  FeSettings g;
  g.gain = 4095;
  g.dc_shift = 0;
  ap.schedule_apply(64, g);
  bool ok = true;
  for (int n = 0; n < 128; ++n) {
    uint8_t v = ap.step(8, 0);
    int q = v & 15;
    if (n < 64 && n > 0 && q > 1) ok = false;
    if (n >= 64 && q != 4) ok = false;
  }
  check(ok, "fe_apply_index");

  check(ring_word_held(100, 4196) && !ring_word_held(99, 4196) && !ring_word_held(4196, 4196), "ring_held");
}

void test_real_if() {
  const uint64_t seed_real_if = 0x5eed0001;
  gen::GenConfig gc;
  gc.real_if = true;
  gc.if_hz = gc.fs / 2;  // a quarter of the input rate
  gc.noise_sigma = 2.0;
  gc.seed = seed_real_if;
  gen::SigGen gen(gc);
  gen::Tone tone;
  double delta = 1.0e6;
  tone.freq_hz = gc.if_hz + delta;
  tone.amplitude = 40.0;
  gen.add(tone);
  std::vector<gen::Edge> edges = gen.generate(8192);

  FrontEnd fe;
  fe.start(true, 0x40000000u);
  std::complex<double> up = 0, down = 0;
  for (size_t n = 0; n < edges.size(); ++n) {
    fe.step(edges[n].i, edges[n].q);
    if (n < 16) continue;
    std::complex<double> u(fe.last_u_i, fe.last_u_q);
    double w = 2.0 * M_PI * delta * static_cast<double>(n) / gc.fs;
    up += u * std::exp(std::complex<double>(0, -w));
    down += u * std::exp(std::complex<double>(0, w));
  }
  double ratio = std::abs(up) / std::max(1.0, std::abs(down));
  check(ratio > 100.0, "real_if_lands_at_baseband", fmt("ratio %g", ratio));
  double expect = 40.0 * 127.0 / 2.0 * (edges.size() - 16);
  double gain = std::abs(up) / expect;
  check(gain > 0.95 && gain < 1.05, "real_if_gain", fmt("gain %g", gain));
}

// TRACKING

struct TrackResult {
  std::vector<Dump> dumps;
  double amplitude_q = 0;
};

TrackResult track(const gen::GenConfig& gc, const gen::Satellite& sat, const ChannelConfig& cfg,
                  const std::vector<uint32_t>& ram, uint32_t length, uint32_t sec_len, uint64_t samples,
                  uint32_t gain) {
  gen::SigGen gen(gc);
  gen.add(sat);
  Model m(BuildConfig{1, false, false});
  m.fe_start(false, 0);
  FeSettings fs;
  fs.gain = gain;
  fs.dc_shift = 0;
  m.fe_apply(&fs, 0);
  for (uint32_t a = 0; a < ram.size(); ++a) m.write_code_ram(a, ram[a]);
  m.set_channel_config(5, cfg);
  for (const gen::Edge& e : gen.generate(samples)) m.fe_input(&e.i, &e.q);

  uint64_t start = 300;
  Command c = start_command(5, start, length);
  c.carr_phase = gen.carr_phase_word(0, start);
  c.carr_rate = gen.carr_rate_word(0, start);
  c.code_rate = gen.code_rate_word(0, start);
  c.code_phase = gen.code_phase_word(0, start, length);
  c.sec_len = sec_len;
  c.sec_index = static_cast<uint32_t>(std::floor(gen.code_phase(0, start) / length)) % sec_len;
  m.accept(c);
  m.advance_to(samples - 1);
  TrackResult r;
  r.dumps = m.take_dumps();
  r.amplitude_q = gen.amplitude(0) * 128.0 * gain / 1048576.0;
  return r;
}

void check_tracked(const TrackResult& r, const std::string& name, double spacing_chips) {
  if (r.dumps.size() < 2) {
    check(false, name, "no full integration");
    return;
  }
  const Dump& d = r.dumps[1];
  double samples = static_cast<double>(d.epoch_sample - r.dumps[0].epoch_sample);
  double expect = samples * r.amplitude_q * 2.1737;
  double p = d.acc[4];
  check(std::fabs(p / expect - 1.0) < 0.1, name + "_prompt",
        fmt("prompt %g expected %g q %g", p, expect, d.acc[5]));
  double e = d.acc[2], l = d.acc[6];
  double side = 1.0 - spacing_chips;
  check(std::fabs(e - l) < 0.06 * p && std::fabs((e + l) / (2 * p) - side) < 0.08, name + "_early_late",
        fmt("E %g L %g P %g", e, l, p));
  check(std::fabs(static_cast<double>(d.acc[10])) < 0.1 * p, name + "_noise_tap", fmt("%g", d.acc[10]));
  check(d.seq == 1 && !d.first && r.dumps[0].first, name + "_dump_flags");
}

void test_tracking_ca() {
  const uint64_t seed_track_ca = 0x7a11ca01;
  gen::GenConfig gc;
  gc.seed = seed_track_ca;
  gc.noise_sigma = 8.0;
  gen::Satellite sat;
  sat.prn = 7;
  sat.code_phase = 412.25;
  sat.carr_phase = 0.3;
  sat.doppler_hz = -2345.0;
  sat.cn0_dbhz = 56.0;
  ChannelConfig cfg;
  cfg.set_gps_ca(7);
  cfg.spacing = 16384;
  TrackResult r = track(gc, sat, cfg, {}, 1023, 1, 3 * 65470, 2048);
  check_tracked(r, "track_ca", 0.5);
}

void test_tracking_memory_boc() {
  const uint64_t seed_track_mem = 0x7a11b0c1;
  const uint64_t seed_mem_code = 0xc0de0001;
  gen::GenConfig gc;
  gc.seed = seed_track_mem;
  gc.noise_sigma = 8.0;
  gen::Satellite sat;
  sat.prn = 0;
  sat.chips = gen::SigGen::random_code(4092, seed_mem_code);
  sat.secondary = {0, 1, 1, 0, 1};
  sat.boc = true;
  sat.code_phase = 4092.0 * 3 + 1000.6;
  sat.doppler_hz = 1500.0;
  sat.cn0_dbhz = 56.0;
  std::vector<uint32_t> ram(kCodeRamWords, 0);
  for (uint32_t x = 0; x < 4092; ++x) ram[200 + x / 32] |= uint32_t(sat.chips[x]) << (x % 32);
  for (uint32_t j = 0; j < 5; ++j) ram[900] |= uint32_t(sat.secondary[j]) << j;
  ChannelConfig cfg;
  cfg.mode = 1;
  cfg.mem_base = 200;
  cfg.sec_en = true;
  cfg.sec_base = 900;
  cfg.boc_en = true;
  cfg.spacing = 3277;  // 0.1 chip
  TrackResult r = track(gc, sat, cfg, ram, 4092, 5, 3 * 261882, 2048);
  if (r.dumps.size() >= 2) {
    // BOC(1,1) triangle falls three times as fast as BPSK
    const Dump& d = r.dumps[1];
    double p = d.acc[4], e = d.acc[2], l = d.acc[6];
    double expect = (d.epoch_sample - r.dumps[0].epoch_sample) * r.amplitude_q * 2.1737;
    check(std::fabs(p / expect - 1.0) < 0.1, "track_boc_prompt", fmt("P %g expected %g", p, expect));
    check(std::fabs(e - l) < 0.06 * p && std::fabs((e + l) / (2 * p) - 0.7) < 0.08, "track_boc_early_late",
          fmt("E %g L %g P %g", e, l, p));
    check(d.sec_index == (r.dumps[0].sec_index + 1) % 5, "track_boc_secondary_index");
  } else {
    check(false, "track_boc", "no full integration");
  }
}

// A real-IF satellite through the front end, tracked at baseband. The
// half-band filter delays the output by one sample and the IF table sits
// half a step (1/32 cycle) ahead.
void test_tracking_real_if() {
  const uint64_t seed_track_if = 0x7a11f001;
  gen::GenConfig gc;
  gc.seed = seed_track_if;
  gc.real_if = true;
  gc.if_hz = gc.fs / 2;
  gc.noise_sigma = 8.0;
  gen::Satellite sat;
  sat.prn = 19;
  sat.code_phase = 77.7;
  sat.carr_phase = 0.6;
  sat.doppler_hz = 3210.0;
  sat.cn0_dbhz = 56.0;
  gen::SigGen gen(gc);
  gen.add(sat);

  Model m(BuildConfig{1, false, false});
  m.fe_start(true, 0x40000000u);
  FeSettings fs;
  fs.gain = 4095;
  fs.dc_shift = 0;
  m.fe_apply(&fs, 0);
  ChannelConfig cfg;
  cfg.set_gps_ca(19);
  m.set_channel_config(1, cfg);
  const uint64_t samples = 3 * 65470;
  for (const gen::Edge& e : gen.generate(samples)) m.fe_input(&e.i, &e.q);

  uint64_t start = 500;
  double truth = static_cast<double>(start) - 1.0;
  Command c = start_command(1, start, 1023);
  c.carr_phase = gen.carr_phase_word(0, truth) - (1u << 27);
  c.carr_rate = gen.carr_rate_word(0, truth);
  c.code_rate = gen.code_rate_word(0, truth);
  c.code_phase = gen.code_phase_word(0, truth, 1023);
  m.accept(c);
  m.advance_to(samples - 1);
  std::vector<Dump> d = m.take_dumps();
  if (d.size() < 2) {
    check(false, "track_real_if", "no full integration");
    return;
  }
  double amplitude_q = gen.amplitude(0) * 127.0 / 2.0 * 4095.0 / 1048576.0;
  double expect = (d[1].epoch_sample - d[0].epoch_sample) * amplitude_q * 2.1737;
  double p = d[1].acc[4], q = d[1].acc[5], e = d[1].acc[2], l = d[1].acc[6];
  check(std::fabs(p / expect - 1.0) < 0.12 && std::fabs(q) < 0.15 * p, "track_real_if_prompt",
        fmt("P %g Q %g expected %g", p, q, expect));
  check(std::fabs(e - l) < 0.08 * p, "track_real_if_early_late", fmt("E %g L %g", e, l));
}

// EXACT PHASES

void test_phase_sums() {
  const uint64_t seed_phase_wrap = 0x9a5e0001;
  std::mt19937_64 rng(seed_phase_wrap);
  Model m(BuildConfig{1, false, false});
  m.fe_start(false, 0);
  int8_t zero = 0;
  const uint64_t samples = 60000;
  for (uint64_t n = 0; n < samples; ++n) m.fe_input(&zero, &zero);
  EpochConfig ec;
  ec.first = 1000;
  ec.per_int = 7777;
  ec.num = 1;
  ec.den = 3;
  m.set_epochs(ec, true);

  ChannelConfig cfg;
  cfg.set_gps_ca(3);
  m.set_channel_config(9, cfg);
  Command c = start_command(9, 17, 1023);
  c.carr_phase = 0x00001000u;
  c.carr_rate = -123456789;
  c.code_phase = (uint64_t(1020) << 32) | 0x89ABCDEFu;
  c.code_rate = 0x3FFFFFFFu;
  c.sec_len = 7;
  c.sec_index = 5;
  m.accept(c);

  std::vector<Command> updates;
  uint64_t u = 17;
  for (int i = 0; i < 40; ++i) {
    u += 1 + rng() % 1500;
    Command up;
    up.op = kOpUpdate;
    up.channel = 9;
    up.idx = u;
    up.carr_rate = static_cast<int32_t>(rng()) / 4 - (1 << 29);
    up.code_rate = static_cast<uint32_t>(rng() % ((1u << 30) + 1));
    up.int_len = 1;
    m.accept(up);
    updates.push_back(up);
  }
  m.advance_to(samples - 1);

  // independent sums
  bool carrier_ok = true, code_ok = true, negative_seen = false;
  for (const auto& kv : m.epochs()) {
    const Epoch& e = kv.second;
    int64_t carr = static_cast<int64_t>(c.carr_phase);
    uint64_t code = c.code_phase;
    int32_t rc = c.carr_rate;
    uint32_t rp = c.code_rate;
    size_t next = 0;
    for (uint64_t n = c.idx; n < e.sample; ++n) {
      if (next < updates.size() && updates[next].idx == n) {
        rc = updates[next].carr_rate;
        rp = updates[next].code_rate;
        ++next;
      }
      carr += rc;
      code += rp;
    }
    const EpochEntry& x = e.entry[9];
    if (!x.valid || x.carr_phase != static_cast<uint64_t>(carr)) carrier_ok = false;
    if (static_cast<int32_t>(x.carr_phase >> 32) < 0) negative_seen = true;
    uint64_t unwrapped = x.code_phase + uint64_t(x.code_periods) * (uint64_t(1023) << 32);
    if (unwrapped != code || x.sec_index != (5 + x.code_periods) % 7) code_ok = false;
  }
  check(m.epochs().size() >= 7, "phase_epochs_latched", fmt("%g", m.epochs().size()));
  check(carrier_ok && negative_seen, "carrier_wrap_negative_exact");
  check(code_ok, "code_phase_exact");

  // dumps one to one with code epochs
  std::vector<Dump> dumps = m.take_dumps();
  ChannelView v = m.channel(9);
  check(dumps.size() == v.code_periods, "dumps_match_epochs", fmt("%g %g", dumps.size(), v.code_periods));
  bool seq_ok = true;
  for (size_t i = 0; i < dumps.size(); ++i)
    if (dumps[i].seq != i || dumps[i].code_periods != i + 1 || dumps[i].first != (i == 0)) seq_ok = false;
  check(seq_ok, "dump_sequence_fields");
}

// INTEGRATION CONTROL

void test_int_len_and_restart() {
  Model m(BuildConfig{1, false, false});
  m.fe_start(false, 0);
  int8_t one = 20;
  for (int n = 0; n < 40000; ++n) m.fe_input(&one, &one);
  ChannelConfig cfg;
  cfg.set_gps_ca(1);
  m.set_channel_config(0, cfg);
  Command c = start_command(0, 0, 1023);
  c.code_rate = 1u << 28;  // 1/16 chip per sample, period 16,368 samples... use L=64
  c.code_len = 64;         // period 1,024 samples
  c.int_len = 3;
  m.accept(c);
  Command up;
  up.op = kOpUpdate;
  up.channel = 0;
  up.idx = 5000;
  up.code_rate = 1u << 28;
  up.int_len = 2;
  up.set_int = true;
  up.restart = true;
  m.accept(up);
  m.advance_to(20000);
  std::vector<Dump> d = m.take_dumps();
  // epochs every 1,024 samples; restart at 5,000 counts 5,120 and 6,144
  bool ok = d.size() >= 3 && d[0].epoch_sample == 3072 && d[0].int_len == 3 && d[0].first &&
            d[1].epoch_sample == 6144 && d[1].restarted && d[1].int_len == 2 && !d[1].first &&
            d[2].epoch_sample == 8192 && !d[2].restarted;
  check(ok, "int_len_restart", d.size() >= 2 ? fmt("%g %g", d[0].epoch_sample, d[1].epoch_sample) : "");
}

void test_latch_validity() {
  Model m(BuildConfig{2, false, false});
  m.fe_start(false, 0);
  int8_t in[2] = {5, -5};
  for (int n = 0; n < 30000; ++n) m.fe_input(in, in);
  EpochConfig ec;
  ec.first = 10000;
  ec.per_int = 10000;
  ec.num = 0;
  ec.den = 1;
  m.set_epochs(ec, true);
  ChannelConfig cfg;
  cfg.set_gps_ca(2);
  for (int ch = 0; ch < 4; ++ch) m.set_channel_config(ch, cfg);
  Command a = start_command(0, 10000);  // starts at E
  Command b = start_command(1, 100);    // stopped at E
  Command c = start_command(2, 100);    // stopped just after E
  Command d = start_command(3, 10001);  // starts after E
  c.stream = 1;
  for (const Command& x : {a, b, c, d}) m.accept(x);
  Command stop;
  stop.op = kOpStop;
  stop.channel = 1;
  stop.idx = 10000;
  m.accept(stop);
  stop.channel = 2;
  stop.idx = 10001;
  m.accept(stop);

  // update on an epoch sample: the dump carries the new rates
  Command up;
  up.op = kOpUpdate;
  up.channel = 0;
  up.idx = 10000 + 65472;  // past the run; not applied
  m.accept(up);
  m.advance_to(29999);
  Epoch e;
  bool ok = m.epoch(0, e) && e.entry[0].valid && !e.entry[1].valid && e.entry[2].valid && !e.entry[3].valid &&
            e.entry[2].stream == 1 && e.valid_count() == 2;
  check(ok, "latch_validity");
  check(e.entry[0].code_phase == 0 && e.entry[0].code_periods == 0 && e.entry[0].carr_phase == 0,
        "latch_at_start_sample");
  check(m.epoch(1, e) && e.valid_count() == 2 && e.sample == 20000, "latch_second_epoch");
  check(fe_apply_index(0) == 64 && fe_apply_index(1) == 80 && fe_apply_index(16) == 80, "fe_apply_index");
}

// Epochs of 555 + 400 k opened through 2,155, then the enable cleared
EpochConfig reenable_settings() {
  EpochConfig ec;
  ec.first = 555;
  ec.per_int = 400;
  ec.num = 0;
  ec.den = 1;
  return ec;
}

void open_through_2155(Model& m) {
  m.fe_start(false, 0);
  int8_t in = 3;
  for (int n = 0; n < 6000; ++n) m.fe_input(&in, &in);
  m.set_epochs(reenable_settings(), true);
  m.open_epochs_through(2155);
  m.set_epochs(reenable_settings(), false);
}

// Setting the enable again while an epoch is open opens no epoch twice or out of order, and a
// stream break lets the new run's epochs start again from EPOCH_FIRST.
void test_epoch_reenable() {
  Model m(BuildConfig{1, false, false});
  open_through_2155(m);
  EpochConfig ec = reenable_settings();
  m.set_epochs(ec, true, 16 * 116);
  m.advance_to(3999);
  std::vector<uint64_t> samples, numbers;
  for (const auto& kv : m.epochs()) {
    samples.push_back(kv.second.sample);
    numbers.push_back(kv.second.k);
  }
  std::vector<uint64_t> want_samples = {555, 955, 1355, 1755, 2155, 2555, 2955, 3355, 3755};
  std::vector<uint64_t> want_numbers = {0, 1, 2, 3, 4, 5, 6, 7, 8};
  check(samples == want_samples && numbers == want_numbers, "epoch_reenable_same_settings");

  // New settings that put an earlier epoch behind the open one: skipped, and no number clash
  Model n(BuildConfig{1, false, false});
  open_through_2155(n);
  EpochConfig other = ec;
  other.first = 1900;
  other.per_int = 300;
  n.set_epochs(other, true, 16 * 116);
  n.advance_to(3999);
  samples.clear();
  numbers.clear();
  for (const auto& kv : n.epochs()) {
    samples.push_back(kv.second.sample);
    numbers.push_back(kv.second.k);
  }
  want_samples = {555, 955, 1355, 1755, 2155, 2200, 2500, 2800, 3100, 3400, 3700};
  want_numbers = {0, 1, 2, 3, 4, 1, 2, 3, 4, 5, 6};
  check(samples == want_samples && numbers == want_numbers, "epoch_reenable_new_settings");
  Epoch e;
  check(n.epoch(2, e) && e.sample == 2500, "epoch_latest_of_number");

  // After a break the new run opens from EPOCH_FIRST again
  n.stream_break();
  n.fe_start(false, 0);
  int8_t in = 3;
  for (int k = 0; k < 3000; ++k) n.fe_input(&in, &in);
  n.advance_to(2999);
  check(!n.epochs().empty() && n.epochs().begin()->second.sample == 1900 && n.epochs().begin()->second.k == 0,
        "epoch_restart_after_break");
}

// New settings whose first epoch lies after the open one but in its 16-sample block: that epoch
// is skipped without a number clash, and one in the next block opens.
void test_epoch_reenable_block() {
  auto run = [](uint64_t first) {
    Model m(BuildConfig{1, false, false});
    open_through_2155(m);
    EpochConfig other;
    other.first = first;
    other.per_int = 300;
    other.num = 1;
    other.den = 3;
    m.set_epochs(other, true, 16 * 116);
    m.advance_to(3999);
    std::vector<std::pair<uint64_t, uint64_t>> seen;
    for (const auto& kv : m.epochs()) seen.push_back({kv.second.sample, kv.second.k});
    return seen;
  };

  // 2,155 is lane 11 of block 134, which ends at 2,159
  std::vector<std::pair<uint64_t, uint64_t>> want = {{555, 0},  {955, 1},  {1355, 2}, {1755, 3}, {2155, 4},
                                                     {2457, 1}, {2757, 2}, {3058, 3}, {3358, 4}, {3658, 5},
                                                     {3959, 6}};
  check(run(2157) == want, "epoch_reenable_same_block");
  want = {{555, 0}, {955, 1}, {1355, 2}, {1755, 3}, {2155, 4}, {2459, 1}, {2759, 2}, {3060, 3}, {3360, 4},
          {3660, 5}, {3961, 6}};
  check(run(2159) == want, "epoch_reenable_block_end");
  want = {{555, 0}, {955, 1}, {1355, 2}, {1755, 3}, {2155, 4}, {2160, 0}, {2460, 1}, {2760, 2}, {3061, 3},
          {3361, 4}, {3661, 5}, {3962, 6}};
  check(run(2160) == want, "epoch_reenable_next_block");
}

// An epoch opens only while its word lies in the 2^41 words from the ring writer on. One 2^45
// samples or more ahead waits, and the model never opens it before it is reached.
void test_epoch_window() {
  const uint64_t window = kAheadWindow;
  auto may_open = [](uint64_t first, uint64_t writer_word, uint64_t first_index = 0) {
    Model m(BuildConfig{1, false, false});
    m.fe_start(false, 0, first_index);
    EpochConfig ec;
    ec.first = first;
    ec.per_int = 65470;
    ec.num = 0;
    ec.den = 1;
    m.set_epochs(ec, true, 0);
    return m.next_epoch_may_open(writer_word);
  };
  const uint64_t writer = 1000;
  check(may_open(16 * writer, writer) && may_open(16 * writer + window - 64, writer) &&
            may_open(16 * writer + window - 1, writer),
        "epoch_window_inside");
  check(!may_open(16 * writer + window, writer) && !may_open(16 * writer + window + 64, writer) &&
            !may_open(16 * writer + (window << 1) + 100, writer) &&
            !may_open(16 * writer + (uint64_t(1) << 47) - 2000, writer),
        "epoch_window_waits");
  check(!may_open(16 * writer + window + 64, writer + 3) && may_open(16 * writer + window + 64, writer + 5),
        "epoch_window_writer_comes_within");
  check(!may_open(16 * writer - 16, writer) && !may_open(16 * writer - 1, writer), "epoch_window_behind_writer");
  uint64_t late_start = kIndexMask + 1 - 16 * 40;
  check(may_open(16 * writer + window - 16, writer, late_start) &&
            !may_open(16 * writer + window, writer, late_start),
        "epoch_window_across_wrap");
  Model off(BuildConfig{1, false, false});
  off.fe_start(false, 0);
  check(!off.next_epoch_may_open(0), "epoch_window_disabled");

  // A waiting epoch neither opens nor holds back one of later settings near the writer
  Model m(BuildConfig{1, false, false});
  m.fe_start(false, 0);
  int8_t in = 3;
  for (int k = 0; k < 3000; ++k) m.fe_input(&in, &in);
  EpochConfig far;
  far.first = 100 + (uint64_t(1) << 47) - 2000;
  far.per_int = 1000;
  far.num = 0;
  far.den = 1;
  m.set_epochs(far, true, 16 * 6);
  m.advance_to(1499);
  check(m.epochs().empty() && !m.next_epoch_may_open(90) && m.next_epoch() == far.first, "epoch_far_unopened");
  m.set_epochs(far, false);
  EpochConfig near = far;
  near.first = 1700;
  near.per_int = 400;
  m.set_epochs(near, true, 16 * 94);
  m.advance_to(2999);
  std::vector<uint64_t> samples;
  for (const auto& kv : m.epochs()) samples.push_back(kv.second.sample);
  check(samples == std::vector<uint64_t>{1700, 2100, 2500, 2900}, "epoch_near_after_far");
}

void test_update_on_epoch() {
  Model m(BuildConfig{1, false, false});
  m.fe_start(false, 0);
  int8_t in = 9;
  for (int n = 0; n < 5000; ++n) m.fe_input(&in, &in);
  ChannelConfig cfg;
  cfg.set_gps_ca(4);
  m.set_channel_config(0, cfg);
  Command c = start_command(0, 15, 64);
  c.code_rate = 1u << 28;  // epochs at 15 + 1,024 k
  m.accept(c);
  Command up;
  up.op = kOpUpdate;
  up.channel = 0;
  up.idx = 15 + 1024;  // lane 15 of its block, on the epoch
  up.carr_rate = -77;
  up.code_rate = (1u << 28) + 5;
  m.accept(up);
  m.advance_to(4999);
  std::vector<Dump> d = m.take_dumps();
  check(d.size() >= 2 && d[0].epoch_sample == 1039 && d[0].carr_rate == -77 && d[0].code_rate == (1u << 28) + 5,
        "update_on_epoch_lane_15");
}

void test_channel_view() {
  Model m(BuildConfig{1, false, false});
  m.fe_start(false, 0);
  int8_t in = 1;
  for (int n = 0; n < 2000; ++n) m.fe_input(&in, &in);
  ChannelConfig cfg;
  cfg.set_gps_ca(5);
  m.set_channel_config(4, cfg);
  m.accept(start_command(4, 100));
  bool ok = m.channel(4).state == 1 && m.channel(4).generation == 1;
  m.advance_to(200);
  ok = ok && m.channel(4).state == 2 && m.channel(4).next_sample == 201;
  Command stop;
  stop.op = kOpStop;
  stop.channel = 4;
  stop.idx = 500;
  m.accept(stop);
  m.advance_to(498);
  ok = ok && m.channel(4).state == 2;
  m.advance_to(499);
  ok = ok && m.channel(4).state == 0;  // sample 500 is never processed
  m.advance_to(600);
  ok = ok && m.channel(4).state == 0;
  m.accept(start_command(4, 1500));
  ok = ok && m.channel(4).state == 1 && m.channel(4).generation == 2;
  Command cancel;
  cancel.op = kOpCancel;
  cancel.channel = 4;
  m.accept(cancel);
  ok = ok && m.channel(4).state == 0 && m.channel(4).generation == 2;
  m.advance_to(1999);
  check(ok && m.take_dumps().empty() && m.errors().empty(), "channel_view_states");
}

// A channel started again at a sample before its pending stop: the old generation runs through
// its stop, then the new one from its own start, and each matches a channel run alone. The new
// generation's dumps through the sample the model has reached are out before it reaches the stop.
void test_restart_before_stop(uint32_t stream) {
  const uint64_t seed_restart = 0x5e570001;
  const bool wide = stream == kStreamWide;
  const uint64_t scale = wide ? 2 : 1;  // channel samples per main sample
  const uint64_t edges = 40000;
  std::mt19937_64 rng(seed_restart);
  std::vector<int8_t> in_i, in_q;
  for (uint64_t n = 0; n < 2 * edges; ++n) {
    in_i.push_back(int8_t(int(rng() % 81) - 40));
    in_q.push_back(int8_t(int(rng() % 81) - 40));
  }

  auto make = [&](Model& m) {
    m.fe_start(false, 0);
    for (uint64_t n = 0; n < edges; ++n) {
      int8_t i[2] = {in_i[n], in_q[n]}, q[2] = {in_q[n], in_i[n]};
      m.fe_input(i, q, &in_i[2 * n], &in_q[2 * n]);
    }
    EpochConfig ec;
    ec.first = 17000;
    ec.per_int = 5000;
    m.set_epochs(ec, true);
    ChannelConfig cfg;
    cfg.set_gps_ca(5);
    m.set_channel_config(3, cfg);
    m.set_channel_config(4, cfg);
  };
  auto start = [&](uint64_t idx) {
    Command c = start_command(3, scale * idx, 64);
    c.stream = stream;
    c.code_rate = 1u << 28;  // period 1,024 samples
    c.carr_rate = 0x01234567;
    return c;
  };
  Command stop;
  stop.op = kOpStop;
  stop.channel = 3;
  stop.idx = scale * 20000;
  const BuildConfig build{2, false, false, true};

  // Old generation alone, new generation alone
  Model old_only(build), new_only(build);
  make(old_only);
  make(new_only);
  old_only.accept(start(100));
  old_only.accept(stop);
  old_only.advance_to(edges - 1);
  std::vector<Dump> old_dumps = old_only.take_dumps();
  new_only.accept(start(12000));
  new_only.advance_to(edges - 1);
  std::vector<Dump> new_dumps = new_only.take_dumps();

  // Both on one channel, with a second channel running throughout
  Model m(build);
  make(m);
  m.accept(start(100));
  Command steady = start_command(4, 50, 64);
  steady.code_rate = 1u << 28;
  m.accept(steady);
  m.accept(stop);
  m.advance_to(11000);
  m.accept(start(12000));
  m.advance_to(16000);
  std::vector<Dump> early = m.take_dumps();
  bool timely = false;
  for (const Dump& d : early) timely = timely || (d.channel == 3 && d.generation == 2);
  for (const Dump& d : new_dumps)
    if (d.epoch_sample <= scale * 16001 && d.epoch_sample >= scale * 12000)
      timely = timely && std::count_if(early.begin(), early.end(), [&](const Dump& x) {
                           return x.channel == 3 && x.generation == 2 && x.epoch_sample == d.epoch_sample;
                         }) == 1;
  m.advance_to(edges - 1);
  std::vector<Dump> all = early;
  for (const Dump& d : m.take_dumps()) all.push_back(d);

  std::vector<Dump> mine, other;
  for (const Dump& d : all) (d.channel == 3 ? mine : other).push_back(d);
  bool same = mine.size() == old_dumps.size() + new_dumps.size() && !new_dumps.empty();
  for (size_t k = 0; same && k < mine.size(); ++k) {
    Dump want = k < old_dumps.size() ? old_dumps[k] : new_dumps[k - old_dumps.size()];
    if (k >= old_dumps.size()) want.generation = 2;
    same = mine[k].generation == want.generation && mine[k].epoch_sample == want.epoch_sample &&
           mine[k].seq == want.seq && mine[k].first == want.first && mine[k].code_periods == want.code_periods &&
           mine[k].acc == want.acc;
  }
  bool ordered = !other.empty();
  for (size_t k = 1; k < other.size(); ++k) ordered = ordered && other[k].epoch_sample > other[k - 1].epoch_sample;

  // The epoch inside the overlap holds the new generation's latch
  Epoch both, alone;
  bool latch = m.epoch(0, both) && new_only.epoch(0, alone) && both.sample == 17000 && both.entry[3].valid &&
               both.entry[3].generation == 2 && both.entry[3].code_phase == alone.entry[3].code_phase &&
               both.entry[3].carr_phase == alone.entry[3].carr_phase;
  std::string name = wide ? "restart_before_stop_wide" : "restart_before_stop";
  check(timely, name + "_dumps_in_time");
  check(same, name + "_generations_in_order", fmt("%g dumps, %g and %g alone", mine.size(), old_dumps.size(),
                                                  new_dumps.size()));
  check(ordered && latch && m.errors().empty(), name + "_other_channel_and_latch");
}

// TAKEOVER OF A STOPPING CHANNEL

// Channel 13 runs a 64-chip code of 256-sample periods from 1,200 and stops at 12,571, after the
// epoch at 12,546. A start accepted while the stop's run is pending keeps the old run's latch at
// 12,546 wherever it lies after that epoch, and a start before the epoch runs it again.
void test_takeover_latch() {
  const uint64_t seed_takeover = 0x7A4E0001;
  const uint64_t edges = 20000;
  const uint64_t e0 = 12546, e1 = 12546 + 1500;
  std::mt19937_64 rng(seed_takeover);
  std::vector<int8_t> in_i, in_q;
  for (uint64_t n = 0; n < edges; ++n) {
    in_i.push_back(int8_t(int(rng() % 81) - 40));
    in_q.push_back(int8_t(int(rng() % 81) - 40));
  }
  auto make = [&](Model& m) {
    m.fe_start(false, 0);
    for (uint64_t n = 0; n < edges; ++n) m.fe_input(&in_i[n], &in_q[n]);
    EpochConfig ec;
    ec.first = e0;
    ec.per_int = 1500;
    ec.num = 0;
    ec.den = 1;
    m.set_epochs(ec, true);
    m.open_epochs_through(e1);
    m.set_epochs(ec, false);
    ChannelConfig cfg;
    cfg.set_gps_ca(9);
    m.set_channel_config(13, cfg);
  };
  auto start = [](uint64_t idx) {
    Command c = start_command(13, idx, 64);
    c.code_rate = 1u << 30;
    c.code_phase = 17ull << 32;
    c.carr_phase = 0x40000000u;
    c.carr_rate = 0x00765432;
    return c;
  };
  Command stop;
  stop.op = kOpStop;
  stop.channel = 13;
  stop.idx = 12571;
  Command cancel;
  cancel.op = kOpCancel;
  cancel.channel = 13;

  Model alone(BuildConfig{1, false, false});
  make(alone);
  alone.accept(start(1200));
  alone.accept(stop);
  alone.advance_to(edges - 1);
  Epoch want;
  bool have = alone.epoch(0, want) && want.entry[13].valid && want.entry[13].generation == 1;
  check(have, "takeover_reference_latch");

  // Judged once the stop's run is chosen, with the model behind the epoch
  auto taken_over = [&](uint64_t at, bool cancelled, Epoch& first, Epoch& second) {
    Model m(BuildConfig{1, false, false});
    make(m);
    m.accept(start(1200));
    m.accept(stop);
    m.advance_to(5000);
    m.note_progress(13, 12575);
    JudgeContext ctx = running_context(800);
    Verdict v = m.judge(start(at), ctx);
    std::string why;
    bool ok = v.allowed == 1u << kAccepted && m.commit(start(at), ctx, kAccepted, 0, &why);
    if (cancelled) ok = ok && m.commit(cancel, ctx, kAccepted, 0, &why);
    m.advance_to(edges - 1);
    return ok && m.epoch(0, first) && m.epoch(1, second) && m.errors().empty();
  };
  auto same_entry = [](const EpochEntry& a, const EpochEntry& b) {
    return a.valid == b.valid && a.generation == b.generation && a.code_phase == b.code_phase &&
           a.code_periods == b.code_periods && a.sec_index == b.sec_index && a.carr_phase == b.carr_phase;
  };
  struct Case {
    uint64_t at;
    bool cancelled;
    bool second_valid;
    const char* name;
  };
  const Case cases[] = {{12724, false, true, "takeover_after_stop"},
                        {12560, false, true, "takeover_between_epoch_and_stop"},
                        {e1 + 20 * 1500, false, false, "takeover_far_ahead"},
                        {12724, true, false, "takeover_cancelled"}};
  for (const Case& c : cases) {
    Epoch first, second;
    bool ok = taken_over(c.at, c.cancelled, first, second);
    check(ok && same_entry(first.entry[13], want.entry[13]) && second.entry[13].valid == c.second_valid &&
              (!c.second_valid || second.entry[13].generation == 2),
          c.name, fmt("entry at %g valid %g", double(e0), first.entry[13].valid));
  }

  // A start before the epoch runs it again in the new generation, as on an idle channel
  Model fresh(BuildConfig{1, false, false});
  make(fresh);
  fresh.accept(start(12300));
  fresh.advance_to(edges - 1);
  Epoch first, second, fresh_first;
  bool ok = taken_over(12300, false, first, second) && fresh.epoch(0, fresh_first);
  fresh_first.entry[13].generation = 2;
  check(ok && same_entry(first.entry[13], fresh_first.entry[13]), "takeover_before_epoch_runs_it_again");
}

// START WINDOW

// A start 2^45 samples or more ahead of its ring writer is refused as start_old, in either
// build, on the wide stream against RING2_WR_WORD, and across the wrap of the word count.
void test_start_window() {
  const uint64_t window = uint64_t(1) << 45;
  ChannelConfig cfg;
  cfg.set_gps_ca(3);
  for (int streams : {1, 2}) {
    BuildConfig build{streams, false, false, streams == 2};
    Model m(build);
    m.fe_start(false, 0);
    m.set_channel_config(5, cfg);
    const std::string tag = streams == 2 ? "_default" : "_minimal";
    for (uint64_t writer : {uint64_t(5000), (uint64_t(1) << 44) - 100}) {
      JudgeContext ctx = running_context(writer);
      const uint64_t base = 16 * writer;
      struct Case {
        uint64_t ahead;
        uint32_t want;
        const char* name;
      };
      const Case cases[] = {{window - 16, kAccepted, "start_window_inside"},
                            {window - 1, kAccepted, "start_window_last_sample"},
                            {window, kStartOld, "start_window_edge"},
                            {window + 16, kStartOld, "start_window_beyond"},
                            {uint64_t(1) << 46, kStartOld, "start_window_2_46"},
                            {(uint64_t(1) << 47) - 16, kStartOld, "start_window_2_47"}};
      for (const Case& c : cases) {
        Command s = start_command(5, (base + c.ahead) & kIndexMask);
        Verdict v = m.judge(s, ctx);
        check(v.allowed == 1u << c.want, c.name + tag + (writer > 5000 ? "_wrap" : ""),
              fmt("allowed %g", v.allowed));
      }
      if (streams == 2) {
        JudgeContext wide = ctx;
        wide.ring_wr_word_min = wide.ring_wr_word_max = writer / 2;
        wide.ring2_wr_word_min = wide.ring2_wr_word_max = writer;
        Command s = start_command(5, (base + window - 16) & kIndexMask);
        s.stream = kStreamWide;
        check(m.judge(s, wide).allowed == 1u << kAccepted, "start_window_wide_inside", fmt("allowed %g",
              m.judge(s, wide).allowed));
        s.idx = (base + window) & kIndexMask;
        check(m.judge(s, wide).allowed == 1u << kStartOld, "start_window_wide_edge", fmt("allowed %g",
              m.judge(s, wide).allowed));
      }
    }
  }
}

// COMMAND JUDGE

void test_judge() {
  Model m(BuildConfig{1, true, true});
  m.fe_start(false, 0);
  ChannelConfig cfg;
  cfg.set_gps_ca(1);
  m.set_channel_config(3, cfg);
  JudgeContext ctx = running_context(1000);  // written through sample 15,999

  auto expect = [&](const Command& c, uint32_t code, const std::string& name) {
    Verdict v = m.judge(c, ctx);
    check(v.fixed() && v.allows(code), name, fmt("allowed %g", v.allowed));
    std::string why;
    m.commit(c, ctx, code, v.discarded, &why);
  };

  JudgeContext dead = ctx;
  dead.time_valid = false;
  check(m.judge(start_command(3, 20000), dead).allowed == 1u << kStream, "judge_stream");
  Command bad = start_command(3, 20000);
  bad.code_len = 63;
  expect(bad, kRange, "judge_range_length");
  Command s2 = start_command(3, 20000);
  s2.stream = 1;
  check(m.judge(s2, ctx).allowed == 1u << kStream, "judge_stream_absent");

  expect(start_command(3, 20000), kAccepted, "judge_start");
  expect(start_command(3, 30000), kState, "judge_start_busy");

  Command stop;
  stop.op = kOpStop;
  stop.channel = 3;
  stop.idx = 25000;
  expect(stop, kSlotFull, "judge_stop_while_armed");

  Command up;
  up.op = kOpUpdate;
  up.channel = 3;
  up.code_rate = 1000;
  up.idx = 19000;
  expect(up, kOrder, "judge_update_before_start");
  up.source = kSrcLoop;
  up.idx = 21000;
  expect(up, kOwner, "judge_owner");
  up.source = kSrcHost;
  expect(up, kAccepted, "judge_update");
  up.idx = 21500;
  expect(up, kAccepted, "judge_update_second");
  up.idx = 22000;
  expect(up, kQueueFull, "judge_queue_full");

  // later the start was chosen: stop ambiguous only where T is unknown
  JudgeContext later = running_context(1500);  // through sample 23,999
  Verdict v = m.judge(stop, later);
  check(v.allows(kAccepted) && v.allows(kLate) == false && v.allows(kSlotFull), "judge_stop_depends_on_run",
        fmt("allowed %g", v.allowed));
  stop.idx = 23000;
  v = m.judge(stop, later);
  check(v.allows(kLate) && v.allows(kAccepted) && v.allows(kSlotFull), "judge_late_either",
        fmt("allowed %g", v.allowed));
  stop.idx = 24100;
  later.ring_wr_word_min = later.ring_wr_word_max = 1506;
  m.note_progress(3, 22000);  // both updates applied
  v = m.judge(stop, later);
  check(v.allowed == 1u << kAccepted && v.discarded == 0, "judge_stop_after_progress", fmt("allowed %g", v.allowed));
  std::string why;
  check(m.commit(stop, later, kAccepted, 0, &why), "judge_commit_stop", why);

  Command cancel;
  cancel.op = kOpCancel;
  cancel.channel = 3;
  v = m.judge(cancel, later);
  check(v.allowed == 1u << kAccepted, "judge_cancel_stop", fmt("allowed %g", v.allowed));

  // once the stop's run is chosen the channel is stopping and judged as idle
  JudgeContext stopping = later;
  stopping.ring_wr_word_min = stopping.ring_wr_word_max = 1520;
  m.note_progress(3, 24200);
  Command stop_again = stop;
  stop_again.idx = 30000;
  v = m.judge(stop_again, stopping);
  check(v.allowed == 1u << kState, "judge_stop_while_stopping", fmt("allowed %g", v.allowed));
  Command up_stopping = up;
  up_stopping.idx = 24050;
  v = m.judge(up_stopping, stopping);
  check(v.allowed == 1u << kState, "judge_update_while_stopping", fmt("allowed %g", v.allowed));
  v = m.judge(cancel, stopping);
  check(v.allowed == 1u << kState, "judge_cancel_while_stopping", fmt("allowed %g", v.allowed));
  v = m.judge(start_command(3, 24300), stopping);
  check(v.allowed == 1u << kAccepted, "judge_start_while_stopping", fmt("allowed %g", v.allowed));
  v = m.judge(start_command(3, 20500), stopping);
  check(v.allowed == 1u << kAccepted, "judge_start_before_the_stop", fmt("allowed %g", v.allowed));

  // start_old and start_epoch
  Command old = start_command(7, 16 * (5000 - 4096 + 72) - 1);
  m.set_channel_config(7, cfg);
  JudgeContext far = running_context(5000);
  check(m.judge(old, far).allowed == 1u << kStartOld, "judge_start_old");
  old.idx += 1;
  far.epoch_done_valid = true;
  far.epoch_done_min = far.epoch_done_max = old.idx;
  check(m.judge(old, far).allowed == 1u << kStartEpoch, "judge_start_epoch");
  old.idx += 1;
  check(m.judge(old, far).allowed == 1u << kAccepted, "judge_start_ok");

  // loop-owned: int_len periods must exceed the loop delay
  ChannelConfig loop = cfg;
  loop.owner = 1;
  m.set_channel_config(8, loop);
  Command ls = start_command(8, 100000);
  ls.code_rate = 1u << 30;  // 4,092 samples a period
  ls.int_len = 1;
  JudgeContext lc = running_context(6000);
  lc.loop_delay = 4092;
  check(m.judge(ls, lc).allowed == 1u << kRange, "judge_loop_delay_range");
  lc.loop_delay = 4091;
  check(m.judge(ls, lc).allowed == 1u << kAccepted, "judge_loop_delay_ok");

  check(cmd_result_word(kLate, 2, 3, kOpStop) == 0x80020321u, "cmd_result_layout");
  CommandRegs r = start_command(3, 0x123456789AULL).encode();
  Command back = Command::decode(r, start_command(3, 0).issue_word());
  check(back.idx == 0x123456789AULL && back.code_len == 1023 && back.op == kOpStart && back.channel == 3,
        "command_regs_round_trip");
}

// INDEX WRAP

void test_index_wrap() {
  const uint64_t half = uint64_t(1) << 47;
  check(index_later(0, kIndexMask) && !index_later(kIndexMask, 0) && index_diff(0, kIndexMask) == 1, "index_wrap_later");
  check(index_later(half - 1, 0) && !index_later(half, 0) && index_diff(half, 0) == -int64_t(half) &&
            !index_later(0, half),
        "index_half_range");
  check(word_diff(0, kWordMask) == 1 && ring_word_held(kWordMask, 2) && ring_word_held(kWordMask - 4093, 2) &&
            !ring_word_held(kWordMask - 4094, 2) && !ring_word_held(2, 2),
        "ring_word_held_wrap");

  // Samples count from the start, so only a command half the index range away
  // tells a modular compare from a plain one
  Model m(BuildConfig{1, true, true});
  m.fe_start(false, 0, kIndexMask + 1 - 30000);
  ChannelConfig cfg;
  cfg.set_gps_ca(1);
  m.set_channel_config(3, cfg);
  m.set_channel_config(4, cfg);
  JudgeContext ctx = running_context(5000);
  std::string why;
  check(m.commit(start_command(3, 20000), ctx, kAccepted, 0, &why), "wrap_start", why);
  m.note_progress(3, 16 * 5000 - 1);  // T known: the last written sample
  Command up;
  up.op = kOpUpdate;
  up.channel = 3;
  up.code_rate = 1000;
  up.idx = 16 * 5000 - 1 + half;
  check(m.judge(up, ctx).allowed == 1u << kLate, "wrap_update_half_range_late", fmt("allowed %g", m.judge(up, ctx).allowed));
  up.idx = 16 * 5000 - 2 + half;
  check(m.judge(up, ctx).allowed == 1u << kAccepted, "wrap_update_half_range_later");
  uint64_t oldest = 16 * (5000 - 4096 + 72);
  check(m.judge(start_command(4, oldest + half), ctx).allowed == 1u << kStartOld, "wrap_start_old_half_range");
  check(m.judge(start_command(4, oldest + half - 1), ctx).allowed == 1u << kStartOld, "wrap_start_half_range_beyond_window");
  check(m.judge(start_command(4, 16 * 5000 + kStartWindow - 1), ctx).allowed == 1u << kAccepted, "wrap_start_window_last");

  // Records carry the index, and histogram windows align to it
  Dump d;
  d.epoch_sample = 30005;
  std::vector<uint64_t> w = dump_record(d, 0, m.first_index());
  Dump back;
  check((w[1] & kIndexMask) == 5 && decode_dump(w, back, m.first_index()) && back.epoch_sample == 30005,
        "dump_record_origin");
  Epoch e;
  e.sample = 29999;
  check((epoch_record(e, 0, m.first_index())[1] & kIndexMask) == kIndexMask, "epoch_record_origin");
  int8_t zero[kMaxStreams] = {};
  for (int n = 0; n < 30000 + 65536; ++n) m.fe_input(zero, zero);
  const std::vector<HistWindow>& windows = m.hist(0);
  check(windows.size() == 2 && windows[0].last_sample == 29999 && windows[1].last_sample == 29999 + 65536,
        "hist_window_on_the_index", fmt("%g windows", double(windows.size())));
  ItfSnapshot snap;
  check(m.itf_snapshot(0, 1, snap) && snap.last_sample == 30000 + 4095, "itf_window_after_the_wrap");
  check(m.itf_snapshot(0, uint32_t(-7), snap) && snap.last_sample == 1327, "itf_window_before_the_wrap");
  check(m.itf_snapshot(0, 0, snap) && snap.last_sample == 29999, "itf_window_on_the_wrap");
}

// RECORDS AND RINGS

void test_records() {
  Dump d;
  d.channel = 63;
  d.generation = 9;
  d.first = true;
  d.stream = 1;
  d.epoch_sample = 0xABCDEF012345ULL;
  d.seq = 0xFFFF;
  d.code_periods = 0xDEADBEEF;
  d.sec_index = 1023;
  d.int_len = 20;
  d.carr_rate = -5;
  d.code_rate = 1u << 30;
  for (int i = 0; i < 12; ++i) d.acc[i] = -1000 * i + 7;
  std::vector<uint64_t> w = dump_record(d, 0x1234);
  Dump back;
  bool ok = decode_dump(w, back) && back.channel == 63 && back.generation == 9 && back.first && !back.restarted &&
            back.stream == 1 && back.epoch_sample == d.epoch_sample && back.seq == 0xFFFF &&
            back.code_periods == d.code_periods && back.sec_index == 1023 && back.int_len == 20 &&
            back.carr_rate == -5 && back.acc == d.acc;
  check(ok, "dump_record_round_trip");
  check(w[0] == 0x167F123400000A01ULL, "dump_header_bits", fmt("%g", (double)w[0]));

  Epoch e;
  e.k = 70000;
  e.sample = 12345;
  e.entry[2].valid = true;
  e.entry[2].code_phase = (uint64_t(1) << 46) - 1;
  e.entry[2].generation = 15;
  e.entry[2].sec_index = 1023;
  e.entry[2].carr_phase = 0xFFFFFFFF00000001ULL;
  std::vector<uint64_t> ew = epoch_record(e, 3);
  check(ew.size() == 194 && record_length(ew[0]) == 194 && (ew[0] >> 48) == 1 && (ew[1] >> 48) == (70000 & 0xFFFF),
        "epoch_record_header");
  check(ew[2 + 6] == 0xFFCF7FFFFFFFFFFFULL && ew[2 + 7] == 0xFFFFFFFF00000000ULL && ew[2 + 8] == 1 && ew[2] == 0,
        "epoch_entry_bits");

  // a channel latched twice holds one entry, and a latch lost to an overrun is no entry
  Epoch twice;
  twice.sample = 5000;
  for (uint32_t pass = 0; pass < 2; ++pass) {
    twice.entry[3].valid = true;
    twice.entry[3].code_phase = 100 + pass;
  }
  twice.entry[7].code_phase = 77;
  twice.entry[7].carr_phase = 0x1234;
  std::vector<uint64_t> tw = epoch_record(twice, 0);
  check((tw[0] >> 48) == 1 && (tw[2 + 9] & ((uint64_t(1) << 46) - 1)) == 101 && tw[2 + 21] == 0 && tw[2 + 22] == 0 &&
            tw[2 + 23] == 0,
        "epoch_header_counts_valid_entries");

  std::vector<uint64_t> tm = time_mark_record(77, 0x8000, true, 5);
  check(tm[0] == 0x0001000500000204ULL && tm[1] == (77 | (uint64_t(0x8000) << 48)), "time_mark_record");
  check(lost_marker(w[0]) == 0x0001123400000AFFULL, "lost_marker");

  // ring drop rule keeps an 8-byte gap
  RecordRing ring;
  ring.configure(0x10000, 12);
  ring.enable();
  int written = 0;
  for (int i = 0; i < 60; ++i) written += ring.produce(dump_record(d, 0));
  check(written == 51 && ring.drops() == 9 && ring.wr() == 4080, "ring_drop_gap", fmt("%g %g", written, ring.wr()));
  ring.set_rd(800);
  check(ring.produce(dump_record(d, 0)) && ring.wr() == (4080 + 80) % 4096, "ring_wraps");
  check(record_seq(ring.image().at(4080)) == 60 && ring.image().count(8) == 1, "ring_seq_counts_drops");
  check(ring.produce(dump_record(d, 0), true) && ring.image().at(64) == lost_marker(dump_record(d, 61)[0]) &&
            ring.known(72) == false,
        "ring_error_marker");
  uint32_t drops_before = ring.drops();
  check(!ring.produce(dump_record(d, 0), true, true) && ring.fatal() && ring.drops() == drops_before,
        "ring_fatal");
  check(!ring.produce(time_mark_record(0, 0, 0, 0)) && !ring.produce(dump_record(d, 0)) &&
            ring.drops() == drops_before + 2,
        "ring_fatal_drops_later");
  ring.configure(0x20000, 16);
  check(ring.address(8) == 0x10008 && ring.size() == 4096, "ring_config_held_while_enabled");
  ring.disable();
  ring.configure(0x20000, 16);
  ring.enable();
  check(ring.address(8) == 0x20008 && ring.size() == 65536 && ring.wr() == 0 && ring.drops() == 0 && !ring.fatal(),
        "ring_config_while_disabled");
  check(RecordRing::burst_legal(0x10FF8, 1, 0x10000, 4096) && !RecordRing::burst_legal(0x10FF8, 2, 0x10000, 8192),
        "burst_4k_rule");
}

// TIME

void test_time() {
  SampleClock clk;
  clk.uniform(1000.0, 15.274, 10000);
  uint64_t idx;
  uint32_t frac;
  bool ok = clk.stamp(clk.instant(1234, 0x4000) + 1e-6, idx, frac) && idx == 1234 && frac == 0x4000;
  check(ok, "time_stamp_inverse", fmt("%g %g", idx, frac));
  ReceiverTime next{1000, 0x8000};
  std::vector<ReceiverTime> p = pps_times(next, 500, 0x4000, clk, clk.instant(1100, 0), clk.instant(3000, 0));
  check(p.size() == 3 && p[0].index == 1500 && p[0].frac == 0xC000 && p[1].index == 2001 && p[1].frac == 0 &&
            p[2].index == 2501 && p[2].frac == 0x4000,
        "pps_skips_past_edges");
}

// GENERATOR

void test_generator() {
  const uint64_t seed_gen_repeat = 0x6e6e0001;
  gen::GenConfig gc;
  gc.seed = seed_gen_repeat;
  gen::Satellite sat;
  sat.prn = 12;
  sat.doppler_hz = 3000;
  sat.doppler_rate = 500;
  sat.data = {0, 1, 1, 0};
  gen::SigGen a(gc), b(gc);
  a.add(sat);
  b.add(sat);
  std::vector<gen::Edge> x = a.generate(5000), y = b.generate(5000);
  bool same = true;
  for (size_t i = 0; i < x.size(); ++i) same = same && x[i].i == y[i].i && x[i].q == y[i].q;
  check(same, "generator_deterministic");
  double rate_ratio = a.code_rate_word(0, 1e6) / (1.023e6 / gc.fs * 4294967296.0) - 1.0;
  check(std::fabs(rate_ratio - a.doppler(0, 1e6) / gen::kL1Hz) < 5e-8, "code_doppler_tied");
  check(gen::SigGen::quantize(300) == 127 && gen::SigGen::quantize(-300) == -128 && gen::SigGen::quantize(-2.5) == -3,
        "generator_clip");

  // Wide L5 signal: I5 in phase, Q5 in quadrature, both with their Neuman-Hofman codes
  gen::GenConfig wc = gen::SigGen::wide_config(gc);
  wc.noise_sigma = 0;
  check(wc.fs == 2 * gc.fs && gc.fs * 2 == gen::kWideMaxHz, "wide_generator_rate");
  gen::Satellite motion;
  motion.amplitude = 60;
  motion.code_phase = 10200.5;
  gen::SigGen wg(wc);
  for (const gen::Satellite& part : gen::SigGen::l5_signal(3, motion)) wg.add(part);
  std::vector<gen::Edge> we = wg.generate(300000);
  std::vector<uint8_t> i5 = gen::SigGen::l5_code(3, false), q5 = gen::SigGen::l5_code(3, true);
  std::vector<uint8_t> nh10 = gen::SigGen::nh_code(false), nh20 = gen::SigGen::nh_code(true);
  bool l5_ok = std::abs(we[5].i) == 42 && std::abs(we[5].q) == 42;
  for (size_t n = 0; n < we.size() && l5_ok; ++n) {
    double chips = wg.code_phase(0, double(n));
    if (chips - std::floor(chips) > 0.9) continue;
    int64_t x = int64_t(std::floor(chips));
    int64_t period = x / gen::kL5Chips;
    int bi = i5[x % gen::kL5Chips] ^ nh10[period % 10];
    int bq = q5[x % gen::kL5Chips] ^ nh20[period % 20];
    l5_ok = (we[n].i < 0) == bool(bi) && (we[n].q < 0) == bool(bq);
  }
  check(l5_ok, "wide_generator_l5_i5_q5");

  gen::GenConfig pc;
  pc.noise_sigma = 0;
  gen::SigGen pg(pc);
  gen::Pulse pulse;
  pulse.start = 10;
  pulse.length = 5;
  pulse.period = 100;
  pulse.amplitude = 90;
  pg.add(pulse);
  std::vector<gen::Edge> pe = pg.generate(220);
  check(pe[9].i == 0 && pe[10].i == 90 && pe[14].i == 90 && pe[15].i == 0 && pe[112].q == 90, "generator_pulse");

  // A tone given by power, and carrier pulses with a phase drawn per pulse
  gen::GenConfig tc;
  tc.noise_sigma = 0;
  tc.seed = 77;
  auto tone_and_pulses = [&]() {
    gen::SigGen g(tc);
    gen::Tone t;
    t.freq_hz = 1.3e6;
    t.power = 400.0;
    g.add(t);
    gen::Pulse burst;
    burst.start = 1000;
    burst.length = 50;
    burst.period = 700;
    burst.count = 2;
    burst.power = 6400.0;
    burst.freq_hz = -2.0e6;
    burst.random_phase = true;
    g.add(burst);
    return g.generate(3000);
  };
  std::vector<gen::Edge> ta = tone_and_pulses();
  std::vector<gen::Edge> tb = tone_and_pulses();
  double tone_power = 0;
  for (size_t i = 0; i < 1000; ++i) tone_power += ta[i].i * ta[i].i + ta[i].q * ta[i].q;
  tone_power /= 1000;
  bool pulses_same = true;
  for (size_t i = 0; i < ta.size(); ++i) pulses_same = pulses_same && ta[i].i == tb[i].i && ta[i].q == tb[i].q;
  double burst_power = 0;
  for (size_t i = 1700; i < 1750; ++i) burst_power += ta[i].i * ta[i].i + ta[i].q * ta[i].q;
  burst_power /= 50;
  double after_count = 0;
  for (size_t i = 2400; i < 2450; ++i) after_count += ta[i].i * ta[i].i + ta[i].q * ta[i].q;
  after_count /= 50;
  check(std::fabs(tone_power - 400.0) < 20.0, "generator_tone_power", fmt("power %g", tone_power));
  check(pulses_same && burst_power > 4000.0 && std::fabs(after_count - 400.0) < 40.0, "generator_pulse_bursts",
        fmt("burst %g after %g", burst_power, after_count));
}

// INTERFERENCE UNIT

void test_itf() {
  // A strong tone: both notches converge near it, the output loses power
  const double f0 = 0.0713, f1 = -0.1821;
  auto run = [&](uint32_t ctrl, uint32_t blank, uint32_t mu, bool two, uint64_t n_samples, ItfUnit& unit,
                 double* in_power, double* out_power) {
    FeSettings st;
    st.itf_ctrl = ctrl;
    st.itf_blank = blank;
    st.itf_mu = mu;
    unit.start();
    double pin = 0, pout = 0;
    for (uint64_t n = 0; n < n_samples; ++n) {
      std::complex<double> x = 9000.0 * std::polar(1.0, 2 * M_PI * f0 * n);
      if (two) x += 4000.0 * std::polar(1.0, 2 * M_PI * f1 * n + 0.3);
      int32_t re = int32_t(std::lround(x.real())) + int32_t(n * 7919 % 257) - 128;
      int32_t im = int32_t(std::lround(x.imag())) + int32_t(n * 104729 % 263) - 131;
      if (n >= n_samples / 2) pin += double(re) * re + double(im) * im;
      unit.step(st, re, im);
      if (n >= n_samples / 2) pout += double(re) * re + double(im) * im;
    }
    if (in_power) *in_power = pin;
    if (out_power) *out_power = pout;
  };
  auto near = [](uint32_t f, double cycles) {
    double est = double(int32_t(f)) / 4294967296.0;
    return std::fabs(est - cycles) < 2e-4;
  };
  ItfUnit one;
  double pin = 0, pout = 0;
  run(2, 0, 0x66FF, false, 40000, one, &pin, &pout);
  check(near(one.freq(0), f0) && one.freq(1) == 0 && pout < pin / 100, "itf_notch_converges",
        fmt("F0 %g power ratio %g", double(int32_t(one.freq(0))) / 4294967296.0, pout / pin));
  check(one.snapshots().size() == 9 && one.snapshots().back().lock == 1 && one.snapshots().back().seq == 9,
        "itf_lock_snapshot");
  ItfUnit two;
  run(6, 0, 0x66FF, true, 80000, two, &pin, &pout);
  bool ok = (near(two.freq(0), f0) && near(two.freq(1), f1)) || (near(two.freq(0), f1) && near(two.freq(1), f0));
  check(ok && pout < pin / 30, "itf_two_notches",
        fmt("F0 %g F1 %g ratio %g", double(int32_t(two.freq(0))) / 4294967296.0,
            double(int32_t(two.freq(1))) / 4294967296.0, pout / pin));

  // Blanker hold and count, and a disabled unit passes the sample through
  ItfUnit blank;
  FeSettings st;
  st.itf_ctrl = 1;
  st.itf_blank = 10 | (3 << 8);
  int32_t seq[8] = {100, 1281, 5, 5, 5, 5, -1290, 0};
  int32_t want[8] = {100, 0, 0, 0, 0, 5, 0, 0};
  bool blank_ok = true;
  blank.start();
  for (int k = 0; k < 8; ++k) {
    int32_t re = seq[k], im = 0;
    blank.step(st, re, im);
    blank_ok = blank_ok && re == want[k] && im == 0;
  }
  check(blank_ok && blank.blanked() == 6, "itf_blank_hold", fmt("count %g", blank.blanked()));
  ItfUnit off;
  off.start();
  FeSettings none;
  bool same = true;
  for (int k = 0; k < 1000; ++k) {
    int32_t re = 65535 - 131 * k, im = -65536 + 97 * k;
    int32_t r0 = re, i0 = im;
    off.step(none, re, im);
    same = same && re == r0 && im == i0;
  }
  check(same && off.freq(0) == 0 && off.blanked() == 0, "itf_disabled_passes");
  check(ItfUnit::mu_write(0xF1AB) == 0xA2AB && ItfUnit::mu_write(0x0000) == 0x2200, "itf_pole_clamp");
}

void test_loop_engine() {
  bool clipped = false;
  int32_t q = LoopEngine::cordic(0, 65536, false, clipped);
  check(std::abs(q - 16384) <= 2 && !clipped, "loop_cordic_quarter", fmt("%g", q));
  q = LoopEngine::cordic(1, 1, false, clipped);
  check(std::abs(q - 8192) <= 2, "loop_cordic_eighth", fmt("%g", q));
  q = LoopEngine::cordic(-5, 5, false, clipped);
  check(std::abs(q + 8192) <= 2, "loop_cordic_two_quadrant_fold", fmt("%g", q));
  q = LoopEngine::cordic(-5, -5, true, clipped);
  check(std::abs(q + 24576) <= 2, "loop_cordic_four_quadrant", fmt("%g", q));
  clipped = false;
  LoopEngine::cordic(-100, 0, true, clipped);
  check(clipped, "loop_cordic_half_cycle_clips");
  check(LoopEngine::lg(1) == 0 && LoopEngine::lg(256) == 2048 && LoopEngine::lg(3) == 406, "loop_lg");
  check(LoopEngine::term(-1, (33u << 16) | 1) == -1 && LoopEngine::term(3, (32u << 16) | 2) == 6, "loop_term_floor");
  clipped = false;
  check(LoopEngine::prescale(-3, 1, clipped) == -1 && LoopEngine::prescale(3, 1, clipped) == 2 && !clipped,
        "loop_prescale_rounds_half_up");
  LoopEngine::prescale(70000, 1, clipped);
  check(clipped, "loop_prescale_clips");

  // Coherent rule: the same code error at twice the amplitude, and under a data bit -1
  LoopEngine engine;
  int32_t e[3];
  for (int k = 0; k < 3; ++k) {
    engine.write(0x0800 + 0x10 * k, 3 | (1u << 3) | (1u << 8));
    Dump d;
    d.channel = k;
    d.first = true;
    d.int_len = 1;
    int scale = k == 1 ? 2 : 1, sign = k == 2 ? -1 : 1;
    d.acc[2] = 3000 * scale * sign;
    d.acc[4] = 4000 * scale * sign;
    d.acc[6] = 1000 * scale * sign;
    e[k] = engine.process(d).e_code;
  }
  check(e[0] == 2048 && e[1] == 2048 && e[2] == 2048, "loop_coherent_rule", fmt("%g %g %g", e[0], e[1], e[2]));

  // No dump since the reset
  LoopEngine fresh;
  SecondarySearch none = fresh.search(7, std::vector<uint8_t>(20, 1));
  SecondarySearch single = fresh.search(7, std::vector<uint8_t>(1, 0));
  check(none.status() == 0xA && none.info() == 0 && single.status() == 0x2 && single.info() == 0,
        "loop_search_empty_history", fmt("%g %g", double(none.status()), double(single.status())));
}

// VECTOR TRACKING

VecGeometry geometry_of(int32_t bc, uint32_t bp, int32_t sc, int32_t sp, std::array<int32_t, 4> g) {
  VecGeometry row;
  row.bc = bc;
  row.bp = bp;
  row.sc = sc;
  row.sp = sp;
  row.g = g;
  return row;
}

uint32_t coef_word(int32_t m, uint32_t s) { return (uint32_t(m) & 0xFFFF) | (s << 16); }

// Each expected value below is worked out by hand from the sweep formulas
void test_vector_rows() {
  const int32_t lo = INT32_MIN, hi = INT32_MAX;

  // Sums past 64 bits wrap, dA clamps high, both slopes clamp
  VecCommon c;
  c.rate = {lo, 0, 0, 0};
  c.slope = {lo, lo, lo, lo};
  c.code = {lo, lo, lo, 0};
  VecRow r = LoopEngine::vec_row(geometry_of(hi, 0xFFFFFFFFu, hi, lo, {lo, lo, lo, lo}), c, coef_word(-32768, 0), false);
  check(r.r0c == int64_t(0xBFFFFFFF00000000ull) && r.r1c == hi && r.r0p == int64_t(0xFFFFFFFF00000000ull) && r.r1p == lo,
        "vec_row_wrap_and_clamp_high");

  // dA clamps low, dC wraps from -2^64 + 2^33 to 2^33, k from a product past 64 bits
  c = VecCommon();
  c.rate = {hi, hi, hi, hi};
  c.slope = {hi, hi, hi, hi};
  r = LoopEngine::vec_row(geometry_of(lo, 1u << 30, lo, hi, {lo, lo, lo, lo}), c, coef_word(-32768, 0), false);
  check(r.r0c == int64_t(0x8000000200000000ull) && r.r1c == lo && r.r0p == int64_t(0x3FFF000000000000ull) && r.r1p == hi,
        "vec_row_clamp_low");

  // Negative sums floor towards minus infinity
  c = VecCommon();
  c.rate = {1, 0, 0, 0};
  c.slope = {1, 0, 0, 0};
  r = LoopEngine::vec_row(geometry_of(0, 7, 5, 10, {-1, 0, 0, 0}), c, coef_word(3, 2), false);
  check(r.r0c == -1 && r.r1c == 4 && r.r0p == (int64_t(7) << 32) - 1 && r.r1p == 9, "vec_row_negative_floor",
        fmt("%g %g %g", double(r.r0c), r.r1c, r.r1p));
  c.slope = {1 << 16, 0, 0, 0};
  r = LoopEngine::vec_row(geometry_of(0, 0, 0, 0, {-5 * (1 << 16), 0, 0, 0}), c, coef_word(3, 2), false);
  check(r.r1c == -5 && r.r1p == -4, "vec_row_negative_slope_floor", fmt("%g %g", r.r1c, r.r1p));

  // x * mA past 64 bits keeps its low 64 bits, and a shift brings it back
  c = VecCommon();
  c.rate = {lo, 0, 0, 0};
  r = LoopEngine::vec_row(geometry_of(0, 0, 0, 0, {lo, 0, 0, 0}), c, coef_word(32767, 0), false);
  VecRow shifted = LoopEngine::vec_row(geometry_of(0, 0, 0, 0, {lo, 0, 0, 0}), c, coef_word(32767, 16), false);
  check(r.r0c == int64_t(1) << 62 && r.r0p == int64_t(0xC000000000000000ull) && shifted.r0p == int64_t(0x1FFFC00000000000ull),
        "vec_row_code_product_wide");
  c.rate = {-1, 0, 0, 0};
  r = LoopEngine::vec_row(geometry_of(0, 0, 0, 0, {1, 0, 0, 0}), c, coef_word(1, 63), false);
  check(r.r0p == -1, "vec_row_code_floor_at_shift_63");

  // A wide row halves the slope sum and nothing else: -3 * 2^32 - 1 floors to -4, or to -2 over 2^33
  c = VecCommon();
  c.rate = {7, 0, 0, 0};
  c.slope = {-3 * (1 << 16), -1, 0, 0};
  VecGeometry g = geometry_of(0, 0, 0, 0, {1 << 16, 1, 0, 0});
  VecRow narrow = LoopEngine::vec_row(g, c, coef_word(1, 0), false);
  VecRow wide = LoopEngine::vec_row(g, c, coef_word(1, 0), true);
  check(narrow.r1c == -4 && wide.r1c == -2 && narrow.r1p == -4 && wide.r1p == -2 && narrow.r0c == 7 << 16 &&
            wide.r0c == narrow.r0c && wide.r0p == narrow.r0p,
        "vec_row_wide_halves_slope", fmt("%g %g", narrow.r1c, wide.r1c));
}

VecCommitContext commit_context(uint64_t now) {
  VecCommitContext ctx;
  ctx.time_now_min = now;
  ctx.time_now_max = now;
  return ctx;
}

void test_vector_commit() {
  LoopEngine e;
  const uint32_t d = 1024;
  e.set_delay(d);
  VecCommitContext ctx = commit_context(100000);
  const uint32_t bit = 1;
  auto mask = [&](uint64_t s) { return e.vec_allowed(s, ctx); };

  // S at TIME_NOW + LOOP_DELAY, and half the index ahead, count as behind
  check(mask(100000 + d) == bit << kVecLate && mask(100000 + d + 1) == bit << kVecAccepted, "vec_late_at_delay");
  check(mask(100000 + d + kAheadWindow) == bit << kVecLate && mask(100000 + d + kAheadWindow - 1) == bit << kVecAccepted,
        "vec_late_window_edge");
  check(mask(100000 + d + (uint64_t(1) << 46) + 10) == bit << kVecLate &&
            mask(100000 + d + (uint64_t(1) << 47) - 1) == bit << kVecLate &&
            mask(100000 + d + (uint64_t(1) << 47)) == bit << kVecLate,
        "vec_late_beyond_window");
  VecCommitContext spread;
  VecCommitContext near_wrap = commit_context(kIndexMask - 999);
  uint64_t edge = (kIndexMask - 999 + d + kAheadWindow) & kIndexMask;
  check(e.vec_allowed(edge, near_wrap) == bit << kVecLate &&
            e.vec_allowed((edge - 1) & kIndexMask, near_wrap) == bit << kVecAccepted,
        "vec_late_window_across_wrap");
  spread = commit_context(100000);
  spread.time_now_max = 100010;
  check(e.vec_allowed(100000 + d + kAheadWindow + 5, spread) == ((bit << kVecLate) | (bit << kVecAccepted)) &&
            e.vec_allowed(100010 + d + kAheadWindow, spread) == bit << kVecLate,
        "vec_window_time_bounds");
  VecCommitContext wrap = commit_context(kIndexMask - 99);
  check(e.vec_allowed(1000, wrap) == bit << kVecAccepted && e.vec_allowed(924, wrap) == bit << kVecLate,
        "vec_commit_across_wrap");
  spread = commit_context(100000);
  spread.time_now_max = 100010;
  check(e.vec_allowed(100000 + d + 5, spread) == ((bit << kVecLate) | (bit << kVecAccepted)), "vec_late_time_bounds");
  VecCommitContext invalid = ctx;
  invalid.time_valid = false;
  check(e.vec_allowed(200000, invalid) == bit << kVecStream, "vec_stream_time_invalid");

  // The sweep may still run after a commit, so busy or the next rule
  check(e.vec_commit(200000, ctx, kVecAccepted) && e.vec_status() == 0x9, "vec_commit_status",
        fmt("0x%x", e.vec_status()));
  check(mask(300000) == ((bit << kVecBusy) | (bit << kVecAccepted)), "vec_busy_open");
  check(mask(150000) == ((bit << kVecBusy) | (bit << kVecLate)), "vec_busy_before_late");
  check(e.vec_allowed(300000, invalid) == bit << kVecStream, "vec_stream_before_busy");
  e.vec_sweep_done();
  check(mask(200000) == bit << kVecLate && mask(200001) == bit << kVecAccepted, "vec_late_behind_held_set");

  // Four sets held
  for (uint64_t s : {300000u, 400000u, 500000u}) {
    e.vec_commit(s, ctx, kVecAccepted);
    e.vec_sweep_done();
  }
  check(e.vec_status() == 0x4 && mask(150000) == bit << kVecFull && mask(600000) == bit << kVecFull,
        "vec_full_before_late");
  check(!e.vec_commit(600000, ctx, kVecAccepted) && e.vec_status() == 0x4, "vec_commit_outcome_not_allowed");
  check(e.vec_commit(600000, ctx, kVecFull) && e.vec_status() == 0x34 && e.irq_vec_refused, "vec_full_refused");

  // A retired set may be freed at any time until VEC_STATUS says it was
  check(e.vec_retire() && mask(600000) == ((bit << kVecFull) | (bit << kVecAccepted)), "vec_retired_open");
  check(!e.vec_free(2) && e.vec_free(3) && mask(600000) == bit << kVecAccepted, "vec_free_to_held");
  check(e.vec_commit(600000, ctx, kVecAccepted) && e.vec_sets().back().slot == 0 && e.vec_sets().front().slot == 1,
        "vec_slot_order");

  // A busy refusal with the sweep still open, and a break while it runs
  check(e.vec_commit(700000, ctx, kVecBusy) && e.vec_status() == 0x4C, "vec_busy_refused", fmt("0x%x", e.vec_status()));
  e.vec_break();
  check(e.vec_status() == 0x44 && e.vec_sets().back().aborted && !e.vec_sets().front().aborted, "vec_break_aborts");
  check(mask(700000) == ((bit << kVecStream) | (bit << kVecAccepted)), "vec_stream_until_freed");
  check(e.vec_commit(700000, ctx, kVecStream) && e.vec_free(1) && (e.vec_status() & 7) == 1, "vec_stream_held");
  check(e.vec_free(0) && mask(700000) == bit << kVecAccepted, "vec_freed_after_break");
  check(e.vec_commit(700000, ctx, kVecAccepted) && e.vec_sets().back().slot == 1, "vec_slot_after_break");

  // Core reset: slot 0 again, tables kept, state and age back to reset values
  e.write(0x0C44, 0xFF123456);
  e.write(0x0C54, 0x80000001);
  e.write(0x1800 + 0x20 * 9 + 4, 0xDEADBEEF);
  e.write(0x0C48, 0x12345678);
  e.write(0x0C4C, 0xFFFFABCD);
  check(e.read(0x0C44) == 0x123456 && e.read(0x0C54) == 0x80000001 && e.read(0x0C48) == 0x12345678 &&
            e.read(0x0C4C) == 0 && e.vec_commit_sample() == 0xABCD12345678ull && e.read(0x1824 + 0x100) == 0xDEADBEEF,
        "vec_registers");
  e.core_reset();
  check(e.vec_status() == 0 && e.read(0x0C44) == kVecAgeReset && e.read(0x0C54) == 0 && e.read(0x0C48) == 0 &&
            e.read(0x1824 + 0x100) == 0xDEADBEEF,
        "vec_core_reset");
  e.vec_commit(200000, ctx, kVecAccepted);
  check(e.vec_sets().back().slot == 0, "vec_slot_after_core_reset");
}

// One channel's dumps with fixed sums, X stepping by 10,000 samples
Dump vector_dump(int ch, uint32_t generation, uint64_t x, bool first) {
  Dump d;
  d.channel = ch;
  d.generation = generation;
  d.first = first;
  d.int_len = 10;
  d.epoch_sample = x;
  d.carr_rate = 123456;
  d.code_rate = 1u << 28;
  d.acc[2] = 3000;
  d.acc[3] = 500;
  d.acc[4] = 8000;
  d.acc[5] = 1500;
  d.acc[6] = 2500;
  d.acc[7] = -300;
  d.acc[10] = 200;
  d.acc[11] = -100;
  return d;
}

void test_vector_loops() {
  const uint32_t delay = 1000, age = 20000;
  const int ch = 5;
  LoopEngine e, scalar;
  for (LoopEngine* x : {&e, &scalar}) {
    x->set_delay(delay);
    x->write(0x0800 + 0x10 * ch, 3 | (4u << 8));
    for (uint32_t k = 0; k < 8; ++k) x->write(0x1000 + 0x20 * ch + 4 * k, coef_word(20000 + 1000 * int(k), 24));
    x->write(0x0C44, age);
  }
  // dC = G0 * V0 = 2^31, and k = dC * 27,000 / 2^24 from coefficient A
  const int64_t dc = int64_t(1) << 31;
  const int64_t r0c = (int64_t(700000) << 32) + dc, r0p = (int64_t((1 << 28) + 77) << 32) + dc * 27000 / (1 << 24);
  const int32_t r1c = -40000, r1p = -3;
  e.write(0x1800 + 0x20 * ch + 0, 700000);
  e.write(0x1800 + 0x20 * ch + 4, (1u << 28) + 77);
  e.write(0x1800 + 0x20 * ch + 8, uint32_t(r1c));
  e.write(0x1800 + 0x20 * ch + 12, uint32_t(r1p));
  e.write(0x1800 + 0x20 * ch + 16, 1u << 16);
  e.write(0x0C50, 1u << 15);
  e.set_vec_mode(ch, 2);
  VecCommitContext ctx = commit_context(0);
  ctx.generation[ch] = 3;

  // Scalar until the set applies, then the first vector update keeps the scalar carrier rate
  LoopRecord a = e.process(vector_dump(ch, 3, 10000, true));
  LoopRecord b = scalar.process(vector_dump(ch, 3, 10000, true));
  check(a.carr_rate == b.carr_rate && a.code_rate == b.code_rate && !a.set_used && a.vec_mode == 2,
        "vec_scalar_without_set");
  check(e.vec_commit(15000, ctx, kVecAccepted), "vec_loops_commit");
  e.vec_sweep_done();
  int64_t f_scalar_before = scalar.state(ch).f;
  a = e.process(vector_dump(ch, 3, 20000, false));
  b = scalar.process(vector_dump(ch, 3, 20000, false));
  int64_t pc1 = r0c + int64_t(r1c) * 6000;
  check(a.set_used && a.slot == 0 && !a.stale && a.carr_rate == b.carr_rate && e.state(ch).residual &&
            e.state(ch).f == scalar.state(ch).f - pc1 && e.state(ch).last_pred == pc1,
        "vec_first_update_keeps_rate", fmt("%g %g %g", a.carr_rate, b.carr_rate, double(f_scalar_before)));
  int64_t pp1 = r0p + int64_t(r1p) * 6000;
  check(a.code_rate == uint32_t((pp1 + (int64_t(1) << 31)) >> 32) && e.state(ch).h == pp1, "vec_code_from_prediction",
        fmt("%g %g", a.code_rate, double((pp1 + (int64_t(1) << 31)) >> 32)));

  // The carrier filter goes on, and the output adds the prediction
  a = e.process(vector_dump(ch, 3, 30000, false));
  b = scalar.process(vector_dump(ch, 3, 30000, false));
  int64_t pc2 = r0c + int64_t(r1c) * 16000;
  int64_t oc = scalar.state(ch).f + LoopEngine::term(b.e_phase, coef_word(20000, 24)) - pc1 + pc2;
  check(e.state(ch).f == scalar.state(ch).f - pc1 && a.carr_rate == int32_t((oc + (int64_t(1) << 31)) >> 32),
        "vec_carrier_residual", fmt("%g %g", a.carr_rate, b.carr_rate));

  // At the age limit and one sample past it
  a = e.process(vector_dump(ch, 3, 15000 + age - delay, false));
  scalar.process(vector_dump(ch, 3, 15000 + age - delay, false));
  check(a.set_used && !a.stale && !e.irq_vec_stale, "vec_at_age_limit");
  a = e.process(vector_dump(ch, 3, 15001 + age - delay, false));
  scalar.process(vector_dump(ch, 3, 15001 + age - delay, false));
  int64_t pc_limit = r0c + int64_t(r1c) * age;
  check(a.stale && e.irq_vec_stale && e.state(ch).last_pred == pc_limit &&
            (loop_record(a, 0)[3] >> 23 & 0x3F) == (2u | (1u << 2) | (0u << 3) | (1u << 5)),
        "vec_past_age_limit");

  // Mode 1 keeps the scalar carrier: the residual is added back, the code stays predicted
  e.set_vec_mode(ch, 1);
  a = e.process(vector_dump(ch, 3, 40000, false));
  b = scalar.process(vector_dump(ch, 3, 40000, false));
  check(!e.state(ch).residual && e.state(ch).f == scalar.state(ch).f - pc1 + pc_limit && a.set_used && a.vec_mode == 1,
        "vec_add_back");

  // Mode 3 acts as off and reports its field, with no set
  e.set_vec_mode(ch, 3);
  a = e.process(vector_dump(ch, 3, 50000, false));
  check(!a.set_used && a.vec_mode == 3 && (loop_record(a, 0)[3] >> 23 & 0x3F) == 3, "vec_mode_reserved");

  // Another generation, or an aborted sweep, leaves the channel scalar without falling back to an older set
  e.set_vec_mode(ch, 2);
  a = e.process(vector_dump(ch, 4, 60000, true));
  check(!a.set_used && (loop_record(a, 0)[3] >> 25 & 15) == 0, "vec_generation_mismatch");
  ctx.generation[ch] = 4;
  e.vec_commit(65000, ctx, kVecAccepted);
  e.vec_break();
  a = e.process(vector_dump(ch, 4, 70000, false));
  VecPrediction older = e.vec_predict(ch, 4, 0, 64000);
  check(!a.set_used && older.found && !older.usable, "vec_aborted_set_unused");

  // Freewheel from the losing dump on: F + Pc for the carrier, Pp for the code, H and Rc0 held
  LoopEngine fw;
  fw.set_delay(delay);
  fw.write(0x0C00, (1u << 24) | (1u << 16) | 0x1000);
  fw.write(0x0C04, 0x200);
  fw.write(0x0800 + 0x10 * ch, 3 | (1u << 8));
  for (uint32_t k = 0; k < 8; ++k) fw.write(0x1000 + 0x20 * ch + 4 * k, coef_word(20000, 24));
  fw.write(0x1800 + 0x20 * ch + 8, uint32_t(r1c));
  fw.write(0x1800 + 0x20 * ch + 12, 5);
  fw.set_vec_mode(ch, 2);
  VecCommitContext fctx = commit_context(0);
  fctx.generation[ch] = 1;
  fw.vec_commit(5000, fctx, kVecAccepted);
  LoopRecord locked = fw.process(vector_dump(ch, 1, 10000, true));
  int64_t f_locked = fw.state(ch).f, h_locked = fw.state(ch).h;
  int32_t rc0_locked = fw.state(ch).rc0;
  Dump weak = vector_dump(ch, 1, 20000, false);
  weak.acc[4] = weak.acc[5] = 0;
  LoopRecord lost = fw.process(weak);
  int64_t pc = int64_t(r1c) * 16000;
  check(locked.code_lock && lost.lock_lost && lost.freewheel && lost.set_used && fw.state(ch).f == f_locked &&
            lost.carr_rate == int32_t((f_locked + pc + (int64_t(1) << 31)) >> 32) && lost.code_rate == 0 &&
            fw.state(ch).h == h_locked && fw.state(ch).rc0 == rc0_locked && h_locked == int64_t(5) * 6000,
        "vec_freewheel", fmt("%g %g", lost.carr_rate, double((f_locked + pc + (int64_t(1) << 31)) >> 32)));
  fw.set_vec_mode(ch, 1);
  lost = fw.process(vector_dump(ch, 1, 30000, false));
  check(lost.freewheel && lost.carr_rate == 123456 && fw.state(ch).f == f_locked + pc, "vec_freewheel_mode1_add_back",
        fmt("%g", lost.carr_rate));

  // A wide channel's set is at 2S with twice the age limit
  LoopEngine w;
  w.write(0x0C44, 1000);
  VecCommitContext wctx = commit_context(kIndexMask - 2000);
  wctx.generation[9] = 1;
  wctx.stream[9] = kStreamWide;
  w.write(0x1800 + 0x20 * 9 + 8, uint32_t(-7));
  w.vec_commit(kIndexMask - 10, wctx, kVecAccepted);
  uint64_t at = (2 * (kIndexMask - 10)) & kIndexMask;
  VecPrediction p0 = w.vec_predict(9, 1, kStreamWide, at - 1);
  VecPrediction p1 = w.vec_predict(9, 1, kStreamWide, (at + 2000) & kIndexMask);
  VecPrediction p2 = w.vec_predict(9, 1, kStreamWide, (at + 2001) & kIndexMask);
  check(!p0.found && p1.usable && !p1.stale && p1.age == 2000 && p1.carr == -14000 && p2.stale && p2.carr == -14000 &&
            w.vec_sets().back().rows[9].wide,
        "vec_wide_age_limit");
}

void test_vector_model() {
  ChannelConfig cfg;
  check(cfg.write(0x00, 0x38, true) == 0x38 && cfg.vec == 3 && cfg.write(0x00, 0x38, false) == 0, "vec_ch_cfg_field");

  Model m(BuildConfig{2, true, true, true});
  Command s = start_command(3, 20000);
  s.stream = kStreamWide;
  m.accept(s);
  m.accept(start_command(4, 20000));
  m.accept(start_command(4, 30000));
  VecCommitContext ctx = m.vec_context(5, 6);
  check(ctx.generation[3] == 1 && ctx.stream[3] == kStreamWide && ctx.generation[4] == 2 && ctx.stream[4] == 0 &&
            ctx.time_now_min == 5 && ctx.time_now_max == 6,
        "vec_context_latch");
  m.loop().vec_commit(100000, ctx, kVecAccepted);
  m.stream_break();
  check(m.loop().vec_sets().back().cleared && m.loop().vec_sets().back().aborted, "vec_model_break_clears");
}

// WIDE STREAM

// Blanker and two notches of the wide stream written out from the rules with whole
// histories: F per pair, g per sample, the step shift per sample
struct WideItfReference {
  std::vector<int64_t> g[2];
  std::vector<uint32_t> m[2];
  std::vector<uint32_t> freq[2];  // F of pair p
  int64_t s_re[2] = {0, 0}, s_im[2] = {0, 0};
  uint32_t hold = 0;
  WideItfReference() {
    freq[0].push_back(0);
    freq[1].push_back(0);
  }
  void step(uint64_t i, uint32_t ctrl, uint32_t blank, uint32_t mu_raw, int32_t& re, int32_t& im) {
    uint32_t mu = ItfUnit::mu_write(mu_raw);
    int64_t x_re = re, x_im = im;
    bool zero = false;
    if (!(ctrl & 1)) {
      hold = 0;
    } else if (std::llabs(x_re) + std::llabs(x_im) > 128 * int64_t(blank & 0xFF)) {
      zero = true;
      hold = (blank >> 8) & 0xFFFF;
    } else if (hold > 0) {
      zero = true;
      --hold;
    }
    if (zero) x_re = x_im = 0;
    uint64_t p = i / 2;
    for (int j = 0; j < 2; ++j) {
      bool en = (ctrl >> (1 + j)) & 1;
      uint32_t pole = (mu >> (8 + 4 * j)) & 15;
      int64_t gi = 0;
      if (en) {
        int64_t z_re, z_im;
        ItfUnit::factor(freq[j][p], z_re, z_im);
        int64_t w_re = (z_re * s_re[j] - z_im * s_im[j] + 8192) >> 14;
        int64_t w_im = (z_re * s_im[j] + z_im * s_re[j] + 8192) >> 14;
        int64_t q_re = (w_re + (int64_t(1) << (pole - 1))) >> pole;
        int64_t q_im = (w_im + (int64_t(1) << (pole - 1))) >> pole;
        auto sat = [](int64_t v, int bits) {
          int64_t top = (int64_t(1) << (bits - 1)) - 1;
          return std::min(top, std::max(-top - 1, v));
        };
        s_re[j] = sat(x_re + w_re - q_re, 28);
        s_im[j] = sat(x_im + w_im - q_im, 28);
        int64_t y_re = sat(x_re - q_re, 17), y_im = sat(x_im - q_im, 17);
        gi = y_re * q_im - y_im * q_re;
        x_re = y_re;
        x_im = y_im;
      } else {
        s_re[j] = s_im[j] = 0;
      }
      g[j].push_back(gi);
      m[j].push_back((mu >> (4 * j)) & 15);
      if (i & 1) {
        int64_t sum = p >= 3 ? g[j][2 * p - 6] + g[j][2 * p - 5] : 0;
        int64_t step = p >= 3 ? int64_t(1) << m[j][2 * p - 6] : 0;
        int64_t u = sum > 0 ? step : sum < 0 ? -step : 0;
        freq[j].push_back(uint32_t(freq[j][p] - uint32_t(u)));
      }
    }
    re = int32_t(x_re);
    im = int32_t(x_im);
  }
};

void test_wide() {
  // Two DC recursion steps per clock are the main recursion over the wide samples in order
  BuildConfig build{2, false, false, true};
  Model m(build);
  m.fe_start(false, 0, 4096 * 3);
  FrontEnd plain;
  plain.start(false, 0, 0);
  std::mt19937_64 rng(0x71de0001);
  std::vector<int8_t> wi, wq;
  const uint64_t edges = 6000;
  for (uint64_t n = 0; n < edges; ++n) {
    int8_t zi[2] = {0, 0}, zq[2] = {0, 0};
    int8_t pi[2], pq[2];
    for (int e = 0; e < 2; ++e) {
      pi[e] = int8_t(40 + int(rng() % 61) - 30);
      pq[e] = int8_t(-25 + int(rng() % 41) - 20);
      wi.push_back(pi[e]);
      wq.push_back(pq[e]);
    }
    m.fe_input(zi, zq, pi, pq);
  }
  FeSettings main_set[2];
  FeSettings wide_set;
  wide_set.gain = 1900;
  wide_set.dc_shift = 5;
  wide_set.hist_log2 = 10;
  main_set[0].hist_log2 = 10;
  m.fe_apply(main_set, 1024, wide_set);
  FeSettings wide_plain = wide_set;
  wide_plain.hist_log2 = 11;
  plain.schedule_apply(2048, wide_plain);
  bool same = true;
  for (uint64_t k = 0; k < 2 * edges; ++k) {
    uint8_t want = plain.step(wi[k], wq[k]);
    if (m.ring_sample(kStreamWide, k) != want) same = false;
  }
  check(same, "wide_dc_two_steps_per_clock");
  const std::vector<HistWindow>& wide_hist = m.hist(kStreamWide);
  bool hist_ok = !wide_hist.empty() && wide_hist.size() == m.hist(0).size();
  for (size_t k = 0; hist_ok && k < wide_hist.size(); ++k) {
    const HistWindow& a = wide_hist[k];
    hist_ok = a.last_sample == 2 * m.hist(0)[k].last_sample + 1 && a.seq == m.hist(0)[k].seq;
    uint32_t total = 0;
    for (uint32_t c : a.count) total += c;
    if (k > 0) hist_ok = hist_ok && total == 2 * 2 * 1024;
  }
  check(hist_ok, "wide_hist_windows", fmt("%g windows", wide_hist.size()));
  RingWord rw = m.ring_word(kStreamWide, 5);
  check((rw.lo & 0xFF) == m.ring_sample(kStreamWide, 80) && (rw.hi >> 56) == m.ring_sample(kStreamWide, 95),
        "wide_ring_word");
  check(wide_ring_word_held(100, 8292) && !wide_ring_word_held(99, 8292) && !wide_ring_word_held(8292, 8292),
        "wide_ring_held");

  // Notches with F per pair against the rules written out per sample
  ItfUnit unit;
  unit.start(0, true);
  WideItfReference ref;
  bool itf_same = true;
  uint64_t first_bad = 0;
  const uint64_t wide_samples = 40000;
  for (uint64_t i = 0; i < wide_samples; ++i) {
    FeSettings st;
    st.itf_ctrl = i < 30000 ? 7 : (i < 34000 ? 5 : 7);
    st.itf_blank = 200 | (5u << 8);
    st.itf_mu = i < 12000 ? 0x66FF : 0x5478;
    double t = double(i);
    int32_t re = int32_t(std::lround(7000.0 * std::cos(2 * M_PI * 0.0377 * t) + 3000.0 * std::cos(-2 * M_PI * 0.151 * t))) +
                 int32_t(rng() % 401) - 200;
    int32_t im = int32_t(std::lround(7000.0 * std::sin(2 * M_PI * 0.0377 * t) + 3000.0 * std::sin(-2 * M_PI * 0.151 * t))) +
                 int32_t(rng() % 401) - 200;
    if (i % 5000 < 3) re += 30000;
    int32_t a_re = re, a_im = im;
    unit.step(st, a_re, a_im);
    ref.step(i, st.itf_ctrl, st.itf_blank, st.itf_mu, re, im);
    uint64_t p_next = (i + 1) / 2;
    bool freq_ok = !(i & 1) || (unit.freq(0) == ref.freq[0][p_next] && unit.freq(1) == ref.freq[1][p_next]);
    if (itf_same && (a_re != re || a_im != im || !freq_ok)) {
      itf_same = false;
      first_bad = i;
    }
  }
  check(itf_same, "wide_notch_pairwise_update", fmt("first difference at %g", double(first_bad)));
  check(unit.freq(0) != 0 && unit.snapshots().size() == wide_samples / kWideItfWindow &&
            unit.snapshots()[0].seq == 1 && unit.snapshots()[0].last_sample == kWideItfWindow - 1 &&
            unit.snapshots()[0].freq[0] == ref.freq[0][4096],
        "wide_itf_snapshot_windows");

  // Stream numbers of two bits
  Command c = start_command(5, 1234);
  c.stream = kStreamWide;
  CommandRegs r = c.encode();
  check(((r.code >> 16) & 3) == 2 && Command::decode(r, c.issue_word()).stream == 2, "wide_cmd_code_stream");
  AcqRequest aq;
  aq.stream = kStreamWide;
  check(((aq.encode().code >> 2) & 3) == 2 && AcqRequest::decode(aq.encode()).stream == 2, "wide_acq_code_stream");

  Dump d;
  d.channel = 4;
  d.stream = kStreamWide;
  d.epoch_sample = 1000;
  std::vector<uint64_t> w = dump_record(d, 0, 0x100000);
  Dump back;
  check(((w[0] >> 60) & 3) == 2 && (w[1] & kIndexMask) == 0x200000 + 1000 && decode_dump(w, back, 0x100000) &&
            back.stream == 2 && back.epoch_sample == 1000,
        "wide_dump_record");
  Epoch e;
  e.entry[6].valid = true;
  e.entry[6].stream = kStreamWide;
  e.entry[6].carr_phase = 0xFFFFFFFF;
  std::vector<uint64_t> ew = epoch_record(e, 0);
  check(((ew[2 + 18] >> 47) & 1) == 0 && ew[2 + 20] == 0x1FFFFFFFFULL, "wide_epoch_entry_stream");
  LoopRecord lr;
  lr.stream = kStreamWide;
  lr.dump_sample = 77;
  check((loop_record(lr, 0, 500)[1] & kIndexMask) == 1077, "wide_loop_record_origin");

  // Judge: absent streams, the wide start_old limit, the epoch at 2E
  Model one(BuildConfig{2, true, true, false});
  one.fe_start(false, 0);
  JudgeContext ctx = running_context(20000);
  ctx.ring2_wr_word_min = ctx.ring2_wr_word_max = 40000;
  Command wide_start = start_command(1, 16 * 40000);
  wide_start.stream = kStreamWide;
  check(one.judge(wide_start, ctx).allowed == 1u << kStream, "wide_stream_absent");
  m.fe_start(false, 0);
  check(m.judge(wide_start, ctx).allowed == 1u << kAccepted, "wide_start_accepted");
  Command three = wide_start;
  three.stream = 3;
  check(m.judge(three, ctx).allowed == 1u << kStream, "stream_three_refused");
  int64_t limit = 16 * (40000 - 8192 + 144);
  Command old_start = wide_start;
  old_start.idx = uint64_t(limit - 1);
  Command edge_start = wide_start;
  edge_start.idx = uint64_t(limit);
  check(m.judge(old_start, ctx).allowed == 1u << kStartOld && m.judge(edge_start, ctx).allowed == 1u << kAccepted,
        "wide_start_old_limit");
  ctx.epoch_done_valid = true;
  ctx.epoch_done_min = ctx.epoch_done_max = 8 * 40000 - 2;
  Command at_epoch = wide_start;
  at_epoch.idx = 16 * 40000 - 4;
  Command after_epoch = wide_start;
  after_epoch.idx = 16 * 40000 - 3;
  check(m.judge(at_epoch, ctx).allowed == 1u << kStartEpoch && m.judge(after_epoch, ctx).allowed == 1u << kAccepted,
        "wide_start_epoch_at_2e");

  AcqStartContext actx;
  actx.wr_word_min = actx.wr_word_max = 40000;
  AcqRequest wide_req;
  wide_req.stream = kStreamWide;
  wide_req.code.set_gps_l5(1, false);
  wide_req.code.size = 2;
  wide_req.dec_step = 1u << 30;
  wide_req.c0 = uint64_t(limit);
  check(acq_judge_start(wide_req, actx) == 1u << kAcqStream, "wide_acq_stream_absent");
  actx.has_wide = true;
  AcqRequest old_req = wide_req;
  old_req.c0 = uint64_t(limit - 1);
  check(acq_judge_start(wide_req, actx) == 1u << kAcqAccepted && acq_judge_start(old_req, actx) == 1u << kAcqOld,
        "wide_acq_old_limit");

  AcqResult ar;
  ar.stream = kStreamWide;
  ar.c0 = 160;
  ar.hand_armed = true;
  ar.s_h = 3200;
  std::vector<uint64_t> aw = ar.record(0, 1000);
  check(aw[1] == (2160 | uint64_t(2) << 48) && aw[7] == 5200 && acq_handoff_command(wide_req, ar).stream == 2,
        "wide_acq_record_handoff");

  // A wide channel on a tone: dumps and latches in wide samples, the latch at 2E
  Model t(build);
  t.fe_start(false, 0, 32);
  for (uint64_t n = 0; n < 20000; ++n) {
    int8_t zi[2] = {0, 0}, zq[2] = {0, 0};
    int8_t pi[2], pq[2];
    for (int e2 = 0; e2 < 2; ++e2) {
      double ph = 2 * M_PI * 0.01 * double(2 * n + e2);
      pi[e2] = int8_t(std::lround(40 * std::cos(ph)));
      pq[e2] = int8_t(std::lround(40 * std::sin(ph)));
    }
    t.fe_input(zi, zq, pi, pq);
  }
  EpochConfig ec;
  ec.first = 3001;
  ec.per_int = 4000;
  t.set_epochs(ec, true);
  ChannelConfig cfg;
  cfg.set_gps_l5(1, false);
  t.set_channel_config(2, cfg);
  Command ws = start_command(2, 1000, kL5Length);
  ws.stream = kStreamWide;
  ws.carr_rate = int32_t(0.01 * 4294967296.0);
  ws.code_rate = 1u << 30;
  ws.code_phase = uint64_t(10000) << 32;
  t.accept(ws);
  t.accept(start_command(3, 1000, 1023));
  t.advance_to(19999);
  std::vector<Dump> dumps = t.take_dumps();
  int wide_dumps = 0;
  for (const Dump& x : dumps)
    if (x.channel == 2)
      wide_dumps += x.stream == 2 && x.epoch_sample >= 1920 && (x.epoch_sample - 1920) % (4 * kL5Length) == 0 ? 1 : -10;
  Epoch e0;
  bool latched = t.epoch(0, e0) && e0.entry[2].valid && e0.entry[2].stream == 2 &&
                 e0.entry[2].code_phase == ((uint64_t(10000) << 32) + (uint64_t(2 * 3001 - 1000) << 30)) % (uint64_t(kL5Length) << 32) &&
                 e0.entry[3].valid && e0.entry[3].code_phase == (uint64_t(3001 - 1000) << 26);
  check(wide_dumps == 1, "wide_channel_dumps", fmt("%g", wide_dumps));
  check(latched, "wide_channel_latch_at_2e");
  // A loop-owned wide channel: LOOP_DELAY counts wide samples, records carry wide indices
  Model lm(BuildConfig{2, true, true, true});
  lm.fe_start(false, 0, 64);
  for (uint64_t n = 0; n < 30000; ++n) {
    int8_t zi[2] = {0, 0}, zq[2] = {0, 0};
    int8_t pi[2] = {int8_t(n % 7 - 3), int8_t(n % 5 - 2)}, pq[2] = {int8_t(n % 3 - 1), int8_t(n % 11 - 5)};
    lm.fe_input(zi, zq, pi, pq);
  }
  ChannelConfig owned;
  owned.set_gps_l5(1, false);
  owned.owner = 1;
  lm.set_channel_config(6, owned);
  lm.loop().set_delay(1000);
  Command ls = start_command(6, 2000, kL5Length);
  ls.stream = kStreamWide;
  ls.code_rate = 1u << 30;
  ls.code_phase = uint64_t(10000) << 32;
  lm.accept(ls);
  lm.advance_to(29999);
  std::vector<Dump> owned_dumps = lm.take_dumps();
  const auto& recs = lm.loop().records;
  bool loop_ok = !recs.empty() && recs.size() == owned_dumps.size();
  for (size_t k = 0; loop_ok && k < recs.size(); ++k)
    loop_ok = recs[k].stream == 2 && recs[k].dump_sample == owned_dumps[k].epoch_sample &&
              recs[k].update_sample == owned_dumps[k].epoch_sample + 1000 &&
              (loop_record(recs[k], 0, 64)[1] & kIndexMask) == 128 + owned_dumps[k].epoch_sample;
  check(loop_ok, "wide_loop_delay_in_wide_samples", fmt("%g records", double(recs.size())));

  ChannelView view = t.channel(2);
  check(view.stream == 2 && view.next_sample == 40000, "wide_channel_view", fmt("%g", double(view.next_sample)));
}

}  // namespace

int main() {
  test_ca_codes();
  test_l5_codes();
  test_short_cycle();
  test_memory_code();
  test_epoch_stepping();
  test_fe_basics();
  test_real_if();
  test_tracking_ca();
  test_tracking_memory_boc();
  test_tracking_real_if();
  test_phase_sums();
  test_int_len_and_restart();
  test_latch_validity();
  test_update_on_epoch();
  test_epoch_reenable();
  test_epoch_reenable_block();
  test_epoch_window();
  test_channel_view();
  test_restart_before_stop(0);
  test_restart_before_stop(kStreamWide);
  test_takeover_latch();
  test_start_window();
  test_judge();
  test_index_wrap();
  test_records();
  test_time();
  test_generator();
  test_itf();
  test_loop_engine();
  test_vector_rows();
  test_vector_commit();
  test_vector_loops();
  test_vector_model();
  test_wide();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
