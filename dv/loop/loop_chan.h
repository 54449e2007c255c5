#pragma once

#include <cstdint>
#include <random>

#include "chb_model.h"
#include "loop_sky.h"

namespace loopsky {

constexpr double kFs = 65.4704e6;
constexpr double kChipHz = 1.023e6;
constexpr double kL1Hz = 1575.42e6;
constexpr uint32_t kCodeLen = 1023;

// One channel of the correlator seen from the loop engine: NCOs in the
// interface's integer arithmetic, a satellite of constant Doppler, and the
// correlator sums drawn for the errors between them.
class Channel {
 public:
  Channel(int ch, const Statistics& stats, uint64_t seed, uint32_t int_len, uint32_t delay);

  // The first dump after a start; then each next() follows the rates armed
  // from the previous dump (held for LOOP_DELAY samples into the integration)
  chb::Dump next();
  void arm(int32_t carr_rate, uint32_t code_rate)
  {
    new_carr_ = carr_rate;
    new_code_ = code_rate;
  }
  double last_code_error() const { return code_err_; }   // chips, replica minus signal
  double last_phase_error() const { return phase_err_; } // cycles, signal minus replica

 private:
  struct Segment {
    uint64_t from, to; // samples [from, to)
    int32_t carr_rate;
    uint32_t code_rate;
  };
  double true_code(double n) const { return code0_ + code_rate_ * n; }
  double true_carr(double n) const { return carr0_ + carr_rate_ * n; }

  int ch_;
  Correlators corr_;
  std::mt19937_64 rng_;
  uint32_t int_len_, delay_;
  double code0_ = 0, code_rate_ = 0, carr0_ = 0, carr_rate_ = 0;
  uint64_t x_ = 0;                 // sample of the last closing epoch
  unsigned __int128 code_ = 0;     // unwrapped NCO code phase at x_, 2^-32 chip
  long double carr_ = 0;           // NCO carrier phase at x_, cycles
  int32_t carr_word_ = 0, new_carr_ = 0;
  uint32_t code_word_ = 0, new_code_ = 0;
  uint32_t dumps_ = 0;
  uint32_t periods_ = 0;
  int data_ = 1;
  double code_err_ = 0, phase_err_ = 0;
};

}  // namespace loopsky
