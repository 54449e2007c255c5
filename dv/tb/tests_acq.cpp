#include <algorithm>
#include <cmath>

#include "tb_acq.h"
#include "tb_fast.h"

using namespace tb;

namespace {

namespace reg = chb::acq_reg;

constexpr uint64_t seed_acq_gps_detect = 0xAC01'0001;
constexpr uint64_t seed_acq_noise_only = 0xAC01'0002;
constexpr uint64_t seed_acq_confirm = 0xAC01'0003;
constexpr uint64_t seed_acq_sizes = 0xAC01'0004;
constexpr uint64_t seed_acq_memory_code = 0xAC01'0005;
constexpr uint64_t seed_acq_cache = 0xAC01'0006;
constexpr uint64_t seed_acq_handoff = 0xAC01'0007;
constexpr uint64_t seed_acq_refusals = 0xAC01'0008;
constexpr uint64_t seed_acq_abort_break = 0xAC01'0009;
constexpr uint64_t seed_acq_core_reset = 0xAC01'000A;
constexpr uint64_t seed_acq_overrun = 0xAC01'000B;
constexpr uint64_t seed_acq_integration = 0xAC01'000C;
constexpr uint64_t seed_acq_target = 0xAC01'000D;

chb::gen::Satellite sky_sat(Env& env, int prn, double cn0, double doppler)
{
  chb::gen::Satellite sat = satellite(env, prn, cn0);
  sat.doppler_hz = doppler;
  sat.doppler_rate = 0.0;
  return sat;
}

// Memory code chips into the code RAM at base
void load_code(AcqDriver& acq, uint32_t base, const std::vector<uint8_t>& chips)
{
  std::vector<uint32_t> words((chips.size() + 31) / 32, 0);
  for (size_t x = 0; x < chips.size(); x++) words[x / 32] |= uint32_t(chips[x] & 1) << (x % 32);
  for (size_t k = 0; k < words.size(); k++) acq.write_code_ram(uint32_t(base + k) % chb::kCodeRamWords, words[k]);
}

chb::AcqRequest memory_request(AcqDriver& acq, uint64_t c0, uint32_t base, uint32_t length, uint32_t size)
{
  chb::AcqRequest q = acq.gps(1, c0, size, 8, 0.0);
  q.code.mode = 1;
  q.code.len = length;
  q.code.mem_base = base;
  q.code.g1_fb = q.code.g1_init = q.code.g2_fb = q.code.g2_init = q.code.g1_out = q.code.g2_out = 0;
  return q;
}

}  // namespace

// DETECTION

TB_TEST(acq_gps_detect, seed_acq_gps_detect, true)
{
  Bench bench(env, gen_config(env));
  const double cn0[3] = {53.0, 50.0, 56.0};
  const double dopp[3] = {-3200.0, 1750.0, 400.0};
  const int prn[3] = {4, 17, 29};
  for (int k = 0; k < 3; k++) bench.gen.add(sky_sat(env, prn[k], cn0[k], dopp[k]));
  bench.bring_up();
  bench.run_to(16 * 4200);
  AcqDriver acq(bench);
  for (int k = 0; k < 3; k++) {
    chb::AcqRequest q = acq.gps(prn[k], acq.behind(3900), 0, 8, dopp[k] + 120.0 * (k - 1));
    AcqOutcome out = acq.search(q, strf("PRN %d at %.0f dB-Hz", prn[k], cn0[k]));
    acq.expect_found(q, out, size_t(k), strf("PRN %d", prn[k]));
    env.note(strf("PRN %d: bin %u phase %u Doppler bin %u, %u cycles", prn[k], out.result.pk_bin, out.result.pk_phase,
                  out.result.pk_dopp, out.acq_cycles));
  }
  // A code absent from the sky
  chb::AcqRequest q = acq.gps(9, acq.behind(3900), 0, 8, 0.0);
  AcqOutcome out = acq.search(q, "absent PRN 9");
  env.check(!out.result.detected, "absent PRN 9 detected");
  bench.finish();
}

TB_TEST(acq_noise_only, seed_acq_noise_only, true)
{
  Bench bench(env, gen_config(env));
  bench.bring_up();
  bench.run_to(16 * 4200);
  AcqDriver acq(bench);
  for (int prn : {1, 2}) {
    chb::AcqRequest q = acq.gps(prn, acq.behind(3900), 0, 16, 0.0);
    q.thresh = 16 * 256;
    AcqOutcome out = acq.search(q, strf("noise, PRN %d", prn));
    env.check(!out.result.above && !out.result.detected, strf("noise alone above the threshold for PRN %d", prn));
  }
  bench.finish();
}

// CONFIRMATION: 3 OF 5

