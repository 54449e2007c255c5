#include "chb_acq.h"

#include <algorithm>
#include <cmath>
#include <sstream>

namespace chb {

using u128 = unsigned __int128;
using s128 = __int128;

// REQUEST

bool AcqCode::operator==(const AcqCode& o) const {
  return mode == o.mode && boc_en == o.boc_en && size == o.size && len == o.len && g1_fb == o.g1_fb &&
         g1_init == o.g1_init && g2_fb == o.g2_fb && g2_init == o.g2_init && g1_out == o.g1_out &&
         g2_out == o.g2_out && short_cycle == o.short_cycle && mem_base == o.mem_base;
}

void AcqCode::set_gold(const ChannelConfig& cfg, uint32_t length) {
  mode = 0;
  len = length;
  g1_fb = cfg.g1_fb;
  g1_init = cfg.g1_init;
  g1_out = cfg.g1_out;
  g2_fb = cfg.g2_fb;
  g2_init = cfg.g2_init;
  g2_out = cfg.g2_out;
  short_cycle = cfg.short_cycle;
}

void AcqCode::set_gps_ca(int prn) {
  ChannelConfig cfg;
  cfg.set_gps_ca(prn);
  set_gold(cfg, 1023);
}

void AcqCode::set_gps_l5(int prn, bool pilot) {
  ChannelConfig cfg;
  cfg.set_gps_l5(prn, pilot);
  set_gold(cfg, kL5Length);
}

std::vector<std::pair<uint32_t, uint32_t>> AcqRegs::writes() const {
  using namespace acq_reg;
  return {{kCapLo, cap_lo},   {kCapHi, cap_hi},         {kCode, code},         {kG1, g1},
          {kG2, g2},          {kGout, gout},            {kMem, mem},           {kDecStep, dec_step},
          {kQuant, quant},    {kDoppStart, dopp_start}, {kDoppStep, dopp_step}, {kSearch, search},
          {kThresh, thresh},  {kChipRate, chip_rate},   {kCarrCenter, carr_center}, {kAid, aid},
          {kHandoff, handoff}, {kExcl, excl},           {kShort, short_cycle}};
}

AcqRequest AcqRequest::decode(const AcqRegs& r) {
  AcqRequest q;
  q.c0 = uint64_t(r.cap_lo) | (uint64_t(r.cap_hi & 0xFFFF) << 32);
  q.code.mode = r.code & 1;
  q.code.boc_en = (r.code >> 1) & 1;
  q.stream = (r.code >> 2) & 3;
  q.code.size = (r.code >> 4) & 3;
  q.code.len = (r.code >> 16) & 0x3FFF;
  q.code.g1_fb = r.g1 & 0x3FFF;
  q.code.g1_init = (r.g1 >> 16) & 0x3FFF;
  q.code.g2_fb = r.g2 & 0x3FFF;
  q.code.g2_init = (r.g2 >> 16) & 0x3FFF;
  q.code.g1_out = r.gout & 0x3FFF;
  q.code.g2_out = (r.gout >> 16) & 0x3FFF;
  q.code.mem_base = r.mem & 0x1FFF;
  q.code.short_cycle = r.short_cycle & 0x3FFF;
  q.dec_step = r.dec_step;
  q.quant = r.quant & 0xFFF;
  q.dopp_start = int32_t(r.dopp_start);
  q.dopp_step = int32_t(r.dopp_step);
  q.dopp_count = r.search & 0x7F;
  q.phases = ((r.search >> 8) & 3) + 1;
  q.coh = (r.search >> 12) & 15;
  q.ncoh = (r.search >> 16) & 31;
  q.thresh = r.thresh & 0xFFFF;
  q.conf_m = (r.thresh >> 16) & 15;
  q.conf_n = (r.thresh >> 20) & 15;
  q.chip_rate = r.chip_rate;
  q.carr_center = int32_t(r.carr_center);
  q.aid = r.aid;
  q.hand_chan = r.handoff & 0x3F;
  q.hand_en = (r.handoff >> 8) & 1;
  q.hand_int = (r.handoff >> 9) & 31;
  q.hand_lead = r.handoff >> 16;
  q.excl = r.excl & 0xFFF;
  return q;
}

AcqRegs AcqRequest::encode() const {
  AcqRegs r;
  r.cap_lo = uint32_t(c0);
  r.cap_hi = uint32_t(c0 >> 32) & 0xFFFF;
  r.code = (code.mode & 1) | (uint32_t(code.boc_en) << 1) | ((stream & 3) << 2) | ((code.size & 3) << 4) |
           ((code.len & 0x3FFF) << 16);
  r.g1 = (code.g1_fb & 0x3FFF) | ((code.g1_init & 0x3FFF) << 16);
  r.g2 = (code.g2_fb & 0x3FFF) | ((code.g2_init & 0x3FFF) << 16);
  r.gout = (code.g1_out & 0x3FFF) | ((code.g2_out & 0x3FFF) << 16);
  r.mem = code.mem_base & 0x1FFF;
  r.short_cycle = code.short_cycle & 0x3FFF;
  r.dec_step = dec_step;
  r.quant = quant & 0xFFF;
  r.dopp_start = uint32_t(dopp_start);
  r.dopp_step = uint32_t(dopp_step);
  r.search = (dopp_count & 0x7F) | (((phases - 1) & 3) << 8) | ((coh & 15) << 12) | ((ncoh & 31) << 16);
  r.thresh = (thresh & 0xFFFF) | ((conf_m & 15) << 16) | ((conf_n & 15) << 20);
  r.chip_rate = chip_rate;
  r.carr_center = uint32_t(carr_center);
  r.aid = aid;
  r.handoff = (hand_chan & 0x3F) | (uint32_t(hand_en) << 8) | ((hand_int & 31) << 9) | ((hand_lead & 0xFFFF) << 16);
  r.excl = excl & 0xFFF;
  return r;
}

const char* acq_refusal_name(uint32_t code) {
  static const char* names[] = {"accepted", "busy", "size", "range", "old", "ahead", "stream", "step", "grid"};
  return code < 9 ? names[code] : "unknown";
}

static uint32_t judge_at(const AcqRequest& q, const AcqStartContext& ctx, uint64_t w) {
  if (ctx.busy) return kAcqBusy;
  bool present = q.stream < uint32_t(ctx.num_streams) || (q.stream == uint32_t(kStreamWide) && ctx.has_wide);
  if (!ctx.fe_running || !ctx.time_valid || !present) return kAcqStream;
  // A size code of 3 names no transform, so it is taken as out of range
  bool range = q.dopp_count >= 1 && q.dopp_count <= 64 && q.coh >= 1 && q.coh <= 10 && q.ncoh >= 1 &&
               q.code.size <= 2 && q.code.len >= 64 && q.code.len <= 4 * q.bins() &&
               (!q.code.boc_en || 2 * q.code.len <= q.bins()) && q.dec_step != 0 && q.quant != 0 &&
               (q.conf_n == 0 || (q.conf_m >= 1 && q.conf_m <= q.conf_n));
  if (!range) return kAcqRange;
  if (q.hand_en && q.code.len > q.bins() * q.phases) return kAcqGrid;
  if (q.dec_step < kAcqMinDecStep) return kAcqStep;
  if (q.capture_samples() > 81920) return kAcqSize;
  if (index_diff(q.c0, acq_oldest_sample(q.stream, w)) < 0) return kAcqOld;
  if (index_later(q.c0, 16 * w + (uint64_t(1) << 24))) return kAcqAhead;
  return kAcqAccepted;
}

uint32_t acq_judge_start(const AcqRequest& q, const AcqStartContext& ctx) {
  uint32_t allowed = 0;
  uint64_t hi = std::max(ctx.wr_word_min, ctx.wr_word_max);
  for (uint64_t w = ctx.wr_word_min; w <= hi; w = (w == hi ? hi + 1 : std::min(hi, w + 1)))
    allowed |= 1u << judge_at(q, ctx, w);
  return allowed;
}

// CAPTURE

namespace acq {

uint64_t decimated_index(uint64_t n, uint64_t c0, uint32_t ds) {
  return uint64_t((u128((n - c0) & kIndexMask) * ds) >> 32);
}

uint64_t first_input(uint64_t m, uint64_t c0, uint32_t ds) {
  // smallest d with d * ds >= m * 2^32
  u128 need = u128(m) << 32;
  u128 d = (need + ds - 1) / ds;
  return c0 + uint64_t(d);
}

uint64_t last_input(uint64_t m_cap, uint64_t count, uint64_t c0, uint32_t ds) {
  return first_input(m_cap + count, c0, ds) - 1;
}

int requantize(int64_t v, uint32_t quant) {
  int s = v < 0 ? -1 : 1;
  int64_t mag = v < 0 ? -v : v;
  return s * (mag >= int64_t(quant) ? 3 : 1);
}

static int nibble(uint32_t v) { return int((v & 15) ^ 8) - 8; }

std::vector<AcqSample> capture(const SampleFn& sample, uint64_t c0, uint32_t ds, uint32_t quant, uint64_t m_cap,
                               uint64_t count) {
  std::vector<int64_t> sum_i(count, 0), sum_q(count, 0);
  uint64_t n = first_input(m_cap, c0, ds);
  uint64_t end = first_input(m_cap + count, c0, ds);
  for (; n < end; ++n) {
    uint64_t m = decimated_index(n, c0, ds) - m_cap;
    uint8_t b = sample(n);
    sum_i[m] += nibble(b);
    sum_q[m] += nibble(b >> 4);
  }
  std::vector<AcqSample> out(count);
  for (uint64_t m = 0; m < count; ++m) {
    out[m].i = int8_t(requantize(sum_i[m], quant));
    out[m].q = int8_t(requantize(sum_q[m], quant));
  }
  return out;
}

// ROWS

int carrier_cos(uint32_t theta) {
  static const int c[8] = {2, 1, -1, -2, -2, -1, 1, 2};
  return c[theta >> 29];
}

int carrier_sin(uint32_t theta) {
  static const int s[8] = {1, 2, 2, 1, -1, -2, -2, -1};
  return s[theta >> 29];
}

std::vector<Cpx> data_row(const std::vector<AcqSample>& cap, uint64_t m_cap, uint32_t bins, uint32_t coh,
                          int32_t dopp_rate, uint32_t phase, uint32_t block) {
  std::vector<Cpx> b(bins);
  uint64_t period = 4ull * bins;
  for (uint32_t r = 0; r < coh; ++r) {
    uint64_t base = (uint64_t(block) * coh + r) * period + phase;
    for (uint32_t k = 0; k < bins; ++k) {
      for (uint32_t j = 0; j < 4; ++j) {
        uint64_t local = base + 4ull * k + j;
        const AcqSample& e = cap.at(local);
        uint32_t theta = uint32_t((m_cap + local) * uint64_t(uint32_t(dopp_rate)));
        int c = carrier_cos(theta), s = carrier_sin(theta);
        b[k].re += e.i * c + e.q * s;
        b[k].im += e.q * c - e.i * s;
      }
    }
  }
  return b;
}

std::vector<Cpx> code_row(const AcqCode& code, const std::vector<uint32_t>& code_ram) {
  uint32_t bins = code.bins();
  uint64_t samples = 4ull * bins;
  uint32_t length = std::max(1u, code.len);
  std::vector<uint8_t> chips;
  if (code.mode == 0) {
    ChannelConfig cfg;
    cfg.g1_fb = code.g1_fb;
    cfg.g1_init = code.g1_init;
    cfg.g1_out = code.g1_out;
    cfg.g2_fb = code.g2_fb;
    cfg.g2_init = code.g2_init;
    cfg.g2_out = code.g2_out;
    cfg.short_cycle = code.short_cycle;
    chips = gold_code(cfg, length);
  } else {
    chips = memory_code(code_ram, code.mem_base, length);
  }
  std::vector<Cpx> b(bins);
  for (uint64_t u = 0; u < samples; ++u) {
    uint64_t chip = u * length / samples;
    uint32_t bit = chips[chip % length];
    if (code.boc_en) bit ^= uint32_t((u * 2 * length / samples) & 1);
    b[u / 4].re += bit ? -1 : 1;
  }
  return b;
}

// Largest s from 0 to 15 with mx * 2^s below the limit (or at it, when inclusive)
static uint32_t row_exponent(const std::vector<Cpx>& row, int64_t limit, bool inclusive) {
  int64_t mx = 0;
  for (const Cpx& v : row) mx = std::max({mx, v.re < 0 ? -v.re : v.re, v.im < 0 ? -v.im : v.im});
  if (mx == 0) return 15;
  uint32_t s = 0;
  for (uint32_t t = 0; t <= 15; ++t)
    if ((mx << t) < limit || (inclusive && (mx << t) == limit)) s = t;
  return s;
}

uint32_t frame_exponent(const std::vector<Cpx>& row) { return row_exponent(row, int64_t(1) << 16, false); }

uint32_t code_exponent(const std::vector<Cpx>& row) { return row_exponent(row, int64_t(1) << 15, true); }

uint32_t product_gain(const std::vector<Cpx>& row, uint32_t s0) {
  u128 energy = 0;
  for (const Cpx& v : row) energy += u128(v.re * v.re) + u128(v.im * v.im);
  uint32_t nb = 0;
  while ((size_t(1) << nb) < row.size()) ++nb;
  uint32_t g = 0;
  for (uint32_t t = 0; t <= 3; ++t)
    if ((energy << (2 * (s0 + t))) < (u128(1) << (33 + nb))) g = t;
  return g;
}

std::vector<Cpx> normalize(const std::vector<Cpx>& row, uint32_t s0) {
  std::vector<Cpx> x(row.size());
  for (size_t k = 0; k < row.size(); ++k) x[k] = Cpx{row[k].re * (int64_t(1) << s0), row[k].im * (int64_t(1) << s0)};
  return x;
}

// TRANSFORMS

static int64_t round_half_away(double v) { return v < 0 ? -int64_t(std::floor(-v + 0.5)) : int64_t(std::floor(v + 0.5)); }
static int64_t sat16(int64_t v) { return std::min<int64_t>(32767, std::max<int64_t>(-32768, v)); }

Cpx twiddle(uint32_t t, uint32_t bins) {
  double a = 2.0 * M_PI * double(t) / double(bins);
  return Cpx{sat16(round_half_away(32768.0 * std::cos(a))), sat16(round_half_away(-32768.0 * std::sin(a)))};
}

static thread_local uint64_t violation_count = 0;
static thread_local int64_t violation_largest = 0;
uint64_t range_violations() { return violation_count; }
int64_t largest_magnitude() { return violation_largest; }

static Cpx in_range(const Cpx& v) {
  for (int64_t c : {v.re, v.im})
    if (c > kFftMax || c < kFftMin) {
      ++violation_count;
      violation_largest = std::max(violation_largest, c < 0 ? -c : c);
    }
  return v;
}

Cpx multiply(const Cpx& a, uint32_t t, uint32_t bins, bool inverse) {
  if (t == 0) return a;
  if (t == bins / 4) return inverse ? Cpx{-a.im, a.re} : Cpx{a.im, -a.re};
  Cpx w = twiddle(t, bins);
  int64_t c = w.re, s = inverse ? -w.im : w.im;
  int64_t re = a.re * c - a.im * s;
  int64_t im = a.re * s + a.im * c;
  return Cpx{(re + (int64_t(1) << 14)) >> 15, (im + (int64_t(1) << 14)) >> 15};
}

static uint32_t log2u(size_t n) {
  uint32_t b = 0;
  while ((size_t(1) << b) < n) ++b;
  return b;
}

// Twiddles of one size, from their formula
static const std::vector<Cpx>& twiddles(uint32_t bins) {
  static thread_local std::vector<Cpx> table[3];
  std::vector<Cpx>& t = table[(log2u(bins) - 10) % 3];
  if (t.size() != bins)
    for (uint32_t k = uint32_t(t.size()); k < bins; ++k) t.push_back(twiddle(k, bins));
  return t;
}

static Cpx rotate(const Cpx& a, uint32_t t, uint32_t bins, bool inverse) {
  if (t == 0) return a;
  if (t == bins / 4) return inverse ? Cpx{-a.im, a.re} : Cpx{a.im, -a.re};
  const Cpx& w = twiddles(bins)[t];
  int64_t c = w.re, s = inverse ? -w.im : w.im;
  int64_t re = a.re * c - a.im * s;
  int64_t im = a.re * s + a.im * c;
  return Cpx{(re + (int64_t(1) << 14)) >> 15, (im + (int64_t(1) << 14)) >> 15};
}

static Cpx half(int64_t re, int64_t im) { return Cpx{(re + 1) >> 1, (im + 1) >> 1}; }

std::vector<Cpx> forward(std::vector<Cpx> x) {
  uint32_t bins = uint32_t(x.size());
  uint32_t nb = log2u(bins);
  for (uint32_t st = 0; st < nb; ++st) {
    uint32_t h = bins >> (st + 1);
    for (uint32_t g = 0; g < bins; g += 2 * h)
      for (uint32_t j = 0; j < h; ++j) {
        Cpx a = x[g + j], b = x[g + j + h];
        x[g + j] = in_range(half(a.re + b.re, a.im + b.im));
        x[g + j + h] = in_range(rotate(half(a.re - b.re, a.im - b.im), j << st, bins, false));
      }
  }
  return x;
}

std::vector<Cpx> inverse(std::vector<Cpx> y) {
  uint32_t bins = uint32_t(y.size());
  uint32_t nb = log2u(bins);
  for (uint32_t st = 0; st < nb; ++st) {
    uint32_t h = 1u << st;
    for (uint32_t g = 0; g < bins; g += 2 * h)
      for (uint32_t j = 0; j < h; ++j) {
        Cpx a = y[g + j];
        Cpx t = rotate(y[g + j + h], j * (bins / (2 * h)), bins, true);
        y[g + j] = in_range(Cpx{a.re + t.re, a.im + t.im});
        y[g + j + h] = in_range(Cpx{a.re - t.re, a.im - t.im});
      }
  }
  return y;
}

std::vector<Cpx> product(const std::vector<Cpx>& x, const std::vector<Cpx>& s, uint32_t gain) {
  std::vector<Cpx> y(x.size());
  int shift = 15 - int(gain);
  for (size_t u = 0; u < x.size(); ++u) {
    int64_t re = x[u].re * s[u].re + x[u].im * s[u].im;
    int64_t im = x[u].im * s[u].re - x[u].re * s[u].im;
    y[u] = in_range(Cpx{(re + (int64_t(1) << (shift - 1))) >> shift, (im + (int64_t(1) << (shift - 1))) >> shift});
  }
  // The DC bin of both spectra is dropped
  if (!y.empty()) y[0] = Cpx{0, 0};
  return y;
}

// floor(|z|^2 * 2^(22 - 2 e)) with e = s0 + g
std::vector<uint64_t> power(const std::vector<Cpx>& z, uint32_t exponent) {
  std::vector<uint64_t> q(z.size());
  int shift = 22 - 2 * int(exponent);
  for (size_t k = 0; k < z.size(); ++k) {
    u128 p = u128(z[k].re * z[k].re) + u128(z[k].im * z[k].im);
    q[k] = uint64_t(shift >= 0 ? p << shift : p >> -shift);
  }
  return q;
}

std::vector<Cpx> correlate(const std::vector<Cpx>& row, const std::vector<Cpx>& spectrum, uint32_t* s0, uint32_t* gain) {
  *s0 = frame_exponent(row);
  *gain = product_gain(row, *s0);
  return inverse(product(forward(normalize(row, *s0)), spectrum, *gain));
}

std::vector<uint64_t> row_power(const std::vector<Cpx>& row, const std::vector<Cpx>& spectrum) {
  uint32_t s0 = 0, gain = 0;
  std::vector<Cpx> z = correlate(row, spectrum, &s0, &gain);
  return power(z, s0 + gain);
}

uint32_t bin_distance(uint32_t a, uint32_t b, uint32_t bins) {
  uint32_t d = a > b ? a - b : b - a;
  return std::min(d, bins - d);
}

}  // namespace acq

// HANDOFF

uint64_t acq_phi0(const AcqRequest& req, uint32_t pk_bin, uint32_t pk_phase) {
  uint64_t period = 4ull * req.bins();
  uint64_t off = (period - 4ull * pk_bin - pk_phase) % period;
  return uint64_t((u128(off) * req.code.len << 32) >> (req.log2_bins() + 2));
}

int32_t acq_carr_rate(const AcqRequest& req, int32_t pk_rate) {
  int64_t p = int64_t(pk_rate) * int64_t(uint64_t(req.dec_step));
  return int32_t(p >> 32);
}

uint32_t acq_code_rate(const AcqRequest& req, int32_t r_c) {
  s128 diff = s128(r_c) - s128(req.carr_center);
  s128 prod = diff * s128(uint64_t(req.aid));
  s128 shifted = prod >> 32;
  s128 rate = s128(uint64_t(req.chip_rate)) + shifted;
  return uint32_t(uint64_t(rate));
}

uint64_t acq_handoff_phase(const AcqRequest& req, uint64_t phi0, uint32_t r_p, uint64_t s_h) {
  s128 period = s128(req.code.len) << 32;
  s128 v = s128(phi0) + s128(r_p) * s128((s_h - req.c0) & kIndexMask);
  v %= period;
  if (v < 0) v += period;
  return uint64_t(v);
}

Command acq_handoff_command(const AcqRequest& req, const AcqResult& r) {
  Command c;
  c.op = kOpStart;
  c.channel = int(req.hand_chan);
  c.source = kSrcAcq;
  c.idx = r.s_h;
  c.carr_phase = 0;
  c.carr_rate = r.r_c;
  c.code_phase = r.phi_h;
  c.sec_index = 0;
  c.code_rate = r.r_p;
  c.code_len = req.code.len;
  c.stream = req.stream;
  c.sec_len = 1;
  c.int_len = req.hand_int;
  return c;
}

uint64_t acq_oldest_sample(uint32_t stream, uint64_t wr_word) {
  if (stream == uint32_t(kStreamWide))
    return uint64_t(16 * (int64_t(wr_word) - int64_t(kWideRingWords) + kWideStartOldWords)) & kIndexMask;
  return uint64_t(16 * (int64_t(wr_word) - int64_t(kRingWords) + kStartOldWords)) & kIndexMask;
}

uint64_t acq_period_floor(const AcqRequest& req, uint64_t wr_word) {
  uint64_t ns = acq_oldest_sample(req.stream, wr_word);
  uint64_t m = 0;
  if (index_diff(ns, req.c0) >= 0) m = acq::decimated_index(ns, req.c0, req.dec_step);
  return m / (4ull * req.bins()) + 1;
}

// RECORD

std::vector<uint64_t> AcqResult::record(uint32_t ring_seq, uint64_t origin) const {
  std::vector<uint64_t> w(10 + dwells.size(), 0);
  uint32_t specific = (hand_tried ? (hand_chan & 0x3F) : 0) | (uint32_t(hand_armed) << 6) |
                      (uint32_t(detected) << 7) | ((error & 15) << 8) | ((hand_tried ? hand_outcome & 15 : 0) << 12);
  w[0] = record_header(kRecAcq, uint32_t(w.size()), ring_seq, specific);
  origin = stream_origin(stream, origin);
  w[1] = ((origin + c0) & kIndexMask) | (uint64_t(stream & 3) << 48);
  if (searched) {
    w[2] = (phi0 & ((uint64_t(1) << 46) - 1)) | (uint64_t(pk_phase & 3) << 46) | (uint64_t(pk_bin & 0xFFF) << 48);
    w[3] = uint64_t(uint32_t(pk_rate)) | (uint64_t(pk_dopp & 0x3F) << 32) | (uint64_t(above) << 38) |
           (uint64_t(passed & 15) << 40) | (uint64_t(dwells.size() & 15) << 44);
    w[4] = peak & ((uint64_t(1) << 48) - 1);
    w[5] = (second & ((uint64_t(1) << 48) - 1)) | (uint64_t(second_bin & 0xFFF) << 48);
    w[6] = mean;
  }
  if (hand_armed) {
    w[7] = (origin + s_h) & kIndexMask;
    w[8] = uint64_t(uint32_t(r_c)) | (uint64_t(r_p) << 32);
    w[9] = phi_h & ((uint64_t(1) << 46) - 1);
  }
  for (size_t g = 0; g < dwells.size(); ++g) {
    const AcqDwell& d = dwells[g];
    w[10 + g] = (d.period & 0xFFFF) | (uint64_t(d.bin & 0xFFF) << 16) | (uint64_t(d.above) << 28) |
                (uint64_t(d.passed) << 29) | (std::min(d.cell, acq::kDwellCellMax) << 32);
  }
  return w;
}

// ENGINE

void AcqEngine::search_rows(const AcqRequest& req, const std::vector<AcqSample>& cap, const std::vector<Cpx>& spectrum,
                            AcqResult& r, AcqTrace* trace) const {
  uint32_t bins = req.bins();
  uint32_t excl = req.excl_bins();
  uint64_t peak = 0, second = 0;
  uint32_t pk_bin = 0, pk_dopp = 0, pk_phase = 0, second_bin = 0;
  u128 total = 0;
  for (uint32_t i = 0; i < req.dopp_count; ++i) {
    int32_t rate = req.dopp_rate(i);
    for (uint32_t p = 0; p < req.phases; ++p) {
      std::vector<uint64_t> cells(bins, 0);
      for (uint32_t c = 0; c < req.ncoh; ++c) {
        std::vector<Cpx> row = acq::data_row(cap, 0, bins, req.coh, rate, p, c);
        uint32_t s0 = 0, gain = 0;
        std::vector<Cpx> z = acq::correlate(row, spectrum, &s0, &gain);
        std::vector<uint64_t> q = acq::power(z, s0 + gain);
        for (uint32_t k = 0; k < bins; ++k) cells[k] += q[k];
        if (trace) {
          trace->rows.push_back(row);
          trace->row_exp.push_back(s0);
          trace->row_gain.push_back(gain);
          trace->z.push_back(z);
        }
      }
      for (uint32_t k = 0; k < bins; ++k) {
        uint64_t v = cells[k];
        total += v;
        if (v > peak) {
          if (acq::bin_distance(k, pk_bin, bins) > excl) {
            second = peak;
            second_bin = pk_bin;
          }
          peak = v;
          pk_bin = k;
          pk_dopp = i;
          pk_phase = p;
        } else if (v > second && acq::bin_distance(k, pk_bin, bins) > excl) {
          second = v;
          second_bin = k;
        }
      }
      if (trace) trace->cells.push_back(cells);
    }
  }
  r.searched = true;
  r.peak = peak;
  r.second = second;
  r.second_bin = second_bin;
  r.pk_bin = pk_bin;
  r.pk_dopp = pk_dopp;
  r.pk_phase = pk_phase;
  r.pk_rate = req.dopp_rate(pk_dopp);
  r.mean = uint64_t(total >> req.log2_bins());
  r.above = u128(peak) * req.dopp_count * req.phases * 256 > u128(req.thresh) * r.mean;
  r.phi0 = acq_phi0(req, pk_bin, pk_phase);
}

AcqDwell AcqEngine::dwell(const AcqRequest& req, const std::vector<AcqSample>& cap, const std::vector<Cpx>& spectrum,
                          uint32_t period, uint32_t pk_bin, uint32_t dopp, uint32_t phase) const {
  uint32_t bins = req.bins();
  uint64_t m_cap = 4ull * bins * period;
  std::vector<uint64_t> cells(bins, 0);
  for (uint32_t c = 0; c < req.ncoh; ++c) {
    std::vector<Cpx> row = acq::data_row(cap, m_cap, bins, req.coh, req.dopp_rate(dopp), phase, c);
    std::vector<uint64_t> q = acq::row_power(row, spectrum);
    for (uint32_t k = 0; k < bins; ++k) cells[k] += q[k];
  }
  AcqDwell d;
  d.period = period;
  u128 total = 0;
  for (uint32_t k = 0; k < bins; ++k) {
    total += cells[k];
    if (cells[k] > d.cell) {
      d.cell = cells[k];
      d.bin = k;
    }
  }
  d.sum = uint64_t(total);
  d.above = u128(d.cell) * 256 > u128(req.thresh) * uint64_t(total >> req.log2_bins());
  d.passed = d.above && acq::bin_distance(d.bin, pk_bin, bins) <= 1;
  return d;
}

AcqEngine::Lookup AcqEngine::begin(const AcqRequest& req) {
  Lookup l;
  ++clock_;
  pending_ = true;
  pending_hit_ = false;
  hit_slot_ = -1;
  fill_slot_ = -1;
  fill_unknown_ = false;
  fill_dirty_ = false;
  ended_with_error_ = false;
  victims_ = 0;
  for (int s = 0; s < kSlots; ++s)
    if (slots_[s].valid && slots_[s].tag == req.code) {
      l.hit = true;
      l.slot = s;
      slots_[s].stamp = clock_;
      pending_hit_ = true;
      hit_slot_ = s;
      return l;
    }
  // The least recently used slot, valid or not; after reset slot 0 is the oldest
  int oldest = 0;
  for (int s = 1; s < kSlots; ++s)
    if (slots_[s].stamp < slots_[oldest].stamp) oldest = s;
  victims_ = 1u << oldest;
  l.victims = victims_;
  fill_tag_ = req.code;
  if (__builtin_popcount(victims_) == 1) {
    fill_slot_ = __builtin_ctz(victims_);
    slots_[fill_slot_].valid = false;
    slots_[fill_slot_].stamp = clock_;
    l.slot = fill_slot_;
  } else {
    // Slots never used since reset are all invalid, and any of them is the least recently used
    fill_unknown_ = true;
  }
  return l;
}

const std::vector<Cpx>& AcqEngine::spectrum_for(const AcqRequest& req, const std::vector<uint32_t>& code_ram) {
  if (pending_hit_) return slots_[hit_slot_].spectrum;
  std::vector<Cpx> row = acq::code_row(req.code, code_ram);
  fill_spectrum_ = acq::forward(acq::normalize(row, acq::code_exponent(row)));
  return fill_spectrum_;
}

static bool fill_done(int slot_index, bool dirty, bool error) { return slot_index >= 0 && !dirty && !error; }

uint64_t AcqEngine::period_floor(const AcqRequest& req, uint32_t prev, uint64_t wr_word) {
  return std::max<uint64_t>(uint64_t(prev) + uint64_t(req.coh) * req.ncoh, acq_period_floor(req, wr_word));
}

bool AcqEngine::period_allowed(const AcqRequest& req, uint32_t prev, uint32_t period, uint64_t wr_min,
                               uint64_t wr_max) {
  uint64_t step = uint64_t(prev) + uint64_t(req.coh) * req.ncoh;
  uint64_t lo = std::max(step, acq_period_floor(req, wr_min));
  uint64_t hi = std::max(step, acq_period_floor(req, wr_max));
  return period >= lo && period <= hi;
}

AcqResult AcqEngine::finish(const AcqRequest& req, const acq::SampleFn& sample, uint64_t available,
                            const std::vector<uint32_t>& code_ram, const Seen& seen,
                            std::vector<std::string>& problems, AcqTrace* trace) {
  AcqResult r;
  r.c0 = req.c0;
  r.stream = req.stream;
  std::ostringstream msg;
  const std::vector<uint64_t>& w = seen.words;
  if (w.size() < 10) {
    problems.push_back("result record shorter than 10 words");
    pending_ = false;
    return r;
  }
  uint32_t specific = uint32_t(w[0] >> 48);
  r.error = (specific >> 8) & 15;
  bool design_searched = w[2] || w[3] || w[4] || w[5] || w[6];
  uint32_t design_dwells = uint32_t(w[3] >> 44) & 15;
  uint32_t bins = req.bins();

  const std::vector<Cpx>& spectrum = spectrum_for(req, code_ram);
  if (trace) {
    trace->code_bins = acq::code_row(req.code, code_ram);
    trace->code_exp = acq::code_exponent(trace->code_bins);
  }

  // An error ends the search at once; the search fields are all there or none
  bool run_search = r.error == kAcqErrNone || design_searched;
  if (run_search) {
    uint64_t count = req.capture_samples();
    uint64_t last = acq::last_input(0, count, req.c0, req.dec_step);
    if (last >= available) {
      msg << "capture needs samples through " << last << ", the model holds " << available;
      problems.push_back(msg.str());
      pending_ = false;
      return r;
    }
    std::vector<AcqSample> cap = acq::capture(sample, req.c0, req.dec_step, req.quant, 0, count);
    search_rows(req, cap, spectrum, r, trace);

    // Dwells at the design's P_g
    bool confirming = req.conf_n > 0 && r.above;
    uint32_t prev = 0, failed = 0;
    uint32_t limit = r.error == kAcqErrNone ? req.conf_n : design_dwells;
    for (uint32_t g = 1; confirming && g <= limit; ++g) {
      if (r.passed >= req.conf_m || failed >= req.conf_n - req.conf_m + 1) break;
      if (10 + g - 1 >= w.size()) {
        msg.str("");
        msg << "record has no word for dwell " << g;
        problems.push_back(msg.str());
        break;
      }
      uint32_t period = uint32_t(w[10 + g - 1] & 0xFFFF);
      if (period_floor(req, prev, seen.wr_word_min) > kAcqMaxPeriod) {
        msg.str("");
        msg << "dwell " << g << ": P_g passes " << kAcqMaxPeriod << " at every writer position, the design ran it";
        problems.push_back(msg.str());
        break;
      }
      if (!period_allowed(req, prev, period, seen.wr_word_min, seen.wr_word_max)) {
        msg.str("");
        msg << "dwell " << g << ": P_g " << period << " outside [" << std::max<uint64_t>(prev + req.coh * req.ncoh,
                                                                                       acq_period_floor(req, seen.wr_word_min))
            << ", " << std::max<uint64_t>(prev + req.coh * req.ncoh, acq_period_floor(req, seen.wr_word_max)) << "]";
        problems.push_back(msg.str());
      }
      uint64_t m_cap = 4ull * bins * period;
      uint64_t dlast = acq::last_input(m_cap, count, req.c0, req.dec_step);
      if (dlast >= available) {
        msg.str("");
        msg << "dwell " << g << " capture needs samples through " << dlast << ", the model holds " << available;
        problems.push_back(msg.str());
        break;
      }
      std::vector<AcqSample> dcap = acq::capture(sample, req.c0, req.dec_step, req.quant, m_cap, count);
      AcqDwell d = dwell(req, dcap, spectrum, period, r.pk_bin, r.pk_dopp, r.pk_phase);
      r.dwells.push_back(d);
      if (d.passed)
        ++r.passed;
      else
        ++failed;
      prev = period;
    }
    // The period end needs a next dwell whose P_g can pass 65,535
    bool undecided = confirming && r.passed < req.conf_m && failed < req.conf_n - req.conf_m + 1;
    if (r.error == kAcqErrPeriod && !(undecided && period_floor(req, prev, seen.wr_word_max) > kAcqMaxPeriod)) {
      msg.str("");
      msg << "period end after " << r.dwells.size() << " dwells, but the next P_g is at most "
          << period_floor(req, prev, seen.wr_word_max) << (undecided ? "" : " and the decision was reached");
      problems.push_back(msg.str());
    }

    // A decision once reached stands, even if an error follows it
    bool decided = req.conf_n == 0 || !r.above || r.passed >= req.conf_m || failed >= req.conf_n - req.conf_m + 1;
    r.detected = decided && (req.conf_n == 0 ? r.above : r.passed >= req.conf_m);

    // Handoff at the design's S_h
    if (r.detected && req.hand_en && (r.error == kAcqErrNone || ((specific >> 12) & 15) != 0 || ((specific >> 6) & 1))) {
      r.hand_tried = true;
      r.hand_chan = req.hand_chan;
      r.hand_outcome = (specific >> 12) & 15;
      r.hand_armed = (specific >> 6) & 1;
      if (r.hand_armed) {
        r.s_h = (w[7] - stream_origin(req.stream, seen.origin)) & kIndexMask;
        uint64_t wh = r.s_h / 16 - req.hand_lead;
        if (r.s_h % 16 || r.s_h / 16 < req.hand_lead || wh < seen.wr_word_min || wh > seen.wr_word_max) {
          msg.str("");
          msg << "handoff sample " << r.s_h << " is not 16 * (W + " << req.hand_lead << ") for W from "
              << seen.wr_word_min << " to " << seen.wr_word_max;
          problems.push_back(msg.str());
        }
        r.r_c = acq_carr_rate(req, r.pk_rate);
        r.r_p = acq_code_rate(req, r.r_c);
        r.phi_h = acq_handoff_phase(req, r.phi0, r.r_p, r.s_h);
      }
    }
  }

  // Cache slot of a miss
  ended_with_error_ = r.error != kAcqErrNone;
  if (!pending_hit_ && fill_slot_ >= 0 && fill_done(fill_slot_, fill_dirty_, ended_with_error_)) {
    slots_[fill_slot_].valid = true;
    slots_[fill_slot_].tag = fill_tag_;
    slots_[fill_slot_].spectrum = fill_spectrum_;
    fill_slot_ = -1;
  }
  pending_ = false;
  return r;
}

AcqResult AcqEngine::run(const AcqRequest& req, const acq::SampleFn& sample, const std::vector<uint32_t>& code_ram,
                         const std::function<uint32_t(uint32_t, uint32_t)>& dwell_period, uint64_t hand_wr_word,
                         AcqTrace* trace) {
  // A record as the design would write it, with the dwell periods and S_h filled in
  Seen seen;
  seen.words.assign(10 + 15, 0);
  uint32_t prev = 0, specific = 1u << 6;
  for (uint32_t g = 1; g <= 15; ++g) {
    prev = dwell_period(g, prev + req.coh * req.ncoh);
    if (prev > kAcqMaxPeriod) {
      // The period end, after g - 1 dwells if the confirmation gets this far
      specific |= kAcqErrPeriod << 8;
      seen.words[2] = 1;
      seen.words[3] = uint64_t(g - 1) << 44;
      break;
    }
    seen.words[10 + g - 1] = prev;
  }
  seen.words[0] = record_header(kRecAcq, 25, 0, specific);
  seen.words[7] = 16 * (hand_wr_word + req.hand_lead);
  seen.wr_word_min = 0;
  seen.wr_word_max = uint64_t(1) << 40;
  begin(req);
  std::vector<std::string> problems;
  AcqTrace first_trace;
  AcqResult r = finish(req, sample, ~uint64_t(0), code_ram, seen, problems, trace ? &first_trace : nullptr);
  if (r.error == kAcqErrPeriod && !problems.empty()) {
    // The confirmation was decided before the dwell that would pass the limit
    seen.words[0] = record_header(kRecAcq, 25, 0, 1u << 6);
    seen.words[2] = seen.words[3] = 0;
    first_trace = AcqTrace();
    begin(req);
    r = finish(req, sample, ~uint64_t(0), code_ram, seen, problems, trace ? &first_trace : nullptr);
  }
  if (trace) *trace = first_trace;
  r.hand_outcome = kAccepted;
  r.hand_armed = r.hand_tried;
  return r;
}

// CACHE

uint32_t AcqEngine::cache_valid() const {
  uint32_t v = 0;
  for (int s = 0; s < kSlots; ++s)
    if (slots_[s].valid) v |= 1u << s;
  return v;
}

void AcqEngine::flush() {
  for (Slot& s : slots_) s.valid = false;
  if (fill_slot_ >= 0 || fill_unknown_) fill_dirty_ = true;
}

void AcqEngine::code_ram_write(uint32_t addr) {
  auto covers = [&](const AcqCode& tag) {
    if (tag.mode != 1) return false;
    uint32_t words = (tag.len + 31) / 32;
    uint32_t off = (addr - tag.mem_base) & (kCodeRamWords - 1);
    return off < words;
  };
  for (Slot& s : slots_)
    if (s.valid && covers(s.tag)) s.valid = false;
  if ((fill_slot_ >= 0 || fill_unknown_) && covers(fill_tag_)) fill_dirty_ = true;
}

bool AcqEngine::settle_cache(uint32_t seen, std::string* why) {
  uint32_t known = cache_valid();
  uint32_t mask = 0xFF;
  uint32_t optional = 0;  // slots whose state the model cannot tell
  if (fill_slot_ >= 0) {
    mask &= ~(1u << fill_slot_);
    if (!fill_dirty_) optional = 1u << fill_slot_;
  } else if (fill_unknown_) {
    mask &= ~victims_;
    if (!fill_dirty_) optional = victims_;
  }
  bool ok = (seen & mask) == (known & mask);
  uint32_t extra = seen & ~mask;
  if (ok && fill_unknown_)
    ok = (extra & ~optional) == 0 && (ended_with_error_ || fill_dirty_ ? __builtin_popcount(extra) <= 1
                                                                         : __builtin_popcount(extra) == 1);
  if (ok && !fill_unknown_) ok = (extra & ~optional) == 0;
  if (!ok) {
    if (why) {
      std::ostringstream msg;
      msg << "ACQ_CACHE 0x" << std::hex << seen << ", model 0x" << known;
      if (optional) msg << " with slots 0x" << optional << " either way";
      *why = msg.str();
    }
    return false;
  }
  // Adopt what the design shows for the open slot
  if (extra) {
    int s = __builtin_ctz(extra);
    slots_[s].valid = true;
    slots_[s].tag = fill_tag_;
    slots_[s].spectrum = fill_spectrum_;
    slots_[s].stamp = clock_;
  } else if (fill_slot_ >= 0) {
    slots_[fill_slot_].valid = false;
  }
  fill_slot_ = -1;
  fill_unknown_ = false;
  return true;
}

AcqEngine::AcqEngine() { core_reset(); }

void AcqEngine::core_reset() {
  slots_ = {};
  for (int s = 0; s < kSlots; ++s) slots_[s].stamp = uint64_t(s);
  clock_ = kSlots;
  pending_ = false;
  fill_slot_ = -1;
  fill_unknown_ = false;
}

}  // namespace chb
