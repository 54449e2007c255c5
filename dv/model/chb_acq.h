#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "chb_model.h"

namespace chb {

// REGISTERS (0x0700)

namespace acq_reg {
constexpr uint32_t kCtrl = 0x700;
constexpr uint32_t kStatus = 0x704;
constexpr uint32_t kCapLo = 0x708;
constexpr uint32_t kCapHi = 0x70C;
constexpr uint32_t kCode = 0x710;
constexpr uint32_t kG1 = 0x714;
constexpr uint32_t kG2 = 0x718;
constexpr uint32_t kGout = 0x71C;
constexpr uint32_t kMem = 0x720;
constexpr uint32_t kDecStep = 0x724;
constexpr uint32_t kQuant = 0x728;
constexpr uint32_t kDoppStart = 0x72C;
constexpr uint32_t kDoppStep = 0x730;
constexpr uint32_t kSearch = 0x734;
constexpr uint32_t kThresh = 0x738;
constexpr uint32_t kChipRate = 0x73C;
constexpr uint32_t kCarrCenter = 0x740;
constexpr uint32_t kAid = 0x744;
constexpr uint32_t kHandoff = 0x748;
constexpr uint32_t kExcl = 0x74C;
constexpr uint32_t kCycles = 0x750;
constexpr uint32_t kCache = 0x754;
constexpr uint32_t kShort = 0x758;
constexpr uint32_t kResult = 0x780;

constexpr uint32_t kCtrlStart = 1u << 0;
constexpr uint32_t kCtrlAbort = 1u << 1;
constexpr uint32_t kCtrlFlush = 1u << 2;
constexpr uint32_t kStatusBusy = 1u << 0;
constexpr uint32_t kStatusDone = 1u << 1;
constexpr uint32_t kStatusDetected = 1u << 8;
inline uint32_t status_error(uint32_t status) { return (status >> 4) & 15; }
inline uint32_t status_refusal(uint32_t status) { return (status >> 12) & 15; }
}  // namespace acq_reg

// RING_OVERRUNS and a stream break: reads are tagged with their run, and every failed read
// counts, those of the ended run that meet the break included (Sample ring)
constexpr bool kRingCountsReadsAcrossBreak = true;

enum AcqRefusal : uint32_t {
  kAcqAccepted = 0,
  kAcqBusy = 1,
  kAcqSize = 2,
  kAcqRange = 3,
  kAcqOld = 4,
  kAcqAhead = 5,
  kAcqStream = 6,
  kAcqStep = 7,
  kAcqGrid = 8,
};

enum AcqError : uint32_t {
  kAcqErrNone = 0,
  kAcqErrOverrun = 2,
  kAcqErrBreak = 3,
  kAcqErrAborted = 4,
  kAcqErrPeriod = 5,
};

constexpr uint32_t kAcqMinDecStep = 1u << 12;
constexpr uint32_t kAcqMaxPeriod = 65535;  // P_g of a dwell

// Code settings of a search, also the spectrum cache tag
struct AcqCode {
  uint32_t mode = 0;  // 0 Gold, 1 memory
  bool boc_en = false;
  uint32_t size = 0;  // 0: 1,024, 1: 2,048, 2: 4,096 bins
  uint32_t len = 1023;
  uint32_t g1_fb = 0, g1_init = 0, g2_fb = 0, g2_init = 0, g1_out = 0, g2_out = 0;
  uint32_t short_cycle = 0;  // SC of G1
  uint32_t mem_base = 0;
  bool operator==(const AcqCode& o) const;
  bool operator!=(const AcqCode& o) const { return !(*this == o); }
  uint32_t log2_bins() const { return 10 + size; }
  uint32_t bins() const { return 1u << log2_bins(); }
  void set_gps_ca(int prn);
  void set_gps_l5(int prn, bool pilot);

