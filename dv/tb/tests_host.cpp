#include <algorithm>
#include <cmath>

#include "tb_common.h"

using namespace tb;

namespace {

constexpr uint64_t seed_watermark_irq = 0x3A7E'0601;
constexpr uint64_t seed_irq_w1c = 0x1C1E'0602;
constexpr uint64_t seed_quiesce_resume = 0x0E5E'0603;
constexpr uint64_t seed_ring_end_bursts = 0xE2D0'0604;
constexpr uint64_t seed_meas_ring_errors = 0x3EE2'0605;
constexpr uint64_t seed_gain_dc_all64 = 0x6A64'0606;
constexpr uint64_t seed_code_ram_in_use = 0xC0DE'0607;
constexpr uint64_t seed_epoch_not_ahead = 0xE90A'0608;

constexpr uint32_t SHORT_LENGTH = 64;
constexpr uint32_t SHORT_RATE = 1u << 30;

chb::EpochConfig epochs_every(uint64_t first, uint32_t period)
{
  chb::EpochConfig cfg;
  cfg.first = first;
  cfg.per_int = period;
  cfg.num = 0;
  cfg.den = 1;
  return cfg;
}

// Channels on a 64-chip code close a dump every 256 samples
void start_short(Bench& bench, int first, int count, uint64_t at)
{
  bench.hold(at);
  for (int ch = first; ch < first + count; ch++) {
    bench.config_ca(ch, 1 + ch % 32);
    chb::Command cmd = bench.start_for(ch, 0, at + bench.env.rand(256), 1, ch % NUM_STREAMS);
    cmd.code_len = SHORT_LENGTH;
    cmd.code_rate = SHORT_RATE;
    cmd.code_phase = uint64_t(bench.env.rand(SHORT_LENGTH)) << 32;
    expect_outcome(bench.env, issue(bench, cmd), chb::kAccepted, "start");
  }
  bench.release(at);
}

uint32_t used(uint32_t wr, uint32_t rd, uint32_t size) { return (wr - rd) & (size - 1); }

}  // namespace

// WATERMARK INTERRUPTS

