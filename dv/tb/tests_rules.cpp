#include <algorithm>

#include "tb_common.h"

using namespace tb;

namespace {

constexpr uint64_t seed_cancel_pending = 0xCA9C'0501;
constexpr uint64_t seed_generation_restart = 0x6E90'0502;
constexpr uint64_t seed_stop_discards_updates = 0x5D15'0503;
constexpr uint64_t seed_start_limits = 0x571A'0504;
constexpr uint64_t seed_sched_through_limits = 0x7470'0505;
constexpr uint64_t seed_start_old_margin = 0x01D0'0506;
constexpr uint64_t seed_start_window = 0x01D0'0507;

// A 64-chip Gold code at a quarter chip per sample closes a period every 256 samples
constexpr uint32_t SHORT_LENGTH = 64;
constexpr uint32_t SHORT_RATE = 1u << 30;

uint64_t block_align(uint64_t sample) { return sample & ~15ull; }

chb::Command short_start(Bench& bench, int ch, uint64_t sample, uint32_t int_len)
{
  chb::Command cmd = bench.start_for(ch, 0, sample, int_len);
  cmd.code_len = SHORT_LENGTH;
  cmd.code_rate = SHORT_RATE;
  cmd.code_phase = uint64_t(bench.env.rand(SHORT_LENGTH)) << 32 | bench.env.rand(1ull << 32);
  return cmd;
}

chb::Command rate_update(Bench& bench, int ch, uint64_t sample, uint32_t code_rate)
{
  chb::Command cmd = jittered_update(bench, ch, 0, sample);
  cmd.code_rate = code_rate;
  return cmd;
}

unsigned generation(Env& env, int ch)
{
  return CHB_FIELD_GET(env.rd(chb_ch_reg(ch, CHB_CH_STATUS)), CHB_CH_STATUS_GEN_SHIFT, CHB_CH_STATUS_GEN_MASK);
}

unsigned discarded_count(Env& env, int ch)
{
  return CHB_FIELD_GET(env.rd(chb_ch_reg(ch, CHB_CH_STATUS)), CHB_CH_STATUS_DISCARD_SHIFT, CHB_CH_STATUS_DISCARD_MASK);
}

void wait_idle(Bench& bench, int ch)
{
  bench.env.sim().wait_until([&] { return ch_state(bench.env, ch) == CHB_CH_STATE_IDLE; }, 400000, "channel idle");
}

uint64_t last_dump(Bench& bench, int ch)
{
  auto& dumps = bench.design_dumps(ch);
  return dumps.empty() ? 0 : dumps.back().data[1] & chb::kIndexMask;
}

}  // namespace

// CANCEL

