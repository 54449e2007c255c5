#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

namespace chb {

// BUILD CONSTANTS
constexpr int kChannels = 64;
constexpr int kMaxStreams = 2;  // main streams (antennas)
constexpr int kStreamWide = 2;  // stream number of the wide stream
constexpr int kStreams = 3;     // main streams and the wide stream
constexpr uint64_t kRingWords = 4096;
constexpr uint64_t kWideRingWords = 8192;
constexpr uint32_t kCodeRamWords = 8192;
constexpr uint64_t kIndexMask = (uint64_t(1) << 48) - 1;
constexpr uint64_t kWordMask = (uint64_t(1) << 44) - 1;
constexpr uint64_t kNever = ~uint64_t(0);

// INDEX ARITHMETIC

// The model counts samples from the front-end start. The interface's sample
// index is that count plus the run's first index, modulo 2^48, and ring words
// are modulo 2^44. Two indices compare over a half-range window: a is later
// than b when (a - b) mod 2^48 lies in 1 to 2^47 - 1, so a difference of
// exactly 2^47 counts as earlier.
inline int64_t index_diff(uint64_t a, uint64_t b) {
  uint64_t d = (a - b) & kIndexMask;
  return d < (uint64_t(1) << 47) ? static_cast<int64_t>(d) : static_cast<int64_t>(d) - static_cast<int64_t>(kIndexMask) - 1;
}
inline bool index_later(uint64_t a, uint64_t b) { return index_diff(a, b) > 0; }
inline int64_t word_diff(uint64_t a, uint64_t b) {
  uint64_t d = (a - b) & kWordMask;
  return d < (uint64_t(1) << 43) ? static_cast<int64_t>(d) : static_cast<int64_t>(d) - static_cast<int64_t>(kWordMask) - 1;
}

// Channel progress, epochs and vector sets compare in wide samples, where main sample n is 2n
// modulo 2^48. An epoch or a commit therefore counts as ahead only up to 2^45 samples (2^41
// words), and one that far or farther ahead is held back or refused.
constexpr uint64_t kAheadWindow = uint64_t(1) << 45;
constexpr uint64_t kAheadWindowWords = kAheadWindow / 16;
// a is later than b and less than 2^45 samples after it
inline bool index_within_ahead(uint64_t a, uint64_t b) {
  uint64_t d = (a - b) & kIndexMask;
  return d != 0 && d < kAheadWindow;
}
// Word a is at or after word b and earlier than b + 2^41
inline bool word_within_ahead(uint64_t a, uint64_t b) { return ((a - b) & kWordMask) < kAheadWindowWords; }

struct BuildConfig {
  int num_streams = 2;
  bool has_itf = true;
  bool has_loop = true;
  bool has_wide = false;
};

// A stream number names a stream of this build
inline bool stream_present(const BuildConfig& build, uint32_t stream) {
  return stream < static_cast<uint32_t>(build.num_streams) || (stream == kStreamWide && build.has_wide);
}

// Wide samples are counted from the start like main ones, two per sample clock: wide
// sample 2n + e of a run has the wide index 2 (first + n) + e modulo 2^48, so the origin
// of a wide sample field is twice the run's first index.
inline uint64_t stream_origin(uint32_t stream, uint64_t origin) {
  return stream == kStreamWide ? (2 * origin) & kIndexMask : origin;
}

// Readings of points the interface document leaves open. The defaults are the
// readings listed in the verification notes; a test may flip one to see
// whether a mismatch comes from the reading or from the design.
struct ModelOptions {
  bool close_with_old_int_len = true;   // set_int at an epoch sample acts on the next integration
  bool dump_rates_after_update = true;  // dump rates are those used for the closing sample
  bool stop_at_epoch_dumps = false;     // a stop at an epoch sample suppresses that dump
  bool close_when_count_exceeds = true; // count >= int_len closes after a shortening set_int
  bool runs_only_written_blocks = true; // T never passes the last sample written to the ring
  bool check_int_len_without_set_int = false; // false: either outcome for a bad int_len without set_int
};

// FRONT END

struct FeSettings {
  uint32_t gain = 512;     // 12 bits
  uint32_t dc_shift = 8;   // 0..15
  uint32_t hist_log2 = 16; // clamped to 10..20
  uint32_t itf_ctrl = 0;   // this stream's ITF_CTRL bits (blank, notch 0, notch 1)
  uint32_t itf_blank = 0;  // ITF_BLANK, shared by the streams
  uint32_t itf_mu = 0x66AA; // ITF_NOTCH_MU as read back, shared by the streams
};

// INTERFERENCE UNIT

constexpr uint64_t kItfWindow = 4096;
constexpr uint64_t kWideItfWindow = 8192;

struct ItfSnapshot {
  uint32_t seq = 0;         // window number q
  uint64_t last_sample = 0; // N = 4096 q - 1 (wide: 8192 q - 1), counted from the start
  std::array<uint32_t, 2> freq{}; // F[N + 1] of each notch
  uint32_t blanked = 0;
  uint32_t lock = 0;        // bit j: notch j locked
};

// One stream's blanker and two notches, bit-exact. On the wide stream the unit
// takes wide samples in index order and holds each notch's F for a pair of them.
class ItfUnit {
 public:
  void start(uint64_t first_index = 0, bool wide = false); // first_index: main index
  void step(const FeSettings& settings, int32_t& re, int32_t& im); // d in, e out
  uint32_t freq(int notch) const { return notch_[notch & 1].freq; }
  uint32_t blanked() const { return blanked_; }
  const std::vector<ItfSnapshot>& snapshots() const { return snaps_; }

