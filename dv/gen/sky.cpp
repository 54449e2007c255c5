#include "sky.h"

#include <algorithm>
#include <cmath>
#include <random>

namespace chb {
namespace gen {

double dot(Vec3 a, Vec3 b) { return a.x * b.x + a.y * b.y + a.z * b.z; }
double norm(Vec3 a) { return std::sqrt(dot(a, a)); }
Vec3 cross(Vec3 a, Vec3 b) { return {a.y * b.z - a.z * b.y, a.z * b.x - a.x * b.z, a.x * b.y - a.y * b.x}; }
Vec3 unit(Vec3 a) { return (1.0 / norm(a)) * a; }

namespace {
const Vec3 kCentre{0.0, 0.0, -kEarthRadius};
}  // namespace

Sky::Sky(const Receiver& rx, const std::vector<Orbit>& orbits) : rx_(rx), orbits_(orbits)
{
  for (const Orbit& o : orbits_) {
    Vec3 u{std::cos(o.elevation) * std::sin(o.azimuth), std::cos(o.elevation) * std::cos(o.azimuth),
           std::sin(o.elevation)};
    // Distance along u to the orbit's sphere
    double uc = dot(u, kCentre);
    double along = uc + std::sqrt(uc * uc - dot(kCentre, kCentre) + o.radius * o.radius);
    Plane p;
    p.e1 = unit(along * u - kCentre);
    Vec3 east = unit(cross(Vec3{0.0, 0.0, 1.0}, p.e1));
    Vec3 north = cross(p.e1, east);
    p.e2 = std::cos(o.heading) * north + std::sin(o.heading) * east;
    p.rate = std::sqrt(kEarthMu / (o.radius * o.radius * o.radius));
    planes_.push_back(p);
  }
}

Vec3 Sky::receiver_accel(double t) const
{
  double ramp = std::max(rx_.ramp, 0.0), since = t - rx_.onset;
  if (since < 0.0) return Vec3{};
  double share = ramp > 0.0 ? std::min(1.0, since / ramp) : 1.0;
  double turned = ramp > 0.0 && since < ramp ? since * since / (2.0 * ramp) : since - ramp / 2.0;
  double heading = rx_.accel_heading + rx_.turn_rate * turned;
  return Vec3{rx_.accel * share * std::cos(heading), rx_.accel * share * std::sin(heading), 0.0};
}

Kinematics Sky::receiver(double t) const
{
  Kinematics k;
  const double a = rx_.accel, w = rx_.turn_rate, h = rx_.accel_heading;
  Vec3 turn_v, turn_p;
  if (rx_.onset > 0.0 || rx_.ramp > 0.0) {
    // Gauss-Legendre over the pieces where the acceleration is smooth, exact to rounding
    static const double node[8] = {0.0950125098376374, 0.2816035507792589, 0.4580167776572274, 0.6178762444026438,
                                   0.7554044083550030, 0.8656312023878318, 0.9445750230732326, 0.9894009349916499};
    static const double weight[8] = {0.1894506104550685, 0.1826034150449236, 0.1691565193950025, 0.1495959888165767,
                                     0.1246289712555339, 0.0951585116824928, 0.0622535239386479, 0.0271524594117541};
    double edges[3] = {std::max(0.0, rx_.onset), std::max(0.0, rx_.onset + rx_.ramp), t};
    for (int piece = 0; piece < 2; piece++) {
      double from = std::min(edges[piece], t), to = std::min(edges[piece + 1], t);
      if (to <= from) continue;
      double mid = 0.5 * (from + to), half = 0.5 * (to - from);
      for (int n = 0; n < 8; n++)
        for (int side = -1; side <= 1; side += 2) {
          double tau = mid + side * half * node[n];
          Vec3 acc = receiver_accel(tau);
          turn_v = turn_v + (half * weight[n]) * acc;
          turn_p = turn_p + (half * weight[n] * (t - tau)) * acc;
        }
    }
    k.acceleration = receiver_accel(t);
  } else if (w == 0.0) {
    Vec3 dir{std::cos(h), std::sin(h), 0.0};
    k.acceleration = a * dir;
    turn_v = (a * t) * dir;
    turn_p = (0.5 * a * t * t) * dir;
  } else {
    double c0 = std::cos(h), s0 = std::sin(h), c = std::cos(h + w * t), s = std::sin(h + w * t);
    k.acceleration = Vec3{a * c, a * s, 0.0};
    turn_v = Vec3{a / w * (s - s0), -a / w * (c - c0), 0.0};
    turn_p = Vec3{a / w * (-(c - c0) / w - t * s0), a / w * (-(s - s0) / w + t * c0), 0.0};
  }
  k.velocity = rx_.velocity + turn_v;
  k.position = rx_.position + t * rx_.velocity + turn_p;
  return k;
}

Kinematics Sky::satellite(size_t sat, double t) const
{
  const Plane& p = planes_.at(sat);
  const double r = orbits_[sat].radius, w = p.rate;
  double c = std::cos(w * t), s = std::sin(w * t);
  Kinematics k;
  Vec3 radial = c * p.e1 + s * p.e2;
  k.position = kCentre + r * radial;
  k.velocity = (r * w) * ((-s) * p.e1 + c * p.e2);
  k.acceleration = (-r * w * w) * radial;
  return k;
}

double Sky::clock_bias(double t) const { return rx_.clock_bias + rx_.clock_drift * t + 0.5 * rx_.drift_rate * t * t; }

double Sky::clock_drift(double t) const { return rx_.clock_drift + rx_.drift_rate * t; }

Range Sky::range(size_t sat, double t) const
{
  Kinematics s = satellite(sat, t), r = receiver(t);
  Vec3 d = s.position - r.position, dv = s.velocity - r.velocity, da = s.acceleration - r.acceleration;
  Range out;
  double len = norm(d);
  out.los = (1.0 / len) * d;
  double along = dot(out.los, dv);
  out.range = len + clock_bias(t);
  out.rate = along + clock_drift(t);
  out.accel = (dot(dv, dv) - along * along) / len + dot(out.los, da) + rx_.drift_rate;
  return out;
}

double Sky::visible(size_t sat, double from, double to) const
{
  if (to <= from) return blocked(sat, from) ? 0.0 : 1.0;
  double hidden = 0.0;
  for (const auto& b : orbits_.at(sat).blocked) hidden += std::max(0.0, std::min(to, b.second) - std::max(from, b.first));
  return std::max(0.0, 1.0 - hidden / (to - from));
}

bool Sky::blocked(size_t sat, double t) const
{
  for (const auto& b : orbits_.at(sat).blocked)
    if (t >= b.first && t < b.second) return true;
  return false;
}

std::vector<Orbit> Sky::spread(int count, uint64_t seed)
{
  std::mt19937_64 rng(seed);
  std::uniform_real_distribution<double> uni(0.0, 1.0);
  std::vector<Orbit> out;
  for (int k = 0; k < count; k++) {
    Orbit o;
    o.azimuth = 2.0 * M_PI * (k + 0.6 * uni(rng)) / count;
    o.elevation = (15.0 + 60.0 * uni(rng)) * M_PI / 180.0;
    o.heading = 2.0 * M_PI * uni(rng);
    out.push_back(o);
  }
  return out;
}

}  // namespace gen
}  // namespace chb
