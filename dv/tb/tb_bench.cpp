#include "tb_bench.h"

#include <algorithm>
#include <new>

namespace tb {

using chb::Command;

// PHASE ARITHMETIC

void PhaseTrack::start(const Command& cmd)
{
  started_ = true;
  start_ = cmd.idx;
  stop_ = ~0ull;
  carr0_ = uint64_t(cmd.carr_phase);
  code0_ = cmd.code_phase;
  code_len_ = cmd.code_len;
  sec0_ = cmd.sec_index;
  sec_len_ = cmd.sec_len ? cmd.sec_len : 1;
  segments_.assign(1, Segment{cmd.idx, cmd.carr_rate, cmd.code_rate});
}

void PhaseTrack::update(const Command& cmd)
{
  auto at = std::upper_bound(segments_.begin(), segments_.end(), cmd.idx,
                             [](uint64_t n, const Segment& seg) { return n < seg.from; });
  segments_.insert(at, Segment{cmd.idx, cmd.carr_rate, cmd.code_rate});
}

unsigned __int128 PhaseTrack::code_unwrapped(uint64_t n) const
{
  unsigned __int128 phase = code0_;
  for (size_t k = 0; k < segments_.size(); k++) {
    uint64_t from = segments_[k].from;
    uint64_t to = k + 1 < segments_.size() ? segments_[k + 1].from : ~0ull;
    if (n <= from) break;
    uint64_t span = std::min(n, to) - from;
    phase += (unsigned __int128)segments_[k].code_rate * span;
  }
  return phase;
}

uint64_t PhaseTrack::carrier(uint64_t n) const
{
  uint64_t phase = carr0_;
  for (size_t k = 0; k < segments_.size(); k++) {
    uint64_t from = segments_[k].from;
    uint64_t to = k + 1 < segments_.size() ? segments_[k + 1].from : ~0ull;
    if (n <= from) break;
    uint64_t span = std::min(n, to) - from;
    phase += uint64_t(int64_t(segments_[k].carr_rate)) * span;
  }
  return phase;
}

int32_t PhaseTrack::carr_rate_at(uint64_t n) const
{
  int32_t rate = segments_.empty() ? 0 : segments_.front().carr_rate;
  for (const Segment& seg : segments_)
    if (seg.from <= n) rate = seg.carr_rate;
  return rate;
}

uint32_t PhaseTrack::code_rate_at(uint64_t n) const
{
  uint32_t rate = segments_.empty() ? 0 : segments_.front().code_rate;
  for (const Segment& seg : segments_)
    if (seg.from <= n) rate = seg.code_rate;
  return rate;
}

uint64_t PhaseTrack::code_phase(uint64_t n) const
{
  unsigned __int128 period = (unsigned __int128)code_len_ << 32;
  return uint64_t(code_unwrapped(n) % period);
}

uint32_t PhaseTrack::periods(uint64_t n) const
{
  unsigned __int128 period = (unsigned __int128)code_len_ << 32;
  return uint32_t(code_unwrapped(n) / period);
}

// MODEL FEED

// Hands the model exactly what the design sampled at each edge.
class Bench::Feed : public Agent {
 public:
  explicit Feed(Bench& bench) : bench_(bench) {}
  void pre_smp() override
  {
    auto& top = bench_.env.top();
    bool run = top.o_smp_run && top.i_smp_rst_n;
    if (run && !running_) bench_.model.fe_start(bench_.real_if_, bench_.if_step_, bench_.env.first_index());
    running_ = run;
    if (!run) return;
    int8_t in_i[chb::kMaxStreams] = {}, in_q[chb::kMaxStreams] = {};
    for (int s = 0; s < NUM_STREAMS; s++) {
      in_i[s] = int8_t(uint64_t(top.i_smp_i) >> (8 * s));
      in_q[s] = int8_t(uint64_t(top.i_smp_q) >> (8 * s));
    }
    int8_t wide_i[2] = {}, wide_q[2] = {};
#if TB_WIDE_PORTS
    for (int e = 0; e < 2; e++) {
      wide_i[e] = int8_t(uint32_t(top.i_wide_i) >> (8 * e));
      wide_q[e] = int8_t(uint32_t(top.i_wide_q) >> (8 * e));
    }
#endif
    bench_.model.fe_input(in_i, in_q, wide_i, wide_q);
  }