TB_TEST(acq_confirm, seed_acq_confirm, true)
{
  Bench bench(env, gen_config(env));
  bench.gen.add(fast_sat(env, 8, 55.0, 900.0));
  // Its code runs 2,000 ppm fast, so the code bin moves two bins per period between dwells
  chb::gen::Satellite drift = fast_sat(env, 13, 57.0, -600.0);
  drift.chip_hz *= 1.002;
  bench.gen.add(drift);
  bench.bring_up();
  bench.run_to(16 * (kFastPeriodWords + 30));
  AcqDriver acq(bench);

  chb::AcqRequest q = fast_gps(acq, 8, acq.behind(kFastPeriodWords - 48), 0, 4, 900.0);
  q.conf_m = 3;
  q.conf_n = 5;
  AcqOutcome out = acq.search(q, "3 of 5 passing");
  acq.expect_found(q, out, 0, "3 of 5 passing");
  env.check(out.result.passed == 3 && out.result.dwells.size() >= 3,
            strf("3 of 5 passing: %u of %zu dwells passed", out.result.passed, out.result.dwells.size()));

  q = fast_gps(acq, 13, acq.behind(kFastPeriodWords - 48), 0, 4, -600.0);
  q.conf_m = 3;
  q.conf_n = 5;
  q.thresh = 10 * 256;
  out = acq.search(q, "3 of 5 failing");
  env.check(out.result.above && !out.result.detected && out.result.dwells.size() == 3 && out.result.passed == 0,
            strf("3 of 5 failing: above %d detected %d, %u of %zu dwells passed", out.result.above,
                 out.result.detected, out.result.passed, out.result.dwells.size()));
  bench.finish();
}

// SIZES, MEMORY CODE, PHASES

TB_TEST(acq_sizes, seed_acq_sizes, true)
{
  Bench bench(env, gen_config(env));
  bench.gen.add(sky_sat(env, 22, 56.0, 2100.0));
  bench.bring_up();
  bench.run_to(16 * 4200);
  AcqDriver acq(bench);
  for (uint32_t size : {1u, 2u}) {
    chb::AcqRequest q = acq.gps(22, acq.behind(3900), size, 4, 2100.0);
    AcqOutcome out = acq.search(q, strf("%u bins", q.bins()));
    acq.expect_found(q, out, 0, strf("%u bins", q.bins()));
    env.note(strf("%u bins: %u cycles", q.bins(), out.acq_cycles));
  }
  bench.finish();
}

TB_TEST(acq_memory_code, seed_acq_memory_code, true)
{
  Bench bench(env, gen_config(env));
  const uint32_t length = 2000;
  chb::gen::Satellite sat = sky_sat(env, 0, 55.0, -1300.0);
  sat.prn = 0;
  sat.chips = chb::gen::SigGen::random_code(length, env.options().seed);
  sat.chip_hz = chb::gen::kChipHz * length / 1023.0;
  sat.code_phase = double(env.rand(length * 16)) / 16.0;
  bench.gen.add(sat);
  bench.bring_up();
  bench.run_to(16 * 4200);
  AcqDriver acq(bench);
  const uint32_t base = 8150;  // the code wraps past the end of the code RAM
  load_code(acq, base, sat.chips);
  chb::AcqRequest q = memory_request(acq, acq.behind(3900), base, length, 1);
  q.dopp_start = int32_t(acq.dopp_word(-1300.0, q.dec_step) - 4 * q.dopp_step);
  AcqOutcome out = acq.search(q, "random memory code");
  acq.expect_found(q, out, 0, "random memory code", length);

  // Every start phase count, with the same spectrum from the cache
  for (uint32_t phases = 1; phases <= 3; phases++) {
    q.c0 = acq.behind(3900);
    q.phases = phases;
    q.dopp_count = 2;
    q.dopp_start = int32_t(acq.dopp_word(-1300.0, q.dec_step));
    out = acq.search(q, strf("%u phases", phases));
    env.check(out.hit, strf("%u phases: the spectrum was not taken from the cache", phases));
    env.check(out.result.pk_phase < phases, strf("%u phases: peak at phase %u", phases, out.result.pk_phase));
  }
  bench.finish();
}

// SPECTRUM CACHE