TB_TEST(watermark_irq, seed_watermark_irq, true)
{
  Bench bench(env, gen_config(env));
  bench.gen.add(satellite(env, 3, 45.0));
  bench.bring_up();
  bench.run_to(4000);
  const uint32_t trk_mark = 80 * 12, meas_mark = 1552 * 3;
  env.wr(CHB_RING_TRK + CHB_RING_WATERMARK, trk_mark);
  env.wr(CHB_RING_MEAS + CHB_RING_WATERMARK, meas_mark);
  start_short(bench, 0, 2, bench.now() + 2000);
  bench.set_epochs(epochs_every(bench.now() + 3000, 700), true);
  bench.run_to(bench.now() + 4000);

  struct Ring {
    RingReader& reader;
    uint32_t regs, mark, irq;
    const char* name;
  };
  const Ring rings[] = {{env.trk(), CHB_RING_TRK, trk_mark, CHB_IRQ_TRK_WM, "tracking"},
                        {env.meas(), CHB_RING_MEAS, meas_mark, CHB_IRQ_MEAS_WM, "measurement"}};
  for (int pass = 0; pass < 3; pass++) {
    // Drain, clear, then let the rings fill with reading paused
    bench.run_cycles(100);
    env.wr(CHB_IRQ_STATUS, CHB_IRQ_TRK_WM | CHB_IRQ_MEAS_WM);
    env.wr(CHB_IRQ_ENABLE, pass == 1 ? CHB_IRQ_MEAS_WM : CHB_IRQ_TRK_WM);
    bench.pause_reading(true);
    bool seen[2] = {false, false};
    for (int step = 0; step < 400 && !(seen[0] && seen[1]); step++) {
      env.sim().cycles(50 + env.rand(100));
      for (int r = 0; r < 2; r++) {
        const Ring& ring = rings[r];
        uint32_t before = used(env.rd(ring.regs + CHB_RING_WR), ring.reader.rd(), ring.reader.size());
        uint32_t status = env.rd(CHB_IRQ_STATUS);
        uint32_t after = used(env.rd(ring.regs + CHB_RING_WR), ring.reader.rd(), ring.reader.size());
        bool set = status & ring.irq;
        env.check(!set || after >= ring.mark,
                  strf("%s ring: watermark interrupt set with %u bytes used, RING_WATERMARK %u", ring.name, after, ring.mark));
        env.check(set || before < ring.mark,
                  strf("%s ring: %u bytes used, RING_WATERMARK %u, interrupt not set", ring.name, before, ring.mark));
        bool enabled = (env.rd(CHB_IRQ_ENABLE) & ring.irq) != 0;
        if (set && enabled) env.check(env.top().o_irq, strf("%s ring: o_irq low with its enabled bit set", ring.name));
        seen[r] = seen[r] || set;
      }
      // The bits stay set until cleared, so a high line must show in a later read
      bool line = env.top().o_irq;
      uint32_t enable = env.rd(CHB_IRQ_ENABLE);
      uint32_t later = env.rd(CHB_IRQ_STATUS);
      env.check(!line || (later & enable), strf("o_irq high, then IRQ_STATUS 0x%08x with IRQ_ENABLE 0x%08x", later, enable));
    }
    env.check(seen[0] && seen[1], strf("pass %d: watermark interrupts seen: tracking %d, measurement %d", pass, seen[0],
                                       seen[1]));

    // Cleared above the watermark, the bit returns with the next record
    for (int r = 0; r < 2; r++) {
      const Ring& ring = rings[r];
      env.wr(CHB_IRQ_STATUS, ring.irq);
      uint32_t wr = env.rd(ring.regs + CHB_RING_WR);
      env.sim().wait_until([&] { return env.rd(ring.regs + CHB_RING_WR) != wr; }, 100000, "the next record");
      env.sim().cycles(4);
      env.check(env.rd(CHB_IRQ_STATUS) & ring.irq,
                strf("%s ring: watermark interrupt not set again after WR advanced above the watermark", ring.name));
    }
    bench.pause_reading(false);
    bench.run_cycles(100);
  }
  env.wr(CHB_IRQ_ENABLE, 0);
  env.wr(CHB_TIME_CTRL, 0);
  bench.finish();
  env.note(strf("%llu dumps and %llu epoch records checked", (unsigned long long)bench.dumps_checked(),
                (unsigned long long)bench.epochs_checked()));
}

// WRITE-1-TO-CLEAR AND THE INTERRUPT LINE

