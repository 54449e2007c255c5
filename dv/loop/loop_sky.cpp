#include "loop_sky.h"

#include <cmath>

namespace loopsky {

namespace {
const int kCos[8] = {2, 1, -1, -2, -2, -1, 1, 2};
const int kSin[8] = {1, 2, 2, 1, -1, -2, -2, -1};
}  // namespace

double dll_jitter_coherent(double bl_hz, double d, double cn0_dbhz)
{
  double cn0 = std::pow(10.0, cn0_dbhz / 10.0);
  return std::sqrt(bl_hz * d / (2.0 * cn0));
}

double chip_corr(double offset)
{
  double a = std::fabs(offset);
  return a < 1.0 ? 1.0 - a : 0.0;
}

double wipeoff_gain()
{
  // Replica cos - j sin over bin f against exp(j 2 pi theta), theta uniform
  double re = 0.0, im = 0.0;
  const int steps = 4096;
  for (int k = 0; k < steps; k++) {
    double theta = (k + 0.5) / steps;
    int f = int(theta * 8.0);
    double c = std::cos(2.0 * M_PI * theta), s = std::sin(2.0 * M_PI * theta);
    re += kCos[f] * c + kSin[f] * s;
    im += kCos[f] * s - kSin[f] * c;
  }
  return std::hypot(re, im) / steps;
}

Correlators::Correlators(const Statistics& stats, uint64_t seed) : stats_(stats), rng_(seed)
{
  // Cholesky factor of the tap noise correlation
  double r[5][5];
  for (int a = 0; a < 5; a++)
    for (int b = 0; b < 5; b++) r[a][b] = chip_corr((a - b) * stats_.spacing);
  for (int a = 0; a < 5; a++)
    for (int b = 0; b <= a; b++) {
      double sum = r[a][b];
      for (int k = 0; k < b; k++) sum -= chol_[a][k] * chol_[b][k];
      chol_[a][b] = a == b ? std::sqrt(std::max(sum, 1e-12)) : sum / chol_[b][b];
    }
}

double Correlators::sigma(uint64_t samples) const
{
  return stats_.sigma_q * std::sqrt(5.0 * double(samples));
}

double Correlators::amplitude(uint64_t samples) const
{
  double cn0 = std::pow(10.0, stats_.cn0_dbhz / 10.0);
  // A / sigma = sqrt(2 C/N0 T) at 65.4704 Msps, so that C/N0 is the ratio
  // after the wipe-off loss
  double t = double(samples) / 65.4704e6;
  return sigma(samples) * std::sqrt(2.0 * cn0 * t);
}

std::array<int32_t, 12> Correlators::draw(const Errors& err, uint64_t samples)
{
  double amp = amplitude(samples) * err.freq_loss * err.data;
  double sig = sigma(samples);
  double c = std::cos(2.0 * M_PI * err.phase), s = std::sin(2.0 * M_PI * err.phase);
  std::array<double, 5> wi{}, wq{};
  for (int k = 0; k < 5; k++) {
    wi[k] = normal_(rng_);
    wq[k] = normal_(rng_);
  }
  std::array<int32_t, 12> acc{};
  for (int k = 0; k < 5; k++) {
    double ni = 0.0, nq = 0.0;
    for (int m = 0; m <= k; m++) {
      ni += chol_[k][m] * wi[m];
      nq += chol_[k][m] * wq[m];
    }
    // Tap k sits at (k - 2) * spacing after the prompt
    double r = chip_corr(err.code + (k - 2) * stats_.spacing);
    acc[2 * k] = int32_t(std::lround(amp * r * c + sig * ni));
    acc[2 * k + 1] = int32_t(std::lround(amp * r * s + sig * nq));
  }
  acc[10] = int32_t(std::lround(sig * normal_(rng_)));
  acc[11] = int32_t(std::lround(sig * normal_(rng_)));
  return acc;
}

}  // namespace loopsky
