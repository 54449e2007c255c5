#include "tb_common.h"

using namespace tb;

namespace {

constexpr uint64_t seed_refused_reasons = 0x2EF0'0101;
constexpr uint64_t seed_overrun_lagging = 0x0F10'0102;
constexpr uint64_t seed_ring_fill = 0xF111'0103;
constexpr uint64_t seed_axi_errors = 0xAE22'0104;
constexpr uint64_t seed_meas_overrun = 0x3E0F'0105;

uint32_t expect_refusal(Bench& bench, const chb::Command& cmd, uint32_t want, const char* what)
{
  Env& env = bench.env;
  env.wr(CHB_IRQ_STATUS, CHB_IRQ_CMD_REFUSED);
  env.wr(chb_ch_reg(cmd.channel, CHB_CH_STATUS), CHB_CH_STATUS_REFUSED_MASK << CHB_CH_STATUS_REFUSED_SHIFT);
  uint32_t outcome = issue(bench, cmd);
  expect_outcome(env, outcome, want, what);
  if (outcome == chb::kAccepted) return outcome;
  uint32_t status = env.rd(chb_ch_reg(cmd.channel, CHB_CH_STATUS));
  env.check(status & chb_ch_status_refused(outcome),
            strf("%s: CH_STATUS 0x%08x lacks refusal bit of reason %u", what, status, outcome));
  env.check(env.rd(CHB_IRQ_STATUS) & CHB_IRQ_CMD_REFUSED, strf("%s: IRQ_STATUS.cmd_refused not set", what));
  uint32_t refused = env.rd(cmd.channel < 32 ? CHB_REFUSED_LO : CHB_REFUSED_HI);
  env.check((refused >> (cmd.channel % 32)) & 1, strf("%s: REFUSED register lacks channel %d", what, cmd.channel));
  env.wr(chb_ch_reg(cmd.channel, CHB_CH_STATUS), CHB_CH_STATUS_REFUSED_MASK << CHB_CH_STATUS_REFUSED_SHIFT);
  env.check(!(env.rd(chb_ch_reg(cmd.channel, CHB_CH_STATUS)) &
              (CHB_CH_STATUS_REFUSED_MASK << CHB_CH_STATUS_REFUSED_SHIFT)),
            strf("%s: refusal bits not cleared by writing 1", what));
  return outcome;
}

}  // namespace

// REFUSED COMMANDS