TB_TEST(irq_w1c, seed_irq_w1c, true)
{
  Bench bench(env, gen_config(env));
  bench.bring_up();
  uint32_t status = env.rd(CHB_IRQ_STATUS);
  env.check(status & CHB_IRQ_STREAM_BREAK, strf("IRQ_STATUS 0x%08x lacks stream_break after reset", status));
  bench.run_to(3000);

  // Bits that no event sets again on their own: stream_break, cmd_refused, fe_applied
  chb::Command stop = Bench::stop_at(5, bench.now() + 5000);
  expect_outcome(env, issue(bench, stop), chb::kState, "stop of an idle channel");
  std::array<chb::FeSettings, 2> settings;
  settings[0].hist_log2 = settings[1].hist_log2 = 20;
  bench.fe_apply(settings);
  const uint32_t sticky = CHB_IRQ_STREAM_BREAK | CHB_IRQ_CMD_REFUSED | CHB_IRQ_FE_APPLIED;
  status = env.rd(CHB_IRQ_STATUS);
  env.check((status & sticky) == sticky, strf("IRQ_STATUS 0x%08x lacks one of 0x%08x", status, sticky));

  env.wr(CHB_IRQ_STATUS, 0);
  env.check((env.rd(CHB_IRQ_STATUS) & sticky) == sticky, "writing 0 to IRQ_STATUS cleared a bit");
  // Bits 31:18 of both registers read 0 and ignore writes
  env.wr(CHB_IRQ_ENABLE, 0xFFFFFFFFu);
  env.check(env.rd(CHB_IRQ_ENABLE) == CHB_IRQ_ALL, strf("IRQ_ENABLE 0x%08x after writing all ones", env.rd(CHB_IRQ_ENABLE)));
  env.check(!(env.rd(CHB_IRQ_STATUS) & ~CHB_IRQ_ALL), strf("IRQ_STATUS 0x%08x above bit 17", env.rd(CHB_IRQ_STATUS)));
  if (NUM_STREAMS == 1)
    env.check(!(env.rd(CHB_IRQ_STATUS) & (CHB_IRQ_LOCK_LOST | CHB_IRQ_LOOP_REFUSED)),
              "IRQ_STATUS.lock_lost or loop_refused set without the loop engine");
  for (int k = 0; k < 24; k++) {
    uint32_t enable = uint32_t(env.rand(CHB_IRQ_ALL + 1));
    env.wr(CHB_IRQ_ENABLE, enable);
    env.sim().cycles(2);
    uint32_t now = env.rd(CHB_IRQ_STATUS);
    env.sim().cycles(2);
    env.check(bool(env.top().o_irq) == bool(now & enable & sticky) || (now & enable & ~sticky),
              strf("o_irq %d with IRQ_STATUS 0x%08x and IRQ_ENABLE 0x%08x", int(env.top().o_irq), now, enable));
  }
  env.wr(CHB_IRQ_ENABLE, 0);
  env.wr(CHB_IRQ_STATUS, CHB_IRQ_CMD_REFUSED);
  status = env.rd(CHB_IRQ_STATUS);
  env.check(!(status & CHB_IRQ_CMD_REFUSED) && (status & (CHB_IRQ_STREAM_BREAK | CHB_IRQ_FE_APPLIED)) ==
                                                    (CHB_IRQ_STREAM_BREAK | CHB_IRQ_FE_APPLIED),
            strf("IRQ_STATUS 0x%08x after clearing cmd_refused alone", status));
  env.wr(CHB_IRQ_STATUS, sticky);
  env.check(!(env.rd(CHB_IRQ_STATUS) & sticky), "sticky bits not cleared by writing ones");

  // PPS events under a stream of clearing writes: every edge shows on o_irq,
  // including those that meet a clearing write in the same cycle
  const ClockConfig& clocks = env.sim().clocks();
  env.wr(CHB_TIME_SUB_STEP, uint32_t(std::llround(std::ldexp(double(clocks.core_ps) / double(clocks.smp_ps), 32))));
  uint64_t first = bench.now() + 3000;
  env.wr(CHB_PPS_NEXT_LO, uint32_t(first));
  env.wr(CHB_PPS_NEXT_HI, uint32_t(first >> 32));
  env.wr(CHB_PPS_PERIOD_INT, 97);
  env.wr(CHB_PPS_PERIOD_FRAC, uint32_t(env.rand(65536)));
  env.wr(CHB_PPS_WIDTH, 0);
  env.wr(CHB_IRQ_ENABLE, CHB_IRQ_PPS);
  env.pps().clear();
  env.wr(CHB_TIME_CTRL, CHB_TIME_CTRL_PPS_EN);

  std::vector<uint64_t> high;  // cycles with o_irq high
  uint64_t end = env.sim().core_cycle() + 200000;
  while (env.sim().core_cycle() < end) {
    if (!env.axil().busy()) env.axil().begin_write(CHB_IRQ_STATUS, CHB_IRQ_PPS, env.rand(2));
    env.sim().step();
    if (env.top().o_irq) high.push_back(env.sim().core_cycle());
  }
  env.axil().wait_done("last clearing write");
  env.wr(CHB_TIME_CTRL, 0);
  const auto& edges = env.pps().edges();
  unsigned missed = 0;
  for (size_t k = 0; k + 1 < edges.size(); k++) {
    uint64_t c = edges[k].cycle;
    auto it = std::lower_bound(high.begin(), high.end(), c > 4 ? c - 4 : 0);
    if (it == high.end() || *it > c + 8) {
      if (missed++ < 4) env.check(false, strf("PPS edge at cycle %llu raised no interrupt", (unsigned long long)c));
    }
  }
  env.check(edges.size() > 100, strf("%zu PPS edges", edges.size()));
  env.check(missed == 0, strf("%u of %zu PPS edges lost against a clearing write", missed, edges.size()));
  env.note(strf("%zu PPS edges, %zu cycles with o_irq high", edges.size(), high.size()));
}