TB_TEST(acq_cache, seed_acq_cache, true)
{
  Bench bench(env, gen_config(env));
  const uint32_t length = 1023;
  std::vector<uint8_t> code_a = chb::gen::SigGen::random_code(length, 0xA);
  std::vector<uint8_t> code_b = chb::gen::SigGen::random_code(length, 0xB);
  chb::gen::Satellite sat_a = sky_sat(env, 0, 55.0, 500.0);
  sat_a.prn = 0;
  sat_a.chips = code_a;
  chb::gen::Satellite sat_b = sat_a;
  sat_b.chips = code_b;
  sat_b.code_phase = std::fmod(sat_a.code_phase + 400.0, 1023.0);
  bench.gen.add(sat_a);
  bench.gen.add(sat_b);
  bench.bring_up();
  bench.run_to(16 * 4200);
  AcqDriver acq(bench);
  env.check(env.rd(reg::kCache) == 0, "ACQ_CACHE not empty after reset");

  // Gold code: miss, then hit
  chb::AcqRequest gold = acq.gps(3, acq.behind(3900), 0, 2, 0.0);
  AcqOutcome cold = acq.search(gold, "Gold code, cold");
  env.check(!cold.hit && env.rd(reg::kCache) == 0x01, strf("cold search: ACQ_CACHE 0x%x", env.rd(reg::kCache)));
  gold.c0 = acq.behind(3900);
  AcqOutcome warm = acq.search(gold, "Gold code, warm");
  env.check(warm.hit, "second search of the same code missed the cache");
  env.note(strf("cold %u cycles, warm %u cycles", cold.acq_cycles, warm.acq_cycles));

  // Memory code A, then B written over it: the slot is invalidated and B is found
  const uint32_t base = 300;
  load_code(acq, base, code_a);
  chb::AcqRequest mem = memory_request(acq, acq.behind(3900), base, length, 0);
  mem.dopp_count = 2;
  mem.dopp_start = int32_t(acq.dopp_word(500.0, mem.dec_step));
  AcqOutcome first = acq.search(mem, "memory code A");
  acq.expect_found(mem, first, 0, "memory code A", length);
  uint32_t cache = env.rd(reg::kCache);
  env.check(cache == 0x03, strf("ACQ_CACHE 0x%x with two codes", cache));
  load_code(acq, base, code_b);
  cache = env.rd(reg::kCache);
  env.check(cache == 0x01, strf("ACQ_CACHE 0x%x after the code RAM write, the memory-code slot stays", cache));
  mem.c0 = acq.behind(3900);
  AcqOutcome second = acq.search(mem, "memory code B in the same words");
  env.check(!second.hit, "search after the rewrite hit the cache");
  acq.expect_found(mem, second, 1, "memory code B", length);

  // A write outside the region leaves the slot, a flush empties the cache
  acq.write_code_ram(base + 40, 0x12345678);
  env.check(env.rd(reg::kCache) == acq.engine.cache_valid(), "ACQ_CACHE after a write outside the region");
  acq.flush();
  env.check(env.rd(reg::kCache) == 0, strf("ACQ_CACHE 0x%x after a flush", env.rd(reg::kCache)));
  gold.c0 = acq.behind(3900);
  AcqOutcome after = acq.search(gold, "Gold code after the flush");
  env.check(!after.hit, "search after a flush hit the cache");

  // Nine codes: the least recently used slot goes
  for (int prn = 10; prn < 19; prn++) {
    chb::AcqRequest q = acq.gps(prn, acq.behind(3900), 0, 1, 0.0);
    q.phases = 1;
    acq.search(q, strf("PRN %d into the cache", prn));
  }
  env.note(strf("ACQ_CACHE 0x%02x after nine codes", env.rd(reg::kCache)));
  bench.finish();
}

// HANDOFF

TB_TEST(acq_handoff, seed_acq_handoff, true)
{
  Bench bench(env, gen_config(env));
  bench.gen.add(fast_sat(env, 19, 54.0, -2400.0));
  bench.bring_up();
  bench.run_to(16 * (kFastPeriodWords + 30));
  AcqDriver acq(bench);
  // Epochs every code period run through the handoff
  bench.hold(bench.now());
  bench.set_epochs(epochs_fast(env, bench.now() + 5000), true);
  bench.release_all();
  bench.config_ca(5, 19);

  chb::AcqRequest q = fast_gps(acq, 19, acq.behind(kFastPeriodWords - 48), 0, 4, -2400.0);
  q.hand_en = true;
  q.hand_chan = 5;
  q.hand_int = 2;
  q.hand_lead = 200;
  AcqOutcome out = acq.search(q, "search with handoff");
  acq.expect_found(q, out, 0, "search with handoff");
  env.check(out.result.hand_armed, strf("handoff not armed (outcome %u)", out.result.hand_outcome));
  // The first dump closes two code periods after S_h, which is 200 words ahead of the writer
  bench.run_to(bench.now() + 16 * kFastPeriodWords * 5 / 2);
  env.check(bench.dumps_seen(5) >= 1, "no dump from the handed-off channel");

  // A second handoff to the same, now active, channel is refused as state
  q.c0 = acq.behind(kFastPeriodWords - 48);
  out = acq.search(q, "handoff to a busy channel");
  env.check(out.result.detected && !out.result.hand_armed && out.result.hand_outcome == chb::kState,
            strf("handoff to a busy channel: detected %d armed %d outcome %u", out.result.detected,
                 out.result.hand_armed, out.result.hand_outcome));
  bench.run_to(bench.now() + 16 * kFastPeriodWords * 2);
  bench.finish();
  env.note(strf("%llu dumps and %llu epochs checked", (unsigned long long)bench.dumps_checked(),
                (unsigned long long)bench.epochs_checked()));
}

