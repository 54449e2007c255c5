#include <algorithm>
#include <cmath>

#include "tb_common.h"

using namespace tb;

namespace {

constexpr uint64_t seed_pps_edges = 0x9955'0301;
constexpr uint64_t seed_time_mark = 0x73A2'0302;
constexpr uint64_t seed_time_mark_lost = 0x73A2'0303;
constexpr uint64_t seed_epoch_settings_random = 0xE95E'0304;

struct Rtime {
  uint64_t index;
  uint32_t frac;
};

Rtime add(Rtime t, uint64_t index, uint32_t frac)
{
  uint64_t f = uint64_t(t.frac) + frac;
  return Rtime{t.index + index + (f >> 16), uint32_t(f & 0xFFFF)};
}

double instant(Env& env, Rtime t) { return env.samples().instant_ps(double(t.index) + double(t.frac) / 65536.0); }

}  // namespace

// PPS

TB_TEST(pps_edges, seed_pps_edges, true)
{
  Bench bench(env, gen_config(env));
  bench.bring_up();
  program_sub_step(env);
  bench.run_to(2000);
  const ClockConfig& clocks = env.sim().clocks();

  Rtime next{bench.now() + 5000 + env.rand(1000), uint32_t(env.rand(65536))};
  // Periods of a quarter of a millisecond or so keep the run short at any sample rate
  uint32_t quarter_ms = uint32_t(2.5e8 / double(clocks.smp_ps));
  uint32_t period_int = quarter_ms + uint32_t(env.rand(quarter_ms / 4)), period_frac = uint32_t(env.rand(65536));
  uint32_t width = 20 + uint32_t(env.rand(100));
  env.wr(CHB_PPS_NEXT_LO, uint32_t(next.index));
  env.wr(CHB_PPS_NEXT_HI, uint32_t(next.index >> 32) | (next.frac << CHB_PPS_NEXT_FRAC_SHIFT));
  env.wr(CHB_PPS_PERIOD_INT, period_int);
  env.wr(CHB_PPS_PERIOD_FRAC, period_frac);
  env.wr(CHB_PPS_WIDTH, width);
  env.wr(CHB_IRQ_STATUS, CHB_IRQ_PPS);
  env.pps().clear();
  env.wr(CHB_TIME_CTRL, CHB_TIME_CTRL_PPS_EN);

  // The edge nearest the instant, within the 2^-16 sample resolution of the stamp
  const double tolerance = double(clocks.core_ps) / 2 + double(clocks.smp_ps) / 65536.0;
  const unsigned count = 6;
  env.sim().wait_until([&] { return env.pps().edges().size() > count; }, 0, "PPS edges");
  Rtime expect = next;
  for (unsigned k = 0; k < count; k++) {
    const auto& edge = env.pps().edges()[k];
    double error = double(edge.time_ps) - instant(env, expect);
    env.check(std::fabs(error) <= tolerance,
              strf("PPS edge %u at %llu ps, %.0f ps from its receiver time %llu+%u/65536", k,
                   (unsigned long long)edge.time_ps, error, (unsigned long long)expect.index, expect.frac));
    env.check(edge.width == width, strf("PPS edge %u high for %llu cycles, PPS_WIDTH %u", k,
                                        (unsigned long long)edge.width, width));
    expect = add(expect, period_int, period_frac);
  }
  env.check(env.rd(CHB_IRQ_STATUS) & CHB_IRQ_PPS, "IRQ_STATUS.pps not set");

  // A PPS_NEXT in the past gives its first edge at the first future period
  env.wr(CHB_TIME_CTRL, 0);
  env.sim().cycles(width + 10);
  Rtime past{bench.now() - 3 * period_int - 100, uint32_t(env.rand(65536))};
  env.wr(CHB_PPS_NEXT_LO, uint32_t(past.index));
  env.wr(CHB_PPS_NEXT_HI, uint32_t(past.index >> 32) | (past.frac << CHB_PPS_NEXT_FRAC_SHIFT));
  env.pps().clear();
  env.wr(CHB_TIME_CTRL, CHB_TIME_CTRL_PPS_EN);
  double enabled_ps = double(env.sim().now_ps());
  env.sim().wait_until([&] { return env.pps().edges().size() >= 2; }, 0, "PPS edges after a past PPS_NEXT");
  Rtime first = past;
  while (instant(env, first) < enabled_ps) first = add(first, period_int, period_frac);
  for (unsigned k = 0; k < 2; k++) {
    double error = double(env.pps().edges()[k].time_ps) - instant(env, first);
    env.check(std::fabs(error) <= tolerance,
              strf("PPS edge %u after a past PPS_NEXT is %.0f ps from the first future period", k, error));
    first = add(first, period_int, period_frac);
  }
}

