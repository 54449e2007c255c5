#include "siggen.h"

#include <algorithm>
#include <cmath>
#include <string>

namespace chb {
namespace gen {

namespace {

const uint8_t kCaTaps[32][2] = {
    {2, 6}, {3, 7}, {4, 8}, {5, 9},  {1, 9}, {2, 10}, {1, 8}, {2, 9},  {3, 10}, {2, 3}, {3, 4},
    {5, 6}, {6, 7}, {7, 8}, {8, 9},  {9, 10}, {1, 4}, {2, 5}, {3, 6}, {4, 7},  {5, 8}, {6, 9},
    {1, 3}, {4, 6}, {5, 7}, {6, 8},  {7, 9}, {8, 10}, {1, 6}, {2, 7}, {3, 8},  {4, 9}};

// Interface Specification, Navstar GPS Space Segment/User Segment L5 Interfaces: initial XB
// states of the table of code phase assignments, stage 1 first, and the Neuman-Hofman codes of
// the section on the L5 codes, first bit first.
const char* const kL5XbInitial[2][4] = {
    {"0101011100100", "1100000110101", "0100000001000", "1011000100110"},
    {"1001011001100", "0100011110110", "1111000100011", "0011101101010"}};
const char* const kNh10 = "0000110101";
const char* const kNh20 = "00000100110101001110";

double frac(double x) { return x - std::floor(x); }

// One step of a 13-stage register, reg[0] is stage 1; returns stage 13 before the step
int step13(std::vector<uint8_t>& reg, const std::vector<int>& taps)
{
  int out = reg[12];
  int feedback = 0;
  for (int t : taps) feedback ^= reg[t - 1];
  for (int i = 12; i > 0; --i) reg[i] = reg[i - 1];
  reg[0] = uint8_t(feedback);
  return out;
}

const std::vector<int> kXaTaps = {9, 10, 12, 13};
const std::vector<int> kXbTaps = {1, 3, 4, 6, 7, 8, 12, 13};

uint64_t mix64(uint64_t x) {
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

}  // namespace

std::vector<uint8_t> SigGen::ca_code(int prn) {
  // Shift registers in the textbook orientation: stage 1 first
  int g1[10];
  int g2[10];
  for (int i = 0; i < 10; ++i) g1[i] = g2[i] = 1;
  int a = kCaTaps[(prn - 1) & 31][0] - 1;
  int b = kCaTaps[(prn - 1) & 31][1] - 1;
  std::vector<uint8_t> chips(1023);
  for (int x = 0; x < 1023; ++x) {
    chips[x] = static_cast<uint8_t>(g1[9] ^ g2[a] ^ g2[b]);
    int f1 = g1[2] ^ g1[9];
    int f2 = g2[1] ^ g2[2] ^ g2[5] ^ g2[7] ^ g2[8] ^ g2[9];
    for (int i = 9; i > 0; --i) {
      g1[i] = g1[i - 1];
      g2[i] = g2[i - 1];
    }
    g1[0] = f1;
    g2[0] = f2;
  }
  return chips;
}

std::vector<uint8_t> SigGen::l5_xb_initial(int prn, bool pilot) {
  std::vector<uint8_t> reg(13, 0);
  if (prn < 1 || prn > 4) return reg;
  const char* stages = kL5XbInitial[pilot ? 1 : 0][prn - 1];
  for (int i = 0; i < 13; ++i) reg[i] = uint8_t(stages[i] == '1');
  return reg;
}

std::vector<uint8_t> SigGen::l5_xb_advanced(uint32_t chips) {
  std::vector<uint8_t> reg(13, 1);
  for (uint32_t k = 0; k < chips; ++k) step13(reg, kXbTaps);
  return reg;
}

// XA is reset to all ones after 8,190 chips, one short of its period, and XB runs on
std::vector<uint8_t> SigGen::l5_code(int prn, bool pilot) {
  std::vector<uint8_t> xa(13, 1);
  std::vector<uint8_t> xb = l5_xb_initial(prn, pilot);
  std::vector<uint8_t> chips(kL5Chips);
  for (uint32_t x = 0; x < kL5Chips; ++x) {
    if (x == 8190) xa.assign(13, 1);
    chips[x] = uint8_t(step13(xa, kXaTaps) ^ step13(xb, kXbTaps));
  }
  return chips;
}

std::vector<uint8_t> SigGen::nh_code(bool pilot) {
  std::string bits = pilot ? kNh20 : kNh10;
  std::vector<uint8_t> code;
  for (char c : bits) code.push_back(uint8_t(c == '1'));
  return code;
}

std::vector<uint8_t> SigGen::random_code(uint32_t length, uint64_t seed) {
  std::mt19937_64 rng(seed);
  std::vector<uint8_t> chips(length);
  for (uint32_t x = 0; x < length; ++x) chips[x] = static_cast<uint8_t>(rng() >> 63);
  return chips;
}

int8_t SigGen::quantize(double v) {
  long r = std::lround(v);
  if (r > 127) r = 127;
  if (r < -128) r = -128;
  return static_cast<int8_t>(r);
}

SigGen::SigGen(const GenConfig& cfg) : cfg_(cfg), rng_(cfg.seed) {}

GenConfig SigGen::wide_config(const GenConfig& main) {
  GenConfig wide = main;
  wide.fs = 2.0 * main.fs;
  wide.real_if = false;
  wide.if_hz = 0.0;
  wide.seed = mix64(main.seed ^ 0x5749444555ull);
  return wide;
}

std::array<Satellite, 2> SigGen::l5_signal(int prn, const Satellite& motion) {
  std::array<Satellite, 2> pair;
  for (int k = 0; k < 2; ++k) {
    Satellite& s = pair[k];
    s = motion;
    s.prn = 0;
    s.chips = l5_code(prn, k == 1);
    s.secondary = nh_code(k == 1);
    s.boc = false;
    s.chip_hz = kL5ChipHz;
    s.carrier_hz = kL5Hz;
    s.cn0_dbhz = motion.cn0_dbhz - 10.0 * std::log10(2.0);
    if (motion.amplitude >= 0) s.amplitude = motion.amplitude / std::sqrt(2.0);
    if (k == 0) {
      s.bit_periods = 10;
    } else {
      s.data.clear();
      s.carr_phase = motion.carr_phase + 0.25;
    }
  }
  return pair;
}

Satellite SigGen::memory_signal(uint64_t code_seed, const Satellite& motion, uint32_t length) {
  Satellite s = motion;
  s.prn = 0;
  s.chips = random_code(length, code_seed);
  s.chip_hz = kL5ChipHz;
  s.carrier_hz = kL5Hz;
  return s;
}

void SigGen::add(const Satellite& sat) {
  sats_.push_back(sat);
  codes_.push_back(sat.prn > 0 ? ca_code(sat.prn) : sat.chips);
  if (codes_.back().empty()) codes_.back().assign(1, 0);
  double a = sat.amplitude;
  if (a < 0) {
    double cn0 = std::pow(10.0, sat.cn0_dbhz / 10.0);
    if (cfg_.real_if)
      a = 2.0 * cfg_.noise_sigma * std::sqrt(cn0 / (2.0 * cfg_.fs));
    else
      a = cfg_.noise_sigma * std::sqrt(2.0 * cn0 / cfg_.fs);
  }
  amp_.push_back(a);
  range0_.push_back(sat.sky ? sat.sky->range(sat.sky_sat, 0.0).range : 0.0);
  path_.emplace_back();
}

void SigGen::add(const Tone& tone) { tones_.push_back(tone); }
void SigGen::add(const Pulse& pulse) { pulses_.push_back(pulse); }

double SigGen::amplitude(size_t sat) const { return amp_.at(sat); }

// A real signal of mean power P has amplitude sqrt(2 P), a complex one sqrt(P).
double SigGen::tone_amplitude(const Tone& tone) const {
  if (tone.power < 0) return tone.amplitude;
  return std::sqrt((cfg_.real_if ? 2.0 : 1.0) * tone.power);
}

double SigGen::pulse_amplitude(const Pulse& pulse) const {
  return std::sqrt((cfg_.real_if ? 2.0 : 1.0) * std::max(0.0, pulse.power));
}

// Hashed rather than drawn from the noise generator, so pulses never shift the
// noise sequence and a phase does not depend on how the output is chunked.
double SigGen::pulse_phase(size_t pulse, uint64_t repetition) const {
  const Pulse& p = pulses_[pulse];
  if (!p.random_phase) return p.phase;
  uint64_t h = mix64(cfg_.seed ^ mix64(pulse + 1) ^ mix64(repetition * 0x2545F4914F6CDD1Dull + 7));
  return static_cast<double>(h >> 11) * (1.0 / 9007199254740992.0);
}

double SigGen::doppler(size_t sat, double n) const {
  const Satellite& s = sats_.at(sat);
  if (s.sky) return -s.sky->range(s.sky_sat, n / cfg_.fs).rate * s.carrier_hz / kLightSpeed;
  return s.doppler_hz + s.doppler_rate * (n / cfg_.fs);
}

double SigGen::doppler_rate(size_t sat, double n) const {
  const Satellite& s = sats_.at(sat);
  if (s.sky) return -s.sky->range(s.sky_sat, n / cfg_.fs).accel * s.carrier_hz / kLightSpeed;
  return s.doppler_rate;
}

bool SigGen::blocked(size_t sat, double n) const {
  const Satellite& s = sats_.at(sat);
  return s.sky && s.sky->blocked(s.sky_sat, n / cfg_.fs);
}

// Carrier cycles gained over the nominal carrier since sample 0
double SigGen::doppler_cycles(size_t sat, double t) const {
  const Satellite& s = sats_[sat];
  if (s.sky) return -(s.sky->range(s.sky_sat, t).range - range0_[sat]) * s.carrier_hz / kLightSpeed;
  return s.doppler_hz * t + 0.5 * s.doppler_rate * t * t;
}

// The pseudorange over 1,024 samples from its value and two derivatives at the segment's
// middle, which is within 1e-12 m of the exact one at 2 g, so the orbit is not evaluated per
// sample.
double SigGen::path_cycles(size_t sat, double t) const {
  const Satellite& s = sats_[sat];
  if (!s.sky) return doppler_cycles(sat, t);
  PathSegment& seg = path_[sat];
  int64_t index = static_cast<int64_t>(std::floor(t * cfg_.fs / 1024.0));
  if (index != seg.index) {
    seg.index = index;
    seg.t = (static_cast<double>(index) + 0.5) * 1024.0 / cfg_.fs;
    Range r = s.sky->range(s.sky_sat, seg.t);
    seg.range = r.range - range0_[sat];
    seg.rate = r.rate;
    seg.accel = r.accel;
  }
  double dt = t - seg.t;
  return -(seg.range + seg.rate * dt + 0.5 * seg.accel * dt * dt) * s.carrier_hz / kLightSpeed;
}

double SigGen::carr_phase(size_t sat, double n) const {
  const Satellite& s = sats_.at(sat);
  double t = n / cfg_.fs;
  if (s.sky) return s.carr_phase + cfg_.carrier_offset + doppler_cycles(sat, t);
  return s.carr_phase + cfg_.carrier_offset + s.doppler_hz * t + 0.5 * s.doppler_rate * t * t;
}

double SigGen::code_phase(size_t sat, double n) const {
  const Satellite& s = sats_.at(sat);
  double t = n / cfg_.fs;
  return s.code_phase + s.chip_hz * t + s.chip_hz / s.carrier_hz * doppler_cycles(sat, t);
}

int32_t SigGen::carr_rate_word(size_t sat, double n) const {
  return static_cast<int32_t>(std::llround(doppler(sat, n) / cfg_.fs * 4294967296.0));
}

uint32_t SigGen::code_rate_word(size_t sat, double n) const {
  const Satellite& s = sats_.at(sat);
  double rate = s.chip_hz * (1.0 + doppler(sat, n) / s.carrier_hz);
  return static_cast<uint32_t>(std::llround(rate / cfg_.fs * 4294967296.0));
}

uint32_t SigGen::carr_phase_word(size_t sat, double n) const {
  return static_cast<uint32_t>(static_cast<uint64_t>(std::floor(frac(carr_phase(sat, n)) * 4294967296.0)));
}

uint64_t SigGen::code_phase_word(size_t sat, double n, uint32_t length) const {
  double chips = std::fmod(code_phase(sat, n), static_cast<double>(length));
  if (chips < 0) chips += length;
  uint64_t w = static_cast<uint64_t>(std::floor(chips * 4294967296.0));
  uint64_t limit = static_cast<uint64_t>(length) << 32;
  return w >= limit ? w - limit : w;
}

double SigGen::chip_value(const Satellite& s, const std::vector<uint8_t>& code, double chips) const {
  double length = static_cast<double>(code.size());
  double chip_floor = std::floor(chips);
  int64_t period = static_cast<int64_t>(std::floor(chip_floor / length));
  int64_t x = static_cast<int64_t>(chip_floor) - period * static_cast<int64_t>(code.size());
  int bit = code[static_cast<size_t>(x)];
  if (!s.secondary.empty()) {
    int64_t n = static_cast<int64_t>(s.secondary.size());
    bit ^= s.secondary[static_cast<size_t>(((period % n) + n) % n)];
  }
  if (!s.data.empty()) {
    int64_t bit_index = period + s.data_offset;
    int64_t per = s.bit_periods ? s.bit_periods : 1;
    bit_index = (bit_index >= 0 ? bit_index : bit_index - per + 1) / per;
    int64_t n = static_cast<int64_t>(s.data.size());
    bit ^= s.data[static_cast<size_t>(((bit_index % n) + n) % n)] & 1;
  }
  if (s.boc && chips - chip_floor >= 0.5) bit ^= 1;
  return bit ? -1.0 : 1.0;
}

// Signal at output-sample time n (complex: both parts; real: q unused)
double SigGen::real_value(double n, double* q) const {
  double re = 0.0;
  double im = 0.0;
  double t = n / cfg_.fs;
  for (size_t k = 0; k < sats_.size(); ++k) {
    const Satellite& s = sats_[k];
    double code = 0.0, carr = 0.0;
    if (s.sky) {
      if (s.sky->blocked(s.sky_sat, t)) continue;
      double cycles = path_cycles(k, t);
      code = s.code_phase + s.chip_hz * t + s.chip_hz / s.carrier_hz * cycles;
      carr = s.carr_phase + cfg_.carrier_offset + cycles;
    } else {
      code = code_phase(k, n);
      carr = carr_phase(k, n);
    }
    double v = amp_[k] * chip_value(s, codes_[k], code);
    double phase = 2.0 * M_PI * (carr + (cfg_.real_if ? cfg_.if_hz * t : 0.0));
    re += v * std::cos(phase);
    im += v * std::sin(phase);
  }
  for (const Tone& tone : tones_) {
    double a = tone_amplitude(tone);
    double phase = 2.0 * M_PI * (tone.phase + tone.freq_hz * t + 0.5 * tone.rate_hz_s * t * t);
    re += a * std::cos(phase);
    im += a * std::sin(phase);
  }
  uint64_t sample = static_cast<uint64_t>(std::floor(n));
  for (size_t k = 0; k < pulses_.size(); ++k) {
    const Pulse& p = pulses_[k];
    if (sample < p.start) continue;
    uint64_t off = sample - p.start;
    uint64_t repetition = p.period ? off / p.period : 0;
    if (p.period) off %= p.period;
    if (off >= p.length || (p.count && repetition >= p.count)) continue;
    if (p.power < 0) {
      re += p.amplitude;
      im += p.amplitude;
    } else {
      double a = pulse_amplitude(p);
      double phase = 2.0 * M_PI * (pulse_phase(k, repetition) + p.freq_hz * t);
      re += a * std::cos(phase);
      im += a * std::sin(phase);
    }
  }
  if (q) *q = im;
  return re;
}

std::vector<Edge> SigGen::generate(uint64_t count) {
  std::vector<Edge> out(count);
  auto gauss = [&]() {
    // Box-Muller on raw 64-bit draws, so the sequence does not depend on the library
    double u1 = (static_cast<double>(rng_() >> 11) + 1.0) * (1.0 / 9007199254740992.0);
    double u2 = static_cast<double>(rng_() >> 11) * (1.0 / 9007199254740992.0);
    return std::sqrt(-2.0 * std::log(u1)) * std::cos(2.0 * M_PI * u2);
  };
  for (uint64_t e = 0; e < count; ++e) {
    double n = static_cast<double>(pos_ + e);
    if (!cfg_.real_if) {
      double q = 0.0;
      double i = real_value(n, &q);
      out[e].i = quantize(i + cfg_.noise_sigma * gauss());
      out[e].q = quantize(q + cfg_.noise_sigma * gauss());
    } else {
      double a = real_value(n, nullptr);
      double b = real_value(n + 0.5, nullptr);
      out[e].i = quantize(a + cfg_.noise_sigma * gauss());
      out[e].q = quantize(b + cfg_.noise_sigma * gauss());
    }
  }
  pos_ += count;
  return out;
}

}  // namespace gen
}  // namespace chb