TB_TEST(refused_reasons, seed_refused_reasons, true)
{
  Bench bench(env, gen_config(env));
  bench.gen.add(satellite(env, 6, 46.0));
  // Loop records come from the loop-owned channel used for the owner case
  bench.expect.allow_loop = true;
  bench.bring_up();
  bench.run_to(16 * 4600);  // the ring has wrapped
  for (int ch = 0; ch < 8; ch++) bench.config_ca(ch, 6);

  // range
  uint64_t ahead = bench.now() + 40000;
  chb::Command bad = bench.start_for(1, 0, ahead, 1);
  bad.code_rate = (1u << 30) + 1;
  expect_refusal(bench, bad, chb::kRange, "code rate above 2^30");
  bad = bench.start_for(1, 0, ahead, 1);
  bad.code_len = 63;
  bad.code_phase = 0;
  expect_refusal(bench, bad, chb::kRange, "code length 63");
  bad = bench.start_for(1, 0, ahead, 1);
  bad.code_phase = uint64_t(1023) << 32;
  expect_refusal(bench, bad, chb::kRange, "code phase at L");
  bad.code_phase = 0;
  bad.int_len = 0;
  expect_refusal(bench, bad, chb::kRange, "int_len 0");
  bad.int_len = 21;
  expect_refusal(bench, bad, chb::kRange, "int_len 21");
  bad = bench.start_for(1, 0, ahead, 1);
  bad.sec_len = 4;
  bad.sec_index = 4;
  if (expect_refusal(bench, bad, chb::kRange, "secondary index at SL") == chb::kAccepted)
    issue(bench, cancel_command(1));  // keep the wrongly accepted start from running

  // stream
  if (NUM_STREAMS == 1) {
    bad = bench.start_for(1, 0, ahead, 1, 1);
    expect_refusal(bench, bad, chb::kStream, "stream 1 in a one-stream build");
  }

  // state on an idle channel
  expect_refusal(bench, Bench::stop_at(2, ahead), chb::kState, "stop of an idle channel");
  expect_refusal(bench, bench.update_for(2, 0, ahead), chb::kState, "update of an idle channel");
  expect_refusal(bench, cancel_command(2), chb::kState, "cancel with nothing pending");

  // start_old
  uint64_t wr = env.ring_wr_word();
  expect_refusal(bench, bench.start_for(3, 0, 16 * (wr - 4096 + chb::kStartOldWords) - 3000, 1), chb::kStartOld, "start older than the ring");

  // Armed channel: slot, order, queue and cancel
  uint64_t armed_at = bench.now() + 60000;
  bench.hold(armed_at);
  expect_outcome(env, issue(bench, bench.start_for(4, 0, armed_at, 1)), chb::kAccepted, "start");
  expect_refusal(bench, bench.start_for(4, 0, armed_at + 100, 1), chb::kState, "start of an armed channel");
  expect_refusal(bench, Bench::stop_at(4, armed_at + 200), chb::kSlotFull, "stop with the start still in the slot");
  expect_refusal(bench, bench.update_for(4, 0, armed_at - 10), chb::kOrder, "update before the pending start");
  expect_outcome(env, issue(bench, bench.update_for(4, 0, armed_at + 1000)), chb::kAccepted, "first update");
  expect_refusal(bench, bench.update_for(4, 0, armed_at + 500), chb::kOrder, "update before a queued update");
  expect_outcome(env, issue(bench, bench.update_for(4, 0, armed_at + 2000)), chb::kAccepted, "second update");
  expect_refusal(bench, bench.update_for(4, 0, armed_at + 3000), chb::kQueueFull, "third update");
  expect_refusal(bench, Bench::stop_at(4, armed_at), chb::kSlotFull, "second control command");
  expect_outcome(env, issue(bench, cancel_command(4)), chb::kAccepted, "cancel of the pending start");
  env.check(ch_state(env, 4) == CHB_CH_STATE_IDLE, "cancelled channel not idle");
  bench.release(armed_at);

  // Active channel: pending stop, order against it, late
  uint64_t start = bench.now() + 3000;
  expect_outcome(env, issue(bench, bench.start_for(5, 0, start, 1)), chb::kAccepted, "start");
  bench.run_to(start + 20000);
  expect_refusal(bench, bench.update_for(5, 0, bench.now() - 6000), chb::kLate, "update behind the scheduled-through index");
  uint64_t stop = bench.now() + 30000;
  bench.hold(stop - 10000);
  expect_outcome(env, issue(bench, bench.update_for(5, 0, stop - 10000)), chb::kAccepted, "update before the stop");
  uint32_t discarded = 0;
  expect_outcome(env, issue(bench, bench.update_for(5, 0, stop + 5000)), chb::kAccepted, "update after the stop sample");
  expect_outcome(env, issue(bench, Bench::stop_at(5, stop), &discarded), chb::kAccepted, "stop");
  env.check(discarded == 1, strf("stop discarded %u updates, expected 1", discarded));
  expect_refusal(bench, bench.update_for(5, 0, stop + 100), chb::kOrder, "update after a pending stop");
  expect_refusal(bench, bench.update_for(5, 0, stop - 20000), chb::kOrder, "update before a queued update");
  bench.release(stop - 10000);

  // start_epoch
  bench.hold(bench.now());
  bench.set_epochs([&] {
    chb::EpochConfig cfg;
    cfg.first = bench.now() + 2000;
    cfg.per_int = 20000;
    cfg.num = 0;
    cfg.den = 1;
    return cfg;
  }(), true);
  bench.release_all();
  env.sim().wait_until([&] { return !(env.rd(CHB_TIME_STATUS) & CHB_TIME_STATUS_NO_EPOCH); }, 400000,
                       "a completed epoch");
  uint64_t done = env.rd48(CHB_TIME_EPOCH_DONE_LO, CHB_TIME_EPOCH_DONE_HI);
  expect_refusal(bench, bench.start_for(6, 0, done, 1), chb::kStartEpoch, "start at the last completed epoch");

  // owner, default build only
  if (NUM_STREAMS == 2) {
    chb::ChannelConfig cfg;
    cfg.set_gps_ca(6);
    cfg.owner = 1;
    bench.config_channel(7, cfg);
    uint64_t at = bench.now() + 3000;
    expect_outcome(env, issue(bench, bench.start_for(7, 0, at, 2)), chb::kAccepted, "start of a loop-owned channel");
    expect_refusal(bench, bench.update_for(7, 0, at + 20000), chb::kOwner, "host update of a loop-owned channel");
    bench.run_to(at + 2000);
    expect_outcome(env, issue(bench, Bench::stop_at(7, at + 30000)), chb::kAccepted, "host stop of a loop-owned channel");
    bench.expect.dumps = false;  // the loop engine changes its rates
  }

  // stream: front end stopped
  bench.run_to(bench.now() + 40000);
  bench.finish();
  env.fe_stop();
  bench.note_break();
  env.sim().wait_until([&] { return !(env.rd(CHB_STATUS) & CHB_STATUS_FE_RUNNING); }, 20000, "front end stopped");
  expect_refusal(bench, bench.start_for(1, 0, bench.now() + 3000, 1), chb::kStream, "start with the front end stopped");
}