// ERRORS

TB_TEST(acq_refusals, seed_acq_refusals, true)
{
  Bench bench(env, gen_config(env));
  bench.gen.add(sky_sat(env, 2, 50.0, 0.0));
  bench.bring_up();
  bench.run_to(16 * 4200);
  AcqDriver acq(bench);

  auto refused = [&](chb::AcqRequest q, uint32_t want, const char* what) {
    uint32_t refusal = acq.start(q, what);
    env.check(refusal == want, strf("%s: refusal %u (%s), expected %u (%s)", what, refusal,
                                    chb::acq_refusal_name(refusal), want, chb::acq_refusal_name(want)));
    if (refusal == chb::kAcqAccepted) {
      acq.wait_done(4000000, what);
      acq.check_result(what);
    }
  };
  chb::AcqRequest q = acq.gps(2, acq.behind(3900), 0, 4, 0.0);
  chb::AcqRequest bad = q;
  bad.dopp_count = 0;
  refused(bad, chb::kAcqRange, "no Doppler bin");
  bad = q;
  bad.code.len = 4 * 1024 + 1;
  refused(bad, chb::kAcqRange, "code longer than four times the bins");
  bad = q;
  bad.conf_n = 2;
  bad.conf_m = 3;
  refused(bad, chb::kAcqRange, "M above N");
  bad = q;
  bad.coh = 10;
  bad.ncoh = 2;
  refused(bad, chb::kAcqSize, "capture of 81,923 samples");
  bench.run_to(16 * 6000);
  bad = q;
  bad.c0 = 16 * (env.ring_wr_word() - 4096 + 72) - 4000;
  refused(bad, chb::kAcqOld, "capture start older than the ring");
  bad = q;
  bad.c0 = 16 * env.ring_wr_word() + (1ull << 24) + 100000;
  refused(bad, chb::kAcqAhead, "capture start too far ahead");
  if (NUM_STREAMS == 1) {
    bad = q;
    bad.stream = 1;
    refused(bad, chb::kAcqStream, "stream absent from the build");
  }

  // A request while busy leaves the running search alone
  q.c0 = acq.behind(3900);
  env.check(acq.start(q, "search") == chb::kAcqAccepted, "search refused");
  chb::AcqRequest other = acq.gps(3, acq.behind(3000), 0, 2, 0.0);
  acq.start_refused_while_busy(other, "start while busy");
  acq.wait_done(4000000, "search with a refused start in its course");
  AcqOutcome out = acq.check_result("search with a refused start in its course", chb::kAcqErrNone);
  env.check(out.result.detected, "search disturbed by the refused start");

  // Abort while idle is ignored
  acq.abort();
  uint32_t status = env.rd(reg::kStatus);
  env.check(!(status & reg::kStatusBusy) && reg::status_error(status) == 0 && bench.acq_records().empty(),
            strf("abort while idle: ACQ_STATUS 0x%08x", status));
  bench.run_cycles(20000);
  env.check(bench.acq_records().empty(), "abort while idle wrote a record");
  bench.finish();
}

TB_TEST(acq_abort_break, seed_acq_abort_break, true)
{
  Bench bench(env, gen_config(env));
  bench.gen.add(sky_sat(env, 6, 53.0, 0.0));
  bench.bring_up();
  bench.run_to(16 * 4200);
  AcqDriver acq(bench);

  // Abort during the search rows
  chb::AcqRequest q = acq.gps(6, acq.behind(3900), 0, 16, 0.0);
  env.check(acq.start(q, "search to abort") == chb::kAcqAccepted, "search to abort refused");
  bench.run_cycles(40000);
  acq.abort();
  acq.wait_done(100000, "aborted search");
  acq.check_result("aborted search", chb::kAcqErrAborted);

  // A new search runs normally afterwards
  q = acq.gps(6, acq.behind(3900), 0, 4, 0.0);
  acq.search(q, "search after the abort");

  // Front end disabled during a search: break error, and a search after the restart works
  q.c0 = acq.behind(3900);
  env.check(acq.start(q, "search to break") == chb::kAcqAccepted, "search to break refused");
  bench.run_cycles(30000);
  // Reads of the ended run that meet the break are counted or not by the ring's rule
  acq.expect_overruns(0, chb::kRingCountsReadsAcrossBreak ? 8 : 0);
  env.fe_stop();
  acq.wait_done(100000, "search ended by a break");
  acq.check_result("search ended by a break", chb::kAcqErrBreak);
  bench.note_break();
  env.fe_start();
  bench.run_to(16 * 4200);
  q.c0 = acq.behind(3900);
  acq.search(q, "search after the restart");
  bench.finish();
}