  // ITF_NOTCH_MU value a write of raw leaves (pole shifts clamped to 2..10)
  static uint32_t mu_write(uint32_t raw);
  // Notch factor z of a frequency estimate
  static void factor(uint32_t freq, int64_t& z_re, int64_t& z_im);

 private:
  struct Notch {
    int64_t s_re = 0, s_im = 0;
    uint32_t freq = 0;
    std::array<int64_t, 3> steps{}; // steps of samples n-3, n-2, n-1 (wide: pairs p-3, p-2, p-1)
    uint64_t sum_v = 0, sum_y = 0;
    int64_t pair_g = 0;             // wide: g of the pair's first sample
    uint32_t pair_step = 0;         // wide: step shift at the pair's first sample
  };
  void notch_step(Notch& notch, bool enable, uint32_t pole, uint32_t step, int64_t& re, int64_t& im);

  bool wide_ = false;
  uint64_t index_ = 0;       // samples since start
  uint64_t first_index_ = 0; // sample index of the first one
  uint32_t hold_ = 0;
  uint32_t blanked_ = 0;
  std::array<Notch, 2> notch_{};
  std::vector<ItfSnapshot> snaps_;
};

struct HistWindow {
  uint64_t last_sample = 0; // last sample index of the window
  uint32_t seq = 0;         // FE_HIST_SEQ after this window
  std::array<uint32_t, 8> count{};
};

struct RingWord {
  uint64_t lo = 0; // bytes 0..7, samples 16w..16w+7
  uint64_t hi = 0; // bytes 8..15
};

// One stream of the front end, bit-exact. Fed one sample-clock edge at a time, or
// on the wide stream one wide sample at a time in index order (two per edge).
class FrontEnd {
 public:
  void start(bool real_if, uint32_t if_step, uint64_t first_index = 0);
  void start_wide(uint64_t first_index = 0); // complex; first_index: main index of the run
  bool wide() const { return wide_; }
  void schedule_apply(uint64_t index, const FeSettings& settings);
  uint8_t step(int8_t in_i, int8_t in_q); // returns ring byte {q_Q, q_I}
  uint64_t index() const { return index_; }
  const std::vector<HistWindow>& hist() const { return hist_; }
  const FeSettings& settings() const { return cur_; }
  void set_itf(bool present) { has_itf_ = present; }
  const ItfUnit& itf() const { return itf_; }

  // Single-stage helpers, exposed for self-tests
  static int32_t if_cos(int t); // C[t]
  static int32_t if_sin(int t); // S[t]
  static int32_t requant(int32_t d, uint32_t gain);

  int32_t last_u_i = 0; // decimator outputs of the last step
  int32_t last_u_q = 0;

 private:
  void downconvert(int8_t x, int32_t& zi, int32_t& zq);
  int32_t dc_remove(int comp, int32_t u);

