#pragma once

#include <array>
#include <cstdint>
#include <memory>
#include <random>

#include "chb_model.h"
#include "sky.h"

namespace loopsky {

// Coherent early-minus-late code jitter in chips for loop noise bandwidth
// bl_hz, early-to-late spacing d in chips and C/N0 in dB-Hz (see the
// verification notes for the source).
double dll_jitter_coherent(double bl_hz, double d, double cn0_dbhz);

// Mean over the wiped-off samples of the three-level carrier replica against
// a unit phasor, as the correlator sees it (about 2.17, against sqrt(5) for
// the replica's power).
double wipeoff_gain();

// What the correlators see over one integration
struct Errors {
  double code = 0.0;      // replica minus signal code phase at mid-integration, chips
  double phase = 0.0;     // signal minus replica carrier phase, mean over the integration, cycles
  double freq_loss = 1.0; // amplitude factor of the carrier phase drift over the integration
  int data = 1;           // data bit of the integration
};

struct Statistics {
  double cn0_dbhz = 30.0; // at the correlator output
  double spacing = 0.5;   // tap spacing in chips (CH_SPACING / 2^15)
  double sigma_q = 2.0;   // noise per component of one ring sample
};

// Draws the twelve accumulators (VE, E, P, L, VL, noise; I then Q of each) of
// an integration of n samples. The noise of the five code taps is correlated
// as the chip autocorrelation of their offsets, and the noise tap is
// independent and holds no signal.
class Correlators {
 public:
  Correlators(const Statistics& stats, uint64_t seed);
  std::array<int32_t, 12> draw(const Errors& err, uint64_t samples);
  double amplitude(uint64_t samples) const; // prompt amplitude at zero error
  double sigma(uint64_t samples) const;     // noise per accumulator component

 private:
  Statistics stats_;
  std::array<std::array<double, 5>, 5> chol_{};
  std::mt19937_64 rng_;
  std::normal_distribution<double> normal_{0.0, 1.0};
};

// Autocorrelation of a rectangular-chip spreading code at an offset in chips
double chip_corr(double offset);

// TRAJECTORY MODE
struct Band {
  double fs = 65.4704e6;        // channel sample rate
  double carrier_hz = 1575.42e6;
  double chip_hz = 1.023e6;
  uint32_t code_len = 1023;
  uint32_t bit_ms = 20;         // data-bit period, a whole number of integrations
};

// Where the start puts the replica against the signal
struct Handoff {
  uint64_t sample = 1000000;    // first sample of the first integration
  double code = 0.0;            // replica minus signal code phase, chips
  double freq = 0.0;            // start carrier rate minus Doppler, Hz
  double phase = 0.0;           // signal minus replica carrier phase, cycles
};

// A channel on one satellite of a sky, with the NCOs of the interface in integer
// arithmetic. The first integration runs on the start rates, and each later one on the
// rates armed from the previous dump after LOOP_DELAY samples. The sums are drawn for the
// errors against the satellite's pseudorange, with no signal while it is blocked.
class SkyChannel {
 public:
  SkyChannel(int ch, std::shared_ptr<const chb::gen::Sky> sky, size_t sat, const Statistics& stats, const Band& band,
             const Handoff& start, uint32_t int_len, uint32_t delay, uint64_t seed);

  chb::Dump next();
  void arm(int32_t carr_rate, uint32_t code_rate)
  {
    new_carr_ = carr_rate;
    new_code_ = code_rate;
  }

  double last_code_error() const { return code_err_; }   // chips, replica minus signal, mean
  double last_phase_error() const { return phase_err_; } // cycles, signal minus replica, mean
  double doppler(double n) const;                        // truth at sample n, Hz
  double code_rate(double n) const;                      // truth at sample n, chips/s

 private:
  double seconds(double n) const { return n / band_.fs; }
  double true_code(double n) const;
  double true_carr(double n) const;

  int ch_;
  std::shared_ptr<const chb::gen::Sky> sky_;
  size_t sat_;
  Band band_;
  Correlators corr_;
  std::mt19937_64 rng_;
  uint32_t int_len_, delay_;
  double range0_ = 0.0, t0_ = 0.0, code0_ = 0.0, carr0_ = 0.0;
  uint64_t x_ = 0;
  unsigned __int128 code_ = 0; // unwrapped NCO code phase at x_, 2^-32 chip
  long double carr_ = 0;       // NCO carrier phase at x_, cycles
  int32_t carr_word_ = 0, new_carr_ = 0;
  uint32_t code_word_ = 0, new_code_ = 0;
  uint32_t dumps_ = 0, periods_ = 0;
  int data_ = 1;
  double code_err_ = 0.0, phase_err_ = 0.0;
};

}  // namespace loopsky
