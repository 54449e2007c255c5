#include "loop_nav.h"

#include <algorithm>
#include <cmath>

namespace loopsky {

using chb::gen::kLightSpeed;
using chb::gen::Vec3;

namespace {

int32_t field16(uint64_t word, int lsb) { return int32_t(int16_t(uint16_t(word >> lsb))); }

int32_t round32(double v)
{
  return int32_t(std::llround(std::max(-2147483648.0, std::min(2147483647.0, v))));
}

// Coherent early-minus-late over the prompt mean, inverted: eC = -2 d / (1 - |d|) * 2^12
double code_offset(int32_t e_code)
{
  double q = -double(e_code) / 4096.0;
  return q / (2.0 + std::fabs(q));
}

}  // namespace

LoopFields decode_loop(const std::vector<uint64_t>& words)
{
  LoopFields f;
  if (words.size() != 4) return f;
  f.channel = int((words[0] >> 48) & 63);
  f.phase_lock = (words[0] >> 58) & 1;
  f.code_lock = (words[0] >> 59) & 1;
  f.freewheel = (words[0] >> 61) & 1;
  f.first = (words[0] >> 62) & 1;
  f.dump_sample = words[1] & ((1ull << 48) - 1);
  f.e_freq = field16(words[1], 48);
  f.carr_rate = int32_t(uint32_t(words[2]));
  f.code_rate = uint32_t(words[2] >> 32);
  f.cn0 = uint32_t(words[3] & 0xFFFF);
  f.vec = uint32_t((words[3] >> 23) & 3);
  f.set_used = (words[3] >> 25) & 1;
  f.slot = uint32_t((words[3] >> 26) & 3);
  f.stale = (words[3] >> 28) & 1;
  f.e_phase = field16(words[3], 32);
  f.e_code = field16(words[3], 48);
  return f;
}

NavFilter::NavFilter(std::shared_ptr<const chb::gen::Sky> orbits, const NavState& start, const NavSettings& settings)
    : orbits_(std::move(orbits)), state_(start), settings_(settings)
{
}

void NavFilter::add(const NavChannel& channel)
{
  channels_.push_back(channel);
  tracks_.emplace_back();
  rows_.emplace_back();
  excluded_.push_back(false);
}

NavState NavFilter::at(double t) const
{
  NavState s = state_;
  double dt = t - state_.t;
  s.t = t;
  s.position = state_.position + dt * state_.velocity + (0.5 * dt * dt) * state_.acceleration;
  s.velocity = state_.velocity + dt * state_.acceleration;
  s.bias = state_.bias + state_.drift * dt + 0.5 * state_.drift_rate * dt * dt;
  s.drift = state_.drift + state_.drift_rate * dt;
  return s;
}

double NavFilter::cn0(const Track& track, double int_s) const
{
  if (track.power.size() < 2) return 0.0;
  double prompt = 0.0, noise = 0.0;
  size_t recent = std::min<size_t>(4, track.power.size());
  for (size_t k = 0; k < track.power.size(); k++) {
    if (k + recent >= track.power.size()) prompt += track.power[k].first;
    noise += track.power[k].second;
  }
  prompt /= double(recent);
  noise /= double(track.power.size());
  return noise > 0.0 ? std::max(0.0, prompt / noise - 1.0) / int_s : 0.0;
}

void NavFilter::take(const chb::Dump& dump, const std::vector<uint64_t>& record)
{
  LoopFields f = decode_loop(record);
  size_t index = 0;
  while (index < channels_.size() && channels_[index].channel != dump.channel) index++;
  if (index == channels_.size()) return;
  const NavChannel& nc = channels_[index];
  Track& track = tracks_[index];
  if (dump.first) track = Track();

  // Prompt power over four dumps and noise power over sixteen, from the dump sums
  double ip = dump.acc[4], qp = dump.acc[5], in = dump.acc[10], qn = dump.acc[11];
  track.power.push_back({ip * ip + qp * qp, in * in + qn * qn});
  if (track.power.size() > 16) track.power.pop_front();
  const double int_s = double(dump.int_len) * nc.band.code_len / nc.band.chip_hz;
  double c_n0 = cn0(track, int_s);
  bool signal = c_n0 >= std::pow(10.0, settings_.min_cn0 / 10.0);
  const double t = double(dump.epoch_sample) / nc.band.fs;

  if (signal) {
    // Code: replica minus signal pseudorange at mid-integration
    double chip_m = kLightSpeed / nc.band.chip_hz;
    double sigma_d = std::sqrt(2.0 * nc.spacing / (4.0 * c_n0 * int_s));
    code_.push_back(Measure{index, t - int_s / 2, code_offset(f.e_code) * chip_m, sigma_d * chip_m});

    // Frequency: the NCO rate between the two prompts plus the phase advance, folded to a
    // quarter cycle so that a data-bit edge between the dumps drops out
    if (track.have_prev && !f.first) {
      double advance = double(f.e_freq) / 65536.0;
      if (advance > 0.25) advance -= 0.5;
      if (advance < -0.25) advance += 0.5;
      double nco = 0.5 * (double(track.prev_rate) + double(dump.carr_rate)) / 4294967296.0 * nc.band.fs;
      double doppler = nco + advance / int_s;
      double wavelength = kLightSpeed / nc.band.carrier_hz;
      double sigma_f = std::sqrt(2.0) / (2.0 * M_PI * int_s * std::sqrt(2.0 * c_n0 * int_s));
      freq_.push_back(Measure{index, t - int_s, -doppler * wavelength, sigma_f * wavelength});
    }
  }
  track.prev_rate = dump.carr_rate;
  track.have_prev = true;
}

std::array<double, 4> NavFilter::least_squares(const std::vector<Measure>& m, bool rate,
                                               std::vector<double>* residual)
{
  std::array<double, 4> x{};
  std::vector<std::array<double, 4>> h(m.size());
  std::vector<double> y(m.size());
  std::vector<bool> use(m.size(), true);
  for (size_t k = 0; k < m.size(); k++) {
    NavState s = at(m[k].t);
    chb::gen::Kinematics sat = orbits_->satellite(channels_[m[k].index].satellite, m[k].t);
    Vec3 u = chb::gen::unit(sat.position - s.position);
    h[k] = {-u.x, -u.y, -u.z, 1.0};
    y[k] = rate ? m[k].value - (chb::gen::dot(u, sat.velocity - s.velocity) + s.drift) : m[k].value;
  }
  int used = 0;
  for (int pass = 0; pass < 3; pass++) {
    double n[4][5] = {};
    used = 0;
    for (size_t k = 0; k < m.size(); k++) {
      if (!use[k]) continue;
      double w = 1.0 / (m[k].sigma * m[k].sigma);
      for (int a = 0; a < 4; a++) {
        for (int b = 0; b < 4; b++) n[a][b] += w * h[k][a] * h[k][b];
        n[a][4] += w * h[k][a] * y[k];
      }
      used++;
    }
    if (used < 6) {
      x = {};
      break;
    }
    // Gaussian elimination with partial pivoting
    for (int c = 0; c < 4; c++) {
      int p = c;
      for (int r = c + 1; r < 4; r++)
        if (std::fabs(n[r][c]) > std::fabs(n[p][c])) p = r;
      for (int k = 0; k < 5; k++) std::swap(n[c][k], n[p][k]);
      for (int r = 0; r < 4; r++) {
        if (r == c) continue;
        double f = n[r][c] / n[c][c];
        for (int k = c; k < 5; k++) n[r][k] -= f * n[c][k];
      }
    }
    for (int c = 0; c < 4; c++) x[c] = n[c][4] / n[c][c];
    bool changed = false;
    for (size_t k = 0; k < m.size(); k++) {
      double r = y[k] - (h[k][0] * x[0] + h[k][1] * x[1] + h[k][2] * x[2] + h[k][3] * x[3]);
      bool keep = std::fabs(r) <= settings_.gate * m[k].sigma;
      if (keep != use[k]) changed = true;
      use[k] = keep;
    }
    if (!changed) break;
  }
  if (residual) {
    std::vector<double> sum(channels_.size(), 0.0), weight(channels_.size(), 0.0);
    for (size_t k = 0; k < m.size(); k++) {
      if (!use[k]) continue;
      double r = y[k] - (h[k][0] * x[0] + h[k][1] * x[1] + h[k][2] * x[2] + h[k][3] * x[3]);
      double w = 1.0 / (m[k].sigma * m[k].sigma);
      sum[m[k].index] += w * r;
      weight[m[k].index] += w;
    }
    residual->assign(channels_.size(), 0.0);
    for (size_t c = 0; c < channels_.size(); c++) {
      (*residual)[c] = weight[c] > 0.0 ? sum[c] / weight[c] : 0.0;
      excluded_[c] = weight[c] == 0.0;
    }
  }
  return x;
}

void NavFilter::solve(double t_now, uint64_t s_sample)
{
  // Velocity and clock drift, then the state carried to now and corrected as a second-order
  // loop per term
  std::array<double, 4> dv = least_squares(freq_, true, nullptr);
  std::vector<double> residual;
  std::array<double, 4> dp = least_squares(code_, false, &residual);
  freq_.clear();
  code_.clear();

  const double period = settings_.period;
  const double wn = 2.0 * M_PI * settings_.velocity_hz;
  Vec3 error{dv[0], dv[1], dv[2]};
  state_ = at(t_now);
  state_.velocity = state_.velocity + (2.0 * 0.707 * wn * period) * error;
  state_.acceleration = state_.acceleration + (wn * wn * period) * error;
  state_.drift += 2.0 * 0.707 * wn * period * dv[3];
  state_.drift_rate += wn * wn * period * dv[3];

  // Code: the replicas' common error comes out over one period through the code-only terms,
  // and the filter's position takes the same step
  const double take = settings_.code_gain;
  Vec3 shift{dp[0], dp[1], dp[2]};
  state_.position = state_.position - take * shift;
  state_.bias -= take * dp[3];
  std::array<double, 4> code_rate{-take * dp[0] / period, -take * dp[1] / period, -take * dp[2] / period,
                                  -take * dp[3] / period};

  // Rows and common state at S
  const double fs_main = channels_.empty() ? 65.4704e6 : channels_[0].band.fs;
  NavState s = at(double(s_sample) / fs_main);
  for (int i = 0; i < 3; i++) {
    double v = i == 0 ? s.velocity.x : i == 1 ? s.velocity.y : s.velocity.z;
    double a = i == 0 ? s.acceleration.x : i == 1 ? s.acceleration.y : s.acceleration.z;
    common_.rate[i] = round32(v * 65536.0);
    common_.slope[i] = round32(a / fs_main * 281474976710656.0);
    common_.code[i] = round32(code_rate[i] * 65536.0);
  }
  common_.rate[3] = round32(s.drift * 65536.0);
  common_.slope[3] = round32(s.drift_rate / fs_main * 281474976710656.0);
  common_.code[3] = round32(code_rate[3] * 65536.0);

  for (size_t c = 0; c < channels_.size(); c++) {
    const NavChannel& nc = channels_[c];
    const double fs = nc.band.fs, f = nc.band.carrier_hz, chip = nc.band.chip_hz;
    chb::gen::Kinematics sat = orbits_->satellite(nc.satellite, s.t);
    Vec3 d = sat.position - s.position, dvel = sat.velocity - s.velocity;
    double range = chb::gen::norm(d);
    Vec3 u = (1.0 / range) * d;
    double along = chb::gen::dot(u, dvel);
    // Satellite's own part of the pseudorange rate and acceleration; the line of sight
    // turns with the relative velocity across it
    double sat_rate = chb::gen::dot(u, sat.velocity);
    double sat_accel = (chb::gen::dot(dvel, dvel) - along * along) / range + chb::gen::dot(u, sat.acceleration);
    GeometryRow& row = rows_[c];
    row.bc = round32(-sat_rate * f / kLightSpeed / fs * 4294967296.0);
    double own = excluded_[c] ? 0.0 : settings_.channel_gain * residual[c] / (kLightSpeed / chip) / period;
    row.bp = uint32_t(std::llround((chip * (1.0 - sat_rate / kLightSpeed) + own) / fs * 4294967296.0));
    double slope = -sat_accel * f / kLightSpeed / (fs * fs) * 18446744073709551616.0;
    row.sc = round32(slope);
    row.sp = round32(slope * chip / f);
    double gain = f / (kLightSpeed * fs) * 281474976710656.0;
    row.gain = {round32(u.x * gain), round32(u.y * gain), round32(u.z * gain), round32(-gain)};
  }
}

std::vector<std::pair<uint32_t, uint32_t>> NavFilter::row_writes() const
{
  std::vector<std::pair<uint32_t, uint32_t>> w;
  for (size_t c = 0; c < channels_.size(); c++) {
    const GeometryRow& r = rows_[c];
    uint32_t base = 0x1800 + 0x20 * uint32_t(channels_[c].channel);
    uint32_t words[8] = {uint32_t(r.bc), r.bp, uint32_t(r.sc), uint32_t(r.sp), uint32_t(r.gain[0]), uint32_t(r.gain[1]),
                         uint32_t(r.gain[2]), uint32_t(r.gain[3])};
    for (uint32_t k = 0; k < 8; k++) w.push_back({base + 4 * k, words[k]});
  }
  return w;
}

std::vector<std::pair<uint32_t, uint32_t>> NavFilter::commit_writes(uint64_t s_sample) const
{
  std::vector<std::pair<uint32_t, uint32_t>> w = row_writes();
  for (uint32_t i = 0; i < 4; i++) {
    w.push_back({0x0C50 + 4 * i, uint32_t(common_.rate[i])});
    w.push_back({0x0C60 + 4 * i, uint32_t(common_.slope[i])});
    w.push_back({0x0C70 + 4 * i, uint32_t(common_.code[i])});
  }
  w.push_back({0x0C48, uint32_t(s_sample)});
  w.push_back({0x0C4C, uint32_t((s_sample >> 32) & 0xFFFF)});
  return w;
}

std::pair<int64_t, int64_t> predict(const GeometryRow& row, const CommonState& common, uint32_t coef_a, uint64_t y,
                                  uint64_t s_sample, uint64_t age)
{
  typedef __int128 wide;
  uint32_t a = coef_a;
  int64_t m_a = int16_t(a & 0xFFFF);
  int s_a = int((a >> 16) & 63);
  uint64_t dc = 0, dq = 0;
  wide da = 0;
  for (int i = 0; i < 4; i++) {
    dc += uint64_t(int64_t(row.gain[i]) * common.rate[i]);
    dq += uint64_t(int64_t(row.gain[i]) * common.code[i]);
    da += wide(row.gain[i]) * common.slope[i];
  }
  auto clamp31 = [](wide v) { return int64_t(std::max<wide>(-2147483648LL, std::min<wide>(2147483647LL, v))); };
  int64_t slope_a = clamp31(da >> 32);
  int64_t r0c = int64_t((uint64_t(int64_t(row.bc)) << 32) + dc);
  int64_t r1c = clamp31(wide(row.sc) + slope_a);
  int64_t x = int64_t(dc + dq);
  int64_t r0p = int64_t((uint64_t(row.bp) << 32) + uint64_t(int64_t((wide(x) * m_a) >> s_a)));
  int64_t r1p = clamp31(wide(row.sp) + ((wide(slope_a) * m_a) >> s_a));
  uint64_t t = (y - s_sample) & ((1ull << 48) - 1);
  uint64_t tt = std::min(t, age);
  int64_t pc = int64_t(uint64_t(r0c) + uint64_t(r1c) * tt);
  int64_t pp = int64_t(uint64_t(r0p) + uint64_t(r1p) * tt);
  return {pc, pp};
}

}  // namespace loopsky
