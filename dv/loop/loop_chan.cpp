#include "loop_chan.h"

#include <cmath>
#include <complex>

namespace loopsky {

Channel::Channel(int ch, const Statistics& stats, uint64_t seed, uint32_t int_len, uint32_t delay)
    : ch_(ch), corr_(stats, seed), rng_(seed ^ 0x9E3779B97F4A7C15ull), int_len_(int_len), delay_(delay)
{
  std::uniform_real_distribution<double> uni(-1.0, 1.0);
  double doppler = 4000.0 * uni(rng_);
  code_rate_ = kChipHz * (1.0 + doppler / kL1Hz) / kFs;
  carr_rate_ = doppler / kFs;
  // Start a few hundredths of a chip and a few hertz off, at code phase 0
  double code_off = 0.05 * uni(rng_);
  double freq_off = 3.0 * uni(rng_);
  x_ = 1000000 + uint64_t(ch) * 977;
  code0_ = -code_off - code_rate_ * double(x_);
  carr0_ = 0.1 * uni(rng_) - carr_rate_ * double(x_);
  code_ = 0;
  carr_ = 0;
  carr_word_ = new_carr_ = int32_t(std::lround((doppler + freq_off) / kFs * 4294967296.0));
  code_word_ = new_code_ = uint32_t(std::llround(code_rate_ * 4294967296.0));
}

chb::Dump Channel::next()
{
  // Rates over the integration: the old ones for LOOP_DELAY samples, then
  // the armed ones. The first integration runs on the start rates.
  const unsigned __int128 period = (unsigned __int128)kCodeLen << 32;
  unsigned __int128 target = ((code_ / period) + int_len_) * period;
  Segment seg[2];
  int count = 0;
  uint64_t from = x_;
  unsigned __int128 phase = code_;
  if (dumps_ > 0 && (new_carr_ != carr_word_ || new_code_ != code_word_)) {
    uint64_t to = x_ + delay_;
    seg[count++] = Segment{from, to, carr_word_, code_word_};
    phase += (unsigned __int128)code_word_ * delay_;
    from = to;
    carr_word_ = new_carr_;
    code_word_ = new_code_;
  }
  // Epoch at the first sample whose phase reaches the target
  uint64_t close = from + uint64_t((target - phase + code_word_ - 1) / code_word_);
  seg[count++] = Segment{from, close, carr_word_, code_word_};

  // Errors over the integration, from piecewise-linear phases
  double code_sum = 0;
  std::complex<double> rot = 0;
  unsigned __int128 p = code_;
  long double c = carr_;
  for (int k = 0; k < count; k++) {
    const Segment& s = seg[k];
    double len = double(s.to - s.from);
    double p_mid = double(p) / 4294967296.0 + double(s.code_rate) / 4294967296.0 * (len - 1) / 2;
    double n_mid = double(s.from) + (len - 1) / 2;
    code_sum += (p_mid - true_code(n_mid)) * len;
    double c_rate = double(s.carr_rate) / 4294967296.0;
    double e0 = true_carr(double(s.from)) - double(c);
    double slope = carr_rate_ - c_rate;
    double e_mid = e0 + slope * (len - 1) / 2;
    e_mid -= std::floor(e_mid);
    double drift = slope * len;
    double sinc = std::fabs(drift) < 1e-12 ? 1.0 : std::sin(M_PI * drift) / (M_PI * drift);
    rot += std::polar(len * sinc, 2 * M_PI * e_mid);
    p += (unsigned __int128)s.code_rate * (s.to - s.from);
    c += (long double)s.carr_rate / 4294967296.0L * (long double)(s.to - s.from);
  }
  double total = double(close - x_);
  Errors err;
  err.code = code_sum / total;
  err.phase = std::arg(rot) / (2 * M_PI);
  err.freq_loss = std::abs(rot) / total;
  // Data bits of two integrations each
  if (dumps_ % 2 == 0) data_ = (rng_() & 1) ? 1 : -1;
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
