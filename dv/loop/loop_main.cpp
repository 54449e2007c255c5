#include <climits>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <algorithm>
#include <array>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <memory>
#include <string>
#include <vector>

#include "chb_loop.h"
#include "loop_chan.h"
#include "loop_engine.h"
#include "loop_sky.h"
#include "loop_vector.h"

#ifndef LOOP_MODEL_ONLY
#include "Vtb_loop.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif
#endif

using namespace loopsky;

namespace {

// JITTER CASES
struct Case {
  const char* name;
  double cn0;
  double d;  // early-to-late spacing in chips
  bool coherent;
  uint64_t seed;
};

const Case kCases[] = {
    {"jitter_30_d02_coherent", 30.0, 0.2, true, 0x30020001},
    {"jitter_30_d1_coherent", 30.0, 1.0, true, 0x30100002},
    {"jitter_36_d02_coherent", 36.0, 0.2, true, 0x36020003},
    {"jitter_36_d1_coherent", 36.0, 1.0, true, 0x36100004},
    {"jitter_30_d02_noncoherent", 30.0, 0.2, false, 0x30020005},
    {"jitter_30_d1_noncoherent", 30.0, 1.0, false, 0x30100006},
    {"jitter_36_d02_noncoherent", 36.0, 0.2, false, 0x36020007},
    {"jitter_36_d1_noncoherent", 36.0, 1.0, false, 0x36100008},
};

constexpr double kPllHz = 10.0;
constexpr double kDllHz = 5.0;
constexpr uint32_t kIntLen = 10;  // 10 ms of C/A periods
constexpr double kT = 0.01;
constexpr uint32_t kDelay = 1024;
constexpr uint32_t kPrescale = 5;
constexpr double kTolerance = 0.15;

struct Settings {
  uint32_t cfg = 0;
  uint32_t k[8] = {};
};

Settings settings_for(const Case& c)
{
  Settings st;
  st.cfg = 3u | (c.coherent ? (1u << 3) : 0) | (10u << 8) | (kPrescale << 12) | (19u << 16);
  double wn = kPllHz / 0.7845;
  st.k[chb::kC0] = chb::loop_coef(2.4 * wn * 65536.0 / kFs);
  st.k[chb::kC1] = chb::loop_coef(1.1 * wn * wn * kT * 65536.0 / kFs);
  st.k[chb::kC2] = chb::loop_coef(wn * wn * wn * kT * kT * 65536.0 / kFs);
  st.k[chb::kAid] = chb::loop_coef(1.0 / 1540.0);
  // Discriminator slope in 2^-12 per chip of replica lead. The non-coherent
  // one is normalized by the prompt power with its noise, so its slope drops
  // by A^2 / (A^2 + 2 sigma^2) = cT / (1 + cT).
  double s = c.d / 2.0;
  double slope = c.coherent ? 8192.0 : 4.0 * (1.0 - s) * 4096.0;
  if (!c.coherent) {
    double ct = std::pow(10.0, c.cn0 / 10.0) * kT;
    slope *= ct / (1.0 + ct);
  }
  // 4 Bn / (1 + 2 Bn T) makes the discrete loop's noise bandwidth Bn
  st.k[chb::kD0] = chb::loop_coef(-4.0 * kDllHz / (1.0 + 2.0 * kDllHz * kT) * 4294967296.0 / (kFs * slope));
  return st;
}

double theory(const Case& c)
{
  double coherent = dll_jitter_coherent(kDllHz, c.d, c.cn0);
  if (c.coherent) return coherent;
  double cn0 = std::pow(10.0, c.cn0 / 10.0);
  return coherent * std::sqrt(1.0 + 2.0 / (kT * cn0 * (2.0 - c.d)));
}

// ENGINES
// The loop closes through the design, or through the model alone.
class ModelEngine : public Engine {
 public:
  chb::LoopEngine engine;
  void write(uint32_t addr, uint32_t value) override
  {
    engine.write(addr, value);
    if (addr != 0x0C4C) return;
    // Sweeps end at once, and retired sets are freed whenever no dump waits
    engine.vec_sweep_done();
    if (queue_.empty()) free_retired();
    chb::VecCommitContext ctx = context();
    uint32_t allowed = engine.vec_allowed(engine.vec_commit_sample(), ctx);
    for (uint32_t outcome : {chb::kVecStream, chb::kVecBusy, chb::kVecFull, chb::kVecLate, chb::kVecAccepted}) {
      if (!((allowed >> outcome) & 1)) continue;
      engine.vec_commit(engine.vec_commit_sample(), ctx, outcome);
      engine.vec_sweep_done();
      vec_refused_pulses += outcome != chb::kVecAccepted;
      break;
    }
  }
  void set_delay(uint32_t samples) override { engine.set_delay(samples); }
  void set_block(const Block& block) override
  {
    block_ = block;
    for (int ch = 0; ch < 64; ch++) engine.set_vec_mode(ch, block.vec_mode[ch]);
    retire(engine, block_);
    if (queue_.empty()) free_retired();
  }
  void stream_break() override
  {
    engine.vec_break();
    dropped_ = queue_.size();
  }
  void reset() override
  {
    engine.core_reset();
    queue_.clear();
  }
  uint32_t read(uint32_t addr) override { return engine.read(addr); }
  void offer(const std::vector<chb::Dump>& dumps) override { queue_.insert(queue_.end(), dumps.begin(), dumps.end()); }
  void finish(size_t arms_wanted, size_t records_wanted, std::vector<Arm>& arms,
              std::vector<std::vector<uint64_t>>& records) override
  {
    (void)arms_wanted;
    (void)records_wanted;
    for (const chb::Dump& d : queue_) {
      chb::LoopRecord r = engine.process(d);
      vec_stale_pulses += r.stale;
      if (dropped_ > 0) {
        dropped_--;
        r.dropped = true;
      } else {
        Arm a{r.channel, 3, r.update_sample, r.carr_rate, r.code_rate, false, false, 0, r.generation};
        arms.push_back(a);
        if (refuse_ && refuse_(a)) {
          r.refused = true;
          engine.note_refused(r.channel);
        }
      }
      records.push_back(chb::loop_record(r, 0));
    }
    queue_.clear();
    free_retired();
  }

 private:
  chb::VecCommitContext context() const
  {
    chb::VecCommitContext ctx;
    ctx.time_valid = block_.time_valid;
    ctx.time_now_min = ctx.time_now_max = block_.time_now;
    for (int ch = 0; ch < 64; ch++) {
      ctx.generation[ch] = block_.gen[ch];
      ctx.stream[ch] = block_.wide[ch] ? 2 : 0;
    }
    return ctx;
  }
  void free_retired()
  {
    uint32_t held = 0;
    for (const chb::VecSet& set : engine.vec_sets()) held += !set.retired;
    engine.vec_free(held);
  }

  std::vector<chb::Dump> queue_;
  size_t dropped_ = 0;
};

#ifndef LOOP_MODEL_ONLY
class RtlEngine : public Engine {
 public:
  RtlEngine()
  {
    top_.reset(new Vtb_loop);
    top_->i_owner = ~0ull;
    top_->i_loop_delay = kDelay;
    set_block(Block());
    reset();
  }

  void reset() override
  {
    top_->i_rst_n = 0;
    top_->i_reg_vld = 0;
    top_->i_dump_vld = 0;
    top_->i_result_vld = 0;
    top_->i_arm_ready = 0;
    top_->i_rec_ready = 0;
    top_->i_break = 0;
    top_->i_overrun_stop = 0;
    top_->i_code_gnt = 0;
    top_->i_chan_busy = 0;
    code_rvld_ = false;
    code_next_vld_ = false;
    pending_.clear();
    results_.clear();
    for (int k = 0; k < 10; k++) tick();
    top_->i_rst_n = 1;
    tick();
  }
  ~RtlEngine() override
  {
    top_->final();
#if VM_COVERAGE
    Verilated::threadContextp()->coveragep()->write(Verilated::threadContextp()->coverageFilename());
#endif
  }

  void idle(uint64_t cycles) override
  {
    for (uint64_t k = 0; k < cycles; k++) tick();
  }
  void write(uint32_t addr, uint32_t value) override { access(true, addr, value); }
  void set_delay(uint32_t samples) override { top_->i_loop_delay = samples; }
  uint32_t read(uint32_t addr) override { return access(false, addr, 0); }
  uint64_t cycles() const override { return cycle_; }

  void set_block(const Block& block) override
  {
    block_ = block;
    for (int w = 0; w < 4; w++) top_->i_vec_mode[w] = 0;
    for (int w = 0; w < 8; w++) top_->i_gen[w] = 0;
    uint64_t wide = 0;
    for (int ch = 0; ch < 64; ch++) {
      top_->i_vec_mode[ch / 16] |= (block.vec_mode[ch] & 3) << (2 * (ch % 16));
      top_->i_gen[ch / 8] |= (block.gen[ch] & 15) << (4 * (ch % 8));
      wide |= uint64_t(block.wide[ch]) << ch;
    }
    top_->i_wide = wide;
    top_->i_time_valid = block.time_valid;
    top_->i_time_now = block.time_now & chb::kIndexMask;
    top_->i_progress_vld = block.progress_vld;
    top_->i_progress_min = block.progress_min & chb::kIndexMask;
  }

  void stream_break() override
  {
    top_->i_break = 1;
    tick();
    top_->i_break = 0;
  }

  void hold_records(bool hold) override { hold_records_ = hold; }

  void offer(const std::vector<chb::Dump>& dumps) override
  {
    pending_.insert(pending_.end(), dumps.begin(), dumps.end());
    uint64_t limit = cycle_ + 64 * dumps.size() + 20000;
    while (!pending_.empty()) {
      if (cycle_ > limit) {
        std::printf("FAIL: %zu dumps not taken after %llu cycles\n", pending_.size(),
                    (unsigned long long)(64 * dumps.size() + 20000));
        std::exit(1);
      }
      tick();
    }
  }

  void finish(size_t arms_wanted, size_t records_wanted, std::vector<Arm>& arms,
              std::vector<std::vector<uint64_t>>& records) override
  {
    uint64_t limit = cycle_ + 64 * records_wanted + 20000;
    while (arms_.size() < arms_wanted || records_.size() < records_wanted) {
      if (cycle_ > limit) {
        std::printf("FAIL: %zu of %zu arms and %zu of %zu records after %llu cycles\n", arms_.size(), arms_wanted,
                    records_.size(), records_wanted, (unsigned long long)(64 * records_wanted + 20000));
        std::exit(1);
      }
      tick();
    }
    arms.insert(arms.end(), arms_.begin(), arms_.end());
    records.insert(records.end(), records_.begin(), records_.end());
    arms_.clear();
    records_.clear();
  }

