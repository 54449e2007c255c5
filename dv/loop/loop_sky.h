#pragma once

#include <array>
#include <cstdint>
#include <random>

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

}  // namespace loopsky