 private:
  Bench& bench_;
  bool running_ = false;
};

namespace {
chb::BuildConfig build_config()
{
  chb::BuildConfig build;
  build.num_streams = NUM_STREAMS;
  build.has_itf = NUM_STREAMS == 2;
  build.has_loop = NUM_STREAMS == 2;
  build.has_wide = HAS_WIDE;
  return build;
}
}  // namespace

Bench::Bench(Env& env_, const chb::gen::GenConfig& gen_cfg)
    : env(env_),
      model(build_config()),
      gen(gen_cfg),
      wide(chb::gen::SigGen::wide_config(gen_cfg)),
      feed_(new Feed(*this))
{
  env.sim().add(feed_.get());
  auto buffer = std::make_shared<std::vector<chb::gen::Edge>>();
  auto pos = std::make_shared<size_t>(0);
  auto wide_buffer = std::make_shared<std::vector<chb::gen::Edge>>();
  env.samples().set_source([this, buffer, pos, wide_buffer](uint64_t) {
    if (*pos >= buffer->size()) {
      *buffer = gen.generate(4096);
      // The wide sky keeps step with the main one, generated or not
      if (wide_on_) {
        *wide_buffer = wide.generate(2 * buffer->size());
      } else {
        wide.seek(wide.position() + 2 * buffer->size());
        wide_buffer->clear();
      }
      wide_dirty_ = false;
      *pos = 0;
    }
    size_t at = (*pos)++;
    if (wide_dirty_) {
      // A wide source added within the block: the rest of the block is generated again
      uint64_t block = wide.position() - 2 * buffer->size();
      wide_buffer->clear();
      if (wide_on_) {
        wide.seek(block + 2 * at);
        std::vector<chb::gen::Edge> rest = wide.generate(2 * (buffer->size() - at));
        wide_buffer->assign(2 * at, chb::gen::Edge());
        wide_buffer->insert(wide_buffer->end(), rest.begin(), rest.end());
      }
      wide_dirty_ = false;
    }
    const chb::gen::Edge& edge = (*buffer)[at];
    PinSample sample;
    // The second stream is the same sky seen by a second antenna: a copy
    // with its components swapped keeps the streams distinct.
    for (int s = 0; s < NUM_STREAMS; s++) {
      sample.i[s] = s ? edge.q : edge.i;
      sample.q[s] = s ? edge.i : edge.q;
    }
    if (!wide_buffer->empty())
      for (int e = 0; e < 2; e++) {
        sample.wide_i[e] = (*wide_buffer)[2 * at + e].i;
        sample.wide_q[e] = (*wide_buffer)[2 * at + e].q;
      }
    return sample;
  });
  env.trk().on_record = [this](const Record& record) { on_trk(record); };
  env.meas().on_record = [this](const Record& record) { on_meas(record); };
}

Bench::~Bench() = default;

// BRING-UP

void Bench::bring_up(unsigned trk_log2, unsigned meas_log2)
{
  env.reset_all();
  cmd_shadow_.clear();
  uint32_t build = env.rd(CHB_BUILD);
  env.check(env.rd(CHB_ID) == CHB_ID_VALUE, "ID register");
  env.check(env.rd(CHB_VERSION) == CHB_VERSION_VALUE, "VERSION register");
  env.check(CHB_FIELD_GET(build, CHB_BUILD_NUM_STREAMS_SHIFT, CHB_BUILD_NUM_STREAMS_MASK) == unsigned(NUM_STREAMS) &&
                CHB_FIELD_GET(build, CHB_BUILD_NUM_CHAN_SHIFT, CHB_BUILD_NUM_CHAN_MASK) == 64 &&
                bool(build & CHB_BUILD_HAS_ITF) == (NUM_STREAMS == 2) &&
                bool(build & CHB_BUILD_HAS_LOOP) == (NUM_STREAMS == 2) &&
                bool(build & CHB_BUILD_HAS_VEC) == (NUM_STREAMS == 2) &&
                bool(build & wide_reg::kBuildHasWide) == HAS_WIDE,
            strf("BUILD 0x%08x does not match the build", build));
  env.setup_rings(trk_log2, meas_log2);
  if (real_if_) env.wr(CHB_FE_IF_STEP, if_step_);
  env.fe_start(real_if_ ? CHB_FE_CTRL_MODE_REAL_IF : 0);
}

void Bench::config_channel(int ch, const chb::ChannelConfig& cfg)
{
  env.wr(chb_ch_reg(ch, CHB_CH_CFG), cfg.mode | (cfg.sec_en ? CHB_CH_CFG_SEC_EN : 0) |
                                         (cfg.boc_en ? CHB_CH_CFG_BOC_EN : 0) |
                                         (cfg.owner ? CHB_CH_CFG_OWNER_LOOP : 0) |
                                         ((cfg.vec & CHB_CH_CFG_VEC_MASK) << CHB_CH_CFG_VEC_SHIFT) |
                                         ((cfg.short_cycle & CHB_CH_CFG_SHORT_MASK) << CHB_CH_CFG_SHORT_SHIFT));
  env.wr(chb_ch_reg(ch, CHB_CH_G1), cfg.g1_fb | (cfg.g1_init << CHB_CH_LFSR_INIT_SHIFT));
  env.wr(chb_ch_reg(ch, CHB_CH_G2), cfg.g2_fb | (cfg.g2_init << CHB_CH_LFSR_INIT_SHIFT));
  env.wr(chb_ch_reg(ch, CHB_CH_GOUT), cfg.g1_out | (cfg.g2_out << CHB_CH_GOUT_G2_SHIFT));
  env.wr(chb_ch_reg(ch, CHB_CH_MEM), cfg.mem_base);
  env.wr(chb_ch_reg(ch, CHB_CH_SEC), cfg.sec_base);
  env.wr(chb_ch_reg(ch, CHB_CH_SPACING), cfg.spacing);
  model.set_channel_config(ch, cfg);
}

void Bench::config_ca(int ch, int prn)
{
  chb::ChannelConfig cfg;
  cfg.set_gps_ca(prn);
  config_channel(ch, cfg);
}

void Bench::write_code_ram(uint32_t addr, uint32_t data)
{
  env.wr(chb_cram_word(addr), data);
  model.write_code_ram(addr, data);
}

// COMMANDS

void Bench::write_cmd_reg(uint32_t addr, uint32_t value)
{
  auto it = cmd_shadow_.find(addr);
  if (it != cmd_shadow_.end() && it->second == value) return;
  env.wr(addr, value);
  cmd_shadow_[addr] = value;
}

chb::JudgeContext Bench::context_before(bool wide)
{
  chb::JudgeContext ctx;
  uint32_t status = env.rd(CHB_STATUS);
  ctx.fe_running = (status & CHB_STATUS_FE_RUNNING) != 0;
  ctx.time_valid = (status & CHB_STATUS_TIME_VALID) != 0;
  ctx.ring_wr_word_min = env.ring_wr_word();
  if (wide) ctx.ring2_wr_word_min = env.ring2_wr_word();
  ctx.epoch_done_valid = !(env.rd(CHB_TIME_STATUS) & CHB_TIME_STATUS_NO_EPOCH);
  uint64_t done = env.rd48(CHB_TIME_EPOCH_DONE_LO, CHB_TIME_EPOCH_DONE_HI);
  ctx.epoch_done_min = ctx.epoch_done_valid ? env.sample_of(done) : 0;
  ctx.loop_delay = loop_delay_;
  return ctx;
}

uint32_t Bench::command(const Command& cmd, uint32_t* discarded)
{
  // The wide writer is read for wide commands alone, so others keep their timing
  uint32_t stream = cmd.op == chb::kOpStart ? cmd.stream : model.channel(cmd.channel).stream;
  bool wide = HAS_WIDE && stream == uint32_t(chb::kStreamWide);
  chb::JudgeContext ctx = context_before(wide);

  uint64_t index = env.index_in(stream, cmd.idx);
  write_cmd_reg(CHB_CMD_IDX_LO, uint32_t(index));
  write_cmd_reg(CHB_CMD_IDX_HI, uint32_t(index >> 32) & 0xFFFF);
  if (cmd.op == chb::kOpStart) {
    write_cmd_reg(CHB_CMD_CARR_PHASE, cmd.carr_phase);
    write_cmd_reg(CHB_CMD_CODE_PHASE_FRAC, uint32_t(cmd.code_phase));
    write_cmd_reg(CHB_CMD_CODE_PHASE_INT, (uint32_t(cmd.code_phase >> 32) & CHB_CMD_CODE_PHASE_INT_MASK) |
                                              ((cmd.sec_index & CHB_CMD_SEC_IDX_MASK) << CHB_CMD_SEC_IDX_SHIFT));
    write_cmd_reg(CHB_CMD_CODE, chb_cmd_code(cmd.code_len, cmd.stream & 1, cmd.sec_len) |
                                    (((cmd.stream >> 1) & 1) << wide_reg::kCmdStreamHiShift));
  }
  if (cmd.op == chb::kOpStart || cmd.op == chb::kOpUpdate) {
    write_cmd_reg(CHB_CMD_CARR_RATE, uint32_t(cmd.carr_rate));
    write_cmd_reg(CHB_CMD_CODE_RATE, cmd.code_rate);
    write_cmd_reg(CHB_CMD_INT, (cmd.int_len & CHB_CMD_INT_LEN_MASK) | (cmd.set_int ? CHB_CMD_INT_SET : 0) |
                                   (cmd.restart ? CHB_CMD_INT_RESTART : 0));
  }
  CmdResult result = env.issue(cmd.channel, cmd.op);

  ctx.ring_wr_word_max = env.ring_wr_word();
  if (wide) ctx.ring2_wr_word_max = env.ring2_wr_word();
  bool done_valid = !(env.rd(CHB_TIME_STATUS) & CHB_TIME_STATUS_NO_EPOCH);
  uint64_t done = env.rd48(CHB_TIME_EPOCH_DONE_LO, CHB_TIME_EPOCH_DONE_HI);
  ctx.epoch_done_max = done_valid ? env.sample_of(done) : 0;
  if (done_valid && !ctx.epoch_done_valid) {
    ctx.epoch_done_valid = true;
    ctx.epoch_done_min = 0;
  }

  uint64_t advanced = stream == uint32_t(chb::kStreamWide) ? 2 * model.advanced() : model.advanced();
  if (advanced > cmd.idx && cmd.op != chb::kOpCancel && result.code == chb::kAccepted)
    env.check(false, strf("harness: channel %d command at %llu accepted after the model ran to %llu (missing hold)",
                          cmd.channel, (unsigned long long)cmd.idx, (unsigned long long)model.advanced()));
  std::string why;
  bool ok = model.commit(cmd, ctx, result.code, result.discarded, &why);
  env.check(ok, strf("channel %d op %u at %llu: design outcome %u (%s) discarded %u; model: %s", cmd.channel,
                     cmd.op, (unsigned long long)cmd.idx, result.code, chb::outcome_name(result.code),
                     result.discarded, why.c_str()));
  if (result.code == chb::kAccepted) note_accepted(cmd);
  if (discarded) *discarded = result.discarded;
  return result.code;
}

void Bench::note_accepted(const Command& cmd)
{
  {
    int ch = cmd.channel;
    if (cmd.op == chb::kOpStart) {
      past_tracks_[ch].push_back({track_gen_[ch], track_[ch]});
      track_[ch].start(cmd);
      track_gen_[ch] = model.channel(ch).generation;
      stream_[ch] = cmd.stream;
      active_[ch] = true;
      have_k_[ch] = false;
      int_changed_[ch] = false;
    } else if (cmd.op == chb::kOpUpdate) {
      track_[ch].update(cmd);
      // Which integration a new length applies to is left to the model
      if (cmd.set_int) int_changed_[ch] = true;
    } else if (cmd.op == chb::kOpStop) {
      track_[ch].stop(cmd.idx);
    } else if (cmd.op == chb::kOpCancel) {
      // A start pending on a stopping channel has no stop of its own, so the stopping run's
      // track comes back when it is cancelled
      chb::ChannelView view = model.channel(ch);
      if (track_[ch].stop_sample() != ~0ull) {
        track_[ch].stop(~0ull);  // a cancelled stop
      } else {
        auto& past = past_tracks_[ch];
        for (auto it = past.rbegin(); it != past.rend() && view.live_generation != track_gen_[ch]; ++it)
          if (it->first == view.live_generation) {
            track_[ch] = it->second;
            track_gen_[ch] = it->first;
          }
        if (view.state == 0) active_[ch] = false;
      }
    }
  }
}

Command Bench::start_for(int ch, size_t sat, uint64_t sample, uint32_t int_len, uint32_t stream) const
{
  if (stream == uint32_t(chb::kStreamWide)) {
    uint32_t length = sat < wide_len_.size() ? wide_len_[sat] : chb::gen::kL5Chips;
    Command cmd;
    cmd.op = chb::kOpStart;
    cmd.channel = ch;
    cmd.idx = sample;
    cmd.carr_phase = wide.carr_phase_word(sat, double(sample));
    cmd.carr_rate = wide.carr_rate_word(sat, double(sample));
    cmd.code_phase = wide.code_phase_word(sat, double(sample), length);
    cmd.code_rate = wide.code_rate_word(sat, double(sample));
    cmd.code_len = length;
    cmd.stream = stream;
    cmd.sec_len = 1;
    cmd.int_len = int_len;
    return cmd;
  }
  Command cmd;
  cmd.op = chb::kOpStart;
  cmd.channel = ch;
  cmd.idx = sample;
  cmd.carr_phase = gen.carr_phase_word(sat, double(sample));
  cmd.carr_rate = gen.carr_rate_word(sat, double(sample));
  cmd.code_phase = gen.code_phase_word(sat, double(sample), 1023);
  cmd.code_rate = gen.code_rate_word(sat, double(sample));
  cmd.code_len = 1023;
  cmd.stream = stream;
  cmd.sec_len = 1;
  cmd.int_len = int_len;
  return cmd;
}

Command Bench::update_for(int ch, size_t sat, uint64_t sample) const
{
  Command cmd;
  cmd.op = chb::kOpUpdate;
  cmd.channel = ch;
  cmd.idx = sample;
  const chb::gen::SigGen& sky = stream_[ch & 63] == uint32_t(chb::kStreamWide) ? wide : gen;
  cmd.carr_rate = sky.carr_rate_word(sat, double(sample));
  cmd.code_rate = sky.code_rate_word(sat, double(sample));
  return cmd;
}

Command Bench::stop_at(int ch, uint64_t sample)
{
  Command cmd;
  cmd.op = chb::kOpStop;
  cmd.channel = ch;
  cmd.idx = sample;
  return cmd;
}

// WIDE STREAM

size_t Bench::add_wide(const chb::gen::Satellite& sat)
{
  wide.add(sat);
  wide_len_.push_back(sat.prn > 0 ? 1023u : uint32_t(std::max<size_t>(1, sat.chips.size())));
  drive_wide(true);
  return wide_len_.size() - 1;
}

size_t Bench::add_l5(int prn, const chb::gen::Satellite& motion)
{
  std::array<chb::gen::Satellite, 2> parts = chb::gen::SigGen::l5_signal(prn, motion);
  size_t first = add_wide(parts[0]);
  add_wide(parts[1]);
  return first;
}

void Bench::add_wide(const chb::gen::Tone& tone)
{
  wide.add(tone);
  drive_wide(true);
}

void Bench::add_wide(const chb::gen::Pulse& pulse)
{
  wide.add(pulse);
  drive_wide(true);
}

void Bench::drive_wide(bool on)
{
  // A build without HAS_WIDE ignores the pins, and the model takes nothing from them
  env.check(!on || TB_WIDE_PORTS, "harness: a wide source on a top without the wide pins");
  if (on != wide_on_) wide_dirty_ = true;
  wide_on_ = on;
}

void Bench::config_l5(int ch, int prn, bool pilot)
{
  chb::ChannelConfig cfg;
  cfg.set_gps_l5(prn, pilot);
  config_channel(ch, cfg);
}

uint64_t Bench::hold_point(const Command& cmd) const
{
  uint32_t stream = cmd.op == chb::kOpStart ? cmd.stream : model.channel(cmd.channel).stream;
  return stream == uint32_t(chb::kStreamWide) ? cmd.idx / 2 : cmd.idx;
}

uint64_t Bench::advanced_in(int ch) const
{
  return stream_[ch & 63] == uint32_t(chb::kStreamWide) ? 2 * model.advanced() : model.advanced();
}

uint64_t Bench::record_sample(const Record& record)
{
  uint64_t index = record.data[1] & chb::kIndexMask;
  uint32_t stream = 0;
  if (record.type == CHB_REC_DUMP)
    stream = uint32_t(record.data[0] >> 60) & 3;
  else if (record.type == CHB_REC_LOOP)
    stream = stream_[(record.data[0] >> 48) & 0x3F];
  return env.sample_in(stream, index);
}

void Bench::release(uint64_t sample)
{
  auto it = holds_.find(sample);
  if (it != holds_.end()) holds_.erase(it);
}

uint64_t Bench::safe_start(uint64_t lead)
{
  return now() + lead;
}

// RUNNING

void Bench::run_to(uint64_t sample)
{
  uint64_t next = env.sim().core_cycle() + 4000;
  while (!env.samples().running() || now() < sample) {
    env.sim().step();
    if (env.sim().core_cycle() >= next) {
      sync();
      next = env.sim().core_cycle() + 4000;
    }
  }
  sync();
}

void Bench::run_cycles(uint64_t cycles)
{
  uint64_t end = env.sim().core_cycle() + cycles;
  uint64_t next = env.sim().core_cycle() + 4000;
  while (env.sim().core_cycle() < end) {
    env.sim().step();
    if (env.sim().core_cycle() >= next) {
      sync();
      next = env.sim().core_cycle() + 4000;
    }
  }
  sync();
}

void Bench::sync()
{
  if (!paused_) {
    env.trk().poll();
    env.meas().poll();
  }
  env.collect_ring_errors();
  if (!expect.allow_gaps)
    env.check(env.trk().gaps() == 0 && env.meas().gaps() == 0, "sequence gap in a memory ring (record dropped)");
  match();
  env.sim().kick();
}

void Bench::match()
{
  // The model trails the pins by the ring depth, so a start in the past that
  // the ring still holds can be taken in.
  uint64_t horizon = model.inputs() > lag_ ? model.inputs() - lag_ : 0;
  if (!holds_.empty()) horizon = std::min(horizon, *holds_.begin());
  while (!loop_writes_.empty() && loop_writes_.front().cut <= horizon) {
    if (loop_writes_.front().cut > model.advanced()) model.advance_to(loop_writes_.front().cut - 1);
    model.loop().write(loop_writes_.front().addr, loop_writes_.front().value);
    loop_writes_.pop_front();
  }
  if (horizon > model.advanced()) model.advance_to(horizon - 1);
  for (auto& dump : model.take_dumps()) model_q_[dump.channel].push_back(dump);
  auto& loops = model.loop().records;
  for (const chb::LoopRecord& loop : loops) model_loop_q_[loop.channel].push_back(loop);
  loops.clear();

  for (int ch = 0; ch < chb::kChannels; ch++) {
    auto& design = design_q_[ch];
    auto& expected = model_q_[ch];
    while (!design.empty() && !expected.empty()) {
      // Dropped or lost records leave holes in the channel's dump sequence
      uint32_t seq = uint32_t(design.front().data[1] >> 48);
      uint64_t sample = record_sample(design.front());
      if ((expect.allow_gaps || expect.allow_markers) && (expected.front().seq & 0xFFFF) != seq &&
          expected.front().epoch_sample < sample) {
        expected.pop_front();
        skipped_++;
        continue;
      }
      compare_dump(ch, design.front(), expected.front());
      design.pop_front();
      expected.pop_front();
    }
    while (!design.empty()) {
      uint64_t sample = record_sample(design.front());
      if (sample >= advanced_in(ch)) break;
      env.check(false, strf("channel %d: dump closed at %llu that the model does not produce", ch,
                            (unsigned long long)sample));
      design.pop_front();
    }

    auto& design_loops = design_loop_q_[ch];
    auto& model_loops = model_loop_q_[ch];
    while (!design_loops.empty() && !model_loops.empty()) {
      compare_loop(ch, design_loops.front(), model_loops.front());
      design_loops.pop_front();
      model_loops.pop_front();
    }
    while (!design_loops.empty()) {
      uint64_t sample = record_sample(design_loops.front());
      if (sample >= advanced_in(ch)) break;
      env.check(false, strf("channel %d: loop record for the dump at %llu that the model does not produce", ch,
                            (unsigned long long)sample));
      design_loops.pop_front();
    }
  }

  while (!epoch_q_.empty()) {
    uint64_t sample = record_sample(epoch_q_.front());
    if (sample >= model.advanced()) break;
    compare_epoch(epoch_q_.front());
    epoch_q_.pop_front();
  }
}

// RECORDS

void Bench::on_trk(const Record& record)
{
  unsigned prev_type = last_trk_type_;
  int prev_channel = last_trk_channel_;
  uint64_t prev_sample = last_trk_sample_;
  last_trk_type_ = record.type;
  last_trk_channel_ = record.data.empty() ? -1 : int((record.data[0] >> 48) & 0x3F);
  last_trk_sample_ = record.data.size() > 1 ? record_sample(record) : 0;

  if (record.type == CHB_REC_DUMP) {
    int ch = int((record.data[0] >> 48) & 0x3F);
    design_q_[ch].push_back(record);
    design_log_[ch].push_back(record);
    dumps_seen_[ch]++;
    check_invariants(ch, record);
  } else if (record.type == CHB_REC_LOST) {
    env.check(expect.allow_markers, strf("tracking ring: lost-record marker at 0x%x", record.offset));
    markers_.push_back(record);
  } else if (record.type == CHB_REC_LOOP && NUM_STREAMS == 2) {
    chb::LoopRecord loop;
    loop.stream = stream_[(record.data[0] >> 48) & 0x3F];
    chb::decode_loop_record(record.data, loop, env.first_index());
    // A loop record directly follows the dump it was computed from
    bool follows = prev_type == CHB_REC_DUMP && prev_channel == loop.channel && prev_sample == loop.dump_sample;
    env.check(follows || expect.allow_gaps,
              strf("channel %d: loop record for the dump at %llu does not follow that dump", loop.channel,
                   (unsigned long long)loop.dump_sample));
    design_loop_q_[loop.channel].push_back(record);
    loop_log_[loop.channel].push_back(loop);

    // The scheduler holds a loop-owned channel before X + LOOP_DELAY until
    // the update of the dump at X is armed, and the next dump closes more
    // than LOOP_DELAY after X. Only the update of the last dump of a
    // generation can therefore still wait for the judge when a break or an
    // overrun stop ends it, and only that one may be dropped.
    int ch = loop.channel;
    if (loop.first) {
      env.check(!drop_unexplained_[ch],
                strf("channel %d: update of the dump at %llu dropped without a stream break or overrun stop", ch,
                     (unsigned long long)drop_sample_[ch]));
      drop_unexplained_[ch] = false;
      ended_[ch] = false;
    } else {
      env.check(!last_dropped_[ch], strf("channel %d: update of the dump at %llu dropped, but the generation went on "
                                         "to the dump at %llu", ch, (unsigned long long)drop_sample_[ch],
                                         (unsigned long long)loop.dump_sample));
    }
    last_dropped_[ch] = loop.dropped;
    if (loop.dropped) {
      drop_sample_[ch] = loop.dump_sample;
      drop_unexplained_[ch] = !ended_[ch];
    }
    // An accepted update joins the phase arithmetic of the channel
    if (!loop.refused && !loop.dropped) {
      Command cmd;
      cmd.op = chb::kOpUpdate;
      cmd.channel = loop.channel;
      cmd.idx = loop.dump_sample + loop_delay_;
      cmd.carr_rate = loop.carr_rate;
      cmd.code_rate = loop.code_rate;
      track_for(loop.channel, loop.generation, loop.dump_sample).update(cmd);
    }
  } else {
    env.check(false, strf("tracking ring: unexpected record type 0x%02x", record.type));
  }
}

void Bench::on_meas(const Record& record)
{
  if (record.type == CHB_REC_EPOCH) {
    // An epoch completes only after the ring writer has written its word
    uint64_t sample = record_sample(record);
    env.check(!env.samples().running() || sample < now(),
              strf("epoch record for sample %llu read while the pins had taken only %llu samples",
                   (unsigned long long)sample, (unsigned long long)now()));
    epoch_q_.push_back(record);
  } else if (record.type == CHB_REC_TMARK) {
    tmarks_.push_back(record);
  } else if (record.type == CHB_REC_ACQ) {
    acq_records_.push_back(record);
  } else if (record.type == CHB_REC_LOST) {
    env.check(expect.allow_markers, strf("measurement ring: lost-record marker at 0x%x", record.offset));
    markers_.push_back(record);
  } else {
    env.check(false, strf("measurement ring: unexpected record type 0x%02x", record.type));
  }
}

void Bench::compare_dump(int ch, const Record& record, const chb::Dump& dump)
{
  if (!expect.dumps) return;
  std::vector<uint64_t> want = chb::dump_record(dump, record.seq, env.first_index());
  auto unchecked = expect.sums_unchecked.find(ch);
  bool sums = unchecked == expect.sums_unchecked.end() || dump.epoch_sample < unchecked->second.first ||
              dump.epoch_sample > unchecked->second.second;
  size_t words = sums ? want.size() : 4;
  int bad = 0;
  for (size_t k = 0; k < words && k < record.data.size(); k++) {
    if (want[k] == record.data[k]) continue;
    if (bad++ < 4)
      env.check(false, strf("channel %d dump closed at %llu, word %zu: expected 0x%016llx, seen 0x%016llx", ch,
                            (unsigned long long)dump.epoch_sample, k, (unsigned long long)want[k],
                            (unsigned long long)record.data[k]));
  }
  dumps_checked_++;
}

void Bench::compare_loop(int ch, const Record& record, const chb::LoopRecord& loop)
{
  // Whether the judge ruled on the last update before the event is a matter
  // of cycles that the model does not follow, so a drop replaces the model's
  // outcome there. on_trk checks that it is the last of a generation ended by
  // a break or an overrun stop.
  chb::LoopRecord expected = loop;
  if (!record.data.empty() && (record.data[0] >> 63) != 0) {
    expected.dropped = true;
    expected.refused = false;
  }
  std::vector<uint64_t> want = chb::loop_record(expected, record.seq, env.first_index());
  int bad = 0;
  for (size_t k = 0; k < want.size(); k++) {
    uint64_t seen = k < record.data.size() ? record.data[k] : 0;
    if (want[k] == seen) continue;
    if (bad++ < 4)
      env.check(false, strf("channel %d loop record for the dump at %llu, word %zu: expected 0x%016llx, seen 0x%016llx",
                            ch, (unsigned long long)loop.dump_sample, k, (unsigned long long)want[k],
                            (unsigned long long)seen));
  }
  loops_checked_++;
}

void Bench::loop_write(uint32_t addr, uint32_t value)
{
  env.wr(addr, value);
  model.loop().write(addr, value);
}

void Bench::loop_write_at(uint64_t cut, uint32_t addr, uint32_t value)
{
  env.wr(addr, value);
  env.check(cut >= model.advanced(), "harness: loop register write for samples the model has passed");
  loop_writes_.push_back(LoopWrite{cut, addr, value});
}

void Bench::set_loop_delay(uint32_t samples)
{
  env.wr(CHB_LOOP_DELAY, samples);
  loop_delay_ = samples & CHB_LOOP_DELAY_MASK;
  model.loop().set_delay(loop_delay_);
}

void Bench::note_loop_delay(uint32_t samples)
{
  loop_delay_ = samples & CHB_LOOP_DELAY_MASK;
  model.loop().set_delay(loop_delay_);
}

void Bench::end_generation(int ch)
{
  ended_[ch] = true;
  drop_unexplained_[ch] = false;
}

PhaseTrack& Bench::track_for(int ch, uint32_t generation, uint64_t sample)
{
  if (generation == track_gen_[ch] && sample >= track_[ch].start_sample()) return track_[ch];
  auto& past = past_tracks_[ch];
  for (auto it = past.rbegin(); it != past.rend(); ++it)
    if (it->first == generation && sample >= it->second.start_sample()) return it->second;
  return track_[ch];
}

void Bench::check_invariants(int ch, const Record& record)
{
  const PhaseTrack& track = track_for(ch, uint32_t(record.data[0] >> 54) & 15, record_sample(record));
  uint64_t x = record_sample(record);
  uint32_t k = uint32_t(record.data[2]);
  uint32_t j = uint32_t(record.data[2] >> 32) & 0x3FF;
  uint32_t int_len = uint32_t(record.data[2] >> 42) & 0x1F;
  bool first = (record.data[0] >> 58) & 1;
  bool restarted = (record.data[0] >> 59) & 1;

  // Dumps close on code epochs only, and count int_len periods each
  env.check(track.epoch_at(x), strf("channel %d: dump closed at %llu, which is no code epoch", ch,
                                    (unsigned long long)x));
  env.check(track.periods(x) == k, strf("channel %d: dump at %llu has K %u, phase arithmetic gives %u", ch,
                                        (unsigned long long)x, k, track.periods(x)));
  env.check(track.sec_index(x) == j, strf("channel %d: dump at %llu has j %u, phase arithmetic gives %u", ch,
                                          (unsigned long long)x, j, track.sec_index(x)));
  int32_t carr_rate = int32_t(uint32_t(record.data[3]));
  uint32_t code_rate = uint32_t(record.data[3] >> 32);
  env.check(carr_rate == track.carr_rate_at(x) && code_rate == track.code_rate_at(x),
            strf("channel %d: dump at %llu carries rates %d and %u, the commands give %d and %u", ch,
                 (unsigned long long)x, carr_rate, code_rate, track.carr_rate_at(x), track.code_rate_at(x)));
  if (int_changed_[ch]) {
  } else if (first && !restarted)
    env.check(k == int_len, strf("channel %d: first dump at %llu has K %u for int_len %u", ch,
                                 (unsigned long long)x, k, int_len));
  else if (have_k_[ch] && !restarted) {
    // Dumps lost in the ring show as a jump in the channel's dump sequence
    uint32_t seq = uint32_t(record.data[1] >> 48);
    uint32_t missed = (seq - last_seq_[ch]) & 0xFFFF;
    env.check(k - last_k_[ch] == int_len * missed, strf("channel %d: dump at %llu spans %u periods, int_len %u", ch,
                                                        (unsigned long long)x, k - last_k_[ch], int_len));
  }
  last_k_[ch] = k;
  last_seq_[ch] = uint32_t(record.data[1] >> 48);
  have_k_[ch] = true;
}

void Bench::compare_epoch(const Record& record)
{
  uint64_t sample = record_sample(record);
  const chb::Epoch* found = nullptr;
  for (const auto& entry : model.epochs())
    if (entry.second.sample == sample) found = &entry.second;
  if (!found) {
    env.check(false, strf("epoch record at sample %llu that the model does not produce", (unsigned long long)sample));
    return;
  }
  epochs_checked_++;

  // Independent phase check of every valid entry
  for (int ch = 0; ch < chb::kChannels; ch++) {
    uint64_t w0 = record.data[2 + 3 * ch], w1 = record.data[3 + 3 * ch], w2 = record.data[4 + 3 * ch];
    bool valid = (w0 >> 46) & 1;
    if (!valid) continue;
    // A wide channel latches at 2E
    uint64_t at = (w2 >> 32) & 1 ? 2 * sample : sample;
    const PhaseTrack& track = track_for(ch, uint32_t(w0 >> 48) & 15, at);
    if (!track.active_at(at)) {
      env.check(false, strf("epoch %llu: valid entry for channel %d, generation %u, which is not active there "
                            "(its start %llu, stop %llu)", (unsigned long long)sample, ch, uint32_t(w0 >> 48) & 15,
                            (unsigned long long)track.start_sample(), (unsigned long long)track.stop_sample()));
      continue;
    }
    uint64_t carrier = (w1 & 0xFFFFFFFF00000000ull) | (w2 & 0xFFFFFFFFull);
    env.check((w0 & ((1ull << 46) - 1)) == track.code_phase(at) && uint32_t(w1) == track.periods(at) &&
                  carrier == track.carrier(at),
              strf("epoch %llu channel %d: phases differ from start plus rates times elapsed samples",
                   (unsigned long long)sample, ch));
  }

  if (!expect.epochs) return;
  std::vector<uint64_t> want = chb::epoch_record(*found, record.seq, env.first_index());
  int bad = 0;
  for (size_t k = 0; k < want.size() && k < record.data.size(); k++) {
    if (want[k] == record.data[k]) continue;
    if (bad++ < 4)
      env.check(false, strf("epoch %llu word %zu: expected 0x%016llx, seen 0x%016llx", (unsigned long long)sample, k,
                            (unsigned long long)want[k], (unsigned long long)record.data[k]));
  }
}

// EPOCHS, FRONT END, BREAKS

void Bench::set_epochs(const chb::EpochConfig& cfg, bool enable)
{
  env.wr(CHB_TIME_CTRL, env.rd(CHB_TIME_CTRL) & ~CHB_TIME_CTRL_EPOCH_EN);
  uint64_t first = env.index_of(cfg.first);
  env.wr(CHB_EPOCH_FIRST_LO, uint32_t(first));
  env.wr(CHB_EPOCH_FIRST_HI, uint32_t(first >> 32) & 0xFFFF);
  env.wr(CHB_EPOCH_PER_INT, cfg.per_int);
  env.wr(CHB_EPOCH_PER_FRAC, cfg.num | (cfg.den << CHB_EPOCH_PER_DEN_SHIFT));
  if (enable) env.wr(CHB_TIME_CTRL, env.rd(CHB_TIME_CTRL) | CHB_TIME_CTRL_EPOCH_EN);
  env.check(model.advanced() <= cfg.first, "harness: epochs enabled after the model passed the first epoch");
  model.set_epochs(cfg, enable);
  epochs_on_ = enable;
  epoch_cfg_ = cfg;
}

void Bench::fe_apply(const std::array<chb::FeSettings, 2>& settings, const chb::FeSettings& wide_settings)
{
  wide_settings_ = wide_settings;
  fe_apply(settings);
}

void Bench::fe_apply(const std::array<chb::FeSettings, 2>& settings)
{
  // Every write carries the wide path's fields as well, which a build without them ignores
  uint32_t wide_dc = HAS_WIDE ? (wide_settings_.dc_shift & 15) << wide_reg::kDcShiftShift : 0;
  uint32_t wide_itf = HAS_WIDE ? (wide_settings_.itf_ctrl & 7) << wide_reg::kItfCtrlShift : 0;
  env.wr(CHB_FE_GAIN0, settings[0].gain);
  env.wr(CHB_FE_GAIN1, settings[1].gain);
  if (HAS_WIDE) env.wr(wide_reg::kFeGain2, wide_settings_.gain);
  env.wr(CHB_FE_DC_SHIFT, settings[0].dc_shift | (settings[1].dc_shift << 4) | wide_dc);
  env.wr(CHB_FE_HIST_CFG, settings[0].hist_log2);
  env.wr(CHB_ITF_CTRL, chb_itf_ctrl(0, settings[0].itf_ctrl & 7) | chb_itf_ctrl(1, settings[1].itf_ctrl & 7) | wide_itf);
  env.wr(CHB_ITF_BLANK, settings[0].itf_blank);
  env.wr(CHB_ITF_NOTCH_MU, settings[0].itf_mu);
  uint64_t before = now();
  hold(before);
  env.wr(CHB_FE_APPLY, CHB_FE_APPLY_GO);
  uint64_t after = now();
  env.sim().wait_until([&] { return !(env.rd(CHB_FE_STATUS) & CHB_FE_STATUS_APPLY_PENDING); }, 50000,
                       "FE_STATUS.apply_pending to clear");
  uint64_t applied = env.sample_of(env.rd48(CHB_FE_APPLIED_IDX_LO, CHB_FE_APPLIED_IDX_HI));
  // Next multiple of 16 at least 64 samples after the write; the crossing
  // into the sample domain may add a few samples.
  env.check(applied % 16 == 0 && applied >= before + 64 && applied <= after + 64 + 16 + 16,
            strf("FE_APPLIED_IDX %llu for a write accepted between samples %llu and %llu",
                 (unsigned long long)applied, (unsigned long long)before, (unsigned long long)after));
  env.check(model.advanced() <= applied, "harness: model passed the apply sample");
  std::array<chb::FeSettings, chb::kMaxStreams> per_stream = {settings[0], settings[1]};
  per_stream[1].hist_log2 = settings[0].hist_log2;
  per_stream[1].itf_blank = settings[0].itf_blank;
  per_stream[1].itf_mu = settings[0].itf_mu;
  chb::FeSettings wide_model = wide_settings_;
  wide_model.hist_log2 = settings[0].hist_log2;
  wide_model.itf_blank = settings[0].itf_blank;
  wide_model.itf_mu = settings[0].itf_mu;
  model.fe_apply(per_stream.data(), applied, wide_model);
  release(before);
}

void Bench::note_break()
{
  // Records closed before the break have been drained by the caller
  holds_.clear();
  uint64_t lag = lag_;
  lag_ = 0;
  sync();
  lag_ = lag;
  uint64_t inputs = model.inputs();
  for (int ch = 0; ch < chb::kChannels; ch++) {
    env.check(design_q_[ch].empty(), strf("channel %d: %zu dumps before the break that the model does not produce", ch,
                                          design_q_[ch].size()));
    // Samples still in flight at the break are never processed, so a dump
    // the model closes near the end of the inputs may be missing.
    uint64_t scale = stream_[ch] == uint32_t(chb::kStreamWide) ? 2 : 1;
    for (const chb::Dump& dump : model_q_[ch]) {
      if (expect.allow_gaps || dump.epoch_sample + scale * expect.break_lag >= scale * inputs) {
        skipped_++;
        continue;
      }
      env.check(false, strf("channel %d: dump closed at %llu before the break is missing", ch,
                            (unsigned long long)dump.epoch_sample));
    }
    design_q_[ch].clear();
    model_q_[ch].clear();
    env.check(design_loop_q_[ch].empty(), strf("channel %d: %zu loop records before the break that the model does "
                                               "not produce", ch, design_loop_q_[ch].size()));
    for (const chb::LoopRecord& loop : model_loop_q_[ch])
      env.check(expect.allow_gaps || loop.dump_sample + scale * expect.break_lag >= scale * inputs,
                strf("channel %d: loop record for the dump at %llu before the break is missing", ch,
                     (unsigned long long)loop.dump_sample));
    design_loop_q_[ch].clear();
    model_loop_q_[ch].clear();
    end_generation(ch);
    active_[ch] = false;
    have_k_[ch] = false;
    track_[ch].stop(0);
    past_tracks_[ch].clear();
  }
  epoch_q_.clear();
  model.stream_break();
}

void Bench::note_core_reset()
{
  // The model has no entry point for a core reset, which returns every
  // generation, configuration and epoch setting to its reset value, so it is
  // rebuilt in place. LOOP_K and the geometry table survive the reset and are
  // carried over. Dumps still unmatched are checked first; the rings were
  // drained before the reset.
  env.trk().forget();
  env.meas().forget();
  note_break();
  std::array<std::array<uint32_t, 8>, chb::kChannels> coef;
  std::array<chb::VecGeometry, chb::kChannels> geometry;
  for (int ch = 0; ch < chb::kChannels; ch++) {
    coef[ch] = model.loop().regs(ch).coef;
    geometry[ch] = model.loop().geometry(ch);
  }
  model.~Model();
  new (&model) chb::Model(build_config());
  for (int ch = 0; ch < chb::kChannels; ch++) {
    model.loop().regs(ch).coef = coef[ch];
    for (uint32_t k = 0; k < 8; k++) model.loop().write(chb_vec_geom(ch, k), geometry[ch].word(k));
  }
  loop_delay_ = CHB_LOOP_DELAY_RESET;
  model.loop().set_delay(loop_delay_);
  cmd_shadow_.clear();
}

// VECTOR TRACKING

void Bench::catch_up()
{
  uint64_t lag = lag_;
  lag_ = 0;
  sync();
  lag_ = lag;
}

uint32_t Bench::vec_observe()
{
  uint32_t status = env.rd(CHB_VEC_STATUS);
  vec_narrow(status & CHB_VEC_STATUS_HELD_MASK, (status & CHB_VEC_STATUS_BUSY) != 0);
  return status;
}

void Bench::vec_narrow(uint32_t held, bool busy)
{
  chb::LoopEngine& loop = model.loop();
  if (!busy) loop.vec_sweep_done();
  if (held >= loop.vec_sets().size()) return;

  // A set is freed only after every dump that needs it has been finished, so
  // the model processes the samples taken so far before it lets the set go.
  catch_up();
  size_t retired = 0;
  for (const chb::VecSet& set : loop.vec_sets()) retired += set.retired;
  while (retired < loop.vec_sets().size() - held && loop.vec_retire()) retired++;
  env.check(loop.vec_free(held), strf("VEC_STATUS.held %u with %zu sets in the model that cannot be freed", held,
                                      loop.vec_sets().size()));
}

uint32_t Bench::vec_commit(uint64_t s, uint32_t expected)
{
  vec_observe();
  uint64_t index = env.index_of(s);
  bool valid = (env.rd(CHB_STATUS) & CHB_STATUS_TIME_VALID) != 0;
  uint64_t before = env.now_index();
  env.wr(CHB_VEC_COMMIT_LO, uint32_t(index));
  env.wr(CHB_VEC_COMMIT_HI, uint32_t(index >> 32) & CHB_VEC_COMMIT_HI_MASK);
  uint64_t after = env.now_index();
  uint32_t status = env.rd(CHB_VEC_STATUS);
  uint32_t outcome = (status >> CHB_VEC_STATUS_RESULT_SHIFT) & CHB_VEC_STATUS_RESULT_MASK;
  model.loop().write(CHB_VEC_COMMIT_LO, uint32_t(s));
  model.loop().write(CHB_VEC_COMMIT_HI, uint32_t(s >> 32));

  chb::VecCommitContext ctx = model.vec_context(before, after, valid);
  if (!model.loop().vec_commit(s, ctx, outcome)) {
    // A set may have been freed between the read of VEC_STATUS and the commit
    uint32_t held = status & CHB_VEC_STATUS_HELD_MASK;
    vec_narrow(outcome == chb::kVecAccepted && held > 0 ? held - 1 : held, true);
    env.check(model.loop().vec_commit(s, ctx, outcome),
              strf("commit at %llu: outcome %u not allowed (mask 0x%x, VEC_STATUS 0x%08x)", (unsigned long long)s,
                   outcome, model.loop().vec_allowed(s, ctx), status));
  }
  if (expected <= chb::kVecBusy)
    env.check(outcome == expected,
              strf("commit at %llu: outcome %u, expected %u", (unsigned long long)s, outcome, expected));
  vec_narrow(status & CHB_VEC_STATUS_HELD_MASK, (status & CHB_VEC_STATUS_BUSY) != 0);
  return outcome;
}

void Bench::vec_wait_sweep()
{
  env.sim().wait_until([&] { return (env.rd(CHB_VEC_STATUS) & CHB_VEC_STATUS_BUSY) == 0; }, 4 * CHB_VEC_SWEEP_CYCLES,
                       "vector sweep ends");
  model.loop().vec_sweep_done();
}

void Bench::forget_channel(int ch, uint64_t last)
{
  model.force_stop(ch, last);
  end_generation(ch);
  track_[ch].stop(last + 1);
  active_[ch] = false;
}

void Bench::finish(uint64_t lead)
{
  // Stop every channel the model holds as armed or active
  uint64_t stop = now() + lead;
  for (int ch = 0; ch < chb::kChannels; ch++) {
    uint64_t own = model.channel(ch).stream == uint32_t(chb::kStreamWide) ? 2 * stop : stop;
    if (model.channel(ch).state == 0 || track_[ch].stop_sample() <= own) continue;
    hold(stop);
    uint32_t outcome = command(stop_at(ch, own));
    env.check(outcome == chb::kAccepted, strf("channel %d: closing stop refused (%u)", ch, outcome));
  }
  run_to(stop + 64);
  env.sim().wait_until(
      [&] {
        for (int ch = 0; ch < chb::kChannels; ch++)
          if (active_[ch] && (env.rd(chb_ch_reg(ch, CHB_CH_STATUS)) & CHB_CH_STATUS_STATE_MASK) != 0) return false;
        return true;
      },
      2000000, "every channel idle");
  run_cycles(20000);
  holds_.clear();
  lag_ = 0;
  sync();
  for (int ch = 0; ch < chb::kChannels; ch++) {
    env.check(design_q_[ch].empty(), strf("channel %d: %zu dumps the model does not produce", ch, design_q_[ch].size()));
    if (!model_q_[ch].empty() && (expect.allow_gaps || expect.allow_markers)) {
      skipped_ += model_q_[ch].size();
      model_q_[ch].clear();
    }
    if (!model_q_[ch].empty())
      env.check(false, strf("channel %d: %zu dumps missing, first closed at %llu", ch, model_q_[ch].size(),
                            (unsigned long long)model_q_[ch].front().epoch_sample));
    env.check(design_loop_q_[ch].empty(),
              strf("channel %d: %zu loop records the model does not produce", ch, design_loop_q_[ch].size()));
    if (!model_loop_q_[ch].empty() && !(expect.allow_gaps || expect.allow_markers))
      env.check(false, strf("channel %d: %zu loop records missing, first for the dump at %llu", ch,
                            model_loop_q_[ch].size(), (unsigned long long)model_loop_q_[ch].front().dump_sample));
    model_loop_q_[ch].clear();
    env.check(!drop_unexplained_[ch],
              strf("channel %d: update of the dump at %llu dropped without a stream break or overrun stop", ch,
                   (unsigned long long)drop_sample_[ch]));
  }
  // With every channel idle, epochs complete as soon as they open, ahead of
  // the samples; such records must hold no valid entry.
  for (const Record& record : epoch_q_) {
    uint64_t sample = record_sample(record);
    env.check(sample > stop && chb_rec_info(record.data[0]) == 0,
              strf("epoch record at %llu left unmatched with %u valid entries", (unsigned long long)sample,
                   chb_rec_info(record.data[0])));
  }
  epoch_q_.clear();
}

}  // namespace tb