 private:
  // One core cycle: dumps offered while any are pending, arm results after 1
  // to 12 cycles, backpressure on the arm and record ports, and the code RAM
  void tick()
  {
    top_->i_clk = 0;
    top_->eval();
    top_->i_dump_vld = 0;
    if (!pending_.empty() && top_->o_dump_free > 0) {
      drive(pending_.front());
      top_->i_dump_vld = 1;
    }
    top_->i_result_vld = 0;
    if (!results_.empty() && results_.front().first <= cycle_) {
      const Arm& a = results_.front().second;
      top_->i_result_vld = 1;
      top_->i_result_chan = a.chan;
      top_->i_result_op = a.op;
      top_->i_result_code = refuse_ ? refuse_(a) : 0;
      results_.pop_front();
    }
    top_->i_arm_ready = (stall_() & 3) != 0;
    top_->i_rec_ready = (stall_() % 3) != 0 && !hold_records_;
    serve_code();
    if (top_->i_dump_vld) pending_.pop_front();
    if (top_->o_arm_vld && top_->i_arm_ready) {
      Arm a{int(top_->o_arm_chan), top_->o_arm_op, top_->o_arm_idx, int32_t(top_->o_arm_carr_rate),
            top_->o_arm_code_rate, bool(top_->o_arm_set_int), bool(top_->o_arm_restart), top_->o_arm_int_len,
            top_->o_arm_gen};
      arms_.push_back(a);
      results_.push_back({std::max(cycle_ + 1 + stall_() % 12, results_.empty() ? 0 : results_.back().first), a});
    }
    if (top_->o_rec_vld && top_->i_rec_ready) {
      if (top_->o_rec_sop) record_.clear();
      record_.push_back(top_->o_rec_data);
      if (top_->o_rec_eop) records_.push_back(record_);
    }
    top_->i_clk = 1;
    top_->eval();
    after_edge();
    cycle_++;
  }

  // Code RAM port: a grant in most cycles with a request, the word the cycle after
  void serve_code()
  {
    top_->i_sec_base = sec_base_[top_->o_ss_chan & 63];
    top_->i_code_rvld = code_rvld_;
    top_->i_code_data = code_data_;
    top_->eval();
    bool grant = top_->o_code_rd && (code_stall_() % 4) != 0;
    top_->i_code_gnt = grant;
    top_->eval();
    code_next_vld_ = grant;
    code_next_data_ = grant ? cram_[top_->o_code_addr & 8191] : 0;
  }

  void after_edge()
  {
    code_rvld_ = code_next_vld_;
    code_data_ = code_next_data_;
    vec_refused_pulses += top_->o_irq_vec_refused;
    vec_stale_pulses += top_->o_irq_vec_stale;
  }

  // A geometry write during a sweep is answered after it, so the wait covers
  // the longest sweep
  uint32_t access(bool we, uint32_t addr, uint32_t value)
  {
    top_->i_clk = 0;
    top_->i_reg_vld = 1;
    top_->i_reg_we = we;
    top_->i_reg_addr = addr;
    top_->i_reg_wdata = value;
    top_->eval();
    tick();
    top_->i_reg_vld = 0;
    for (int k = 0; k < 1200; k++) {
      top_->i_clk = 0;
      top_->eval();
      if (top_->o_reg_vld) {
        uint32_t data = top_->o_reg_rdata;
        tick();
        return data;
      }
      tick();
    }
    std::printf("FAIL: no register answer for 0x%05x\n", addr);
    std::exit(1);
  }

  void drive(const chb::Dump& d)
  {
    top_->i_dump_chan = d.channel;
    top_->i_dump_gen = d.generation;
    top_->i_dump_first = d.first;
    top_->i_dump_restarted = d.restarted;
    top_->i_dump_stream = d.stream;
    top_->i_dump_epoch = d.epoch_sample;
    top_->i_dump_seq = d.seq;
    top_->i_dump_kcnt = d.code_periods;
    top_->i_dump_sec = d.sec_index;
    top_->i_dump_int_len = d.int_len;
    top_->i_dump_carr_rate = uint32_t(d.carr_rate);
    top_->i_dump_code_rate = d.code_rate;
    for (int k = 0; k < 12; k++) top_->i_dump_acc[k] = uint32_t(d.acc[k]);
  }

