#include <algorithm>
#include <sstream>

#include "chb_chan.h"
#include "chb_loop.h"

namespace chb {

namespace {

const int kCos[8] = {2, 1, -1, -2, -2, -1, 1, 2};
const int kSin[8] = {1, 2, 2, 1, -1, -2, -2, -1};

int64_t floor_div(int64_t a, int64_t b) {
  int64_t q = a / b;
  return (a % b != 0 && (a < 0) != (b < 0)) ? q - 1 : q;
}

int64_t floor_mod(int64_t a, int64_t b) {
  int64_t r = a % b;
  return r < 0 ? r + b : r;
}

int sext4(int v) { return (v & 8) ? (v | ~15) : (v & 15); }

// End of the samples advance_to(last) covers, in the session's stream
uint64_t stream_end(const Session& s, uint64_t last) { return s.start.stream == kStreamWide ? 2 * last + 2 : last + 1; }

}  // namespace

// CHANNEL

Session* ChannelModel::live() {
  for (auto it = sessions.rbegin(); it != sessions.rend(); ++it)
    if (!it->cancelled) return &*it;
  return nullptr;
}

const Session* ChannelModel::live() const { return const_cast<ChannelModel*>(this)->live(); }

void ChannelModel::reset_run() {
  sessions.clear();
  t_floor = -1;
  proc_ = 0;
  started_ = false;
  next_ = 0;
  st_ = ChannelState();
}

bool ChannelModel::session_done(size_t index) const {
  if (index < proc_) return true;
  if (index > proc_ || index >= sessions.size()) return false;
  return started_ && sessions[index].stop != kNever && next_ >= sessions[index].stop;
}

bool ChannelModel::processing(const Session* s) const {
  return started_ && proc_ < sessions.size() && &sessions[proc_] == s;
}

void ChannelModel::init(const Session& s) {
  st_ = ChannelState();
  st_.carr = s.start.carr_phase;
  st_.code = s.start.code_phase;
  st_.sec = s.start.sec_index;
  st_.carr_rate = s.start.carr_rate;
  st_.code_rate = s.start.code_rate;
  st_.int_len = s.start.int_len;
  st_.noise = 0x7FFFu ^ static_cast<uint32_t>(ch_);
  st_.noise_chip = static_cast<int64_t>(s.start.code_phase >> 32) - 3;
  next_ = s.start.idx;
  started_ = true;
}

uint8_t ChannelModel::chip(const Session& s, int64_t i) const {
  int64_t length = s.start.code_len;
  uint8_t b = s.primary[floor_mod(i, length)];
  if (s.cfg.sec_en) {
    int64_t period = floor_div(i, length);
    b ^= s.secondary[floor_mod(static_cast<int64_t>(s.start.sec_index) + period, s.start.sec_len)];
  }
  return b;
}

void ChannelModel::close(const Session& s, uint64_t n, uint32_t int_len, int32_t carr_rate, uint32_t code_rate) {
  Dump d;
  d.channel = ch_;
  d.stream = s.start.stream;
  d.generation = s.generation;
  d.first = st_.first;
  d.restarted = st_.restarted;
  d.epoch_sample = n;
  d.seq = st_.seq;
  d.code_periods = st_.periods;
  d.sec_index = st_.sec;
  d.int_len = int_len;
  d.carr_rate = carr_rate;
  d.code_rate = code_rate;
  d.acc = st_.acc;
  model_.dumps_.push_back(d);
  if (model_.build_.has_loop && s.cfg.owner == 1) model_.loop_dump(const_cast<Session&>(s), d);
  st_.acc.fill(0);
  st_.count = 0;
  st_.first = false;
  st_.restarted = false;
  st_.seq = (st_.seq + 1) & 0xFFFF;
}

void ChannelModel::process(const Session& s, uint64_t n, std::map<uint64_t, Command>::const_iterator& upd,
                           std::map<uint64_t, uint64_t>::const_iterator& ep) {
  const ModelOptions& opt = model_.options_;
  const Command* u = nullptr;
  while (upd != s.updates.end() && upd->first < n) ++upd;
  if (upd != s.updates.end() && upd->first == n) u = &upd->second;

  // code epoch closes the integration
  int32_t carr_rate = u ? u->carr_rate : st_.carr_rate;
  uint32_t code_rate = u ? u->code_rate : st_.code_rate;
  if (st_.epoch) {
    st_.count++;
    uint32_t int_len = st_.int_len;
    if (!opt.close_with_old_int_len && u && u->set_int) int_len = u->int_len;
    bool done = opt.close_when_count_exceeds ? st_.count >= int_len : st_.count == int_len;
    if (done) {
      if (opt.dump_rates_after_update)
        close(s, n, int_len, carr_rate, code_rate);
      else
        close(s, n, int_len, st_.carr_rate, st_.code_rate);
      // the loop engine may have armed an update after n
      upd = s.updates.lower_bound(n);
    }
  }

  // update at its sample
  if (u) {
    st_.carr_rate = u->carr_rate;
    st_.code_rate = u->code_rate;
    if (u->set_int) st_.int_len = u->int_len;
    if (u->restart) {
      st_.acc.fill(0);
      st_.count = 0;
      st_.restarted = true;
    }
  }

  // measurement latch, at 2E on the wide stream
  const std::map<uint64_t, uint64_t>& epoch_at = s.start.stream == kStreamWide ? model_.epoch_at_wide_ : model_.epoch_at_;
  while (ep != epoch_at.end() && ep->first < n) ++ep;
  if (ep != epoch_at.end() && ep->first == n) {
    EpochEntry& e = model_.epochs_[ep->second].entry[ch_];
    e.valid = true;
    e.stream = s.start.stream;
    e.generation = s.generation;
    e.code_phase = st_.code;
    e.code_periods = st_.periods;
    e.sec_index = st_.sec;
    e.carr_phase = st_.carr;
  }

  // wipe-off
  uint8_t byte = model_.samples_[s.start.stream][n];
  int q_i = sext4(byte & 15);
  int q_q = sext4(byte >> 4);
  int f = static_cast<int>((st_.carr >> 29) & 7);
  int32_t wi = q_i * kCos[f] + q_q * kSin[f];
  int32_t wq = q_q * kCos[f] - q_i * kSin[f];

  // taps
  int64_t length = s.start.code_len;
  int64_t prompt = ((static_cast<int64_t>(st_.periods) * length) << 15) + static_cast<int64_t>(st_.code >> 17);
  int64_t spacing = s.cfg.spacing;
  for (int k = -2; k <= 2; ++k) {
    int64_t t = prompt + k * spacing;
    int bit = chip(s, t >> 15) ^ (s.cfg.boc_en && ((t >> 14) & 1));
    st_.acc[2 * (k + 2)] += bit ? -wi : wi;
    st_.acc[2 * (k + 2) + 1] += bit ? -wq : wq;
  }
  int64_t prompt_chip = prompt >> 15;
  while (st_.noise_chip < prompt_chip) {
    st_.noise = ((st_.noise << 1) | (((st_.noise >> 14) ^ (st_.noise >> 13)) & 1)) & 0x7FFF;
    st_.noise_chip++;
  }
  int noise_bit = (st_.noise >> 14) & 1;
  st_.acc[10] += noise_bit ? -wi : wi;
  st_.acc[11] += noise_bit ? -wq : wq;

  // next sample
  st_.carr += static_cast<uint64_t>(static_cast<int64_t>(st_.carr_rate));
  st_.code += st_.code_rate;
  st_.epoch = false;
  uint64_t wrap = static_cast<uint64_t>(length) << 32;
  if (st_.code >= wrap) {
    st_.code -= wrap;
    st_.periods++;
    st_.sec = (st_.sec + 1) % s.start.sec_len;
    st_.epoch = true;
  }
}

// A later start that already has samples to run
bool ChannelModel::taken_over(uint64_t last) const {
  for (size_t k = proc_ + 1; k < sessions.size(); ++k)
    if (!sessions[k].cancelled) return sessions[k].start.idx < stream_end(sessions[k], last);
  return false;
}

void ChannelModel::advance(uint64_t last) {
  while (proc_ < sessions.size()) {
    const Session& s = sessions[proc_];
    if (s.cancelled) {
      ++proc_;
      started_ = false;
      continue;
    }
    if (!started_) init(s);
    bool wide = s.start.stream == kStreamWide;
    uint64_t end = std::min(stream_end(s, last), s.stop);

    // A start before this session's stop runs only after the stop, so the design writes every
    // dump of this generation first. Run this session through its stop now, ahead of last, so
    // that the new generation's dumps through last are not held back behind it. A loop register
    // write that the harness holds for a cut inside this stretch reaches it too late.
    if (s.stop != kNever && end < s.stop && taken_over(last)) end = model_.prepare(s.start.stream, s.stop);
    if (next_ < end) {
      auto upd = s.updates.lower_bound(next_);
      std::map<uint64_t, uint64_t>::const_iterator ep =
          (wide ? model_.epoch_at_wide_ : model_.epoch_at_).lower_bound(next_);
      for (uint64_t n = next_; n < end; ++n) process(s, n, upd, ep);
      next_ = end;
    }
    if (s.stop != kNever && next_ >= s.stop) {
      if (model_.options_.stop_at_epoch_dumps && st_.epoch && !s.forced) {
        st_.count++;
        if (st_.count >= st_.int_len) close(s, s.stop, st_.int_len, st_.carr_rate, st_.code_rate);
      }
      ++proc_;
      started_ = false;
      continue;
    }
    break;
  }
}

void ChannelModel::retract(uint64_t after) {
  const Session* s = live();
  if (!s) return;
  auto& dumps = model_.dumps_;
  dumps.erase(std::remove_if(dumps.begin(), dumps.end(),
                             [&](const Dump& d) {
                               return d.channel == ch_ && d.generation == s->generation && d.epoch_sample > after;
                             }),
              dumps.end());
  uint32_t scale = s->start.stream == kStreamWide ? 2 : 1;
  for (auto& kv : model_.epochs_) {
    EpochEntry& e = kv.second.entry[ch_];
    if (scale * kv.second.sample > after && e.valid && e.generation == s->generation) e = EpochEntry();
  }
}

// MODEL

Model::Model(const BuildConfig& build, const ModelOptions& options)
    : build_(build), options_(options), code_ram_(kCodeRamWords, 0), loop_(new LoopEngine) {
  if (build_.num_streams < 1) build_.num_streams = 1;
  if (build_.num_streams > kMaxStreams) build_.num_streams = kMaxStreams;
  for (int ch = 0; ch < kChannels; ++ch) ch_[ch].reset(new ChannelModel(*this, ch));
}

Model::~Model() = default;

void Model::fe_start(bool real_if, uint32_t if_step, uint64_t first_index) {
  first_index_ = first_index & kIndexMask;
  for (int s = 0; s < kStreams; ++s) {
    fe_[s].set_itf(build_.has_itf);
    if (s == kStreamWide)
      fe_[s].start_wide(first_index_);
    else
      fe_[s].start(real_if, if_step, first_index_);
    raw_i_[s].clear();
    raw_q_[s].clear();
    samples_[s].clear();
  }
  inputs_ = 0;
  fe_done_ = 0;
  advanced_ = 0;
  fe_running_ = true;
  epochs_.clear();
  epoch_at_.clear();
  epoch_at_wide_.clear();
  epochs_to_ = 0;
  // A slot that still holds an epoch of the last run never holds back the new run's epochs
  epoch_opened_ = false;
  epoch_step_ = EpochStepper(epoch_cfg_);
  for (auto& c : ch_) c->reset_run();
}

void Model::fe_input(const int8_t* in_i, const int8_t* in_q) {
  const int8_t zero[2] = {0, 0};
  fe_input(in_i, in_q, zero, zero);
}

void Model::fe_input(const int8_t* in_i, const int8_t* in_q, const int8_t* wide_i, const int8_t* wide_q) {
  for (int s = 0; s < build_.num_streams; ++s) {
    raw_i_[s].push_back(in_i[s]);
    raw_q_[s].push_back(in_q[s]);
  }
  if (build_.has_wide)
    for (int e = 0; e < 2; ++e) {
      raw_i_[kStreamWide].push_back(wide_i[e]);
      raw_q_[kStreamWide].push_back(wide_q[e]);
    }
  ++inputs_;
}

void Model::fe_apply(const FeSettings* settings, uint64_t applied_index) {
  FeSettings wide = wide_settings_;
  wide.hist_log2 = settings[0].hist_log2;
  wide.itf_blank = settings[0].itf_blank;
  wide.itf_mu = settings[0].itf_mu;
  fe_apply(settings, applied_index, wide);
}

void Model::fe_apply(const FeSettings* settings, uint64_t applied_index, const FeSettings& wide) {
  if (applied_index < fe_done_) {
    std::ostringstream msg;
    msg << "front-end apply at " << applied_index << " after the model processed " << fe_done_ << " samples";
    errors_.push_back(msg.str());
  }
  for (int s = 0; s < build_.num_streams; ++s) fe_[s].schedule_apply(applied_index, settings[s]);
  wide_settings_ = wide;
  if (build_.has_wide) fe_[kStreamWide].schedule_apply(2 * applied_index, wide);
}

void Model::fe_run_to(uint64_t last) {
  while (fe_done_ <= last && fe_done_ < inputs_) {
    for (int s = 0; s < build_.num_streams; ++s)
      samples_[s].push_back(fe_[s].step(raw_i_[s][fe_done_], raw_q_[s][fe_done_]));
    if (build_.has_wide)
      for (uint64_t m = 2 * fe_done_; m < 2 * fe_done_ + 2; ++m)
        samples_[kStreamWide].push_back(fe_[kStreamWide].step(raw_i_[kStreamWide][m], raw_q_[kStreamWide][m]));
    ++fe_done_;
  }
}

uint8_t Model::ring_sample(int stream, uint64_t index) {
  if (stream < 0 || !stream_present(build_, uint32_t(stream))) return 0;
  if (stream == kStreamWide) {
    fe_run_to(index / 2);
    return index < samples_[stream].size() ? samples_[stream][index] : 0;
  }
  fe_run_to(index);
  if (index >= fe_done_) return 0;
  return samples_[stream][index];
}

RingWord Model::ring_word(int stream, uint64_t word) {
  RingWord r;
  for (int j = 0; j < 16; ++j) {
    uint64_t b = ring_sample(stream, 16 * word + j);
    if (j < 8)
      r.lo |= b << (8 * j);
    else
      r.hi |= b << (8 * (j - 8));
  }
  return r;
}

const std::vector<HistWindow>& Model::hist(int stream) {
  if (inputs_) fe_run_to(inputs_ - 1);
  return fe_[stream < 0 || stream >= kStreams ? 0 : stream].hist();
}

void Model::write_code_ram(uint32_t addr, uint32_t data) { code_ram_[addr % kCodeRamWords] = data; }

void Model::set_channel_config(int ch, const ChannelConfig& cfg) {
  cfg_[ch & 63] = cfg;
  if (!build_.has_loop) cfg_[ch & 63].owner = 0;
}

const ChannelConfig& Model::channel_config(int ch) const { return cfg_[ch & 63]; }

void Model::set_epochs(const EpochConfig& cfg, bool enable, uint64_t floor) {
  epoch_cfg_ = cfg;
  epoch_en_ = enable;
  epoch_step_ = EpochStepper(cfg);
  if (floor == kNever) floor = std::max(advanced_, epochs_to_);
  // Epochs already opened stay, and an epoch opens only in a later 16-sample block than every
  // one of them, because the scheduler takes one latch a channel in a block
  while (enable && (epoch_step_.sample() < floor || (epoch_opened_ && epoch_step_.sample() / 16 <= last_opened_ / 16)))
    epoch_step_.next();
}

void Model::open_epochs_through(uint64_t sample) { open_epochs(sample); }

bool Model::next_epoch_may_open(uint64_t writer_word) const {
  uint64_t word = (first_index_ + epoch_step_.sample()) / 16;
  uint64_t writer = first_index_ / 16 + writer_word;
  return epoch_en_ && word_within_ahead(word, writer);
}

bool Model::epoch(uint64_t k, Epoch& out) const {
  bool found = false;
  for (const auto& kv : epochs_)
    if (kv.second.k == k) {
      out = kv.second;
      found = true;
    }
  return found;
}

void Model::open_epochs(uint64_t last) {
  while (epoch_en_ && epoch_step_.sample() <= last) {
    uint64_t sample = epoch_step_.sample();
    Epoch& e = epochs_[sample];
    e.k = epoch_step_.k();
    e.sample = sample;
    epoch_at_[sample] = sample;
    epoch_at_wide_[2 * sample] = sample;
    epoch_opened_ = true;
    last_opened_ = sample;
    epoch_step_.next();
  }
  epochs_to_ = std::max(epochs_to_, last + 1);
}

uint64_t Model::prepare(uint32_t stream, uint64_t end) {
  bool wide = stream == kStreamWide;
  uint64_t main_end = wide ? (end + 1) / 2 : end;
  if (main_end == 0) return 0;
  fe_run_to(main_end - 1);
  main_end = std::min(main_end, fe_done_);
  if (main_end) open_epochs(main_end - 1);
  return wide ? std::min(end, 2 * main_end) : main_end;
}

void Model::advance_to(uint64_t last) {
  fe_run_to(last);
  if (fe_done_ <= last) {
    std::ostringstream msg;
    msg << "advance to " << last << " with inputs through " << (int64_t)fe_done_ - 1;
    errors_.push_back(msg.str());
    if (fe_done_ == 0) return;
    last = fe_done_ - 1;
  }
  open_epochs(last);
  for (auto& c : ch_) c->advance(last);
  advanced_ = std::max(advanced_, last + 1);
}

std::vector<Dump> Model::take_dumps() {
  // A channel restarted before its stop closes dumps out of sample order, and they keep the
  // order in which they were closed
  std::vector<std::pair<uint64_t, Dump>> keyed;
  std::array<uint64_t, kChannels> latest{};
  for (const Dump& d : dumps_) {
    uint64_t& key = latest[d.channel & 63];
    key = std::max(key, d.epoch_sample);
    keyed.push_back({key, d});
  }
  dumps_.clear();
  std::stable_sort(keyed.begin(), keyed.end(), [](const auto& a, const auto& b) {
    return a.first != b.first ? a.first < b.first : a.second.channel < b.second.channel;
  });
  std::vector<Dump> out;
  for (const auto& k : keyed) out.push_back(k.second);
  return out;
}

ChannelView Model::channel(int ch) const {
  const ChannelModel& m = *ch_[ch & 63];
  ChannelView v;
  const Session* s = m.live();
  v.generation = m.generation;
  if (s) {
    v.stream = s->start.stream;
    v.live_generation = s->generation;
    size_t index = static_cast<size_t>(s - m.sessions.data());
    if (s->forced || m.session_done(index))
      v.state = 0;
    else
      v.state = m.processing(s) && m.next_sample() > s->start.idx ? 2 : 1;
  }
  const ChannelState& st = m.state();
  v.next_sample = m.next_sample();
  v.carr_phase = st.carr;
  v.code_phase = st.code;
  v.code_periods = st.periods;
  v.sec_index = st.sec;
  v.carr_rate = st.carr_rate;
  v.code_rate = st.code_rate;
  v.acc = st.acc;
  return v;
}

void Model::note_progress(int ch, uint64_t sample) {
  ChannelModel& m = *ch_[ch & 63];
  m.t_floor = std::max<int64_t>(m.t_floor, static_cast<int64_t>(sample));
}

void Model::force_stop(int ch, uint64_t last) {
  ChannelModel& m = *ch_[ch & 63];
  Session* s = m.live();
  if (!s) return;
  s->stop = std::min(s->stop, last + 1);
  s->forced = true;
  m.retract(last);
}

void Model::stream_break() {
  for (auto& c : ch_) {
    Session* s = c->live();
    if (s && s->stop == kNever) {
      s->stop = c->processing(s) ? c->next_sample() : s->start.idx;
      s->forced = true;
    }
  }
  loop_->vec_break();
  fe_running_ = false;
}

}  // namespace chb
