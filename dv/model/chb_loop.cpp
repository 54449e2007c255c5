#include "chb_loop.h"

#include "chb_chan.h"

#include <algorithm>
#include <climits>
#include <cmath>

namespace chb {

namespace {

const int64_t kAtan[16] = {131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304,
                           652,    326,   163,   81,    41,    20,    10,   5};

int64_t clamp64(int64_t v, int64_t lo, int64_t hi) { return v < lo ? lo : (v > hi ? hi : v); }

// Arithmetic shift right of a 128-bit value (floor division by 2^s)
__int128 asr(__int128 v, uint32_t s) { return s >= 127 ? (v < 0 ? -1 : 0) : (v >> s); }

int32_t mantissa(uint32_t coef) { return static_cast<int16_t>(coef & 0xFFFF); }
uint32_t shift(uint32_t coef) { return (coef >> 16) & 0x3F; }

uint32_t field(uint32_t v, int lo, int width) { return (v >> lo) & ((1u << width) - 1); }

int32_t sign_of(int64_t v) { return v < 0 ? -1 : 1; }

// Wraps a 128-bit sum to 64 bits, two's complement
int64_t wrap64(__int128 v) { return static_cast<int64_t>(static_cast<uint64_t>(static_cast<unsigned __int128>(v))); }

int64_t clamp32(__int128 v) { return v < INT32_MIN ? INT32_MIN : (v > INT32_MAX ? INT32_MAX : static_cast<int64_t>(v)); }

// Code rate from a 64-bit integrator value, rounded half up in 65 bits
uint32_t round_code_rate(int64_t v) {
  __int128 rp = (static_cast<__int128>(v) + (static_cast<__int128>(1) << 31)) >> 32;
  if (rp < 0) rp = 0;
  if (rp > (1 << 30)) rp = 1 << 30;
  return static_cast<uint32_t>(rp);
}

}  // namespace

// RECORD

std::vector<uint64_t> loop_record(const LoopRecord& r, uint32_t ring_seq, uint64_t origin) {
  uint32_t specific = (r.channel & 0x3F) | ((r.generation & 0xF) << 6) | (uint32_t(r.phase_lock) << 10) |
                      (uint32_t(r.code_lock) << 11) | (uint32_t(r.refused) << 12) | (uint32_t(r.freewheel) << 13) |
                      (uint32_t(r.first) << 14) | (uint32_t(r.dropped) << 15);
  std::vector<uint64_t> w(4);
  w[0] = record_header(kRecLoop, 4, ring_seq, specific);
  w[1] = ((stream_origin(r.stream, origin) + r.dump_sample) & kIndexMask) | (uint64_t(static_cast<uint16_t>(r.e_freq)) << 48);
  w[2] = uint64_t(static_cast<uint32_t>(r.carr_rate)) | (uint64_t(r.code_rate) << 32);
  w[3] = uint64_t(r.cn0 & 0xFFFF) | (uint64_t(r.bit_offset & 0x1F) << 16) | (uint64_t(r.bit_valid) << 21) |
         (uint64_t(r.clipped) << 22) | (uint64_t(r.vec_mode & 3) << 23) | (uint64_t(static_cast<uint16_t>(r.e_phase)) << 32) |
         (uint64_t(static_cast<uint16_t>(r.e_code)) << 48);
  if (r.set_used) w[3] |= (uint64_t(1) << 25) | (uint64_t(r.slot & 3) << 26) | (uint64_t(r.stale) << 28);
  return w;
}

bool decode_loop_record(const std::vector<uint64_t>& w, LoopRecord& r, uint64_t origin) {
  if (w.size() < 4 || record_type(w[0]) != kRecLoop || record_length(w[0]) != 4) return false;
  uint32_t specific = w[0] >> 48;
  r.channel = specific & 0x3F;
  r.generation = (specific >> 6) & 0xF;
  r.phase_lock = (specific >> 10) & 1;
  r.code_lock = (specific >> 11) & 1;
  r.refused = (specific >> 12) & 1;
  r.freewheel = (specific >> 13) & 1;
  r.first = (specific >> 14) & 1;
  r.dropped = (specific >> 15) & 1;
  r.dump_sample = (w[1] - stream_origin(r.stream, origin)) & kIndexMask;
  r.e_freq = static_cast<int16_t>(w[1] >> 48);
  r.carr_rate = static_cast<int32_t>(static_cast<uint32_t>(w[2]));
  r.code_rate = static_cast<uint32_t>(w[2] >> 32);
  r.cn0 = w[3] & 0xFFFF;
  r.bit_offset = (w[3] >> 16) & 0x1F;
  r.bit_valid = (w[3] >> 21) & 1;
  r.clipped = (w[3] >> 22) & 1;
  r.vec_mode = (w[3] >> 23) & 3;
  r.set_used = (w[3] >> 25) & 1;
  r.slot = (w[3] >> 26) & 3;
  r.stale = (w[3] >> 28) & 1;
  r.e_phase = static_cast<int16_t>(w[3] >> 32);
  r.e_code = static_cast<int16_t>(w[3] >> 48);
  return true;
}

// ARITHMETIC

int32_t LoopEngine::prescale(int32_t v, uint32_t s, bool& clipped) {
  int64_t r = v;
  if (s > 0) r = (r + (int64_t(1) << (s - 1))) >> s;
  if (r < -32768 || r > 32767) clipped = true;
  return static_cast<int32_t>(clamp64(r, -32768, 32767));
}

int32_t LoopEngine::cordic(int64_t x, int64_t y, bool four, bool& clipped) {
  if (x == 0 && y == 0) return 0;
  int b = 0;
  while (!(x >= -(int64_t(1) << b) && x < (int64_t(1) << b) && y >= -(int64_t(1) << b) && y < (int64_t(1) << b))) b++;
  if (b <= 16) {
    x *= int64_t(1) << (16 - b);
    y *= int64_t(1) << (16 - b);
  } else {
    x >>= (b - 16);
    y >>= (b - 16);
  }
  int64_t z = 0;
  if (!four) {
    if (x < 0) {
      x = -x;
      y = -y;
    }
  } else if (x < 0 && y >= 0) {
    int64_t t = x;
    x = y;
    y = -t;
    z = int64_t(1) << 18;
  } else if (x < 0 && y < 0) {
    int64_t t = x;
    x = -y;
    y = t;
    z = -(int64_t(1) << 18);
  }
  for (int i = 0; i < 16; ++i) {
    int64_t xo = x;
    if (y >= 0) {
      x = x + (y >> i);
      y = y - (xo >> i);
      z += kAtan[i];
    } else {
      x = x - (y >> i);
      y = y + (xo >> i);
      z -= kAtan[i];
    }
  }
  int64_t e = (z + 8) >> 4;
  if (e < -32768 || e > 32767) clipped = true;
  return static_cast<int32_t>(clamp64(e, -32768, 32767));
}

int64_t LoopEngine::term(int32_t e, uint32_t coef) {
  __int128 p = static_cast<__int128>(static_cast<int64_t>(e) * mantissa(coef)) * (static_cast<__int128>(1) << 32);
  return wrap64(asr(p, shift(coef)));
}

int32_t LoopEngine::lg(uint64_t v) {
  static int32_t table[256];
  static bool ready = false;
  if (!ready) {
    for (int f = 0; f < 256; ++f) table[f] = static_cast<int32_t>(std::floor(256.0 * std::log2(1.0 + f / 256.0) + 0.5));
    ready = true;
  }
  int e = 63 - __builtin_clzll(v);
  uint64_t f = e >= 8 ? (v >> (e - 8)) - 256 : (v << (8 - e)) - 256;
  return 256 * e + table[f & 255];
}

// REGISTERS

LoopEngine::LoopEngine() {}

void LoopEngine::write(uint32_t addr, uint32_t value) {
  if (addr >= 0x0800 && addr < 0x0C00) {
    int ch = (addr - 0x0800) >> 4;
    switch (addr & 0xC) {
      case 0x0:
        regs_[ch].cfg = value & 0x001FFF1F;
        break;
      case 0x4:
        regs_[ch].cn0_ofs = value & 0xFFFF;
        break;
      case 0x8:
        if (value & (1u << 9)) state_[ch].lock_lost = false;
        if (value & (1u << 10)) state_[ch].refused = false;
        break;
      default:
        break;
    }
  } else if (addr == 0x0C00) {
    lock_reg = value;
  } else if (addr == 0x0C04) {
    cn0_cfg = value & 0x000FFFFF;
  } else if (addr == 0x0C08) {
    bsync = value & 0xFF;
  } else if (addr == 0x0C44) {
    age_ = value & 0xFFFFFF;
  } else if (addr == 0x0C48) {
    commit_lo_ = value;
  } else if (addr == 0x0C4C) {
    commit_hi_ = value & 0xFFFF;
  } else if (addr >= 0x0C50 && addr < 0x0C80) {
    uint32_t i = (addr >> 2) & 3;
    int32_t v = static_cast<int32_t>(value);
    if (addr < 0x0C60) common_.rate[i] = v;
    else if (addr < 0x0C70) common_.slope[i] = v;
    else common_.code[i] = v;
  } else if (addr >= 0x1000 && addr < 0x1800) {
    int ch = (addr - 0x1000) >> 5;
    regs_[ch].coef[(addr >> 2) & 7] = value & 0x003FFFFF;
  } else if (addr >= 0x1800 && addr < 0x2000) {
    geom_[(addr - 0x1800) >> 5].set_word((addr >> 2) & 7, value);
  }
}

uint32_t LoopEngine::read(uint32_t addr) const {
  if (addr >= 0x0800 && addr < 0x0C00) {
    int ch = (addr - 0x0800) >> 4;
    switch (addr & 0xC) {
      case 0x0:
        return regs_[ch].cfg;
      case 0x4:
        return regs_[ch].cn0_ofs;
      case 0x8:
        return status(ch);
      default:
        return 0;
    }
  }
  if (addr == 0x0C00) return lock_reg;
  if (addr == 0x0C04) return cn0_cfg;
  if (addr == 0x0C08) return bsync;
  if (addr == 0x0C10 || addr == 0x0C14) {
    uint32_t v = 0;
    for (int k = 0; k < 32; ++k) v |= uint32_t(state_[k + (addr == 0x0C14 ? 32 : 0)].lock_lost) << k;
    return v;
  }
  if (addr >= 0x1000 && addr < 0x1800) return regs_[(addr - 0x1000) >> 5].coef[(addr >> 2) & 7];
  if (addr == 0x0C40) return vec_status();
  if (addr == 0x0C44) return age_;
  if (addr == 0x0C48) return commit_lo_;
  if (addr >= 0x0C50 && addr < 0x0C80) {
    uint32_t i = (addr >> 2) & 3;
    if (addr < 0x0C60) return static_cast<uint32_t>(common_.rate[i]);
    if (addr < 0x0C70) return static_cast<uint32_t>(common_.slope[i]);
    return static_cast<uint32_t>(common_.code[i]);
  }
  if (addr >= 0x1800 && addr < 0x2000) return geom_[(addr - 0x1800) >> 5].word((addr >> 2) & 7);
  return 0;
}

uint32_t LoopEngine::status(int ch) const {
  const LoopState& s = state_[ch & 63];
  return uint32_t(s.phase_lock) | (uint32_t(s.code_lock) << 1) | (uint32_t(s.freewheel) << 2) |
         (uint32_t(s.bit_valid) << 3) | ((s.best & 0x1F) << 4) | (uint32_t(s.lock_lost) << 9) |
         (uint32_t(s.refused) << 10) | ((s.cn0 & 0xFFFF) << 16);
}

// ONE DUMP

LoopRecord LoopEngine::process(const Dump& d) {
  int ch = d.channel & 63;
  const LoopChannelRegs& rg = regs_[ch];
  LoopState& st = state_[ch];
  LoopRecord rec;
  rec.channel = ch;
  rec.stream = d.stream;
  rec.generation = d.generation & 15;
  rec.first = d.first;
  rec.dump_sample = d.epoch_sample & kIndexMask;
  rec.update_sample = (d.epoch_sample + delay_) & kIndexMask;

  uint32_t carr_order = field(rg.cfg, 0, 2);
  bool fll = field(rg.cfg, 2, 1);
  bool coherent = field(rg.cfg, 3, 1);
  bool code_order2 = field(rg.cfg, 4, 1);
  uint32_t mean_len = field(rg.cfg, 8, 4);
  uint32_t ps = field(rg.cfg, 12, 4);
  uint32_t period = field(rg.cfg, 16, 5) + 1;

  // prescale
  bool clipped = false;
  int32_t ie = prescale(d.acc[2], ps, clipped), qe = prescale(d.acc[3], ps, clipped);
  int32_t ip = prescale(d.acc[4], ps, clipped), qp = prescale(d.acc[5], ps, clipped);
  int32_t il = prescale(d.acc[6], ps, clipped), ql = prescale(d.acc[7], ps, clipped);
  int32_t in = prescale(d.acc[10], ps, clipped), qn = prescale(d.acc[11], ps, clipped);
  int64_t pe = int64_t(ie) * ie + int64_t(qe) * qe;
  int64_t pl = int64_t(il) * il + int64_t(ql) * ql;
  int64_t pp = int64_t(ip) * ip + int64_t(qp) * qp;
  int64_t pn = int64_t(in) * in + int64_t(qn) * qn;
  int sign = ip < 0 ? 1 : 0;

  // history
  if (d.first) {
    uint32_t keep_lost = st.lock_lost, keep_refused = st.refused;
    st = LoopState();
    st.lock_lost = keep_lost;
    st.refused = keep_refused;
    st.seen = true;
    st.mean_len = mean_len ? mean_len : 1;
    st.f = int64_t(d.carr_rate) * (int64_t(1) << 32);
    st.g3 = 0;
    st.h = int64_t(d.code_rate) * (int64_t(1) << 32);
    st.rc0 = d.carr_rate;
    st.n = 1;
  } else {
    st.n++;
  }

  // discriminators
  int32_t e_ph = cordic(ip, qp, false, clipped);
  int32_t e_f = 0;
  if (fll && !d.first) {
    int64_t cross = int64_t(st.ip0) * qp - int64_t(st.qp0) * ip;
    int64_t dot = int64_t(st.ip0) * ip + int64_t(st.qp0) * qp;
    e_f = cordic(dot, cross, true, clipped);
  }
  st.ip0 = ip;
  st.qp0 = qp;

  int64_t num = coherent ? int64_t(sign_of(ip)) * (int64_t(ie) - il) : pe - pl;
  uint64_t u = coherent ? uint64_t(std::llabs(ip)) : uint64_t(pp);
  st.prompt.push_back(u);
  while (st.prompt.size() > st.mean_len) st.prompt.pop_front();
  uint64_t c = std::min<uint64_t>(st.n, st.mean_len);
  uint64_t sum = 0;
  for (uint64_t k = 0; k < c && k < st.prompt.size(); ++k) sum += st.prompt[st.prompt.size() - 1 - k];
  int32_t e_c = 0;
  if (sum != 0) {
    unsigned __int128 q = (static_cast<unsigned __int128>(std::llabs(num)) * c << 12) / sum;
    if (q > 32767) {
      q = 32767;
      clipped = true;
    }
    e_c = sign_of(num) * static_cast<int32_t>(q);
  }

  // C/N0
  uint32_t shift_cn0 = field(cn0_cfg, 16, 4);
  if (d.first) {
    st.a_p = pp * 256;
    st.a_n = pn * 256;
  } else {
    st.a_p = st.a_p + ((pp * 256 - st.a_p) >> shift_cn0);
    st.a_n = st.a_n + ((pn * 256 - st.a_n) >> shift_cn0);
  }
  uint32_t cn0 = 0;
  if (!(st.a_p <= st.a_n || st.a_n == 0)) {
    int64_t l = int64_t(lg(uint64_t(st.a_p - st.a_n))) - lg(uint64_t(st.a_n)) - lg(std::max<uint32_t>(d.int_len, 1));
    int64_t v = ((l * 771) >> 8) + int64_t(rg.cn0_ofs & 0xFFFF);
    cn0 = static_cast<uint32_t>(clamp64(v, 0, 65535));
  }
  st.cn0 = cn0;

  // lock detectors
  uint32_t phase_thr = field(lock_reg, 0, 16);
  uint32_t phase_m = std::max(1u, field(lock_reg, 16, 8));
  uint32_t code_m = std::max(1u, field(lock_reg, 24, 8));
  uint32_t code_thr = field(cn0_cfg, 0, 16);
  bool was_code_lock = st.code_lock;
  auto detect = [](bool pass, uint32_t m, uint32_t& cnt, bool& flag) {
    cnt = pass ? std::min(cnt + 1, m) : (cnt > 0 ? cnt - 1 : 0);
    if (cnt == m) flag = true;
    if (cnt == 0) flag = false;
  };
  detect(uint32_t(std::abs(e_ph)) <= phase_thr, phase_m, st.phase_cnt, st.phase_lock);
  detect(cn0 >= code_thr, code_m, st.code_cnt, st.code_lock);
  if (was_code_lock && !st.code_lock && !st.freewheel) {
    st.freewheel = true;
    st.lock_lost = true;
    rec.lock_lost = true;
  }

  // vector prediction
  uint32_t mode = vec_mode_[ch];
  bool vector = mode == 1 || mode == 2;
  VecPrediction pred;
  if (vector) pred = vec_predict(ch, d.generation, d.stream, rec.update_sample);
  bool pv = vector && pred.usable;
  bool cv = mode == 2 && pred.usable;
  rec.vec_mode = mode;
  if (pv) {
    rec.set_used = true;
    rec.slot = pred.slot;
    rec.stale = pred.stale;
    if (pred.stale) irq_vec_stale = true;
  }

  // rebase, in freewheel too
  if (cv && !st.residual) {
    st.f = wrap64(static_cast<__int128>(st.f) - pred.carr);
    st.residual = true;
  } else if (st.residual && !cv) {
    st.f = wrap64(static_cast<__int128>(st.f) + st.last_pred);
    st.residual = false;
  }
  if (cv) st.last_pred = pred.carr;

  // carrier filter
  if (!st.freewheel) {
    if (carr_order == 3) {
      st.g3 = wrap64(static_cast<__int128>(st.g3) + term(e_ph, rg.coef[kC2]) + term(e_f, rg.coef[kF1]));
      st.f = wrap64(static_cast<__int128>(st.f) + st.g3 + term(e_ph, rg.coef[kC1]) + term(e_f, rg.coef[kF0]));
    } else {
      st.f = wrap64(static_cast<__int128>(st.f) + term(e_ph, rg.coef[kC1]) + term(e_f, rg.coef[kF0]));
    }
  }

  // carrier output
  int32_t rc_new = d.carr_rate;
  if (cv || !st.freewheel) {
    __int128 oc = st.f;
    if (!st.freewheel) oc += term(e_ph, rg.coef[kC0]);
    if (cv) oc += pred.carr;
    __int128 rc = (static_cast<__int128>(wrap64(oc)) + (static_cast<__int128>(1) << 31)) >> 32;
    if (rc > 2147483647) rc = 2147483647;
    rc_new = static_cast<int32_t>(rc);
  }

  // code output
  uint32_t rp_new = d.code_rate;
  if (pv) {
    rp_new = round_code_rate(pred.code);
    if (!st.freewheel) {
      st.h = pred.code;
      st.rc0 = rc_new;
    }
  } else if (!st.freewheel) {
    __int128 diff = static_cast<__int128>(rc_new) - st.rc0;
    uint32_t aid_coef = rg.coef[kAid];
    int64_t aid = wrap64(asr(diff * mantissa(aid_coef) * (static_cast<__int128>(1) << 32), shift(aid_coef)));
    if (code_order2) st.h = wrap64(static_cast<__int128>(st.h) + term(e_c, rg.coef[kD1]));
    int64_t op = wrap64(static_cast<__int128>(st.h) + term(e_c, rg.coef[kD0]) + aid);
    rp_new = round_code_rate(op);
  }
  rec.carr_rate = rc_new;
  rec.code_rate = rp_new;

  // bit sync
  if (d.first) {
    st.prev_sign = sign;
  } else if (!st.bit_valid) {
    st.ph = st.ph + 1 >= period ? 0 : st.ph + 1;
    if (sign != st.prev_sign) {
      uint32_t h = std::min(st.bins[st.ph] + 1, 255u);
      st.bins[st.ph] = h;
      if (st.ph == st.best) {
        st.bcnt = h;
      } else if (h > st.bcnt) {
        st.second = st.bcnt;
        st.best = st.ph;
        st.bcnt = h;
      } else if (h > st.second) {
        st.second = h;
      }
    }
    if (st.bcnt >= field(bsync, 0, 8) && 2 * st.second <= st.bcnt) st.bit_valid = true;
    st.prev_sign = sign;
  } else {
    st.prev_sign = sign;
  }

  // sign history
  if (d.first) {
    st.signs.clear();
    st.secs.clear();
  }
  st.signs.push_back(uint8_t(sign));
  st.secs.push_back(d.sec_index);

  rec.phase_lock = st.phase_lock;
  rec.code_lock = st.code_lock;
  rec.freewheel = st.freewheel;
  rec.cn0 = cn0;
  rec.bit_offset = st.best;
  rec.bit_valid = st.bit_valid;
  rec.clipped = clipped;
  rec.e_phase = e_ph;
  rec.e_freq = e_f;
  rec.e_code = e_c;
  return rec;
}

SecondarySearch LoopEngine::search(int ch, const std::vector<uint8_t>& code, uint32_t dumps) const {
  const LoopState& st = state_[ch & 63];
  uint32_t total = uint32_t(st.signs.size());
  if (dumps == 0 || dumps > total) dumps = total;
  uint32_t sl = std::max<uint32_t>(1, uint32_t(code.size()));
  SecondarySearch r;
  r.count = std::min(dumps, kSignHistory);
  r.newest_sec = dumps ? st.secs[dumps - 1] : 0;
  uint32_t width = std::min(r.count, sl);

  // Hs[i] is the sign of the i-th dump before the newest
  int best = -1;
  for (uint32_t k = 0; k < sl; ++k) {
    int m = 0;
    for (uint32_t i = 0; i < width; ++i) {
      uint32_t chip = code[(k + sl - i % sl) % sl] & 1;
      m += st.signs[dumps - 1 - i] == chip ? 1 : -1;
    }
    if (std::abs(m) > best) {
      best = std::abs(m);
      r.offset = k;
      r.score = m;
      r.tie = false;
    } else if (std::abs(m) == best) {
      r.tie = true;
    }
  }
  r.valid = r.count >= sl && !r.tie;
  return r;
}

uint32_t SecondarySearch::status() const {
  return 2u | (uint32_t(valid) << 2) | (uint32_t(tie) << 3) | ((offset & 0x3FF) << 8) |
         ((uint32_t(score) & 0xFFF) << 20);
}

uint32_t SecondarySearch::info() const { return (newest_sec & 0x3FF) | ((count & 0x7FF) << 16); }

// VECTOR TRACKING

uint32_t VecGeometry::word(uint32_t k) const {
  switch (k & 7) {
    case 0:
      return static_cast<uint32_t>(bc);
    case 1:
      return bp;
    case 2:
      return static_cast<uint32_t>(sc);
    case 3:
      return static_cast<uint32_t>(sp);
    default:
      return static_cast<uint32_t>(g[(k & 7) - 4]);
  }
}

void VecGeometry::set_word(uint32_t k, uint32_t value) {
  int32_t v = static_cast<int32_t>(value);
  switch (k & 7) {
    case 0:
      bc = v;
      break;
    case 1:
      bp = value;
      break;
    case 2:
      sc = v;
      break;
    case 3:
      sp = v;
      break;
    default:
      g[(k & 7) - 4] = v;
      break;
  }
}

VecRow LoopEngine::vec_row(const VecGeometry& geom, const VecCommon& shadow, uint32_t coef_a, bool wide) {
  __int128 sum_c = 0, sum_q = 0, sum_a = 0;
  for (int i = 0; i < 4; ++i) {
    sum_c += static_cast<int64_t>(geom.g[i]) * shadow.rate[i];
    sum_q += static_cast<int64_t>(geom.g[i]) * shadow.code[i];
    sum_a += static_cast<int64_t>(geom.g[i]) * shadow.slope[i];
  }
  int64_t dc = wrap64(sum_c);
  int64_t dq = wrap64(sum_q);
  int64_t da = clamp32(asr(sum_a, 32 + (wide ? 1 : 0)));
  int32_t ma = mantissa(coef_a);
  uint32_t sa = shift(coef_a);

  VecRow row;
  row.wide = wide;
  row.r0c = wrap64(static_cast<__int128>(geom.bc) * (static_cast<__int128>(1) << 32) + dc);
  row.r1c = static_cast<int32_t>(clamp32(static_cast<__int128>(geom.sc) + da));
  int64_t x = wrap64(static_cast<__int128>(dc) + dq);
  int64_t k = wrap64(asr(static_cast<__int128>(x) * ma, sa));
  row.r0p = wrap64((static_cast<__int128>(geom.bp) << 32) + k);
  row.r1p = static_cast<int32_t>(clamp32(static_cast<__int128>(geom.sp) + asr(static_cast<__int128>(da) * ma, sa)));
  return row;
}

VecPrediction LoopEngine::vec_predict(int ch, uint32_t generation, uint32_t stream, uint64_t y) const {
  VecPrediction p;
  bool wide = stream == static_cast<uint32_t>(kStreamWide);
  y &= kIndexMask;
  for (auto it = sets_.rbegin(); it != sets_.rend(); ++it) {
    uint64_t at = wide ? (2 * it->s) & kIndexMask : it->s;
    if (index_diff(y, at) < 0) continue;
    const VecRow& row = it->rows[ch & 63];
    p.found = true;
    p.slot = it->slot;
    p.usable = !it->aborted && row.generation == (generation & 15);
    if (!p.usable) return p;
    uint64_t limit = wide ? 2 * uint64_t(age_) : age_;
    p.age = (y - at) & kIndexMask;
    p.stale = p.age > limit;
    uint64_t t = std::min(p.age, limit);
    p.carr = wrap64(static_cast<__int128>(row.r0c) + static_cast<__int128>(row.r1c) * t);
    p.code = wrap64(static_cast<__int128>(row.r0p) + static_cast<__int128>(row.r1p) * t);
    return p;
  }
  return p;
}

uint32_t LoopEngine::vec_status() const {
  bool busy = !sets_.empty() && !sets_.back().swept && !sets_.back().aborted;
  return uint32_t(sets_.size() & 7) | (uint32_t(busy) << 3) | ((result_ & 15) << 4);
}

// Every outcome the timing allows: any run of retired sets may have been
// freed, oldest first, the sweep may have ended, and TIME_NOW lies within
// its bounds.
uint32_t LoopEngine::vec_allowed(uint64_t s, const VecCommitContext& ctx) const {
  s &= kIndexMask;
  size_t retired = 0;
  while (retired < sets_.size() && sets_[retired].retired) retired++;
  bool sweeping = (vec_status() >> 3) & 1;
  uint32_t allowed = 0;
  for (size_t freed = 0; freed <= retired; ++freed) {
    for (int busy = 0; busy <= int(sweeping); ++busy) {
      for (uint64_t now : {ctx.time_now_min, ctx.time_now_max}) {
        bool cleared = false;
        bool behind = !index_within_ahead(s, (now + delay_) & kIndexMask);
        for (size_t k = freed; k < sets_.size(); ++k) {
          cleared |= sets_[k].cleared;
          behind |= !index_later(s, sets_[k].s);
        }
        uint32_t outcome = kVecAccepted;
        if (!ctx.time_valid || cleared)
          outcome = kVecStream;
        else if (busy)
          outcome = kVecBusy;
        else if (sets_.size() - freed >= kVecSlots)
          outcome = kVecFull;
        else if (behind)
          outcome = kVecLate;
        allowed |= 1u << outcome;
      }
    }
  }
  return allowed;
}

bool LoopEngine::vec_commit(uint64_t s, const VecCommitContext& ctx, uint32_t outcome) {
  if (outcome > kVecBusy || !((vec_allowed(s, ctx) >> outcome) & 1)) return false;
  result_ = outcome;

  // What the outcome tells about the sweep and the freeing
  if (outcome == kVecFull || outcome == kVecLate || outcome == kVecAccepted) {
    while (!sets_.empty() && sets_.front().cleared) sets_.pop_front();
    if (!sets_.empty()) sets_.back().swept = true;
  }
  if (outcome == kVecLate || outcome == kVecAccepted)
    while (sets_.size() >= kVecSlots && sets_.front().retired) sets_.pop_front();
  if (outcome != kVecAccepted) {
    irq_vec_refused = true;
    return true;
  }

  VecSet set;
  set.number = commits_++;
  set.slot = next_slot_;
  next_slot_ = (next_slot_ + 1) % kVecSlots;
  set.s = s & kIndexMask;
  for (int ch = 0; ch < kChannels; ++ch) {
    bool wide = ctx.stream[ch] == static_cast<uint32_t>(kStreamWide);
    set.rows[ch] = vec_row(geom_[ch], common_, regs_[ch].coef[kAid], wide);
    set.rows[ch].generation = ctx.generation[ch] & 15;
  }
  sets_.push_back(set);
  return true;
}

void LoopEngine::vec_sweep_done() {
  if (!sets_.empty()) sets_.back().swept = true;
}

bool LoopEngine::vec_retire() {
  for (size_t k = 0; k + 1 < sets_.size(); ++k) {
    if (sets_[k].retired) continue;
    sets_[k].retired = true;
    return true;
  }
  return false;
}

bool LoopEngine::vec_free(uint32_t held) {
  if (held > sets_.size()) return false;
  while (sets_.size() > held) {
    if (!sets_.front().retired) return false;
    sets_.pop_front();
  }
  return true;
}

void LoopEngine::vec_break() {
  for (VecSet& set : sets_) {
    if (!set.swept) set.aborted = true;
    set.swept = true;
    set.retired = true;
    set.cleared = true;
  }
}

void LoopEngine::core_reset() {
  LoopEngine fresh;
  fresh.delay_ = delay_;
  for (int ch = 0; ch < kChannels; ++ch) fresh.regs_[ch].coef = regs_[ch].coef;
  fresh.geom_ = geom_;
  fresh.records = std::move(records);
  *this = std::move(fresh);
}

}  // namespace chb

