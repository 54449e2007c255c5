#pragma once

#include <cstddef>
#include <cstdint>
#include <utility>
#include <vector>

namespace chb {
namespace gen {

constexpr double kLightSpeed = 299792458.0;
constexpr double kEarthRadius = 6371e3;
constexpr double kEarthMu = 3.986004418e14;  // m^3/s^2
constexpr double kOrbitRadius = 26560e3;      // GPS semi-major axis

struct Vec3 {
  double x = 0.0, y = 0.0, z = 0.0;
};

inline Vec3 operator+(Vec3 a, Vec3 b) { return {a.x + b.x, a.y + b.y, a.z + b.z}; }
inline Vec3 operator-(Vec3 a, Vec3 b) { return {a.x - b.x, a.y - b.y, a.z - b.z}; }
inline Vec3 operator*(double s, Vec3 a) { return {s * a.x, s * a.y, s * a.z}; }
double dot(Vec3 a, Vec3 b);
double norm(Vec3 a);
Vec3 cross(Vec3 a, Vec3 b);
Vec3 unit(Vec3 a);

struct Kinematics {
  Vec3 position;     // m
  Vec3 velocity;     // m/s
  Vec3 acceleration; // m/s^2
};

// Receiver in a local level frame at the start point (x east, y north, z up).
// The acceleration is horizontal and turns at turn_rate, so a turn_rate of
// accel / speed with the acceleration across the velocity is a level turn.
// With a ramp, the acceleration grows linearly from the onset and turns in
// proportion to its size, which keeps a level turn level.
struct Receiver {
  Vec3 position;
  Vec3 velocity;
  double accel = 0.0;        // m/s^2
  double accel_heading = 0.0; // rad from east towards north, at the onset
  double turn_rate = 0.0;    // rad/s at full acceleration
  double onset = 0.0;        // s
  double ramp = 0.0;         // s from the onset to full acceleration
  double clock_bias = 0.0;   // m, light speed times the clock error
  double clock_drift = 0.0;  // m/s
  double drift_rate = 0.0;   // m/s^2
};

// Circular orbit about the Earth's centre through the point seen at azimuth
// and elevation from the frame's origin at t = 0, moving along heading (rad
// from the local north of the orbit, towards east).
struct Orbit {
  double azimuth = 0.0;   // rad from north towards east
  double elevation = 0.0; // rad
  double heading = 0.0;
  double radius = kOrbitRadius;
  std::vector<std::pair<double, double>> blocked; // [from, to) in seconds, no signal
};

// Pseudorange of one satellite, light speed times the clock bias included
struct Range {
  double range = 0.0; // m
  double rate = 0.0;  // m/s
  double accel = 0.0; // m/s^2
  Vec3 los;           // unit vector from the receiver to the satellite
};

// One receiver state drives the pseudoranges of every satellite. Positions
// are taken at the receive time on both sides, without light time.
class Sky {
 public:
  Sky(const Receiver& rx, const std::vector<Orbit>& orbits);

  size_t size() const { return orbits_.size(); }
  const Orbit& orbit(size_t sat) const { return orbits_.at(sat); }
  void block(size_t sat, double from, double to) { orbits_.at(sat).blocked.push_back({from, to}); }

  Kinematics receiver(double t) const;
  Kinematics satellite(size_t sat, double t) const;
  double clock_bias(double t) const;  // m
  double clock_drift(double t) const; // m/s
  Range range(size_t sat, double t) const;
  // Share of [from, to) in seconds in which the satellite is not blocked
  double visible(size_t sat, double from, double to) const;
  bool blocked(size_t sat, double t) const;

  // Satellites spread in azimuth at elevations of 15 to 75 degrees
  static std::vector<Orbit> spread(int count, uint64_t seed);

 private:
  Vec3 receiver_accel(double t) const;

  Receiver rx_;
  std::vector<Orbit> orbits_;
  struct Plane {
    Vec3 e1, e2; // unit radius at t = 0 and direction of motion
    double rate = 0.0; // rad/s
  };
  std::vector<Plane> planes_;
};

}  // namespace gen
}  // namespace chb