  bool real_if_ = false;
  bool wide_ = false;
  uint32_t if_step_ = 0;
  uint32_t phi_ = 0;
  uint64_t index_ = 0;       // samples since start
  uint64_t first_index_ = 0; // sample index of the first one
  std::array<int32_t, 7> z_i_{};
  std::array<int32_t, 7> z_q_{};
  std::array<int32_t, 2> dc_acc_{};
  FeSettings cur_;
  std::map<uint64_t, FeSettings> pending_;
  std::array<uint32_t, 8> count_{};
  uint32_t seq_ = 0;
  std::vector<HistWindow> hist_;
  bool has_itf_ = false;
  ItfUnit itf_;
};

bool ring_word_held(uint64_t w, uint64_t ring_wr_word);
bool wide_ring_word_held(uint64_t v, uint64_t ring2_wr_word);
// Sample index at which an FE_APPLY accepted at live index write_index takes effect
uint64_t fe_apply_index(uint64_t write_index);

// CHANNEL CONFIGURATION AND CODES

struct ChannelConfig {
  uint32_t mode = 0; // 0 Gold, 1 memory
  bool sec_en = false;
  bool boc_en = false;
  uint32_t owner = 0; // 0 host, 1 loop engine
  uint32_t vec = 0;   // vector mode, 0 off, 1 code, 2 code and carrier
  uint32_t g1_fb = 0, g1_init = 0, g1_out = 0;
  uint32_t g2_fb = 0, g2_init = 0, g2_out = 0;
  uint32_t short_cycle = 0; // SC: G1 reloads every SC chips, 0 for none
  uint32_t mem_base = 0;
  uint32_t sec_base = 0;
  uint32_t spacing = 16384;

  // Register-level write of CH_CFG..CH_SPACING (offset 0x00..0x18), with
  // the spacing clamp; returns the register value a read gives back.
  uint32_t write(uint32_t offset, uint32_t value, bool has_loop);
  uint32_t read(uint32_t offset) const;
  void set_gps_ca(int prn); // Gold mode with C/A taps of PRN 1..32
  void set_gps_l5(int prn, bool pilot); // Gold mode, L5 I5 (Q5 with pilot) of PRN 1..4
};

// G2 output taps of GPS C/A PRN 1..32 (stage x at bit x-1)
uint32_t ca_g2_out(int prn);
// L5 code registers: XA as G1 and XB as G2, XB INIT of PRN 1..4 (0 for another PRN)
constexpr uint32_t kL5Length = 10230;
constexpr uint32_t kL5ShortCycle = 8190;
constexpr uint32_t kL5XaFb = 0x1B00;  // stages 9, 10, 12, 13
constexpr uint32_t kL5XbFb = 0x18ED;  // stages 1, 3, 4, 6, 7, 8, 12, 13
constexpr uint32_t kL5Out = 0x1000;   // stage 13
uint32_t l5_xb_init(int prn, bool pilot);
// Primary chips of one period (0 = +1, 1 = -1)
std::vector<uint8_t> gold_code(const ChannelConfig& cfg, uint32_t length);
std::vector<uint8_t> memory_code(const std::vector<uint32_t>& ram, uint32_t base, uint32_t length);

// COMMANDS

enum Op : uint32_t { kOpStart = 1, kOpStop = 2, kOpUpdate = 3, kOpCancel = 4 };
enum Source : uint32_t { kSrcHost = 0, kSrcAcq = 1, kSrcLoop = 2 };
// A start is refused as start_old unless it lies at least this many words after the oldest word
// the ring holds (8 words of slack and 64 for one code prime).
constexpr int64_t kStartOldWords = 72;
// The same for the wide ring, in wide words (64 main words of time are 128 wide words)
constexpr int64_t kWideStartOldWords = 144;
// A start at or beyond this many samples ahead of its ring writer is refused as start_old
constexpr uint64_t kStartWindow = uint64_t(1) << 45;

enum Outcome : uint32_t {
  kAccepted = 0,
  kLate = 1,
  kStartOld = 2,
  kStartEpoch = 3,
  kSlotFull = 4,
  kQueueFull = 5,
  kOwner = 6,
  kState = 7,
  kOrder = 8,
  kStream = 9,
  kStale = 10,
  kRange = 11,
};
const char* outcome_name(uint32_t code);

// Registers CMD_IDX_LO (0x600) to CMD_INT (0x620), as written to the design
struct CommandRegs {
  uint32_t idx_lo = 0, idx_hi = 0;
  uint32_t carr_phase = 0, carr_rate = 0;
  uint32_t code_phase_frac = 0, code_phase_int = 0;
  uint32_t code_rate = 0, code = 0, integ = 0;
  uint32_t reg(int word) const; // word 0..8 = offset 0x600 + 4*word
};

struct Command {
  uint32_t op = kOpStart;
  int channel = 0;
  uint32_t source = kSrcHost;
  uint64_t idx = 0;
  uint32_t carr_phase = 0;
  int32_t carr_rate = 0;
  uint64_t code_phase = 0;  // 14.32 chips
  uint32_t sec_index = 0;   // start secondary index
  uint32_t code_rate = 0;
  uint32_t code_len = 0;    // L
  uint32_t stream = 0;
  uint32_t sec_len = 1;     // SL, 1..1024
  uint32_t int_len = 1;
  bool set_int = false;
  bool restart = false;
  uint32_t generation = 0;  // loop-engine updates only

