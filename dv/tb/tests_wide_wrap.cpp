#include <algorithm>
#include <cmath>

#include "tb_common.h"

using namespace tb;

namespace {

constexpr uint64_t seed_wide_itf_wrap = 0x71DE'0014;

constexpr uint32_t WIDE = chb::kStreamWide;
constexpr uint64_t WINDOW = chb::kItfWindow;  // main samples per snapshot window

const uint32_t MAIN_STATUS[4] = {CHB_ITF_NOTCH_FREQ0, CHB_ITF_NOTCH_FREQ1, CHB_ITF_BLANKED, CHB_ITF_LOCK};
const char* STATUS_NAMES[4] = {"ITF_NOTCH_FREQ0", "ITF_NOTCH_FREQ1", "ITF_BLANKED", "ITF_LOCK"};

// Wide samples as the pins took them, kept apart from the model
class WidePins : public Agent {
 public:
  explicit WidePins(Env& env) : env_(env) {}
  void pre_smp() override
  {
    auto& top = env_.top();
    if (!top.o_smp_run || !top.i_smp_rst_n) return;
    for (int e = 0; e < 2; e++) {
      int8_t i = int8_t(uint32_t(top.i_wide_i) >> (8 * e));
      int8_t q = int8_t(uint32_t(top.i_wide_q) >> (8 * e));
      magnitude_.push_back(uint16_t(std::abs(int(i)) + std::abs(int(q))));
    }
  }
  const std::vector<uint16_t>& magnitude() const { return magnitude_; }

 private:
  Env& env_;
  std::vector<uint16_t> magnitude_;  // |i| + |q| of each wide sample of the run
};

struct BlankSetting {
  uint64_t from;  // first wide sample
  bool enabled;
  uint32_t threshold, hold;
};

// The blanker rule on the recorded pins. With the wide DC shift at 0 and an accumulator that
// never left 0, d is 128 times the pin value, so |d|_1 > 128 T reads |i| + |q| > T.
class BlankCount {
 public:
  void add(const BlankSetting& setting) { settings_.push_back(setting); }

  uint64_t through(const WidePins& pins, uint64_t last)
  {
    for (; next_ <= last && next_ < pins.magnitude().size(); next_++) {
      while (phase_ + 1 < settings_.size() && next_ >= settings_[phase_ + 1].from) phase_++;
      const BlankSetting* s = settings_.empty() || next_ < settings_[0].from ? nullptr : &settings_[phase_];
      if (!s || !s->enabled) {
        hold_ = 0;
      } else if (pins.magnitude()[next_] > s->threshold) {
        count_++;
        hold_ = s->hold;
      } else if (hold_ > 0) {
        count_++;
        hold_--;
      }
    }
    return count_;
  }
  uint64_t done() const { return next_; }

