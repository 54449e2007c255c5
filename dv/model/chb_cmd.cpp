#include <algorithm>
#include <sstream>

#include "chb_chan.h"

namespace chb {

namespace {

// Channel control state for one value of the scheduled-through index T. Once T
// has reached the stop, its run is chosen and the channel is judged as idle,
// whether or not the stop has been applied.
struct SlotView {
  bool idle = true;
  bool armed = false;
  uint64_t slot = kNever;   // sample of the command in the control slot
  uint32_t slot_op = 0;
  std::vector<uint64_t> queue;
};

SlotView view_at(const Session* s, int64_t t) {
  SlotView v;
  if (!s || s->forced) return v;
  uint64_t at = static_cast<uint64_t>(t);
  if (s->stop != kNever && index_diff(at, s->stop) >= 0) return v;
  v.idle = false;
  if (index_diff(at, s->start.idx) < 0) {
    v.armed = true;
    v.slot = s->start.idx;
    v.slot_op = kOpStart;
  } else if (s->stop != kNever) {
    v.slot = s->stop;
    v.slot_op = kOpStop;
  }
  for (const auto& kv : s->updates)
    if (index_later(kv.first, at)) v.queue.push_back(kv.first);
  return v;
}

struct Probe {
  int64_t t;
  uint64_t wr_word;    // of the channel's stream
  uint64_t epoch_done; // main sample
  bool wide;
};

uint32_t rules_after_stale(const Command& c, const Session* s, const Probe& p, bool epoch_done_valid) {
  SlotView v = view_at(s, p.t);

  // state
  switch (c.op) {
    case kOpStart:
      if (!v.idle) return kState;
      break;
    case kOpStop:
    case kOpUpdate:
      if (v.idle) return kState;
      break;
    case kOpCancel:
      return v.slot == kNever ? kState : kAccepted;
    default:
      return kState;
  }

  // slot_full, queue_full, order
  if ((c.op == kOpStart || c.op == kOpStop) && v.slot != kNever) return kSlotFull;
  if (c.op == kOpUpdate) {
    if (v.queue.size() >= 2) return kQueueFull;
    for (uint64_t u : v.queue)
      if (!index_later(c.idx, u)) return kOrder;
    if (v.slot_op == kOpStart && !index_later(c.idx, v.slot)) return kOrder;
    if (v.slot_op == kOpStop && !index_later(v.slot, c.idx)) return kOrder;
  }

  // late
  if ((c.op == kOpStop || c.op == kOpUpdate) && !index_later(c.idx, static_cast<uint64_t>(p.t))) return kLate;

  // start_old, start_epoch
  if (c.op == kOpStart) {
    // 8 words for the ring reader and 64 for the start's code prime; on the wide
    // stream the same time in wide words, and the epoch at its wide sample 2E
    int64_t oldest = p.wide ? 16 * (static_cast<int64_t>(p.wr_word) - static_cast<int64_t>(kWideRingWords) +
                                    kWideStartOldWords)
                            : 16 * (static_cast<int64_t>(p.wr_word) - static_cast<int64_t>(kRingWords) +
                                    kStartOldWords);
    if (index_diff(c.idx, static_cast<uint64_t>(oldest)) < 0) return kStartOld;
    // A start 2^45 or more ahead of the writer is taken as in the past, because a wide
    // compare doubles it
    uint64_t window_end = (16 * p.wr_word + kStartWindow) & kIndexMask;
    if (index_diff(c.idx, window_end) >= 0) return kStartOld;
    uint64_t done = p.wide ? (2 * p.epoch_done) & kIndexMask : p.epoch_done;
    if (epoch_done_valid && !index_later(c.idx, done)) return kStartEpoch;
  }
  return kAccepted;
}

// Scheduled-through values a run can leave: S - 1, or the last sample of a
// block at or after S
int64_t valid_ge(int64_t y, int64_t start) {
  if (y <= start - 1) return start - 1;
  return (y / 16) * 16 + 15;
}

bool valid_le(int64_t y, int64_t start, int64_t& out) {
  if (y < start - 1) return false;
  int64_t b = ((y + 1) / 16) * 16 - 1;
  out = b >= start ? b : start - 1;
  return true;
}

}  // namespace

// Outcomes for every scheduling the harness cannot see. Each rule below
// "stale" is a step function of T, so it is enough to try T on both sides of
// every sample the channel holds.
static void judge_all(const Model& model, const ChannelModel& m, const Command& c, const JudgeContext& ctx,
                      const ModelOptions& opt, uint32_t& allowed, std::vector<std::pair<int64_t, uint32_t>>* seen) {
  const Session* s = m.live();
  std::vector<int64_t> ts;
  bool wide = (c.op == kOpStart ? c.stream : (s ? s->start.stream : 0)) == kStreamWide;
  uint64_t wr_min = wide ? ctx.ring2_wr_word_min : ctx.ring_wr_word_min;
  uint64_t wr_max = wide ? ctx.ring2_wr_word_max : ctx.ring_wr_word_max;
  int64_t start = s ? static_cast<int64_t>(s->start.idx) : 0;
  int64_t lo = s ? std::max<int64_t>(m.t_floor, start - 1) : -1;
  int64_t hi = INT64_MAX / 4;
  if (ctx.sched_through_max != kNever) hi = std::min<int64_t>(hi, static_cast<int64_t>(ctx.sched_through_max));
  if (opt.runs_only_written_blocks) hi = std::min<int64_t>(hi, 16 * static_cast<int64_t>(wr_max) - 1);
  if (hi < lo) hi = lo;
  (void)model;

  auto add = [&](int64_t t) {
    if (t >= lo && t <= hi) ts.push_back(t);
  };
  auto around = [&](int64_t y) {
    int64_t t;
    if (valid_le(y - 1, start, t)) add(t);
    add(valid_ge(y, start));
  };
  add(valid_ge(lo, start));
  int64_t top;
  if (valid_le(hi, start, top)) add(top);
  if (s) {
    around(start);
    if (s->stop != kNever) around(static_cast<int64_t>(s->stop));
    for (const auto& kv : s->updates) around(static_cast<int64_t>(kv.first));
  }
  around(static_cast<int64_t>(c.idx));
  around(static_cast<int64_t>(c.idx) + 1);
  if (ts.empty()) ts.push_back(lo);

  uint64_t wr[2] = {wr_min, wr_max};
  uint64_t ed[2] = {ctx.epoch_done_min, ctx.epoch_done_max};
  for (int64_t t : ts)
    for (uint64_t w : wr)
      for (uint64_t e : ed) {
        uint32_t code = rules_after_stale(c, s, Probe{t, w, e, wide}, ctx.epoch_done_valid);
        allowed |= 1u << code;
        if (seen) seen->push_back({t, code});
      }
}

static uint32_t range_check(const Model& model, const ChannelModel& m, const ChannelConfig& cfg, const Command& c,
                            const JudgeContext& ctx, bool& ambiguous) {
  ambiguous = false;
  const Session* s = m.live();
  bool loop_owned = model.build().has_loop && cfg.owner == 1;
  if (c.op == kOpStart) {
    if (c.code_rate > (1u << 30)) return kRange;
    if (c.code_len < 64 || c.code_len > 16383) return kRange;
    if (c.code_phase >= (static_cast<uint64_t>(c.code_len) << 32)) return kRange;
    if (c.int_len < 1 || c.int_len > 20) return kRange;
    if (c.sec_index >= c.sec_len) return kRange;
    if (loop_owned && static_cast<uint64_t>(c.int_len) * (static_cast<uint64_t>(c.code_len) << 32) <=
                          static_cast<uint64_t>(ctx.loop_delay & 0xFFFF) * c.code_rate)
      return kRange;
  } else if (c.op == kOpUpdate) {
    if (c.code_rate > (1u << 30)) return kRange;
    bool bad_len = c.int_len < 1 || c.int_len > 20;
    if (c.set_int && bad_len) return kRange;
    if (!c.set_int && bad_len) {
      if (model.const_options().check_int_len_without_set_int) return kRange;
      ambiguous = true;
    }
    if (loop_owned && s) {
      uint32_t int_len = s->start.int_len;
      for (const auto& kv : s->updates)
        if (kv.second.set_int) int_len = kv.second.int_len;
      if (c.set_int) int_len = c.int_len;
      if (static_cast<uint64_t>(int_len) * (static_cast<uint64_t>(s->start.code_len) << 32) <=
          static_cast<uint64_t>(ctx.loop_delay & 0xFFFF) * c.code_rate)
        return kRange;
    }
  }
  return kAccepted;
}

Verdict Model::judge(const Command& c, const JudgeContext& ctx) const {
  Verdict v;
  const ChannelModel& m = *ch_[c.channel & 63];
  const Session* s = m.live();
  const ChannelConfig& cfg = cfg_[c.channel & 63];

  // stream
  uint32_t stream = c.op == kOpStart ? c.stream : (s ? s->start.stream : 0);
  if (!ctx.fe_running || !ctx.time_valid || !stream_present(build_, stream)) {
    v.allowed = 1u << kStream;
    return v;
  }

  // range
  bool ambiguous = false;
  if (range_check(*this, m, cfg, c, ctx, ambiguous) == kRange) {
    v.allowed = 1u << kRange;
    return v;
  }
  if (ambiguous) v.allowed |= 1u << kRange;

  // owner, stale
  if (c.op == kOpUpdate) {
    uint32_t writer = c.source == kSrcLoop ? 1 : (c.source == kSrcHost ? 0 : 2);
    if (writer != cfg.owner) {
      v.allowed |= 1u << kOwner;
      return v;
    }
    if (c.source == kSrcLoop && (c.generation & 15) != m.generation) {
      v.allowed |= 1u << kStale;
      return v;
    }
  }
  if (c.op == kOpCancel && c.source == kSrcLoop) {
    v.allowed |= 1u << kState;
    return v;
  }

  judge_all(*this, m, c, ctx, options_, v.allowed, nullptr);

  if (c.op == kOpStop && s)
    for (const auto& kv : s->updates)
      if (index_diff(kv.first, c.idx) >= 0) v.discarded++;
  return v;
}

bool Model::commit(const Command& c, const JudgeContext& ctx, uint32_t outcome, uint32_t discarded,
                   std::string* why) {
  Verdict v = judge(c, ctx);
  bool ok = v.allows(outcome);
  std::ostringstream msg;
  if (!ok) {
    msg << "channel " << c.channel << " op " << c.op << " at " << c.idx << ": outcome " << outcome_name(outcome)
        << ", model allows";
    for (uint32_t k = 0; k < 12; ++k)
      if (v.allows(k)) msg << " " << outcome_name(k);
  }
  if (ok && outcome == kAccepted && c.op == kOpStop && std::min(discarded, 3u) != std::min(v.discarded, 3u)) {
    ok = false;
    msg << "channel " << c.channel << " stop at " << c.idx << ": discarded " << discarded << ", model "
        << v.discarded;
  }
  if (!ok && why) *why = msg.str();

  // What the outcome tells about T
  ChannelModel& m = *ch_[c.channel & 63];
  if (outcome != kAccepted || c.op != kOpStart) {
    uint32_t dummy = 0;
    std::vector<std::pair<int64_t, uint32_t>> seen;
    if (outcome != kStream && outcome != kRange && outcome != kOwner && outcome != kStale) {
      judge_all(*this, m, c, ctx, options_, dummy, &seen);
      int64_t floor = INT64_MAX;
      for (const auto& p : seen)
        if (p.second == outcome) floor = std::min(floor, p.first);
      if (floor != INT64_MAX) m.t_floor = std::max(m.t_floor, floor);
    }
  }

  if (outcome == kAccepted) accept(c);
  return ok;
}

void Model::accept(const Command& c) {
  ChannelModel& m = *ch_[c.channel & 63];
  Session* s = m.live();
  std::ostringstream msg;
  switch (c.op) {
    case kOpStart: {
      Session n;
      n.start = c;
      n.cfg = cfg_[c.channel & 63];
      uint32_t length = std::max(1u, c.code_len);
      n.primary = n.cfg.mode == 0 ? gold_code(n.cfg, length) : memory_code(code_ram_, n.cfg.mem_base, length);
      n.secondary.assign(std::max(1u, c.sec_len), 0);
      if (n.cfg.sec_en) n.secondary = memory_code(code_ram_, n.cfg.sec_base, std::max(1u, c.sec_len));
      n.start.sec_len = std::max(1u, c.sec_len);
      n.start.code_len = length;
      m.generation = (m.generation + 1) & 15;
      n.generation = m.generation;
      m.sessions.push_back(n);
      m.t_floor = static_cast<int64_t>(c.idx) - 1;
      break;
    }
    case kOpStop:
      if (!s) break;
      if (m.processing(s) && m.next_sample() > c.idx) {
        msg << "channel " << c.channel << " stop at " << c.idx << " behind the model at " << m.next_sample();
        errors_.push_back(msg.str());
      }
      s->stop = c.idx;
      for (auto it = s->updates.begin(); it != s->updates.end();)
        it = index_diff(it->first, c.idx) >= 0 ? s->updates.erase(it) : std::next(it);
      break;
    case kOpUpdate:
      if (!s) break;
      if (m.processing(s) && m.next_sample() > c.idx) {
        msg << "channel " << c.channel << " update at " << c.idx << " behind the model at " << m.next_sample();
        errors_.push_back(msg.str());
      }
      s->updates[c.idx] = c;
      break;
    case kOpCancel: {
      if (!s) break;
      if (s->stop == kNever) {
        if (m.processing(s)) {
          m.retract(0);
          errors_.push_back("cancelled start already processed by the model");
        }
        s->cancelled = true;
      } else {
        s->stop = kNever;
      }
      break;
    }
    default:
      break;
  }
}

}  // namespace chb
