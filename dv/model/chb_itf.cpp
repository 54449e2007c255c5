#include <algorithm>
#include <cmath>

#include "chb_model.h"

namespace chb {

namespace {

int64_t sat(int64_t v, int width) {
  int64_t top = (int64_t(1) << (width - 1)) - 1;
  return std::min(top, std::max(-top - 1, v));
}

int64_t round_away(double v) { return static_cast<int64_t>(std::lround(v)); }

int64_t magnitude(int64_t re, int64_t im) { return std::llabs(re) + std::llabs(im); }

struct Tables {
  int64_t a_re[256], a_im[256], b_re[256], b_im[256];
  Tables() {
    for (int k = 0; k < 256; ++k) {
      a_re[k] = round_away(16384.0 * std::cos(2.0 * M_PI * k / 256.0));
      a_im[k] = round_away(16384.0 * std::sin(2.0 * M_PI * k / 256.0));
      b_re[k] = round_away(16384.0 * std::cos(2.0 * M_PI * k / 65536.0));
      b_im[k] = round_away(16384.0 * std::sin(2.0 * M_PI * k / 65536.0));
    }
  }
};

const Tables& tables() {
  static const Tables t;
  return t;
}

}  // namespace

uint32_t ItfUnit::mu_write(uint32_t raw) {
  uint32_t value = raw & 0xFF;
  for (int j = 0; j < 2; ++j) {
    uint32_t pole = (raw >> (8 + 4 * j)) & 15;
    pole = std::min(10u, std::max(2u, pole));
    value |= pole << (8 + 4 * j);
  }
  return value;
}

void ItfUnit::factor(uint32_t freq, int64_t& z_re, int64_t& z_im) {
  const Tables& t = tables();
  int a = (freq >> 24) & 255;
  int c = (freq >> 16) & 255;
  z_re = (t.a_re[a] * t.b_re[c] - t.a_im[a] * t.b_im[c] + 8192) >> 14;
  z_im = (t.a_re[a] * t.b_im[c] + t.a_im[a] * t.b_re[c] + 8192) >> 14;
}

void ItfUnit::start(uint64_t first_index, bool wide) {
  wide_ = wide;
  index_ = 0;
  first_index_ = first_index & kIndexMask;
  hold_ = 0;
  blanked_ = 0;
  notch_ = {};
  snaps_.clear();
}

void ItfUnit::notch_step(Notch& n, bool enable, uint32_t pole, uint32_t step, int64_t& re, int64_t& im) {
  int64_t v_re = re, v_im = im;
  int64_t y_re = v_re, y_im = v_im;
  int64_t u = 0;
  int64_t g = 0;
  if (enable) {
    int64_t z_re, z_im;
    factor(n.freq, z_re, z_im);
    int64_t w_re = (z_re * n.s_re - z_im * n.s_im + 8192) >> 14;
    int64_t w_im = (z_re * n.s_im + z_im * n.s_re + 8192) >> 14;
    int64_t half = int64_t(1) << (pole - 1);
    int64_t q_re = (w_re + half) >> pole;
    int64_t q_im = (w_im + half) >> pole;
    n.s_re = sat(v_re + w_re - q_re, 28);
    n.s_im = sat(v_im + w_im - q_im, 28);
    y_re = sat(v_re - q_re, 17);
    y_im = sat(v_im - q_im, 17);
    g = y_re * q_im - y_im * q_re;
    u = g > 0 ? (int64_t(1) << step) : g < 0 ? -(int64_t(1) << step) : 0;
  } else {
    n.s_re = 0;
    n.s_im = 0;
  }

  // F[n+1] = F[n] - 2^m[n-3] sign(g[n-3]), taken whether or not the notch is enabled at n.
  // Wide: F[p+1] = F[p] - 2^m[2p-6] sign(g[2p-6] + g[2p-5]), taken after the pair's second sample.
  bool update = true;
  if (wide_) {
    if (!(index_ & 1)) {
      n.pair_g = g;
      n.pair_step = step;
      update = false;
    } else {
      int64_t sum = n.pair_g + g;
      u = sum > 0 ? (int64_t(1) << n.pair_step) : sum < 0 ? -(int64_t(1) << n.pair_step) : 0;
    }
  }
  if (update) {
    n.freq = static_cast<uint32_t>(n.freq - static_cast<uint32_t>(n.steps[0]));
    n.steps[0] = n.steps[1];
    n.steps[1] = n.steps[2];
    n.steps[2] = u;
  }

  n.sum_v += magnitude(v_re, v_im);
  n.sum_y += magnitude(y_re, y_im);
  re = y_re;
  im = y_im;
}

void ItfUnit::step(const FeSettings& settings, int32_t& re, int32_t& im) {
  uint32_t ctrl = settings.itf_ctrl;
  uint32_t threshold = settings.itf_blank & 0xFF;
  uint32_t hold = (settings.itf_blank >> 8) & 0xFFFF;
  uint32_t mu = mu_write(settings.itf_mu);

  // blanker
  int64_t x_re = re, x_im = im;
  bool blank = false;
  if (!(ctrl & 1)) {
    hold_ = 0;
  } else if (magnitude(x_re, x_im) > int64_t(128) * threshold) {
    blank = true;
    hold_ = hold;
  } else if (hold_ > 0) {
    blank = true;
    --hold_;
  }
  if (blank) {
    x_re = 0;
    x_im = 0;
    if (blanked_ != 0xFFFFFFFFu) ++blanked_;
  }

  // notches
  for (int j = 0; j < 2; ++j)
    notch_step(notch_[j], (ctrl >> (1 + j)) & 1, (mu >> (8 + 4 * j)) & 15, (mu >> (4 * j)) & 15, x_re, x_im);
  re = static_cast<int32_t>(x_re);
  im = static_cast<int32_t>(x_im);

  // snapshot at the end of each window
  // windows align to the main sample index, and their number wraps with it; a wide
  // window ends with the second sample of the pair of the main window's last sample
  uint64_t end = wide_ ? (index_ & 1 ? (first_index_ + (index_ + 1) / 2) & kIndexMask : 1)
                       : (first_index_ + index_ + 1) & kIndexMask;
  if (end % kItfWindow == 0) {
    ItfSnapshot snap;
    snap.seq = static_cast<uint32_t>(end / kItfWindow);
    snap.last_sample = index_;
    snap.blanked = blanked_;
    for (int j = 0; j < 2; ++j) {
      Notch& n = notch_[j];
      snap.freq[j] = n.freq;
      if (4 * n.sum_y < 3 * n.sum_v) snap.lock |= 1u << j;
      n.sum_v = 0;
      n.sum_y = 0;
    }
    snaps_.push_back(snap);
  }
  ++index_;
}

bool Model::itf_snapshot(int stream, uint32_t q, ItfSnapshot& out) {
  if (!build_.has_itf || stream < 0 || !stream_present(build_, uint32_t(stream))) return false;
  // ITF_SEQ is the window number modulo 2^32, so the first window of the run with that number is meant.
  // It reads 0 after a window that ends on a multiple of 2^44 samples, the one at the index wrap included.
  uint64_t last = kNever;
  for (uint64_t k = 0; k < 16; ++k)
    last = std::min(last, (kItfWindow * (q + (k << 32)) - 1 - first_index_) & kIndexMask);
  fe_run_to(last);
  if (fe_done_ <= last) return false;
  uint64_t own_last = stream == kStreamWide ? 2 * last + 1 : last;
  for (const ItfSnapshot& snap : fe_[stream].itf().snapshots()) {
    if (snap.seq != q || snap.last_sample != own_last) continue;
    out = snap;
    return true;
  }
  return false;
}

}  // namespace chb