 private:
  std::vector<BlankSetting> settings_;
  size_t phase_ = 0;
  uint64_t next_ = 0;
  uint64_t count_ = 0;
  uint32_t hold_ = 0;
};

struct StatusRead {
  uint32_t seq = 0;
  std::array<std::array<uint32_t, 4>, 3> status{};
};

StatusRead read_status(Env& env)
{
  StatusRead r;
  for (int tries = 0; tries < 4; tries++) {
    r.seq = env.rd(CHB_ITF_SEQ);
    for (unsigned s = 0; s < 3; s++)
      for (unsigned k = 0; k < 4; k++)
        r.status[s][k] = env.rd(s == WIDE ? wide_reg::kItfNotchFreq0 + 4 * k : chb_itf_status(s, MAIN_STATUS[k]));
    if (env.rd(CHB_ITF_SEQ) == r.seq) return r;
  }
  env.check(false, "ITF_SEQ moved during four reads in a row");
  return r;
}

// Histogram of every stream in the last window, against the model
void check_hist(Bench& bench, const char* what)
{
  Env& env = bench.env;
  uint32_t seq = env.rd(CHB_FE_HIST_SEQ);
  std::array<std::array<uint32_t, 8>, 3> counts{};
  for (unsigned s = 0; s < 3; s++)
    for (unsigned b = 0; b < 8; b++) counts[s][b] = env.rd(s == WIDE ? wide_reg::kFeHist2 + 4 * b : chb_fe_hist(s, b));
  if (env.rd(CHB_FE_HIST_SEQ) != seq || seq == 0) {
    env.check(seq != 0, strf("%s: no histogram window", what));
    return;
  }
  for (int s : {0, 1, int(WIDE)}) {
    const chb::HistWindow* window = nullptr;
    for (const chb::HistWindow& w : bench.model.hist(s))
      if (w.seq == seq) window = &w;
    env.check(window != nullptr, strf("%s: the model has no histogram window %u of stream %d", what, seq, s));
    for (unsigned b = 0; b < 8 && window; b++)
      env.check(counts[s][b] == window->count[b], strf("%s: histogram window %u stream %d bin %u: %u, model %u", what,
                                                       seq, s, b, counts[s][b], window->count[b]));
  }
}

uint32_t mu_value(uint32_t step0, uint32_t step1, uint32_t pole0, uint32_t pole1)
{
  return (step0 << CHB_ITF_NOTCH_MU0_SHIFT) | (step1 << CHB_ITF_NOTCH_MU1_SHIFT) |
         (pole0 << CHB_ITF_NOTCH_POLE0_SHIFT) | (pole1 << CHB_ITF_NOTCH_POLE1_SHIFT);
}

uint32_t blank_value(uint32_t threshold, uint32_t hold)
{
  return (threshold << CHB_ITF_BLANK_THRESH_SHIFT) | (hold << CHB_ITF_BLANK_HOLD_SHIFT);
}

chb::gen::Tone tone_at(double freq_hz, double power)
{
  chb::gen::Tone tone;
  tone.freq_hz = freq_hz;
  tone.power = power;
  return tone;
}

chb::gen::Pulse pulse_at(uint64_t start, uint64_t length, uint64_t period = 0)
{
  chb::gen::Pulse pulse;
  pulse.start = start;
  pulse.length = length;
  pulse.period = period;
  pulse.power = 9000.0;
  pulse.freq_hz = 1.1e6;
  pulse.random_phase = true;
  return pulse;
}

}  // namespace

// WIDE INTERFERENCE PATH THROUGH THE INDEX WRAP