namespace chb {

// The scheduler holds a loop-owned channel before X + D until the update is
// armed, so the outcome is fixed by the session alone: an update at or after
// the session's host stop is refused, as is one the range rule refuses. A
// stream break or an overrun stop drops the update the judge has not ruled
// on. Only the last dump of the generation can have one, and whether it does
// is a matter of cycles, so the model gives the ruling that update would get
// without the event and the harness takes a dropped record in its place.
void Model::loop_dump(Session& s, const Dump& d) {
  loop_->set_vec_mode(d.channel, s.cfg.vec);
  LoopRecord rec = loop_->process(d);
  uint64_t at = rec.update_sample;
  uint32_t int_len = s.start.int_len;
  for (const auto& kv : s.updates)
    if (kv.first <= at && kv.second.set_int) int_len = kv.second.int_len;
  bool refused = s.cancelled || (!s.forced && s.stop != kNever && at >= s.stop);
  for (const auto& kv : s.updates)
    if (kv.first >= at) refused = true;
  if (static_cast<uint64_t>(int_len) * (static_cast<uint64_t>(s.start.code_len) << 32) <=
      static_cast<uint64_t>(loop_->delay()) * rec.code_rate)
    refused = true;
  rec.refused = refused;
  if (refused) {
    loop_->note_refused(d.channel);
  } else {
    Command cmd;
    cmd.op = kOpUpdate;
    cmd.channel = d.channel;
    cmd.source = kSrcLoop;
    cmd.idx = at;
    cmd.carr_rate = rec.carr_rate;
    cmd.code_rate = rec.code_rate;
    cmd.int_len = int_len;
    cmd.generation = d.generation;
    s.updates[at] = cmd;
  }
  loop_->records.push_back(rec);
}

VecCommitContext Model::vec_context(uint64_t time_now_min, uint64_t time_now_max, bool time_valid) const {
  VecCommitContext ctx;
  ctx.time_valid = time_valid;
  ctx.time_now_min = time_now_min & kIndexMask;
  ctx.time_now_max = time_now_max & kIndexMask;
  for (int ch = 0; ch < kChannels; ++ch) {
    const ChannelModel& m = *ch_[ch];
    ctx.generation[ch] = m.generation;
    ctx.stream[ch] = m.sessions.empty() ? 0 : m.sessions.back().start.stream;
  }
  return ctx;
}

// Reads the code RAM here rather than through memory_code, so that the loop
// harness links this file without the rest of the model
SecondarySearch Model::loop_search(int ch, uint32_t len_m1, uint32_t dumps) const {
  uint32_t sl = (len_m1 & 0x3FF) + 1;
  uint32_t base = cfg_[ch & 63].sec_base;
  std::vector<uint8_t> code(sl);
  for (uint32_t j = 0; j < sl; ++j) code[j] = uint8_t((code_ram_[(base + j / 32) % kCodeRamWords] >> (j % 32)) & 1);
  return loop_->search(ch, code, dumps);
}

}  // namespace chb