TB_TEST(cancel_pending, seed_cancel_pending, true)
{
  Bench bench(env, gen_config(env));
  bench.gen.add(satellite(env, 21, 47.0));
  bench.bring_up();
  bench.run_to(6000);
  const int ch = 33;
  bench.config_ca(ch, 21);

  // A far start with two queued updates, cancelled: idle and an empty queue
  uint64_t far = bench.now() + 50000;
  bench.hold(far);
  expect_outcome(env, issue(bench, bench.start_for(ch, 0, far, 1)), chb::kAccepted, "far start");
  expect_outcome(env, issue(bench, jittered_update(bench, ch, 0, far + 1000)), chb::kAccepted, "first queued update");
  expect_outcome(env, issue(bench, jittered_update(bench, ch, 0, far + 2000)), chb::kAccepted, "second queued update");
  env.check(ch_state(env, ch) == CHB_CH_STATE_ARMED, "channel not armed with a start pending");
  expect_outcome(env, issue(bench, cancel_command(ch)), chb::kAccepted, "cancel of the pending start");
  env.check(ch_state(env, ch) == CHB_CH_STATE_IDLE, "channel not idle after its start was cancelled");
  expect_outcome(env, issue(bench, cancel_command(ch)), chb::kState, "second cancel");
  bench.release(far);

  // The queue was emptied: two updates fit behind a new start
  uint64_t start = bench.now() + 3000;
  bench.hold(start);
  expect_outcome(env, issue(bench, bench.start_for(ch, 0, start, 1)), chb::kAccepted, "start after the cancel");
  expect_outcome(env, issue(bench, jittered_update(bench, ch, 0, start + 700)), chb::kAccepted, "update after the cancel");
  expect_outcome(env, issue(bench, jittered_update(bench, ch, 0, start + 900)), chb::kAccepted, "second update after the cancel");
  bench.release(start);
  bench.run_to(start + 2000);
  env.check(ch_state(env, ch) == CHB_CH_STATE_ACTIVE, "channel not active after its start");

  // A pending stop, cancelled: the channel runs on through the stop sample
  uint64_t stop = bench.now() + 20000;
  bench.hold(stop);
  expect_outcome(env, issue(bench, Bench::stop_at(ch, stop)), chb::kAccepted, "stop");
  expect_outcome(env, issue(bench, cancel_command(ch)), chb::kAccepted, "cancel of the pending stop");
  expect_outcome(env, issue(bench, Bench::stop_at(ch, stop + 200000)), chb::kAccepted, "stop after the cancel");
  expect_outcome(env, issue(bench, cancel_command(ch)), chb::kAccepted, "second cancel of a pending stop");
  bench.release(stop);
  bench.run_to(stop + 70000);
  env.check(ch_state(env, ch) == CHB_CH_STATE_ACTIVE, "channel stopped by a cancelled stop");
  env.check(last_dump(bench, ch) > stop, "no dump after the cancelled stop sample");

  // A stop already in a chosen run cannot be cancelled
  uint64_t late = bench.now() + 2000;
  expect_outcome(env, issue(bench, Bench::stop_at(ch, late)), chb::kAccepted, "near stop");
  bench.run_to(late + 3000);
  expect_outcome(env, issue(bench, cancel_command(ch)), chb::kState, "cancel after the stop was applied");
  wait_idle(bench, ch);
  bench.finish();
  env.note(strf("%llu dumps checked", (unsigned long long)bench.dumps_checked()));
}

// GENERATION

TB_TEST(generation_restart, seed_generation_restart, true)
{
  Bench bench(env, gen_config(env));
  bench.gen.add(satellite(env, 9, 46.0));
  bench.bring_up();
  bench.run_to(5000);
  const int ch = 46;
  bench.config_ca(ch, 9);
  bench.set_epochs([&] {
    chb::EpochConfig cfg;
    cfg.first = bench.now() + 4000;
    cfg.per_int = 1500 + uint32_t(env.rand(500));
    cfg.num = 0;
    cfg.den = 1;
    return cfg;
  }(), true);

  unsigned expected = generation(env, ch);
  env.check(expected == 0, strf("generation %u after reset", expected));
  std::vector<std::pair<size_t, unsigned>> marks;  // first dump index of each start, its generation
  for (int round = 0; round < 18; round++) {
    uint64_t start = bench.now() + 2500;
    bench.hold(start);
    chb::Command cmd = short_start(bench, ch, start, 1 + round % 3);
    expect_outcome(env, issue(bench, cmd), chb::kAccepted, "start");
    expected = (expected + 1) & 15;
    env.check(generation(env, ch) == expected, strf("round %d: generation %u after a start, expected %u", round,
                                                    generation(env, ch), expected));
    expect_outcome(env, issue(bench, short_start(bench, ch, start + 16, 1)), chb::kState, "start of an armed channel");
    env.check(generation(env, ch) == expected, "a refused start changed the generation");

    // Every fourth start is cancelled, and still counts
    if (round % 4 == 3) {
      expect_outcome(env, issue(bench, cancel_command(ch)), chb::kAccepted, "cancel");
      env.check(generation(env, ch) == expected, "a cancel changed the generation");
      bench.release(start);
      continue;
    }
    marks.push_back({bench.design_dumps(ch).size(), expected});
    bench.release(start);
    bench.run_to(start + 1500);
    uint64_t stop = bench.now() + 600 + env.rand(300);
    expect_outcome(env, issue(bench, Bench::stop_at(ch, stop)), chb::kAccepted, "stop");
    bench.run_to(stop + 100);
    wait_idle(bench, ch);
    bench.run_cycles(4000);
    env.check(generation(env, ch) == expected, "a stop changed the generation");
  }
  bench.finish();

  // Dumps carry the generation of their start, and count from their start
  auto& dumps = bench.design_dumps(ch);
  for (size_t m = 0; m < marks.size(); m++) {
    size_t end = m + 1 < marks.size() ? marks[m + 1].first : dumps.size();
    env.check(end > marks[m].first + 1, strf("start %zu gave %zu dumps", m, end - marks[m].first));
    for (size_t k = marks[m].first; k < end; k++) {
      unsigned gen = unsigned(dumps[k].data[0] >> 54) & 15;
      bool first = (dumps[k].data[0] >> 58) & 1;
      unsigned seq = unsigned(dumps[k].data[1] >> 48);
      unsigned first_seq = unsigned(dumps[marks[m].first].data[1] >> 48);
      env.check(gen == marks[m].second, strf("start %zu dump %zu: generation %u, expected %u", m, k - marks[m].first,
                                             gen, marks[m].second));
      env.check(first == (k == marks[m].first), strf("start %zu dump %zu: first flag %d", m, k - marks[m].first, first));
      env.check(seq == ((first_seq + k - marks[m].first) & 0xFFFF),
                strf("start %zu dump %zu: channel dump sequence %u", m, k - marks[m].first, seq));
    }
  }
  env.check(bench.epochs_checked() >= 10, "fewer than ten epoch records");
  env.note(strf("%llu dumps and %llu epoch records checked", (unsigned long long)bench.dumps_checked(),
                (unsigned long long)bench.epochs_checked()));
}