TB_TEST(acq_core_reset, seed_acq_core_reset, true)
{
  Bench bench(env, gen_config(env));
  // The search that the reset ends takes the 1 ms code, the one after it the fast code
  bench.gen.add(sky_sat(env, 15, 54.0, 1000.0));
  bench.gen.add(fast_sat(env, 15, 54.0, 1000.0));
  bench.bring_up();
  bench.run_to(16 * 4200);
  AcqDriver acq(bench);
  chb::AcqRequest q = acq.gps(15, acq.behind(3900), 0, 16, 1000.0);
  env.check(acq.start(q, "search to reset") == chb::kAcqAccepted, "search to reset refused");
  bench.run_cycles(50000);

  // Core reset in mid-search, then an access in the first cycle after it
  env.top().i_core_rst_n = 0;
  env.axil().abandon();
  env.mem().reset();
  env.sim().cycles(8);
  env.top().i_core_rst_n = 1;
  env.sim().step();
  uint64_t released = env.sim().core_cycle();
  env.axil().begin_read(reg::kStatus, true);
  env.axil().wait_done("first access after core reset");
  env.check(env.axil().accept_cycle() == released + 1, "first access after reset not accepted at once");
  env.check(env.axil().rdata() == 0, strf("ACQ_STATUS 0x%08x after core reset", env.axil().rdata()));
  env.check(env.rd(reg::kCache) == 0, "ACQ_CACHE not empty after core reset");
  bench.note_core_reset();
  acq.note_core_reset();

  env.setup_rings();
  env.fe_start();
  bench.run_to(16 * (kFastPeriodWords + 30));
  env.check(bench.acq_records().empty(), "a record from the search the reset ended");
  // The sky goes on from where it was while the sample index starts again, so only the
  // Doppler bin of the truth still holds
  q = fast_gps(acq, 15, acq.behind(kFastPeriodWords - 48), 0, 4, 1000.0);
  AcqOutcome out = acq.search(q, "search after the core reset");
  env.check(out.result.detected && out.result.pk_dopp == acq.truth_dopp(q, 1),
            strf("search after the core reset: detected %d at Doppler bin %u", out.result.detected, out.result.pk_dopp));
  bench.finish();
}

TB_TEST(acq_overrun, seed_acq_overrun, true)
{
  Bench bench(env, gen_config(env));
  for (int k = 0; k < 4; k++) bench.gen.add(satellite(env, 20 + k, 46.0));
  bench.bring_up();
  bench.run_to(16 * 4400);
  AcqDriver acq(bench);
  for (int ch = 0; ch < 64; ch++) bench.config_ca(ch, 20 + ch % 4);

  // 64 channels started 3,400 words back keep the correlator busy while they catch up,
  // and the capture starts at the oldest word the start rule allows
  uint64_t past = 16 * (env.ring_wr_word() - 3400);
  bench.hold(past);
  for (int ch = 0; ch < 64; ch++)
    expect_outcome(env, bench.command(bench.start_for(ch, size_t(ch % 4), past + 16 * ch, 1, ch % NUM_STREAMS)),
                   chb::kAccepted, "start in the past");
  bench.release(past);
  chb::AcqRequest q = acq.gps(20, 0, 0, 16, 0.0);
  q.c0 = 16 * (env.ring_wr_word() - 4096 + 72 + 3);  // the writer moves while the start is judged
  env.check(acq.start(q, "capture at the oldest word") == chb::kAcqAccepted, "capture at the oldest word refused");
  // The reader has only the cycles the correlator leaves free, so the writer may overtake
  // the capture. Either end is legal; an overrun must be counted and leave tracking alone.
  acq.wait_done(4000000, "search at the oldest word");
  AcqOutcome out = acq.check_result("search at the oldest word");
  env.check(out.result.error == chb::kAcqErrNone || out.result.error == chb::kAcqErrOverrun,
            strf("search at the oldest word: error %u", out.result.error));
  env.note(strf("search at the oldest word ended with error %u", out.result.error));
  bench.run_to(bench.now() + 16 * 4096);
  for (int ch = 0; ch < 64; ch++)
    env.check(!(env.rd(chb_ch_reg(ch, CHB_CH_STATUS)) & CHB_CH_STATUS_OVERRUN), strf("channel %d overran", ch));
  bench.finish();
  env.note(strf("%llu dumps checked", (unsigned long long)bench.dumps_checked()));
}

// INTEGRATION AT FULL RATE

TB_TEST(acq_noncoherent2, seed_acq_integration, true)
{
  Bench bench(env, gen_config(env));
  bench.gen.add(sky_sat(env, 31, 50.0, -700.0));
  bench.bring_up();
  bench.run_to(16 * 4200);
  AcqDriver acq(bench);
  chb::AcqRequest q = acq.gps(31, acq.behind(4000), 0, 4, -700.0);
  q.ncoh = 2;
  AcqOutcome out = acq.search(q, "non-coherent 2");
  acq.expect_found(q, out, 0, "non-coherent 2");
  env.note(strf("non-coherent 2: %u cycles", out.acq_cycles));
  bench.finish();
}

