#pragma once

#include <array>
#include <deque>
#include <map>
#include <memory>
#include <set>
#include <vector>

#include "chb_loop.h"
#include "chb_model.h"
#include "siggen.h"
#include "tb_env.h"

namespace tb {

// Exact phase arithmetic from the accepted commands alone, kept apart from
// the model: p and c at any sample are the start values plus the sum of the
// rates in force over the elapsed samples.
class PhaseTrack {
 public:
  void start(const chb::Command& cmd);
  void update(const chb::Command& cmd);
  void stop(uint64_t sample) { stop_ = sample; }
  bool active_at(uint64_t n) const { return started_ && n >= start_ && n < stop_; }
  // Unwrapped code phase (2^-32 chip) and carrier phase used for sample n
  unsigned __int128 code_unwrapped(uint64_t n) const;
  uint64_t carrier(uint64_t n) const;
  uint64_t code_phase(uint64_t n) const;
  uint32_t periods(uint64_t n) const;  // K[n]
  bool epoch_at(uint64_t n) const { return n > start_ && periods(n) != periods(n - 1); }
  uint32_t code_len() const { return code_len_; }
  uint64_t start_sample() const { return start_; }
  uint64_t stop_sample() const { return stop_; }
  uint32_t sec_index(uint64_t n) const { return uint32_t((sec0_ + periods(n)) % sec_len_); }
  // Rates in force for sample n, an update at n included
  int32_t carr_rate_at(uint64_t n) const;
  uint32_t code_rate_at(uint64_t n) const;

 private:
  struct Segment {
    uint64_t from;
    int32_t carr_rate;
    uint32_t code_rate;
  };
  bool started_ = false;
  uint64_t start_ = 0, stop_ = ~0ull;
  uint64_t carr0_ = 0;
  uint64_t code0_ = 0;
  uint32_t code_len_ = 1023, sec0_ = 0, sec_len_ = 1;
  std::vector<Segment> segments_;
};

struct Expectations {
  bool dumps = true;          // every dump checked against the model
  bool epochs = true;         // every epoch record checked against the model
  bool allow_markers = false; // lost-record markers may appear
  bool allow_gaps = false;    // drops may appear
  bool allow_loop = false;    // loop records may appear
  uint64_t break_lag = 512;   // samples a channel may trail the pins at a stream break
  // Per channel, dumps closed inside [first, second] have only their first four words compared
  std::map<int, std::pair<uint64_t, uint64_t>> sums_unchecked;
};

// The model, the generator and the design side by side.
class Bench {
 public:
  Bench(Env& env, const chb::gen::GenConfig& gen);
  ~Bench();

  Env& env;
  chb::Model model;
  chb::gen::SigGen gen;
  chb::gen::SigGen wide;  // sky of the wide stream, in wide samples (see WIDE STREAM)
  Expectations expect;

  // Bring-up: reset, rings, front end running, time valid
  void bring_up(unsigned trk_log2 = 16, unsigned meas_log2 = 16);
  void set_real_if(bool real_if, uint32_t if_step) { real_if_ = real_if; if_step_ = if_step; }

  // Channels
  void config_channel(int ch, const chb::ChannelConfig& cfg);
  void config_ca(int ch, int prn);
  void write_code_ram(uint32_t addr, uint32_t data);

  // Commands, judged by the model against the design's outcome
  uint32_t command(const chb::Command& cmd, uint32_t* discarded = nullptr);
  // CMD_* registers written around command(), which then writes each of them again
  void forget_cmd_regs() { cmd_shadow_.clear(); }
  // A command the model has taken in without this harness issuing it (acquisition handoff)
  void note_accepted(const chb::Command& cmd);
  chb::Command start_for(int ch, size_t sat, uint64_t sample, uint32_t int_len, uint32_t stream = 0) const;
  chb::Command update_for(int ch, size_t sat, uint64_t sample) const;
  static chb::Command stop_at(int ch, uint64_t sample);

  // The model runs no further than the lowest held sample minus one
  void hold(uint64_t sample) { holds_.insert(sample); }
  void release(uint64_t sample);
  void release_all() { holds_.clear(); }

