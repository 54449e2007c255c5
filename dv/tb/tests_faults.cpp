#include "tb_acq.h"
#include "tb_common.h"

using namespace tb;

namespace {

namespace reg = chb::acq_reg;

constexpr uint64_t seed_prime_cancel_burst = 0x9C4E'0701;
constexpr uint64_t seed_epoch_reenable_open = 0xE9E4'0702;
constexpr uint64_t seed_epoch_break_held = 0xE9B4'0703;
constexpr uint64_t seed_acq_late_end = 0xAC1E'0704;
constexpr uint64_t seed_epoch_settings_same_block = 0xE95B'0705;
constexpr uint64_t seed_epoch_far_ahead = 0xE9FA'0706;
constexpr uint64_t seed_takeover_latch = 0x7A4E'0706;
constexpr uint64_t seed_takeover_random = 0x7A4E'0707;

// What the harness knows of the judge over a run of commands issued without reads between them
chb::JudgeContext burst_context(Bench& bench)
{
  chb::JudgeContext ctx;
  ctx.ring_wr_word_min = bench.env.ring_wr_word();
  ctx.ring_wr_word_max = ctx.ring_wr_word_min;
  ctx.loop_delay = bench.loop_delay();
  return ctx;
}

void commit(Bench& bench, const chb::Command& cmd, const chb::JudgeContext& ctx, const CmdResult& result,
            const char* what)
{
  std::string why;
  bool ok = bench.model.commit(cmd, ctx, result.code, result.discarded, &why);
  bench.env.check(ok, strf("%s: design outcome %u (%s); model: %s", what, result.code,
                           chb::outcome_name(result.code), why.c_str()));
  expect_outcome(bench.env, result.code, chb::kAccepted, what);
  if (result.code == chb::kAccepted) bench.note_accepted(cmd);
}

// A 64-chip Gold code at four samples a chip, so a code period every 256 samples
chb::Command short_gold_start(Bench& bench, int ch, size_t sat, uint64_t sample, uint32_t int_len, uint32_t stream = 0)
{
  chb::Command cmd = bench.start_for(ch, sat, sample, int_len, stream);
  cmd.code_len = 64;
  cmd.code_rate = 1u << 30;
  cmd.code_phase = bench.env.rand(uint64_t(64) << 32);
  return cmd;
}

struct EpochSeen {
  uint64_t sample;
  uint32_t number;
};

// At least min records, record k at sample first + k * per_int with number k. The samples go to
// order for the report.
bool epochs_in_order(const std::vector<EpochSeen>& seen, const chb::EpochConfig& cfg, size_t min,
                     std::string& order)
{
  bool exact = seen.size() >= min;
  for (size_t k = 0; k < seen.size(); k++) {
    order += strf(" %llu", (unsigned long long)seen[k].sample);
    exact = exact && seen[k].sample == cfg.first + k * cfg.per_int && seen[k].number == k;
  }
  return exact;
}

}  // namespace

// PRIMES OF CANCELLED STARTS

// Starts far ahead, each cancelled at once at the full AXI4-Lite rate, leave primes in flight.
// A start into the past straight after must run exactly as on an idle channel.
TB_TEST(prime_cancel_burst, seed_prime_cancel_burst, true)
{
  Bench bench(env, gen_config(env));
  bench.gen.add(satellite(env, 11, 47.0));
  bench.bring_up();
  bench.run_to(2500);
  const int ch = 17;
  bench.config_ca(ch, 1 + int(env.rand(32)));
  bench.hold(bench.now() - 400);

  // START AND CANCEL BURST
  const unsigned pairs = 6 + unsigned(env.rand(7));
  chb::Command far;
  far.op = chb::kOpStart;
  far.channel = ch;
  far.idx = env.now_index() + 100000;
  far.code_phase = env.rand(uint64_t(4) << 32);
  far.code_rate = 1u << 28;
  far.code_len = 1023;
  far.int_len = 1;
  load_start(env, far);
  chb::JudgeContext ctx = burst_context(bench);
  std::vector<CmdResult> results;
  for (unsigned k = 0; k < pairs; k++) {
    results.push_back(env.issue(ch, chb::kOpStart));
    results.push_back(env.issue(ch, chb::kOpCancel));
  }

  // START INTO THE PAST
  chb::Command past;
  past.op = chb::kOpStart;
  past.channel = ch;
  past.idx = env.now_index() - 300;
  past.carr_phase = uint32_t(env.rand(1ull << 32));
  past.carr_rate = int32_t(env.rand(400001)) - 200000;
  past.code_phase = (uint64_t(900) << 32) + env.rand(uint64_t(120) << 32);
  past.code_rate = 1u << 30;
  past.code_len = 1023;
  past.int_len = 1;
  load_start(env, past);
  CmdResult last = env.issue(ch, chb::kOpStart);
  ctx.ring_wr_word_max = env.ring_wr_word();

  for (unsigned k = 0; k < pairs; k++) {
    commit(bench, far, ctx, results[2 * k], strf("start %u of the burst", k + 1).c_str());
    commit(bench, cancel_command(ch), ctx, results[2 * k + 1], strf("cancel %u of the burst", k + 1).c_str());
  }
  commit(bench, past, ctx, last, "start after the burst");
  bench.release_all();

  // Four code periods of 4,092 samples
  bench.run_to(past.idx + 4 * 4092 + 600);
  env.check(ch_state(env, ch) == CHB_CH_STATE_ACTIVE, "channel not active after the start into the past");
  bench.finish();
  env.check(bench.dumps_checked() >= 4, strf("%llu dumps checked", (unsigned long long)bench.dumps_checked()));
  env.note(strf("%u starts cancelled, %llu dumps checked", pairs, (unsigned long long)bench.dumps_checked()));
}

// EPOCHS