// OVERRUNS

TB_TEST(overrun_lagging, seed_overrun_lagging, true)
{
  const int count = 64;
  Bench bench(env, gen_config(env));
  for (int k = 0; k < 4; k++) bench.gen.add(satellite(env, 20 + k, 45.0));
  bench.bring_up();
  bench.run_to(16 * 4400);
  for (int ch = 0; ch < count; ch++) bench.config_ca(ch, 20 + ch % 4);

  // Channel 0 starts at the oldest sample that the start rule accepts, the others now.
  // The model waits at that sample until the overruns are known.
  uint64_t wr = env.ring_wr_word();
  uint64_t oldest = 16 * (wr - 4096 + chb::kStartOldWords) + 16;
  bench.hold(oldest);
  uint32_t outcome = issue(bench, bench.start_for(0, 0, oldest, 1));
  env.check(outcome == chb::kAccepted || outcome == chb::kStartOld, strf("oldest start: outcome %u", outcome));
  env.note(strf("start at the oldest sample: outcome %u (%s)", outcome, chb::outcome_name(outcome)));
  for (int ch = 1; ch < count; ch++)
    expect_outcome(env, issue(bench, bench.start_for(ch, ch % 4, bench.now() + 2000, 1, ch % NUM_STREAMS)),
                   chb::kAccepted, "start");
  bench.run_to(bench.now() + 20000);

  // Dumps held on the memory port fill the dump queue and stop the
  // correlator, until the ring wraps past every channel
  env.mem().set_hold(true);
  bench.run_to(bench.now() + 16 * 4096 * 2);
  env.mem().set_hold(false);
  bench.run_cycles(100000);

  unsigned overrun = 0;
  for (int ch = 0; ch < count; ch++) {
    uint32_t status = env.rd(chb_ch_reg(ch, CHB_CH_STATUS));
    if (!(status & CHB_CH_STATUS_OVERRUN)) continue;
    overrun++;
    env.check((status & CHB_CH_STATUS_STATE_MASK) == CHB_CH_STATE_IDLE,
              strf("channel %d flagged overrun but not idle", ch));
    // The open integration after the last dump is lost with the channel
    auto& dumps = bench.design_dumps(ch);
    uint64_t last = dumps.empty() ? bench.track(ch).start_sample() - 1 : dumps.back().data[1] & chb::kIndexMask;
    bench.forget_channel(ch, last);
  }
  // Channel 0 may have been refused as start_old while the command was written
  unsigned started = unsigned(count) - (outcome == chb::kAccepted ? 0u : 1u);
  env.check(overrun == started, strf("%u of %u started channels stopped by overrun", overrun, started));
  env.check(env.rd(CHB_IRQ_STATUS) & CHB_IRQ_CHAN_OVERRUN, "IRQ_STATUS.chan_overrun not set");
  env.note(strf("RING_OVERRUNS %u", env.rd(CHB_RING_OVERRUNS)));
  bench.release(oldest);
  bench.finish();
  env.note(strf("%llu dumps checked before the overruns", (unsigned long long)bench.dumps_checked()));
}

// MEMORY RING FULL