// QUIESCE AND RESUME

TB_TEST(quiesce_resume, seed_quiesce_resume, true)
{
  Bench bench(env, gen_config(env));
  for (int k = 0; k < 4; k++) bench.gen.add(satellite(env, 10 + k, 46.0));
  bench.expect.allow_gaps = true;
  bench.bring_up();
  bench.run_to(4000);
  start_short(bench, 8, 8, bench.now() + 2000);
  bench.set_epochs(epochs_every(bench.now() + 3000, 1000), true);
  bench.run_to(bench.now() + 6000);
  env.check(!(env.rd(CHB_STATUS) & CHB_STATUS_IDLE), "STATUS.idle set without quiesce");

  for (int round = 0; round < 3; round++) {
    env.wr(CHB_CTRL, CHB_CTRL_QUIESCE);
    bool idle = false;
    for (int k = 0; k < 2000 && !idle; k++) {
      idle = env.rd(CHB_STATUS) & CHB_STATUS_IDLE;
      if (idle) env.check(env.mem().outstanding() == 0, "STATUS.idle with a burst outstanding");
    }
    env.check(idle, "STATUS.idle never set");
    uint64_t bursts = env.mem().bursts();
    uint32_t trk_drops = env.rd(CHB_RING_TRK + CHB_RING_DROPS), meas_drops = env.rd(CHB_RING_MEAS + CHB_RING_DROPS);
    bench.run_cycles(20000 + env.rand(20000));
    env.check(env.mem().bursts() == bursts, "bursts written while quiesced");
    env.check(env.rd(CHB_STATUS) & CHB_STATUS_IDLE, "STATUS.idle dropped while quiesced");
    env.check(env.rd(CHB_RING_TRK + CHB_RING_DROPS) > trk_drops && env.rd(CHB_RING_MEAS + CHB_RING_DROPS) > meas_drops,
              "records made while quiesced not counted as drops");
    env.wr(CHB_CTRL, 0);
    env.check(!(env.rd(CHB_STATUS) & CHB_STATUS_IDLE), "STATUS.idle still set after quiesce was cleared");
    bench.run_cycles(30000);
    env.check(env.mem().bursts() > bursts + 10, "records did not resume after quiesce");
  }
  env.wr(CHB_TIME_CTRL, 0);
  bench.finish();
  uint32_t drops = env.rd(CHB_RING_TRK + CHB_RING_DROPS) + env.rd(CHB_RING_MEAS + CHB_RING_DROPS);
  env.check(drops == env.trk().gaps() + env.meas().gaps(),
            strf("RING_DROPS %u, sequence gaps %llu", drops, (unsigned long long)(env.trk().gaps() + env.meas().gaps())));
  env.note(strf("%u drops, %llu dumps and %llu epoch records checked", drops, (unsigned long long)bench.dumps_checked(),
                (unsigned long long)bench.epochs_checked()));
}

// BURSTS AT THE RING END