// Ten periods of capture read as the writer provides them take some minutes (outside CI)
TB_TEST(acq_coherent10, seed_acq_integration, false)
{
  Bench bench(env, gen_config(env));
  bench.gen.add(sky_sat(env, 31, 50.0, -700.0));
  bench.bring_up();
  bench.run_to(16 * 4200);
  AcqDriver acq(bench);
  chb::AcqRequest q = acq.gps(31, acq.behind(3900), 0, 4, -700.0, 10);
  AcqOutcome out = acq.search(q, "coherent 10", 8000000);
  acq.expect_found(q, out, 0, "coherent 10");
  env.note(strf("coherent 10: %u cycles", out.acq_cycles));
  bench.finish();
}

// Coherent 10 periods confirmed 3 of 5, each dwell on a new capture (outside CI)
TB_TEST(acq_coherent10_confirm, seed_acq_integration, false)
{
  Bench bench(env, gen_config(env));
  bench.gen.add(sky_sat(env, 31, 48.0, -700.0));
  bench.bring_up();
  bench.run_to(16 * 4200);
  AcqDriver acq(bench);
  chb::AcqRequest q = acq.gps(31, acq.behind(3900), 0, 4, -700.0, 10);
  q.conf_m = 3;
  q.conf_n = 5;
  AcqOutcome out = acq.search(q, "coherent 10, 3 of 5", 40000000);
  acq.expect_found(q, out, 0, "coherent 10, 3 of 5");
  bench.finish();
}

// TARGET: 64 DOPPLER BINS, FOUR PHASES, 1,024 BINS, COLD SPECTRUM

TB_TEST(acq_target, seed_acq_target, true)
{
  const uint64_t budget = 310000;
  Bench bench(env, gen_config(env));
  bench.gen.add(sky_sat(env, 24, 52.0, 3300.0));
  bench.bring_up();
  bench.run_to(16 * 4200);
  AcqDriver acq(bench);
  chb::AcqRequest q = acq.gps(24, acq.behind(3900), 0, 64, 0.0);
  q.conf_n = 0;
  AcqOutcome cold = acq.search(q, "target search, cold");
  acq.expect_found(q, cold, 0, "target search, cold");
  std::printf("target search cold: %u cycles by ACQ_CYCLES, %llu in the harness (budget %llu)\n", cold.acq_cycles,
              (unsigned long long)cold.harness_cycles, (unsigned long long)budget);
  env.check(cold.acq_cycles <= budget && cold.harness_cycles <= budget,
            strf("cold search took %u cycles (harness %llu), budget %llu", cold.acq_cycles,
                 (unsigned long long)cold.harness_cycles, (unsigned long long)budget));
  q.c0 = acq.behind(3900);
  AcqOutcome warm = acq.search(q, "target search, warm");
  env.check(warm.hit, "warm search missed the cache");
  std::printf("target search warm: %u cycles by ACQ_CYCLES, %llu in the harness\n", warm.acq_cycles,
              (unsigned long long)warm.harness_cycles);
  env.note(strf("cold %u, warm %u cycles", cold.acq_cycles, warm.acq_cycles));
  bench.finish();
}

// BLOCK FLOATING POINT

constexpr uint64_t seed_acq_weak_detect = 0xAC02'0001;
constexpr uint64_t seed_acq_strong_4096 = 0xAC02'0002;
constexpr uint64_t seed_acq_exponents_apart = 0xAC02'0003;
constexpr uint64_t seed_acq_start_step = 0xAC02'0004;
constexpr uint64_t seed_acq_handoff_wrap = 0xAC02'0005;
constexpr uint64_t seed_acq_threshold_wide = 0xAC02'0006;

namespace {

// Lowest and highest frame exponent of a traced search
std::pair<uint32_t, uint32_t> exponent_range(const chb::AcqTrace& trace)
{
  uint32_t lo = 15, hi = 0;
  for (uint32_t e : trace.row_exp) {
    lo = std::min(lo, e);
    hi = std::max(hi, e);
  }
  return {lo, hi};
}

}  // namespace

// Four blocks of 1 ms summed find a satellite at 45 dB-Hz
TB_TEST(acq_weak_detect, seed_acq_weak_detect, true)
{
  Bench bench(env, gen_config(env));
  bench.gen.add(sky_sat(env, 27, 45.0, 1900.0));
  bench.bring_up();
  bench.run_to(16 * 4200);
  AcqDriver acq(bench);
  chb::AcqRequest q = acq.gps(27, acq.behind(3900), 0, 4, 1900.0);
  q.ncoh = 4;
  q.thresh = 6 * 256;
  AcqOutcome out = acq.search(q, "45 dB-Hz, K = 4");
  acq.expect_found(q, out, 0, "45 dB-Hz, K = 4");
  env.note(strf("45 dB-Hz: peak %llu over mean sum %llu, %u cycles", (unsigned long long)out.result.peak,
                (unsigned long long)out.result.mean, out.acq_cycles));
  bench.finish();
}