  static Command decode(const CommandRegs& regs, uint32_t issue, uint32_t source = kSrcHost);
  CommandRegs encode() const;
  uint32_t issue_word() const; // CMD_ISSUE value
};

// What the harness knows about the block at the time of judgement. Values
// that may move while the command is judged are given as bounds.
struct JudgeContext {
  bool fe_running = true;
  bool time_valid = true;
  uint64_t ring_wr_word_min = 0;
  uint64_t ring_wr_word_max = 0;
  uint64_t ring2_wr_word_min = 0; // RING2_WR_WORD, judged for wide channels
  uint64_t ring2_wr_word_max = 0;
  bool epoch_done_valid = false; // an epoch has completed since start
  uint64_t epoch_done_min = 0;
  uint64_t epoch_done_max = 0;
  uint32_t loop_delay = 1024;
  uint64_t sched_through_max = kNever; // upper bound on T in the channel's samples, kNever if unknown
};

struct Verdict {
  uint32_t allowed = 0;   // bit c set if outcome c is possible
  uint32_t discarded = 0; // CMD_RESULT.discarded if a stop is accepted
  bool fixed() const { return allowed && !(allowed & (allowed - 1)); }
  bool allows(uint32_t code) const { return (allowed >> code) & 1; }
};

// CMD_RESULT layout
uint32_t cmd_result_word(uint32_t outcome, uint32_t discarded, int channel, uint32_t op);

// RECORDS

struct Dump {
  int channel = 0;
  uint32_t stream = 0;
  uint32_t generation = 0;
  bool first = false;
  bool restarted = false;
  uint64_t epoch_sample = 0;
  uint32_t seq = 0; // channel dump sequence number (16 bits)
  uint32_t code_periods = 0; // K
  uint32_t sec_index = 0;    // j
  uint32_t int_len = 0;
  int32_t carr_rate = 0;
  uint32_t code_rate = 0;
  std::array<int32_t, 12> acc{}; // VE, E, P, L, VL, noise; I then Q of each
};

struct EpochEntry {
  bool valid = false;
  uint32_t stream = 0;
  uint32_t generation = 0;
  uint64_t code_phase = 0;   // p[E]
  uint32_t code_periods = 0; // K[E]
  uint32_t sec_index = 0;    // j[E]
  uint64_t carr_phase = 0;   // c[E], 64 bits
};

struct Epoch {
  uint64_t k = 0;
  uint64_t sample = 0;
  std::array<EpochEntry, kChannels> entry{};
  uint32_t valid_count() const;
};

enum RecordType : uint32_t {
  kRecDump = 0x01,
  kRecEpoch = 0x02,
  kRecAcq = 0x03,
  kRecTimeMark = 0x04,
  kRecLoop = 0x05,
  kRecLost = 0xFF,
};

// Time-mark records that wait for the measurement ring; a mark beyond them has no record
constexpr unsigned kTimeMarkRecordsWaiting = 8;

uint64_t record_header(uint32_t type, uint32_t length, uint32_t ring_seq, uint32_t specific);
// Sample fields are written as origin + sample modulo 2^48 (origin: the run's first index;
// a wide channel's sample fields take stream_origin)
std::vector<uint64_t> dump_record(const Dump& dump, uint32_t ring_seq, uint64_t origin = 0);
std::vector<uint64_t> epoch_record(const Epoch& epoch, uint32_t ring_seq, uint64_t origin = 0);
std::vector<uint64_t> time_mark_record(uint64_t index, uint32_t frac, bool overflow, uint32_t ring_seq);
uint64_t lost_marker(uint64_t header);
uint32_t record_type(uint64_t header);
uint32_t record_length(uint64_t header);
uint32_t record_seq(uint64_t header);
bool decode_dump(const std::vector<uint64_t>& words, Dump& dump, uint64_t origin = 0);

// Memory ring as the host sees it: offsets, drops, sequence numbers and the
// words memory must hold. Records are offered in the order the master takes
// them, and each one completes before the next, so records taken behind one
// that freezes the ring show up here as later records, dropped and counted.
class RecordRing {
 public:
  // size_log2 clamped to 12..24; ignored while the ring is enabled
  void configure(uint64_t base, uint32_t size_log2);
  void enable();  // 0 to 1: WR, sequence and drops cleared
  void disable();
  void set_rd(uint32_t rd) { rd_ = rd & ~7u; }
  void set_quiesce(bool on) { quiesce_ = on; }