// epoch_en cleared and set again while an epoch is still open: every epoch gives one record, in
// epoch order, and the open epoch is not opened a second time.
TB_TEST(epoch_reenable_open, seed_epoch_reenable_open, true)
{
  Bench bench(env, gen_config(env));
  bench.gen.add(satellite(env, 5, 46.0));
  bench.gen.add(satellite(env, 24, 46.0));
  std::vector<EpochSeen> seen;
  auto forward = env.meas().on_record;
  env.meas().on_record = [&](const Record& record) {
    if (record.type == CHB_REC_EPOCH) seen.push_back({bench.record_sample(record), uint32_t(record.data[1] >> 48)});
    forward(record);
  };
  bench.bring_up();

  chb::EpochConfig cfg;
  cfg.first = 555;
  cfg.per_int = 400;
  cfg.num = 0;
  cfg.den = 1;
  bench.set_epochs(cfg, true);
  uint64_t start = bench.now() + 120;
  env.check(start < cfg.first, strf("harness: channels start at %llu, after the first epoch", (unsigned long long)start));
  bench.config_ca(0, 5);
  bench.config_ca(1, 24);
  expect_outcome(env, start_channel(bench, 0, 0, start, 1), chb::kAccepted, "start 0");
  expect_outcome(env, start_channel(bench, 1, 1, start + 40, 1), chb::kAccepted, "start 1");

  // Clear the enable with the epochs at 1,755 and 2,155 open
  bench.run_to(1700 + env.rand(60));
  EpochState state = read_epoch_state(env);
  env.check(state.done == 1355 && state.open == 2,
            strf("harness: last epoch %llu with %u open before the enable is cleared", (unsigned long long)state.done,
                 state.open));
  env.wr(CHB_TIME_CTRL, 0);
  state = read_epoch_state(env);
  uint64_t opened = state.done + uint64_t(state.open) * cfg.per_int;
  env.check(opened == 2155, strf("harness: epochs open through %llu after the enable was cleared", (unsigned long long)opened));
  bench.model.open_epochs_through(opened);
  bench.model.set_epochs(cfg, false);

  // Set it again while 2,155 is still open
  bench.run_to(bench.now() + 100);
  uint64_t writer = env.ring_wr_word();
  env.wr(CHB_TIME_CTRL, CHB_TIME_CTRL_EPOCH_EN);
  bench.model.set_epochs(cfg, true, 16 * writer);
  env.check(epoch_done(env) < 2155, "harness: the epoch at 2155 completed before the enable was set again");

  bench.run_to(opened + 5 * cfg.per_int + 200);
  bench.finish();
  env.meas().on_record = forward;

  std::string order;
  bool exact = epochs_in_order(seen, cfg, 9, order);
  env.check(exact, strf("epoch records at%s, expected one for each of 555 + 400 k in order", order.c_str()));
  env.check(meas_overruns(env) == 0, strf("TIME_STATUS.meas_overruns %u", meas_overruns(env)));
  env.check(!(env.rd(CHB_IRQ_STATUS) & CHB_IRQ_EPOCH_LOST), "IRQ_STATUS.epoch_lost set");
  env.note(strf("%zu epoch records,%s, %llu checked against the model", seen.size(), order.c_str(),
                (unsigned long long)bench.epochs_checked()));
}

// Settings written while two epochs are open put the new first epoch after the later one but in
// its 16-sample block. That epoch is skipped without an overrun, the next one opens in a later
// block, and every record carries the latches of the four active channels.
TB_TEST(epoch_settings_same_block, seed_epoch_settings_same_block, true)
{
  Bench bench(env, gen_config(env));
  int prns[4];
  for (int ch = 0; ch < 4; ch++) {
    prns[ch] = 1 + int(env.rand(32));
    bench.gen.add(satellite(env, prns[ch], 46.0));
  }
  std::vector<EpochSeen> seen;
  std::vector<unsigned> entries;
  auto forward = env.meas().on_record;
  env.meas().on_record = [&](const Record& record) {
    if (record.type == CHB_REC_EPOCH) {
      seen.push_back({bench.record_sample(record), uint32_t(record.data[1] >> 48)});
      entries.push_back(chb_rec_info(record.data[0]));
    }
    forward(record);
  };
  bench.bring_up();

  // E0 on lanes 0 to 13, a period of whole blocks
  const uint64_t lane = env.rand(14);
  chb::EpochConfig initial;
  initial.first = (bench.now() + 2000) / 16 * 16 + lane;
  initial.per_int = 16 * uint32_t(20 + env.rand(31));
  initial.num = 0;
  initial.den = 1;
  bench.set_epochs(initial, true);
  const uint64_t e0 = initial.first;
  const uint64_t e1 = e0 + initial.per_int;

  // Gold codes of 64 to 300 chips at four samples a chip
  uint64_t start = bench.now() + 400;
  for (int ch = 0; ch < 4; ch++) {
    bench.config_ca(ch, prns[ch]);
    const uint32_t length = 64 + uint32_t(env.rand(237));
    chb::Command cmd = bench.start_for(ch, size_t(ch), start + 30 * ch, 1 + uint32_t(env.rand(4)));
    cmd.code_len = length;
    cmd.code_rate = 1u << 30;
    cmd.code_phase = env.rand(uint64_t(length) << 32);
    expect_outcome(env, issue(bench, cmd), chb::kAccepted, strf("start %d", ch).c_str());
  }
  env.check(start + 90 < e0, strf("harness: channels start at %llu, E0 is %llu", (unsigned long long)start,
                                  (unsigned long long)e0));

  // ENABLE CLEARED WITH E0 AND E1 OPEN
  bench.run_to(e0 - 200 - env.rand(300));
  // Two open and none completed: E0 and E1
  auto both_open = [&](uint32_t status) {
    return CHB_FIELD_GET(status, CHB_TIME_STATUS_OPEN_SHIFT, CHB_TIME_STATUS_OPEN_MASK) == 2 &&
           (status & CHB_TIME_STATUS_NO_EPOCH);
  };
  uint32_t status = env.rd(CHB_TIME_STATUS);
  env.check(both_open(status), strf("harness: TIME_STATUS 0x%08x before the enable is cleared, E0 %llu and E1 %llu "
                                    "open expected", status, (unsigned long long)e0, (unsigned long long)e1));
  env.wr(CHB_TIME_CTRL, 0);
  bench.model.open_epochs_through(e1);
  bench.model.set_epochs(initial, false);

  // NEW SETTINGS, FIRST EPOCH IN E1'S BLOCK
  chb::EpochConfig rewritten;
  rewritten.first = e1 + 1 + env.rand(15 - lane);
  rewritten.per_int = 256 + uint32_t(env.rand(545));
  rewritten.num = uint32_t(env.rand(3));
  rewritten.den = 3;
  bench.set_epochs(rewritten, true);
  status = env.rd(CHB_TIME_STATUS);
  env.check(both_open(status),
            strf("harness: TIME_STATUS 0x%08x after the enable was set again, E0 and E1 still open expected", status));

  const uint64_t end = chb::EpochStepper::sample_of(rewritten, 5) + 300;
  bench.run_to(end);
  bench.finish();
  env.meas().on_record = forward;

  // E0, E1, then the new settings from k = 1
  std::vector<EpochSeen> want = {{e0, 0}, {e1, 1}};
  for (uint32_t k = 1; want.size() < std::max<size_t>(seen.size(), 7); k++)
    want.push_back({chb::EpochStepper::sample_of(rewritten, k), k});
  std::string order;
  bool exact = seen.size() >= 7;
  uint64_t before_end = 0;
  for (size_t j = 0; j < seen.size(); j++) {
    order += strf(" %llu", (unsigned long long)seen[j].sample);
    before_end += seen[j].sample < end;
    exact = exact && seen[j].sample == want[j].sample && seen[j].number == want[j].number;
    if (seen[j].sample == rewritten.first)
      env.check(false, strf("record for the epoch at %llu in the block of E1", (unsigned long long)rewritten.first));
    if (seen[j].sample < end)
      env.check(entries[j] == 4, strf("epoch %llu: %u valid entries, 4 channels active",
                                      (unsigned long long)seen[j].sample, entries[j]));
  }
  std::string expected;
  for (size_t j = 0; j < 7; j++) expected += strf(" %llu", (unsigned long long)want[j].sample);
  env.check(exact, strf("epoch records at%s, expected%s and on", order.c_str(), expected.c_str()));
  env.check(bench.epochs_checked() >= before_end, strf("%llu epoch records checked against the model, %llu before %llu",
                                                       (unsigned long long)bench.epochs_checked(),
                                                       (unsigned long long)before_end, (unsigned long long)end));
  env.check(meas_overruns(env) == 0, strf("TIME_STATUS.meas_overruns %u", meas_overruns(env)));
  env.check(!(env.rd(CHB_IRQ_STATUS) & CHB_IRQ_EPOCH_LOST), "IRQ_STATUS.epoch_lost set");
  env.note(strf("E0 lane %llu, period %u, new first %llu, period %u + %u/3; %zu epoch records,%s, %llu checked "
                "against the model", (unsigned long long)lane, initial.per_int, (unsigned long long)rewritten.first,
                rewritten.per_int, rewritten.num, seen.size(), order.c_str(),
                (unsigned long long)bench.epochs_checked()));
}

