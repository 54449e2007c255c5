#include <algorithm>
#include <cmath>

#include "chb_model.h"

namespace chb {

namespace {

const int32_t kHalfBand[7] = {-1, 0, 9, 16, 9, 0, -1};

int32_t if_table(int t, bool sine) {
  double angle = 2.0 * M_PI * (t + 0.5) / 16.0;
  double v = 127.0 * (sine ? std::sin(angle) : std::cos(angle));
  return static_cast<int32_t>(std::lround(v));
}

}  // namespace

int32_t FrontEnd::if_cos(int t) { return if_table(t & 15, false); }
int32_t FrontEnd::if_sin(int t) { return if_table(t & 15, true); }

int32_t FrontEnd::requant(int32_t d, uint32_t gain) {
  int64_t p = static_cast<int64_t>(d) * static_cast<int64_t>(gain & 0xFFF);
  int64_t q = (p + (int64_t(1) << 19)) >> 20;
  return static_cast<int32_t>(std::min<int64_t>(7, std::max<int64_t>(-8, q)));
}

void FrontEnd::start_wide(uint64_t first_index) {
  start(false, 0, first_index);
  wide_ = true;
  itf_.start(first_index_, true);
}

void FrontEnd::start(bool real_if, uint32_t if_step, uint64_t first_index) {
  wide_ = false;
  real_if_ = real_if;
  if_step_ = if_step;
  phi_ = 0;
  index_ = 0;
  first_index_ = first_index & kIndexMask;
  z_i_.fill(0);
  z_q_.fill(0);
  dc_acc_.fill(0);
  cur_ = FeSettings();
  pending_.clear();
  count_.fill(0);
  seq_ = 0;
  hist_.clear();
  itf_.start(first_index_);
  last_u_i = 0;
  last_u_q = 0;
}

void FrontEnd::schedule_apply(uint64_t index, const FeSettings& settings) {
  pending_[index] = settings;
}

void FrontEnd::downconvert(int8_t x, int32_t& zi, int32_t& zq) {
  int t = static_cast<int>(phi_ >> 28);
  zi = x * if_cos(t);
  zq = -x * if_sin(t);
  phi_ += if_step_;
}

int32_t FrontEnd::dc_remove(int comp, int32_t u) {
  uint32_t k = cur_.dc_shift & 15;
  int32_t& a = dc_acc_[comp];
  int32_t d = u - (a >> 16);
  if (k > 0) {
    int64_t inc = (static_cast<int64_t>(d) * 65536) >> k;
    a = static_cast<int32_t>(static_cast<uint32_t>(a) + static_cast<uint32_t>(inc));
  }
  return d;
}

uint8_t FrontEnd::step(int8_t in_i, int8_t in_q) {
  // settings in force for this index
  while (!pending_.empty() && pending_.begin()->first <= index_) {
    cur_ = pending_.begin()->second;
    pending_.erase(pending_.begin());
  }

  int32_t u_i;
  int32_t u_q;
  if (!real_if_) {
    u_i = 128 * in_i;
    u_q = 128 * in_q;
  } else {
    // z history, newest first: z[2m+1], z[2m], ...
    for (int8_t x : {in_i, in_q}) {
      for (int i = 6; i > 0; --i) {
        z_i_[i] = z_i_[i - 1];
        z_q_[i] = z_q_[i - 1];
      }
      downconvert(x, z_i_[0], z_q_[0]);
    }
    int64_t sum_i = 0;
    int64_t sum_q = 0;
    for (int i = 0; i < 7; ++i) {
      sum_i += static_cast<int64_t>(kHalfBand[i]) * z_i_[i];
      sum_q += static_cast<int64_t>(kHalfBand[i]) * z_q_[i];
    }
    u_i = static_cast<int32_t>((sum_i + 16) >> 5);
    u_q = static_cast<int32_t>((sum_q + 16) >> 5);
  }
  last_u_i = u_i;
  last_u_q = u_q;

  int32_t d_i = dc_remove(0, u_i);
  int32_t d_q = dc_remove(1, u_q);
  if (has_itf_) itf_.step(cur_, d_i, d_q);
  int32_t q_i = requant(d_i, cur_.gain);
  int32_t q_q = requant(d_q, cur_.gain);

  // histogram
  count_[std::min(7, std::abs(q_i))]++;
  count_[std::min(7, std::abs(q_q))]++;
  uint32_t log2_window = std::min(20u, std::max(10u, cur_.hist_log2));
  uint64_t window = uint64_t(1) << log2_window;
  // windows align to the sample index, which wraps at a multiple of every window; a
  // wide window ends with the wide sample 2n + 1 of the main window's last sample n
  bool window_end = wide_ ? (index_ & 1) && ((first_index_ + (index_ + 1) / 2) & kIndexMask) % window == 0
                          : ((first_index_ + index_ + 1) & kIndexMask) % window == 0;
  if (window_end) {
    HistWindow done;
    done.last_sample = index_;
    done.seq = ++seq_;
    done.count = count_;
    hist_.push_back(done);
    count_.fill(0);
  }

  ++index_;
  return static_cast<uint8_t>(((q_q & 15) << 4) | (q_i & 15));
}

bool ring_word_held(uint64_t w, uint64_t ring_wr_word) {
  int64_t behind = word_diff(ring_wr_word, w);
  return behind >= 1 && behind <= static_cast<int64_t>(kRingWords);
}

bool wide_ring_word_held(uint64_t v, uint64_t ring2_wr_word) {
  int64_t behind = word_diff(ring2_wr_word, v);
  return behind >= 1 && behind <= static_cast<int64_t>(kWideRingWords);
}

uint64_t fe_apply_index(uint64_t write_index) { return (write_index + 64 + 15) / 16 * 16; }

}  // namespace chb