// STOP AGAINST QUEUED UPDATES

TB_TEST(stop_discards_updates, seed_stop_discards_updates, true)
{
  Bench bench(env, gen_config(env));
  bench.gen.add(satellite(env, 27, 46.0));
  bench.bring_up();
  bench.run_to(5000);
  const int ch = 15;
  bench.config_ca(ch, 27);

  // Update samples relative to the stop, and the count the stop removes
  struct Round {
    int64_t first, second;
    unsigned discarded;
  };
  const Round rounds[] = {
      {+2000, +4000, 2},  // both after the stop
      {-2000, +2500, 1},  // one before, one after
      {0, +1500, 2},      // one at the stop sample
      {-3000, -1000, 0},  // both applied before the stop
      {+100, +200, 2},
      {+16, +3000, 2},    // the count saturates here
  };
  unsigned total = 0;
  for (const Round& round : rounds) {
    uint64_t start = bench.now() + 2500;
    bench.hold(start);
    chb::Command cmd = short_start(bench, ch, start, 1);
    expect_outcome(env, issue(bench, cmd), chb::kAccepted, "start");
    bench.release(start);
    bench.run_to(start + 600);

    uint64_t stop = block_align(bench.now() + 4500) + env.rand(16);
    bench.hold(stop - 3500);
    expect_outcome(env, issue(bench, rate_update(bench, ch, stop + round.first, SHORT_RATE - 64)), chb::kAccepted,
                   "first update");
    expect_outcome(env, issue(bench, rate_update(bench, ch, stop + round.second, SHORT_RATE - 32)), chb::kAccepted,
                   "second update");
    uint32_t discarded = 0;
    expect_outcome(env, issue(bench, Bench::stop_at(ch, stop), &discarded), chb::kAccepted, "stop");
    env.check(discarded == round.discarded, strf("stop at %llu with updates at %+lld and %+lld: CMD_RESULT.discarded %u, expected %u",
                                                 (unsigned long long)stop, (long long)round.first, (long long)round.second,
                                                 discarded, round.discarded));
    total = std::min(total + round.discarded, 7u);
    env.check(discarded_count(env, ch) == total,
              strf("CH_STATUS.discarded %u, expected %u", discarded_count(env, ch), total));

    // Nothing may follow a pending stop
    expect_outcome(env, issue(bench, rate_update(bench, ch, stop + 100, SHORT_RATE)),
                   round.discarded == 0 ? chb::kQueueFull : chb::kOrder, "update after a pending stop");
    bench.release(stop - 3500);
    bench.run_to(stop + 200);
    wait_idle(bench, ch);
    bench.run_cycles(4000);
    env.check(last_dump(bench, ch) < stop, "dump at or after the stop sample");
  }
  env.wr(chb_ch_reg(ch, CHB_CH_STATUS), CHB_CH_STATUS_DISCARD_MASK << CHB_CH_STATUS_DISCARD_SHIFT);
  env.check(discarded_count(env, ch) == 0, "CH_STATUS.discarded not cleared by writing ones");

  // Past sample 65,536 the sample ring is full and the first histogram window has closed
  bench.run_to(std::max<uint64_t>(bench.now(), 70000));
  bench.finish();
  env.note(strf("%llu dumps checked", (unsigned long long)bench.dumps_checked()));
}

