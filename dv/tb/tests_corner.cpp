#include "tb_acq.h"
#include "tb_fast.h"

using namespace tb;

namespace {

constexpr uint64_t seed_acq_handoff_epoch = 0xAC0E'0001;

constexpr int kPrn = 19;
constexpr double kDoppler = -2400.0;

chb::AcqRequest handoff_request(AcqDriver& acq, int channel, uint32_t lead)
{
  chb::AcqRequest q = fast_gps(acq, kPrn, acq.behind(kFastPeriodWords - 48), 0, 4, kDoppler);
  q.hand_en = true;
  q.hand_chan = uint32_t(channel);
  q.hand_int = 1;
  q.hand_lead = lead;
  return q;
}

// Every latch of the channel in the model's epochs, which the design's records matched bit for bit.
// Returns the number of epochs that fell between the arm word and the start sample.
unsigned check_latches(Env& env, Bench& bench, int channel, const chb::AcqResult& result, uint32_t lead,
                       const std::string& what)
{
  uint64_t armed = result.s_h - 16 * uint64_t(lead);
  unsigned between = 0;
  bool first_seen = false;
  for (const auto& kv : bench.model.epochs()) {
    const chb::Epoch& epoch = kv.second;
    const chb::EpochEntry& entry = epoch.entry[channel];
    if (epoch.sample < result.s_h) {
      if (epoch.sample > armed) between++;
      env.check(!entry.valid, strf("%s: epoch %llu before the start sample %llu latched channel %d", what.c_str(),
                                   (unsigned long long)epoch.sample, (unsigned long long)result.s_h, channel));
      continue;
    }
    const PhaseTrack& track = bench.track(channel);
    if (epoch.sample >= track.stop_sample()) continue;
    env.check(entry.valid, strf("%s: epoch %llu at or after the start sample %llu left channel %d inactive",
                                what.c_str(), (unsigned long long)epoch.sample, (unsigned long long)result.s_h, channel));
    if (first_seen || !entry.valid) continue;
    first_seen = true;
    env.check(track.start_sample() == result.s_h,
              strf("%s: channel %d started at %llu, record gives %llu", what.c_str(), channel,
                   (unsigned long long)track.start_sample(), (unsigned long long)result.s_h));
    env.check(entry.code_phase == track.code_phase(epoch.sample) && entry.code_periods == track.periods(epoch.sample) &&
                  entry.carr_phase == track.carrier(epoch.sample) && entry.sec_index == 0,
              strf("%s: first latch of channel %d at %llu: p 0x%llx K %u c 0x%llx j %u", what.c_str(), channel,
                   (unsigned long long)epoch.sample, (unsigned long long)entry.code_phase, entry.code_periods,
                   (unsigned long long)entry.carr_phase, entry.sec_index));
    if (epoch.sample == result.s_h)
      env.check(entry.code_phase == result.phi_h && entry.code_periods == 0 && entry.carr_phase == 0,
                strf("%s: latch at the start sample: p 0x%llx (phi_h 0x%llx) K %u c 0x%llx", what.c_str(),
                     (unsigned long long)entry.code_phase, (unsigned long long)result.phi_h, entry.code_periods,
                     (unsigned long long)entry.carr_phase));
    env.note(strf("%s: first latch of channel %d at %llu, %llu samples after the start", what.c_str(), channel,
                  (unsigned long long)epoch.sample, (unsigned long long)(epoch.sample - result.s_h)));
  }
  env.check(first_seen, strf("%s: no epoch latched channel %d", what.c_str(), channel));
  return between;
}

}  // namespace

// MEASUREMENT EPOCH DURING A HANDOFF