  std::unique_ptr<Vtb_loop> top_;
  uint64_t cycle_ = 0;
  std::mt19937 stall_{12345};
  std::mt19937 code_stall_{54321};
  bool code_rvld_ = false;
  bool code_next_vld_ = false;
  uint32_t code_data_ = 0;
  uint32_t code_next_data_ = 0;
  bool hold_records_ = false;
  std::deque<chb::Dump> pending_;
  std::deque<std::pair<uint64_t, Arm>> results_;
  std::vector<Arm> arms_;
  std::vector<std::vector<uint64_t>> records_;
  std::vector<uint64_t> record_;
};
#endif

// MEASUREMENT

int run_case(const Case& c, Engine& engine, uint32_t dumps_per_channel, int channels)
{
  Settings st = settings_for(c);
  chb::LoopEngine model;
  model.set_delay(kDelay);
  auto both = [&](uint32_t addr, uint32_t value) {
    engine.write(addr, value);
    model.write(addr, value);
  };
  // Code lock at 20 dB-Hz, so that no lock loss opens the loops at 30 dB-Hz
  both(0x0C04, (5u << 16) | (20u << 8));
  for (int ch = 0; ch < channels; ch++) {
    both(0x0800 + 0x10 * ch, st.cfg);
    for (int k = 0; k < 8; k++) both(0x1000 + 0x20 * ch + 4 * k, st.k[k]);
  }
  unsigned errors = 0;
  for (int ch = 0; ch < channels; ch++)
    if (engine.read(0x0800 + 0x10 * ch) != st.cfg || engine.read(0x1000 + 0x20 * ch + 4 * chb::kD0) != st.k[chb::kD0]) {
      if (errors++ < 4) std::printf("channel %d: LOOP_CFG or LOOP_K reads back wrong\n", ch);
    }

  Statistics stats;
  stats.cn0_dbhz = c.cn0;
  stats.spacing = std::round(c.d / 2.0 * 32768.0) / 32768.0;
  stats.sigma_q = 2.0;
  std::vector<Channel> chans;
  for (int ch = 0; ch < channels; ch++) chans.emplace_back(ch, stats, c.seed * 1000003ull + ch, kIntLen, kDelay);

  // Pooled variance of the code error about each channel's mean, after the
  // pull-in of the first 100 dumps
  const uint32_t skip = 100;
  std::vector<double> sum(channels, 0), sum2(channels, 0);
  double phase2 = 0;
  uint64_t count = 0, losses = 0;
  for (uint32_t round = 0; round < dumps_per_channel; round++) {
    std::vector<chb::Dump> dumps;
    for (int ch = 0; ch < channels; ch++) dumps.push_back(chans[ch].next());
    std::vector<Arm> arms;
    std::vector<std::vector<uint64_t>> records;
    engine.run(dumps, arms, records);
    for (int ch = 0; ch < channels; ch++) {
      chb::LoopRecord want = model.process(dumps[ch]);
      std::vector<uint64_t> want_words = chb::loop_record(want, 0);
      const Arm& a = arms[ch];
      if (a.chan != want.channel || a.op != 3 || a.idx != want.update_sample || a.carr_rate != want.carr_rate ||
          a.code_rate != want.code_rate || a.set_int || a.restart || a.gen != want.generation) {
        if (errors++ < 8)
          std::printf("dump %u channel %d: arm ch %d op %u at %llu rates %d %u gen %u, model ch %d at %llu rates %d %u gen %u\n",
                      round, ch, a.chan, a.op, (unsigned long long)a.idx, a.carr_rate, a.code_rate, a.gen,
                      want.channel, (unsigned long long)want.update_sample, want.carr_rate, want.code_rate,
                      want.generation);
      }
      const std::vector<uint64_t>& got = records[ch];
      for (size_t w = 0; w < 4; w++) {
        uint64_t mask = w == 0 ? ~(0xFFFFull << 32) : ~0ull;  // the host fills the ring sequence
        uint64_t seen = w < got.size() ? got[w] : 0;
        if (got.size() != 4 || (seen & mask) != (want_words[w] & mask)) {
          if (errors++ < 8)
            std::printf("dump %u channel %d: record word %zu 0x%016llx, model 0x%016llx\n", round, ch, w,
                        (unsigned long long)seen, (unsigned long long)want_words[w]);
        }
      }
      // the loop closes through what the engine armed
      chans[a.chan & 63].arm(a.carr_rate, a.code_rate);
      losses += want.lock_lost;
      if (round >= skip) {
        double e = chans[ch].last_code_error();
        sum[ch] += e;
        sum2[ch] += e * e;
        phase2 += chans[ch].last_phase_error() * chans[ch].last_phase_error();
      }
    }
    if (round >= skip) count++;
  }
  double var = 0;
  for (int ch = 0; ch < channels; ch++) var += sum2[ch] / count - (sum[ch] / count) * (sum[ch] / count);
  double measured = std::sqrt(var / channels);
  double expected = theory(c);
  double coherent = dll_jitter_coherent(kDllHz, c.d, c.cn0);
  double ratio = measured / expected;
  double phase_rms = std::sqrt(phase2 / double(count * channels));
  std::printf("%s: code jitter %.5f chips, theory %.5f chips (coherent early-minus-late %.5f), ratio %.3f, "
              "carrier phase rms %.4f cycles, %llu dumps, %llu lock losses, %llu engine cycles\n",
              c.name, measured, expected, coherent, ratio, phase_rms,
              (unsigned long long)(uint64_t(dumps_per_channel) * channels), (unsigned long long)losses,
              (unsigned long long)engine.cycles());
  bool pass = errors == 0 && losses == 0 && std::fabs(ratio - 1.0) <= kTolerance;
  if (errors) std::printf("%u mismatches with the model\n", errors);
  std::printf("%s %s\n", pass ? "PASS" : "FAIL", c.name);
  return pass ? 0 : 1;
}

// RESET VALUES
// The loop registers of the engine and of the given channels, against the
// register tables of the interface description.
unsigned check_reset(Engine& engine, const std::vector<int>& channels, bool coefficients, const char* when)
{
  unsigned errors = 0;
  auto expect = [&](uint32_t addr, uint32_t want) {
    uint32_t seen = engine.read(addr);
    if (seen != want && errors++ < 8)
      std::printf("%s: register 0x%04x reads 0x%08x, reset value 0x%08x\n", when, addr, seen, want);
  };
  // search result first, nearest the end of the reset
  expect(0x0C2C, 0);  // LOOP_SS_STATUS
  expect(0x0C30, 0);  // LOOP_SS_INFO
  expect(0x0C20, 0);  // LOOP_SS_CTRL
  expect(0x0C24, 0);  // LOOP_SS_CODE_LO
  expect(0x0C28, 0);  // LOOP_SS_CODE_HI
  expect(0x0C00, 0x10101000);  // LOOP_LOCK
  expect(0x0C04, 0x00051A00);  // LOOP_CN0_CFG
  expect(0x0C08, 16);          // LOOP_BSYNC
  expect(0x0C10, 0);           // LOOP_LOST_LO
  expect(0x0C14, 0);           // LOOP_LOST_HI
  for (int ch : channels) {
    uint32_t base = 0x0800 + 0x10 * uint32_t(ch);
    expect(base + 0x0, 0x00130A02);  // LOOP_CFG
    expect(base + 0x4, 7680);        // LOOP_CN0_OFS
    expect(base + 0x8, 0);           // LOOP_STATUS
    expect(base + 0xC, 0);           // reserved
    if (coefficients)
      for (uint32_t k = 0; k < 8; k++) expect(0x1000 + 0x20 * uint32_t(ch) + 4 * k, 0);  // LOOP_K
  }
  return errors;
}

// Every channel after the first reset, and again after a second one that
// follows random settings and a finished search. LOOP_K is left out because a
// reset does not clear it.
int run_reset(Engine& engine, uint64_t seed)
{
  std::mt19937_64 rng(seed);
  std::vector<int> all;
  for (int ch = 0; ch < 64; ch++) all.push_back(ch);
  unsigned errors = check_reset(engine, all, false, "after reset");
  for (int ch = 0; ch < 64; ch++) {
    engine.write(0x0800 + 0x10 * ch, uint32_t(rng()));
    engine.write(0x0804 + 0x10 * ch, uint32_t(rng()));
    for (int k = 0; k < 8; k++) engine.write(0x1000 + 0x20 * ch + 4 * k, uint32_t(rng()));
  }
  for (uint32_t addr : {0x0C00u, 0x0C04u, 0x0C08u, 0x0C24u, 0x0C28u}) engine.write(addr, uint32_t(rng()));
  engine.write(0x0C20, uint32_t(rng() & 0x3F3F) | (1u << 31));
  uint32_t status = 0;
  for (int k = 0; k < 200 && !(status & 2); k++) status = engine.read(0x0C2C);
  if (!(status & 2) && errors++ < 8) std::printf("search not done, LOOP_SS_STATUS 0x%08x\n", status);
  engine.reset();
  errors += check_reset(engine, all, false, "after the second reset");
  std::printf("reset: %u mismatches\n", errors);
  std::printf("%s reset\n", errors == 0 ? "PASS" : "FAIL");
  return errors == 0 ? 0 : 1;
}

// SECONDARY-CODE SEARCH
// Chips 0 to len - 1 of a secondary code at a base word of the code RAM
std::vector<uint8_t> code_chips(const Engine& engine, uint32_t base, uint32_t len)
{
  std::vector<uint8_t> chips(len);
  for (uint32_t j = 0; j < len; j++) chips[j] = uint8_t((engine.code_word(base + j / 32) >> (j % 32)) & 1);
  return chips;
}

// Signs that follow a code from the code RAM, with data-bit flips, searched at full and at short
// history, against the model.
int run_search(Engine& engine, uint64_t seed, uint64_t& worst_cycles)
{
  std::mt19937_64 rng(seed);
  unsigned errors = 0;
  worst_cycles = 0;
  struct Step {
    uint32_t len;
    uint32_t dumps;     // dumps before the search, the first included
    uint32_t bit;       // data-bit period in dumps, 0 for none
  };
  const Step steps[] = {
      {1024, 1100, 0}, {1024, 1500, 20}, {1024, 700, 0}, {1024, 40, 0},  {25, 200, 25}, {25, 10, 0},
      {20, 300, 20},   {20, 12, 0},      {1, 5, 0},      {64, 64, 0},    {1000, 1030, 0}, {33, 100, 7},
  };
  std::vector<uint32_t> cram(8192, 0);
  for (auto& word : cram) word = uint32_t(rng());
  for (uint32_t w = 0; w < 8192; w++) engine.write_code(w, cram[w]);
  chb::LoopEngine model;
  uint32_t gen = 0;
  for (const Step& st : steps) {
    int ch = int(rng() % 64);
    uint32_t base = uint32_t(rng() % 8192);
    engine.set_sec_base(ch, base);
    uint32_t start = uint32_t(rng() % st.len);
    int polarity = int(rng() & 1);
    gen = (gen + 1) & 15;
    std::vector<chb::Dump> dumps;
    for (uint32_t n = 0; n < st.dumps; n++) {
      if (st.bit && n % st.bit == 0 && (rng() & 1)) polarity ^= 1;
      uint32_t j = (start + n) % st.len;
      int sign = int((cram[(base + j / 32) & 8191] >> (j % 32)) & 1) ^ polarity;
      chb::Dump d;
      d.channel = ch;
      d.generation = gen;
      d.first = n == 0;
      d.int_len = 1;
      d.epoch_sample = 70000ull * (n + 1);
      d.seq = n;
      d.sec_index = j;
      d.code_rate = 1u << 28;
      d.acc[4] = sign ? -40000 : 40000;
      d.acc[5] = int32_t(rng() % 2001) - 1000;
      dumps.push_back(d);
    }
    std::vector<Arm> arms;
    std::vector<std::vector<uint64_t>> records;
    for (const chb::Dump& d : dumps) model.process(d);
    for (size_t at = 0; at < dumps.size(); at += 256) {
      std::vector<chb::Dump> part(dumps.begin() + at, dumps.begin() + std::min(dumps.size(), at + 256));
      engine.run(part, arms, records);
    }
    uint64_t before = engine.cycles();
    engine.write(0x0C20, uint32_t(ch) | ((st.len - 1) << 8) | (1u << 31));
    uint32_t status = 0;
    for (int k = 0; k < 4000 && !(status & 2); k++) status = engine.read(0x0C2C);
    uint64_t taken = engine.cycles() - before;
    worst_cycles = std::max(worst_cycles, st.len == 1024 ? taken : 0);
    uint32_t info = engine.read(0x0C30);
    chb::SecondarySearch want = model.search(ch, code_chips(engine, base, st.len));
    std::printf("search SL %u after %u dumps on channel %d: 0x%08x 0x%08x, model 0x%08x 0x%08x, done within %llu cycles\n",
                st.len, st.dumps, ch, status, info, want.status(), want.info(), (unsigned long long)taken);
    if ((status != want.status() || info != want.info()) && errors++ < 8) std::printf("mismatch\n");
    // The limit of the interface description, plus one register read of polling
    if (taken > st.len + 128 + 8 && errors++ < 8) std::printf("search slower than SL + 128 cycles\n");
  }
  std::printf("search: %u mismatches, 1,024-chip search done within %llu cycles of its start write\n", errors,
              (unsigned long long)worst_cycles);
  std::printf("%s search\n", errors == 0 ? "PASS" : "FAIL");
  return errors == 0 ? 0 : 1;
}

// SEARCH AFTER A CORE RESET
// The reset empties every history in a sweep of 64 cycles, from the cycle
// after the reset ends. Searches of channels that had a history before the
// reset, started inside the sweep, at its end and just after it, and dumps
// taken during the sweep, all against a model rebuilt at each reset.
constexpr uint64_t kSweep = 64;

// The dumps of a channel's new generation, with signs from a random code
std::vector<chb::Dump> sign_dumps(std::mt19937_64& rng, int ch, uint32_t gen, uint32_t count)
{
  std::vector<chb::Dump> dumps;
  for (uint32_t n = 0; n < count; n++) {
    chb::Dump d;
    d.channel = ch;
    d.generation = gen & 15;
    d.first = n == 0;
    d.int_len = 1;
    d.epoch_sample = 70000ull * (n + 1);
    d.seq = n;
    d.sec_index = uint32_t(rng() % 1024);
    d.code_rate = 1u << 28;
    d.acc[4] = (rng() & 1) ? -40000 : 40000;
    d.acc[5] = int32_t(rng() % 2001) - 1000;
    dumps.push_back(d);
  }
  return dumps;
}

// Two channels' dumps, one after the other of each in turn
std::vector<chb::Dump> interleave(const std::vector<chb::Dump>& a, const std::vector<chb::Dump>& b)
{
  std::vector<chb::Dump> out;
  for (size_t n = 0; n < std::max(a.size(), b.size()); n++) {
    if (n < a.size()) out.push_back(a[n]);
    if (n < b.size()) out.push_back(b[n]);
  }
  return out;
}

int run_reset_search(Engine& engine, uint64_t seed)
{
  std::mt19937_64 rng(seed);
  unsigned errors = 0;
  chb::LoopEngine model;
  model.set_delay(kDelay);
  uint32_t gen = 0;
  uint64_t reset_end = 0;
  for (uint32_t w = 0; w < 8192; w++) engine.write_code(w, uint32_t(rng()));

  // LOOP_K survives a reset, so it is written once, as the rebuilt model has it
  const int chans[] = {5, 40, 63};
  for (int ch : chans) {
    engine.set_sec_base(ch, uint32_t(rng() % 8192));
    for (int k = 0; k < 8; k++) engine.write(0x1000 + 0x20 * ch + 4 * k, 0);
  }

  auto reset = [&]() {
    engine.reset();
    model = chb::LoopEngine();
    model.set_delay(kDelay);
    reset_end = engine.cycles();
  };

  // Dumps through both, arms and records compared word by word
  auto feed = [&](const std::vector<chb::Dump>& dumps, const char* what) {
    std::vector<Arm> arms;
    std::vector<std::vector<uint64_t>> records;
    engine.run(dumps, arms, records);
    for (size_t n = 0; n < dumps.size(); n++) {
      chb::LoopRecord want = model.process(dumps[n]);
      const Arm& a = arms[n];
      if ((a.chan != want.channel || a.op != 3 || a.idx != want.update_sample || a.carr_rate != want.carr_rate ||
           a.code_rate != want.code_rate || a.gen != want.generation) &&
          errors++ < 8)
        std::printf("%s dump %zu: arm ch %d at %llu, model ch %d at %llu\n", what, n, a.chan,
                    (unsigned long long)a.idx, want.channel, (unsigned long long)want.update_sample);
      std::vector<uint64_t> want_words = chb::loop_record(want, 0);
      for (size_t w = 0; w < 4; w++) {
        uint64_t mask = w == 0 ? ~(0xFFFFull << 32) : ~0ull;
        uint64_t got = w < records[n].size() ? records[n][w] : 0;
        if ((records[n].size() != 4 || (got & mask) != (want_words[w] & mask)) && errors++ < 8)
          std::printf("%s dump %zu: record word %zu 0x%016llx, model 0x%016llx\n", what, n, w,
                      (unsigned long long)got, (unsigned long long)want_words[w]);
      }
    }
  };

  auto start = [&](int ch, uint32_t len) {
    engine.write(0x0C20, uint32_t(ch) | ((len - 1) << 8) | (1u << 31));
  };

  // Polls until done, and checks the result against the model and the time
  // limit, counted from the start write or from the end of the sweep. A
  // search polled only after a run of dumps has no time to check (from 0).
  auto finish = [&](int ch, uint32_t len, const chb::SecondarySearch& want, uint64_t from, const char* what) {
    uint32_t status = 0;
    for (int k = 0; k < 4000 && !(status & 2); k++) status = engine.read(0x0C2C);
    uint64_t taken = engine.cycles() - from;
    uint32_t info = engine.read(0x0C30);
    std::printf("%s: channel %d SL %u: 0x%08x 0x%08x, model 0x%08x 0x%08x", what, ch, len, status, info,
                want.status(), want.info());
    if (from) std::printf(", done within %llu cycles", (unsigned long long)taken);
    std::printf("\n");
    if ((status != want.status() || info != want.info()) && errors++ < 8) std::printf("mismatch\n");
    if (from && taken > len + 128 + 8 && errors++ < 8) std::printf("search slower than SL + 128 cycles\n");
  };

  // An empty history gives k = 0 and M = 0 whatever the code, with a tie
  // when there is more than one offset
  auto empty_rule = [&](int ch, uint32_t len, const char* what) {
    uint32_t want = 2u | (len > 1 ? 8u : 0u);
    uint32_t status = engine.read(0x0C2C), info = engine.read(0x0C30);
    if ((status != want || info != 0) && errors++ < 8)
      std::printf("%s: channel %d SL %u: 0x%08x 0x%08x, the empty history gives 0x%08x 0x00000000\n", what, ch,
                  len, status, info, want);
  };

  auto code = [&](int ch, uint32_t len) { return code_chips(engine, engine.sec_base(ch), len); };

  // Histories on two channels, searched before the reset
  reset();
  feed(interleave(sign_dumps(rng, 5, ++gen, 300), sign_dumps(rng, 40, ++gen, 150)), "before the reset");
  start(5, 1024);
  finish(5, 1024, model.search(5, code(5, 1024)), engine.cycles(), "before the reset");

  // Started at the beginning of the sweep, held until it ends
  reset();
  start(5, 1024);
  uint64_t written = engine.cycles() - reset_end;
  uint32_t early = engine.read(0x0C2C);
  if ((written >= kSweep - 8 || (early & 3) != 1) && errors++ < 8)
    std::printf("start written %llu cycles into the sweep, LOOP_SS_STATUS 0x%08x\n", (unsigned long long)written,
                early);
  finish(5, 1024, model.search(5, code(5, 1024)), reset_end + kSweep, "started in the sweep");
  empty_rule(5, 1024, "started in the sweep");
  start(40, 1);
  finish(40, 1, model.search(40, code(40, 1)), engine.cycles(), "after the sweep");
  empty_rule(40, 1, "after the sweep");
  start(63, 20);
  finish(63, 20, model.search(63, code(63, 20)), engine.cycles(), "never a dump");
  empty_rule(63, 20, "never a dump");

  // Dumps of the searched channel and of another one, taken during the sweep
  // while the search waits: the search reads the empty history, the dumps
  // then update the channel as after any reset
  feed(sign_dumps(rng, 40, ++gen, 40), "history of channel 40");
  reset();
  start(5, 25);
  chb::SecondarySearch empty = model.search(5, code(5, 25));
  feed(interleave(sign_dumps(rng, 5, ++gen, 40), sign_dumps(rng, 63, ++gen, 40)), "taken in the sweep");
  finish(5, 25, empty, 0, "dumps in the sweep");
  empty_rule(5, 25, "dumps in the sweep");
  start(5, 25);
  finish(5, 25, model.search(5, code(5, 25)), engine.cycles(), "after the dumps in the sweep");

  // Starts written on the cycles around the end of the sweep, each after a
  // new history of the channel
  for (uint64_t at = kSweep - 3; at <= kSweep + 3; at++) {
    uint32_t len = at % 2 ? 1024 : 2;
    feed(sign_dumps(rng, 40, ++gen, 60), "history");
    reset();
    engine.idle(at - 1 - (engine.cycles() - reset_end));
    uint64_t before = engine.cycles();
    start(40, len);
    char what[48];
    std::snprintf(what, sizeof what, "written %llu cycles after the reset", (unsigned long long)(before + 1 - reset_end));
    finish(40, len, model.search(40, code(40, len)), std::max(before + 1, reset_end + kSweep), what);
    empty_rule(40, len, what);
  }

  std::printf("reset_search: %u mismatches\n", errors);
  std::printf("%s reset_search\n", errors == 0 ? "PASS" : "FAIL");
  return errors == 0 ? 0 : 1;
}

// RANDOM SETTINGS AND SUMS
// Every register field, extreme sums, first dumps, refusals and lock losses,
// compared word by word with the model.
int run_random(Engine& engine, uint32_t rounds, uint64_t seed)
{
  std::mt19937_64 rng(seed);
  auto rnd = [&](uint64_t n) { return n ? rng() % n : 0; };
  // Draws for the wide channels come from their own generator, so the other draws stay as they were
  std::mt19937_64 wide_rng(seed ^ 0x57494445ull);
  // A few channels, and no coefficients, which the reset case covers
  std::vector<int> some{0, 63, 1 + int(rnd(62)), 1 + int(rnd(62))};
  unsigned errors = check_reset(engine, some, false, "after reset");
  chb::LoopEngine model;
  uint32_t delay = 128 + uint32_t(rnd(60000));
  model.set_delay(delay);
  engine.set_delay(delay);
  auto both = [&](uint32_t addr, uint32_t value) {
    engine.write(addr, value);
    model.write(addr, value);
  };
  auto coefficient = [&](uint32_t lo, uint32_t hi) {
    return uint32_t(rng() & 0xFFFF) | ((lo + uint32_t(rnd(hi - lo + 1))) << 16);
  };
  auto configure = [&](int ch) {
    both(0x0800 + 0x10 * ch, uint32_t(rng()));
    both(0x0804 + 0x10 * ch, uint32_t(rnd(12000)));
    for (int k = 0; k < 8; k++) both(0x1000 + 0x20 * ch + 4 * k, coefficient(k == chb::kAid ? 18 : 8, 40));
  };
  auto configure_all = [&]() {
    both(0x0C00, uint32_t(rng()) & 0x0707FFFF);
    both(0x0C04, uint32_t(rnd(0x2000)) | (uint32_t(rnd(16)) << 16));
    both(0x0C08, uint32_t(rnd(8)));
    for (int ch = 0; ch < 64; ch++) configure(ch);
  };
  configure_all();
  for (uint32_t addr : {0x0C00u, 0x0C04u, 0x0C08u})
    if (engine.read(addr) != model.read(addr) && errors++ < 8)
      std::printf("register 0x%04x reads 0x%08x, model 0x%08x\n", addr, engine.read(addr), model.read(addr));
  for (int ch = 0; ch < 64; ch++)
    for (uint32_t addr : {0x0800u + 0x10 * ch, 0x0804u + 0x10 * ch, 0x1000u + 0x20 * ch + 4 * uint32_t(rnd(8))})
      if (engine.read(addr) != model.read(addr) && errors++ < 8)
        std::printf("register 0x%04x reads 0x%08x, model 0x%08x\n", addr, engine.read(addr), model.read(addr));

  std::array<uint64_t, 64> epoch{};
  std::array<uint32_t, 64> gen{}, seq{};
  std::array<bool, 64> started{};
  auto refuse_of = [](const Arm& a) { return uint32_t((a.code_rate ^ a.idx) % 7 == 0 ? 10 : 0); };
  engine.set_refusals(refuse_of);
  uint64_t first_dumps = 0, refused = 0, losses = 0, clipped = 0, freewheel = 0, searches = 0;
  uint64_t wide_dumps = 0, wrapped = 0;
  for (uint32_t round = 0; round < rounds; round++) {
    // A second core reset halfway, after a search has left its result
    if (round == rounds / 2 && round > 0) {
      engine.reset();
      model = chb::LoopEngine();
      model.set_delay(delay);
      some = {0, 63, 1 + int(rnd(62)), 1 + int(rnd(62))};
      errors += check_reset(engine, some, false, "after the second reset");
      configure_all();
      started.fill(false);
    }
    std::vector<chb::Dump> dumps;
    for (int n = 0; n < 64; n++) {
      chb::Dump d;
      d.channel = int(rnd(64));
      int ch = d.channel;
      d.first = !started[ch] || rnd(40) == 0;
      if (d.first) {
        started[ch] = true;
        gen[ch] = (gen[ch] + 1) & 15;
        seq[ch] = 0;
        if (rnd(4) == 0) configure(ch);
      }
      d.generation = gen[ch];
      d.int_len = 1 + uint32_t(rnd(20));
      epoch[ch] += 65470 * d.int_len + rnd(64);
      d.epoch_sample = epoch[ch] | (rnd(8) == 0 ? (uint64_t(0xFFFF) << 32) : 0);
      // Every third channel is on the wide stream, and one of its dumps in four has its epoch
      // sample anywhere in the index, a third of those so close to the end that X + D wraps.
      if (ch % 3 == 2) {
        d.stream = 2;
        wide_dumps++;
        if (wide_rng() % 4 == 0)
          d.epoch_sample = wide_rng() % 3 == 0 ? chb::kIndexMask - wide_rng() % delay : wide_rng() & chb::kIndexMask;
        if (d.epoch_sample + delay > chb::kIndexMask) wrapped++;
      }
      d.seq = seq[ch]++;
      d.code_periods = uint32_t(rng());
      d.sec_index = uint32_t(rnd(1024));
      d.carr_rate = int32_t(uint32_t(rng()));
      d.code_rate = uint32_t(rnd(1u << 30));
      int scale = int(rnd(32));
      for (int k = 0; k < 12; k++) {
        int64_t v = int64_t(rng() >> 1) >> (62 - scale);
        if (rnd(2)) v = -v;
        if (rnd(50) == 0) v = rnd(2) ? INT32_MAX : INT32_MIN;
        d.acc[k] = int32_t(std::max<int64_t>(INT32_MIN, std::min<int64_t>(INT32_MAX, v)));
      }
      dumps.push_back(d);
    }
    std::vector<Arm> arms;
    std::vector<std::vector<uint64_t>> records;
    engine.run(dumps, arms, records);
    for (size_t n = 0; n < dumps.size(); n++) {
      chb::LoopRecord want = model.process(dumps[n]);
      const Arm& a = arms[n];
      Arm expect{want.channel, 3, want.update_sample, want.carr_rate, want.code_rate, false, false, 0, want.generation};
      if (refuse_of(a)) {
        want.refused = true;
        model.note_refused(want.channel);
      }
      if (a.chan != expect.chan || a.op != 3 || a.idx != expect.idx || a.carr_rate != expect.carr_rate ||
          a.code_rate != expect.code_rate || a.set_int || a.restart || a.gen != expect.gen) {
        if (errors++ < 8)
          std::printf("round %u dump %zu: arm ch %d at %llu rates %d %u gen %u, model ch %d at %llu rates %d %u gen %u\n",
                      round, n, a.chan, (unsigned long long)a.idx, a.carr_rate, a.code_rate, a.gen, expect.chan,
                      (unsigned long long)expect.idx, expect.carr_rate, expect.code_rate, expect.gen);
      }
      std::vector<uint64_t> want_words = chb::loop_record(want, 0);
      const std::vector<uint64_t>& got = records[n];
      for (size_t w = 0; w < 4; w++) {
        uint64_t mask = w == 0 ? ~(0xFFFFull << 32) : ~0ull;
        uint64_t seen = w < got.size() ? got[w] : 0;
        if ((got.size() != 4 || (seen & mask) != (want_words[w] & mask)) && errors++ < 8)
          std::printf("round %u dump %zu (channel %d%s): record word %zu 0x%016llx, model 0x%016llx\n", round, n,
                      want.channel, dumps[n].first ? ", first" : "", w, (unsigned long long)seen,
                      (unsigned long long)want_words[w]);
      }
      first_dumps += dumps[n].first;
      refused += want.refused;
      losses += want.lock_lost;
      clipped += want.clipped;
      freewheel += want.freewheel;
    }

    // A secondary-code search on a random channel while the engine is idle, over the channel's
    // own code at a random place in the code RAM
    int ch = int(rnd(64));
    if (round % 8 == 0 && model.dumps_since_first(ch) > 0) {
      uint32_t len = 1 + uint32_t(rnd(4) == 0 ? rnd(1024) : rnd(64));
      uint32_t base = uint32_t(rnd(8192));
      for (uint32_t w = 0; w < (len + 31) / 32; w++) engine.write_code(base + w, uint32_t(rng()));
      engine.set_sec_base(ch, base);
      engine.write(0x0C20, uint32_t(ch) | ((len - 1) << 8) | (1u << 31));
      uint32_t status = 0;
      for (int k = 0; k < 2000 && !(status & 2); k++) status = engine.read(0x0C2C);
      uint32_t info = engine.read(0x0C30);
      chb::SecondarySearch want = model.search(ch, code_chips(engine, base, len));
      searches++;
      if ((status != want.status() || info != want.info()) && errors++ < 8)
        std::printf("search on channel %d, SL %u: LOOP_SS_STATUS 0x%08x INFO 0x%08x, model 0x%08x 0x%08x\n", ch,
                    len, status, info, want.status(), want.info());
    }
  }
  for (int ch = 0; ch < 64; ch++) {
    uint32_t seen = engine.read(0x0808 + 0x10 * ch), want = model.status(ch);
    if (seen != want && errors++ < 8) std::printf("LOOP_STATUS of channel %d 0x%08x, model 0x%08x\n", ch, seen, want);
    // clear the sticky bits of every other channel
    if (ch & 1) both(0x0808 + 0x10 * ch, 3u << 9);
    seen = engine.read(0x0808 + 0x10 * ch);
    want = model.status(ch);
    if (seen != want && errors++ < 8) std::printf("LOOP_STATUS of channel %d 0x%08x, model 0x%08x\n", ch, seen, want);
  }
  for (uint32_t addr : {0x0C10u, 0x0C14u})
    if (engine.read(addr) != model.read(addr) && errors++ < 8)
      std::printf("register 0x%04x reads 0x%08x, model 0x%08x\n", addr, engine.read(addr), model.read(addr));
  std::printf("random: %u rounds of 64 dumps, %llu searches, %llu first, %llu refused, %llu lock losses, "
              "%llu in freewheel, %llu clipped, %u mismatches\n",
              rounds, (unsigned long long)searches, (unsigned long long)first_dumps, (unsigned long long)refused, (unsigned long long)losses,
              (unsigned long long)freewheel, (unsigned long long)clipped, errors);
  std::printf("random: %llu dumps of wide channels, %llu with X + D past the end of the index\n",
              (unsigned long long)wide_dumps, (unsigned long long)wrapped);
  bool pass = errors == 0 && losses > 0 && refused > 0 && clipped > 0 && wrapped > 0;
  std::printf("%s random\n", pass ? "PASS" : "FAIL");
  return pass ? 0 : 1;
}

// VECTOR TRACKING
// Sets committed from random tables, the commit refusals at their edges, and
// dumps of every mode, stream and generation placed around the sets' samples
// and age limits, each arm and record against the model. The progress
// minimum retires sets, and a stream break aborts a sweep that dumps wait for.

// A table word: mostly within the given bits, sometimes anything, sometimes at a limit
int32_t table_value(std::mt19937_64& rng, int bits)
{
  switch (rng() % 10) {
    case 0:
      return int32_t(uint32_t(rng()));
    case 1:
      return (rng() & 1) ? INT32_MAX - int32_t(rng() % 4) : INT32_MIN + int32_t(rng() % 4);
    default: {
      int64_t v = int64_t(rng() % (uint64_t(1) << bits));
      return int32_t((rng() & 1) ? -v : v);
    }
  }
}

// The tables a set was swept from, to form the row of a set without the halving
struct Tables {
  chb::VecCommon common;
  std::array<chb::VecGeometry, 64> geometry;
  std::array<uint32_t, 64> coef_a{};
};

class VectorRun {
 public:
  VectorRun(Engine& engine, uint64_t seed, bool slope_case)
      : engine_(engine), rng_(seed), slope_case_(slope_case)
  {
  }