// START LIMITS

TB_TEST(start_limits, seed_start_limits, true)
{
  Bench bench(env, gen_config(env));
  bench.gen.add(satellite(env, 2, 46.0));
  bench.bring_up();
  bench.run_to(16 * 4500);  // the ring has wrapped
  for (int ch = 0; ch < 16; ch++) bench.config_ca(ch, 2);

  // Range limits, each side
  uint64_t ahead = bench.now() + 30000;
  bench.hold(ahead);
  struct Case {
    uint32_t length, sec_len, sec_index, int_len, rate;
    uint64_t phase;
    uint32_t want;
    const char* what;
  };
  const Case cases[] = {
      {64, 1, 0, 1, 1u << 30, (64ull << 32) - 1, chb::kAccepted, "L 64, last code phase, top code rate"},
      {16383, 1, 0, 20, 1u << 28, 0, chb::kAccepted, "L 16383, int_len 20"},
      {1023, 1024, 1023, 1, 1u << 26, 0, chb::kAccepted, "secondary index SL - 1 of 1024"},
      {1023, 5, 4, 1, 1u << 26, 0, chb::kAccepted, "secondary index SL - 1 of 5"},
      {1023, 5, 5, 1, 1u << 26, 0, chb::kRange, "secondary index SL"},
      {1023, 1, 1, 1, 1u << 26, 0, chb::kRange, "secondary index 1 of 1"},
      {64, 1, 0, 1, 1u << 26, 64ull << 32, chb::kRange, "code phase L"},
      {1023, 1, 0, 1, (1u << 30) + 1, 0, chb::kRange, "code rate 2^30 + 1"},
      {0, 1, 0, 1, 1u << 26, 0, chb::kRange, "L 0 (16384 in the field)"},
  };
  int ch = 0;
  for (const Case& c : cases) {
    chb::Command cmd = bench.start_for(ch, 0, ahead + 16 * ch, c.int_len);
    cmd.code_len = c.length;
    cmd.sec_len = c.sec_len;
    cmd.sec_index = c.sec_index;
    cmd.code_rate = c.rate;
    cmd.code_phase = c.phase;
    expect_outcome(env, issue(bench, cmd), c.want, c.what);
    if (c.want == chb::kAccepted) ch++;
  }
  bench.release(ahead);

  // start_old: the first sample the rule allows, and the one before it
  uint64_t oldest = 16 * (env.ring_wr_word() - 4096 + chb::kStartOldWords);
  expect_outcome(env, issue(bench, bench.start_for(ch, 0, oldest - 1, 1)), chb::kStartOld, "start one sample too old");
  // The writer moves about a word per hundred cycles while the command is written
  oldest = 16 * (env.ring_wr_word() - 4096 + chb::kStartOldWords) + 64;
  bench.hold(oldest + 32);
  uint32_t outcome = issue(bench, bench.start_for(ch, 0, oldest + 32, 1));
  expect_outcome(env, outcome, chb::kAccepted, "start near the start_old limit");
  int old_ch = outcome == chb::kAccepted ? ch++ : -1;
  bench.run_cycles(20000);
  if (old_ch >= 0 && (env.rd(chb_ch_reg(old_ch, CHB_CH_STATUS)) & CHB_CH_STATUS_OVERRUN)) {
    env.note("the start at the start_old limit overran the ring");
    bench.forget_channel(old_ch, last_dump(bench, old_ch) ? last_dump(bench, old_ch) : oldest + 31);
  }
  bench.release(oldest + 32);

  // start_epoch: at the last completed epoch, and one sample after it
  bench.run_to(ahead + 6000);
  bench.hold(bench.now());
  bench.set_epochs([&] {
    chb::EpochConfig cfg;
    cfg.first = bench.now() + 3000;
    cfg.per_int = 200000;
    cfg.num = 0;
    cfg.den = 1;
    return cfg;
  }(), true);
  bench.release_all();
  env.sim().wait_until([&] { return !(env.rd(CHB_TIME_STATUS) & CHB_TIME_STATUS_NO_EPOCH); }, 400000,
                       "a completed epoch");
  uint64_t done = env.rd48(CHB_TIME_EPOCH_DONE_LO, CHB_TIME_EPOCH_DONE_HI);
  expect_outcome(env, issue(bench, bench.start_for(ch, 0, done, 1)), chb::kStartEpoch, "start at the completed epoch");
  expect_outcome(env, issue(bench, bench.start_for(ch, 0, done - 500, 1)), chb::kStartEpoch, "start before the completed epoch");
  expect_outcome(env, issue(bench, bench.start_for(ch, 0, done + 1, 1)), chb::kAccepted, "start one sample after it");
  bench.run_to(bench.now() + 20000);
  bench.finish();
  env.note(strf("%llu dumps and %llu epoch records checked", (unsigned long long)bench.dumps_checked(),
                (unsigned long long)bench.epochs_checked()));
}