// TIME MARK

TB_TEST(time_mark, seed_time_mark, true)
{
  Bench bench(env, gen_config(env));
  bench.bring_up();
  program_sub_step(env);
  bench.run_to(3000);
  const ClockConfig& clocks = env.sim().clocks();
  env.wr(CHB_IRQ_STATUS, CHB_IRQ_TIME_MARK);

  auto pulse = [&](uint64_t at_ps) {
    uint64_t high = (3 + env.rand(8)) * clocks.core_ps + env.rand(clocks.core_ps);
    env.sim().at(at_ps, [&] { env.top().i_time_mark = 1; });
    env.sim().at(at_ps + high, [&] { env.top().i_time_mark = 0; });
  };
  auto check_stamp = [&](uint64_t index, uint32_t frac, uint64_t at_ps, const char* what) {
    double error = env.samples().instant_ps(double(index) + double(frac) / 65536.0) - double(at_ps);
    env.check(std::fabs(error) <= 2.0 * double(clocks.core_ps),
              strf("%s: stamp %llu+%u/65536 is %.0f ps from the edge", what, (unsigned long long)index, frac, error));
  };

  std::vector<uint64_t> times;
  for (int k = 0; k < 8; k++) {
    uint64_t at = env.sim().now_ps() + 10000 + env.rand(2000000);
    times.push_back(at);
    pulse(at);
    env.sim().wait_until([&] { return env.sim().now_ps() > at + 40 * clocks.core_ps; }, 0, "time mark");
    env.check(env.rd(CHB_TMARK_STATUS) & CHB_TMARK_STATUS_VALID, "TMARK_STATUS.valid not set");
    uint32_t lo = env.rd(CHB_TMARK_IDX_LO);
    uint32_t hi = env.rd(CHB_TMARK_IDX_HI);
    check_stamp((uint64_t(hi & 0xFFFF) << 32) | lo, hi >> 16, at, "TMARK_IDX");
    env.check(!(env.rd(CHB_TMARK_STATUS) & CHB_TMARK_STATUS_VALID), "TMARK_STATUS.valid not cleared by the read");
  }

  // Two marks before the host reads: overflow, and both in the ring
  uint64_t a = env.sim().now_ps() + 20000, b = a + 200 * clocks.core_ps + env.rand(100000);
  times.push_back(a);
  times.push_back(b);
  pulse(a);
  pulse(b);
  env.sim().wait_until([&] { return env.sim().now_ps() > b + 40 * clocks.core_ps; }, 0, "second time mark");
  env.check(env.rd(CHB_TMARK_STATUS) & CHB_TMARK_STATUS_OVERFLOW, "TMARK_STATUS.overflow not set");
  uint32_t lo = env.rd(CHB_TMARK_IDX_LO);
  uint32_t hi = env.rd(CHB_TMARK_IDX_HI);
  check_stamp((uint64_t(hi & 0xFFFF) << 32) | lo, hi >> 16, a, "TMARK_IDX after a second mark");
  env.check(!(env.rd(CHB_TMARK_STATUS) & CHB_TMARK_STATUS_OVERFLOW), "overflow not cleared by reading TMARK_IDX_LO");
  env.check(env.rd(CHB_IRQ_STATUS) & CHB_IRQ_TIME_MARK, "IRQ_STATUS.time_mark not set");

  bench.run_cycles(20000);
  auto& records = bench.tmarks();
  env.check(records.size() == times.size(), strf("%zu time-mark records for %zu marks", records.size(), times.size()));
  for (size_t k = 0; k < records.size() && k < times.size(); k++) {
    uint64_t word = records[k].data[1];
    check_stamp(word & chb::kIndexMask, uint32_t(word >> 48), times[k], "time-mark record");
    bool overflow = (records[k].data[0] >> 48) & 1;
    env.check(overflow == (k + 1 == records.size()), strf("time-mark record %zu overflow flag %d", k, overflow));
  }
}