  // A record enters the ring. The header's sequence field is filled in.
  // Returns true if written, false if dropped. error: one burst of it will
  // get an error response; marker_error: the marker write fails as well.
  bool produce(std::vector<uint64_t> words, bool error = false, bool marker_error = false);

  uint32_t wr() const { return wr_; }
  uint32_t rd() const { return rd_; }
  uint32_t size() const { return 1u << size_log2_; }
  uint32_t seq() const { return seq_; }
  uint32_t drops() const { return drops_; }
  bool fatal() const { return fatal_; }
  bool used_at_least(uint32_t watermark) const;
  // Expected words by byte offset; error records leave their body unknown
  const std::map<uint32_t, uint64_t>& image() const { return image_; }
  bool known(uint32_t offset) const { return image_.count(offset) != 0; }
  uint64_t address(uint32_t offset) const { return base_ + offset; }

  static bool burst_legal(uint64_t addr, uint32_t beats, uint64_t ring_base, uint32_t ring_size);

 private:
  uint64_t base_ = 0;
  uint32_t size_log2_ = 12;
  bool enabled_ = false;
  bool quiesce_ = false;
  bool fatal_ = false;
  uint32_t wr_ = 0, rd_ = 0, seq_ = 0, drops_ = 0;
  std::map<uint32_t, uint64_t> image_;
};

// MEASUREMENT EPOCHS

struct EpochConfig {
  uint64_t first = 0;
  uint32_t per_int = 65470;
  uint32_t num = 2;
  uint32_t den = 5;
};

// Steps E_k with the remainder as the hardware does
class EpochStepper {
 public:
  explicit EpochStepper(const EpochConfig& cfg = EpochConfig());
  uint64_t k() const { return k_; }
  uint64_t sample() const { return sample_; }
  void next();
  static uint64_t sample_of(const EpochConfig& cfg, uint64_t k); // closed form

 private:
  EpochConfig cfg_;
  uint64_t k_ = 0;
  uint64_t sample_ = 0;
  uint32_t rem_ = 0;
};

// TIME BASE

// Rising edges of i_smp_clk with o_smp_run high, in simulated time (any unit):
// edge n is the instant of sample n.
class SampleClock {
 public:
  void add_edge(double t) { edges_.push_back(t); }
  void uniform(double t0, double period, uint64_t count);
  uint64_t edges() const { return edges_.size(); }
  double instant(uint64_t index, uint32_t frac16) const;  // receiver time to instant
  bool stamp(double t, uint64_t& index, uint32_t& frac16) const; // instant to receiver time

 private:
  std::vector<double> edges_;
};

struct ReceiverTime {
  uint64_t index = 0;
  uint32_t frac = 0; // 2^-16 samples
  bool operator<(const ReceiverTime& o) const { return index != o.index ? index < o.index : frac < o.frac; }
};

// PPS edges from PPS_NEXT onwards, skipping those before the enable instant
std::vector<ReceiverTime> pps_times(ReceiverTime next, uint32_t period_int, uint32_t period_frac,
                                    const SampleClock& clock, double enable_time, double until_time);

// THE BLOCK

struct ChannelView {
  uint32_t state = 0; // 0 idle, 1 armed, 2 active, as the model applies commands
  uint32_t generation = 0;
  uint32_t live_generation = 0; // of the latest start not cancelled
  uint32_t stream = 0;
  uint64_t next_sample = 0; // next sample the model processes, in the channel's stream
  uint64_t carr_phase = 0;  // c[next_sample]
  uint64_t code_phase = 0;  // p[next_sample]
  uint32_t code_periods = 0;
  uint32_t sec_index = 0;
  int32_t carr_rate = 0;
  uint32_t code_rate = 0;
  std::array<int32_t, 12> acc{};
};

class ChannelModel; // per-channel recurrences, private to the model
class LoopEngine;   // loop engine of the default build (chb_loop.h)
struct SecondarySearch;
struct VecCommitContext;
struct Session;

class Model {
 public:
  explicit Model(const BuildConfig& build = BuildConfig(), const ModelOptions& options = ModelOptions());
  ~Model();
  Model(const Model&) = delete;
  Model& operator=(const Model&) = delete;