  int run(uint32_t rounds);

 private:
  static constexpr uint64_t kWindow = 40000;

  uint64_t rnd(uint64_t n) { return n ? rng_() % n : 0; }
  void write(uint32_t addr, uint32_t value)
  {
    engine_.write(addr, value);
    model_.write(addr, value);
  }
  void error(const char* what)
  {
    if (errors_++ < 12) std::printf("%s\n", what);
  }
  chb::VecCommitContext context() const;
  void configure(int ch);
  void restart(int ch, bool settings);
  void write_tables(bool every_row);
  void sync();
  uint32_t commit(uint64_t s_abs, bool fixed);
  uint64_t next_sample(uint64_t from) const;
  uint64_t pick_x(int ch, uint64_t end);
  chb::Dump make_dump(int ch, uint64_t x_abs);
  void check(const std::vector<chb::Dump>& dumps, const std::vector<Arm>& arms,
             const std::vector<std::vector<uint64_t>>& records, bool dropped);
  void gap(bool edges, bool quiet);
  void commits();
  bool edges();
  void dump_round();
  void break_round();
  void reset_round();

  Engine& engine_;
  chb::LoopEngine model_;
  std::mt19937_64 rng_;
  bool slope_case_;
  unsigned errors_ = 0;
  uint32_t delay_ = 1024;
  uint64_t base_ = 0;
  uint64_t now_ = 0;  // every dump so far closed at or before it (main samples, not wrapped)
  bool lagging_ = false;
  bool filling_ = false;  // progress held and a commit in every gap until four sets are held
  Block block_;
  std::array<bool, 64> started_{}, first_{};
  std::array<uint64_t, 64> last_{};  // X of the channel's last dump in its own index, not wrapped
  std::array<uint32_t, 64> seq_{};
  std::map<uint64_t, uint64_t> set_sample_;  // S of each set by number, not wrapped
  std::map<uint64_t, Tables> tables_;
  std::vector<std::pair<int, uint64_t>> forced_;  // dumps the next round must hold

