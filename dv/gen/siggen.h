#pragma once

#include <array>
#include <cstdint>
#include <memory>
#include <random>
#include <vector>

#include "sky.h"

namespace chb {
namespace gen {

constexpr double kL1Hz = 1575.42e6;
constexpr double kChipHz = 1.023e6;
constexpr double kL5Hz = 1176.45e6;
constexpr double kL5ChipHz = 10.23e6;
constexpr uint32_t kL5Chips = 10230;
constexpr double kWideMaxHz = 130.9408e6;  // highest wide sample rate, two per clock at 65.4704 MHz

struct Satellite {
  // Code: GPS C/A PRN (prn > 0) or the chips given (0 = +1, 1 = -1)
  int prn = 1;
  std::vector<uint8_t> chips;
  std::vector<uint8_t> secondary; // one bit per code period, empty for none
  bool boc = false;                // BOC(1,1) subcarrier
  double chip_hz = kChipHz;        // nominal chipping rate
  double carrier_hz = kL1Hz;       // nominal carrier, ties code Doppler to carrier

  double code_phase = 0.0;    // chips at sample 0
  double carr_phase = 0.0;    // cycles at sample 0
  double doppler_hz = 0.0;    // at sample 0
  double doppler_rate = 0.0;  // Hz/s
  double cn0_dbhz = 45.0;
  double amplitude = -1.0;    // overrides cn0_dbhz when >= 0 (LSB of the 8-bit input)

  // Data bits of bit_periods code periods each; edges fall on code epochs
  // counted from data_offset periods before code phase 0 of sample 0
  std::vector<uint8_t> data;  // empty: no data modulation
  uint32_t bit_periods = 20;
  int64_t data_offset = 0;

  // Trajectory mode: the pseudorange of satellite sky_sat gives the phases, Doppler and rate
  // in place of doppler_hz and doppler_rate, and its blocked intervals carry no signal
  std::shared_ptr<const Sky> sky;
  size_t sky_sat = 0;
};

struct Tone {
  double freq_hz = 0.0;  // offset from the centre (complex) or absolute (real IF)
  double amplitude = 0.0;
  double phase = 0.0;    // cycles
  double power = -1.0;   // mean power in 8-bit LSB^2, overrides amplitude when >= 0
  double rate_hz_s = 0.0; // frequency drift
};

// Rectangular pulses, first at start, repeated every period samples (0: once).
// With power < 0 a pulse adds amplitude to both components, as a DC step. With
// power >= 0 it is a carrier at freq_hz of that mean power, whose phase is phase
// or, with random_phase, drawn per pulse from the generator's seed.
struct Pulse {
  uint64_t start = 0;
  uint64_t length = 0;
  uint64_t period = 0;
  double amplitude = 0.0;
  double power = -1.0;
  double freq_hz = 0.0;
  double phase = 0.0;      // cycles
  bool random_phase = false;
  uint64_t count = 0;      // pulses in all, 0: no limit
};
struct GenConfig {
  double fs = 65.4704e6;      // sample-clock rate (output samples per second)
  bool real_if = false;       // two real samples per clock at 2 fs
  double if_hz = 0.0;         // real IF centre frequency
  double noise_sigma = 8.0;   // per component (complex) or per real sample, 8-bit LSB
  uint64_t seed = 1;
  double carrier_offset = 0.0; // extra carrier phase in cycles (second antenna)
};

struct Edge {
  int8_t i = 0;
  int8_t q = 0;
};

class SigGen {
 public:
  explicit SigGen(const GenConfig& cfg);
  void add(const Satellite& sat);
  void add(const Tone& tone);
  void add(const Pulse& pulse);
  const GenConfig& config() const { return cfg_; }

  // Next count clock edges
  std::vector<Edge> generate(uint64_t count);
  uint64_t position() const { return pos_; }
  void seek(uint64_t position) { pos_ = position; } // next output sample; the noise runs on

  // Truth at output sample n (instant of clock edge n)
  double code_phase(size_t sat, double n) const;  // unwrapped chips
  double carr_phase(size_t sat, double n) const;  // cycles, Doppler only (no IF)
  double doppler(size_t sat, double n) const;     // Hz
  double doppler_rate(size_t sat, double n) const; // Hz/s
  bool blocked(size_t sat, double n) const;
  double amplitude(size_t sat) const;
  // NCO words for the interface: cycles per sample times 2^32
  int32_t carr_rate_word(size_t sat, double n) const;
  uint32_t code_rate_word(size_t sat, double n) const;
  uint32_t carr_phase_word(size_t sat, double n) const; // fraction of a cycle times 2^32
  uint64_t code_phase_word(size_t sat, double n, uint32_t length) const; // 14.32 modulo L

  // Wide stream: a generator of its own at twice the sample-clock rate, complex, whose
  // output samples 2n and 2n + 1 go to the pins at clock edge n. Its truth and NCO
  // words are per wide sample.
  static GenConfig wide_config(const GenConfig& main);
  // L5 signal on the wide stream: I5 with NH10 (data bits every 10 periods when data is
  // given) and Q5 with NH20 a quarter cycle later, each with half of motion's C/N0.
  // Element 0 is I5, element 1 Q5; motion gives the phases, Doppler, rate and data.
  static std::array<Satellite, 2> l5_signal(int prn, const Satellite& motion);
  // A 10,230-chip random memory code at the L5 chip rate, with motion's phases
  static Satellite memory_signal(uint64_t code_seed, const Satellite& motion, uint32_t length = kL5Chips);

  // Chips of one C/A period of PRN 1..32 (0 = +1, 1 = -1)
  static std::vector<uint8_t> ca_code(int prn);
  // Chips of one L5 period, I5 or (pilot) Q5 of PRN 1..4, and the XB register at chip 0
  static std::vector<uint8_t> l5_code(int prn, bool pilot);
  static std::vector<uint8_t> l5_xb_initial(int prn, bool pilot); // stages 1..13
  static std::vector<uint8_t> l5_xb_advanced(uint32_t chips);    // XB from all ones, stepped
  // Neuman-Hofman secondary codes, one bit per period: 10 bits for I5, 20 for Q5
  static std::vector<uint8_t> nh_code(bool pilot);
  static std::vector<uint8_t> random_code(uint32_t length, uint64_t seed);
  static int8_t quantize(double v); // round, clip to -128..127

 private:
  double real_value(double n, double* q) const;
  double tone_amplitude(const Tone& tone) const;
  double pulse_amplitude(const Pulse& pulse) const;
  double pulse_phase(size_t pulse, uint64_t repetition) const;
  double chip_value(const Satellite& sat, const std::vector<uint8_t>& code, double chips) const;
  double doppler_cycles(size_t sat, double t) const;
  double path_cycles(size_t sat, double t) const; // from a short expansion, for the samples

  GenConfig cfg_;
  std::vector<Satellite> sats_;
  std::vector<std::vector<uint8_t>> codes_;
  std::vector<double> amp_;
  std::vector<double> range0_; // pseudorange at sample 0 in trajectory mode
  struct PathSegment {
    int64_t index = -1;
    double t = 0.0, range = 0.0, rate = 0.0, accel = 0.0;
  };
  mutable std::vector<PathSegment> path_;
  std::vector<Tone> tones_;
  std::vector<Pulse> pulses_;
  std::mt19937_64 rng_;
  std::normal_distribution<double> normal_{0.0, 1.0};
  uint64_t pos_ = 0;
};

}  // namespace gen
}  // namespace chb
