#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "chb_model.h"
#include "chb_regs.h"
#include "tb_axil.h"
#include "tb_mem.h"
#include "tb_pins.h"
#include "tb_ring.h"
#include "tb_sim.h"

namespace tb {

// Wide stream registers, until the register header has them
namespace wide_reg {
constexpr uint32_t kBuildHasWide = 1u << 5;
constexpr uint32_t kFeGain2 = 0x138;
constexpr uint32_t kFeHist2 = 0x180;  // + 4b, b = 0..7
constexpr uint32_t kRing2WrWordLo = 0x1A0;
constexpr uint32_t kRing2WrWordHi = 0x1A4;
constexpr uint32_t kItfNotchFreq0 = 0x240;
constexpr uint32_t kItfNotchFreq1 = 0x244;
constexpr uint32_t kItfBlanked = 0x248;
constexpr uint32_t kItfLock = 0x24C;
constexpr unsigned kDcShiftShift = 8;   // FE_DC_SHIFT 11:8
constexpr unsigned kItfCtrlShift = 8;   // ITF_CTRL 10:8
constexpr unsigned kCmdStreamHiShift = 17;  // CMD_CODE bit 17, stream bit 1
}  // namespace wide_reg

struct Options {
  std::string test;
  uint64_t seed = 0;
  bool seed_given = false;
  ClockConfig clocks;
  double length_ms = 0;  // zero: the test's own default
  bool backpressure = true;
  bool verbose = false;
  std::vector<std::string> plusargs;
};

struct CmdPayload {
  uint64_t idx = 0;
  uint32_t carr_phase = 0;
  int32_t carr_rate = 0;
  uint32_t code_phase_frac = 0;
  uint32_t code_phase_int = 0;
  uint32_t sec_idx = 0;
  uint32_t code_rate = 0;
  uint32_t code_len = 1023;
  uint32_t stream = 0;
  uint32_t sec_len = 1;
  uint32_t int_len = 1;
  bool set_int = false;
  bool restart = false;
};

struct CmdResult {
  unsigned code = 0;
  unsigned discarded = 0;
  unsigned chan = 0;
  unsigned op = 0;
  bool valid = false;
};

// Everything one test needs around the design.
class Env {
 public:
  explicit Env(const Options& options);
  ~Env();

  const Options& options() const { return options_; }
  std::mt19937_64& rng() { return rng_; }
  uint64_t rand(uint64_t n) { return n ? rng_() % n : 0; }

  Sim& sim() { return *sim_; }
  Vchb_top& top() { return sim_->top(); }
  AxilDriver& axil() { return *axil_; }
  AxiMem& mem() { return *mem_; }
  SampleDriver& samples() { return *samples_; }
  PpsMonitor& pps() { return *pps_; }
  RingReader& trk() { return *trk_; }
  RingReader& meas() { return *meas_; }

  // Register access
  uint32_t rd(uint32_t addr) { return axil_->read(addr); }
  void wr(uint32_t addr, uint32_t data) { axil_->write(addr, data); }
  uint64_t rd48(uint32_t lo, uint32_t hi);

  // Resets and bring-up
  void reset_all(unsigned cycles = 20);
  void release_core_reset();
  void setup_rings(unsigned trk_log2 = 16, unsigned meas_log2 = 16);
  void fe_start(uint32_t ctrl_mode = 0);
  void fe_stop();

  // Commands
  void load_payload(const CmdPayload& payload);
  CmdResult issue(unsigned chan, unsigned op);
  CmdResult command(unsigned chan, unsigned op, const CmdPayload& payload)
  {
    load_payload(payload);
    return issue(chan, op);
  }

  // Time. The harness counts samples from the front-end start. With
  // +chb_index_start=N the design's sample index of sample n is N + n modulo
  // 2^48, and ring words are counted modulo 2^44.
  uint64_t first_index() const { return first_index_; }
  uint64_t index_of(uint64_t sample) const { return (first_index_ + sample) & chb::kIndexMask; }
  // The sample of an index read from the design, taken within 2^47 of the samples taken
  uint64_t sample_of(uint64_t index);
  uint64_t word_count_of(uint64_t word) const { return (word - first_index_ / 16) & chb::kWordMask; }
  uint64_t ring_wr_word() { return word_count_of(rd48(CHB_RING_WR_WORD_LO, CHB_RING_WR_WORD_HI)); }
  // The same in the wide index: wide sample m has the index 2 N + m, and the wide pins
  // have taken twice as many samples as the main ones
  uint64_t wide_index_of(uint64_t sample) const { return (2 * first_index_ + sample) & chb::kIndexMask; }
  uint64_t wide_sample_of(uint64_t index);
  uint64_t wide_word_count_of(uint64_t word) const { return (word - first_index_ / 8) & chb::kWordMask; }
  uint64_t ring2_wr_word() { return wide_word_count_of(rd48(wide_reg::kRing2WrWordLo, wide_reg::kRing2WrWordHi)); }
  // Index and sample of a stream: wide for stream 2, main otherwise
  uint64_t index_in(uint32_t stream, uint64_t sample) const
  {
    return stream == uint32_t(chb::kStreamWide) ? wide_index_of(sample) : index_of(sample);
  }
  uint64_t sample_in(uint32_t stream, uint64_t index)
  {
    return stream == uint32_t(chb::kStreamWide) ? wide_sample_of(index) : sample_of(index);
  }
  uint64_t now_index() { return (rd48(CHB_TIME_NOW_LO, CHB_TIME_NOW_HI) - first_index_) & chb::kIndexMask; }
  // Run until the pins have taken this many samples, polling the rings.
  void run_to_sample(uint64_t index);
  void run_cycles(uint64_t cycles);
  void service();

  // Failures
  void check(bool ok, const std::string& text);
  void note(const std::string& text);
  unsigned failures() const { return failures_; }
  const std::vector<std::string>& messages() const { return messages_; }

  // Called between polls and at the end to fold in ring reader errors.
  void collect_ring_errors();

 private:
  Options options_;
  std::mt19937_64 rng_;
  std::unique_ptr<Sim> sim_;
  std::unique_ptr<AxilDriver> axil_;
  std::unique_ptr<AxiMem> mem_;
  std::unique_ptr<SampleDriver> samples_;
  std::unique_ptr<PpsMonitor> pps_;
  std::unique_ptr<RingReader> trk_;
  std::unique_ptr<RingReader> meas_;
  unsigned failures_ = 0;
  std::vector<std::string> messages_;
  uint64_t first_index_ = 0;
};

// Test registry
struct TestCase {
  std::string name;
  uint64_t seed;
  std::function<void(Env&)> body;
  bool ci = true;
};

std::vector<TestCase>& registry();

struct Register {
  Register(const char* name, uint64_t seed, std::function<void(Env&)> body, bool ci = true)
  {
    registry().push_back(TestCase{name, seed, std::move(body), ci});
  }
};

#define TB_CONCAT2(a, b) a##b
#define TB_CONCAT(a, b) TB_CONCAT2(a, b)
#define TB_TEST(name, seed, ci)                                                    \
  static void TB_CONCAT(test_, name)(tb::Env & env);                              \
  static tb::Register TB_CONCAT(register_, name)(#name, seed, TB_CONCAT(test_, name), ci); \
  static void TB_CONCAT(test_, name)(tb::Env & env)

}  // namespace tb
