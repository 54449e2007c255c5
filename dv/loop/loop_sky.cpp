#include "loop_sky.h"

#include <algorithm>
#include <cmath>
#include <complex>

namespace loopsky {

namespace {
const int kCos[8] = {2, 1, -1, -2, -2, -1, 1, 2};
const int kSin[8] = {1, 2, 2, 1, -1, -2, -2, -1};
}  // namespace

double dll_jitter_coherent(double bl_hz, double d, double cn0_dbhz)
{
  double cn0 = std::pow(10.0, cn0_dbhz / 10.0);
  return std::sqrt(bl_hz * d / (2.0 * cn0));
}

double chip_corr(double offset)
{
  double a = std::fabs(offset);
  return a < 1.0 ? 1.0 - a : 0.0;
}

double wipeoff_gain()
{
  // Replica cos - j sin over bin f against exp(j 2 pi theta), theta uniform
  double re = 0.0, im = 0.0;
  const int steps = 4096;
  for (int k = 0; k < steps; k++) {
    double theta = (k + 0.5) / steps;
    int f = int(theta * 8.0);
    double c = std::cos(2.0 * M_PI * theta), s = std::sin(2.0 * M_PI * theta);
    re += kCos[f] * c + kSin[f] * s;
    im += kCos[f] * s - kSin[f] * c;
  }
  return std::hypot(re, im) / steps;
}

Correlators::Correlators(const Statistics& stats, uint64_t seed) : stats_(stats), rng_(seed)
{
  // Cholesky factor of the tap noise correlation
  double r[5][5];
  for (int a = 0; a < 5; a++)
    for (int b = 0; b < 5; b++) r[a][b] = chip_corr((a - b) * stats_.spacing);
  for (int a = 0; a < 5; a++)
    for (int b = 0; b <= a; b++) {
      double sum = r[a][b];
      for (int k = 0; k < b; k++) sum -= chol_[a][k] * chol_[b][k];
      chol_[a][b] = a == b ? std::sqrt(std::max(sum, 1e-12)) : sum / chol_[b][b];
    }
}

double Correlators::sigma(uint64_t samples) const
{
  return stats_.sigma_q * std::sqrt(5.0 * double(samples));
}

double Correlators::amplitude(uint64_t samples) const
{
  double cn0 = std::pow(10.0, stats_.cn0_dbhz / 10.0);
  // A / sigma = sqrt(2 C/N0 T) at 65.4704 Msps, so that C/N0 is the ratio
  // after the wipe-off loss
  double t = double(samples) / 65.4704e6;
  return sigma(samples) * std::sqrt(2.0 * cn0 * t);
}

std::array<int32_t, 12> Correlators::draw(const Errors& err, uint64_t samples)
{
  double amp = amplitude(samples) * err.freq_loss * err.data;
  double sig = sigma(samples);
  double c = std::cos(2.0 * M_PI * err.phase), s = std::sin(2.0 * M_PI * err.phase);
  std::array<double, 5> wi{}, wq{};
  for (int k = 0; k < 5; k++) {
    wi[k] = normal_(rng_);
    wq[k] = normal_(rng_);
  }
  std::array<int32_t, 12> acc{};
  for (int k = 0; k < 5; k++) {
    double ni = 0.0, nq = 0.0;
    for (int m = 0; m <= k; m++) {
      ni += chol_[k][m] * wi[m];
      nq += chol_[k][m] * wq[m];
    }
    // Tap k sits at (k - 2) * spacing after the prompt
    double r = chip_corr(err.code + (k - 2) * stats_.spacing);
    acc[2 * k] = int32_t(std::lround(amp * r * c + sig * ni));
    acc[2 * k + 1] = int32_t(std::lround(amp * r * s + sig * nq));
  }
  acc[10] = int32_t(std::lround(sig * normal_(rng_)));
  acc[11] = int32_t(std::lround(sig * normal_(rng_)));
  return acc;
}

// TRAJECTORY MODE

SkyChannel::SkyChannel(int ch, std::shared_ptr<const chb::gen::Sky> sky, size_t sat, const Statistics& stats,
                       const Band& band, const Handoff& start, uint32_t int_len, uint32_t delay, uint64_t seed)
    : ch_(ch), sky_(std::move(sky)), sat_(sat), band_(band), corr_(stats, seed), rng_(seed ^ 0x9E3779B97F4A7C15ull),
      int_len_(int_len), delay_(delay)
{
  x_ = start.sample;
  t0_ = seconds(double(x_));
  range0_ = sky_->range(sat_, t0_).range;
  code0_ = -start.code;
  carr0_ = start.phase;
  carr_word_ = new_carr_ = int32_t(std::lround((doppler(double(x_)) + start.freq) / band_.fs * 4294967296.0));
  code_word_ = new_code_ = uint32_t(std::llround(code_rate(double(x_)) / band_.fs * 4294967296.0));
}

double SkyChannel::doppler(double n) const
{
  return -sky_->range(sat_, seconds(n)).rate * band_.carrier_hz / chb::gen::kLightSpeed;
}

double SkyChannel::code_rate(double n) const { return band_.chip_hz * (1.0 + doppler(n) / band_.carrier_hz); }

double SkyChannel::true_code(double n) const
{
  double t = seconds(n);
  return code0_ + band_.chip_hz * (t - t0_) - (sky_->range(sat_, t).range - range0_) * band_.chip_hz / chb::gen::kLightSpeed;
}

double SkyChannel::true_carr(double n) const
{
  return carr0_ - (sky_->range(sat_, seconds(n)).range - range0_) * band_.carrier_hz / chb::gen::kLightSpeed;
}

chb::Dump SkyChannel::next()
{
  struct Segment {
    uint64_t from, to;
    int32_t carr_rate;
    uint32_t code_rate;
  };
  const unsigned __int128 period = (unsigned __int128)band_.code_len << 32;
  unsigned __int128 target = ((code_ / period) + int_len_) * period;
  Segment seg[2];
  int count = 0;
  uint64_t from = x_;
  unsigned __int128 phase = code_;
  if (dumps_ > 0 && (new_carr_ != carr_word_ || new_code_ != code_word_)) {
    seg[count++] = Segment{from, x_ + delay_, carr_word_, code_word_};
    phase += (unsigned __int128)code_word_ * delay_;
    from = x_ + delay_;
    carr_word_ = new_carr_;
    code_word_ = new_code_;
  }
  uint64_t close = from + uint64_t((target - phase + code_word_ - 1) / code_word_);
  seg[count++] = Segment{from, close, carr_word_, code_word_};

  // Errors in pieces of about a millisecond, over which the truth is linear to well
  // under 1e-4 cycle at 2 g
  const uint64_t piece = uint64_t(band_.fs / 1000.0);
  double code_sum = 0.0;
  std::complex<double> seen = 0, geometric = 0;
  unsigned __int128 p = code_;
  long double c = carr_;
  for (int k = 0; k < count; k++) {
    const Segment& s = seg[k];
    const double code_rate = double(s.code_rate) / 4294967296.0, carr_rate = double(s.carr_rate) / 4294967296.0;
    for (uint64_t a = s.from; a < s.to; a += piece) {
      uint64_t b = std::min(s.to, a + piece);
      double len = double(b - a), half = (len - 1.0) / 2.0;
      double code_a = true_code(double(a)), code_b = true_code(double(b));
      double replica = double(p) / 4294967296.0 + code_rate * half;
      code_sum += (replica - (code_a + (code_b - code_a) * half / len)) * len;
      double carr_a = true_carr(double(a)), carr_b = true_carr(double(b));
      double slope = (carr_b - carr_a) / len - carr_rate;
      double e_mid = carr_a - double(c) + slope * half;
      e_mid -= std::floor(e_mid);
      double drift = slope * len;
      double sinc = std::fabs(drift) < 1e-12 ? 1.0 : std::sin(M_PI * drift) / (M_PI * drift);
      std::complex<double> part = std::polar(len * sinc, 2.0 * M_PI * e_mid);
      geometric += part;
      seen += sky_->visible(sat_, seconds(double(a)), seconds(double(b))) * part;
      p += (unsigned __int128)s.code_rate * (b - a);
      c += (long double)s.carr_rate / 4294967296.0L * (long double)(b - a);
    }
  }
  double total = double(close - x_);
  Errors err;
  err.code = code_sum / total;
  err.phase = std::arg(geometric) / (2.0 * M_PI);
  err.freq_loss = std::abs(seen) / total;
  uint32_t bit_dumps = std::max(1u, band_.bit_ms / int_len_);
  if (dumps_ % bit_dumps == 0) data_ = (rng_() & 1) ? 1 : -1;
  err.data = data_;
  code_err_ = err.code;
  phase_err_ = err.phase;

  chb::Dump d;
  d.channel = ch_;
  d.generation = 1;
  d.first = dumps_ == 0;
  d.epoch_sample = close;
  d.seq = dumps_ & 0xFFFF;
  periods_ += int_len_;
  d.code_periods = periods_;
  d.int_len = int_len_;
  d.carr_rate = carr_word_;
  d.code_rate = code_word_;
  d.acc = corr_.draw(err, close - x_);

  x_ = close;
  code_ = p;
  carr_ = c - std::floor(c);
  dumps_++;
  return d;
}

}  // namespace loopsky