// With the memory port held, the marks beyond those that wait have no record. Every mark is
// either in the ring or counted in TMARK_LOST.
TB_TEST(time_mark_lost, seed_time_mark_lost, true)
{
  Bench bench(env, gen_config(env));
  bench.bring_up();
  program_sub_step(env);
  bench.run_to(3000);
  const ClockConfig& clocks = env.sim().clocks();
  env.wr(CHB_IRQ_STATUS, CHB_IRQ_TMARK_LOST | CHB_IRQ_EPOCH_LOST);
  env.check(env.rd(CHB_TMARK_LOST) == 0, "TMARK_LOST not zero before any mark");

  const unsigned marks = chb::kTimeMarkRecordsWaiting + 6;
  env.mem().set_hold(true);
  for (unsigned k = 0; k < marks; k++) {
    uint64_t at = env.sim().now_ps() + 10000 + env.rand(200000);
    env.sim().at(at, [&env] { env.top().i_time_mark = 1; });
    env.sim().at(at + 6 * clocks.core_ps, [&env] { env.top().i_time_mark = 0; });
    env.sim().wait_until([&] { return env.sim().now_ps() > at + 40 * clocks.core_ps; }, 0, "time mark");
    env.rd(CHB_TMARK_IDX_LO);
  }
  uint32_t lost = env.rd(CHB_TMARK_LOST);
  uint32_t status = env.rd(CHB_TMARK_STATUS);
  env.mem().set_hold(false);
  bench.run_cycles(20000);

  size_t kept = bench.tmarks().size();
  env.check(lost > 0 && lost <= marks - chb::kTimeMarkRecordsWaiting,
            strf("TMARK_LOST %u for %u marks with the ring held", lost, marks));
  env.check(kept + lost == marks, strf("%zu time-mark records and %u lost for %u marks", kept, lost, marks));
  env.check(status & CHB_TMARK_STATUS_LOST, "TMARK_STATUS.lost not set");
  uint32_t irq = env.rd(CHB_IRQ_STATUS);
  env.check(irq & CHB_IRQ_TMARK_LOST, "IRQ_STATUS.tmark_lost not set");
  env.check(!(irq & CHB_IRQ_EPOCH_LOST), "IRQ_STATUS.epoch_lost set by a lost time-mark record");
  env.wr(CHB_TMARK_STATUS, CHB_TMARK_STATUS_LOST);
  env.check(!(env.rd(CHB_TMARK_STATUS) & CHB_TMARK_STATUS_LOST), "TMARK_STATUS.lost not cleared by writing 1");
  env.check(env.rd(CHB_TMARK_LOST) == lost, "TMARK_LOST changed by clearing the flag");
}

// EPOCH SETTINGS REWRITTEN

namespace {

// With the channels of the test below an epoch completed up to about 160 samples after the
// ring writer had passed it, and its slot stays busy until its record is written. A third
// epoch closer than EPOCH_SPACING to the first of two open ones could find no free slot and be
// lost, so epoch_en is cleared before the writer reaches it.
constexpr uint64_t EPOCH_SPACING = 512;
constexpr uint64_t CLEAR_MARGIN = 96;  // samples before the word of that third epoch
constexpr uint64_t MIN_WINDOW = 16;    // samples of epoch_en at the least
constexpr uint32_t SHORT_CODE = 64;    // chips, a dump every 4,096 samples
constexpr size_t PLAN_LENGTH = 512;    // epochs of new settings looked at

enum Placement { kInsideOpenBlock, kAtOrBeforeOpen, kAfterOpen, kBehindWriter };
enum Timing { kAtOnce, kOneOpen, kAllDone };  // when the new settings follow the clear

const char* placement_name(Placement place)
{
  switch (place) {
    case kInsideOpenBlock: return "in the block of an open epoch, after it";
    case kAtOrBeforeOpen: return "at or before an open epoch";
    case kAfterOpen: return "after the open epochs";
    default: return "behind the ring writer";
  }
}

const char* timing_name(Timing timing)
{
  switch (timing) {
    case kAtOnce: return "at once";
    case kOneOpen: return "with one epoch left open";
    default: return "after the open epochs completed";
  }
}

// The epochs of the settings that may open, in order: at or after the floor, and in a later
// block than the latest epoch opened in the run (none when latest is null)
std::vector<uint64_t> eligible_epochs(const chb::EpochConfig& cfg, uint64_t floor, const uint64_t* latest,
                                      size_t count)
{
  std::vector<uint64_t> epochs;
  chb::EpochStepper step(cfg);
  while (epochs.size() < count) {
    uint64_t sample = step.sample();
    if (sample >= floor && (!latest || sample / 16 > *latest / 16)) epochs.push_back(sample);
    step.next();
  }
  return epochs;
}

// The last sample at which the enable may still be cleared, or ~0 when no third epoch comes too close
uint64_t clear_deadline(const std::vector<uint64_t>& plan)
{
  for (size_t k = 2; k < plan.size(); k++)
    if (plan[k] - plan[k - 2] < EPOCH_SPACING) {
      uint64_t word_start = 16 * (plan[k] / 16);
      return word_start > CLEAR_MARGIN ? word_start - CLEAR_MARGIN : 0;
    }
  return ~0ull;
}

std::string sample_list(const std::vector<uint64_t>& samples, size_t from, size_t count)
{
  std::string text;
  for (size_t k = from; k < samples.size() && k < from + count; k++)
    text += strf(" %llu", (unsigned long long)samples[k]);
  return text.empty() ? " none" : text;
}

}  // namespace