 private:
  void set_gold(const ChannelConfig& cfg, uint32_t length);
};

// Request registers as the host writes them, with their reset values
struct AcqRegs {
  uint32_t cap_lo = 0, cap_hi = 0;
  uint32_t code = 0, g1 = 0, g2 = 0, gout = 0, mem = 0;
  uint32_t dec_step = 0, quant = 8;
  uint32_t dopp_start = 0, dopp_step = 0;
  uint32_t search = 1u | (1u << 12) | (1u << 16);
  uint32_t thresh = (3u << 16) | (5u << 20);
  uint32_t chip_rate = 0, carr_center = 0, aid = 0;
  uint32_t handoff = 0, excl = 1;
  uint32_t short_cycle = 0;
  // (offset, value) pairs in register order
  std::vector<std::pair<uint32_t, uint32_t>> writes() const;
};

struct AcqRequest {
  AcqCode code;
  uint32_t stream = 0;
  uint64_t c0 = 0;
  uint32_t dec_step = 0;  // DS
  uint32_t quant = 8;     // T
  int32_t dopp_start = 0, dopp_step = 0;
  uint32_t dopp_count = 1;  // ND
  uint32_t phases = 1;      // NP
  uint32_t coh = 1;         // C
  uint32_t ncoh = 1;        // K
  uint32_t thresh = 0;
  uint32_t conf_m = 3, conf_n = 5;
  uint32_t excl = 1;
  uint32_t chip_rate = 0;
  int32_t carr_center = 0;
  uint32_t aid = 0;
  bool hand_en = false;
  uint32_t hand_chan = 0, hand_int = 1, hand_lead = 0;

