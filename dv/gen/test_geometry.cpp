#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <string>

#include "siggen.h"
#include "sky.h"

using namespace chb::gen;

namespace {

int passed = 0;
int failed = 0;

void check(bool ok, const std::string& name, double seen, double limit)
{
  if (ok) {
    passed++;
    if (std::getenv("VERBOSE")) std::printf("ok   %s %.3g (limit %.3g)\n", name.c_str(), seen, limit);
  } else {
    failed++;
    std::printf("FAIL %s %.3g (limit %.3g)\n", name.c_str(), seen, limit);
  }
}

void within(const std::string& name, double error, double limit) { check(std::fabs(error) <= limit, name, error, limit); }

// Level 2 g turn at 60 m/s with a drifting clock, as in the loop harness
Receiver turning_receiver()
{
  Receiver rx;
  rx.position = Vec3{10.0, -20.0, 3.0};
  rx.velocity = Vec3{0.0, 60.0, 0.0};
  rx.accel = 2.0 * 9.80665;
  rx.accel_heading = M_PI;
  rx.turn_rate = rx.accel / 60.0;
  rx.clock_bias = 1500.0;
  rx.clock_drift = 45.0;
  rx.drift_rate = 0.4;
  return rx;
}

// KINEMATICS
void test_kinematics(const Sky& sky)
{
  const double h = 1e-3;
  double worst_v = 0, worst_a = 0, worst_turn = 0, worst_g = 0;
  for (double t : {0.0, 0.37, 1.2, 2.0}) {
    Kinematics k = sky.receiver(t), before = sky.receiver(t - h), after = sky.receiver(t + h);
    Vec3 v = (0.5 / h) * (after.position - before.position);
    Vec3 a = (0.5 / h) * (after.velocity - before.velocity);
    worst_v = std::max(worst_v, norm(v - k.velocity));
    worst_a = std::max(worst_a, norm(a - k.acceleration));
    worst_turn = std::max(worst_turn, std::fabs(dot(k.velocity, k.acceleration)) / norm(k.velocity));
    worst_g = std::max(worst_g, std::fabs(norm(k.acceleration) - 2.0 * 9.80665));
    for (size_t s = 0; s < sky.size(); s++) {
      Kinematics q = sky.satellite(s, t), qb = sky.satellite(s, t - h), qa = sky.satellite(s, t + h);
      worst_v = std::max(worst_v, norm((0.5 / h) * (qa.position - qb.position) - q.velocity));
      worst_a = std::max(worst_a, norm((0.5 / h) * (qa.velocity - qb.velocity) - q.acceleration));
    }
  }
  within("velocity_by_difference", worst_v, 1e-3);
  within("acceleration_by_difference", worst_a, 1e-3);
  within("level_turn_across_velocity", worst_turn, 1e-9);
  within("turn_at_2g", worst_g, 1e-9);

  double worst_speed = 0, worst_elev = 0;
  for (size_t s = 0; s < sky.size(); s++) {
    Kinematics q = sky.satellite(s, 0.0);
    worst_speed = std::max(worst_speed, std::fabs(norm(q.velocity) - 3873.6));
    double elev = std::asin(unit(q.position).z) * 180.0 / M_PI;
    worst_elev = std::max(worst_elev, std::fabs(elev - sky.orbit(s).elevation * 180.0 / M_PI));
  }
  within("orbit_speed", worst_speed, 1.0);
  within("elevation_as_placed", worst_elev, 1e-9);
}

// The same turn entered over a ramp, against differences, and the ramp's quadrature against the
// closed form of a turn at full acceleration from the start
void test_ramp()
{
  Receiver rx = turning_receiver();
  rx.onset = 0.3;
  rx.ramp = 0.4;
  Sky ramped(rx, {});
  const double h = 1e-3;
  double worst_v = 0, worst_a = 0, worst_turn = 0;
  for (double t : {0.1, 0.45, 0.65, 1.3, 2.4}) {
    Kinematics k = ramped.receiver(t), before = ramped.receiver(t - h), after = ramped.receiver(t + h);
    worst_v = std::max(worst_v, norm((0.5 / h) * (after.position - before.position) - k.velocity));
    worst_a = std::max(worst_a, norm((0.5 / h) * (after.velocity - before.velocity) - k.acceleration));
    worst_turn = std::max(worst_turn, std::fabs(norm(k.velocity) - 60.0));
  }
  within("ramp_velocity_by_difference", worst_v, 1e-3);
  within("ramp_acceleration_by_difference", worst_a, 1e-3);
  within("ramp_keeps_speed", worst_turn, 1e-9);
  within("ramp_full_at_end", norm(ramped.receiver(0.71).acceleration) - 2.0 * 9.80665, 1e-9);
  within("ramp_none_before_onset", norm(ramped.receiver(0.29).acceleration), 0.0);

  Receiver direct = turning_receiver(), quadrature = turning_receiver();
  quadrature.onset = 1e-300;
  Sky a(direct, {}), b(quadrature, {});
  double worst_p = 0;
  for (double t : {0.2, 1.1, 2.5}) worst_p = std::max(worst_p, norm(a.receiver(t).position - b.receiver(t).position));
  within("ramp_quadrature_matches_closed_form", worst_p, 1e-9);
}

// PSEUDORANGE
void test_range(const Sky& sky)
{
  const double h = 1e-3;
  double worst_rate = 0, worst_accel = 0, worst_los = 0, worst_parts = 0;
  for (size_t s = 0; s < sky.size(); s++) {
    for (double t : {0.0, 0.8, 1.9}) {
      Range r = sky.range(s, t), before = sky.range(s, t - h), after = sky.range(s, t + h);
      worst_rate = std::max(worst_rate, std::fabs((after.range - before.range) / (2 * h) - r.rate));
      worst_accel = std::max(worst_accel, std::fabs((after.rate - before.rate) / (2 * h) - r.accel));
      // rate = line of sight into the relative velocity, plus the clock drift
      Kinematics q = sky.satellite(s, t), k = sky.receiver(t);
      double parts = dot(r.los, q.velocity - k.velocity) + sky.clock_drift(t);
      worst_parts = std::max(worst_parts, std::fabs(parts - r.rate));
    }
    double turn = std::acos(std::min(1.0, dot(sky.range(s, 0.0).los, sky.range(s, 2.0).los)));
    worst_los = std::max(worst_los, turn / 2.0);
  }
  within("range_rate_by_difference", worst_rate, 1e-4);
  within("range_accel_by_difference", worst_accel, 1e-4);
  within("range_rate_from_los", worst_parts, 1e-6);
  // Slowly turning: well under a milliradian per second at 120 m from the start
  check(worst_los > 0 && worst_los < 1e-3, "los_turns_slowly", worst_los, 1e-3);
}

// GENERATOR IN TRAJECTORY MODE
// Doppler is minus the range rate over the wavelength, and the carrier phase, code phase and
// Doppler of the generator's truth agree with it by differences over 2 ms.
void test_generator(const std::shared_ptr<const Sky>& sky, bool wide)
{
  GenConfig main_cfg;
  GenConfig cfg = wide ? SigGen::wide_config(main_cfg) : main_cfg;
  SigGen gen(cfg);
  for (size_t s = 0; s < sky->size(); s++) {
    Satellite sat;
    sat.prn = int(s) + 1;
    if (wide) sat = SigGen::memory_signal(77 + s, sat);
    sat.code_phase = 100.0 * double(s);
    sat.carr_phase = 0.1 * double(s);
    sat.sky = sky;
    sat.sky_sat = s;
    gen.add(sat);
  }
  const std::string band = wide ? "wide_" : "";
  const double carrier = wide ? kL5Hz : kL1Hz, chip = wide ? kL5ChipHz : kChipHz;
  const double h = 1e-3, n_h = h * cfg.fs;
  double worst_doppler = 0, worst_carrier = 0, worst_code = 0, worst_rate = 0, worst_word = 0;
  for (size_t s = 0; s < sky->size(); s++) {
    for (double t : {0.01, 0.9, 1.7}) {
      double n = t * cfg.fs;
      double fd = gen.doppler(s, n);
      double range_rate = (sky->range(s, t + h).range - sky->range(s, t - h).range) / (2 * h);
      worst_doppler = std::max(worst_doppler, std::fabs(fd + range_rate * carrier / kLightSpeed));
      double carr_rate = (gen.carr_phase(s, n + n_h) - gen.carr_phase(s, n - n_h)) / (2 * h);
      worst_carrier = std::max(worst_carrier, std::fabs(carr_rate - fd));
      double code_rate = (gen.code_phase(s, n + n_h) - gen.code_phase(s, n - n_h)) / (2 * h);
      worst_code = std::max(worst_code, std::fabs(code_rate - chip * (1.0 + fd / carrier)));
      double rate = (gen.doppler(s, n + n_h) - gen.doppler(s, n - n_h)) / (2 * h);
      worst_rate = std::max(worst_rate, std::fabs(rate - gen.doppler_rate(s, n)));
      worst_word = std::max(worst_word, std::fabs(gen.carr_rate_word(s, n) - fd / cfg.fs * 4294967296.0));
    }
  }
  // 1e-4 m/s of range rate is 0.5 mHz at L1
  within(band + "doppler_is_minus_range_rate_over_wavelength", worst_doppler, 1e-3);
  within(band + "carrier_phase_advances_at_doppler", worst_carrier, 1e-3);
  // The unwrapped code phase holds about 1e-9 chip, which limits the difference to 1e-6 chip/s
  within(band + "code_rate_follows_carrier", worst_code, 1e-5);
  within(band + "doppler_rate_by_difference", worst_rate, 1e-3);
  within(band + "carrier_rate_word", worst_word, 0.5);
}

// SAMPLES
// A noise-free stretch of one satellite, correlated with a replica at the generator's truth, before
// and inside its blockage.
void test_samples(const std::shared_ptr<Sky>& sky)
{
  GenConfig cfg;
  cfg.noise_sigma = 0.0;
  SigGen gen(cfg);
  Satellite sat;
  sat.prn = 7;
  sat.amplitude = 40.0;
  sat.sky = sky;
  sat.sky_sat = 3;
  gen.add(sat);
  std::vector<uint8_t> code = SigGen::ca_code(7);
  auto correlate = [&](double t) {
    uint64_t from = uint64_t(t * cfg.fs), count = 65470;
    gen.seek(from);
    std::vector<Edge> edges = gen.generate(count);
    std::complex<double> sum = 0;
    for (uint64_t e = 0; e < count; e++) {
      double n = double(from + e);
      double chips = std::fmod(gen.code_phase(0, n), 1023.0);
      double c = code[size_t(chips)] ? -1.0 : 1.0;
      sum += std::complex<double>(edges[e].i, edges[e].q) * std::polar(c, -2.0 * M_PI * gen.carr_phase(0, n));
    }
    return sum / double(count);
  };
  std::complex<double> clear = correlate(0.3), hidden = correlate(0.52), after = correlate(0.71);
  // The 8-bit rounding of a 40 LSB phasor keeps its mean within a few tenths of an LSB
  within("samples_follow_truth_amplitude", std::abs(clear) - 40.0, 0.5);
  within("samples_follow_truth_phase", std::arg(clear) / (2 * M_PI), 0.002);
  within("samples_blocked", std::abs(hidden), 1e-9);
  within("samples_after_blockage", std::abs(after) - 40.0, 0.5);
  check(gen.blocked(0, 0.52 * cfg.fs) && !gen.blocked(0, 0.71 * cfg.fs), "blocked_interval", 0, 0);
}

}  // namespace

int main()
{
  auto sky = std::make_shared<Sky>(turning_receiver(), Sky::spread(8, 0x5C1E0001));
  sky->block(3, 0.5, 0.6);
  test_kinematics(*sky);
  test_ramp();
  test_range(*sky);
  test_generator(sky, false);
  test_generator(sky, true);
  test_samples(sky);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