TB_TEST(acq_handoff_epoch, seed_acq_handoff_epoch, true)
{
  Bench bench(env, gen_config(env));
  bench.gen.add(fast_sat(env, kPrn, 54.0, kDoppler));
  bench.bring_up();
  bench.run_to(16 * (kFastPeriodWords + 30));
  AcqDriver acq(bench);
  bench.config_ca(5, kPrn);
  bench.config_ca(9, kPrn);

  // Epoch on the start sample
  // Epochs are off through the search. Once the record gives S_h, epochs once a code period
  // are set to begin exactly there.
  chb::EpochConfig cfg = epochs_fast(env, 0);
  const uint32_t short_lead = 400;
  chb::AcqRequest q = handoff_request(acq, 5, short_lead);
  uint64_t search_word = env.ring_wr_word();
  AcqOutcome out = acq.search(q, "handoff, epoch on the start");
  acq.expect_found(q, out, 0, "handoff, epoch on the start");
  env.check(out.result.hand_armed, strf("handoff to channel 5 not armed (outcome %u)", out.result.hand_outcome));
  chb::AcqResult on_start = out.result;
  uint64_t span = on_start.s_h / 16 - short_lead - search_word;  // words from the search call to the handoff
  cfg.first = on_start.s_h;
  env.check(cfg.first > 16 * env.ring_wr_word() + 16 * 64,
            strf("epoch 0 at %llu is not ahead of the ring writer at word %llu", (unsigned long long)cfg.first,
                 (unsigned long long)env.ring_wr_word()));
  bench.hold(bench.now());
  bench.set_epochs(cfg, true);
  bench.release_all();
  bench.run_to(on_start.s_h + cfg.per_int + 16 * 512);
  env.check(bench.dumps_seen(5) >= 1, "no dump from channel 5");

  // Epoch between arm and start
  // The epochs run through the second search, and a lead of just over their period puts at
  // least one of them between the arm word and S_h. The search is timed so that the writer
  // has just passed an epoch when the handoff is computed, which needs a cache miss as in
  // the first search.
  const uint32_t long_lead = cfg.per_int / 16 + 300;
  acq.flush();
  uint64_t k = 1;
  while ((cfg.first + k * cfg.per_int + k * cfg.num / cfg.den) / 16 < env.ring_wr_word() + span + 64) k++;
  uint64_t target = (cfg.first + k * cfg.per_int + k * cfg.num / cfg.den) / 16 + 2;
  bench.run_to(16 * (target - span));
  while (env.ring_wr_word() < target - span) bench.run_cycles(16);
  q = handoff_request(acq, 9, long_lead);
  out = acq.search(q, "handoff, epoch before the start");
  env.note(strf("handoff computed at word %llu, aimed at %llu", (unsigned long long)(out.result.s_h / 16 - long_lead),
                (unsigned long long)target));
  acq.expect_found(q, out, 0, "handoff, epoch before the start");
  env.check(out.result.hand_armed, strf("handoff to channel 9 not armed (outcome %u)", out.result.hand_outcome));
  chb::AcqResult before_start = out.result;
  bench.run_to(before_start.s_h + cfg.per_int + 16 * 512);
  env.check(bench.dumps_seen(9) >= 1, "no dump from channel 9");

  bench.finish();
  check_latches(env, bench, 5, on_start, short_lead, "epoch on the start");
  unsigned before = check_latches(env, bench, 9, before_start, long_lead, "epoch before the start");
  env.check(before > 0, strf("no epoch between the arm word %llu and the start sample %llu",
                             (unsigned long long)(before_start.s_h / 16 - long_lead),
                             (unsigned long long)before_start.s_h));
  bool exact = false;
  for (const auto& kv : bench.model.epochs()) exact = exact || kv.second.sample == on_start.s_h;
  env.check(exact, strf("no epoch at the start sample %llu", (unsigned long long)on_start.s_h));
  env.note(strf("S_h %llu and %llu, %u epochs between arm and start, %llu dumps and %llu epochs checked",
                (unsigned long long)on_start.s_h, (unsigned long long)before_start.s_h, before,
                (unsigned long long)bench.dumps_checked(), (unsigned long long)bench.epochs_checked()));
}
