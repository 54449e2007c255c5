#include "tb_acq.h"

#include <algorithm>
#include <cmath>

namespace tb {

namespace reg = chb::acq_reg;

AcqDriver::AcqDriver(Bench& bench_) : bench(bench_), env(bench_.env) {}

// REQUESTS

uint32_t AcqDriver::dec_step(uint32_t bins) const
{
  double per_ms = 1e9 / double(env.options().clocks.smp_ps);
  return uint32_t(std::llround(4.0 * bins / per_ms * 4294967296.0));
}

int32_t AcqDriver::dopp_word(double hz, uint32_t ds) const
{
  double fs = 1e12 / double(env.options().clocks.smp_ps);
  return int32_t(std::llround(hz / (fs * double(ds) / 4294967296.0) * 4294967296.0));
}

double AcqDriver::dopp_hz(int32_t word, uint32_t ds) const
{
  double fs = 1e12 / double(env.options().clocks.smp_ps);
  return double(word) / 4294967296.0 * fs * double(ds) / 4294967296.0;
}

chb::AcqRequest AcqDriver::gps(int prn, uint64_t c0, uint32_t size, uint32_t nd, double centre_hz, uint32_t coh) const
{
  chb::AcqRequest q;
  q.code.set_gps_ca(prn);
  q.code.size = size;
  q.c0 = c0;
  q.dec_step = dec_step(q.bins());
  q.quant = 3;
  q.coh = coh;
  q.ncoh = 1;
  q.dopp_count = nd;
  q.phases = 4;
  q.dopp_step = dopp_word(500.0 / coh, q.dec_step);
  q.dopp_start = int32_t(dopp_word(centre_hz, q.dec_step) - int64_t(nd / 2) * q.dopp_step);
  q.thresh = 13 * 256;
  q.conf_m = 3;
  q.conf_n = 0;
  q.excl = 2;
  double fs = 1e12 / double(env.options().clocks.smp_ps);
  q.chip_rate = uint32_t(std::llround(1.023e6 / fs * 4294967296.0));
  q.aid = uint32_t(4294967296.0 / 1540.0);
  q.carr_center = 0;
  return q;
}

chb::AcqRequest AcqDriver::l5(int prn, bool pilot, uint64_t c0, uint32_t nd, double centre_hz) const
{
  // 1 ms of wide samples into 4B decimated samples, bins of 500 Hz
  double fs = 2e12 / double(env.options().clocks.smp_ps);
  chb::AcqRequest q;
  q.code.set_gps_l5(prn, pilot);
  q.code.size = 2;
  q.stream = chb::kStreamWide;
  q.c0 = c0;
  double step_fs = fs * 1e-3 / (4.0 * q.bins());
  q.dec_step = uint32_t(std::llround(4294967296.0 / step_fs));
  auto word = [&](double hz) {
    return int32_t(std::llround(hz / (fs * double(q.dec_step) / 4294967296.0) * 4294967296.0));
  };
  q.quant = 3;
  q.coh = 1;
  q.ncoh = 1;
  q.dopp_count = nd;
  q.phases = 4;
  q.dopp_step = word(500.0);
  q.dopp_start = int32_t(word(centre_hz) - int64_t(nd / 2) * q.dopp_step);
  q.thresh = 13 * 256;
  q.conf_m = 3;
  q.conf_n = 0;
  q.excl = 2;
  q.chip_rate = uint32_t(std::llround(chb::gen::kL5ChipHz / fs * 4294967296.0));
  q.aid = uint32_t(4294967296.0 / 115.0);
  q.carr_center = 0;
  return q;
}

uint64_t AcqDriver::behind_wide(uint64_t words)
{
  uint64_t wr = env.ring2_wr_word();
  return 16 * (wr > words ? wr - words : 0);
}

uint64_t AcqDriver::wr_word(uint32_t stream)
{
  // A build without the wide ring refuses the search whatever W is
  return HAS_WIDE && stream == uint32_t(chb::kStreamWide) ? env.ring2_wr_word() : env.ring_wr_word();
}

uint64_t AcqDriver::behind(uint64_t words)
{
  uint64_t wr = env.ring_wr_word();
  return 16 * (wr > words ? wr - words : 0);
}

void AcqDriver::write_request(const chb::AcqRequest& req)
{
  chb::AcqRequest indexed = req;
  indexed.c0 = env.index_in(req.stream, req.c0);
  for (const auto& w : indexed.encode().writes()) env.wr(w.first, w.second);
}

// START

uint32_t AcqDriver::start(const chb::AcqRequest& req, const std::string& what)
{
  write_request(req);
  env.wr(CHB_IRQ_STATUS, CHB_IRQ_ACQ_DONE | CHB_IRQ_ACQ_ERROR);
  chb::AcqStartContext ctx;
  uint32_t status = env.rd(CHB_STATUS);
  ctx.busy = running_;
  ctx.fe_running = (status & CHB_STATUS_FE_RUNNING) != 0;
  ctx.time_valid = (status & CHB_STATUS_TIME_VALID) != 0;
  ctx.num_streams = NUM_STREAMS;
  ctx.has_wide = HAS_WIDE;
  bool ev = !(env.rd(CHB_TIME_STATUS) & CHB_TIME_STATUS_NO_EPOCH);
  uint32_t lo = env.rd(CHB_TIME_EPOCH_DONE_LO);
  uint32_t hi = env.rd(CHB_TIME_EPOCH_DONE_HI);
  uint32_t overruns = env.rd(CHB_RING_OVERRUNS);
  ctx.wr_word_min = wr_word(req.stream);
  uint64_t cycle = env.sim().core_cycle();
  env.wr(reg::kCtrl, reg::kCtrlStart);
  ctx.wr_word_max = wr_word(req.stream);
  uint32_t acq_status = env.rd(reg::kStatus);
  uint32_t refusal = reg::status_refusal(acq_status);
  last_refusal_ = refusal;
  uint32_t allowed = chb::acq_judge_start(req, ctx);
  std::string model;
  for (uint32_t c = 0; c < 16; c++)
    if ((allowed >> c) & 1) model += std::string(" ") + chb::acq_refusal_name(c);
  env.check((allowed >> refusal) & 1, strf("%s: start refusal %u (%s), model allows%s", what.c_str(), refusal,
                                           chb::acq_refusal_name(refusal), model.c_str()));
  if (refusal != chb::kAcqAccepted) {
    env.check(env.rd(CHB_IRQ_STATUS) & CHB_IRQ_ACQ_ERROR, strf("%s: refused start without IRQ_STATUS.acq_error", what.c_str()));
    env.check(!running_ || (acq_status & reg::kStatusBusy), strf("%s: refused start disturbed the running search", what.c_str()));
    return refusal;
  }
  env.check((acq_status & reg::kStatusBusy) && !(acq_status & reg::kStatusDone),
            strf("%s: ACQ_STATUS 0x%08x after an accepted start", what.c_str(), acq_status));
  req_ = req;
  running_ = true;
  start_cycle_ = cycle;
  wr_start_ = ctx.wr_word_min;
  epoch_valid_ = ev;
  epoch_min_ = ev ? env.sample_of((uint64_t(hi & 0xFFFF) << 32) | lo) : 0;
  overruns_start_ = overruns;
  overruns_min_ = overruns_max_ = 0;  // a search that reads in time fails no read
  hit_ = engine.begin(req).hit;
  return refusal;
}

bool AcqDriver::wait_done(uint64_t limit, const std::string& what)
{
  uint64_t end = env.sim().core_cycle() + limit;
  uint64_t next_sync = env.sim().core_cycle() + 4000;
  while (env.sim().core_cycle() < end) {
    if (!(env.rd(reg::kStatus) & reg::kStatusBusy)) {
      done_cycle_ = env.sim().core_cycle();
      return true;
    }
    env.sim().cycles(24);
    if (env.sim().core_cycle() >= next_sync) {
      bench.sync();
      next_sync = env.sim().core_cycle() + 4000;
    }
  }
  env.check(false, strf("%s: search still busy after %llu cycles", what.c_str(), (unsigned long long)limit));
  return false;
}

// RESULT

AcqOutcome AcqDriver::check_result(const std::string& what, int expect_error)
{
  AcqOutcome out;
  out.hit = hit_;
  out.harness_cycles = done_cycle_ - start_cycle_;
  running_ = false;
  const char* w = what.c_str();

  // The record reaches memory a little after the status
  for (int k = 0; k < 50 && bench.acq_records().empty(); k++) bench.run_cycles(1000);
  if (bench.acq_records().empty()) {
    env.check(false, strf("%s: no acquisition record in the measurement ring", w));
    return out;
  }
  Record record = bench.acq_records().front();
  bench.acq_records().pop_front();
  out.recorded = true;
  out.words = record.data;
  out.offset = record.offset;
  uint32_t stream = req_.stream;
  bool wide = stream == uint32_t(chb::kStreamWide);
  uint64_t wr_now = wr_end_known_ ? wr_end_ : wr_word(stream);
  wr_end_known_ = false;

  std::vector<uint32_t> ram(chb::kCodeRamWords);
  for (uint32_t a = 0; a < chb::kCodeRamWords; a++) ram[a] = bench.model.code_ram(a);
  chb::AcqEngine::Seen seen;
  seen.words = record.data;
  seen.wr_word_min = wr_start_;
  seen.wr_word_max = wr_now;
  seen.origin = env.first_index();
  std::vector<std::string> problems;
  chb::Model& model = bench.model;
  chb::AcqResult r = engine.finish(
      req_, [&model, stream](uint64_t n) { return model.ring_sample(int(stream), n); },
      wide ? 2 * model.inputs() : model.inputs(), ram, seen, problems, trace);
  trace = nullptr;
  out.result = r;
  for (const std::string& p : problems) env.check(false, strf("%s: %s", w, p.c_str()));
  if (expect_error >= 0)
    env.check(r.error == uint32_t(expect_error), strf("%s: record error %u, expected %d", w, r.error, expect_error));

  // Word by word against the model
  std::vector<uint64_t> want = r.record(record.seq, env.first_index());
  env.check(want.size() == record.data.size(), strf("%s: record of %zu words, model %zu (%zu dwells)", w,
                                                    record.data.size(), want.size(), r.dwells.size()));
  int bad = 0;
  for (size_t k = 0; k < want.size() && k < record.data.size(); k++)
    if (want[k] != record.data[k] && bad++ < 6)
      env.check(false, strf("%s: record word %zu: expected 0x%016llx, seen 0x%016llx", w, k,
                            (unsigned long long)want[k], (unsigned long long)record.data[k]));

  // Registers
  uint32_t status = env.rd(reg::kStatus);
  env.check(!(status & reg::kStatusBusy) && (status & reg::kStatusDone) && reg::status_error(status) == r.error &&
                bool(status & reg::kStatusDetected) == bool((record.data[0] >> 55) & 1) &&
                reg::status_refusal(status) == last_refusal_,
            strf("%s: ACQ_STATUS 0x%08x for a record with error %u", w, status, r.error));
  uint32_t irq = env.rd(CHB_IRQ_STATUS);
  uint32_t want_irq = r.error ? CHB_IRQ_ACQ_ERROR : CHB_IRQ_ACQ_DONE;
  if (last_refusal_ != chb::kAcqAccepted) want_irq |= CHB_IRQ_ACQ_ERROR;  // a start refused meanwhile
  env.check((irq & (CHB_IRQ_ACQ_DONE | CHB_IRQ_ACQ_ERROR)) == want_irq,
            strf("%s: IRQ_STATUS 0x%08x after a search with error %u", w, irq, r.error));
  env.wr(CHB_IRQ_STATUS, CHB_IRQ_ACQ_DONE | CHB_IRQ_ACQ_ERROR);
  for (uint32_t b = 0; b < 20; b++) {
    uint64_t word = record.data[b / 2];
    if (b / 2 == 0) word &= ~(uint64_t(0xFFFF) << 32);
    uint32_t half = uint32_t(word >> (32 * (b % 2)));
    uint32_t seen_reg = env.rd(reg::kResult + 4 * b);
    if (seen_reg != half) {
      env.check(false, strf("%s: ACQ_RESULT[%u] 0x%08x, record 0x%08x", w, b, seen_reg, half));
      break;
    }
  }
  out.acq_cycles = env.rd(reg::kCycles);
  env.check(out.acq_cycles > 0 && out.acq_cycles <= out.harness_cycles + 64,
            strf("%s: ACQ_CYCLES %u, harness saw %llu cycles", w, out.acq_cycles, (unsigned long long)out.harness_cycles));
  std::string why;
  uint32_t cache = env.rd(reg::kCache);
  env.check(engine.settle_cache(cache, &why), strf("%s: %s", w, why.c_str()));
  uint32_t overruns = env.rd(CHB_RING_OVERRUNS) - overruns_start_;
  if (r.error == chb::kAcqErrOverrun) {
    // The failed capture read is counted, with the reads already in flight behind it
    overruns_min_ = std::max(overruns_min_, 1u);
    overruns_max_ = std::max(overruns_max_, 8u);
  }
  env.check(overruns >= overruns_min_ && overruns <= overruns_max_,
            strf("%s: RING_OVERRUNS rose by %u, expected %u to %u", w, overruns, overruns_min_, overruns_max_));

  // The handoff is judged like a host start. The channel runs the start the judge took, so
  // its rates and phase come from the record, which is itself compared above.
  if (r.hand_tried) {
    chb::AcqResult armed = r;
    if (r.hand_armed) {
      armed.r_c = int32_t(uint32_t(record.data[8]));
      armed.r_p = uint32_t(record.data[8] >> 32);
      armed.phi_h = record.data[9] & ((uint64_t(1) << 46) - 1);
    }
    chb::Command cmd = chb::acq_handoff_command(req_, armed);
    chb::JudgeContext ctx;
    uint64_t wh = r.hand_armed ? r.s_h / 16 - req_.hand_lead : wr_start_;
    if (!r.hand_armed) cmd.idx = 16 * (wr_now + req_.hand_lead);
    ctx.ring_wr_word_min = wh;
    ctx.ring_wr_word_max = r.hand_armed ? wh + 8 : wr_now;
    ctx.ring2_wr_word_min = ctx.ring_wr_word_min;
    ctx.ring2_wr_word_max = ctx.ring_wr_word_max;
    ctx.epoch_done_valid = !(env.rd(CHB_TIME_STATUS) & CHB_TIME_STATUS_NO_EPOCH);
    uint32_t lo = env.rd(CHB_TIME_EPOCH_DONE_LO);
    uint32_t hi = env.rd(CHB_TIME_EPOCH_DONE_HI);
    ctx.epoch_done_min = epoch_valid_ ? epoch_min_ : 0;
    ctx.epoch_done_max = ctx.epoch_done_valid ? env.sample_of((uint64_t(hi & 0xFFFF) << 32) | lo) : 0;
    if (r.hand_armed && (wide ? 2 * model.advanced() : model.advanced()) > cmd.idx)
      env.check(false, strf("%s: model passed the handoff sample %llu before the record was read", w,
                            (unsigned long long)cmd.idx));
    std::string judge;
    bool ok = model.commit(cmd, ctx, r.hand_outcome, 0, &judge);
    env.check(ok, strf("%s: handoff to channel %d judged %u (%s); model: %s", w, cmd.channel, r.hand_outcome,
                       chb::outcome_name(r.hand_outcome), judge.c_str()));
    if (r.hand_outcome == chb::kAccepted) bench.note_accepted(cmd);
  }
  return out;
}

AcqOutcome AcqDriver::search(const chb::AcqRequest& req, const std::string& what, uint64_t limit)
{
  uint32_t refusal = start(req, what);
  if (refusal != chb::kAcqAccepted) {
    AcqOutcome out;
    out.refusal = refusal;
    env.check(false, strf("%s: start refused (%s)", what.c_str(), chb::acq_refusal_name(refusal)));
    return out;
  }
  if (!wait_done(limit, what)) {
    AcqOutcome out;
    running_ = false;
    return out;
  }
  return check_result(what, chb::kAcqErrNone);
}

void AcqDriver::abort() { env.wr(reg::kCtrl, reg::kCtrlAbort); }

void AcqDriver::start_refused_while_busy(const chb::AcqRequest& req, const std::string& what)
{
  write_request(req);
  env.wr(reg::kCtrl, reg::kCtrlStart);
  uint32_t status = env.rd(reg::kStatus);
  last_refusal_ = reg::status_refusal(status);
  env.check(last_refusal_ == chb::kAcqBusy && (status & reg::kStatusBusy),
            strf("%s: ACQ_STATUS 0x%08x", what.c_str(), status));
  env.check(env.rd(CHB_IRQ_STATUS) & CHB_IRQ_ACQ_ERROR, strf("%s: no IRQ_STATUS.acq_error", what.c_str()));
}

void AcqDriver::flush()
{
  env.wr(reg::kCtrl, reg::kCtrlFlush);
  engine.flush();
}

void AcqDriver::write_code_ram(uint32_t addr, uint32_t data)
{
  bench.write_code_ram(addr, data);
  engine.code_ram_write(addr);
}

void AcqDriver::note_core_reset()
{
  running_ = false;
  last_refusal_ = 0;
  engine.core_reset();
  bench.acq_records().clear();
}

// TRUTH

uint32_t AcqDriver::truth_offset(const chb::AcqRequest& req, size_t sat, uint32_t length) const
{
  const chb::gen::SigGen& sky = req.stream == uint32_t(chb::kStreamWide) ? bench.wide : bench.gen;
  double chips = sky.code_phase(sat, double(req.c0));
  double frac = std::fmod(chips, double(length)) / double(length);
  double period = 4.0 * req.bins();
  return uint32_t(std::llround(std::fmod(period * (1.0 - frac), period))) % uint32_t(period);
}

uint32_t AcqDriver::truth_dopp(const chb::AcqRequest& req, size_t sat) const
{
  bool wide = req.stream == uint32_t(chb::kStreamWide);
  double hz = (wide ? bench.wide : bench.gen).doppler(sat, double(req.c0));
  double scale = wide ? 2.0 : 1.0;  // dopp_hz takes the main sample rate
  double step = scale * dopp_hz(req.dopp_step, req.dec_step);
  double start = scale * dopp_hz(req.dopp_start, req.dec_step);
  return uint32_t(std::lround((hz - start) / step));
}

void AcqDriver::expect_found(const chb::AcqRequest& req, const AcqOutcome& out, size_t sat, const std::string& what,
                             uint32_t length)
{
  const chb::AcqResult& r = out.result;
  uint32_t period = 4 * req.bins();
  uint32_t seen = 4 * r.pk_bin + r.pk_phase;
  uint32_t want = truth_offset(req, sat, length);
  uint32_t d = (seen + period - want) % period;
  d = std::min(d, period - d);
  uint32_t dopp = truth_dopp(req, sat);
  env.check(r.detected, strf("%s: not detected (peak %llu, mean %llu)", what.c_str(), (unsigned long long)r.peak,
                             (unsigned long long)r.mean));
  env.check(d <= 3 && (r.pk_dopp + 1 >= dopp && r.pk_dopp <= dopp + 1),
            strf("%s: peak at offset %u Doppler bin %u, the sky has offset %u Doppler bin %u", what.c_str(), seen,
                 r.pk_dopp, want, dopp));
}

}  // namespace tb