  const BuildConfig& build() const { return build_; }
  ModelOptions& options() { return options_; }
  const ModelOptions& const_options() const { return options_; }

  // Front end. fe_start begins a run (stream break and restart included).
  // Samples count from 0 at the start, and sample n has the index
  // first_index + n modulo 2^48. Inputs are stored and processed when the
  // model advances, so fe_apply may be told after the samples it affects
  // were pushed, as long as the model has not advanced past them.
  //
  // The wide stream (stream 2, with BuildConfig::has_wide) counts its own samples:
  // wide sample 2n + e is element e of edge n. Everything about a wide channel or
  // the wide ring (command samples, dumps, ring_sample, ring_word, hist) is in wide
  // samples and wide words; epochs stay in main samples and latch at 2E.
  void fe_start(bool real_if, uint32_t if_step, uint64_t first_index = 0);
  uint64_t first_index() const { return first_index_; }
  void fe_input(const int8_t* in_i, const int8_t* in_q); // one edge, one value per stream
  // One edge with the wide pair: wide_i[0] is wide sample 2n, wide_i[1] is 2n + 1.
  // The form above feeds zeros to the wide stream.
  void fe_input(const int8_t* in_i, const int8_t* in_q, const int8_t* wide_i, const int8_t* wide_q);
  // Settings per main stream, taking effect at main sample applied_index. The wide
  // stream takes its last settings again (gain, DC shift, ITF_CTRL) with the shared
  // fields of settings[0], at wide sample 2 applied_index.
  void fe_apply(const FeSettings* settings, uint64_t applied_index);
  void fe_apply(const FeSettings* settings, uint64_t applied_index, const FeSettings& wide);
  const FeSettings& wide_settings() const { return wide_settings_; }
  uint64_t inputs() const { return inputs_; }
  uint64_t fe_processed() const { return fe_done_; }
  uint8_t ring_sample(int stream, uint64_t index);
  RingWord ring_word(int stream, uint64_t word);
  const std::vector<HistWindow>& hist(int stream);
  // Interference snapshot of window q of a stream, the samples through its end
  // processed; false if the inputs do not reach that far or the build has no unit
  bool itf_snapshot(int stream, uint32_t q, ItfSnapshot& out);
  uint64_t ring_words_complete() const { return fe_done_ / 16; }
  uint64_t wide_words_complete() const { return 2 * fe_done_ / 16; }

  // Code RAM image (the harness writes the same words to the design)
  void write_code_ram(uint32_t addr, uint32_t data);
  uint32_t code_ram(uint32_t addr) const { return code_ram_[addr % kCodeRamWords]; }

  // Channel configuration, written by the harness while the channel is idle
  void set_channel_config(int ch, const ChannelConfig& cfg);
  const ChannelConfig& channel_config(int ch) const;

  // Commands. judge() predicts the outcome; commit() checks the outcome the
  // design reported and takes an accepted command in. commit returns false
  // (and fills why) if the design's outcome is not allowed.
  Verdict judge(const Command& cmd, const JudgeContext& ctx) const;
  bool commit(const Command& cmd, const JudgeContext& ctx, uint32_t outcome, uint32_t discarded,
              std::string* why = nullptr);
  // Take an accepted command in without judging (design reported accepted)
  void accept(const Command& cmd);
  // Lower bound on the channel's scheduled-through index learned by the
  // harness (a dump closed at X means the design has run through X - 1)
  void note_progress(int ch, uint64_t sample);
  // The design stopped a channel by a ring overrun after processing sample
  // last; the model treats it as a stop at last + 1
  void force_stop(int ch, uint64_t last);
  // Stream break: every channel idle, epochs closed, FE stopped
  void stream_break();