  // What the run reached
  std::array<uint64_t, 5> outcomes_{};
  std::array<uint64_t, 4> used_{};  // updates with a set, by mode
  uint64_t refused_commits_ = 0, stale_ = 0, at_limit_ = 0, at_set_ = 0, other_generation_ = 0;
  uint64_t wide_used_ = 0, add_back_ = 0, aborted_ = 0, breaks_ = 0, break_skipped_ = 0;
  uint64_t busy_seen_ = 0, stream_held_seen_ = 0, held_writes_ = 0, sweep_reads_ = 0, max_held_ = 0;
  uint64_t sensitive_ = 0, wide_sloped_ = 0, clamped_rows_ = 0, edge_updates_ = 0, resets_ = 0;
};

chb::VecCommitContext VectorRun::context() const
{
  chb::VecCommitContext ctx;
  ctx.time_valid = block_.time_valid;
  ctx.time_now_min = ctx.time_now_max = block_.time_now & chb::kIndexMask;
  for (int ch = 0; ch < 64; ch++) {
    ctx.generation[ch] = block_.gen[ch];
    ctx.stream[ch] = block_.wide[ch] ? chb::kStreamWide : 0;
  }
  return ctx;
}

void VectorRun::configure(int ch)
{
  auto coefficient = [&](uint32_t lo, uint32_t hi) {
    return uint32_t(rng_() & 0xFFFF) | ((lo + uint32_t(rnd(hi - lo + 1))) << 16);
  };
  write(0x0800 + 0x10 * ch, uint32_t(rng_()));
  write(0x0804 + 0x10 * ch, uint32_t(rnd(12000)));
  for (int k = 0; k < 8; k++) write(0x1000 + 0x20 * ch + 4 * k, coefficient(k == chb::kAid ? 18 : 8, 40));
}

// A start of the channel: the next generation, its own mode and stream, and
// at times new loop settings, which are never written while a sweep may run
// because the sweep reads A
void VectorRun::restart(int ch, bool settings)
{
  static const uint32_t kModes[10] = {0, 1, 1, 1, 2, 2, 2, 2, 2, 3};
  if (settings && !slope_case_ && rnd(4) == 0) configure(ch);
  block_.gen[ch] = (block_.gen[ch] + 1) & 15;
  block_.vec_mode[ch] = slope_case_ ? (rnd(5) == 0 ? 1 : 2) : kModes[rnd(10)];
  block_.wide[ch] = slope_case_ ? ch % 2 == 0 : rnd(3) == 0;
  started_[ch] = true;
  first_[ch] = true;
  last_[ch] = block_.wide[ch] ? 2 * now_ : now_;
}

// The geometry table is not cleared by a reset, so every row is written before the first commit
void VectorRun::write_tables(bool every_row)
{
  bool all = every_row || slope_case_;
  int rows = all ? 64 : int(rnd(17));
  for (int n = 0; n < rows; n++) {
    int ch = all ? n : int(rnd(64));
    uint32_t base = 0x1800 + 0x20 * uint32_t(ch);
    if (slope_case_) {
      // Slopes whose halving moves the rates within an age limit
      write(base + 0, uint32_t(int32_t(rnd(1u << 27)) - (1 << 26)));
      write(base + 4, (1u << 28) + uint32_t(rnd(1u << 20)));
      write(base + 8, uint32_t(int32_t(rnd(1u << 24)) - (1 << 23)));
      write(base + 12, uint32_t(int32_t(rnd(1u << 20)) - (1 << 19)));
      for (uint32_t k = 4; k < 8; k++) write(base + 4 * k, uint32_t(int32_t(rnd(1u << 28)) - (1 << 27)));
      continue;
    }
    write(base + 0, uint32_t(table_value(rng_, 27)));
    write(base + 4, rnd(8) == 0 ? uint32_t(rnd((1u << 30) + 1)) : (1u << 28) + uint32_t(rnd(1u << 22)));
    write(base + 8, uint32_t(table_value(rng_, 20)));
    write(base + 12, uint32_t(table_value(rng_, 16)));
    for (uint32_t k = 4; k < 8; k++) write(base + 4 * k, uint32_t(table_value(rng_, 24)));
  }
  if (slope_case_ || rnd(2) == 0) {
    for (uint32_t i = 0; i < 4; i++) {
      write(0x0C50 + 4 * i, uint32_t(slope_case_ ? int32_t(rnd(1u << 20)) - (1 << 19) : table_value(rng_, 22)));
      write(0x0C60 + 4 * i, uint32_t(slope_case_ ? int32_t(rnd(1u << 28)) - (1 << 27) : table_value(rng_, 30)));
      write(0x0C70 + 4 * i, uint32_t(slope_case_ ? 0 : table_value(rng_, 18)));
    }
  }
  if (!slope_case_ && rnd(20) == 0) write(0x0C44, uint32_t(kWindow / 4 + rnd(3 * kWindow)));
  uint32_t addr = 0x1800 + 4 * uint32_t(rnd(512));
  uint32_t seen = engine_.read(addr);
  if (seen != model_.read(addr)) {
    char what[120];
    std::snprintf(what, sizeof what, "geometry word 0x%04x reads 0x%08x, written 0x%08x", addr, seen, model_.read(addr));
    error(what);
  }
}

// Waits for the sweep to end and for the retired sets to be freed, so that the
// next commit and the next dumps have one outcome
void VectorRun::sync()
{
  VecWait vec = wait_vec_status(engine_, model_, block_);
  if (vec.busy) error("VEC_STATUS.busy set long after the last commit");
  char what[160];
  if (!vec.freed) {
    std::snprintf(what, sizeof what, "VEC_STATUS 0x%02x, the model holds %zu sets and %u once the retired are freed",
                  vec.status, vec.sets, vec.held);
    error(what);
  }
  if ((vec.status >> 4) != (model_.vec_status() >> 4)) {
    std::snprintf(what, sizeof what, "VEC_STATUS.result %u, model %u", vec.status >> 4, model_.vec_status() >> 4);
    error(what);
  }
  max_held_ = std::max<uint64_t>(max_held_, vec.held);
}

// A commit for S, judged by the model from what the harness knows. Where the
// harness has synchronized with VEC_STATUS the outcome must be fixed.
uint32_t VectorRun::commit(uint64_t s_abs, bool fixed)
{
  uint64_t s = s_abs & chb::kIndexMask;
  chb::VecCommitContext ctx = context();
  uint32_t allowed = model_.vec_allowed(s, ctx);
  char what[200];
  if (fixed && (allowed & (allowed - 1))) {
    std::snprintf(what, sizeof what, "harness: commit for %llu has the open verdict 0x%x", (unsigned long long)s, allowed);
    error(what);
  }
  Tables tables;
  tables.common = model_.common();
  for (int ch = 0; ch < 64; ch++) {
    tables.geometry[ch] = model_.geometry(ch);
    tables.coef_a[ch] = model_.read(0x1000 + 0x20 * ch + 4 * chb::kAid);
  }
  write(0x0C48, uint32_t(s));
  write(0x0C4C, uint32_t(s >> 32));
  uint32_t status = engine_.read(0x0C40);
  uint32_t seen = status >> 4;
  if (!model_.vec_commit(s, ctx, seen)) {
    std::snprintf(what, sizeof what, "commit for %llu: outcome %u, the model allows 0x%x", (unsigned long long)s, seen,
                  allowed);
    error(what);
    return seen;
  }
  outcomes_[std::min(seen, 4u)]++;
  if (seen != chb::kVecAccepted) refused_commits_++;
  if (seen == chb::kVecAccepted) {
    uint64_t number = model_.vec_sets().back().number;
    set_sample_[number] = s_abs;
    tables_[number] = tables;
    for (int ch = 0; ch < 64; ch++) {
      const chb::VecRow& row = model_.vec_sets().back().rows[ch];
      clamped_rows_ += row.r1c == INT32_MAX || row.r1c == INT32_MIN || row.r1p == INT32_MAX || row.r1p == INT32_MIN;
    }
  }
  bool retired = false;
  for (const chb::VecSet& set : model_.vec_sets()) retired |= set.retired;
  if (!(status & 8)) model_.vec_sweep_done();
  if (!retired && (status & 0xF7) != (model_.vec_status() & 0xF7)) {
    std::snprintf(what, sizeof what, "VEC_STATUS 0x%02x after the commit, model 0x%02x", status, model_.vec_status());
    error(what);
  }
  return seen;
}

// The next sample after from that is not within four samples of a round's end,
// where the progress minimum is placed
uint64_t VectorRun::next_sample(uint64_t from) const
{
  uint64_t s = from + 1;
  while ((s - base_) % kWindow < 4 || (s - base_) % kWindow > kWindow - 4) s++;
  return s;
}

// X of the channel's next dump up to end (main samples): at times one that puts
// Y at a set's sample or at its age limit, else one at random
uint64_t VectorRun::pick_x(int ch, uint64_t end)
{
  bool wide = block_.wide[ch];
  uint64_t hi = wide ? 2 * end : end;
  uint64_t lo = std::max(last_[ch], wide ? 2 * now_ : now_) + 1;
  if (lo > hi) return 0;
  uint64_t limit = wide ? 2 * uint64_t(model_.vec_age()) : model_.vec_age();
  std::vector<uint64_t> edges;
  for (const chb::VecSet& set : model_.vec_sets()) {
    uint64_t at = wide ? 2 * set_sample_[set.number] : set_sample_[set.number];
    for (uint64_t y : {at - 1, at, at + 1, at + limit - 1, at + limit, at + limit + 1}) {
      uint64_t x = y - delay_;
      if (x >= lo && x <= hi) edges.push_back(x);
    }
  }
  if (!edges.empty() && rnd(2) == 0) return edges[rnd(edges.size())];
  uint64_t span = std::min(hi - lo + 1, (wide ? 2 : 1) * kWindow / 2);
  return lo + rnd(span);
}

chb::Dump VectorRun::make_dump(int ch, uint64_t x_abs)
{
  chb::Dump d;
  d.channel = ch;
  d.generation = block_.gen[ch];
  d.first = first_[ch];
  d.stream = block_.wide[ch] ? chb::kStreamWide : 0;
  d.epoch_sample = x_abs & chb::kIndexMask;
  d.seq = seq_[ch]++ & 0xFFFF;
  d.int_len = 1 + uint32_t(rnd(20));
  d.code_periods = uint32_t(rng_());
  d.sec_index = uint32_t(rnd(1024));
  d.carr_rate = int32_t(uint32_t(rng_()));
  d.code_rate = uint32_t(rnd(1u << 30));
  int scale = int(rnd(24));
  for (int k = 0; k < 12; k++) {
    int64_t v = int64_t(rng_() >> 1) >> (62 - scale);
    d.acc[k] = int32_t(rnd(2) ? -v : v);
  }
  last_[ch] = x_abs;
  first_[ch] = false;
  return d;
}

uint32_t refusal_of(const Arm& a) { return uint32_t((a.code_rate ^ a.idx) % 7 == 0 ? 10 : 0); }

// Arms and records against the model, in the order of the dumps. After a break
// every update is dropped and none is armed.
void VectorRun::check(const std::vector<chb::Dump>& dumps, const std::vector<Arm>& arms,
                      const std::vector<std::vector<uint64_t>>& records, bool dropped)
{
  char what[240];
  size_t armed = 0;
  for (size_t n = 0; n < dumps.size(); n++) {
    const chb::Dump& d = dumps[n];
    int ch = d.channel;
    uint64_t y = (d.epoch_sample + delay_) & chb::kIndexMask;
    model_.set_vec_mode(ch, block_.vec_mode[ch]);
    chb::VecPrediction pred = model_.vec_predict(ch, d.generation, d.stream, y);
    bool residual = model_.state(ch).residual && !d.first;
    chb::LoopRecord want = model_.process(d);
    bool vector = want.vec_mode == 1 || want.vec_mode == 2;
    if (vector && pred.found && !pred.usable) {
      bool aborted = false;
      for (const chb::VecSet& set : model_.vec_sets()) aborted |= set.slot == pred.slot && set.aborted;
      other_generation_ += !aborted;
      aborted_ += aborted;
    }
    if (want.set_used) {
      used_[want.vec_mode]++;
      stale_ += want.stale;
      uint64_t limit = d.stream == chb::kStreamWide ? 2 * uint64_t(model_.vec_age()) : model_.vec_age();
      at_limit_ += pred.age == limit;
      at_set_ += pred.age == 0;
      if (d.stream == chb::kStreamWide) {
        wide_used_++;
        // The same row without the halving, as the sensitivity of the case
        const chb::VecSet* set = nullptr;
        for (const chb::VecSet& s : model_.vec_sets())
          if (s.slot == want.slot) set = &s;
        if (set && pred.age > 0 && tables_.count(set->number)) {
          const Tables& t = tables_[set->number];
          chb::VecRow plain = chb::LoopEngine::vec_row(t.geometry[ch], t.common, t.coef_a[ch], false);
          const chb::VecRow& row = set->rows[ch];
          uint64_t age = std::min(pred.age, limit);
          __int128 dc = (__int128(plain.r1c) - row.r1c) * age, dp = (__int128(plain.r1p) - row.r1p) * age;
          __int128 unit = __int128(1) << 32;
          wide_sloped_++;
          sensitive_ += (want.vec_mode == 2 && (dc >= unit || dc <= -unit)) || dp >= unit || dp <= -unit;
        }
      }
    }
    add_back_ += residual && !model_.state(ch).residual;
    if (dropped) {
      want.dropped = true;
    } else {
      if (armed >= arms.size()) {
        error("fewer arms than dumps");
        continue;
      }
      const Arm& a = arms[armed++];
      if (refusal_of(a)) {
        want.refused = true;
        model_.note_refused(ch);
      }
      if (a.chan != want.channel || a.op != 3 || a.idx != want.update_sample || a.carr_rate != want.carr_rate ||
          a.code_rate != want.code_rate || a.set_int || a.restart || a.gen != want.generation) {
        std::snprintf(what, sizeof what,
                      "dump %zu: arm ch %d at %llu rates %d %u gen %u, model ch %d at %llu rates %d %u gen %u", n,
                      a.chan, (unsigned long long)a.idx, a.carr_rate, a.code_rate, a.gen, want.channel,
                      (unsigned long long)want.update_sample, want.carr_rate, want.code_rate, want.generation);
        error(what);
      }
    }
    std::vector<uint64_t> want_words = chb::loop_record(want, 0);
    const std::vector<uint64_t>& got = records[n];
    for (size_t w = 0; w < 4; w++) {
      uint64_t mask = w == 0 ? ~(0xFFFFull << 32) : ~0ull;
      uint64_t seen = w < got.size() ? got[w] : 0;
      if (got.size() != 4 || (seen & mask) != (want_words[w] & mask)) {
        std::snprintf(what, sizeof what,
                      "dump %zu (channel %d, mode %u, stream %u%s): record word %zu 0x%016llx, model 0x%016llx", n, ch,
                      want.vec_mode, d.stream, d.first ? ", first" : "", w, (unsigned long long)seen,
                      (unsigned long long)want_words[w]);
        error(what);
      }
    }
  }
  if (armed != arms.size()) error("more arms than updates");
}

// Between rounds, with the engine empty: progress, starts, tables and commits
// A quiet gap makes no commit and leaves no channel lagging, for a round that
// needs a commit of its own
void VectorRun::gap(bool rounding_edges, bool quiet)
{
  if (!filling_ && (!lagging_ || quiet || rnd(4) == 0)) {
    block_.progress_min = (2 * now_ + 1) & chb::kIndexMask;
    lagging_ = !slope_case_ && !quiet && rnd(6) == 0;
  }
  block_.time_now = now_ & chb::kIndexMask;
  block_.time_valid = true;
  engine_.set_block(block_);
  sync();

  for (int ch = 0; ch < 64; ch++) {
    if (!started_[ch] ? rnd(2) == 0 : rnd(12) == 0) restart(ch, true);
    else if (!slope_case_ && rnd(60) == 0) block_.vec_mode[ch] = uint32_t(rnd(4));
  }
  engine_.set_block(block_);
  write_tables(false);
  if (!quiet && !(rounding_edges && edges())) commits();
  if (!slope_case_)
    for (int ch = 0; ch < 64; ch++)
      if (started_[ch] && rnd(24) == 0) restart(ch, false);
  engine_.set_block(block_);
}

uint64_t newest_sample(const std::map<uint64_t, uint64_t>& samples, const chb::LoopEngine& model)
{
  return model.vec_sets().empty() ? 0 : samples.at(model.vec_sets().back().number);
}

void VectorRun::commits()
{
  uint64_t earliest = now_ + delay_;
  bool held = !model_.vec_sets().empty();
  uint64_t newest = newest_sample(set_sample_, model_);
  if (!slope_case_) {
    // Refusals at their edges
    if (rnd(6) == 0) commit(earliest, true);
    if (held && rnd(8) == 0) commit(newest, true);
    if (rnd(10) == 0) commit(earliest + (uint64_t(1) << 47), true);
    if (rnd(10) == 0) commit(earliest + (uint64_t(1) << 45), true);
    if (rnd(10) == 0) commit(earliest + (uint64_t(1) << 46) + 10, true);
    if (rnd(10) == 0) {
      block_.time_valid = false;
      engine_.set_block(block_);
      commit(next_sample(std::max(earliest, newest)), true);
      block_.time_valid = true;
      engine_.set_block(block_);
    }
  }
  if (filling_ && model_.vec_sets().size() == chb::kVecSlots) {
    commit(next_sample(std::max(earliest, newest)), true);
    filling_ = false;
  }
  if (!slope_case_ && !filling_ && rnd(2) == 0) return;
  uint64_t s = next_sample(std::max(earliest, held ? newest : earliest) + rnd(kWindow));
  if (commit(s, true) != chb::kVecAccepted || slope_case_) return;

  // Right behind it, a commit that finds the sweep running, and table accesses during the sweep
  if (rnd(3) == 0) {
    uint32_t seen = commit(next_sample(s + kWindow), false);
    if (seen == chb::kVecBusy) {
      if (engine_.read(0x0C40) & 8) busy_seen_++;
      else error("commit refused as busy, VEC_STATUS.busy clear right after");
    }
  } else if (rnd(2) == 0) {
    // The common state goes to the next commit, and a geometry write waits for the sweep's end
    for (uint32_t i = 0; i < 4; i++) {
      write(0x0C50 + 4 * i, uint32_t(table_value(rng_, 22)));
      write(0x0C60 + 4 * i, uint32_t(table_value(rng_, 30)));
      write(0x0C70 + 4 * i, uint32_t(table_value(rng_, 18)));
    }
    uint32_t before = engine_.read(0x0C40);
    uint32_t addr = 0x1800 + 4 * uint32_t(rnd(512));
    uint64_t start = engine_.cycles();
    if (engine_.read(addr) != model_.read(addr)) error("geometry word read during the sweep is wrong");
    if ((before & 8) && engine_.cycles() - start < 40) sweep_reads_++;
    before = engine_.read(0x0C40);
    write(addr, uint32_t(rng_()));
    uint32_t after = engine_.read(0x0C40);
    if ((before & 8) && (after & 8)) error("geometry write during the sweep answered before the sweep ended");
    if (before & 8) held_writes_++;
    model_.vec_sweep_done();
  }
}

// Rows whose code prediction falls on a rounding half-point of the code rate, so
// that each floor of the sweep moves the rate by one unit against a quotient
// truncated towards zero: dA of a negative sum (channel 60, and 63 on the wide
// stream), dA * mA / 2^sA (61) and x * mA / 2^sA of a negative x (62). The
// common state is V0 = 2^15, W1 = 1 and Q2 = -1, and A is 1 or 1/2.
bool VectorRun::edges()
{
  struct Edge {
    int ch;
    bool wide;
    int32_t g0, g1, g2;
    uint32_t shift, bp_extra;
  };
  const Edge kEdges[] = {{60, false, 1 << 16, -1, 0, 0, 0},
                         {61, false, 1 << 17, -1, 0, 1, 0},
                         {62, false, -(1 << 17), 0, 1, 1, 1},
                         {63, true, 1 << 16, -1, 0, 0, 0}};
  uint64_t s = next_sample(std::max(now_ + delay_, model_.vec_sets().empty() ? 0 : newest_sample(set_sample_, model_)));
  if (s + 16 >= now_ + kWindow) return false;
  for (const Edge& e : kEdges) {
    restart(e.ch, false);
    block_.vec_mode[e.ch] = 1;
    block_.wide[e.ch] = e.wide;
    last_[e.ch] = e.wide ? 2 * now_ : now_;
    write(0x1000 + 0x20 * e.ch + 4 * chb::kAid, (e.shift << 16) | 1);
    uint32_t row = 0x1800 + 0x20 * uint32_t(e.ch);
    uint32_t m = (1u << 28) + uint32_t(rnd(1u << 20));
    write(row + 0, 0);
    write(row + 4, m + e.bp_extra);
    write(row + 8, 0);
    write(row + 12, 0);
    write(row + 16, uint32_t(e.g0));
    write(row + 20, uint32_t(e.g1));
    write(row + 24, uint32_t(e.g2));
    write(row + 28, 0);
  }
  for (uint32_t i = 0; i < 4; i++) {
    write(0x0C50 + 4 * i, i == 0 ? 1u << 15 : 0);
    write(0x0C60 + 4 * i, i == 1 ? 1 : 0);
    write(0x0C70 + 4 * i, i == 2 ? uint32_t(-1) : 0);
  }
  engine_.set_block(block_);
  if (commit(s, true) != chb::kVecAccepted) return true;
  for (const Edge& e : kEdges)
    for (uint64_t t : {0, 1, 2, 9}) forced_.push_back({e.ch, (e.wide ? 2 * s : s) - delay_ + t});
  return true;
}

void VectorRun::dump_round()
{
  uint64_t end = now_ + kWindow;
  std::vector<chb::Dump> dumps;
  for (const auto& f : forced_) {
    dumps.push_back(make_dump(f.first, f.second));
    edge_updates_++;
  }
  forced_.clear();
  size_t count = 32 + rnd(33);
  for (size_t n = 0; n < count * 4 && dumps.size() < count; n++) {
    int ch = int(rnd(64));
    if (!started_[ch]) continue;
    uint64_t x = pick_x(ch, end);
    if (x) dumps.push_back(make_dump(ch, x));
  }
  std::vector<Arm> arms;
  std::vector<std::vector<uint64_t>> records;
  engine_.run(dumps, arms, records);
  check(dumps, arms, records, false);
  now_ = end;
}

// A commit, dumps that wait for its sweep, and a stream break while it runs.
// The break is made only if VEC_STATUS still shows the sweep after the dumps
// went in, so they are certain to wait and their updates to be dropped.
void VectorRun::break_round()
{
  sync();
  uint64_t end = now_ + kWindow;
  uint64_t newest = newest_sample(set_sample_, model_);
  uint64_t s = next_sample(std::max(now_ + delay_, model_.vec_sets().empty() ? 0 : newest) + rnd(kWindow / 4));
  if (model_.vec_allowed(s & chb::kIndexMask, context()) != 1u << chb::kVecAccepted || s + 8 > end) {
    dump_round();
    return;
  }
  commit(s, true);
  std::vector<chb::Dump> dumps;
  for (int ch = 0; ch < 64 && dumps.empty(); ch++) {
    if (!started_[ch] || (block_.vec_mode[ch] != 1 && block_.vec_mode[ch] != 2)) continue;
    uint64_t at = block_.wide[ch] ? 2 * s : s;
    uint64_t hi = block_.wide[ch] ? 2 * end : end;
    uint64_t x = std::max(std::max(last_[ch], block_.wide[ch] ? 2 * now_ : now_) + 1, at - delay_);
    if (x <= hi) dumps.push_back(make_dump(ch, x + rnd(std::min<uint64_t>(hi - x + 1, 64))));
  }
  for (int n = 0; n < 8 && !dumps.empty(); n++) {
    int ch = int(rnd(64));
    uint64_t x = started_[ch] ? pick_x(ch, end) : 0;
    if (x) dumps.push_back(make_dump(ch, x));
  }
  if (dumps.empty()) {
    now_ = end;
    return;
  }
  engine_.offer(dumps);
  std::vector<Arm> arms;
  std::vector<std::vector<uint64_t>> records;
  if (!(engine_.read(0x0C40) & 8)) {
    break_skipped_++;
    model_.vec_sweep_done();
    engine_.finish(dumps.size(), dumps.size(), arms, records);
    check(dumps, arms, records, false);
    now_ = end;
    return;
  }
  engine_.hold_records(true);
  engine_.stream_break();
  model_.vec_break();
  breaks_++;

  // Cleared sets are held while those dumps are in the engine, and a commit
  // with the time base invalid is refused whatever is held
  uint32_t seen = commit(next_sample(s + kWindow), false);
  stream_held_seen_ += seen == chb::kVecStream;
  block_.time_valid = false;
  engine_.set_block(block_);
  commit(next_sample(s + 2 * kWindow), true);
  engine_.hold_records(false);
  engine_.finish(0, dumps.size(), arms, records);
  check(dumps, arms, records, true);
  for (int ch = 0; ch < 64; ch++) started_[ch] = false;
  now_ = end;
}

// A core reset with sets held and a sweep running: every set freed, the vector
// registers at their reset values, the geometry table and LOOP_K kept, and the
// next commit in slot 0
void VectorRun::reset_round()
{
  sync();
  uint64_t s = next_sample(std::max(now_ + delay_, model_.vec_sets().empty() ? 0 : newest_sample(set_sample_, model_)));
  commit(s, true);
  engine_.reset();
  model_.core_reset();
  auto expect = [&](uint32_t addr, uint32_t want) {
    uint32_t seen = engine_.read(addr);
    if (seen != want) {
      char what[120];
      std::snprintf(what, sizeof what, "after the core reset: register 0x%04x reads 0x%08x, expected 0x%08x", addr,
                    seen, want);
      error(what);
    }
  };
  expect(0x0C40, 0);
  expect(0x0C44, chb::kVecAgeReset);
  expect(0x0C48, 0);
  expect(0x0C4C, 0);
  for (uint32_t addr = 0x0C50; addr < 0x0C80; addr += 4) expect(addr, 0);
  for (int n = 0; n < 16; n++) {
    int ch = int(rnd(64));
    uint32_t word = 0x1800 + 0x20 * uint32_t(ch) + 4 * uint32_t(rnd(8));
    expect(word, model_.read(word));
    expect(0x0800 + 0x10 * ch, model_.read(0x0800 + 0x10 * ch));
    expect(0x1000 + 0x20 * ch + 4 * chb::kAid, model_.read(0x1000 + 0x20 * ch + 4 * chb::kAid));
  }
  for (int ch = 0; ch < 64; ch++) started_[ch] = false;
  write(0x0C44, uint32_t(kWindow / 4 + rnd(3 * kWindow)));
  resets_++;
}

int VectorRun::run(uint32_t rounds)
{
  delay_ = 128 + uint32_t(rnd(4000));
  model_.set_delay(delay_);
  engine_.set_delay(delay_);
  engine_.set_refusals(refusal_of);
  for (int ch = 0; ch < 64; ch++) configure(ch);
  if (slope_case_)
    for (int ch = 0; ch < 64; ch++) write(0x1000 + 0x20 * ch + 4 * chb::kAid, (25u << 16) | 21789);
  write(0x0C44, uint32_t(kWindow / 4 + rnd(3 * kWindow)));
  write_tables(true);
  base_ = chb::kIndexMask + 1 - kWindow * (rounds / 2);
  now_ = base_;
  block_.progress_vld = true;
  block_.time_valid = true;

  uint32_t break_at[2] = {slope_case_ ? rounds : rounds / 3, slope_case_ ? rounds : 2 * rounds / 3};
  for (uint32_t round = 0; round < rounds; round++) {
    bool special = !slope_case_ && (round == break_at[0] || round == break_at[1] || round == rounds / 2);
    gap(!slope_case_ && round % 40 == 7, special);
    if (!slope_case_ && round == rounds / 2) reset_round();
    if (!slope_case_ && round == rounds / 4) filling_ = true;
    if (round == break_at[0] || round == break_at[1]) break_round();
    else dump_round();
  }

  // Every channel idle: each set but the newest retires
  block_.progress_vld = false;
  engine_.set_block(block_);
  sync();
  for (int ch = 0; ch < 64; ch++) {
    uint32_t seen = engine_.read(0x0808 + 0x10 * ch), want = model_.status(ch);
    if (seen != want) error("LOOP_STATUS differs from the model");
  }
  if (engine_.vec_refused_pulses != refused_commits_) error("o_irq_vec_refused pulses differ from the refused commits");
  if (engine_.vec_stale_pulses != stale_) error("o_irq_vec_stale pulses differ from the stale updates");

  const char* name = slope_case_ ? "vector_wide_slope" : "vector_random";
  std::printf("%s: %u rounds in %llu engine cycles, commits accepted %llu, late %llu, stream %llu, full %llu, busy %llu, "
              "at most %llu held\n",
              name, rounds, (unsigned long long)engine_.cycles(), (unsigned long long)outcomes_[0], (unsigned long long)outcomes_[1],
              (unsigned long long)outcomes_[2], (unsigned long long)outcomes_[3], (unsigned long long)outcomes_[4],
              (unsigned long long)max_held_);
  std::printf("%s: updates with a set in modes 1 and 2: %llu %llu, wide %llu, stale %llu, at the age limit %llu, "
              "at S' %llu, other generation %llu, aborted set %llu, add-backs %llu, rows clamped %llu\n",
              name, (unsigned long long)used_[1], (unsigned long long)used_[2], (unsigned long long)wide_used_,
              (unsigned long long)stale_, (unsigned long long)at_limit_, (unsigned long long)at_set_,
              (unsigned long long)other_generation_, (unsigned long long)aborted_, (unsigned long long)add_back_,
              (unsigned long long)clamped_rows_);
  std::printf("%s: breaks %llu (%llu not made, the sweep had ended), busy seen %llu, stream with cleared sets %llu, "
              "geometry reads in a sweep %llu, writes held %llu, wide updates moved by the halving %llu of %llu, "
              "rounding edges %llu, %u mismatches\n",
              name, (unsigned long long)breaks_, (unsigned long long)break_skipped_, (unsigned long long)busy_seen_,
              (unsigned long long)stream_held_seen_, (unsigned long long)sweep_reads_, (unsigned long long)held_writes_,
              (unsigned long long)sensitive_, (unsigned long long)wide_sloped_, (unsigned long long)edge_updates_,
              errors_);
  // The model engine has no sweep time, so it reaches neither a busy sweep nor a break during one
  bool timed = engine_.cycles() > 0;
  std::vector<std::pair<const char*, bool>> goals;
  if (slope_case_) {
    goals = {{"200 wide updates with a set", wide_used_ >= 200},
             {"a quarter of them moved by the halving", 4 * sensitive_ >= wide_sloped_}};
  } else {
    goals = {{"10 accepted commits", outcomes_[0] >= 10}, {"late", outcomes_[1] > 0}, {"stream", outcomes_[2] > 0},
             {"full", outcomes_[3] > 0}, {"mode 1 with a set", used_[1] > 0}, {"mode 2 with a set", used_[2] > 0},
             {"wide with a set", wide_used_ > 0}, {"stale", stale_ > 0}, {"t at the age limit", at_limit_ > 0},
             {"t of 0", at_set_ > 0}, {"another generation", other_generation_ > 0}, {"add-back", add_back_ > 0},
             {"16 rounding edges", edge_updates_ >= 16}, {"core reset", resets_ > 0}};
    if (timed)
      goals.insert(goals.end(), {{"busy", outcomes_[4] > 0 && busy_seen_ > 0}, {"break in a sweep", breaks_ > 0},
                                 {"aborted set", aborted_ > 0}, {"geometry write held", held_writes_ > 0}});
  }
  bool reached = true;
  for (const auto& goal : goals) {
    if (goal.second) continue;
    std::printf("%s: not reached: %s\n", name, goal.first);
    reached = false;
  }
  bool pass = errors_ == 0 && reached;
  std::printf("%s %s\n", pass ? "PASS" : "FAIL", name);
  return pass ? 0 : 1;
}

#ifndef LOOP_MODEL_ONLY
// Registers without a reset start from random values drawn from the case's
// seed, unless +verilator+rand+reset or +verilator+seed on the command line
// say otherwise.
void start_random(int argc, char** argv, uint64_t seed)
{
  Verilated::randReset(2);
  Verilated::randSeed(int(((seed ^ (seed >> 32)) & 0x7FFFFFFF) | 1));
  Verilated::commandArgs(argc, argv);
}
#endif

}  // namespace