// New settings are written with epoch_en cleared, and the enable is set again at once, with one
// epoch left open or once every open epoch has completed. Every epoch the design opens gives one
// record, in epoch order and word for word as the model's, and none is lost.
TB_TEST(epoch_settings_random, seed_epoch_settings_random, true)
{
  Bench bench(env, gen_config(env));
  const int main_count = 3, wide_count = HAS_WIDE ? 2 : 0;
  for (int k = 0; k < main_count; k++) bench.gen.add(satellite(env, 2 + 9 * k, 46.0));
  for (int k = 0; k < wide_count; k++) bench.add_wide(satellite(env, 5 + 11 * k, 46.0));
  std::vector<uint64_t> seen;
  auto forward = env.meas().on_record;
  env.meas().on_record = [&](const Record& record) {
    if (record.type == CHB_REC_EPOCH) seen.push_back(bench.record_sample(record));
    forward(record);
  };
  bench.bring_up();
  bench.run_to(3000);

  // CHANNELS
  std::vector<int> channels;
  while (channels.size() < size_t(main_count + wide_count)) {
    int ch = int(env.rand(chb::kChannels));
    if (std::find(channels.begin(), channels.end(), ch) == channels.end()) channels.push_back(ch);
  }
  uint64_t start = bench.now() + 1500;
  for (int k = 0; k < main_count + wide_count; k++) {
    bool wide = k >= main_count;
    int sat = wide ? k - main_count : k;
    bench.config_ca(channels[k], wide ? 5 + 11 * sat : 2 + 9 * sat);
    uint64_t at = start + env.rand(500);
    chb::Command cmd = wide ? bench.start_for(channels[k], size_t(sat), 2 * at + env.rand(2), 1, chb::kStreamWide)
                            : bench.start_for(channels[k], size_t(sat), at, 1, uint32_t(k % NUM_STREAMS));
    cmd.code_len = SHORT_CODE;
    cmd.code_phase %= uint64_t(SHORT_CODE) << 32;
    expect_outcome(env, issue(bench, cmd), chb::kAccepted, strf("start of channel %d", channels[k]).c_str());
  }

  // EPOCH BOOKKEEPING
  // opened holds every epoch the design has opened, as the reads after each clear show, and plan
  // the epochs open at the last enable followed by those of the new settings that may open.
  chb::EpochConfig cfg;
  std::vector<uint64_t> opened, plan;
  uint64_t deadline = ~0ull;
  unsigned most_open = 0;

  auto note_open = [&](unsigned open) {
    most_open = std::max(most_open, open);
    env.check(open <= 2,
              strf("TIME_STATUS shows %u open epochs at sample %llu", open, (unsigned long long)bench.now()));
  };
  auto watch = [&](uint64_t until) {
    while (bench.now() < until) {
      bench.run_to(std::min(until, bench.now() + 160));
      note_open(epochs_open(env));
    }
  };
  auto open_after = [&](const EpochState& state) {
    std::vector<uint64_t> open;
    for (uint64_t sample : opened)
      if (!state.valid || sample > state.done) open.push_back(sample);
    return open;
  };
  // The open count takes in a completed epoch until its record is written, so the state is
  // read again until the record of the last completed epoch has been seen
  auto settled_state = [&]() {
    EpochState state = read_epoch_state(env);
    for (int tries = 0; state.valid && std::find(seen.begin(), seen.end(), state.done) == seen.end(); tries++) {
      if (tries == 100) {
        env.check(false, strf("no record of the epoch at %llu, which TIME_EPOCH_DONE shows complete",
                              (unsigned long long)state.done));
        break;
      }
      bench.run_cycles(200);
      state = read_epoch_state(env);
    }
    note_open(state.open);
    return state;
  };
  auto settings = [&]() {
    return strf("first %llu INT %u NUM %u DEN %u", (unsigned long long)cfg.first, cfg.per_int, cfg.num, cfg.den);
  };

  // Set epoch_en once no epoch that may open lies in the writer's word or the next, so that the
  // floor is known whichever word the writer has reached when the write lands
  auto enable = [&]() {
    uint64_t begin = env.sim().core_cycle();
    for (;;) {
      EpochState state = settled_state();
      std::vector<uint64_t> open = open_after(state);
      env.check(open.size() == state.open,
                strf("TIME_STATUS shows %u open epochs, the harness has%s open after %llu", state.open,
                     sample_list(open, 0, 4).c_str(), (unsigned long long)state.done));
      uint64_t writer = env.ring_wr_word();
      uint64_t latest = opened.empty() ? 0 : opened.back();
      std::vector<uint64_t> fresh = eligible_epochs(cfg, 16 * writer, opened.empty() ? nullptr : &latest, PLAN_LENGTH);
      std::vector<uint64_t> candidate = open;
      candidate.insert(candidate.end(), fresh.begin(), fresh.end());
      uint64_t limit = clear_deadline(candidate);
      if (fresh.front() / 16 >= writer + 2 && limit >= bench.now() + MIN_WINDOW) {
        env.wr(CHB_TIME_CTRL, CHB_TIME_CTRL_EPOCH_EN);
        uint64_t after = env.ring_wr_word();
        env.check(fresh.front() / 16 >= after,
                  strf("harness: the ring writer went from word %llu to %llu around the enable, past the epoch at %llu",
                       (unsigned long long)writer, (unsigned long long)after, (unsigned long long)fresh.front()));
        bench.model.set_epochs(cfg, true, 16 * writer);
        plan = candidate;
        deadline = limit;
        return strf("writer at word %llu, open%s, next%s", (unsigned long long)writer, sample_list(open, 0, 2).c_str(),
                    sample_list(fresh, 0, 3).c_str());
      }
      if (env.sim().core_cycle() >= begin + 400000) {
        env.check(false, "harness: no instant found to set epoch_en");
        return std::string("epoch_en not set");
      }
      env.sim().cycles(24);
    }
  };

  // Clear epoch_en and tell the model which epochs the design opened
  auto clear = [&]() {
    env.wr(CHB_TIME_CTRL, 0);
    uint64_t cleared = bench.now();
    env.check(deadline == ~0ull || cleared <= deadline + CLEAR_MARGIN - 16,
              strf("harness: epoch_en cleared at sample %llu, the writer may have reached the epoch after %llu",
                   (unsigned long long)cleared, (unsigned long long)deadline));
    EpochState state = settled_state();
    size_t completed = 0;
    while (state.valid && completed < plan.size() && plan[completed] <= state.done) completed++;
    bool known = !state.valid || std::find(opened.begin(), opened.end(), state.done) != opened.end() ||
                 std::find(plan.begin(), plan.end(), state.done) != plan.end();
    env.check(known, strf("TIME_EPOCH_DONE at %llu, no epoch the harness expects (open%s, next%s)",
                          (unsigned long long)state.done, sample_list(plan, 0, 2).c_str(),
                          sample_list(plan, 2, 3).c_str()));
    env.check(completed + state.open <= plan.size(), "harness: more open epochs than planned");
    size_t count = std::min(plan.size(), completed + state.open);
    for (size_t k = 0; k < count; k++)
      if (opened.empty() || plan[k] > opened.back()) opened.push_back(plan[k]);
    if (count) bench.model.open_epochs_through(plan[count - 1]);
    bench.model.set_epochs(cfg, false);
    deadline = ~0ull;
    return state;
  };

  // Short windows let an epoch or two open, long ones many
  auto window = [&]() {
    uint64_t length = env.rand(2) ? 16 + env.rand(400) : 400 + env.rand(6000);
    watch(std::min(bench.now() + length, deadline));
  };

  // Settings drawn for a placement against the open epochs and the writer
  auto draw = [&](Placement& place, const std::vector<uint64_t>& open, uint64_t writer) {
    chb::EpochConfig next;
    switch (env.rand(4)) {
      case 0: next.per_int = 16 + uint32_t(env.rand(48)); break;
      case 1: next.per_int = 16 * (1 + uint32_t(env.rand(16))); break;
      case 2: next.per_int = 64 + uint32_t(env.rand(700)); break;
      default: next.per_int = 700 + uint32_t(env.rand(1800)); break;
    }
    next.num = 0;
    next.den = 1;
    if (next.per_int % 16 != 0 || env.rand(2)) {
      next.den = env.rand(2) ? 2 + uint32_t(env.rand(30)) : 1 + uint32_t(env.rand(65535));
      next.num = uint32_t(env.rand(next.den));
    }

    bool room = false;
    for (uint64_t sample : open) room = room || sample % 16 != 15;
    if (open.empty() && (place == kInsideOpenBlock || place == kAtOrBeforeOpen))
      place = env.rand(2) ? kAfterOpen : kBehindWriter;
    if (place == kInsideOpenBlock && !room) place = kAtOrBeforeOpen;
    // Mostly the latest open epoch, whose block no earlier rule covers
    uint64_t target = open.empty() ? 0 : env.rand(4) ? open.back() : open[env.rand(open.size())];
    if (place == kInsideOpenBlock)
      while (target % 16 == 15) target = open[env.rand(open.size())];
    switch (place) {
      case kInsideOpenBlock: next.first = target + 1 + env.rand(15 - target % 16); break;
      case kAtOrBeforeOpen:
        next.first = env.rand(4) ? target - std::min<uint64_t>(target, 1 + env.rand(3 * next.per_int + 64)) : target;
        break;
      case kAfterOpen: {
        uint64_t block = std::max(open.empty() ? 0 : open.back() / 16 + 1, writer + 4);
        next.first = 16 * block + (env.rand(2) ? env.rand(32) : env.rand(3000));
        break;
      }
      default: next.first = 16 * writer - std::min<uint64_t>(16 * writer, 1 + env.rand(4000)); break;
    }

    // A short period needs its first epoch well ahead of the writer, or no instant for the enable is found
    uint64_t latest = opened.empty() ? 0 : opened.back();
    if (next.per_int < 64 &&
        eligible_epochs(next, 16 * writer, opened.empty() ? nullptr : &latest, 1).front() / 16 < writer + 16)
      next.per_int = 64 + uint32_t(env.rand(960));
    return next;
  };

  auto write_settings = [&]() {
    uint64_t first = env.index_of(cfg.first);
    env.wr(CHB_EPOCH_FIRST_LO, uint32_t(first));
    env.wr(CHB_EPOCH_FIRST_HI, uint32_t(first >> 32) & 0xFFFF);
    env.wr(CHB_EPOCH_PER_INT, cfg.per_int);
    env.wr(CHB_EPOCH_PER_FRAC, cfg.num | (cfg.den << CHB_EPOCH_PER_DEN_SHIFT));
  };

  // FIRST SETTINGS
  cfg.first = start + 600 + env.rand(1000);
  cfg.per_int = 300 + uint32_t(env.rand(700));
  cfg.num = 0;
  cfg.den = 1;
  write_settings();
  std::string label = "first settings";
  env.note(label + ": " + settings() + ", " + enable());

  // ROUNDS
  std::vector<std::pair<Placement, Timing>> rounds = {
      {kInsideOpenBlock, kAtOnce}, {kInsideOpenBlock, kOneOpen}, {kAtOrBeforeOpen, kAtOnce},
      {kAtOrBeforeOpen, kOneOpen}, {kAfterOpen, kAtOnce},        {kAfterOpen, kAllDone},
      {kBehindWriter, kAtOnce},    {kBehindWriter, kAllDone}};
  for (int k = 0; k < 8; k++) rounds.push_back({Placement(env.rand(4)), Timing(env.rand(3))});
  std::shuffle(rounds.begin(), rounds.end(), env.rng());
  std::array<unsigned, 4> placed{};
  unsigned round = 0;
  uint32_t overruns = 0;
  auto check_overruns = [&](const EpochState& state) {
    env.check(state.overruns == overruns, strf("%s: TIME_STATUS.meas_overruns went from %u to %u", label.c_str(),
                                               overruns, state.overruns));
    overruns = state.overruns;
  };
  for (auto [place, timing] : rounds) {
    round++;
    window();
    EpochState state = clear();
    check_overruns(state);
    unsigned left = timing == kAtOnce ? 2 : timing == kOneOpen ? 1 : 0;
    for (uint64_t limit = bench.now() + 40000; state.open > left && bench.now() < limit;) {
      watch(bench.now() + 48);
      state = settled_state();
    }
    env.check(state.open <= left, strf("round %u: %u epochs still open 40,000 samples after the enable was cleared",
                                       round, state.open));
    std::vector<uint64_t> open = open_after(state);
    uint64_t writer = env.ring_wr_word();
    cfg = draw(place, open, writer);
    placed[place]++;
    write_settings();
    std::string how = enable();
    label = strf("round %u", round);
    env.note(strf("%s, %s: %s, %s, %s", label.c_str(), timing_name(timing), placement_name(place),
                  settings().c_str(), how.c_str()));
  }

  // LAST EPOCHS
  window();
  EpochState state = clear();
  check_overruns(state);
  for (uint64_t limit = bench.now() + 40000; state.open && bench.now() < limit;) {
    watch(bench.now() + 200);
    state = settled_state();
  }
  env.check(state.open == 0, strf("%u epochs still open at the end", state.open));
  bench.run_to(bench.now() + 2000);
  bench.finish();
  env.meas().on_record = forward;

  // RECORDS
  std::vector<uint64_t> modeled;
  for (const auto& entry : bench.model.epochs()) modeled.push_back(entry.first);
  for (size_t k = 1; k < seen.size(); k++)
    env.check(seen[k] > seen[k - 1], strf("epoch record %zu at %llu after one at %llu", k,
                                          (unsigned long long)seen[k], (unsigned long long)seen[k - 1]));
  auto first_difference = [](const std::vector<uint64_t>& a, const std::vector<uint64_t>& b) {
    size_t k = 0;
    while (k < a.size() && k < b.size() && a[k] == b[k]) k++;
    return k;
  };
  size_t k = first_difference(seen, modeled);
  env.check(seen == modeled, strf("%zu epoch records, the model has %zu epochs: from record %zu the records are at%s, "
                                  "the model's at%s", seen.size(), modeled.size(), k, sample_list(seen, k, 4).c_str(),
                                  sample_list(modeled, k, 4).c_str()));
  k = first_difference(seen, opened);
  env.check(seen == opened, strf("%zu epoch records, %zu epochs opened as TIME_STATUS showed: from record %zu the "
                                 "records are at%s, the opened ones at%s", seen.size(), opened.size(), k,
                                 sample_list(seen, k, 4).c_str(), sample_list(opened, k, 4).c_str()));
  env.check(state.overruns == 0, strf("TIME_STATUS.meas_overruns %u at the end", state.overruns));
  env.check(!(env.rd(CHB_IRQ_STATUS) & CHB_IRQ_EPOCH_LOST), "IRQ_STATUS.epoch_lost set");
  env.check(bench.epochs_checked() == seen.size() && seen.size() >= 10,
            strf("%llu of %zu epoch records checked against the model", (unsigned long long)bench.epochs_checked(),
                 seen.size()));
  for (int ch : channels)
    env.check(bench.dumps_seen(ch) >= 2, strf("channel %d: %llu dumps", ch, (unsigned long long)bench.dumps_seen(ch)));
  env.note(strf("%zu epoch records checked, at most %u open; placements: %u in an open block, %u at or before, "
                "%u after, %u behind the writer; %llu dumps checked", seen.size(), most_open, placed[0], placed[1],
                placed[2], placed[3], (unsigned long long)bench.dumps_checked()));
}