  // Measurement epochs, latched as the model advances. An enable skips the epochs before
  // floor, which lie behind the ring writer (kNever: behind the model), and every epoch up to
  // the end of the 16-sample block of the last one opened in this run. Epochs are kept by
  // sample, because a settings change can give one number to two epochs of a run.
  void set_epochs(const EpochConfig& cfg, bool enable, uint64_t floor = kNever);
  // The design has opened every epoch of the settings in force through this sample. A
  // harness calls it before it clears the enable, so that the open ones still complete.
  void open_epochs_through(uint64_t sample);
  // With the ring writer at word writer_word, the next epoch of the settings in force may open:
  // its word is at or after the writer's and earlier than writer_word + 2^41. One 2^45 samples
  // or more ahead waits unopened, and one behind the writer is skipped. False without epoch_en.
  bool next_epoch_may_open(uint64_t writer_word) const;
  uint64_t next_epoch() const { return epoch_step_.sample(); }
  const std::map<uint64_t, Epoch>& epochs() const { return epochs_; }
  bool epoch(uint64_t k, Epoch& out) const;  // the latest epoch numbered k

  // Advance every channel through sample last_sample (inclusive; wide channels
  // through wide sample 2 last_sample + 1). The
  // harness calls this only when every command for a sample up to last_sample
  // has been committed. Requires inputs through last_sample.
  void advance_to(uint64_t last_sample);
  uint64_t advanced() const { return advanced_; } // next sample to process

  // Dumps produced so far, in order of closing sample then channel. A channel restarted at a
  // sample before its stop gives every dump of the old generation ahead of the new one's.
  std::vector<Dump> take_dumps();
  const std::deque<Dump>& pending_dumps() const { return dumps_; }
  ChannelView channel(int ch) const;

  // Inconsistencies in the harness's use of the model (a command for a sample
  // the model has already passed, an apply too late, missing inputs)
  const std::vector<std::string>& errors() const { return errors_; }

  // Loop engine: takes the dumps of loop-owned channels as the model closes
  // them, arms their updates and keeps their records
  LoopEngine& loop() { return *loop_; }
  // Secondary-code search of a channel over the code at its CH_SEC.base
  SecondarySearch loop_search(int ch, uint32_t len_m1, uint32_t dumps = 0) const;
  // Generations and start streams of every channel for a vector commit, as
  // the commands taken in so far leave them
  VecCommitContext vec_context(uint64_t time_now_min, uint64_t time_now_max, bool time_valid = true) const;

 private:
  friend class ChannelModel;
  void fe_run_to(uint64_t last_sample);
  void open_epochs(uint64_t last_sample);
  // Front end and epochs made ready for a stream's samples below end; returns how far they reach
  uint64_t prepare(uint32_t stream, uint64_t end);
  void loop_dump(Session& session, const Dump& dump);

  BuildConfig build_;
  ModelOptions options_;
  std::vector<uint32_t> code_ram_;
  std::array<FrontEnd, kStreams> fe_;
  std::array<std::vector<int8_t>, kStreams> raw_i_, raw_q_;
  std::array<std::vector<uint8_t>, kStreams> samples_;
  FeSettings wide_settings_;
  uint64_t inputs_ = 0;
  uint64_t fe_done_ = 0;
  uint64_t first_index_ = 0;
  bool fe_running_ = false;
  std::array<ChannelConfig, kChannels> cfg_;
  std::array<std::unique_ptr<ChannelModel>, kChannels> ch_;
  uint64_t advanced_ = 0;
  bool epoch_en_ = false;
  EpochConfig epoch_cfg_;
  EpochStepper epoch_step_;
  uint64_t epochs_to_ = 0; // epochs before this main sample are opened
  bool epoch_opened_ = false; // an epoch has opened in this run
  uint64_t last_opened_ = 0;  // sample of the latest one
  std::map<uint64_t, Epoch> epochs_; // by sample
  std::deque<Dump> dumps_;
  std::map<uint64_t, uint64_t> epoch_at_; // sample to its key in epochs_
  std::map<uint64_t, uint64_t> epoch_at_wide_; // wide sample 2E to the key of E
  std::vector<std::string> errors_;
  std::unique_ptr<LoopEngine> loop_;
};

}  // namespace chb