  // Time
  uint64_t now() { return env.samples().taken(); }
  uint64_t safe_start(uint64_t lead = 4000);
  void run_to(uint64_t sample);
  void run_cycles(uint64_t cycles);
  void sync();  // poll the rings, advance the model, match records
  void pause_reading(bool paused) { paused_ = paused; }

  // Epochs and front-end settings
  void set_epochs(const chb::EpochConfig& cfg, bool enable);
  void fe_apply(const std::array<chb::FeSettings, 2>& settings);

  // Loop engine: registers written to the design and the model alike
  void loop_write(uint32_t addr, uint32_t value);
  void set_loop_delay(uint32_t samples);
  // LOOP_DELAY as the design holds it, when a write of the test may have been ignored
  void note_loop_delay(uint32_t samples);
  // A loop register write that the design sees between two dumps: the model
  // takes it once it has processed every sample before cut
  void loop_write_at(uint64_t cut, uint32_t addr, uint32_t value);
  uint32_t loop_delay() const { return loop_delay_; }
  uint64_t loops_checked() const { return loops_checked_; }
  std::vector<chb::LoopRecord>& design_loops(int ch) { return loop_log_[ch]; }

  // Sample of the index in word 1 of a dump, loop or epoch record, in the channel's stream
  uint64_t record_sample(const Record& record);

  // WIDE STREAM
  // With HAS_WIDE the pins i_wide_i/q carry the wide sky, two wide samples per clock edge,
  // and the model takes what the pins took. A wide channel (stream 2) is started, updated,
  // stopped and checked like any other: every sample of a command for it, its dumps, loop
  // records and PhaseTrack are in wide samples counted from the front-end start (wide
  // sample m is edge m / 2), and its epoch entries latch at wide sample 2E. start_for and
  // update_for take the wide sky's satellites for it, and hold_point gives the main sample
  // to hold for a command. The pins carry zeros until a wide source is added, and a
  // source added later joins from the next edge the pins take. A test that writes the
  // wide registers itself tells the model through model.fe_apply with the wide settings.
  size_t add_wide(const chb::gen::Satellite& sat);              // index in the wide sky
  size_t add_l5(int prn, const chb::gen::Satellite& motion);    // I5 index, Q5 the next one
  void add_wide(const chb::gen::Tone& tone);
  void add_wide(const chb::gen::Pulse& pulse);                  // start, length, period in wide samples
  void drive_wide(bool on);                                     // noise alone once on
  bool wide_driven() const { return wide_on_; }
  void config_l5(int ch, int prn, bool pilot);
  uint32_t stream_of(int ch) const { return stream_[ch & 63]; } // of the channel's latest start
  uint64_t hold_point(const chb::Command& cmd) const;
  uint64_t now_in(uint32_t stream) { return stream == uint32_t(chb::kStreamWide) ? 2 * now() : now(); }
  // FE_APPLY with the wide path's gain, DC shift and ITF_CTRL bits (the shared fields come
  // from settings[0]); the form above keeps the wide settings of the last apply
  void fe_apply(const std::array<chb::FeSettings, 2>& settings, const chb::FeSettings& wide_settings);

  // Stream break caused by the test
  void note_break();
  // Core reset: payload registers and ring offsets are back at zero
  void note_core_reset();

  // VECTOR TRACKING
  // A commit of S (in the harness's samples, main stream) judged by the model with TIME_NOW
  // bounded by reads on either side. The model learns of ended sweeps and freed sets only
  // from VEC_STATUS, so each call narrows it first. expected above 4 checks nothing.
  uint32_t vec_commit(uint64_t s, uint32_t expected = ~0u);
  uint32_t vec_observe();  // VEC_STATUS, the model narrowed to it
  void vec_narrow(uint32_t held, bool busy);
  void vec_wait_sweep();
  void catch_up();  // the model processes every sample the pins have taken

  // Stop every channel, drain, and check that nothing is left unmatched
  void finish(uint64_t lead = 3000);