// SCHEDULED-THROUGH INDEX

TB_TEST(sched_through_limits, seed_sched_through_limits, true)
{
  Bench bench(env, gen_config(env));
  bench.gen.add(satellite(env, 16, 46.0));
  bench.bring_up();
  bench.run_to(5000);
  const int ch = 58, other = 4;
  bench.config_ca(ch, 16);
  bench.config_ca(other, 16);

  // Armed: T is the start sample minus one, so the start sample itself is out of order
  uint64_t far = bench.now() + 60000;
  bench.hold(far);
  expect_outcome(env, issue(bench, short_start(bench, other, far, 1)), chb::kAccepted, "far start");
  expect_outcome(env, issue(bench, rate_update(bench, other, far, SHORT_RATE)), chb::kOrder, "update at the start sample");
  expect_outcome(env, issue(bench, rate_update(bench, other, far + 1, SHORT_RATE - 8)), chb::kAccepted,
                 "update one sample after the start");
  expect_outcome(env, issue(bench, cancel_command(other)), chb::kAccepted, "cancel");
  bench.release(far);

  uint64_t start = bench.now() + 2500;
  bench.hold(start);
  expect_outcome(env, issue(bench, short_start(bench, ch, start, 1)), chb::kAccepted, "start");
  bench.release(start);
  bench.run_to(start + 3000);

  unsigned lanes = 0;
  for (int round = 0; round < 32; round++) {
    bench.run_cycles(3000 + env.rand(3000));
    // A dump closed at X shows the channel ran through X - 1
    uint64_t x = last_dump(bench, ch);
    env.check(x != 0, "no dump yet");
    if (x) {
      // An update still queued past x makes it out of order instead
      uint32_t outcome = issue(bench, rate_update(bench, ch, x - 1, SHORT_RATE));
      env.check(outcome == chb::kLate || outcome == chb::kOrder,
                strf("update at %llu behind a dump closed at %llu: outcome %u (%s), expected late",
                     (unsigned long long)(x - 1), (unsigned long long)x, outcome, chb::outcome_name(outcome)));
    }

    // Samples not yet written to the ring are never behind T
    uint64_t lane = uint64_t(round) % 16;
    uint64_t at = 16 * (env.ring_wr_word() + 12) + lane;
    bench.hold(at);
    uint32_t outcome = issue(bench, rate_update(bench, ch, at, SHORT_RATE - uint32_t(env.rand(4096))));
    expect_outcome(env, outcome, chb::kAccepted, "update for an unwritten sample");
    lanes += outcome == chb::kAccepted;
    bench.release(at);
  }
  bench.run_to(bench.now() + 5000);
  bench.finish();
  env.note(strf("%u updates at unwritten samples, %llu dumps checked", lanes, (unsigned long long)bench.dumps_checked()));
}

// STARTS AT THE OLDEST SAMPLE THE RING HOLDS