// A break while a completed epoch's record waits for the memory: that record is written first,
// and the new run's epochs follow in order, none held back or lost.
TB_TEST(epoch_break_record_held, seed_epoch_break_held, true)
{
  Bench bench(env, gen_config(env));
  for (int k = 0; k < 4; k++) bench.gen.add(satellite(env, 7 + 5 * k, 46.0));
  // Old-run records arrive after the restart, when the pins have not yet reached their samples
  bool new_run = false;
  uint64_t last_seen = 0;
  std::vector<Record> old_records;
  std::vector<EpochSeen> new_seen;
  auto forward = env.meas().on_record;
  env.meas().on_record = [&](const Record& record) {
    if (record.type == CHB_REC_EPOCH && new_run) {
      uint64_t sample = bench.record_sample(record);
      if (sample >= bench.now()) {
        env.check(new_seen.empty(), strf("epoch record of the ended run at %llu after one of the new run",
                                         (unsigned long long)sample));
        old_records.push_back(record);
        return;
      }
      new_seen.push_back({sample, uint32_t(record.data[1] >> 48)});
    } else if (record.type == CHB_REC_EPOCH) {
      last_seen = std::max(last_seen, bench.record_sample(record));
    }
    forward(record);
  };
  bench.bring_up();

  // Channels integrate over 20 periods, so no dump closes in this test
  chb::EpochConfig cfg;
  cfg.first = 2500 + env.rand(200);
  cfg.per_int = 300 + uint32_t(env.rand(501));
  cfg.num = 0;
  cfg.den = 1;
  bench.set_epochs(cfg, true);
  auto start_all = [&](const char* what) {
    uint64_t start = bench.now() + 400;
    for (int ch = 0; ch < 4; ch++)
      expect_outcome(env, start_channel(bench, ch, size_t(ch), start + 30 * ch, 20), chb::kAccepted, what);
  };
  for (int ch = 0; ch < 4; ch++) bench.config_ca(ch, 7 + 5 * ch);
  start_all("start");
  bench.run_to(cfg.first + 3 * cfg.per_int + 300);

  // MEMORY HELD, THEN A BREAK
  env.mem().set_hold(true);
  bench.run_cycles(8000 + env.rand(12001));
  bench.sync();
  EpochState state = read_epoch_state(env);
  env.check(last_seen < state.done, strf("harness: no completed epoch's record waits at the break (last record %llu, "
                                         "last completed %llu)", (unsigned long long)last_seen,
                                         (unsigned long long)state.done));
  env.fe_stop();
  env.sim().wait_until([&] { return (env.rd(CHB_FE_STATUS) & CHB_FE_STATUS_READY) != 0; }, 20000, "FE_STATUS.ready");
  uint64_t done = std::max(state.done, epoch_done(env));
  env.note(strf("break at sample %llu: last record %llu, last completed epoch %llu, %u open", (unsigned long long)bench.now(),
                (unsigned long long)last_seen, (unsigned long long)done, state.open));
  bench.note_break();
  uint64_t before_restart = bench.epochs_checked();
  std::map<uint64_t, chb::Epoch> old_epochs = bench.model.epochs();
  uint32_t overruns = meas_overruns(env);

  new_run = true;
  env.fe_start();
  bench.run_cycles(env.rand(6001));
  env.mem().set_hold(false);
  bench.run_cycles(2000);

  // Records of the ended run: completed epochs only, the last one included, word for word
  env.check(!old_records.empty(), "no record of the ended run after the memory let go");
  uint64_t prev = 0;
  for (const Record& record : old_records) {
    uint64_t sample = bench.record_sample(record);
    auto it = old_epochs.find(sample);
    if (it == old_epochs.end() || sample > done || sample <= prev) {
      env.check(false, strf("record of the ended run at %llu (last completed %llu)", (unsigned long long)sample,
                            (unsigned long long)done));
      continue;
    }
    prev = sample;
    std::vector<uint64_t> want = chb::epoch_record(it->second, record.seq, env.first_index());
    int bad = 0;
    for (size_t k = 0; k < want.size() && k < record.data.size(); k++)
      if (want[k] != record.data[k] && bad++ < 4)
        env.check(false, strf("epoch %llu of the ended run, word %zu: expected 0x%016llx, seen 0x%016llx",
                              (unsigned long long)sample, k, (unsigned long long)want[k],
                              (unsigned long long)record.data[k]));
  }
  env.check(prev == done, strf("last record of the ended run at %llu, last completed epoch %llu",
                               (unsigned long long)prev, (unsigned long long)done));

  // THE NEW RUN
  start_all("start in the new run");
  bench.run_to(cfg.first + 4 * cfg.per_int + 400);
  bench.finish();
  env.meas().on_record = forward;
  std::string order;
  bool exact = epochs_in_order(new_seen, cfg, 4, order);
  env.check(exact, strf("new run: epoch records at%s, expected %llu + %u k in order", order.c_str(),
                        (unsigned long long)cfg.first, cfg.per_int));
  env.check(meas_overruns(env) == overruns,
            strf("TIME_STATUS.meas_overruns went from %u to %u in the new run", overruns, meas_overruns(env)));
  env.note(strf("%zu records of the ended run after the break, new run at%s, %llu new-run records checked",
                old_records.size(), order.c_str(), (unsigned long long)(bench.epochs_checked() - before_restart)));
}

