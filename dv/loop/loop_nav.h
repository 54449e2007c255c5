#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <memory>
#include <utility>
#include <vector>

#include "chb_model.h"
#include "loop_sky.h"
#include "sky.h"

namespace loopsky {

// VEC_GEOM words of one channel
struct GeometryRow {
  int32_t bc = 0;  // carrier base rate, rate units
  uint32_t bp = 0; // code base rate, rate units
  int32_t sc = 0;  // carrier base slope, slope units
  int32_t sp = 0;  // code base slope, slope units
  std::array<int32_t, 4> gain{};
};

// VEC_RATE, VEC_SLOPE and VEC_CODE
struct CommonState {
  std::array<int32_t, 4> rate{};  // 2^-16 m/s: velocity east, north, up and clock drift
  std::array<int32_t, 4> slope{}; // 2^-48 m/s per main sample
  std::array<int32_t, 4> code{};  // 2^-16 m/s, code only
};

// The fields of a loop record that the filter reads
struct LoopFields {
  int channel = 0;
  bool phase_lock = false, code_lock = false, freewheel = false, first = false;
  uint64_t dump_sample = 0;
  int32_t e_freq = 0, e_phase = 0, e_code = 0;
  int32_t carr_rate = 0;
  uint32_t code_rate = 0;
  uint32_t cn0 = 0;
  uint32_t vec = 0;
  bool set_used = false, stale = false;
  uint32_t slot = 0;
};
LoopFields decode_loop(const std::vector<uint64_t>& words);

// Carrier and code prediction of a main-stream row for update sample y by the sweep and
// prediction rules of the interface, in prediction units
std::pair<int64_t, int64_t> predict(const GeometryRow& row, const CommonState& common, uint32_t coef_a, uint64_t y,
                                  uint64_t s_sample, uint64_t age = 2618816);

// A vector channel as the host configured it
struct NavChannel {
  int channel = 0;
  size_t satellite = 0;
  Band band;
  double spacing = 0.25; // chips, E to P
};

struct NavSettings {
  double period = 0.02;      // s between commits
  double lead = 0.003;       // s from the newest dump to S
  double code_gain = 0.15;   // share of the common code error taken out per set
  double channel_gain = 0.05; // the same for a channel's own residual
  double velocity_hz = 3.0;  // natural frequency of the velocity and clock drift loops
  double min_cn0 = 23.0;     // dB-Hz, host's own estimate from the dump sums, to use a channel
  double gate = 5.0;         // residuals beyond this many sigma are left out
};

// State of the receiver in the frame of the sky
struct NavState {
  double t = 0.0;                 // s of the channels' sample index
  chb::gen::Vec3 position, velocity, acceleration;
  double bias = 0.0, drift = 0.0, drift_rate = 0.0; // m, m/s, m/s^2
};

// Least-squares navigation filter of the host. From the orbits it reads only the
// satellites' motion, as a receiver reads ephemeris. Every period it solves for the
// receiver's velocity and clock drift from the frequency discriminators and for the
// replicas' common code error from the code discriminators, and writes a set for S.
class NavFilter {
 public:
  NavFilter(std::shared_ptr<const chb::gen::Sky> orbits, const NavState& start, const NavSettings& settings);

  void add(const NavChannel& channel);
  void take(const chb::Dump& dump, const std::vector<uint64_t>& record);

  // Solves with the dumps taken since the last call and forms the set for S
  void solve(double t_now, uint64_t s_sample);
  const NavState& state() const { return state_; }
  const std::vector<GeometryRow>& rows() const { return rows_; }
  const CommonState& common() const { return common_; }
  // Register writes of the rows alone, and of the set with its rows first
  std::vector<std::pair<uint32_t, uint32_t>> row_writes() const;
  std::vector<std::pair<uint32_t, uint32_t>> commit_writes(uint64_t s_sample) const;

 private:
  struct Measure {
    size_t index;
    double t;
    double value, sigma; // m or m/s
  };
  struct Track {
    int32_t prev_rate = 0;
    bool have_prev = false;
    std::deque<std::pair<double, double>> power; // prompt and noise power of recent dumps
  };

  NavState at(double t) const;
  double cn0(const Track& track, double int_s) const; // linear, from the dump sums
  // Weighted solution for (-los, 1) rows, with outliers left out. For the code it also gives
  // each channel's mean residual and marks the channels with none.
  std::array<double, 4> least_squares(const std::vector<Measure>& m, bool rate, std::vector<double>* residual);

  std::shared_ptr<const chb::gen::Sky> orbits_;
  NavState state_;
  NavSettings settings_;
  std::vector<NavChannel> channels_;
  std::vector<Track> tracks_;
  std::vector<Measure> code_, freq_;
  std::vector<GeometryRow> rows_;
  CommonState common_;
  std::vector<bool> excluded_;
};

}  // namespace loopsky