TB_TEST(start_old_margin, seed_start_old_margin, true)
{
  Bench bench(env, gen_config(env));
  bench.gen.add(satellite(env, 18, 46.0));
  bench.bring_up();
  bench.run_to(16 * 4500);
  env.wr(CHB_IRQ_STATUS, CHB_IRQ_CHAN_OVERRUN);

  // Starts alone, each some words inside the start_old limit; the command
  // itself takes about a word, so the first margin sits at the limit
  const unsigned margins[] = {2, 3, 4, 6, 10, 16, 32, 64};
  std::string served;
  unsigned overruns = 0;
  for (unsigned k = 0; k < sizeof(margins) / sizeof(margins[0]); k++) {
    int ch = 40 + int(k);
    bench.config_ca(ch, 18);
    uint32_t ring_overruns = env.rd(CHB_RING_OVERRUNS);
    uint64_t at = 16 * (env.ring_wr_word() - 4096 + chb::kStartOldWords + margins[k]) + env.rand(16);
    bench.hold(at);
    uint32_t outcome = issue(bench, bench.start_for(ch, 0, at, 1));
    uint64_t limit = 16 * (env.ring_wr_word() - 4096 + chb::kStartOldWords);
    if (outcome != chb::kAccepted) {
      env.check(outcome == chb::kStartOld && at < limit, strf("margin %u: outcome %u", margins[k], outcome));
      bench.release(at);
      served += strf(" %u:refused", margins[k]);
      continue;
    }
    bench.run_cycles(30000);
    uint32_t status = env.rd(chb_ch_reg(ch, CHB_CH_STATUS));
    bool overrun = status & CHB_CH_STATUS_OVERRUN;
    if (overrun) {
      overruns++;
      env.check((status & CHB_CH_STATUS_STATE_MASK) == CHB_CH_STATE_IDLE, "channel flagged overrun but not idle");
      uint32_t counted = env.rd(CHB_RING_OVERRUNS);
      env.note(strf("channel %d overran, RING_OVERRUNS %u before and %u after", ch, ring_overruns, counted));
      env.check(env.rd(CHB_IRQ_STATUS) & CHB_IRQ_CHAN_OVERRUN, "IRQ_STATUS.chan_overrun not set");
      auto& dumps = bench.design_dumps(ch);
      bench.forget_channel(ch, dumps.empty() ? at - 1 : dumps.back().data[1] & chb::kIndexMask);
    } else {
      expect_outcome(env, issue(bench, Bench::stop_at(ch, bench.now() + 3000)), chb::kAccepted, "stop");
    }
    bench.release(at);
    served += strf(" %u:%s", margins[k], overrun ? "overrun" : "served");
  }

  // The same starts right behind a start whose prime walks a long Gold code
  served += " | behind a long prime:";
  const unsigned behind[] = {4, 16, 64};
  for (unsigned k = 0; k < 3; k++) {
    int ch = 50 + int(k), slow = 60;
    bench.config_ca(ch, 18);
    bench.config_ca(slow, 18);
    uint64_t later = bench.now() + 60000;
    bench.hold(later);
    chb::Command lengthy = bench.start_for(slow, 0, later, 1);
    lengthy.code_len = 16383;
    lengthy.code_rate = 1u << 28;
    lengthy.code_phase = uint64_t(16000 + env.rand(300)) << 32;
    expect_outcome(env, issue(bench, lengthy), chb::kAccepted, "start on a 16383-chip code");
    uint32_t ring_overruns = env.rd(CHB_RING_OVERRUNS);
    uint64_t at = 16 * (env.ring_wr_word() - 4096 + chb::kStartOldWords + behind[k]) + env.rand(16);
    bench.hold(at);
    expect_outcome(env, issue(bench, bench.start_for(ch, 0, at, 1)), chb::kAccepted, "start near the limit");
    bench.run_cycles(30000);
    uint32_t status = env.rd(chb_ch_reg(ch, CHB_CH_STATUS));
    bool overrun = status & CHB_CH_STATUS_OVERRUN;
    if (overrun) {
      overruns++;
      uint32_t counted = env.rd(CHB_RING_OVERRUNS);
      env.note(strf("channel %d overran, RING_OVERRUNS %u before and %u after", ch, ring_overruns, counted));
      auto& dumps = bench.design_dumps(ch);
      bench.forget_channel(ch, dumps.empty() ? at - 1 : dumps.back().data[1] & chb::kIndexMask);
    } else {
      expect_outcome(env, issue(bench, Bench::stop_at(ch, bench.now() + 3000)), chb::kAccepted, "stop");
    }
    expect_outcome(env, issue(bench, cancel_command(slow)), chb::kAccepted, "cancel of the long start");
    bench.release(at);
    bench.release(later);
    served += strf(" %u:%s", behind[k], overrun ? "overrun" : "served");
  }
  bench.finish();
  env.note("words inside the start_old limit:" + served);
  env.check(overruns == 0, strf("%u accepted starts overran the ring", overruns));
}