// ACQUISITION ENDS

// A search whose record waits for the memory meets an abort or a break. With its result
// settled, or its handoff start taken by the judge, the search ends with error 0 and
// ACQ_STATUS and the interrupts follow the record.
TB_TEST(acq_late_end, seed_acq_late_end, true)
{
  Bench bench(env, gen_config(env));
  // A 1,024-chip memory code at an eighth of the sample rate: one period is 8,192 samples, the
  // decimated span of B = 1,024 bins at DS = 2^31
  const double fs = sample_rate(env);
  // With one start phase the peak can lie half a chip off, so the signal is strong
  chb::gen::Satellite sat = satellite(env, 1, 66.0);
  sat.prn = 0;
  sat.chips = chb::gen::SigGen::random_code(1024, env.rand(1u << 30) + 1);
  sat.chip_hz = fs / 8.0;
  sat.doppler_hz = 2000.0;
  sat.doppler_rate = 0.0;
  bench.gen.add(sat);
  bench.bring_up();
  AcqDriver acq(bench);
  std::vector<uint32_t> words(32, 0);
  for (size_t x = 0; x < sat.chips.size(); x++) words[x / 32] |= uint32_t(sat.chips[x] & 1) << (x % 32);
  for (uint32_t k = 0; k < words.size(); k++) acq.write_code_ram(k, words[k]);
  chb::ChannelConfig code;
  code.mode = 1;
  code.mem_base = 0;
  for (int ch : {5, 6}) bench.config_channel(ch, code);

  auto request = [&]() {
    chb::AcqRequest q = acq.gps(1, acq.behind(520), 0, 1, 0.0);
    q.code.mode = 1;
    q.code.len = 1024;
    q.code.mem_base = 0;
    q.code.g1_fb = q.code.g1_init = q.code.g2_fb = q.code.g2_init = q.code.g1_out = q.code.g2_out = 0;
    q.dec_step = 1u << 31;
    q.dopp_start = acq.dopp_word(2000.0, q.dec_step);
    q.dopp_step = 0;
    q.phases = 1;
    q.chip_rate = 1u << 29;
    q.aid = 0;
    return q;
  };
  bench.run_to(16 * 540);

  // The same search with the memory free gives the cycles by which its record is offered
  AcqOutcome reference = acq.search(request(), "reference search");
  env.check(reference.result.detected, "reference search: code not detected");
  const uint64_t settle = uint64_t(reference.acq_cycles) * 5 / 4;

  auto late_end = [&](bool handoff, bool by_break, int ch) {
    std::string what = strf("%s %s handoff", by_break ? "break" : "abort", handoff ? "after the" : "without");
    const char* w = what.c_str();
    chb::AcqRequest q = request();
    q.hand_en = handoff;
    q.hand_chan = uint32_t(ch);
    q.hand_int = 1;
    q.hand_lead = 8;
    env.wr(CHB_IRQ_STATUS, CHB_IRQ_STREAM_BREAK);
    env.mem().set_hold(true);
    env.check(acq.start(q, what) == chb::kAcqAccepted, strf("%s: start refused", w));
    uint64_t begin = env.sim().core_cycle();
    if (handoff)
      env.sim().wait_until([&] { return ch_state(env, ch) == CHB_CH_STATE_ACTIVE; }, 2 * settle, "handoff channel active");
    if (env.sim().core_cycle() < begin + settle) bench.run_cycles(begin + settle - env.sim().core_cycle());
    uint32_t status = env.rd(reg::kStatus);
    env.check(status == reg::kStatusBusy, strf("%s: ACQ_STATUS 0x%08x while the record waits", w, status));
    if (handoff) {
      uint32_t channel = env.rd(chb_ch_reg(ch, CHB_CH_STATUS));
      env.check(CHB_FIELD_GET(channel, CHB_CH_STATUS_GEN_SHIFT, CHB_CH_STATUS_GEN_MASK) == 1,
                strf("%s: CH_STATUS 0x%08x, generation 1 expected", w, channel));
    }
    if (by_break) {
      acq.note_writer_end(env.ring_wr_word());
      env.fe_stop();
      env.sim().wait_until([&] { return (env.rd(CHB_FE_STATUS) & CHB_FE_STATUS_READY) != 0; }, 20000,
                           "FE_STATUS.ready");
    } else {
      acq.abort();
      bench.run_cycles(200);
    }
    env.mem().set_hold(false);
    acq.wait_done(200000, what);
    AcqOutcome out = acq.check_result(what, chb::kAcqErrNone);
    env.check(out.result.detected, strf("%s: code not detected", w));
    if (handoff)
      env.check(out.result.hand_armed && out.result.hand_outcome == chb::kAccepted,
                strf("%s: handoff armed %d outcome %u", w, out.result.hand_armed, out.result.hand_outcome));
    if (by_break) {
      env.check(env.rd(CHB_IRQ_STATUS) & CHB_IRQ_STREAM_BREAK, strf("%s: IRQ_STATUS.stream_break not set", w));
      if (handoff)
        env.check(env.rd(chb_ch_reg(ch, CHB_CH_STATUS)) & CHB_CH_STATUS_BREAK, strf("%s: CH_STATUS.break not set", w));
      bench.note_break();
    }
    env.note(strf("%s: ACQ_CYCLES %u, peak %llu, mean %llu", w, out.acq_cycles, (unsigned long long)out.result.peak,
                  (unsigned long long)out.result.mean));
  };

  late_end(false, false, 0);
  late_end(false, true, 0);
  env.fe_start();
  bench.run_to(16 * 540);
  late_end(true, false, 5);
  late_end(true, true, 6);
  env.fe_start();
  bench.finish(300);
  env.note(strf("reference search %u cycles, ends waited %llu cycles, %llu dumps checked", reference.acq_cycles,
                (unsigned long long)settle, (unsigned long long)bench.dumps_checked()));
}

// TAKEOVER OF A STOPPING CHANNEL