// A 60 dB-Hz satellite at 4,096 bins, every field against the model
TB_TEST(acq_strong_4096, seed_acq_strong_4096, true)
{
  Bench bench(env, gen_config(env));
  bench.gen.add(sky_sat(env, 10, 60.0, -2700.0));
  bench.bring_up();
  bench.run_to(16 * 4200);
  AcqDriver acq(bench);
  chb::AcqRequest q = acq.gps(10, acq.behind(3900), 2, 4, -2700.0);
  chb::AcqTrace trace;
  acq.trace = &trace;
  AcqOutcome out = acq.search(q, "60 dB-Hz at 4,096 bins");
  acq.expect_found(q, out, 0, "60 dB-Hz at 4,096 bins");
  auto range = exponent_range(trace);
  env.note(strf("60 dB-Hz at 4,096 bins: exponents %u to %u, peak %llu, %u cycles", range.first, range.second,
                (unsigned long long)out.result.peak, out.acq_cycles));
  bench.finish();
}

// A strong CW tone on one Doppler bin of a 4-period search: its row adds the tone coherently
// and takes a lower exponent than the rows where the tone turns between periods
TB_TEST(acq_exponents_apart, seed_acq_exponents_apart, true)
{
  Bench bench(env, gen_config(env));
  bench.gen.add(sky_sat(env, 12, 50.0, 600.0));
  AcqDriver probe(bench);
  uint32_t ds = probe.dec_step(1024);
  chb::AcqRequest grid = probe.gps(12, 0, 0, 6, 600.0, 4);
  double tone_hz = probe.dopp_hz(int32_t(uint32_t(grid.dopp_start) + 4u * uint32_t(grid.dopp_step)), ds);
  chb::gen::Tone tone;
  tone.freq_hz = tone_hz;
  tone.power = 2000.0;
  tone.phase = 0.2;
  bench.gen.add(tone);
  bench.bring_up();
  bench.run_to(16 * 4200);
  AcqDriver acq(bench);
  chb::AcqRequest q = acq.gps(12, acq.behind(3900), 0, 6, 600.0, 4);
  q.phases = 1;
  chb::AcqTrace trace;
  acq.trace = &trace;
  AcqOutcome out = acq.search(q, "CW tone on Doppler bin 4");
  auto range = exponent_range(trace);
  std::string exponents;
  for (size_t row = 0; row < trace.row_exp.size(); row++)
    exponents += strf(" %u+%u", trace.row_exp[row], trace.row_gain[row]);
  env.check(range.second > range.first, strf("row exponents%s", exponents.c_str()));
  env.note(strf("tone at %.1f Hz: row exponents s0+g%s, peak at Doppler bin %u, %u cycles", tone_hz, exponents.c_str(),
                out.result.pk_dopp, out.acq_cycles));
  bench.finish();
}

// The step refusal and its place in the order of the rules, and the BOC length limit
TB_TEST(acq_start_step, seed_acq_start_step, true)
{
  Bench bench(env, gen_config(env));
  bench.gen.add(sky_sat(env, 2, 50.0, 0.0));
  bench.bring_up();
  bench.run_to(16 * 4200);
  AcqDriver acq(bench);

  auto refused = [&](chb::AcqRequest q, uint32_t want, const char* what) {
    uint32_t refusal = acq.start(q, what);
    uint32_t status = env.rd(reg::kStatus);
    bool busy = want == chb::kAcqAccepted;
    env.check(refusal == want && reg::status_refusal(status) == want && bool(status & reg::kStatusBusy) == busy,
              strf("%s: refusal %u (%s), ACQ_STATUS 0x%08x, expected %u (%s)", what, refusal,
                   chb::acq_refusal_name(refusal), status, want, chb::acq_refusal_name(want)));
    if (!busy) {
      env.check(env.rd(CHB_IRQ_STATUS) & CHB_IRQ_ACQ_ERROR, strf("%s: no IRQ_STATUS.acq_error", what));
      env.check(bench.acq_records().empty(), strf("%s: a refused start wrote a record", what));
    }
    if (refusal == chb::kAcqAccepted) {
      acq.wait_done(4000000, what);
      acq.check_result(what);
    }
  };
  chb::AcqRequest q = acq.gps(2, acq.behind(3900), 0, 4, 0.0);
  chb::AcqRequest bad = q;
  bad.dec_step = chb::kAcqMinDecStep - 1;
  refused(bad, chb::kAcqStep, "ACQ_DEC_STEP of 4,095");
  bad.dec_step = 1;
  refused(bad, chb::kAcqStep, "ACQ_DEC_STEP of 1");
  bad.dec_step = 0;
  refused(bad, chb::kAcqRange, "ACQ_DEC_STEP of 0");
  bad.dec_step = chb::kAcqMinDecStep - 1;
  bad.coh = 10;
  bad.ncoh = 2;
  refused(bad, chb::kAcqStep, "small step with an oversize capture");
  bad.dopp_count = 0;
  refused(bad, chb::kAcqRange, "small step with no Doppler bin");
  bad = q;
  bad.code.boc_en = true;
  refused(bad, chb::kAcqRange, "BOC code of 1,023 chips at 1,024 bins");
  bad.code.size = 1;
  bad.dec_step = acq.dec_step(bad.bins());
  bad.c0 = acq.behind(3900);
  refused(bad, chb::kAcqAccepted, "BOC code of 1,023 chips at 2,048 bins");

  // A search right after the refusals runs normally
  q.c0 = acq.behind(3900);
  AcqOutcome out = acq.search(q, "search after the refusals");
  acq.expect_found(q, out, 0, "search after the refusals");
  bench.finish();
}