TB_TEST(ring_end_bursts, seed_ring_end_bursts, true)
{
  Bench bench(env, gen_config(env));
  for (int k = 0; k < 4; k++) bench.gen.add(satellite(env, 20 + k, 46.0));
  bench.bring_up();

  // Bases off the 4 KiB grid, so the ring end falls inside a 4 KiB page
  const uint64_t trk_base = 0x1'2340'0000ull + 0xF28, meas_base = 0x1'5670'0000ull + 0x5B8;
  const unsigned trk_log2 = 12, meas_log2 = 13;
  for (RingReader* ring : {&env.trk(), &env.meas()}) ring->enable(false);
  env.trk().configure(trk_base, trk_log2, 1u << 20);
  env.meas().configure(meas_base, meas_log2, 1u << 20);
  env.trk().enable(true);
  env.meas().enable(true);
  unsigned bad = 0, wraps = 0;
  env.mem().observe = [&](const Burst& burst) {
    uint64_t end = burst.addr + 8ull * burst.beats;
    bool in_trk = burst.addr >= trk_base && end <= trk_base + (1ull << trk_log2);
    bool in_meas = burst.addr >= meas_base && end <= meas_base + (1ull << meas_log2);
    if (end == trk_base + (1ull << trk_log2) || end == meas_base + (1ull << meas_log2)) wraps++;
    if (!in_trk && !in_meas && bad++ < 4)
      env.check(false, strf("burst at 0x%010llx of %u beats leaves its ring", (unsigned long long)burst.addr, burst.beats));
  };

  bench.run_to(4000);
  start_short(bench, 0, 6, bench.now() + 2000);
  bench.set_epochs(epochs_every(bench.now() + 3000, 900), true);
  bench.run_to(bench.now() + 60000);
  env.wr(CHB_TIME_CTRL, 0);
  bench.finish();
  env.check(bad == 0, strf("%u bursts outside their ring", bad));
  env.check(wraps >= 4, strf("%u bursts end at a ring end", wraps));
  env.note(strf("%u bursts end at a ring end, %llu dumps and %llu epoch records checked", wraps,
                (unsigned long long)bench.dumps_checked(), (unsigned long long)bench.epochs_checked()));
}

// ERROR RESPONSES IN THE MEASUREMENT RING

TB_TEST(meas_ring_errors, seed_meas_ring_errors, true)
{
  Bench bench(env, gen_config(env));
  for (int k = 0; k < 4; k++) bench.gen.add(satellite(env, 14 + k, 46.0));
  bench.expect.allow_markers = true;
  bench.bring_up(16, 16);
  uint32_t size = env.meas().size();
  uint64_t base = env.meas().base();

  // Only epoch records enter the measurement ring, so record r sits at 1552 r
  const uint32_t words = CHB_REC_EPOCH_WORDS;
  struct Target {
    unsigned record, beat, resp;
    int state;
  };
  std::vector<Target> targets = {{2, 0, RESP_SLVERR, 0},   {4, 1, RESP_DECERR, 0},  {6, 15, RESP_SLVERR, 0},
                                 {8, 16, RESP_DECERR, 0},  {10, 100, RESP_SLVERR, 0}, {12, 192, RESP_DECERR, 0},
                                 {14, 193, RESP_SLVERR, 0}, {16, 64, RESP_DECERR, 0}};
  env.mem().inject = [&](const Burst& burst) -> unsigned {
    if (burst.addr < base || burst.addr >= base + size) return RESP_OKAY;
    for (auto& target : targets) {
      uint64_t header = base + (8ull * words * target.record) % size;
      uint64_t beat = base + (8ull * words * target.record + 8ull * target.beat) % size;
      if (target.state == 0 && beat >= burst.addr && beat < burst.addr + 8ull * burst.beats) {
        target.state = 1;
        return target.resp;
      }
      if (target.state == 1 && header == burst.addr && burst.beats == 1) target.state = 2;
    }
    return RESP_OKAY;
  };

  bench.run_to(4000);
  start_short(bench, 0, 6, bench.now() + 2000);
  bench.set_epochs(epochs_every(bench.now() + 3000, 1200), true);
  bench.run_to(bench.now() + 3000 + 1200 * 20);
  env.wr(CHB_TIME_CTRL, 0);
  bench.finish();

  unsigned markers = 0;
  for (const Record& marker : bench.markers()) {
    markers++;
    env.check(marker.words == words && chb_rec_info(marker.data[0]) == CHB_REC_EPOCH && marker.offset % (8 * words) == 0,
              strf("marker at 0x%x: header 0x%016llx", marker.offset, (unsigned long long)marker.data[0]));
  }
  unsigned done = 0;
  for (const auto& target : targets) done += target.state == 2;
  env.check(markers == targets.size() && done == targets.size(),
            strf("%u markers, %u marker writes for %zu failed records", markers, done, targets.size()));
  uint32_t status = env.rd(CHB_RING_MEAS + CHB_RING_STATUS);
  env.check((status & CHB_RING_STATUS_AXI_ERROR) && !(status & CHB_RING_STATUS_FATAL),
            strf("measurement RING_STATUS 0x%08x", status));
  env.check(env.rd(CHB_IRQ_STATUS) & CHB_IRQ_AXI_ERROR, "IRQ_STATUS.axi_error not set");
  env.check(env.meas().gaps() == 0, "sequence gap in the measurement ring");
  env.note(strf("%u markers, %llu epoch records checked", markers, (unsigned long long)bench.epochs_checked()));
}