// Channel 13 dumps every 256 samples while the memory holds, so its run that crosses the epoch
// at 12,546 waits behind the full dump queue. A start accepted once the stop's run is chosen
// must leave that latch to the stopping run.
TB_TEST(takeover_latch, seed_takeover_latch, true)
{
  Bench bench(env, gen_config(env));
  const int prn = 1 + int(env.rand(32));
  bench.gen.add(satellite(env, prn, 46.0));
  std::vector<Record> records;
  auto forward = env.meas().on_record;
  env.meas().on_record = [&](const Record& record) {
    if (record.type == CHB_REC_EPOCH) records.push_back(record);
    forward(record);
  };
  bench.bring_up();
  env.wr(CHB_SCHED_MIN_RUN, 64);
  const int ch = 13;
  bench.config_ca(ch, prn);
  bench.run_to(600);
  chb::Command first = short_gold_start(bench, ch, 0, 1200, 1);
  expect_outcome(env, issue(bench, first), chb::kAccepted, "start of channel 13 at 1,200");
  const uint32_t old_generation = bench.model.channel(ch).generation;

  // MEMORY HELD ONCE THE DUMPS FLOW
  bench.run_to(3030);
  env.check(bench.dumps_seen(ch) > 0, "harness: no dump of channel 13 read before sample 3,030");
  env.mem().set_hold(true);

  // TWO EPOCHS OPENED, THEN THE ENABLE CLEARED
  const uint64_t e0 = 12546;
  chb::EpochConfig cfg;
  cfg.first = e0;
  cfg.per_int = 1200 + uint32_t(env.rand(801));
  cfg.num = 0;
  cfg.den = 1;
  const uint64_t e1 = e0 + cfg.per_int;
  bench.set_epochs(cfg, true);
  env.sim().wait_until([&] { return epochs_open(env) == 2; }, 2000, "two epochs open");
  env.wr(CHB_TIME_CTRL, 0);
  bench.model.open_epochs_through(e1);
  bench.model.set_epochs(cfg, false);

  const uint64_t stop = 12571;
  expect_outcome(env, issue(bench, Bench::stop_at(ch, stop)), chb::kAccepted, "stop of channel 13 at 12,571");

  // TAKEOVER START, RETRIED UNTIL THE STOP'S RUN IS CHOSEN
  // The dump queue is full by now, so the stop's run is never chosen while the memory holds. After
  // each refusal the memory is let go for a few cycles so that about one write drains, which
  // moves the runs on one at a time until the stop's run is chosen and waits for room.
  bench.run_to(12587);
  chb::Command again = short_gold_start(bench, ch, 0, 12724, 1);
  unsigned refused = 0;
  uint64_t released = 0;
  const uint64_t bursts_before = env.mem().bursts();
  uint32_t outcome = chb::kState;
  const uint64_t give_up = env.sim().core_cycle() + 60000;
  while (env.sim().core_cycle() < give_up) {
    outcome = issue(bench, again);
    if (outcome != chb::kState) break;
    refused++;
    const uint64_t window = 4 + env.rand(21);
    env.mem().set_hold(false);
    bench.run_cycles(window);
    env.mem().set_hold(true);
    released += window;
  }
  const bool taken_under_hold = outcome == chb::kAccepted;
  const uint64_t judged = bench.now();
  const uint64_t drained = env.mem().bursts() - bursts_before;
  expect_outcome(env, outcome, chb::kAccepted, "start of channel 13 at 12,724 while it is stopping");
  env.check(taken_under_hold, strf("takeover start not accepted while the memory held (%u refusals as state): "
                                   "the stop's run was not seen chosen and waiting for the dump queue",
                                   refused));
  if (taken_under_hold)
    env.note(strf("start accepted under the hold at sample %llu after %u refusals as state, memory let go for %llu "
                  "cycles in all, %llu bursts written meanwhile",
                  (unsigned long long)judged, refused, (unsigned long long)released, (unsigned long long)drained));

  // HOLD KEPT FOR 3,000 CYCLES
  // The epoch state is read during the hold for the log alone. The check is the record.
  const uint64_t release_at = env.sim().core_cycle() + 3000;
  EpochState held = read_epoch_state(env);
  bool early = held.valid && held.done == e0;
  uint64_t early_sample = early ? bench.now() : 0;
  while (env.sim().core_cycle() < release_at) {
    bench.run_cycles(std::min<uint64_t>(500, release_at - env.sim().core_cycle()));
    held = read_epoch_state(env);
    if (!early && held.valid && held.done == e0) {
      early = true;
      early_sample = bench.now();
    }
  }
  if (early)
    env.note(strf("TIME_EPOCH_DONE read %llu at sample %llu with the memory still held", (unsigned long long)e0,
                  (unsigned long long)early_sample));
  else
    env.note(strf("TIME_EPOCH_DONE %s at the end of the hold, %u epochs open",
                  held.valid ? strf("read %llu", (unsigned long long)held.done).c_str() : "without an epoch",
                  held.open));
  env.mem().set_hold(false);

  // Without a takeover under the hold, the start is tried again with the memory free, so that
  // the record of 12,546 is still checked
  unsigned retried = 0;
  for (; outcome == chb::kState && retried < 400; retried++) {
    outcome = issue(bench, again);
    if (outcome == chb::kState) bench.run_cycles(40 + env.rand(81));
  }
  if (retried) env.note(strf("start accepted after %u further tries with the memory free: %s", retried,
                             chb::outcome_name(outcome)));

  bench.run_to(e1 + 800);
  bench.finish();
  env.meas().on_record = forward;

  // THE RECORD OF 12,546
  const Record* record = nullptr;
  for (const Record& r : records)
    if (bench.record_sample(r) == e0) record = &r;
  auto modeled = bench.model.epochs().find(e0);
  env.check(modeled != bench.model.epochs().end() && modeled->second.entry[ch].valid &&
                modeled->second.entry[ch].generation == old_generation,
            "model: no latch of the stopping run at 12,546");
  env.check(record != nullptr, "no epoch record at 12,546");
  if (record && modeled != bench.model.epochs().end()) {
    std::vector<uint64_t> want = chb::epoch_record(modeled->second, record->seq, env.first_index());
    std::string words;
    bool same = true;
    for (size_t k = 2 + 3 * ch; k < 5 + 3 * ch; k++) {
      same = same && record->data[k] == want[k];
      words += strf(" 0x%016llx/0x%016llx", (unsigned long long)want[k], (unsigned long long)record->data[k]);
    }
    env.check(same, strf("epoch 12,546, entry of channel 13 (expected/seen):%s", words.c_str()));
  }
  env.check(bench.epochs_checked() == records.size() && records.size() >= 2,
            strf("%llu of %zu epoch records checked against the model", (unsigned long long)bench.epochs_checked(),
                 records.size()));
  env.check(meas_overruns(env) == 0, strf("TIME_STATUS.meas_overruns %u", meas_overruns(env)));
  env.note(strf("period %u, %zu epoch records, %llu dumps checked", cfg.per_int, records.size(),
                (unsigned long long)bench.dumps_checked()));
}