// The wrap comes from +chb_index_start: near 2^48 both indices wrap on one instant, near 2^47
// the wide index wraps alone. In both cases the wrap ends a snapshot window whose ITF_SEQ is 0.
TB_TEST(wide_itf_wrap, seed_wide_itf_wrap, true)
{
  if (!HAS_WIDE) throw Fatal("wide_itf_wrap needs a build with the wide stream");
  Bench bench(env, gen_config(env));
  uint64_t origin = (2 * env.first_index()) & chb::kIndexMask;
  uint64_t wrap = (chb::kIndexMask + 1 - origin) & chb::kIndexMask;  // wide sample
  if (env.first_index() == 0 || wrap < 30000 || wrap > 100000)
    throw Fatal(strf("+chb_index_start=%llu puts the wide wrap at wide sample %llu, the test needs it from 30000 to "
                     "100000",
                     (unsigned long long)env.first_index(), (unsigned long long)wrap));
  const uint64_t wrap_main = wrap / 2;
  env.note(strf("index starts at %llu, the wide index wraps at wide sample %llu, the main index %s",
                (unsigned long long)env.first_index(), (unsigned long long)wrap,
                env.index_of(wrap_main) == 0 ? "with it" : "not"));

  WidePins pins(env);
  env.sim().add(&pins);
  bench.gen.add(satellite(env, 9, 47.0));
  bench.bring_up();
  program_sub_step(env);
  const uint64_t first_write = 2000;
  bench.run_to(first_write);

  // Blanker and notch 0 on the wide stream, notch 0 on stream 0 and the blanker on stream 1.
  // The wide DC shift is 0 and its pins are still zero, so its accumulator stays at 0.
  const uint32_t threshold = 85, hold = 13;
  std::array<chb::FeSettings, 2> main_settings;
  main_settings[0].itf_ctrl = CHB_ITF_CTRL_NOTCH0_EN;
  main_settings[1].itf_ctrl = CHB_ITF_CTRL_BLANK_EN;
  for (auto& s : main_settings) {
    s.hist_log2 = 12;
    s.itf_blank = blank_value(threshold, hold);
    s.itf_mu = mu_value(15, 10, 6, 6);
  }
  chb::FeSettings wide;
  wide.dc_shift = 0;
  wide.itf_ctrl = CHB_ITF_CTRL_BLANK_EN | CHB_ITF_CTRL_NOTCH0_EN;
  bench.fe_apply(main_settings, wide);
  uint64_t first_apply = env.sample_of(env.rd48(CHB_FE_APPLIED_IDX_LO, CHB_FE_APPLIED_IDX_HI));
  BlankCount blanks;
  blanks.add({2 * first_apply, true, threshold, hold});

  // The wide sky joins now: an L5 signal, two tones for the notches, a DME-like pulse train and
  // single pulses whose hold runs across the wrap and across the first window end after it
  chb::gen::Satellite i5 = l5_sat(env, 1, false, 50.0, 900.0);
  i5.doppler_rate = 0.0;
  double wide_rate = 2e12 / double(env.options().clocks.smp_ps);
  double chips_per_sample = i5.chip_hz * (1.0 + i5.doppler_hz / i5.carrier_hz) / wide_rate;
  i5.code_phase = chb::kL5Length * 20.0 - std::fmod(chips_per_sample * double(wrap + 3000), double(chb::kL5Length));
  uint64_t joined = 2 * bench.now();
  bench.add_wide(i5);
  bench.add_wide(tone_at(3.3e6, 900.0));
  bench.add_wide(tone_at(-7.1e6, 400.0));
  bench.add_wide(pulse_at(20001, 27, 9001));
  bench.add_wide(pulse_at(wrap - 11, 9));
  bench.add_wide(pulse_at(wrap + 30, 1));
  bench.add_wide(pulse_at(wrap + 2 * WINDOW - 5, 3));

  // An I5 channel whose code epoch comes after the wrap, C/A codes at a quarter chip per sample
  // on the wide stream and stream 0, and epochs with one on the wrap
  const int tracked = 20, quick = 21, main_ch = 22;
  bench.config_l5(tracked, 1, false);
  bench.config_ca(quick, 3);
  bench.config_ca(main_ch, 9);
  uint64_t now = bench.now();
  bench.hold(now);
  expect_outcome(env, bench.command(bench.start_for(tracked, 0, 2 * now + 4001, 1, WIDE)), chb::kAccepted, "I5 start");
  chb::Command fast = bench.start_for(quick, 0, 2 * now + 4100 + env.rand(16), 1, WIDE);
  fast.code_len = 1023;
  fast.code_rate = 1u << 30;
  fast.code_phase = uint64_t(env.rand(1023)) << 32 | env.rand(1ull << 32);
  expect_outcome(env, bench.command(fast), chb::kAccepted, "quick start");
  chb::Command main_fast = bench.start_for(main_ch, 0, now + 2500, 1);
  main_fast.code_rate = 1u << 30;
  expect_outcome(env, bench.command(main_fast), chb::kAccepted, "main start");
  chb::EpochConfig epochs;
  epochs.first = wrap_main - 2 * WINDOW;
  epochs.per_int = uint32_t(2 * WINDOW);
  epochs.num = 0;
  epochs.den = 1;
  bench.set_epochs(epochs, true);
  bench.release(now);

  // Every window from the first whole one after the apply. The second apply is written so that
  // it takes effect on the wrap or a word either side of it, as far as the delay of the first
  // apply tells: a lower threshold, a shorter hold, other step shifts and notch 1 of the wide
  // stream.
  const uint64_t last_end = wrap_main + 2 * WINDOW - 1;
  const uint64_t apply_delay = first_apply - first_write;
  uint64_t end = (wrap_main - 1) % WINDOW;
  while (end < first_apply + WINDOW) end += WINDOW;
  bool second_done = false;
  uint64_t second_apply = 0;
  unsigned zero_seq = 0, windows = 0;
  uint64_t counted = 0;
  const uint32_t threshold2 = 55, hold2 = 5;
  for (; end <= last_end; end += WINDOW) {
    if (!second_done && end + WINDOW > wrap_main) {
      bench.run_to(wrap_main + 16 * env.rand(3) - 16 - apply_delay);
      for (auto& s : main_settings) {
        s.itf_blank = blank_value(threshold2, hold2);
        s.itf_mu = mu_value(12, 11, 5, 7);
      }
      wide.itf_ctrl = CHB_ITF_CTRL_BLANK_EN | CHB_ITF_CTRL_NOTCH0_EN | CHB_ITF_CTRL_NOTCH1_EN;
      bench.fe_apply(main_settings, wide);
      second_apply = env.sample_of(env.rd48(CHB_FE_APPLIED_IDX_LO, CHB_FE_APPLIED_IDX_HI));
      blanks.add({2 * second_apply, true, threshold2, hold2});
      second_done = true;
    }

    // The snapshot is due 16 sample periods and 8 core cycles after the window's last sample
    bench.run_to(end + 1 + 24);
    uint32_t want_seq = uint32_t(((env.index_of(end) + 1) & chb::kIndexMask) / WINDOW);
    StatusRead r = read_status(env);
    windows++;
    zero_seq += r.seq == 0;
    env.check(r.seq == want_seq, strf("ITF_SEQ %u after the window ending at sample %llu, expected %u", r.seq,
                                      (unsigned long long)end, want_seq));
    for (int s : {0, 1, int(WIDE)}) {
      chb::ItfSnapshot snap;
      if (!bench.model.itf_snapshot(s, r.seq, snap)) {
        env.check(false, strf("the model has no window %u of stream %d", r.seq, s));
        continue;
      }
      const uint32_t want[4] = {snap.freq[0], snap.freq[1], snap.blanked, snap.lock};
      for (int k = 0; k < 4; k++)
        env.check(r.status[s][k] == want[k], strf("window %u stream %d %s 0x%08x, model 0x%08x", r.seq, s,
                                                  STATUS_NAMES[k], r.status[s][k], want[k]));
    }
    counted = blanks.through(pins, 2 * end + 1);
    env.check(blanks.done() == 2 * end + 2 && r.status[WIDE][2] == counted,
              strf("window %u: wide ITF_BLANKED %u, the pins give %llu", r.seq, r.status[WIDE][2],
                   (unsigned long long)counted));
    check_hist(bench, strf("window %u", r.seq).c_str());

    // The wide ring's word count wraps with the wide index
    uint64_t written = env.ring2_wr_word();
    uint64_t taken = 2 * bench.now() / 16;
    env.check(written <= taken && written + 32 >= taken,
              strf("RING2_WR_WORD counts %llu wide words written with %llu taken at the pins",
                   (unsigned long long)written, (unsigned long long)taken));
  }
  bench.finish();

  env.check(joined >= 2 * first_apply, "harness: the wide sky joined before the first apply took effect");
  env.check(second_done && second_apply + 64 >= wrap_main && second_apply <= wrap_main + 64,
            strf("harness: the second apply took effect at sample %llu, the wrap is at %llu",
                 (unsigned long long)second_apply, (unsigned long long)wrap_main));
  env.check(zero_seq == 1, strf("%u of %u windows read ITF_SEQ 0", zero_seq, windows));
  for (int ch : {tracked, quick, main_ch}) env.check(bench.dumps_seen(ch) >= 1, strf("channel %d: no dump", ch));
  env.check(bench.dumps_seen(quick) >= 8,
            strf("%llu dumps of the quick channel", (unsigned long long)bench.dumps_seen(quick)));
  env.check(bench.epochs_checked() >= 2, "fewer than two epoch records");
  env.note(strf("second apply at %lld samples from the wrap, %llu wide samples blanked, %u windows read",
                (long long)(second_apply - wrap_main), (unsigned long long)counted, windows));
  env.note(strf("%llu dumps and %llu epoch records checked", (unsigned long long)bench.dumps_checked(),
                (unsigned long long)bench.epochs_checked()));
}