// FRONT-END SETTINGS UNDER FULL TRAFFIC

TB_TEST(gain_dc_all64, seed_gain_dc_all64, true)
{
  Bench bench(env, gen_config(env));
  const int visible = 8;
  for (int k = 0; k < visible; k++) bench.gen.add(satellite(env, 1 + 4 * k, 44.0 + double(env.rand(6))));
  bench.bring_up();
  bench.run_to(5000);
  uint64_t start = bench.now() + 6000;
  bench.hold(start);
  for (int ch = 0; ch < 64; ch++) {
    bench.config_ca(ch, 1 + 4 * (ch % visible));
    expect_outcome(env, issue(bench, bench.start_for(ch, size_t(ch % visible), start + env.rand(1000), 1 + uint32_t(env.rand(2)),
                                                     ch % NUM_STREAMS)),
                   chb::kAccepted, "start");
  }
  bench.release(start);
  bench.set_epochs(epochs_1ms(env, start + 20000), true);

  uint64_t end = start + run_samples(env, 2.5);
  unsigned applies = 0;
  while (bench.now() < end) {
    bench.run_cycles(20000 + env.rand(40000));
    std::array<chb::FeSettings, 2> settings;
    for (auto& s : settings) {
      s.gain = 128 + uint32_t(env.rand(3968));
      s.dc_shift = uint32_t(env.rand(16));
      s.hist_log2 = 10 + uint32_t(env.rand(11));
    }
    bench.fe_apply(settings);
    applies++;
  }
  env.wr(CHB_TIME_CTRL, 0);
  bench.finish();
  env.note(strf("%u applies, %llu dumps and %llu epoch records checked", applies, (unsigned long long)bench.dumps_checked(),
                (unsigned long long)bench.epochs_checked()));
}

// CODE RAM WRITES WHILE A CODE IS IN USE