// START WINDOW

namespace {

constexpr uint64_t START_WINDOW = uint64_t(1) << 45;

struct WindowTry {
  uint32_t outcome;
  bool exact;      // the writer did not move across the issue
  uint64_t ahead;  // samples past the writer read just before the issue
};

// A start at ahead samples past the writer of its stream. The payload is loaded first with the
// writer's advance guessed from the last try, so that only the issue lies between the reads
// around it.
WindowTry window_start(Bench& bench, int ch, uint32_t stream, uint64_t ahead, uint64_t& lead)
{
  Env& env = bench.env;
  const bool wide = stream == uint32_t(chb::kStreamWide);
  auto writer = [&] { return wide ? env.ring2_wr_word() : env.ring_wr_word(); };
  chb::JudgeContext ctx;
  ctx.loop_delay = bench.loop_delay();
  ctx.epoch_done_valid = !(env.rd(CHB_TIME_STATUS) & CHB_TIME_STATUS_NO_EPOCH);
  ctx.epoch_done_min = ctx.epoch_done_valid ? epoch_done(env) : 0;
  ctx.ring_wr_word_min = env.ring_wr_word();

  uint64_t read = writer();
  chb::Command cmd = short_start(bench, ch, 0, 1);
  if (wide) cmd.stream = stream;
  cmd.idx = (16 * (read + lead) + ahead) & chb::kIndexMask;
  load_start(env, cmd);
  bench.forget_cmd_regs();
  uint64_t before = writer();
  CmdResult result = env.issue(unsigned(ch), chb::kOpStart);
  uint64_t after = writer();
  lead = std::min<uint64_t>(before - read, 8);

  if (wide) {
    ctx.ring2_wr_word_min = before;
    ctx.ring2_wr_word_max = after;
  } else {
    ctx.ring_wr_word_min = before;
  }
  ctx.ring_wr_word_max = env.ring_wr_word();
  bool done_valid = !(env.rd(CHB_TIME_STATUS) & CHB_TIME_STATUS_NO_EPOCH);
  ctx.epoch_done_max = done_valid ? epoch_done(env) : 0;
  if (done_valid && !ctx.epoch_done_valid) {
    ctx.epoch_done_valid = true;
    ctx.epoch_done_min = 0;
  }
  std::string why;
  bool ok = bench.model.commit(cmd, ctx, result.code, result.discarded, &why);
  env.check(ok, strf("start %llu samples past the writer of stream %u: outcome %u (%s); model: %s",
                     (unsigned long long)((cmd.idx - 16 * before) & chb::kIndexMask), stream, result.code,
                     chb::outcome_name(result.code), why.c_str()));
  if (result.code == chb::kAccepted) bench.note_accepted(cmd);
  return {result.code, before == after, (cmd.idx - 16 * before) & chb::kIndexMask};
}

}  // namespace