int main(int argc, char** argv)
{
  std::string name;
  uint32_t dumps = 3000;
  int channels = 64;
  bool model_only = false;
  uint32_t rounds = 0;
  uint64_t seed = 0x7A4D0001;
  for (int k = 1; k < argc; k++) {
    std::string arg = argv[k];
    if (arg == "--case" && k + 1 < argc) name = argv[++k];
    else if (arg == "--dumps" && k + 1 < argc) dumps = uint32_t(std::atoi(argv[++k]));
    else if (arg == "--channels" && k + 1 < argc) channels = std::atoi(argv[++k]);
    else if (arg == "--model") model_only = true;
    else if (arg == "--rounds" && k + 1 < argc) rounds = uint32_t(std::atoi(argv[++k]));
    else if (arg == "--seed" && k + 1 < argc) seed = std::strtoull(argv[++k], nullptr, 0);
    else if (arg.rfind("+verilator+", 0) == 0) continue;
    else if (arg == "--list") {
      for (const std::string& v : vector_cases()) std::printf("%s\n", v.c_str());
      for (const Case& c : kCases) std::printf("%s\n", c.name);
      std::printf("random\nreset\nsearch\nreset_search\nvector_random\nvector_wide_slope\n");
      return 0;
    } else {
      std::printf("usage: tb_loop --case NAME [--dumps N] [--channels N] [--rounds N] [--seed N] [--model] | --list\n");
      return 2;
    }
  }
  if (is_vector_case(name)) {
#ifndef LOOP_MODEL_ONLY
    if (!model_only) {
      start_random(argc, argv, seed);
      RtlEngine engine;
      return run_vector_case(name, engine, seed);
    }
#endif
    ModelEngine engine;
    return run_vector_case(name, engine, seed);
  }
  if (name == "reset") {
#ifndef LOOP_MODEL_ONLY
    if (!model_only) {
      start_random(argc, argv, seed);
      RtlEngine engine;
      return run_reset(engine, seed);
    }
#endif
    ModelEngine engine;
    return run_reset(engine, seed);
  }
  if (name == "search") {
#ifndef LOOP_MODEL_ONLY
    start_random(argc, argv, seed);
    RtlEngine engine;
    uint64_t worst = 0;
    return run_search(engine, seed, worst);
#else
    std::printf("the search case needs the design\n");
    return 2;
#endif
  }
  if (name == "reset_search") {
#ifndef LOOP_MODEL_ONLY
    start_random(argc, argv, seed);
    RtlEngine engine;
    return run_reset_search(engine, seed);
#else
    std::printf("the reset_search case needs the design\n");
    return 2;
#endif
  }
  if (name == "random") {
    if (!rounds) rounds = 2000;
#ifndef LOOP_MODEL_ONLY
    if (!model_only) {
      start_random(argc, argv, seed);
      RtlEngine engine;
      return run_random(engine, rounds, seed);
    }
#endif
    ModelEngine engine;
    return run_random(engine, rounds, seed);
  }
  if (name == "vector_random" || name == "vector_wide_slope") {
    bool slope = name == "vector_wide_slope";
    if (!rounds) rounds = slope ? 30 : 160;
#ifndef LOOP_MODEL_ONLY
    if (!model_only) {
      start_random(argc, argv, seed);
      RtlEngine engine;
      return VectorRun(engine, seed, slope).run(rounds);
    }
#endif
    ModelEngine engine;
    return VectorRun(engine, seed, slope).run(rounds);
  }
  for (const Case& c : kCases) {
    if (name != c.name) continue;
#ifndef LOOP_MODEL_ONLY
    if (!model_only) {
      start_random(argc, argv, seed);
      RtlEngine engine;
      return run_case(c, engine, dumps, channels);
    }
#endif
    (void)model_only;
    ModelEngine engine;
    engine.engine.set_delay(kDelay);
    return run_case(c, engine, dumps, channels);
  }
  std::printf("unknown case '%s'\n", name.c_str());
  return 2;
}