  // Counters
  uint64_t dumps_checked() const { return dumps_checked_; }
  uint64_t epochs_checked() const { return epochs_checked_; }
  uint64_t dumps_skipped() const { return skipped_; }  // model dumps lost in the rings
  uint64_t dumps_seen(int ch) const { return dumps_seen_[ch]; }
  const PhaseTrack& track(int ch) const { return track_[ch]; }
  std::vector<Record>& tmarks() { return tmarks_; }
  std::deque<Record>& acq_records() { return acq_records_; }
  std::vector<Record>& markers() { return markers_; }
  std::vector<Record>& design_dumps(int ch) { return design_log_[ch]; }
  bool channel_active(int ch) const { return active_[ch]; }
  void forget_channel(int ch, uint64_t last);  // design stopped it (overrun)

 private:
  class Feed;
  void on_trk(const Record& record);
  void on_meas(const Record& record);
  void match();
  void compare_dump(int ch, const Record& record, const chb::Dump& dump);
  void compare_loop(int ch, const Record& record, const chb::LoopRecord& loop);
  void check_invariants(int ch, const Record& record);
  void compare_epoch(const Record& record);
  void write_cmd_reg(uint32_t addr, uint32_t value);
  chb::JudgeContext context_before(bool wide);

  std::unique_ptr<Feed> feed_;
  uint64_t advanced_in(int ch) const;
  bool wide_on_ = false;
  bool wide_dirty_ = false;
  std::vector<uint32_t> wide_len_;  // code length of each wide satellite
  std::array<uint32_t, chb::kChannels> stream_{};
  chb::FeSettings wide_settings_;
  bool real_if_ = false;
  uint32_t if_step_ = 0;
  std::multiset<uint64_t> holds_;
  std::map<uint32_t, uint32_t> cmd_shadow_;
  std::array<std::deque<Record>, chb::kChannels> design_q_;
  std::array<std::deque<chb::Dump>, chb::kChannels> model_q_;
  std::array<std::vector<Record>, chb::kChannels> design_log_;
  std::array<uint64_t, chb::kChannels> dumps_seen_{};
  std::array<PhaseTrack, chb::kChannels> track_;
  // Tracks of earlier starts with their generations, oldest first. Dumps and latches of a
  // stopping run can trail a takeover start, and epoch records are matched after the 4-bit
  // generation has wrapped.
  std::array<std::vector<std::pair<uint32_t, PhaseTrack>>, chb::kChannels> past_tracks_;
  std::array<uint32_t, chb::kChannels> track_gen_{};
  PhaseTrack& track_for(int ch, uint32_t generation, uint64_t sample);
  std::array<bool, chb::kChannels> active_{};
  std::array<uint32_t, chb::kChannels> last_k_{};
  std::array<bool, chb::kChannels> have_k_{};
  std::array<bool, chb::kChannels> int_changed_{};
  std::array<uint32_t, chb::kChannels> last_seq_{};
  std::deque<Record> epoch_q_;
  std::array<std::deque<Record>, chb::kChannels> design_loop_q_;
  std::array<std::deque<chb::LoopRecord>, chb::kChannels> model_loop_q_;
  std::array<std::vector<chb::LoopRecord>, chb::kChannels> loop_log_;
  // Dropped updates: the last loop record of the channel was dropped, a break
  // or overrun stop has ended its generation, or a drop still waits for one
  std::array<bool, chb::kChannels> last_dropped_{};
  std::array<bool, chb::kChannels> ended_{};
  std::array<bool, chb::kChannels> drop_unexplained_{};
  std::array<uint64_t, chb::kChannels> drop_sample_{};
  void end_generation(int ch);
  uint64_t loops_checked_ = 0;
  struct LoopWrite {
    uint64_t cut;
    uint32_t addr, value;
  };
  std::deque<LoopWrite> loop_writes_;
  unsigned last_trk_type_ = 0;  // the tracking ring's previous record
  int last_trk_channel_ = -1;
  uint64_t last_trk_sample_ = 0;
  uint32_t loop_delay_ = CHB_LOOP_DELAY_RESET;
  std::vector<Record> tmarks_;
  std::deque<Record> acq_records_;
  std::vector<Record> markers_;
  uint64_t dumps_checked_ = 0, epochs_checked_ = 0, skipped_ = 0;
  bool epochs_on_ = false;
  bool paused_ = false;
  uint64_t lag_ = 16 * 4200;
  chb::EpochConfig epoch_cfg_;
};

}  // namespace tb