TB_TEST(ring_fill, seed_ring_fill, true)
{
  Bench bench(env, gen_config(env));
  for (int k = 0; k < 8; k++) bench.gen.add(satellite(env, 1 + k, 45.0));
  bench.expect.allow_gaps = true;
  bench.bring_up(12, 16);  // 4 KiB tracking ring: 51 dump records
  bench.run_to(5000);
  uint64_t start = bench.now() + 8000;
  bench.hold(start);
  // A C/A code truncated at 64 chips closes a period every 4,096 samples
  const uint32_t length = 64;
  for (int ch = 0; ch < 32; ch++) {
    bench.config_ca(ch, 1 + ch % 8);
    chb::Command cmd = bench.start_for(ch, ch % 8, start + env.rand(200), 1, ch % NUM_STREAMS);
    cmd.code_len = length;
    cmd.code_phase %= uint64_t(length) << 32;
    expect_outcome(env, issue(bench, cmd), chb::kAccepted, "start");
  }
  bench.release(start);
  bench.run_to(start + 5000);

  // Two code periods unread give every channel two dumps, 64 records against 51 slots
  env.wr(CHB_IRQ_STATUS, CHB_IRQ_RING_DROP);
  bench.pause_reading(true);
  bench.run_to(bench.now() + 8200);
  bench.pause_reading(false);
  bench.run_to(bench.now() + 5000);
  bench.finish();

  uint32_t drops = env.rd(CHB_RING_TRK + CHB_RING_DROPS);
  uint32_t status = env.rd(CHB_RING_TRK + CHB_RING_STATUS);
  env.check(drops > 0 && drops == env.trk().gaps(),
            strf("RING_DROPS %u, sequence gaps %llu", drops, (unsigned long long)env.trk().gaps()));
  env.check(status & CHB_RING_STATUS_DROPPED, "RING_STATUS.dropped not set");
  env.check(env.rd(CHB_IRQ_STATUS) & CHB_IRQ_RING_DROP, "IRQ_STATUS.ring_drop not set");
  env.check(bench.dumps_skipped() == drops, strf("%llu model dumps unmatched for %u drops",
                                                  (unsigned long long)bench.dumps_skipped(), drops));
  env.note(strf("%u records dropped, %llu dumps checked", drops, (unsigned long long)bench.dumps_checked()));
}

// ERROR RESPONSES

TB_TEST(axi_errors, seed_axi_errors, true)
{
  Bench bench(env, gen_config(env));
  for (int k = 0; k < 4; k++) bench.gen.add(satellite(env, 26 + k, 45.0));
  bench.expect.allow_markers = true;
  bench.expect.allow_gaps = true;
  bench.bring_up(16, 16);
  uint32_t size = env.trk().size();
  uint64_t base = env.trk().base();

  // Record r of the tracking ring sits at 80 r while only dumps are written
  struct Target {
    unsigned record, beat, resp;
    bool fail_marker;
    int state;  // 0 waiting for the record, 1 waiting for its marker, 2 done
  };
  std::vector<Target> targets;
  for (unsigned beat = 0; beat < 10; beat++) {
    targets.push_back(Target{3 + 2 * beat, beat, RESP_SLVERR, false, 0});
    targets.push_back(Target{24 + 2 * beat, beat, RESP_DECERR, false, 0});
  }
  targets.push_back(Target{46, 3, RESP_SLVERR, true, 0});
  bool frozen_injected = false;
  env.mem().inject = [&](const Burst& burst) -> unsigned {
    if (frozen_injected) return RESP_OKAY;
    for (auto& target : targets) {
      uint64_t header = base + (80ull * target.record) % size;
      uint64_t beat = base + (80ull * target.record + 8ull * target.beat) % size;
      bool covers_beat = beat >= burst.addr && beat < burst.addr + 8ull * burst.beats;
      bool covers_header = header >= burst.addr && header < burst.addr + 8ull * burst.beats;
      if (target.state == 0 && covers_beat) {
        target.state = 1;
        return target.resp;
      }
      if (target.state == 1 && covers_header && burst.beats == 1) {
        target.state = 2;
        if (target.fail_marker) {
          frozen_injected = true;
          return target.resp ^ 1;  // the other error kind
        }
        return RESP_OKAY;
      }
    }
    return RESP_OKAY;
  };

  bench.run_to(5000);
  uint64_t start = bench.now() + 6000;
  bench.hold(start);
  for (int ch = 0; ch < 32; ch++) {
    bench.config_ca(ch, 26 + ch % 4);
    expect_outcome(env, issue(bench, bench.start_for(ch, ch % 4, start + env.rand(100), 1, ch % NUM_STREAMS)),
                   chb::kAccepted, "start");
  }
  bench.release(start);
  while (!frozen_injected && bench.now() < start + 16 * 4096 * 4) bench.run_cycles(5000);
  env.check(frozen_injected, "the record chosen for the freezing error was never written");
  bench.run_cycles(50000);

  uint32_t status = env.rd(CHB_RING_TRK + CHB_RING_STATUS);
  env.check(status & CHB_RING_STATUS_AXI_ERROR, "RING_STATUS.axi_error not set");
  env.check(status & CHB_RING_STATUS_FATAL, "RING_STATUS.fatal not set after the marker failed");
  uint32_t irq = env.rd(CHB_IRQ_STATUS);
  env.check((irq & CHB_IRQ_AXI_ERROR) && (irq & CHB_IRQ_RING_FATAL), strf("IRQ_STATUS 0x%08x lacks axi_error or ring_fatal", irq));
  uint32_t wr_frozen = env.rd(CHB_RING_TRK + CHB_RING_WR);
  uint32_t drops_before = env.rd(CHB_RING_TRK + CHB_RING_DROPS);
  bench.run_cycles(100000);
  env.check(env.rd(CHB_RING_TRK + CHB_RING_WR) == wr_frozen, "RING_WR moved after the ring froze");
  env.check(env.rd(CHB_RING_TRK + CHB_RING_DROPS) > drops_before, "records not dropped while frozen");

  // Every marker replaces its record in place
  unsigned seen = 0;
  for (const Record& marker : bench.markers()) {
    seen++;
    env.check(marker.words == 10 && chb_rec_info(marker.data[0]) == CHB_REC_DUMP &&
                  marker.offset % 80 == 0,
              strf("marker at 0x%x: header 0x%016llx", marker.offset, (unsigned long long)marker.data[0]));
  }
  env.check(seen == 20, strf("%u lost-record markers for 20 failed records", seen));

  // Disable and enable clear the freeze
  env.trk().enable(false);
  env.trk().enable(true);
  env.check(!(env.rd(CHB_RING_TRK + CHB_RING_STATUS) & CHB_RING_STATUS_FATAL), "fatal survives a re-enable");
  env.check(env.rd(CHB_RING_TRK + CHB_RING_DROPS) == 0, "RING_DROPS survives a re-enable");
  uint64_t records = env.trk().records();
  bench.run_cycles(400000);
  env.check(env.trk().records() > records + 10,
            strf("%llu records in 1 ms after the ring was enabled again", (unsigned long long)(env.trk().records() - records)));
  bench.finish();
  env.note(strf("%u markers, %llu dumps checked", seen, (unsigned long long)bench.dumps_checked()));
}

