#include <algorithm>
#include <cmath>

#include "chb_model.h"

namespace chb {

// RECORD IMAGES

uint64_t record_header(uint32_t type, uint32_t length, uint32_t ring_seq, uint32_t specific) {
  return uint64_t(type & 0xFF) | (uint64_t(length & 0xFFF) << 8) | (uint64_t(ring_seq & 0xFFFF) << 32) |
         (uint64_t(specific & 0xFFFF) << 48);
}

uint32_t record_type(uint64_t header) { return header & 0xFF; }
uint32_t record_length(uint64_t header) { return (header >> 8) & 0xFFF; }
uint32_t record_seq(uint64_t header) { return (header >> 32) & 0xFFFF; }

uint64_t lost_marker(uint64_t header) {
  uint32_t lost_type = record_type(header);
  return record_header(kRecLost, record_length(header), record_seq(header), lost_type);
}

static uint64_t pair(int32_t lo, int32_t hi) {
  return uint64_t(static_cast<uint32_t>(lo)) | (uint64_t(static_cast<uint32_t>(hi)) << 32);
}

std::vector<uint64_t> dump_record(const Dump& d, uint32_t ring_seq, uint64_t origin) {
  uint32_t specific = (d.channel & 0x3F) | ((d.generation & 0xF) << 6) | (uint32_t(d.first) << 10) |
                      (uint32_t(d.restarted) << 11) | ((d.stream & 3) << 12);
  std::vector<uint64_t> w(10);
  w[0] = record_header(kRecDump, 10, ring_seq, specific);
  w[1] = ((stream_origin(d.stream, origin) + d.epoch_sample) & kIndexMask) | (uint64_t(d.seq & 0xFFFF) << 48);
  w[2] = uint64_t(d.code_periods) | (uint64_t(d.sec_index & 0x3FF) << 32) | (uint64_t(d.int_len & 0x1F) << 42);
  w[3] = pair(d.carr_rate, static_cast<int32_t>(d.code_rate));
  for (int t = 0; t < 6; ++t) w[4 + t] = pair(d.acc[2 * t], d.acc[2 * t + 1]);
  return w;
}

bool decode_dump(const std::vector<uint64_t>& w, Dump& d, uint64_t origin) {
  if (w.size() < 10 || record_type(w[0]) != kRecDump || record_length(w[0]) != 10) return false;
  uint32_t specific = w[0] >> 48;
  d.channel = specific & 0x3F;
  d.generation = (specific >> 6) & 0xF;
  d.first = (specific >> 10) & 1;
  d.restarted = (specific >> 11) & 1;
  d.stream = (specific >> 12) & 3;
  d.epoch_sample = (w[1] - stream_origin(d.stream, origin)) & kIndexMask;
  d.seq = w[1] >> 48;
  d.code_periods = static_cast<uint32_t>(w[2]);
  d.sec_index = (w[2] >> 32) & 0x3FF;
  d.int_len = (w[2] >> 42) & 0x1F;
  d.carr_rate = static_cast<int32_t>(static_cast<uint32_t>(w[3]));
  d.code_rate = static_cast<uint32_t>(w[3] >> 32);
  for (int t = 0; t < 6; ++t) {
    d.acc[2 * t] = static_cast<int32_t>(static_cast<uint32_t>(w[4 + t]));
    d.acc[2 * t + 1] = static_cast<int32_t>(static_cast<uint32_t>(w[4 + t] >> 32));
  }
  return true;
}

uint32_t Epoch::valid_count() const {
  uint32_t n = 0;
  for (const EpochEntry& e : entry) n += e.valid;
  return n;
}

std::vector<uint64_t> epoch_record(const Epoch& epoch, uint32_t ring_seq, uint64_t origin) {
  std::vector<uint64_t> w(2 + 3 * kChannels, 0);
  w[0] = record_header(kRecEpoch, static_cast<uint32_t>(w.size()), ring_seq, epoch.valid_count());
  w[1] = ((origin + epoch.sample) & kIndexMask) | ((epoch.k & 0xFFFF) << 48);
  for (int ch = 0; ch < kChannels; ++ch) {
    const EpochEntry& e = epoch.entry[ch];
    if (!e.valid) continue;
    uint64_t* x = &w[2 + 3 * ch];
    x[0] = (e.code_phase & ((uint64_t(1) << 46) - 1)) | (uint64_t(1) << 46) | (uint64_t(e.stream & 1) << 47) |
           (uint64_t(e.generation & 0xF) << 48) | (uint64_t(e.sec_index & 0x3FF) << 54);
    x[1] = uint64_t(e.code_periods) | (e.carr_phase & 0xFFFFFFFF00000000ull);
    x[2] = (e.carr_phase & 0xFFFFFFFFull) | (uint64_t((e.stream >> 1) & 1) << 32);
  }
  return w;
}

std::vector<uint64_t> time_mark_record(uint64_t index, uint32_t frac, bool overflow, uint32_t ring_seq) {
  return {record_header(kRecTimeMark, 2, ring_seq, overflow ? 1 : 0),
          (index & kIndexMask) | (uint64_t(frac & 0xFFFF) << 48)};
}

// MEMORY RING

void RecordRing::configure(uint64_t base, uint32_t size_log2) {
  if (enabled_) return;
  base_ = base & ~uint64_t(7) & ((uint64_t(1) << 40) - 1);
  size_log2_ = std::min(24u, std::max(12u, size_log2));
}

void RecordRing::enable() {
  if (!enabled_) {
    wr_ = 0;
    seq_ = 0;
    drops_ = 0;
    fatal_ = false;
    image_.clear();
  }
  enabled_ = true;
}

void RecordRing::disable() { enabled_ = false; }

bool RecordRing::used_at_least(uint32_t watermark) const {
  return ((wr_ - rd_) & (size() - 1)) >= watermark;
}

bool RecordRing::produce(std::vector<uint64_t> words, bool error, bool marker_error) {
  uint32_t seq = seq_;
  seq_ = (seq_ + 1) & 0xFFFF;
  uint32_t length = static_cast<uint32_t>(words.size()) * 8;
  uint32_t used = (wr_ - rd_) & (size() - 1);
  if (!enabled_ || quiesce_ || fatal_ || used + length > size() - 8) {
    if (drops_ != 0xFFFFFFFFu) ++drops_;
    return false;
  }
  words[0] = (words[0] & ~(uint64_t(0xFFFF) << 32)) | (uint64_t(seq) << 32);
  for (size_t i = 0; i < words.size(); ++i) {
    uint32_t offset = (wr_ + 8 * static_cast<uint32_t>(i)) & (size() - 1);
    if (error)
      image_.erase(offset);
    else
      image_[offset] = words[i];
  }
  if (error) {
    if (marker_error) {
      fatal_ = true;
      return false;
    }
    image_[wr_] = lost_marker(words[0]);
  }
  wr_ = (wr_ + length) & (size() - 1);
  return true;
}

bool RecordRing::burst_legal(uint64_t addr, uint32_t beats, uint64_t ring_base, uint32_t ring_size) {
  if (beats < 1 || beats > 16 || (addr & 7)) return false;
  uint64_t end = addr + 8ull * beats;
  if ((addr >> 12) != ((end - 1) >> 12)) return false;
  return addr >= ring_base && end <= ring_base + ring_size;
}

// EPOCHS

EpochStepper::EpochStepper(const EpochConfig& cfg) : cfg_(cfg), sample_(cfg.first) {}

void EpochStepper::next() {
  uint64_t step = cfg_.per_int;
  rem_ += cfg_.num;
  if (rem_ >= cfg_.den) {
    rem_ -= cfg_.den;
    ++step;
  }
  sample_ += step;
  ++k_;
}

uint64_t EpochStepper::sample_of(const EpochConfig& cfg, uint64_t k) {
  uint64_t den = cfg.den ? cfg.den : 1;
  uint64_t whole = k / den;
  uint64_t part = k % den;
  // floor(k * num / den) without overflow
  uint64_t frac = whole * cfg.num + (part * cfg.num) / den;
  return cfg.first + k * cfg.per_int + frac;
}

// TIME

void SampleClock::uniform(double t0, double period, uint64_t count) {
  edges_.clear();
  edges_.reserve(count);
  for (uint64_t n = 0; n < count; ++n) edges_.push_back(t0 + period * static_cast<double>(n));
}

double SampleClock::instant(uint64_t index, uint32_t frac16) const {
  size_t n = edges_.size();
  if (n < 2) return n ? edges_[0] : 0.0;
  double period;
  double base;
  if (index + 1 < n) {
    base = edges_[index];
    period = edges_[index + 1] - edges_[index];
  } else {
    period = edges_[n - 1] - edges_[n - 2];
    base = edges_[n - 1] + period * static_cast<double>(index - (n - 1));
  }
  return base + period * (frac16 & 0xFFFF) / 65536.0;
}

bool SampleClock::stamp(double t, uint64_t& index, uint32_t& frac16) const {
  if (edges_.size() < 2 || t < edges_[0]) return false;
  auto it = std::upper_bound(edges_.begin(), edges_.end(), t);
  if (it == edges_.end()) return false;
  size_t n = static_cast<size_t>(it - edges_.begin()) - 1;
  double f = (t - edges_[n]) / (edges_[n + 1] - edges_[n]);
  index = n;
  frac16 = std::min<uint32_t>(0xFFFF, static_cast<uint32_t>(std::floor(f * 65536.0)));
  return true;
}

std::vector<ReceiverTime> pps_times(ReceiverTime next, uint32_t period_int, uint32_t period_frac,
                                    const SampleClock& clock, double enable_time, double until_time) {
  std::vector<ReceiverTime> out;
  auto advance = [&](ReceiverTime& t) {
    uint32_t f = t.frac + (period_frac & 0xFFFF);
    t.index = (t.index + period_int + (f >> 16)) & kIndexMask;
    t.frac = f & 0xFFFF;
  };
  if (period_int == 0 && period_frac == 0) return out;
  while (clock.instant(next.index, next.frac) < enable_time) advance(next);
  while (clock.instant(next.index, next.frac) <= until_time) {
    out.push_back(next);
    advance(next);
  }
  return out;
}

// COMMAND WORDS

const char* outcome_name(uint32_t code) {
  static const char* names[] = {"accepted", "late",  "start_old", "start_epoch", "slot_full", "queue_full",
                                "owner",    "state", "order",     "stream",      "stale",     "range"};
  return code < 12 ? names[code] : "unknown";
}

uint32_t cmd_result_word(uint32_t outcome, uint32_t discarded, int channel, uint32_t op) {
  return (outcome & 15) | ((discarded & 3) << 4) | ((channel & 0x3F) << 8) | ((op & 7) << 16) | (1u << 31);
}

uint32_t CommandRegs::reg(int word) const {
  const uint32_t v[9] = {idx_lo, idx_hi, carr_phase, carr_rate, code_phase_frac, code_phase_int, code_rate, code, integ};
  return (word >= 0 && word < 9) ? v[word] : 0;
}

Command Command::decode(const CommandRegs& r, uint32_t issue, uint32_t source) {
  Command c;
  c.op = (issue >> 8) & 7;
  c.channel = issue & 0x3F;
  c.source = source;
  c.idx = uint64_t(r.idx_lo) | (uint64_t(r.idx_hi & 0xFFFF) << 32);
  c.carr_phase = r.carr_phase;
  c.carr_rate = static_cast<int32_t>(r.carr_rate);
  c.code_phase = (uint64_t(r.code_phase_int & 0x3FFF) << 32) | r.code_phase_frac;
  c.sec_index = (r.code_phase_int >> 16) & 0x3FF;
  c.code_rate = r.code_rate;
  c.code_len = r.code & 0x3FFF;
  c.stream = (r.code >> 16) & 3;
  c.sec_len = ((r.code >> 20) & 0x3FF) + 1;
  c.int_len = r.integ & 0x1F;
  c.set_int = (r.integ >> 8) & 1;
  c.restart = (r.integ >> 9) & 1;
  return c;
}

CommandRegs Command::encode() const {
  CommandRegs r;
  r.idx_lo = static_cast<uint32_t>(idx);
  r.idx_hi = static_cast<uint32_t>(idx >> 32) & 0xFFFF;
  r.carr_phase = carr_phase;
  r.carr_rate = static_cast<uint32_t>(carr_rate);
  r.code_phase_frac = static_cast<uint32_t>(code_phase);
  r.code_phase_int = static_cast<uint32_t>(code_phase >> 32) & 0x3FFF;
  r.code_phase_int |= (sec_index & 0x3FF) << 16;
  r.code_rate = code_rate;
  r.code = (code_len & 0x3FFF) | ((stream & 3) << 16) | (((sec_len - 1) & 0x3FF) << 20);
  r.integ = (int_len & 0x1F) | (uint32_t(set_int) << 8) | (uint32_t(restart) << 9);
  return r;
}

uint32_t Command::issue_word() const { return (channel & 0x3F) | ((op & 7) << 8); }

}  // namespace chb