// Stops across epochs, each followed by a takeover start after the stop, before it or far
// ahead, with the memory held at random so that the stopping runs lag. Every record matches
// the model, and epochs complete on time while a start far ahead is armed.
TB_TEST(takeover_random, seed_takeover_random, true)
{
  Bench bench(env, gen_config(env));
  const int main_count = 4, wide_count = HAS_WIDE ? 2 : 0, count = main_count + wide_count;
  std::vector<int> prns;
  for (int k = 0; k < count; k++) prns.push_back(1 + int(env.rand(32)));
  for (int k = 0; k < main_count; k++) bench.gen.add(satellite(env, prns[k], 46.0));
  for (int k = 0; k < wide_count; k++) bench.add_wide(satellite(env, prns[main_count + k], 46.0));
  bench.bring_up();
  env.wr(CHB_SCHED_MIN_RUN, 8 + uint32_t(env.rand(57)));
  bench.run_to(1500);

  // CHANNELS
  enum Phase { kRunning, kFar, kIdle };
  struct Channel {
    int ch;
    uint32_t stream;
    size_t sat;
    Phase phase;
    uint64_t start;  // main sample of the latest start
  };
  std::vector<Channel> channels;
  while (channels.size() < size_t(count)) {
    int ch = int(env.rand(chb::kChannels));
    bool used = false;
    for (const Channel& c : channels) used = used || c.ch == ch;
    if (used) continue;
    int k = int(channels.size());
    bool wide = k >= main_count;
    channels.push_back({ch, wide ? uint32_t(chb::kStreamWide) : uint32_t(k % NUM_STREAMS),
                        size_t(wide ? k - main_count : k), kIdle, 0});
    bench.config_ca(ch, prns[k]);
  }
  auto own = [](const Channel& c, uint64_t main) { return c.stream == uint32_t(chb::kStreamWide) ? 2 * main : main; };
  auto start_near = [&](Channel& c, uint64_t at) {
    chb::Command cmd = short_gold_start(bench, c.ch, c.sat, own(c, at), 1 + uint32_t(env.rand(3)), c.stream);
    uint32_t outcome = issue(bench, cmd);
    expect_outcome(env, outcome, chb::kAccepted, strf("start of channel %d", c.ch).c_str());
    if (outcome == chb::kAccepted) {
      c.phase = kRunning;
      c.start = at;
    }
  };
  for (Channel& c : channels) start_near(c, bench.now() + 300 + env.rand(400));

  chb::EpochConfig cfg;
  cfg.first = bench.now() + 2500;
  cfg.per_int = 1200 + uint32_t(env.rand(801));
  cfg.den = 1 + uint32_t(env.rand(7));
  cfg.num = uint32_t(env.rand(cfg.den));
  bench.set_epochs(cfg, true);
  auto epoch_after = [&](uint64_t sample) {
    chb::EpochStepper step(cfg);
    while (step.sample() <= sample) step.next();
    return step.sample();
  };
  auto epoch_before = [&](uint64_t sample) {
    chb::EpochStepper step(cfg);
    uint64_t last = 0;
    while (step.sample() <= sample) {
      last = step.sample();
      step.next();
    }
    return last;
  };

  // Epochs behind the pins by a margin have completed once the memory has been free a while
  uint64_t free_since = env.sim().core_cycle();
  unsigned on_time_checks = 0, far_checks = 0;
  auto check_on_time = [&]() {
    if (env.sim().core_cycle() < free_since + 8000 || bench.now() < cfg.first + 2500) return;
    uint64_t due = epoch_before(bench.now() - 2500);
    EpochState state = read_epoch_state(env);
    bool far = false;
    for (const Channel& c : channels) far = far || c.phase == kFar;
    env.check(state.valid && state.done >= due,
              strf("sample %llu: last completed epoch %llu (%s), epoch %llu due%s", (unsigned long long)bench.now(),
                   (unsigned long long)state.done, state.valid ? "valid" : "none", (unsigned long long)due,
                   far ? ", a start far ahead armed" : ""));
    env.check(state.overruns == 0, strf("TIME_STATUS.meas_overruns %u", state.overruns));
    on_time_checks++;
    far_checks += far;
  };
  auto run_checked = [&](uint64_t until) {
    while (bench.now() < until) {
      bench.run_to(std::min(until, bench.now() + 400));
      check_on_time();
    }
  };

  // ROUNDS
  std::array<unsigned, 3> placed{};
  unsigned cancels = 0, takeovers = 0;
  for (int round = 0; round < 14; round++) {
    Channel& c = channels[env.rand(channels.size())];
    if (c.phase == kFar && c.start < bench.now() + 3 * cfg.per_int) c.phase = kRunning;
    if (c.phase == kFar) {
      // Cancelled after an epoch or more, then started near
      run_checked(bench.now() + cfg.per_int + env.rand(cfg.per_int));
      expect_outcome(env, issue(bench, cancel_command(c.ch)), chb::kAccepted,
                     strf("cancel of the start far ahead on channel %d", c.ch).c_str());
      cancels++;
      c.phase = kIdle;
    }
    if (c.phase == kIdle) {
      start_near(c, bench.now() + 300 + env.rand(600));
      continue;
    }

    // A stop just after an epoch that the run crosses, once the start's first run is chosen
    run_checked(c.start + 1200);
    uint64_t e = epoch_after(bench.now() + 400);
    uint64_t stop = e + 1 + env.rand(400);
    uint32_t outcome = issue(bench, Bench::stop_at(c.ch, own(c, stop)));
    if (outcome != chb::kAccepted) {
      env.note(strf("round %d: stop of channel %d at %llu refused (%s)", round, c.ch, (unsigned long long)stop,
                    chb::outcome_name(outcome)));
      continue;
    }

    // The memory held across the epoch, so the stopping run lags
    bool held = env.rand(3) != 0;
    run_checked(e - 200 - env.rand(300));
    if (held) env.mem().set_hold(true);
    bench.run_to(stop + 16 + env.rand(200));

    // Placement of the new start, judged once the stop's run is chosen
    int place = int(env.rand(3));
    chb::Command cmd;
    uint32_t tries = 0;
    for (outcome = chb::kState; outcome == chb::kState && tries < 600; tries++) {
      uint64_t at;
      EpochState state = read_epoch_state(env);
      uint64_t writer = env.ring_wr_word();
      uint64_t oldest = 16 * (writer > 4096 - 200 ? writer - (4096 - 200) : 0);
      uint64_t floor = std::max(oldest, state.valid ? state.done + 1 : 0);
      if (place == 1 && floor + 16 < stop)
        at = floor + env.rand(stop - floor);
      else if (place == 2)
        at = bench.now() + uint64_t(6 + env.rand(15)) * cfg.per_int;
      else {
        place = 0;
        at = std::max(stop, bench.now()) + 16 + env.rand(1500);
      }
      cmd = short_gold_start(bench, c.ch, c.sat, own(c, at) + (c.stream == uint32_t(chb::kStreamWide) ? env.rand(2) : 0),
                             1 + uint32_t(env.rand(3)), c.stream);
      outcome = issue(bench, cmd);
      if (outcome == chb::kState) bench.run_cycles(40 + env.rand(81));
      if (outcome == chb::kStartEpoch && place == 1) {
        place = 0;
        outcome = chb::kState;
      }
      if (outcome == chb::kAccepted) c.start = at;
    }
    if (held) {
      bench.run_cycles(env.rand(3000));
      env.mem().set_hold(false);
      free_since = env.sim().core_cycle();
    }
    expect_outcome(env, outcome, chb::kAccepted, strf("round %d: takeover start of channel %d (%u tries)", round,
                                                      c.ch, tries).c_str());
    if (outcome != chb::kAccepted) {
      c.phase = kIdle;
      continue;
    }
    takeovers++;
    placed[place]++;
    c.phase = place == 2 ? kFar : kRunning;
    if (env.rand(4) == 0) {
      outcome = issue(bench, cancel_command(c.ch));
      if (outcome == chb::kAccepted) {
        cancels++;
        c.phase = kIdle;
      }
    }
    env.note(strf("round %d: channel %d stream %u stopped at %llu after the epoch at %llu, %s, start at %llu%s%s",
                  round, c.ch, c.stream, (unsigned long long)stop, (unsigned long long)e,
                  held ? "memory held" : "memory free",
                  (unsigned long long)c.start, place == 0 ? " after the stop" : place == 1 ? " before the stop" : " far ahead",
                  c.phase == kIdle ? ", cancelled" : ""));
    run_checked(bench.now() + 200 + env.rand(cfg.per_int));
  }

  // Far starts are cancelled before the closing stops, which they would meet in the slot
  for (int k = 0; k < 3; k++) run_checked(bench.now() + cfg.per_int);
  for (Channel& c : channels)
    if (c.phase == kFar && c.start > bench.now() + cfg.per_int)
      expect_outcome(env, issue(bench, cancel_command(c.ch)), chb::kAccepted,
                     strf("cancel of the start far ahead on channel %d", c.ch).c_str());
  run_checked(bench.now() + 1000);
  bench.finish();

  env.check(!(env.rd(CHB_IRQ_STATUS) & CHB_IRQ_EPOCH_LOST), "IRQ_STATUS.epoch_lost set");
  env.check(meas_overruns(env) == 0, strf("TIME_STATUS.meas_overruns %u", meas_overruns(env)));
  env.check(takeovers >= 6 && on_time_checks > 0,
            strf("%u takeovers, %u on-time checks", takeovers, on_time_checks));
  env.note(strf("%u takeovers (%u after the stop, %u before it, %u far ahead), %u cancels, %u on-time checks (%u with "
                "a start far ahead), %llu epoch records and %llu dumps checked", takeovers, placed[0], placed[1],
                placed[2], cancels, on_time_checks, far_checks, (unsigned long long)bench.epochs_checked(),
                (unsigned long long)bench.dumps_checked()));
}