// Peak on bin 0 at phase 0, where phi0 wraps to 0, and a handoff phase taken modulo L * 2^32
TB_TEST(acq_handoff_wrap, seed_acq_handoff_wrap, true)
{
  Bench bench(env, gen_config(env));
  chb::gen::Satellite sat = sky_sat(env, 23, 56.0, 1000.0);
  bench.gen.add(sat);
  bench.bring_up();
  bench.run_to(16 * 4200);
  AcqDriver acq(bench);
  bench.config_ca(9, 23);

  // Code phase 0 of the satellite on the capture start: k_pk = 0, p_pk = 0, or the last bin
  uint64_t c0 = acq.behind(3900);
  double chips = bench.gen.code_phase(0, double(c0));
  double per_sample = bench.gen.code_phase(0, double(c0) + 1.0) - chips;
  c0 += uint64_t(std::llround((1023.0 - std::fmod(chips, 1023.0)) / per_sample));
  chb::AcqRequest q = acq.gps(23, c0, 0, 4, 1000.0);
  q.hand_en = true;
  q.hand_chan = 9;
  q.hand_int = 1;
  q.hand_lead = 150;
  AcqOutcome out = acq.search(q, "peak at bin 0");
  acq.expect_found(q, out, 0, "peak at bin 0");
  env.check(out.result.hand_armed, strf("handoff not armed (outcome %u)", out.result.hand_outcome));
  env.note(strf("peak bin %u phase %u, phi0 0x%llx, phi_h 0x%llx", out.result.pk_bin, out.result.pk_phase,
                (unsigned long long)out.result.phi0, (unsigned long long)out.result.phi_h));
  bench.run_to(bench.now() + 16 * 4096 * 3 / 2);
  env.check(bench.dumps_seen(9) >= 1, "no dump from the handed-off channel");
  bench.finish();
}

// A code of alternating chips at L = B has all its spectrum on the Nyquist bin, and a CW tone
// an eighth of the decimated rate above the wipe-off folds onto that bin too: every cell of 256
// identical rows is near the largest, and thresh * (T >> N_B) reaches 2^61.7 (outside CI, 10 ms
// of coherent capture)
TB_TEST(acq_threshold_wide, seed_acq_threshold_wide, false)
{
  Bench bench(env, gen_config(env));
  AcqDriver probe(bench);
  double fs = 1e12 / double(env.options().clocks.smp_ps);
  chb::gen::Tone tone;
  tone.freq_hz = fs * double(probe.dec_step(1024)) / 4294967296.0 / 8.0;
  tone.power = 4000.0;
  tone.phase = 0.125;
  bench.gen.add(tone);
  bench.bring_up();
  bench.run_to(16 * 4200);
  AcqDriver acq(bench);
  for (uint32_t a = 0; a < 32; a++) acq.write_code_ram(200 + a, 0xAAAAAAAAu);
  chb::AcqRequest q = memory_request(acq, acq.behind(3900), 200, 1024, 0);
  q.coh = 10;
  q.dopp_count = 64;
  q.phases = 4;
  q.dopp_start = 0;
  q.dopp_step = 0;
  q.thresh = 0xFFFF;
  AcqOutcome out = acq.search(q, "flat surface, widest threshold product", 8000000);
  double rhs = std::log2(double(q.thresh) * double(out.result.mean));
  env.check(rhs > 61.5, strf("thresh * mean sum only 2^%.2f", rhs));
  env.note(strf("thresh * mean sum 2^%.2f, peak 2^%.2f", rhs, std::log2(double(out.result.peak))));
  bench.finish();
}