// MEASUREMENT OVERRUN

TB_TEST(meas_overrun, seed_meas_overrun, true)
{
  Bench bench(env, gen_config(env));
  for (int k = 0; k < 4; k++) bench.gen.add(satellite(env, 14 + k, 45.0));
  bench.expect.allow_gaps = true;
  bench.bring_up();
  bench.run_to(5000);
  uint64_t start = bench.now() + 4000;
  bench.hold(start);
  for (int ch = 0; ch < 4; ch++) {
    bench.config_ca(ch, 14 + ch);
    expect_outcome(env, issue(bench, bench.start_for(ch, ch, start + 50 * ch, 1)), chb::kAccepted, "start");
  }
  chb::EpochConfig cfg;
  cfg.first = start + 3000;
  cfg.per_int = 320;
  cfg.num = 0;
  cfg.den = 1;
  bench.set_epochs(cfg, true);
  bench.release(start);
  bench.run_to(start + 10000);

  // Dumps held on the memory port stop the correlator, so epochs cannot complete
  env.wr(CHB_IRQ_STATUS, CHB_IRQ_EPOCH_LOST | CHB_IRQ_TMARK_LOST);
  env.mem().set_hold(true);
  bench.run_cycles(60000);
  env.mem().set_hold(false);
  bench.run_to(bench.now() + 20000);
  uint32_t overruns = env.rd(CHB_TIME_STATUS) & CHB_TIME_STATUS_MEAS_OVERRUNS_MASK;
  env.check(overruns > 0, "TIME_STATUS.meas_overruns still zero");
  uint32_t irq = env.rd(CHB_IRQ_STATUS);
  env.check(irq & CHB_IRQ_EPOCH_LOST, "IRQ_STATUS.epoch_lost not set");
  env.check(!(irq & CHB_IRQ_TMARK_LOST), "IRQ_STATUS.tmark_lost set by a lost epoch");
  env.wr(CHB_TIME_CTRL, 0);
  bench.finish();
  env.note(strf("%u epochs lost, %llu epoch records checked", overruns, (unsigned long long)bench.epochs_checked()));
}