// EPOCHS FAR AHEAD

namespace {

constexpr uint64_t FAR_WATCH = 320;   // samples each far setting is polled
constexpr uint32_t FAR_CODE = 64;     // chips
constexpr int FAR_MAIN = 3;
constexpr int FAR_WIDE_FIRST = 2;
constexpr int FAR_WIDE_MOST = 30;
constexpr int FAR_WIDE_BASE = 16;     // channel of the first wide start

}  // namespace

// EPOCH_FIRST 2^45 samples or more ahead of the live index waits unopened and without an
// overrun, also where 2E modulo 2^48 falls just ahead of the wide channels. Near settings then
// give records as the model's, wide entries at 2E included, and epochs inside the window open.
TB_TEST(epoch_far_ahead, seed_epoch_far_ahead, true)
{
  Bench bench(env, gen_config(env));
  const int wide_first = HAS_WIDE ? FAR_WIDE_FIRST : 0, wide_most = HAS_WIDE ? FAR_WIDE_MOST : 0;
  for (int k = 0; k < FAR_MAIN; k++) bench.gen.add(satellite(env, 3 + 7 * k, 46.0));
  for (int k = 0; k < 2 && HAS_WIDE; k++) bench.add_wide(satellite(env, 6 + 13 * k, 46.0));
  std::vector<uint64_t> seen;
  std::vector<unsigned> entries;
  auto forward = env.meas().on_record;
  env.meas().on_record = [&](const Record& record) {
    if (record.type == CHB_REC_EPOCH) {
      seen.push_back(bench.record_sample(record));
      entries.push_back(chb_rec_info(record.data[0]));
    }
    forward(record);
  };
  bench.bring_up();
  bench.run_to(2000);
  env.wr(CHB_IRQ_STATUS, CHB_IRQ_EPOCH_LOST);

  // CHANNELS
  auto start = [&](int ch, bool wide, int sat, uint64_t at) {
    bench.config_ca(ch, wide ? 6 + 13 * (sat % 2) : 3 + 7 * sat);
    chb::Command cmd = wide ? bench.start_for(ch, size_t(sat % 2), at, 1, chb::kStreamWide)
                            : bench.start_for(ch, size_t(sat), at, 1, uint32_t(ch % NUM_STREAMS));
    cmd.code_len = FAR_CODE;
    cmd.code_phase %= uint64_t(FAR_CODE) << 32;
    expect_outcome(env, issue(bench, cmd), chb::kAccepted, strf("start of channel %d", ch).c_str());
  };
  uint64_t begin = bench.now() + 800;
  for (int k = 0; k < FAR_MAIN; k++) start(k, false, k, begin + env.rand(200));
  for (int k = 0; k < wide_first; k++) start(FAR_WIDE_BASE + k, true, k, 2 * (begin + env.rand(200)) + env.rand(2));
  bench.run_to(begin + 400);

  // FAR SETTINGS
  // Epochs inside the window never complete in this run, and they stay open
  unsigned inside = 0;
  uint32_t overruns = meas_overruns(env);
  auto far = [&](uint64_t first, const std::string& label) {
    size_t records = seen.size();
    chb::EpochConfig cfg;
    cfg.first = first;
    cfg.per_int = 1u << 26;  // the second epoch stays outside the window
    cfg.num = 0;
    cfg.den = 1;
    uint64_t writer = env.ring_wr_word();
    bench.set_epochs(cfg, true);
    unsigned waiting = 0, open_polls = 0, wrong = 0;
    std::string what;
    for (uint64_t end = bench.now() + FAR_WATCH; bench.now() < end; bench.run_to(bench.now() + 24)) {
      uint64_t before = env.ring_wr_word();
      unsigned open = epochs_open(env);
      uint64_t after = env.ring_wr_word();
      // Allow two words for the opening to show
      bool outside = !bench.model.next_epoch_may_open(after);
      bool within = bench.model.next_epoch_may_open((before - 2) & chb::kWordMask);
      if (!outside && !within) continue;
      unsigned want = inside + (within ? 1 : 0);
      (within ? open_polls : waiting)++;
      if (open != want && wrong++ == 0)
        what = strf("%u open with the writer at word %llu to %llu, expected %u", open, (unsigned long long)before,
                    (unsigned long long)after, want);
    }
    uint64_t cleared = env.ring_wr_word();
    env.wr(CHB_TIME_CTRL, env.rd(CHB_TIME_CTRL) & ~CHB_TIME_CTRL_EPOCH_EN);
    if (bench.model.next_epoch_may_open(cleared)) {
      bench.model.open_epochs_through(cfg.first);
      inside++;
    }
    bench.model.set_epochs(cfg, false);

    uint64_t words = (cfg.first / 16 - writer) & chb::kWordMask;
    uint64_t latch = (2 * env.index_of(cfg.first)) & chb::kIndexMask;
    env.check(wrong == 0, strf("%s: TIME_STATUS wrong in %u of %u polls, first %s", label.c_str(), wrong,
                               waiting + open_polls, what.c_str()));
    env.check(seen.size() == records, strf("%s: %zu epoch records", label.c_str(), seen.size() - records));
    uint32_t now_overruns = meas_overruns(env);
    env.check(now_overruns == overruns, strf("%s: TIME_STATUS.meas_overruns went from %u to %u", label.c_str(),
                                             overruns, now_overruns));
    overruns = now_overruns;
    env.check(!(env.rd(CHB_IRQ_STATUS) & CHB_IRQ_EPOCH_LOST), strf("%s: IRQ_STATUS.epoch_lost set", label.c_str()));
    env.wr(CHB_IRQ_STATUS, CHB_IRQ_EPOCH_LOST);
    env.note(strf("%s: EPOCH_FIRST 0x%012llx, %llu words after the writer at the enable, 2E 0x%012llx; %u polls "
                  "waiting, %u open", label.c_str(), (unsigned long long)env.index_of(cfg.first),
                  (unsigned long long)words, (unsigned long long)latch, waiting, open_polls));
  };

  // 2E behind the wide writer by gap wide samples, so that the wide channels, which trail the
  // writer, are about to run it. The main epoch then lies just under 2^47 ahead.
  auto behind_wide_writer = [&](uint64_t gap) {
    uint64_t wide_writer = 16 * env.ring2_wr_word();
    return (wide_writer - gap) / 2 + (uint64_t(1) << 47);
  };
  const uint64_t half = uint64_t(1) << 47;
  auto far_round = [&](int wide_count, const std::vector<uint64_t>& gaps) {
    std::string channels = strf("%d main, %d wide channels", FAR_MAIN, wide_count);
    if (HAS_WIDE)
      for (uint64_t gap : gaps) far(behind_wide_writer(gap), strf("2E %llu wide samples behind the wide writer, %s",
                                                                  (unsigned long long)gap, channels.c_str()));
    far(bench.now() + half - 2000, "2^47 - 2000 ahead, " + channels);
    far(bench.now() + (uint64_t(1) << 46) + 100, "2^46 + 100 ahead, " + channels);
  };
  far_round(wide_first, {64, 160, 32});

  // The further wide channels start in the past and catch up through the far rounds
  if (HAS_WIDE) {
    uint64_t past = 2 * bench.now() - 2000;
    for (int k = wide_first; k < wide_most; k++) start(FAR_WIDE_BASE + k, true, k, past - env.rand(3000));
    bench.run_to(bench.now() + 200);
    far_round(wide_most, {320, 64, 640});
  }

  // NEAR SETTINGS
  const int active = FAR_MAIN + wide_most;
  size_t far_records = seen.size();
  chb::EpochConfig near = epochs_every(env, bench.now() + 600 + env.rand(300), 0.012);
  bench.set_epochs(near, true);
  bench.run_to(chb::EpochStepper::sample_of(near, 3) + 200);
  env.wr(CHB_TIME_CTRL, env.rd(CHB_TIME_CTRL) & ~CHB_TIME_CTRL_EPOCH_EN);
  EpochState state = read_epoch_state(env);
  for (int tries = 0; state.open > inside && tries < 200; tries++) {
    bench.run_to(bench.now() + 64);
    state = read_epoch_state(env);
  }
  env.check(state.open == inside, strf("%u epochs open 12,800 samples after the near settings were cleared",
                                       state.open));
  bench.run_cycles(4000);
  size_t near_records = seen.size() - far_records;
  if (near_records) bench.model.open_epochs_through(seen.back());
  bench.model.set_epochs(near, false);
  env.check(near_records >= 4, strf("%zu records of the near settings", near_records));
  for (size_t k = far_records; k < seen.size(); k++) {
    env.check(seen[k] == chb::EpochStepper::sample_of(near, k - far_records),
              strf("record %zu at %llu, near epoch %zu is at %llu", k, (unsigned long long)seen[k], k - far_records,
                   (unsigned long long)chb::EpochStepper::sample_of(near, k - far_records)));
    env.check(entries[k] == unsigned(active),
              strf("epoch %llu: %u valid entries, %d channels active", (unsigned long long)seen[k], entries[k], active));
  }

  // INSIDE THE WINDOW
  // These open and stay open, so that no later epoch of the run could open: they come last
  far(bench.now() + chb::kAheadWindow + 64, "2^45 + 64 ahead");
  bench.run_to(bench.now() + 200);
  far(bench.now() + chb::kAheadWindow - 64, "2^45 - 64 ahead");
  env.check(epochs_open(env) == 2, strf("TIME_STATUS shows %u open epochs after both epochs inside the window",
                                        epochs_open(env)));

  bench.finish();
  env.meas().on_record = forward;
  env.check(bench.epochs_checked() == seen.size(), strf("%llu of %zu epoch records checked against the model",
                                                        (unsigned long long)bench.epochs_checked(), seen.size()));
  env.note(strf("%zu near epoch records, %llu dumps checked", near_records, (unsigned long long)bench.dumps_checked()));
}