TB_TEST(code_ram_in_use, seed_code_ram_in_use, true)
{
  Bench bench(env, gen_config(env));
  bench.gen.add(satellite(env, 7, 48.0));
  bench.bring_up();
  bench.run_to(5000);

  // Channels 20 and 21 read the first 256 chips of PRN 7 from the code RAM, channel 22 generates them
  const uint32_t length = 256;
  chb::ChannelConfig gold;
  gold.set_gps_ca(7);
  std::vector<uint8_t> chips = chb::gold_code(gold, length);
  std::vector<uint32_t> words(length / 32, 0);
  for (size_t x = 0; x < chips.size(); x++) words[x / 32] |= uint32_t(chips[x] & 1) << (x % 32);
  const uint32_t base_same = 100, base_changed = 300;
  for (uint32_t k = 0; k < words.size(); k++) {
    bench.write_code_ram(base_same + k, words[k]);
    bench.write_code_ram(base_changed + k, words[k]);
  }
  chb::ChannelConfig mem = gold;
  mem.mode = 1;
  mem.mem_base = base_same;
  bench.config_channel(20, mem);
  mem.mem_base = base_changed;
  bench.config_channel(21, mem);
  bench.config_channel(22, gold);
  uint64_t start = bench.now() + 3000;
  bench.hold(start);
  auto start_short = [&](int ch, uint64_t at) {
    chb::Command cmd = bench.start_for(ch, 0, at, 1);
    cmd.code_len = length;
    cmd.code_phase %= uint64_t(length) << 32;
    return issue(bench, cmd);
  };
  for (int ch = 20; ch <= 22; ch++)
    expect_outcome(env, start_short(ch, start + 16 * (ch - 20)), chb::kAccepted, "start");
  bench.release(start);
  const uint64_t quarter = 64 * length / 4;
  bench.run_to(start + 4 * quarter);

  // The same words again change nothing; new words for channel 21 leave its sums open
  uint64_t written_from = bench.now();
  for (int pass = 0; pass < 3; pass++) {
    for (uint32_t k = 0; k < words.size(); k++) {
      bench.write_code_ram(base_same + k, words[k]);
      env.wr(chb_cram_word(base_changed + k), words[k] ^ (0x9E3779B9u * (k + 1 + pass)));
    }
    bench.run_to(bench.now() + quarter);
  }
  for (uint32_t k = 0; k < words.size(); k++) {
    env.check(env.rd(chb_cram_word(base_same + k)) == words[k], strf("code RAM word %u reads back changed", base_same + k));
    env.check(env.rd(chb_cram_word(base_changed + k)) == (words[k] ^ (0x9E3779B9u * (k + 3))),
              strf("code RAM word %u does not read back the last write", base_changed + k));
  }
  uint64_t stop = bench.now() + 2000;
  bench.expect.sums_unchecked[21] = {written_from, stop};
  expect_outcome(env, issue(bench, Bench::stop_at(21, stop)), chb::kAccepted, "stop of channel 21");
  bench.run_to(stop + 16 * 300);

  // A start after the writes takes the new code exactly
  for (uint32_t k = 0; k < words.size(); k++)
    bench.write_code_ram(base_changed + k, words[k] ^ (0x9E3779B9u * (k + 3)));
  uint64_t restart = bench.now() + 3000;
  expect_outcome(env, start_short(21, restart), chb::kAccepted, "restart of channel 21");
  bench.run_to(restart + 4 * quarter);
  bench.finish();
  env.check(bench.dumps_seen(21) >= 3 && bench.dumps_seen(20) >= 3, "too few dumps on the memory-code channels");
  env.note(strf("%llu dumps checked", (unsigned long long)bench.dumps_checked()));
}

// EPOCHS NEVER AHEAD OF THE SAMPLES

TB_TEST(epoch_not_ahead, seed_epoch_not_ahead, true)
{
  Bench bench(env, gen_config(env));
  bench.gen.add(satellite(env, 30, 46.0));
  bench.bring_up();
  bench.run_to(4000);

  // Every channel idle: an epoch still waits for the ring writer to pass it
  bench.set_epochs(epochs_every(bench.now() + 6000, 2000 + uint32_t(env.rand(100))), true);
  unsigned polls = 0, completed = 0;
  uint64_t last = ~0ull;
  uint64_t end = bench.now() + 40000;
  while (bench.now() < end) {
    env.sim().cycles(env.rand(60));
    bool none = env.rd(CHB_TIME_STATUS) & CHB_TIME_STATUS_NO_EPOCH;
    uint64_t done = env.rd48(CHB_TIME_EPOCH_DONE_LO, CHB_TIME_EPOCH_DONE_HI);
    uint64_t taken = bench.now();
    polls++;
    if (none) continue;
    if (done != last) completed++;
    last = done;
    env.check(16 * (done / 16 + 1) <= taken, strf("epoch %llu complete with %llu samples taken at the pins",
                                                 (unsigned long long)done, (unsigned long long)taken));
    if (16 * (done / 16 + 1) > taken) break;
  }
  env.check(completed >= 10, strf("%u epochs completed", completed));

  // A start just ahead of the ring writer and before the next epoch is accepted
  uint64_t at = 16 * (env.ring_wr_word() + 8);
  bench.config_ca(1, 30);
  bench.hold(at);
  expect_outcome(env, issue(bench, bench.start_for(1, 0, at, 1)), chb::kAccepted, "start just ahead of the writer");
  bench.release(at);
  bench.run_to(bench.now() + 20000);
  env.wr(CHB_TIME_CTRL, 0);
  bench.finish();
  env.note(strf("%u polls, %u epochs completed, %llu epoch records checked", polls, completed,
                (unsigned long long)bench.epochs_checked()));
}