  static AcqRequest decode(const AcqRegs& regs);
  AcqRegs encode() const;
  uint32_t bins() const { return code.bins(); }
  uint32_t log2_bins() const { return code.log2_bins(); }
  uint64_t capture_samples() const { return 4ull * bins() * coh * ncoh + 3; }
  // Second-peak exclusion half-width in force: ACQ_EXCL, or one chip if that is wider
  uint32_t excl_bins() const { return std::max(excl, code.len ? bins() / code.len : 0u); }
  int32_t dopp_rate(uint32_t bin) const { return int32_t(uint32_t(dopp_start) + bin * uint32_t(dopp_step)); }
};

// What the harness knows at the start. W moves while the start is judged.
struct AcqStartContext {
  bool busy = false;
  bool fe_running = true;
  bool time_valid = true;
  int num_streams = 2;
  bool has_wide = false;
  uint64_t wr_word_min = 0;  // RING_WR_WORD, or RING2_WR_WORD for a wide search
  uint64_t wr_word_max = 0;
};

// Bit c set for every refusal code (0 accepted) the start may get
uint32_t acq_judge_start(const AcqRequest& req, const AcqStartContext& ctx);
const char* acq_refusal_name(uint32_t code);

// FIXED-POINT STAGES

struct Cpx {
  int64_t re = 0;
  int64_t im = 0;
  bool operator==(const Cpx& o) const { return re == o.re && im == o.im; }
};

struct AcqSample {
  int8_t i = 0;  // requantized, -3, -1, 1 or 3
  int8_t q = 0;
};

namespace acq {
constexpr int kFftBits = 18;
constexpr int64_t kFftMax = (int64_t(1) << 17) - 1;
constexpr int64_t kFftMin = -(int64_t(1) << 17);
constexpr uint64_t kDwellCellMax = 0xFFFFFFFFull;

using SampleFn = std::function<uint8_t(uint64_t n)>;  // ring sample {q_Q, q_I} of the stream

// Decimated index of input sample n (n >= C0)
uint64_t decimated_index(uint64_t n, uint64_t c0, uint32_t ds);
// First input sample whose decimated index is at least m
uint64_t first_input(uint64_t m, uint64_t c0, uint32_t ds);
// Last input sample needed for a capture of count samples from m_cap
uint64_t last_input(uint64_t m_cap, uint64_t count, uint64_t c0, uint32_t ds);
int requantize(int64_t v, uint32_t quant);
std::vector<AcqSample> capture(const SampleFn& sample, uint64_t c0, uint32_t ds, uint32_t quant, uint64_t m_cap,
                               uint64_t count);

// Carrier table of the channel replicas at theta[31:29]
int carrier_cos(uint32_t theta);
int carrier_sin(uint32_t theta);

// Folded bins of one row, b[k] per component (10 bits signed)
std::vector<Cpx> data_row(const std::vector<AcqSample>& cap, uint64_t m_cap, uint32_t bins, uint32_t coh,
                          int32_t dopp_rate, uint32_t phase, uint32_t block);
std::vector<Cpx> code_row(const AcqCode& code, const std::vector<uint32_t>& code_ram);
// Frame exponent s0 of a data row, exponent sc of a code row, and the transform input b * 2^s0
uint32_t frame_exponent(const std::vector<Cpx>& row);
uint32_t code_exponent(const std::vector<Cpx>& row);
std::vector<Cpx> normalize(const std::vector<Cpx>& row, uint32_t s0);
// Product gain g of a data row: largest g from 0 to 3 with E * 4^(s0 + g) < 2^(33 + N_B)
uint32_t product_gain(const std::vector<Cpx>& row, uint32_t s0);

Cpx twiddle(uint32_t t, uint32_t bins);  // Wq[t]
// Values outside the 18-bit range at a stage, product or inverse output, counted in this
// thread since it began. The specification rules them out, so the model keeps them whole.
uint64_t range_violations();
int64_t largest_magnitude();  // of any component counted there
Cpx multiply(const Cpx& a, uint32_t t, uint32_t bins, bool inverse);
std::vector<Cpx> forward(std::vector<Cpx> x);  // natural in, bit-reversed out
std::vector<Cpx> inverse(std::vector<Cpx> y);  // bit-reversed in, natural out
std::vector<Cpx> product(const std::vector<Cpx>& x, const std::vector<Cpx>& spectrum, uint32_t gain);
std::vector<uint64_t> power(const std::vector<Cpx>& z, uint32_t exponent);  // exponent s0 + g
// Inverse output z of one row from its folded bins and the code spectrum, with its s0 and g
std::vector<Cpx> correlate(const std::vector<Cpx>& row, const std::vector<Cpx>& spectrum, uint32_t* s0, uint32_t* gain);
std::vector<uint64_t> row_power(const std::vector<Cpx>& row, const std::vector<Cpx>& spectrum);
uint32_t bin_distance(uint32_t a, uint32_t b, uint32_t bins);
}  // namespace acq

// RESULT

struct AcqDwell {
  uint32_t period = 0;  // P_g
  uint32_t bin = 0;     // k_d
  bool above = false;
  bool passed = false;
  uint64_t cell = 0;    // peak cell
  uint64_t sum = 0;     // T_d
};

struct AcqResult {
  uint32_t error = kAcqErrNone;
  uint32_t stream = 0;  // the searched stream, in word 1 of every record: C0 and S_h are in its index
  uint64_t c0 = 0;
  bool searched = false;  // every row of the search done
  uint32_t pk_bin = 0, pk_phase = 0, pk_dopp = 0;
  int32_t pk_rate = 0;
  uint64_t peak = 0, second = 0;
  uint32_t second_bin = 0;
  uint64_t mean = 0;  // T >> N_B
  bool above = false;
  uint64_t phi0 = 0;
  std::vector<AcqDwell> dwells;
  uint32_t passed = 0;
  bool detected = false;
  bool hand_tried = false;  // enabled and detected
  uint32_t hand_chan = 0;
  uint32_t hand_outcome = 0;
  bool hand_armed = false;
  uint64_t s_h = 0;
  int32_t r_c = 0;
  uint32_t r_p = 0;
  uint64_t phi_h = 0;

  std::vector<uint64_t> record(uint32_t ring_seq, uint64_t origin = 0) const;  // origin: the run's first index
};

// Rows, exponents and cells of one search, for the floating-point check
struct AcqTrace {
  std::vector<Cpx> code_bins;
  uint32_t code_exp = 0;
  std::vector<std::vector<Cpx>> rows;  // (i, p, c) in search order
  std::vector<uint32_t> row_exp;           // s0
  std::vector<uint32_t> row_gain;          // g
  std::vector<std::vector<Cpx>> z;         // inverse output of each row
  std::vector<std::vector<uint64_t>> cells;  // (i, p)
};

// Handoff fields from the search peak and the handoff sample
uint64_t acq_phi0(const AcqRequest& req, uint32_t pk_bin, uint32_t pk_phase);
int32_t acq_carr_rate(const AcqRequest& req, int32_t pk_rate);
uint32_t acq_code_rate(const AcqRequest& req, int32_t r_c);
uint64_t acq_handoff_phase(const AcqRequest& req, uint64_t phi0, uint32_t r_p, uint64_t s_h);
Command acq_handoff_command(const AcqRequest& req, const AcqResult& result);
// Oldest capture start the `old` rule allows with the stream's writer at wr_word
uint64_t acq_oldest_sample(uint32_t stream, uint64_t wr_word);
// Lower bound of P_g from the writer position: floor(m(n_s) / 4B) + 1
uint64_t acq_period_floor(const AcqRequest& req, uint64_t wr_word);

// SEARCH ENGINE WITH ITS SPECTRUM CACHE

class AcqEngine {
 public:
  static constexpr int kSlots = 8;
  AcqEngine();