// A start 2^45 samples or more past its ring writer is refused as start_old and one 2^45 - 16
// past it is accepted, on a main stream and on the wide stream. A start accepted near the edge
// stays armed while the epochs near the writer complete with their records.
TB_TEST(start_window, seed_start_window, true)
{
  Bench bench(env, gen_config(env));
  bench.gen.add(satellite(env, 3, 46.0));
  if (HAS_WIDE) bench.add_wide(satellite(env, 8, 46.0));
  bench.bring_up();
  bench.run_to(2000);
  const int active = 2, far = 9;
  bench.config_ca(active, 3);
  bench.config_ca(far, 7);
  expect_outcome(env, issue(bench, short_start(bench, active, bench.now() + 400, 1)), chb::kAccepted,
                 "start of the active channel");
  chb::EpochConfig cfg;
  cfg.first = bench.now() + 2000;
  cfg.per_int = 1200 + uint32_t(env.rand(801));
  cfg.num = 0;
  cfg.den = 1;
  bench.set_epochs(cfg, true);

  std::vector<uint32_t> streams = {0};
  if (HAS_WIDE) streams.push_back(uint32_t(chb::kStreamWide));
  for (uint32_t stream : streams) {
    const char* name = stream == uint32_t(chb::kStreamWide) ? "wide stream" : "stream 0";
    uint64_t lead = 0;

    // Far outside, then the edge and the word inside it with the writer still across the issue
    for (uint64_t ahead : {uint64_t(1) << 46, (uint64_t(1) << 47) - 16, START_WINDOW + 16 * (1 + env.rand(1000))}) {
      WindowTry t = window_start(bench, far, stream, ahead, lead);
      expect_outcome(env, t.outcome, chb::kStartOld, strf("%s: start %llu samples ahead", name,
                                                          (unsigned long long)t.ahead).c_str());
      if (t.outcome == chb::kAccepted)
        expect_outcome(env, issue(bench, cancel_command(far)), chb::kAccepted, "cancel of a start far ahead");
    }
    unsigned exact_edge = 0, exact_inside = 0, tries = 0;
    for (; tries < 200 && (exact_edge < 2 || exact_inside < 1); tries++) {
      bool inside = exact_edge >= 2;
      WindowTry t = window_start(bench, far, stream, inside ? START_WINDOW - 16 : START_WINDOW, lead);
      if (!t.exact || (t.ahead != START_WINDOW && t.ahead != START_WINDOW - 16)) {
        if (t.outcome == chb::kAccepted)
          expect_outcome(env, issue(bench, cancel_command(far)), chb::kAccepted, "cancel of a start far ahead");
        continue;
      }
      uint32_t want = t.ahead >= START_WINDOW ? chb::kStartOld : chb::kAccepted;
      expect_outcome(env, t.outcome, want, strf("%s: start %llu samples past RING%s_WR_WORD * 16", name,
                                                (unsigned long long)t.ahead,
                                                stream == uint32_t(chb::kStreamWide) ? "2" : "").c_str());
      exact_edge += t.ahead == START_WINDOW;
      exact_inside += t.ahead == START_WINDOW - 16;
      if (t.outcome == chb::kAccepted)
        expect_outcome(env, issue(bench, cancel_command(far)), chb::kAccepted, "cancel of a start far ahead");
    }
    env.check(exact_edge >= 2 && exact_inside >= 1,
              strf("%s: %u starts at the edge and %u inside it judged with the writer still, in %u tries", name,
                   exact_edge, exact_inside, tries));
    env.note(strf("%s: edge judged %u times and the word inside %u times with the writer still, %u tries", name,
                  exact_edge, exact_inside, tries));

    // EPOCHS WITH THE START ARMED
    // Three words inside the edge, so that the writer's advance across the issue keeps it inside
    WindowTry kept = window_start(bench, far, stream, START_WINDOW - 48, lead);
    expect_outcome(env, kept.outcome, chb::kAccepted, strf("%s: start %llu samples ahead kept armed", name,
                                                           (unsigned long long)kept.ahead).c_str());
    const bool armed = ch_state(env, far) == CHB_CH_STATE_ARMED;
    env.check(armed, strf("%s: channel %d not armed after the start inside the window", name, far));
    for (int k = 0; k < 4; k++) {
      bench.run_to(bench.now() + cfg.per_int);
      bench.run_cycles(4000);
      chb::EpochStepper step(cfg);
      uint64_t due = 0;
      while (step.sample() + 2000 <= bench.now()) {
        due = step.sample();
        step.next();
      }
      EpochState state = read_epoch_state(env);
      env.check(due == 0 || (state.valid && state.done >= due),
                strf("%s: sample %llu with a start %llu ahead armed: last completed epoch %llu (%s), %llu due", name,
                     (unsigned long long)bench.now(), (unsigned long long)(START_WINDOW - 16),
                     (unsigned long long)state.done, state.valid ? "valid" : "none", (unsigned long long)due));
    }
    if (armed) expect_outcome(env, issue(bench, cancel_command(far)), chb::kAccepted, "cancel of a start far ahead");
  }

  bench.run_to(bench.now() + 1000);
  bench.finish();
  env.check(meas_overruns(env) == 0, strf("TIME_STATUS.meas_overruns %u", meas_overruns(env)));
  env.check(!(env.rd(CHB_IRQ_STATUS) & CHB_IRQ_EPOCH_LOST), "IRQ_STATUS.epoch_lost set");
  env.check(bench.epochs_checked() >= 4, strf("%llu epoch records checked", (unsigned long long)bench.epochs_checked()));
  env.note(strf("%llu epoch records and %llu dumps checked", (unsigned long long)bench.epochs_checked(),
                (unsigned long long)bench.dumps_checked()));
}