  // Cache lookup of an accepted start
  struct Lookup {
    bool hit = false;
    int slot = -1;               // hit slot, or the victim once known
    uint32_t victims = 0;        // slots the least-recently-used rule allows on a miss
  };
  Lookup begin(const AcqRequest& req);

  // What the harness saw of the design's record and the writer around it
  struct Seen {
    std::vector<uint64_t> words;   // the design's record
    uint64_t wr_word_min = 0;      // RING_WR_WORD at the start (RING2_WR_WORD for a wide search)
    uint64_t wr_word_max = 0;      // the same when the record was read
    uint64_t origin = 0;           // sample index of the run's first sample (main index)
  };

  // Runs the search the design ended with seen.words, taking P_g and S_h from
  // the design and checking them. The expected record goes to out; problems
  // other than word mismatches go to problems.
  AcqResult finish(const AcqRequest& req, const acq::SampleFn& sample, uint64_t samples_available,
                   const std::vector<uint32_t>& code_ram, const Seen& seen, std::vector<std::string>& problems,
                   AcqTrace* trace = nullptr);

  // The search ran fully in the model, with dwell periods and W chosen by the caller (self-test)
  AcqResult run(const AcqRequest& req, const acq::SampleFn& sample, const std::vector<uint32_t>& code_ram,
                const std::function<uint32_t(uint32_t g, uint32_t floor)>& dwell_period, uint64_t hand_wr_word,
                AcqTrace* trace = nullptr);

  // Spectrum cache
  uint32_t cache_valid() const;  // ACQ_CACHE
  void flush();
  void code_ram_write(uint32_t addr);
  // After an ended search: the design's ACQ_CACHE resolves the victim and, after an error,
  // whether the filling slot became valid. Returns false if the design's value is not allowed.
  bool settle_cache(uint32_t seen, std::string* why);
  bool filling() const { return fill_slot_ >= 0 || fill_unknown_; }
  void core_reset();

  // Least P_g of the dwell after the one at prev, with the writer at wr_word
  static uint64_t period_floor(const AcqRequest& req, uint32_t prev, uint64_t wr_word);
  // Cross-checks the design's P_g against the formula bounds
  static bool period_allowed(const AcqRequest& req, uint32_t prev, uint32_t period, uint64_t wr_min, uint64_t wr_max);

 private:
  struct Slot {
    bool valid = false;
    uint64_t stamp = 0;  // 0: never used since reset
    AcqCode tag;
    std::vector<Cpx> spectrum;
  };
  struct Search;
  void search_rows(const AcqRequest& req, const std::vector<AcqSample>& cap, const std::vector<Cpx>& spectrum,
                   AcqResult& result, AcqTrace* trace) const;
  AcqDwell dwell(const AcqRequest& req, const std::vector<AcqSample>& cap, const std::vector<Cpx>& spectrum,
                 uint32_t period, uint32_t pk_bin, uint32_t dopp, uint32_t phase) const;
  const std::vector<Cpx>& spectrum_for(const AcqRequest& req, const std::vector<uint32_t>& code_ram);

  std::array<Slot, kSlots> slots_{};
  uint64_t clock_ = 0;
  // Search in flight between begin and finish
  bool pending_ = false;
  bool pending_hit_ = false;
  int hit_slot_ = -1;
  uint32_t victims_ = 0;
  int fill_slot_ = -1;         // victim known, filling
  bool fill_unknown_ = false;  // victim among victims_, not yet known
  bool fill_dirty_ = false;    // a write into its region arrived while filling
  bool ended_with_error_ = false;
  AcqCode fill_tag_;
  std::vector<Cpx> fill_spectrum_;
};

}  // namespace chb
