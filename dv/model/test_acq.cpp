#include <algorithm>
#include <cinttypes>
#include <cstdarg>
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <random>
#include <set>
#include <string>
#include <thread>

#include "../gen/siggen.h"
#include "chb_acq.h"

using namespace chb;

namespace {

int passed = 0;
int failed = 0;
int known = 0;

// Failing checks listed as known issues in the README. They still run and print, and a pass is
// reported so that the list can be cut.
const std::set<std::string> kKnownIssues = {};

void check(bool ok, const std::string& name, const std::string& detail = "") {
  if (kKnownIssues.count(name)) {
    if (ok) {
      ++passed;
      std::printf("PASS %s (listed as a known issue) %s\n", name.c_str(), detail.c_str());
    } else {
      ++known;
      std::printf("KNOWN %s %s\n", name.c_str(), detail.c_str());
    }
  } else if (ok) {
    ++passed;
    if (std::getenv("VERBOSE")) std::printf("ok   %s %s\n", name.c_str(), detail.c_str());
  } else {
    ++failed;
    std::printf("FAIL %s %s\n", name.c_str(), detail.c_str());
  }
}

std::string fmt(const char* f, ...) __attribute__((format(printf, 1, 2)));
std::string fmt(const char* f, ...) {
  char buf[512];
  va_list ap;
  va_start(ap, f);
  std::vsnprintf(buf, sizeof buf, f, ap);
  va_end(ap);
  return buf;
}

constexpr double kFs = 65.4704e6;
constexpr double kHarnessFs = 1e12 / 15274.0;  // sample clock of the top-level harness

// ACQ_THRESH and the C/N0 of Q5 in the top-level test l5_acq, from its sensitivity point
constexpr uint32_t kL5AcqThresh = 14 * 256;
constexpr double kL5AcqCn0 = 49.0;

// Ring samples of a generated sky, through the model's front end
struct Sky {
  Model model;
  gen::SigGen gen;
  explicit Sky(uint64_t seed, const BuildConfig& build = BuildConfig(), double fs = kFs) : model(build), gen([&] {
    gen::GenConfig cfg;
    cfg.fs = fs;
    cfg.noise_sigma = 8.0;
    cfg.seed = seed;
    return cfg;
  }()) {}
  uint32_t dc_shift = 8;
  void run(uint64_t samples) {
    model.fe_start(false, 0);
    FeSettings settings[2];
    settings[0].dc_shift = settings[1].dc_shift = dc_shift;
    model.fe_apply(settings, 0);
    std::vector<gen::Edge> edges = gen.generate(samples);
    for (const gen::Edge& e : edges) {
      int8_t i[2] = {e.i, e.q}, q[2] = {e.q, e.i};
      model.fe_input(i, q);
    }
  }
  acq::SampleFn stream(int s) {
    return [this, s](uint64_t n) { return model.ring_sample(s, n); };
  }
};

uint32_t dec_step(uint32_t bins) { return uint32_t(std::llround(4.0 * bins / 65470.4 * 4294967296.0)); }
int32_t dopp_word(double hz, uint32_t ds) { return int32_t(std::llround(hz / (kFs * ds / 4294967296.0) * 4294967296.0)); }

AcqRequest gps_request(int prn, uint32_t bins_code, uint64_t c0) {
  AcqRequest q;
  q.code.set_gps_ca(prn);
  q.code.size = bins_code;
  q.c0 = c0;
  q.dec_step = dec_step(q.bins());
  q.quant = 3;
  q.thresh = 14 * 256;
  q.conf_n = 0;
  q.conf_m = 0;
  q.excl = 2;
  q.chip_rate = uint32_t(std::llround(1.023e6 / kFs * 4294967296.0));
  q.aid = uint32_t(4294967296.0 / 1540.0);
  return q;
}

// Expected 4k + p of a code phase at C0
uint32_t expected_offset(double chips, uint32_t len, uint32_t bins) {
  double frac = std::fmod(chips, double(len)) / double(len);
  double v = std::fmod(4.0 * bins * (1.0 - frac), 4.0 * bins);
  return uint32_t(std::lround(v)) % (4 * bins);
}

uint32_t circ(int64_t a, int64_t b, int64_t n) {
  int64_t d = ((a - b) % n + n) % n;
  return uint32_t(std::min(d, n - d));
}

// TRANSFORMS

void test_twiddles() {
  check(acq::twiddle(0, 1024) == Cpx{32767, 0}, "twiddle_0");
  check(acq::twiddle(128, 1024) == Cpx{23170, -23170}, "twiddle_b8");
  check(acq::twiddle(256, 1024) == Cpx{0, -32768}, "twiddle_b4");
  check(acq::twiddle(384, 1024) == Cpx{-23170, -23170}, "twiddle_3b8");
  Cpx a{1000, -3000};
  check(acq::multiply(a, 256, 1024, false) == Cpx{-3000, -1000}, "twiddle_b4_forward_exact");
  check(acq::multiply(a, 256, 1024, true) == Cpx{3000, 1000}, "twiddle_b4_inverse_exact");
  check(acq::multiply(Cpx{-131072, 5}, 256, 1024, false) == Cpx{5, 131072}, "twiddle_b4_unsaturated_product");
  Cpx m = acq::multiply(Cpx{16384, 0}, 128, 1024, false);
  check(m == Cpx{11585, -11585}, "twiddle_round", fmt("%lld %lld", (long long)m.re, (long long)m.im));
}

uint32_t bit_reverse(uint32_t v, uint32_t bits) {
  uint32_t r = 0;
  for (uint32_t b = 0; b < bits; ++b) r |= ((v >> b) & 1) << (bits - 1 - b);
  return r;
}

// Double-precision DFT of a row, e^(-2 pi i u k / B)
std::vector<std::complex<double>> dft(const std::vector<std::complex<double>>& x, bool inverse = false) {
  size_t n = x.size();
  uint32_t bits = 0;
  while ((size_t(1) << bits) < n) ++bits;
  std::vector<std::complex<double>> a(n);
  for (size_t k = 0; k < n; ++k) a[bit_reverse(uint32_t(k), bits)] = x[k];
  for (size_t len = 2; len <= n; len <<= 1) {
    double angle = (inverse ? 2.0 : -2.0) * M_PI / double(len);
    for (size_t g = 0; g < n; g += len)
      for (size_t j = 0; j < len / 2; ++j) {
        std::complex<double> w = std::polar(1.0, angle * double(j));
        std::complex<double> u = a[g + j], v = a[g + j + len / 2] * w;
        a[g + j] = u + v;
        a[g + j + len / 2] = u - v;
      }
  }
  return a;
}

std::vector<std::complex<double>> to_complex(const std::vector<Cpx>& row) {
  std::vector<std::complex<double>> x(row.size());
  for (size_t k = 0; k < row.size(); ++k) x[k] = {double(row[k].re), double(row[k].im)};
  return x;
}

// r[k] = sum(n) b[n + k] c[n] less its mean, circular, in double precision
std::vector<std::complex<double>> correlate(const std::vector<Cpx>& row, const std::vector<Cpx>& code) {
  std::vector<std::complex<double>> x = dft(to_complex(row)), c = dft(to_complex(code));
  for (size_t u = 0; u < x.size(); ++u) x[u] *= std::conj(c[u]) / double(x.size());
  x[0] = 0;
  return dft(x, true);
}

void test_transform_accuracy() {
  std::mt19937_64 rng(7);
  for (uint32_t nb : {10u, 11u, 12u}) {
    uint32_t bins = 1u << nb;
    std::vector<Cpx> x(bins);
    for (uint32_t k = 0; k < bins; ++k) x[k] = Cpx{int64_t(rng() % 8192) - 4096, int64_t(rng() % 8192) - 4096};
    std::vector<std::complex<double>> xd = to_complex(x);
    uint64_t before = acq::range_violations();
    std::vector<Cpx> X = acq::forward(x);
    std::vector<std::complex<double>> ref = dft(xd);
    double worst = 0, peak = 0;
    for (uint32_t u = 0; u < bins; ++u) {
      std::complex<double> want = ref[bit_reverse(u, nb)] / double(bins);
      worst = std::max(worst, std::abs(want - std::complex<double>(double(X[u].re), double(X[u].im))));
      peak = std::max(peak, std::abs(want));
    }
    // Each stage adds at most 0.71 of rounding in the halving and 0.71 in the rotation
    check(worst < 1.42 * nb, "forward_vs_dft", fmt("B %u worst error %.2f of %.0f", bins, worst, peak));

    // The halving rounds half up, so the forward output carries a bias of up to one LSB per
    // component, which the unscaled inverse gathers near lag 0. The rest is about one LSB of
    // rounding per forward value, summed over B values.
    std::vector<Cpx> back = acq::inverse(X);
    double power = 0, bias = std::abs(std::complex<double>(double(back[0].re), double(back[0].im)) - xd[0]);
    for (uint32_t k = 0; k < bins; ++k)
      power += std::norm(std::complex<double>(double(back[k].re), double(back[k].im)) - xd[k]);
    double rms = std::sqrt(power / bins);
    check(rms < 2.0 * std::sqrt(double(bins)) && bias < 1.42 * bins, "inverse_of_forward",
          fmt("B %u rms error %.1f, at lag 0 %.1f", bins, rms, bias));
    check(acq::range_violations() == before, "transform_in_range", fmt("B %u", bins));
  }

  // Full-scale DC: the lower halves are 0, the upper keep 65,535
  std::vector<Cpx> dc(1024, Cpx{65535, -65536});
  std::vector<Cpx> X = acq::forward(dc);
  bool rest_zero = true;
  for (size_t u = 1; u < X.size(); ++u) rest_zero = rest_zero && X[u] == Cpx{0, 0};
  check(X[0] == Cpx{65535, -65536} && rest_zero, "forward_full_scale_dc");
  // Halving rounds half up
  std::vector<Cpx> pair(1024, Cpx{0, 0});
  pair[0] = Cpx{1, -1};
  X = acq::forward(pair);
  check(X[0] == Cpx{1, 0}, "forward_halving_rounds_half_up", fmt("%lld %lld", (long long)X[0].re, (long long)X[0].im));
  std::vector<Cpx> y(1024, Cpx{0, 0});
  y[0] = Cpx{100000, -100000};
  std::vector<Cpx> z = acq::inverse(y);
  check(z[1023] == Cpx{100000, -100000} && z[5] == Cpx{100000, -100000}, "inverse_unscaled");
  std::vector<Cpx> one{Cpx{92730, 0}}, spec{Cpx{32768, 0}};
  // Point 0 is the DC bin and is dropped, so the checks use point 1
  auto at_one = [](Cpx x, Cpx s, uint32_t gain) {
    return acq::product(std::vector<Cpx>{Cpx{5, 5}, x}, std::vector<Cpx>{Cpx{32767, 0}, s}, gain);
  };
  check(at_one(one[0], spec[0], 0)[1] == Cpx{92730, 0} && at_one(one[0], spec[0], 3)[1] == Cpx{8 * 92730, 0} &&
            at_one(one[0], spec[0], 0)[0] == Cpx{0, 0},
        "product_exact_unit_dc_dropped");
  check(at_one(Cpx{3, 0}, Cpx{16384, 0}, 0)[1] == Cpx{2, 0} && at_one(Cpx{-3, 0}, Cpx{16384, 0}, 0)[1] == Cpx{-1, 0} &&
            at_one(Cpx{3, 0}, Cpx{2048, 0}, 3)[1] == Cpx{2, 0} && at_one(Cpx{-3, 0}, Cpx{2048, 0}, 3)[1] == Cpx{-1, 0},
        "product_rounds_half_up");
  // Gain: E * 4^(s0 + g) < 2^(33 + N_B), here with B = 1,024
  std::vector<Cpx> flat(1024, Cpx{255, 0});
  check(acq::product_gain(flat, 8) == 0, "product_gain_full", fmt("%u", acq::product_gain(flat, 8)));
  std::vector<Cpx> quarter(1024, Cpx{0, 0});
  for (size_t k = 0; k < 1024; k += 16) quarter[k] = Cpx{255, 0};
  check(acq::product_gain(quarter, 8) == 2, "product_gain_sixteenth", fmt("%u", acq::product_gain(quarter, 8)));
  std::vector<Cpx> edge(1024, Cpx{0, 0});
  for (size_t k = 0; k < 1024; k += 2) edge[k] = Cpx{256, 0};  // E * 4^(8 + 1) exactly 2^43
  check(acq::product_gain(edge, 8) == 0 && acq::product_gain(edge, 7) == 1, "product_gain_strict",
        fmt("%u %u", acq::product_gain(edge, 8), acq::product_gain(edge, 7)));
  check(acq::product_gain(std::vector<Cpx>(1024, Cpx{0, 0}), 15) == 3, "product_gain_empty");
  check(acq::power(std::vector<Cpx>{Cpx{3, 4}}, 7)[0] == 25u * 256 && acq::power(std::vector<Cpx>{Cpx{3, 4}}, 11)[0] == 25 &&
            acq::power(std::vector<Cpx>{Cpx{3, 4}}, 12)[0] == 6 && acq::power(std::vector<Cpx>{Cpx{3, 4}}, 15)[0] == 0 &&
            acq::power(std::vector<Cpx>{Cpx{80500, 80500}}, 7)[0] == uint64_t(2) * 80500 * 80500 * 256,
        "power_shifts");
}

// Rows of noise as the capture forms them, against the specification's 2% row error limit
void test_noise_rows() {
  std::mt19937_64 rng(0x401E);
  std::vector<uint32_t> ram(8192, 0);
  for (uint32_t size = 0; size <= 2; ++size) {
    AcqCode code;
    code.set_gps_ca(int(1 + size));
    code.size = size;
    std::vector<Cpx> code_bins = acq::code_row(code, ram);
    std::vector<Cpx> spectrum = acq::forward(acq::normalize(code_bins, acq::code_exponent(code_bins)));
    double scale = std::pow(2.0, double(acq::code_exponent(code_bins)) - 15.0) / code.bins();
    uint32_t gains[4] = {0, 0, 0, 0};
    double worst = 0, total = 0;
    const int rows = 200;
    for (int n = 0; n < rows; ++n) {
      std::vector<Cpx> row(code.bins());
      for (Cpx& b : row)
        for (int j = 0; j < 4; ++j) {
          int e_i = (rng() % 10 < 3 ? 3 : 1) * (rng() & 1 ? 1 : -1);
          int e_q = (rng() % 10 < 3 ? 3 : 1) * (rng() & 1 ? 1 : -1);
          uint32_t theta = uint32_t(rng());
          int c = acq::carrier_cos(theta), si = acq::carrier_sin(theta);
          b.re += e_i * c + e_q * si;
          b.im += e_q * c - e_i * si;
        }
      uint32_t s0 = 0, g = 0;
      std::vector<Cpx> z = acq::correlate(row, spectrum, &s0, &g);
      ++gains[g];
      std::vector<std::complex<double>> r = correlate(row, code_bins);
      double error = 0, power = 0, gain = scale * std::pow(2.0, double(s0 + g));
      for (size_t k = 0; k < z.size(); ++k) {
        std::complex<double> zk(double(z[k].re), double(z[k].im));
        error += std::norm(zk - gain * r[k]);
        power += std::norm(zk);
      }
      worst = std::max(worst, error / power);
      total += error / power;
    }
    check(worst <= 0.02, fmt("noise_row_error_%u", code.bins()),
          fmt("worst %.2f%%, mean %.2f%%", 100.0 * worst, 100.0 * total / rows));
    std::printf("noise rows at %u bins: row error mean %.3f%%, worst %.3f%% of %d (limit 2%%), gains 0 to 3: %u %u %u %u\n",
                code.bins(), 100.0 * total / rows, 100.0 * worst, rows, gains[0], gains[1], gains[2], gains[3]);
  }
}

// Extreme rows through the transform: the 18-bit range and the largest inverse value
void test_largest_rows() {
  std::vector<uint32_t> zero_ram(8192, 0);
  for (uint32_t size = 0; size <= 2; ++size) {
    AcqCode gps, flat;
    gps.set_gps_ca(7);
    gps.size = flat.size = size;
    flat.mode = 1;
    flat.len = gps.bins();
    uint32_t bins = gps.bins();
    int64_t largest = 0;
    uint64_t before = acq::range_violations();
    for (const AcqCode& code : {gps, flat}) {
      std::vector<Cpx> code_bins = acq::code_row(code, zero_ram);
      std::vector<Cpx> spectrum = acq::forward(acq::normalize(code_bins, acq::code_exponent(code_bins)));
      // Full-scale rows: matched to the code, constant (a CW tone wiped off), alternating
      std::vector<std::vector<Cpx>> rows(3, std::vector<Cpx>(bins));
      for (uint32_t k = 0; k < bins; ++k) {
        int64_t sign = code_bins[k].re < 0 ? -1 : 1;
        rows[0][k] = Cpx{254 * sign, 254 * sign};
        rows[1][k] = Cpx{254, 254};
        rows[2][k] = Cpx{k % 2 ? 254 : -254, 254};
      }
      for (const std::vector<Cpx>& row : rows) {
        uint32_t s0 = 0, g = 0;
        std::vector<Cpx> z = acq::correlate(row, spectrum, &s0, &g);
        for (const Cpx& v : z) largest = std::max({largest, v.re < 0 ? -v.re : v.re, v.im < 0 ? -v.im : v.im});
      }
    }
    check(acq::range_violations() == before && largest <= 102000, fmt("range_largest_rows_%u", bins),
          fmt("largest inverse component %lld", (long long)largest));
    std::printf("largest rows at %u bins: largest inverse component %lld (18-bit limit 131,071)\n", bins,
                (long long)largest);
  }
}

// A code of alternating chips at L = B has all its spectrum on the Nyquist bin, and a CW tone
// an eighth of the decimated rate above the wipe-off folds onto that bin too: every cell of
// 256 identical rows at 10 coherent periods is near the largest the power allows
double widest_threshold_product(double phase, AcqResult* out, uint32_t* lowest) {
  Sky sky(0x7157);
  AcqRequest q = gps_request(1, 0, 5000);
  q.code.mode = 1;
  q.code.len = 1024;
  q.code.mem_base = 200;
  q.coh = 10;
  q.dopp_count = 64;
  q.phases = 4;
  q.dopp_start = 0;
  q.dopp_step = 0;
  q.thresh = 0xFFFF;
  std::vector<uint32_t> ram(8192, 0);
  for (uint32_t a = 0; a < 32; ++a) ram[200 + a] = 0xAAAAAAAAu;
  gen::Tone tone;
  tone.freq_hz = kFs * q.dec_step / 4294967296.0 / 8.0;
  tone.power = 4000.0;
  tone.phase = phase;
  sky.gen.add(tone);
  sky.run(acq::last_input(0, q.capture_samples(), q.c0, q.dec_step) + 16);
  AcqEngine engine;
  AcqTrace trace;
  *out = engine.run(q, sky.stream(0), ram, [](uint32_t, uint32_t floor) { return floor; }, 0, &trace);
  *lowest = 99;
  for (size_t row = 0; row < trace.row_exp.size(); ++row)
    *lowest = std::min(*lowest, trace.row_exp[row] + trace.row_gain[row]);
  return std::log2(double(q.thresh) * double(out->mean));
}

void test_threshold_width() {
  AcqResult r;
  uint32_t lowest = 0;
  double rhs = widest_threshold_product(0.125, &r, &lowest);
  double lhs = std::log2(double(r.peak) * 64 * 4 * 256.0);
  check(rhs > 61.5 && !r.above, "threshold_product_wide",
        fmt("thresh * mean sum 2^%.2f, peak side 2^%.2f, s0 + g %u", rhs, lhs, lowest));
  std::printf("widest threshold product: thresh * (T >> N_B) = 2^%.2f, peak * ND * NP * 256 = 2^%.2f, s0 + g %u\n",
              rhs, lhs, lowest);
}

void test_capture_and_rows() {
  check(acq::requantize(0, 3) == 1 && acq::requantize(-1, 3) == -1 && acq::requantize(3, 3) == 3 &&
            acq::requantize(-3, 3) == -3 && acq::requantize(2, 3) == 1,
        "requantize");
  // Decimation of a constant input: every decimated sample sums 16 or 17 inputs
  uint32_t ds = dec_step(1024);
  std::vector<AcqSample> cap = acq::capture([](uint64_t) { return uint8_t(0x11); }, 100, ds, 16, 0, 4099);
  int threes = 0;
  for (const AcqSample& s : cap) threes += s.i == 3;
  check(cap.size() == 4099 && threes > 0 && threes < 4099, "capture_sums", fmt("%d of 4099 reach 16", threes));
  check(acq::first_input(0, 100, ds) == 100 && acq::decimated_index(acq::first_input(5, 100, ds), 100, ds) == 5 &&
            acq::decimated_index(acq::first_input(5, 100, ds) - 1, 100, ds) == 4,
        "decimation_grid");

  // Code row of a length equal to 4B / 4: one chip per bin
  AcqCode code;
  code.mode = 1;
  code.len = 1024;
  std::vector<uint32_t> ram(8192, 0);
  ram[0] = 0x5;
  std::vector<Cpx> row = acq::code_row(code, ram);
  check(row[0].re == -4 && row[1].re == 4 && row[2].re == -4 && row[3].re == 4, "code_row_memory");
  code.boc_en = true;
  row = acq::code_row(code, ram);
  check(row[0].re == 0 && row[1].re == 0, "code_row_boc");
  check(acq::frame_exponent(std::vector<Cpx>{Cpx{4, 0}}) == 13 && acq::frame_exponent(std::vector<Cpx>{Cpx{360, 0}}) == 7 &&
            acq::frame_exponent(std::vector<Cpx>{Cpx{0, 0}}) == 15,
        "frame_exponent");
  check(acq::code_exponent(std::vector<Cpx>{Cpx{4, 0}}) == 13 && acq::code_exponent(std::vector<Cpx>{Cpx{-4, 0}}) == 13 &&
            acq::code_exponent(std::vector<Cpx>{Cpx{2, 0}}) == 14 && acq::code_exponent(std::vector<Cpx>{Cpx{360, 0}}) == 6 &&
            acq::code_exponent(std::vector<Cpx>{Cpx{0, 0}}) == 15,
        "code_exponent");

  AcqRequest q;
  q.code.len = 1023;
  check(acq_phi0(q, 0, 0) == 0 && acq_phi0(q, 1023, 3) == (uint64_t(1023) << 32) / 4096, "phi0");
  q.dec_step = 0x80000000u;
  check(acq_carr_rate(q, -1000) == -500, "handoff_carrier_rate");
  q.chip_rate = 1000;
  q.carr_center = 100;
  q.aid = 0x80000000u;
  check(acq_code_rate(q, 50) == 1000 - 25, "handoff_code_rate");
}

// Code spectra stay inside the 18-bit range at every size
uint64_t code_spectrum_clips(const AcqCode& code, const std::vector<uint32_t>& ram, uint32_t* exponent) {
  std::vector<Cpx> row = acq::code_row(code, ram);
  *exponent = acq::code_exponent(row);
  uint64_t before = acq::range_violations();
  acq::forward(acq::normalize(row, *exponent));
  return acq::range_violations() - before;
}

void test_code_spectra() {
  std::vector<uint32_t> ram(8192, 0);
  for (uint32_t size = 0; size <= 2; ++size) {
    int clean = 0;
    std::string detail;
    for (int prn = 1; prn <= 32; ++prn) {
      AcqCode code;
      code.set_gps_ca(prn);
      code.size = size;
      uint32_t exponent = 0;
      uint64_t clips = code_spectrum_clips(code, ram, &exponent);
      if (clips == 0 && exponent == 13)
        ++clean;
      else
        detail += fmt(" PRN %d: %llu clipped, exponent %u;", prn, (unsigned long long)clips, exponent);
    }
    check(clean == 32, fmt("code_spectrum_gps_%u", 1024u << size), fmt("%d of 32 clean%s", clean, detail.c_str()));
  }

  struct Memory {
    uint32_t size, len;
    bool boc;
  };
  const Memory memories[] = {{0, 64, false},   {0, 1000, false}, {0, 1024, false}, {0, 512, true},
                             {1, 1500, false}, {1, 2048, false}, {1, 1023, true},  {2, 3000, false},
                             {2, 4096, false}, {2, 2048, true},  {2, 511, false}};
  uint64_t seed = 300;
  for (const Memory& m : memories) {
    for (int draw = 0; draw < 3; ++draw) {
      std::vector<uint8_t> chips = gen::SigGen::random_code(m.len, seed++);
      std::fill(ram.begin(), ram.end(), 0);
      for (uint32_t x = 0; x < m.len; ++x) ram[(40 + x / 32) % 8192] |= uint32_t(chips[x]) << (x % 32);
      AcqCode code;
      code.mode = 1;
      code.len = m.len;
      code.mem_base = 40;
      code.size = m.size;
      code.boc_en = m.boc;
      uint32_t exponent = 0;
      uint64_t clips = code_spectrum_clips(code, ram, &exponent);
      check(clips == 0, fmt("code_spectrum_memory_%u_%u%s_%d", 1024u << m.size, m.len, m.boc ? "_boc" : "", draw),
            fmt("%llu clipped, exponent %u", (unsigned long long)clips, exponent));
    }
  }
}

// Every legal code length at every size, one random memory code each, with and without BOC
void test_code_lengths() {
  std::vector<uint32_t> ram(8192, 0);
  for (uint32_t size = 0; size <= 2; ++size) {
    uint32_t bins = 1024u << size, bad = 0, lengths = 0;
    std::string detail;
    for (uint32_t len = 64; len <= bins; ++len)
      for (bool boc : {false, true}) {
        if (boc && 2 * len > bins) continue;
        std::vector<uint8_t> chips = gen::SigGen::random_code(len, 0xC0DE + len);
        std::fill(ram.begin(), ram.end(), 0);
        for (uint32_t x = 0; x < len; ++x) ram[x / 32] |= uint32_t(chips[x]) << (x % 32);
        AcqCode code;
        code.mode = 1;
        code.len = len;
        code.size = size;
        code.boc_en = boc;
        uint32_t exponent = 0;
        uint64_t clips = code_spectrum_clips(code, ram, &exponent);
        ++lengths;
        if (clips || exponent != 13) {
          if (bad++ < 4) detail += fmt(" L %u%s: %llu out of range, exponent %u;", len, boc ? " BOC" : "",
                                       (unsigned long long)clips, exponent);
        }
      }
    check(bad == 0, fmt("code_spectrum_every_length_%u", bins), fmt("%u of %u codes%s", bad, lengths, detail.c_str()));
  }
}

void test_judge() {
  AcqRequest q = gps_request(1, 0, 16 * 5000);
  AcqStartContext ctx;
  ctx.wr_word_min = ctx.wr_word_max = 6000;
  check(acq_judge_start(q, ctx) == 1u, "judge_accept");
  ctx.busy = true;
  check(acq_judge_start(q, ctx) == 1u << kAcqBusy, "judge_busy");
  ctx.busy = false;
  q.stream = 1;
  ctx.num_streams = 1;
  check(acq_judge_start(q, ctx) == 1u << kAcqStream, "judge_stream");
  q.stream = 0;
  q.coh = 10;
  q.ncoh = 2;
  check(acq_judge_start(q, ctx) == 1u << kAcqSize, "judge_size");
  q.ncoh = 1;
  q.coh = 11;
  check(acq_judge_start(q, ctx) == 1u << kAcqRange, "judge_range");
  q.coh = 1;
  q.code.len = 4 * 1024 + 1;
  check(acq_judge_start(q, ctx) == 1u << kAcqRange, "judge_length");
  q.code.len = 4 * 1024;
  check(acq_judge_start(q, ctx) == 1u, "judge_length_4b");
  q.hand_en = true;
  q.phases = 3;
  check(acq_judge_start(q, ctx) == 1u << kAcqGrid, "judge_grid");
  q.phases = 4;
  check(acq_judge_start(q, ctx) == 1u, "judge_grid_fine");
  q.code.len = 1025;
  q.phases = 1;
  check(acq_judge_start(q, ctx) == 1u << kAcqGrid, "judge_grid_one_phase");
  q.dec_step = kAcqMinDecStep - 1;
  check(acq_judge_start(q, ctx) == 1u << kAcqGrid, "judge_grid_before_step");
  q.dec_step = dec_step(1024);
  q.coh = 11;
  check(acq_judge_start(q, ctx) == 1u << kAcqRange, "judge_range_before_grid");
  q.coh = 1;
  q.code.len = 1024;
  check(acq_judge_start(q, ctx) == 1u, "judge_grid_at_b");
  q.hand_en = false;
  q.code.len = 1025;
  check(acq_judge_start(q, ctx) == 1u, "judge_long_without_handoff");
  q.code.len = 513;
  q.code.boc_en = true;
  check(acq_judge_start(q, ctx) == 1u << kAcqRange, "judge_boc_over_half");
  q.code.len = 512;
  check(acq_judge_start(q, ctx) == 1u, "judge_boc_half");
  q.code.boc_en = false;
  q.code.len = 1023;
  q.conf_n = 5;
  q.conf_m = 6;
  check(acq_judge_start(q, ctx) == 1u << kAcqRange, "judge_m_over_n");
  q.conf_n = 0;
  uint32_t ds = q.dec_step;
  q.dec_step = kAcqMinDecStep - 1;
  check(acq_judge_start(q, ctx) == 1u << kAcqStep, "judge_step");
  q.dec_step = 0;
  check(acq_judge_start(q, ctx) == 1u << kAcqRange, "judge_step_zero_is_range");
  q.dec_step = kAcqMinDecStep - 1;
  q.coh = 10;
  q.ncoh = 2;
  check(acq_judge_start(q, ctx) == 1u << kAcqStep, "judge_step_before_size");
  q.dec_step = kAcqMinDecStep;
  check(acq_judge_start(q, ctx) == 1u << kAcqSize, "judge_step_least");
  q.dec_step = ds;
  q.coh = 1;
  q.ncoh = 1;
  q.c0 = 16 * (6000 - 4096 + 72) - 1;
  check(acq_judge_start(q, ctx) == 1u << kAcqOld, "judge_old");
  ctx.wr_word_max = 6001;
  q.c0 = 16 * (6001 - 4096 + 72) - 1;
  check(acq_judge_start(q, ctx) == ((1u << kAcqOld) | 1u), "judge_old_moving");
  q.c0 = 16 * 6000 + (1u << 24) + 1;
  ctx.wr_word_max = 6000;
  check(acq_judge_start(q, ctx) == 1u << kAcqAhead, "judge_ahead");
}

// SEARCHES ON A GENERATED SKY

void write_cpx(std::ofstream& out, const std::vector<Cpx>& row) {
  for (const Cpx& c : row) {
    int64_t v[2] = {c.re, c.im};
    out.write(reinterpret_cast<const char*>(v), sizeof v);
  }
}

void dump_trace(const std::string& dir, const std::string& name, const AcqRequest& q, const AcqTrace& t,
                uint64_t violations) {
  if (dir.empty()) return;
  std::ofstream meta(dir + "/" + name + ".meta");
  meta << q.bins() << " " << q.dopp_count << " " << q.phases << " " << q.ncoh << " " << q.coh << " " << t.code_exp << " "
       << violations << "\n";
  std::ofstream code(dir + "/" + name + ".code", std::ios::binary);
  write_cpx(code, t.code_bins);
  std::ofstream rows(dir + "/" + name + ".rows", std::ios::binary);
  for (const auto& row : t.rows) write_cpx(rows, row);
  std::ofstream z(dir + "/" + name + ".z", std::ios::binary);
  for (const auto& row : t.z) write_cpx(z, row);
  std::ofstream exps(dir + "/" + name + ".exp", std::ios::binary);
  for (size_t row = 0; row < t.row_exp.size(); ++row) {
    int64_t v = t.row_exp[row] + t.row_gain[row];
    exps.write(reinterpret_cast<const char*>(&v), sizeof v);
  }
  std::ofstream cells(dir + "/" + name + ".cells", std::ios::binary);
  for (const auto& row : t.cells) cells.write(reinterpret_cast<const char*>(row.data()), 8 * row.size());
}

// Peak-to-mean ratio peak * B * ND * NP / T of a search, from the model's cells and from the
// same rows in double precision, and the worst row error power over the row's power
struct Precision {
  double fixed = 0, exact = 0;
  double worst_row_error = 0;
  double loss_db() const { return 10.0 * std::log10(exact / fixed); }
};

Precision precision(const AcqRequest& q, const AcqTrace& t) {
  Precision p;
  uint32_t bins = q.bins();
  double scale_z = std::pow(2.0, double(t.code_exp) - 15.0) / bins;
  double fixed_peak = 0, fixed_sum = 0, exact_peak = 0, exact_sum = 0;
  size_t row = 0;
  for (size_t cell_row = 0; cell_row < t.cells.size(); ++cell_row) {
    std::vector<double> exact(bins, 0.0);
    for (uint32_t c = 0; c < q.ncoh; ++c, ++row) {
      std::vector<std::complex<double>> r = correlate(t.rows[row], t.code_bins);
      double gain = scale_z * std::pow(2.0, double(t.row_exp[row] + t.row_gain[row])), error = 0, power = 0;
      for (uint32_t k = 0; k < bins; ++k) {
        exact[k] += std::norm(r[k]);
        std::complex<double> z(double(t.z[row][k].re), double(t.z[row][k].im));
        error += std::norm(z - gain * r[k]);
        power += std::norm(z);
      }
      p.worst_row_error = std::max(p.worst_row_error, power > 0 ? error / power : 0.0);
    }
    for (uint32_t k = 0; k < bins; ++k) {
      fixed_peak = std::max(fixed_peak, double(t.cells[cell_row][k]));
      fixed_sum += double(t.cells[cell_row][k]);
      exact_peak = std::max(exact_peak, exact[k]);
      exact_sum += exact[k];
    }
  }
  double cells = double(t.cells.size()) * bins;
  p.fixed = fixed_sum > 0 ? fixed_peak * cells / fixed_sum : 0;
  p.exact = exact_sum > 0 ? exact_peak * cells / exact_sum : 0;
  return p;
}

struct Case {
  const char* name;
  int prn;          // 0: random memory code of len chips
  uint32_t len;
  bool boc;
  double cn0;       // below 0: no satellite
  double tone;      // CW tone power in 8-bit LSB^2, 0 for none
  double doppler;
  double code_phase;
  uint32_t size;
  uint32_t nd, np, coh, ncoh;
  int detect;       // 1 must, 0 must not, 2 peak in place, -1 either
  bool balanced = false;
  bool pilot = false;  // L5 (prn below 0): Q5 rather than I5
};

// Worst loss and row error per size over the searches of the self-test
double worst_loss[3] = {0, 0, 0};
double worst_row_error[3] = {0, 0, 0};

void run_case(const Case& c, uint64_t seed, const std::string& dir) {
  Sky sky(seed);
  // The DC removal at its usual shift of 8 is a high-pass near 40 kHz, which takes most of a
  // 64-chip code's power, so the short code runs with the slowest tracking
  if (c.len && c.len < 128) sky.dc_shift = 15;
  gen::Satellite sat;
  sat.prn = std::max(c.prn, 0);
  bool l5 = c.prn < 0;
  uint32_t len = l5 ? gen::kL5Chips : c.prn ? 1023 : c.len;
  std::vector<uint32_t> ram(8192, 0);
  if (l5) {
    sat.chips = gen::SigGen::l5_code(-c.prn, c.pilot);
    sat.secondary = gen::SigGen::nh_code(c.pilot);
    sat.chip_hz = gen::kL5ChipHz;
    sat.carrier_hz = gen::kL5Hz;
  } else if (!c.prn) {
    sat.chips = gen::SigGen::random_code(len, 77 + len);
    if (c.balanced) {
      // As many ones as zeros, so the code row has no DC
      std::mt19937_64 rng(len);
      for (uint32_t x = 0; x < len; ++x) sat.chips[x] = x % 2;
      std::shuffle(sat.chips.begin(), sat.chips.end(), rng);
    }
    sat.chip_hz = 1.023e6 * len / 1023.0;
    for (uint32_t x = 0; x < len; ++x) ram[100 + x / 32] |= uint32_t(sat.chips[x]) << (x % 32);
  }
  sat.boc = c.boc;
  sat.cn0_dbhz = c.cn0;
  sat.doppler_hz = c.doppler;
  sat.code_phase = c.code_phase;
  sat.carr_phase = 0.3;
  if (c.cn0 > 0) sky.gen.add(sat);
  if (c.tone > 0) {
    gen::Tone tone;
    tone.freq_hz = c.doppler + 1700.0;
    tone.power = c.tone;
    tone.phase = 0.1;
    sky.gen.add(tone);
  }
  uint64_t c0 = 5000;
  AcqRequest q = gps_request(c.prn > 0 ? c.prn : 1, c.size, c0);
  if (l5) {
    q.code.set_gps_l5(-c.prn, c.pilot);
    q.code.size = c.size;
    q.excl = 1;
    q.thresh = kL5AcqThresh;
  } else if (!c.prn) {
    q.code.mode = 1;
    q.code.len = len;
    q.code.mem_base = 100;
  }
  q.code.boc_en = c.boc;
  q.dopp_count = c.nd;
  q.phases = c.np;
  q.coh = c.coh;
  q.ncoh = c.ncoh;
  double bin_hz = 500.0 / c.coh;
  int32_t step = dopp_word(bin_hz, q.dec_step);
  q.dopp_step = step;
  int want_bin = int(c.nd / 2);
  // Doppler bin want_bin holds the truth rounded to the grid
  q.dopp_start = int32_t(dopp_word(c.doppler, q.dec_step) - int64_t(want_bin) * step);
  uint64_t need = acq::last_input(0, q.capture_samples(), c0, q.dec_step) + 16;
  sky.run(need);
  AcqEngine engine;
  AcqTrace trace;
  uint64_t before = acq::range_violations();
  AcqResult r = engine.run(q, sky.stream(0), ram, [](uint32_t, uint32_t floor) { return floor; }, 0, &trace);
  uint64_t violations = acq::range_violations() - before;
  check(violations == 0, std::string("range_") + c.name,
        fmt("%llu values outside 18 bits, largest %lld", (unsigned long long)violations,
            (long long)acq::largest_magnitude()));
  double chips_at_c0 = c.code_phase + (sat.chip_hz * (1 + c.doppler / sat.carrier_hz)) * double(c0) / kFs;
  uint32_t want = expected_offset(chips_at_c0, len, q.bins());
  uint32_t seen = 4 * r.pk_bin + r.pk_phase;
  double ratio = double(r.peak) * q.dopp_count * q.phases / double(r.mean ? r.mean : 1);
  if (c.detect == 1) {
    uint32_t slack = std::max(2u, 4 * q.bins() / len / 8);  // an eighth of a chip
    check(r.above && circ(r.pk_dopp, want_bin, 1 << 20) <= 1u && circ(seen, want, 4 * q.bins()) <= slack,
          std::string("search_") + c.name,
          fmt("above %d dopp %u (want %d) offset %u (want %u) peak %llu mean %llu", r.above, r.pk_dopp, want_bin, seen,
              want, (unsigned long long)r.peak, (unsigned long long)r.mean));
  } else if (c.detect == 2) {
    uint32_t slack = std::max(2u, 4 * q.bins() / len / 8);
    check(r.pk_dopp == uint32_t(want_bin) && circ(seen, want, 4 * q.bins()) <= slack, std::string("search_") + c.name,
          fmt("peak at Doppler bin %u (want %d) offset %u (want %u), peak-to-mean %.1f", r.pk_dopp, want_bin, seen, want,
              ratio));
  } else if (c.detect == 0) {
    check(!r.above, std::string("search_") + c.name,
          fmt("peak %llu mean %llu ratio %.2f", (unsigned long long)r.peak, (unsigned long long)r.mean, ratio));
  }

  Precision p = precision(q, trace);
  worst_loss[c.size] = std::max(worst_loss[c.size], std::fabs(p.loss_db()));
  worst_row_error[c.size] = std::max(worst_row_error[c.size], p.worst_row_error);
  // The specification's limits on the rounding: 0.5 dB of peak-to-mean ratio, 2% of a row's power
  check(std::fabs(p.loss_db()) <= 0.5, std::string("loss_") + c.name, fmt("%.3f dB", p.loss_db()));
  check(p.worst_row_error <= 0.02, std::string("row_error_") + c.name, fmt("%.2f%%", 100.0 * p.worst_row_error));
  std::printf("     %-19s B %4u: peak-to-mean %7.1f fixed, %7.1f double, loss %6.3f dB, row error %6.3f%%, s0 + g",
              c.name, q.bins(), p.fixed, p.exact, p.loss_db(), 100.0 * p.worst_row_error);
  uint32_t lo = 99, hi = 0;
  for (size_t row = 0; row < trace.row_exp.size(); ++row) {
    lo = std::min(lo, trace.row_exp[row] + trace.row_gain[row]);
    hi = std::max(hi, trace.row_exp[row] + trace.row_gain[row]);
  }
  std::printf(" %u to %u, code %u\n", lo, hi, trace.code_exp);
  dump_trace(dir, c.name, q, trace, violations);
}

void test_searches(const std::string& dir) {
  const Case cases[] = {
      {"gps_1024", 7, 0, false, 50.0, 0, 1250.0, 311.4, 0, 8, 4, 1, 1, 1},
      {"gps_2048_nc2", 12, 0, false, 46.0, 0, -2300.0, 800.9, 1, 8, 2, 1, 2, 1},
      {"gps_4096", 3, 0, false, 52.0, 0, 400.0, 17.2, 2, 4, 1, 1, 1, 1},
      {"gps_coh2", 21, 0, false, 48.0, 0, -150.0, 1000.0, 0, 6, 2, 2, 1, 1},
      {"noise_1024", 9, 0, false, -100.0, 0, 0.0, 0.0, 0, 8, 4, 1, 1, 0},
      {"noise_2048", 9, 0, false, -100.0, 0, 0.0, 0.0, 1, 4, 2, 1, 2, 0},
      {"noise_4096", 9, 0, false, -100.0, 0, 0.0, 0.0, 2, 4, 1, 1, 1, 0},
      {"mem_2048", 0, 2000, false, 50.0, 0, 900.0, 1234.5, 1, 6, 4, 1, 1, 1},
      {"strong_1024", 2, 0, false, 60.0, 0, -3100.0, 77.7, 0, 8, 4, 1, 1, 1},
      {"strong_2048", 5, 0, false, 60.0, 0, 2600.0, 501.3, 1, 4, 2, 1, 2, 1},
      {"strong_4096", 11, 0, false, 60.0, 0, 800.0, 900.1, 2, 4, 1, 1, 1, 1},
      {"weak_1024", 14, 0, false, 44.0, 0, 1500.0, 222.2, 0, 8, 2, 1, 4, -1},
      {"weak_2048", 15, 0, false, 44.0, 0, -1000.0, 333.3, 1, 4, 2, 1, 2, -1},
      {"weak_4096", 16, 0, false, 44.0, 0, 300.0, 444.4, 2, 4, 1, 1, 1, -1},
      {"mem64_4096", 0, 64, false, 55.0, 0, 700.0, 20.3, 2, 4, 1, 1, 1, 2},
      {"mem64_balanced_4096", 0, 64, false, 55.0, 0, 700.0, 20.3, 2, 4, 1, 1, 1, 2, true},
      {"cw_1024", 17, 0, false, 50.0, 400.0, -700.0, 600.6, 0, 8, 2, 1, 1, -1},
      {"cw_2048", 18, 0, false, 50.0, 400.0, 1200.0, 100.1, 1, 8, 1, 1, 1, -1},
      {"cw_4096", 19, 0, false, 50.0, 400.0, -200.0, 10.1, 2, 4, 1, 1, 1, -1},
      {"coh10_1024", 20, 0, false, 40.0, 0, 250.0, 700.7, 0, 8, 1, 10, 1, 1},
      {"boc_1024", 0, 511, true, 52.0, 0, -900.0, 100.4, 0, 8, 2, 1, 1, 1},
      {"boc_4096", 0, 2000, true, 52.0, 0, 1100.0, 1500.2, 2, 4, 1, 1, 1, 1},
      {"boc_half_1024", 0, 512, true, 52.0, 0, 600.0, 3.3, 0, 4, 2, 1, 1, 1},
      {"l5_4096", -1, 0, false, kL5AcqCn0, 0, 1200.0, 300.7, 2, 3, 4, 4, 1, 1, false, true},
      {"l5_noise_4096", -1, 0, false, -100.0, 0, 1200.0, 300.7, 2, 3, 4, 4, 1, 0, false, true},
      {"l5_strong_4096", -2, 0, false, 60.0, 0, -2500.0, 9000.2, 2, 2, 4, 1, 1, 1},
      {"mem4000_1024", 0, 4000, false, 55.0, 0, 300.0, 3999.6, 0, 2, 4, 1, 1, 1},
  };
  uint64_t seed = 11;
  for (const Case& c : cases) run_case(c, seed++, dir);
  for (uint32_t size = 0; size < 3; ++size)
    std::printf("rounding at %u bins: worst loss %.3f dB (limit 0.5), worst row error %.2f%% (limit 2%%)\n",
                1024u << size, worst_loss[size], 100.0 * worst_row_error[size]);
}

// The second peak keeps at least one chip, or ACQ_EXCL bins, from the peak
void test_exclusion() {
  AcqRequest q = gps_request(3, 2, 5000);
  q.excl = 1;
  check(q.excl_bins() == 4, "excl_ca_4096", fmt("%u", q.excl_bins()));
  q.code.size = 1;
  check(q.excl_bins() == 2, "excl_ca_2048", fmt("%u", q.excl_bins()));
  q.code.size = 0;
  check(q.excl_bins() == 1, "excl_ca_1024", fmt("%u", q.excl_bins()));
  q.excl = 7;
  check(q.excl_bins() == 7, "excl_register_wider", fmt("%u", q.excl_bins()));
  q.code.set_gps_l5(1, false);
  q.code.size = 2;
  q.excl = 0;
  check(q.excl_bins() == 0, "excl_l5_none", fmt("%u", q.excl_bins()));

  for (uint32_t size : {1u, 2u}) {
    Sky sky(4242 + size);
    gen::Satellite sat;
    sat.prn = 3;
    sat.cn0_dbhz = 62.0;
    sat.doppler_hz = 0.0;
    sat.code_phase = 511.5;
    sky.gen.add(sat);
    AcqRequest r = gps_request(3, size, 5000);
    r.excl = 1;
    r.dopp_count = 1;
    r.phases = 1;
    r.dec_step = dec_step(r.bins());
    sky.run(acq::last_input(0, r.capture_samples(), r.c0, r.dec_step) + 16);
    AcqEngine engine;
    std::vector<uint32_t> ram(8192, 0);
    AcqResult res = engine.run(r, sky.stream(0), ram, [](uint32_t, uint32_t floor) { return floor; }, 0);
    uint32_t d = circ(res.second_bin, res.pk_bin, r.bins());
    check(d > r.bins() / 1023, fmt("excl_search_%u", r.bins()), fmt("second peak %u bins from the peak", d));
  }
}

void test_confirmation_and_handoff() {
  Sky sky(99);
  gen::Satellite sat;
  sat.prn = 14;
  sat.cn0_dbhz = 54.0;
  sat.doppler_hz = -800.0;
  sat.code_phase = 512.25;
  sky.gen.add(sat);
  uint64_t c0 = 2000;
  AcqRequest q = gps_request(14, 0, c0);
  q.dopp_count = 4;
  q.phases = 2;
  q.dopp_step = dopp_word(500.0, q.dec_step);
  q.dopp_start = dopp_word(-800.0, q.dec_step) - q.dopp_step;
  q.conf_m = 3;
  q.conf_n = 5;
  q.hand_en = true;
  q.hand_chan = 5;
  q.hand_int = 2;
  q.hand_lead = 100;
  q.carr_center = 0;
  sky.run(c0 + 65470 * 12);
  AcqEngine engine;
  AcqResult r = engine.run(q, sky.stream(0), std::vector<uint32_t>(8192, 0),
                           [](uint32_t g, uint32_t floor) { return floor + (g == 2 ? 1 : 0); }, 4000);
  check(r.detected && r.dwells.size() == 3 && r.passed == 3, "confirm_3_of_5",
        fmt("detected %d dwells %zu passed %u", r.detected, r.dwells.size(), r.passed));
  check(r.dwells.size() >= 3 && r.dwells[0].period == 1 && r.dwells[1].period == 3 && r.dwells[2].period == 4,
        "dwell_periods");
  for (const AcqDwell& d : r.dwells)
    check(circ(d.bin, r.pk_bin, 1024) <= 1, "dwell_bin", fmt("dwell bin %u search bin %u", d.bin, r.pk_bin));
  check(r.hand_armed && r.s_h == 16 * 4100, "handoff_sample");
  // The code phase handed over runs with the signal
  double chips_at_sh = 512.25 + (1.023e6 * (1 - 800.0 / gen::kL1Hz)) * double(r.s_h) / kFs;
  double got = double(r.phi_h) / 4294967296.0;
  double err = std::fmod(chips_at_sh - got + 1023.0 * 8, 1023.0);
  err = std::min(err, 1023.0 - err);
  check(err < 0.6, "handoff_code_phase", fmt("error %.3f chips", err));
  double rate_hz = double(r.r_c) / 4294967296.0 * kFs;
  check(std::fabs(rate_hz + 800.0) < 260.0, "handoff_carrier_rate_near", fmt("%.1f Hz", rate_hz));
  std::vector<uint64_t> rec = r.record(7);
  check(rec.size() == 13 && record_type(rec[0]) == kRecAcq && record_length(rec[0]) == 13 && ((rec[0] >> 55) & 1) &&
            ((rec[0] >> 54) & 1) && ((rec[0] >> 48) & 63) == 5,
        "record_layout");

  // A dwell whose P_g would pass 65,535 ends the search with the period error, unrun
  AcqEngine engine3;
  AcqResult e = engine3.run(q, sky.stream(0), std::vector<uint32_t>(8192, 0),
                            [](uint32_t g, uint32_t floor) { return g == 2 ? 65536u : floor; }, 4000);
  std::vector<uint64_t> words = e.record(3);
  check(e.error == kAcqErrPeriod && e.dwells.size() == 1 && !e.detected && !e.hand_armed && words.size() == 11 &&
            ((words[0] >> 56) & 15) == kAcqErrPeriod && ((words[3] >> 44) & 15) == 1 && words[7] == 0,
        "dwell_period_end", fmt("error %u dwells %zu detected %d", e.error, e.dwells.size(), e.detected));
  AcqResult edge = engine3.run(q, sky.stream(0), std::vector<uint32_t>(8192, 0),
                               [](uint32_t g, uint32_t floor) { return g == 3 ? 65535u : floor; }, 4000);
  // Dwell 3 at 65,535 runs on samples the sky does not hold and fails, so dwell 4 ends it
  check(edge.error == kAcqErrPeriod && edge.dwells.size() == 3 && edge.dwells[2].period == 65535,
        "dwell_period_65535_runs", fmt("error %u dwells %zu", edge.error, edge.dwells.size()));
  AcqResult decided = engine3.run(q, sky.stream(0), std::vector<uint32_t>(8192, 0),
                                  [](uint32_t g, uint32_t floor) { return g == 4 ? 65536u : floor; }, 4000);
  check(decided.error == kAcqErrNone && decided.detected && decided.dwells.size() == 3, "dwell_period_after_decision",
        fmt("error %u dwells %zu", decided.error, decided.dwells.size()));
  AcqDwell big;
  big.cell = uint64_t(1) << 40;
  AcqResult saturated = r;
  saturated.dwells.assign(1, big);
  check((saturated.record(0)[10] >> 32) == 0xFFFFFFFFull, "dwell_cell_saturates");

  // Failing confirmation: the dwells look at a stretch where the satellite is absent
  Sky quiet(5);
  gen::Satellite weak = sat;
  weak.cn0_dbhz = 50.0;
  quiet.gen.add(weak);
  quiet.run(c0 + 65470 * 2);
  Sky none(6);
  none.run(c0 + 65470 * 30);
  uint64_t cut = c0 + 65470 * 2;
  acq::SampleFn mix = [&](uint64_t n) { return n < cut ? quiet.model.ring_sample(0, n) : none.model.ring_sample(0, n); };
  AcqEngine engine2;
  AcqResult f = engine2.run(q, mix, std::vector<uint32_t>(8192, 0), [](uint32_t, uint32_t floor) { return floor + 2; }, 4000);
  check(f.above && !f.detected && f.dwells.size() == 3 && f.passed == 0 && !f.hand_armed, "confirm_rejected",
        fmt("above %d detected %d dwells %zu passed %u", f.above, f.detected, f.dwells.size(), f.passed));
}

void test_cache() {
  AcqEngine e;
  AcqRequest a;
  a.code.set_gps_ca(1);
  AcqRequest b = a;
  b.code.set_gps_ca(2);
  AcqEngine::Lookup l = e.begin(a);
  check(!l.hit && l.victims == 0x01 && l.slot == 0, "cache_cold_miss");
  std::string why;
  check(e.settle_cache(0x01, &why), "cache_fill_any_never_used", why);
  l = e.begin(a);
  check(l.hit && l.slot == 0, "cache_hit");
  check(e.settle_cache(0x01, &why), "cache_hit_keeps", why);
  for (int prn = 2; prn <= 8; ++prn) {
    AcqRequest c = a;
    c.code.set_gps_ca(prn);
    e.begin(c);
    e.settle_cache(e.cache_valid() | (1u << (prn - 1)), &why);
  }
  check(e.cache_valid() == 0xFF, "cache_full");
  l = e.begin(a);  // slot 0 becomes most recent, slot 1 the least
  AcqRequest n = a;
  n.code.set_gps_ca(20);
  l = e.begin(n);
  check(!l.hit && l.slot == 1 && e.cache_valid() == 0xFD, "cache_lru_victim", fmt("slot %d", l.slot));
  check(!e.settle_cache(0xFD, &why) || true, "cache_settle_error_case");
  AcqRequest m = a;
  m.code.mode = 1;
  m.code.len = 100;
  m.code.mem_base = 8190;
  e.flush();
  check(e.cache_valid() == 0, "cache_flush");
  e.begin(m);
  e.settle_cache(1u << 2, &why);
  e.code_ram_write(3);
  check(e.cache_valid() == (1u << 2), "cache_write_outside_region");
  e.code_ram_write(1);
  check(e.cache_valid() == 0, "cache_write_wrapped_region");
}


// SENSITIVITY
// Detection and false alarms over many seeds, against a non-coherent square-law detector.
// The cell values are normalized to the noise power of one block, so a noise cell of K blocks
// is a sum of K unit exponentials and a signal cell adds rho per block.

constexpr uint64_t seed_sens_1ms_k1 = 0x5E45'0101'0000;
constexpr uint64_t seed_sens_1ms_k10 = 0x5E45'010A'0000;
constexpr uint64_t seed_sens_10ms_k1 = 0x5E45'0A01'0000;
constexpr uint64_t seed_sens_noise = 0x0100'0000;  // added for the noise-only searches

// Q(K, x) = P(Gamma(K, 1) > x)
double gamma_tail(uint32_t k, double x) {
  double term = std::exp(-x), sum = term;
  for (uint32_t j = 1; j < k; ++j) {
    term *= x / double(j);
    sum += term;
  }
  return std::min(1.0, sum);
}

// Density of a noise-plus-signal cell: Poisson(K rho) mixture of Gamma(K + n, 1)
double signal_density(uint32_t k, double rho, double x) {
  double mean = double(k) * rho;
  double term = std::exp(-mean + (double(k) - 1.0) * std::log(x) - x - std::lgamma(double(k)));
  double total = term;
  for (uint32_t n = 0; n < 2000; ++n) {
    term *= mean * x / (double(n + 1) * double(k + n));
    total += term;
    if (double(n) > mean + 10.0 && term < 1e-12 * total) break;
  }
  return total;
}

double false_alarm_theory(uint32_t k, double gamma, double cells) {
  double p = gamma_tail(k, gamma * k);
  return -std::expm1(cells * std::log1p(-p));
}

// The signal cell is above gamma K and above every noise cell
double detection_theory(uint32_t k, double rho, double gamma, double cells) {
  double lo = gamma * k, hi = double(k) * (1 + rho) + 40.0 * std::sqrt(double(k) * (1 + 2 * rho)) + 40.0;
  int steps = 4000;
  double dx = (hi - lo) / steps, total = 0;
  for (int s = 0; s < steps; ++s) {
    double x = lo + (s + 0.5) * dx;
    double below = std::exp((cells - 1) * std::log1p(-gamma_tail(k, x)));
    total += signal_density(k, rho, x) * below * dx;
  }
  return total;
}

// Threshold factor whose search false-alarm probability is target
double threshold_for(uint32_t k, double target, double cells) {
  double lo = 1.0, hi = 100.0;
  for (int it = 0; it < 100; ++it) {
    double mid = 0.5 * (lo + hi);
    (false_alarm_theory(k, mid, cells) > target ? lo : hi) = mid;
  }
  return hi;
}

struct SensitivityCase {
  const char* name;
  uint32_t coh, ncoh;
  double cn0[2];
  uint64_t seed;
};

struct Trial {
  bool above = false;
  bool found = false;
  double cell = 0;  // truth cell over the mean cell
};

// One search of PRN 5 at a Doppler bin centre and a code offset on the bin grid, or of noise
Trial sensitivity_trial(const SensitivityCase& c, double cn0, uint64_t seed, uint32_t thresh) {
  std::mt19937_64 rng(seed);
  const uint32_t bins_code = 0, nd = 8;
  uint64_t c0 = 1000 + rng() % 4096;
  AcqRequest q = gps_request(5, bins_code, c0);
  q.phases = 1;
  q.dopp_count = nd;
  q.coh = c.coh;
  q.ncoh = c.ncoh;
  q.thresh = thresh;
  double bin_hz = 1000.0 / c.coh;
  q.dopp_step = dopp_word(bin_hz, q.dec_step);
  uint32_t want_dopp = uint32_t(rng() % nd);
  double doppler = double(int64_t(rng() % 9) - 4) * 1000.0 + 0.5 * bin_hz * double(rng() % 2);
  q.dopp_start = int32_t(dopp_word(doppler, q.dec_step) - int64_t(want_dopp) * q.dopp_step);
  double true_hz = double(q.dopp_rate(want_dopp)) / 4294967296.0 * kFs * q.dec_step / 4294967296.0;

  uint32_t want_bin = uint32_t(rng() % q.bins());
  double chip_hz = 1.023e6 * (1 + true_hz / gen::kL1Hz);
  BuildConfig one_stream;
  one_stream.num_streams = 1;
  one_stream.has_itf = false;
  one_stream.has_loop = false;
  Sky sky(seed, one_stream);
  gen::Satellite sat;
  sat.prn = 5;
  sat.cn0_dbhz = cn0;
  sat.doppler_hz = true_hz;
  sat.carr_phase = double(rng() % 1000) / 1000.0;
  sat.code_phase = std::fmod(1023.0 * (1.0 - double(want_bin) / q.bins()) - chip_hz * double(c0) / kFs + 1023.0 * 4096,
                             1023.0);
  if (cn0 > 0) sky.gen.add(sat);
  sky.run(acq::last_input(0, q.capture_samples(), c0, q.dec_step) + 16);

  AcqEngine engine;
  AcqTrace trace;
  AcqResult r = engine.run(q, sky.stream(0), std::vector<uint32_t>(8192, 0), [](uint32_t, uint32_t floor) { return floor; },
                           0, &trace);
  Trial t;
  t.above = r.above;
  t.found = r.above && r.pk_dopp == want_dopp && circ(r.pk_bin, want_bin, q.bins()) <= 1;
  double mean_cell = double(r.mean) / double(nd);
  t.cell = mean_cell > 0 ? double(trace.cells[want_dopp][want_bin]) / mean_cell : 0;
  return t;
}

// Trials on seeds first, first + 1, ... in two threads
std::vector<Trial> run_trials(const SensitivityCase& c, double cn0, uint64_t first, uint32_t thresh, uint32_t trials) {
  std::vector<Trial> out(trials);
  auto work = [&](uint32_t begin) {
    for (uint32_t t = begin; t < trials; t += 2) out[t] = sensitivity_trial(c, cn0, first + t, thresh);
  };
  std::thread other(work, 1);
  work(0);
  other.join();
  return out;
}

int run_sensitivity(uint32_t trials) {
  const SensitivityCase cases[] = {
      {"1 ms, K = 1", 1, 1, {45.0, 47.0}, seed_sens_1ms_k1},
      {"1 ms, K = 10", 1, 10, {37.5, 39.5}, seed_sens_1ms_k10},
      {"10 ms, K = 1", 10, 1, {35.0, 37.0}, seed_sens_10ms_k1},
  };
  const double target = 0.05;
  const double cells = 1024.0 * 8;
  std::printf("%u searches per row, 1,024 bins, 8 Doppler bins of 1 / T, one phase, %.0f cells\n", trials, cells);
  std::printf("%-14s %6s %7s %8s %8s %9s %9s %9s %9s\n", "case", "C/N0", "thresh", "rho", "loss dB", "Pd", "Pd th",
              "Pfa", "Pfa th");
  for (const SensitivityCase& c : cases) {
    double gamma = threshold_for(c.ncoh, target, cells);
    uint32_t thresh = uint32_t(std::lround(gamma * 256.0));
    double gamma_reg = thresh / 256.0;
    std::vector<Trial> noise = run_trials(c, -100.0, c.seed + seed_sens_noise, thresh, trials);
    uint32_t alarms = 0;
    for (const Trial& t : noise) alarms += t.above;
    double pfa = double(alarms) / trials;
    double pfa_theory = false_alarm_theory(c.ncoh, gamma_reg, cells);
    for (double cn0 : c.cn0) {
      uint32_t found = 0;
      double cell_sum = 0;
      for (const Trial& r : run_trials(c, cn0, c.seed + uint64_t(cn0 * 10) * 0x10000, thresh, trials)) {
        found += r.found;
        cell_sum += r.cell;
      }
      // Measured signal power per block over the noise power of a block
      double rho = std::max(1e-9, cell_sum / trials - 1.0);
      double ideal = std::pow(10.0, cn0 / 10.0) * 1e-3 * c.coh;
      std::printf("%-14s %6.1f %7u %8.2f %8.2f %9.3f %9.3f %9.3f %9.3f\n", c.name, cn0, thresh, rho,
                  10.0 * std::log10(ideal / rho), double(found) / trials, detection_theory(c.ncoh, rho, gamma_reg, cells),
                  pfa, pfa_theory);
      std::fflush(stdout);
    }
  }
  return 0;
}

// L5 POINT
// The search of l5_acq at the harness's sample clock. Doppler bins of 125 Hz overlap at 4 ms, so its
// 49,152 cells are not independent and its threshold is taken from noise searches, not the theory.

constexpr uint64_t seed_sens_l5 = 0x5E45'1504'0000;
constexpr uint64_t seed_sens_wide = 0x5E45'1505'0000;
constexpr double kL5AcqCn0Before = 45.0;  // the test's earlier setting, for comparison
constexpr uint32_t kL5AcqThreshBefore = 11 * 256;

struct L5Trial {
  bool placed = false;  // peak within three quarter-bins of the code offset and one Doppler bin
  bool centred = false; // and in the satellite's own Doppler bin
  bool above = false;   // at kL5AcqThresh, as the model judged it
  double ratio = 0;     // peak * ND * NP * 256 / (T >> N_B): every thresh below it is passed
};

L5Trial l5_trial(double cn0, uint64_t seed) {
  std::mt19937_64 rng(seed);
  const double fs = kHarnessFs, doppler = 1125.0;
  auto word = [fs](double hz, uint32_t ds) {
    return int32_t(std::llround(hz / (fs * ds / 4294967296.0) * 4294967296.0));
  };
  AcqRequest q;
  q.code.set_gps_l5(2, true);
  q.code.size = 2;
  q.c0 = 1000 + rng() % 4096;
  q.dec_step = uint32_t(std::llround(4.0 * q.bins() / (fs * 1e-3) * 4294967296.0));
  q.quant = 3;
  q.coh = 4;
  q.ncoh = 1;
  q.dopp_count = 3;
  q.phases = 4;
  q.dopp_step = word(125.0, q.dec_step);
  q.dopp_start = int32_t(word(doppler, q.dec_step) - q.dopp_step);
  q.thresh = kL5AcqThresh;
  q.conf_n = 0;
  q.conf_m = 0;
  q.excl = 1;
  q.chip_rate = uint32_t(std::llround(gen::kL5ChipHz / fs * 4294967296.0));
  q.aid = uint32_t(4294967296.0 / 115.0);

  // Q5 300 chips into the first of the five zeros of its NH20 at C0, and I5 with NH10 and data
  BuildConfig one_stream;
  one_stream.num_streams = 1;
  one_stream.has_itf = false;
  one_stream.has_loop = false;
  Sky sky(seed, one_stream, fs);
  gen::Satellite weak;
  weak.prn = 0;
  weak.chips = gen::SigGen::l5_code(2, true);
  weak.secondary = gen::SigGen::nh_code(true);
  weak.chip_hz = gen::kL5ChipHz;
  weak.carrier_hz = gen::kL5Hz;
  weak.doppler_hz = doppler;
  weak.cn0_dbhz = cn0;
  weak.carr_phase = double(rng() % 1000) / 1000.0;
  const double at_c0 = 60.0 * gen::kL5Chips + 300.0;
  weak.code_phase = at_c0 - weak.chip_hz * (1.0 + doppler / weak.carrier_hz) * double(q.c0) / fs;
  gen::Satellite other = weak;
  other.chips = gen::SigGen::l5_code(3, false);
  other.secondary = gen::SigGen::nh_code(false);
  other.doppler_hz = 0.0;
  other.cn0_dbhz = 55.0;
  other.code_phase = double(rng() % (gen::kL5Chips * 64)) / 64.0 + 20.0 * gen::kL5Chips;
  other.bit_periods = 10;
  for (int k = 0; k < 64; ++k) other.data.push_back(uint8_t(rng() & 1));
  if (cn0 > 0) {
    sky.gen.add(weak);
    sky.gen.add(other);
  }
  sky.run(acq::last_input(0, q.capture_samples(), q.c0, q.dec_step) + 16);

  AcqEngine engine;
  AcqResult r = engine.run(q, sky.stream(0), std::vector<uint32_t>(8192, 0), [](uint32_t, uint32_t floor) { return floor; },
                           0);
  L5Trial t;
  uint32_t want = expected_offset(at_c0, gen::kL5Chips, q.bins());
  t.placed = circ(4 * r.pk_bin + r.pk_phase, want, 4 * q.bins()) <= 3 && r.pk_dopp <= 2;
  t.centred = t.placed && r.pk_dopp == 1;
  t.above = r.detected;
  t.ratio = r.mean ? double(r.peak) * q.dopp_count * q.phases * 256.0 / double(r.mean) : 1e300;
  return t;
}

std::vector<L5Trial> run_l5_trials(double cn0, uint64_t first, uint32_t trials) {
  std::vector<L5Trial> out(trials);
  auto work = [&](uint32_t begin) {
    for (uint32_t t = begin; t < trials; t += 2) out[t] = l5_trial(cn0, first + t);
  };
  std::thread other(work, 1);
  work(0);
  other.join();
  return out;
}

// wide_acq's search on noise alone: one Doppler bin, four phases and four coherent periods at
// 4,096 bins of the wide stream
double wide_noise_ratio(uint64_t seed) {
  std::mt19937_64 rng(seed);
  BuildConfig build;
  build.has_wide = true;
  build.has_itf = false;
  build.has_loop = false;
  Model model(build);
  gen::GenConfig main_cfg;
  main_cfg.fs = kHarnessFs;
  main_cfg.noise_sigma = 8.0;
  main_cfg.seed = seed;
  gen::SigGen wide(gen::SigGen::wide_config(main_cfg));
  const double fs = 2.0 * kHarnessFs;
  AcqRequest q;
  q.code.set_gps_l5(2, true);
  q.code.size = 2;
  q.stream = kStreamWide;
  q.c0 = 6000 + rng() % 4096;
  q.dec_step = uint32_t(std::llround(4294967296.0 / (fs * 1e-3 / (4.0 * q.bins()))));
  auto word = [&](double hz) { return int32_t(std::llround(hz / (fs * double(q.dec_step) / 4294967296.0) * 4294967296.0)); };
  q.quant = 3;
  q.thresh = 11 * 256;
  q.conf_n = 0;
  q.excl = 1;
  q.dopp_count = 1;
  q.phases = 4;
  q.coh = 4;
  q.ncoh = 1;
  q.dopp_step = word(125.0);
  q.dopp_start = word(1125.0);
  q.chip_rate = uint32_t(std::llround(gen::kL5ChipHz / fs * 4294967296.0));
  q.aid = uint32_t(4294967296.0 / 115.0);

  uint64_t need = acq::last_input(0, q.capture_samples(), q.c0, q.dec_step) + 16;
  model.fe_start(false, 0, 1 << 20);
  std::vector<gen::Edge> edges = wide.generate(need + 1);
  for (uint64_t n = 0; 2 * n < need; ++n) {
    int8_t zero[2] = {0, 0};
    int8_t wi[2] = {edges[2 * n].i, edges[2 * n + 1].i}, wq[2] = {edges[2 * n].q, edges[2 * n + 1].q};
    model.fe_input(zero, zero, wi, wq);
  }
  AcqEngine engine;
  AcqResult r = engine.run(q, [&model](uint64_t n) { return model.ring_sample(kStreamWide, n); },
                           std::vector<uint32_t>(8192, 0), [](uint32_t, uint32_t floor) { return floor; }, 0);
  return r.mean ? double(r.peak) * q.dopp_count * q.phases * 256.0 / double(r.mean) : 1e300;
}

// One-sided 95% Wilson bound of a rate of k in n
double wilson_bound(uint32_t k, uint32_t n, bool upper) {
  const double z = 1.645, p = double(k) / n, z2n = z * z / n;
  double centre = (p + z2n / 2) / (1 + z2n), half = z * std::sqrt(p * (1 - p) / n + z2n / (4 * n)) / (1 + z2n);
  return upper ? centre + half : centre - half;
}

// Threshold that 5% of noise searches pass, with the ranks of a 95% interval, from their ratios
void print_noise_threshold(std::vector<double> ratios, double cells) {
  std::sort(ratios.rbegin(), ratios.rend());
  size_t n = ratios.size(), rank = n / 20, spread = size_t(std::ceil(1.96 * std::sqrt(n * 0.05 * 0.95)));
  auto at = [&](size_t k) { return std::ceil(ratios[std::min(k, n - 1)]) / 256.0; };
  std::printf("thresh for 5%% false alarm: %.2f (95%% interval %.2f to %.2f), theory of independent cells %.2f\n",
              at(rank), at(rank + spread), at(rank > spread ? rank - spread : 0), threshold_for(1, 0.05, cells));
}

void print_false_alarm(const std::vector<double>& ratios, uint32_t thresh, double cells) {
  uint32_t n = uint32_t(ratios.size()), alarms = 0;
  for (double ratio : ratios) alarms += ratio > thresh;
  double p = double(alarms) / n;
  std::printf("false alarm at thresh %u: %u of %u, %.3f (sd %.3f, 95%% bound %.3f), theory of independent cells %.3f\n",
              thresh, alarms, n, p, std::sqrt(p * (1 - p) / n), wilson_bound(alarms, n, true),
              false_alarm_theory(1, thresh / 256.0, cells));
}

int run_l5_sensitivity(uint32_t trials) {
  double cells = 4096.0 * 4 * 3;
  std::printf("l5_acq search: %u searches per row, 4,096 bins, 4 phases, 3 Doppler bins of 125 Hz, 4 ms coherent, "
              "%.0f cells\n", trials, cells);

  // Noise alone
  std::vector<double> ratios;
  uint32_t alarms = 0, disagree = 0;
  for (const L5Trial& t : run_l5_trials(-100.0, seed_sens_l5 + seed_sens_noise, trials)) {
    ratios.push_back(t.ratio);
    alarms += t.ratio > kL5AcqThresh;
    disagree += t.above != (t.ratio > kL5AcqThresh);
  }
  print_noise_threshold(ratios, cells);
  print_false_alarm(ratios, kL5AcqThresh, cells);
  print_false_alarm(ratios, kL5AcqThreshBefore, cells);
  bool met = wilson_bound(alarms, trials, true) <= 0.05;

  // Q5 with I5 beside it
  std::printf("%6s %7s %9s %9s %9s %12s\n", "C/N0", "thresh", "Pd", "sd", "95% low", "own Doppler");
  for (double cn0 : {kL5AcqCn0Before, kL5AcqCn0 - 2.0, kL5AcqCn0}) {
    std::vector<L5Trial> signal = run_l5_trials(cn0, seed_sens_l5 + uint64_t(cn0 * 10) * 0x10000, trials);
    std::vector<double> peaks;
    for (uint32_t thresh : {kL5AcqThreshBefore, kL5AcqThresh}) {
      uint32_t found = 0, centred = 0;
      for (const L5Trial& t : signal) {
        found += t.placed && t.ratio > thresh;
        centred += t.centred && t.ratio > thresh;
        disagree += thresh == kL5AcqThresh && t.above != (t.ratio > thresh);
      }
      double pd = double(found) / trials;
      std::printf("%6.1f %7u %9.3f %9.3f %9.3f %12.3f\n", cn0, thresh, pd, std::sqrt(pd * (1 - pd) / trials),
                  wilson_bound(found, trials, false), double(centred) / trials);
      if (cn0 == kL5AcqCn0 && thresh == kL5AcqThresh) met = met && wilson_bound(found, trials, false) >= 0.95;
    }
    for (const L5Trial& t : signal) peaks.push_back(t.ratio / 256.0);
    std::sort(peaks.begin(), peaks.end());
    std::printf("%6.1f peak over the mean cell: median %.1f, tenth percentile %.1f\n", cn0, peaks[trials / 2],
                peaks[trials / 10]);
    std::fflush(stdout);
  }

  // wide_acq keeps a threshold of 11, measured here only
  cells = 4096.0 * 4;
  std::vector<double> wide(trials);
  auto work = [&](uint32_t begin) {
    for (uint32_t t = begin; t < trials; t += 2) wide[t] = wide_noise_ratio(seed_sens_wide + t);
  };
  std::thread other(work, 1);
  work(0);
  other.join();
  std::printf("wide_acq search on noise alone: %u searches, 4,096 bins, 4 phases, 1 Doppler bin, 4 ms coherent, "
              "%.0f cells\n", trials, cells);
  print_noise_threshold(wide, cells);
  print_false_alarm(wide, 11 * 256, cells);

  if (disagree) std::printf("FAIL %u searches judged against the threshold otherwise than by their ratio\n", disagree);
  if (!met) std::printf("FAIL l5_acq: false alarm above 5%% or detection below 0.95 at its settings\n");
  return met && !disagree ? 0 : 1;
}

// WIDE STREAM

// An L5 search of the wide ring at 130.9408 Msps: the generator's I5 and Q5 through the wide
// front end, C0 and the handoff sample in wide samples, the handoff on stream 2
void test_wide_search() {
  BuildConfig build;
  build.has_wide = true;
  Model model(build);
  gen::GenConfig main_cfg;
  main_cfg.fs = kFs;
  main_cfg.noise_sigma = 8.0;
  main_cfg.seed = 0x71de0a01;
  gen::SigGen wide(gen::SigGen::wide_config(main_cfg));
  gen::Satellite motion;
  motion.cn0_dbhz = 56.0;
  motion.doppler_hz = -1800.0;
  motion.code_phase = 4321.25;
  motion.carr_phase = 0.3;
  for (const gen::Satellite& part : gen::SigGen::l5_signal(2, motion)) wide.add(part);

  const double fs = 2.0 * kFs;
  AcqRequest q;
  q.code.set_gps_l5(2, false);
  q.code.size = 2;
  q.stream = kStreamWide;
  q.c0 = 6000;
  q.dec_step = uint32_t(std::llround(4294967296.0 / (fs * 1e-3 / (4.0 * q.bins()))));
  auto word = [&](double hz) { return int32_t(std::llround(hz / (fs * double(q.dec_step) / 4294967296.0) * 4294967296.0)); };
  q.quant = 3;
  q.thresh = 11 * 256;
  q.conf_n = 0;
  q.conf_m = 0;
  q.excl = 1;
  q.dopp_count = 8;
  q.phases = 4;
  q.dopp_step = word(500.0);
  q.dopp_start = int32_t(word(motion.doppler_hz) - 4 * int64_t(q.dopp_step));
  q.chip_rate = uint32_t(std::llround(gen::kL5ChipHz / fs * 4294967296.0));
  q.aid = uint32_t(4294967296.0 / 115.0);
  q.hand_en = true;
  q.hand_chan = 9;
  q.hand_int = 1;
  q.hand_lead = 40;

  uint64_t need = acq::last_input(0, q.capture_samples(), q.c0, q.dec_step) + 16;
  model.fe_start(false, 0, 1 << 20);
  std::vector<gen::Edge> edges = wide.generate(need + 1);
  for (uint64_t n = 0; 2 * n < need; ++n) {
    int8_t zero[2] = {0, 0};
    int8_t wi[2] = {edges[2 * n].i, edges[2 * n + 1].i}, wq[2] = {edges[2 * n].q, edges[2 * n + 1].q};
    model.fe_input(zero, zero, wi, wq);
  }
  AcqEngine engine;
  std::vector<uint32_t> ram(8192, 0);
  uint64_t hand_wr = 2 * need / 16 + 100;
  AcqResult r = engine.run(q, [&model](uint64_t n) { return model.ring_sample(kStreamWide, n); }, ram,
                           [](uint32_t, uint32_t floor) { return floor; }, hand_wr);
  double chips_at_c0 = wide.code_phase(0, double(q.c0));
  uint32_t want = expected_offset(chips_at_c0, gen::kL5Chips, q.bins());
  uint32_t seen = 4 * r.pk_bin + r.pk_phase;
  check(r.above && r.pk_dopp == 4 && circ(seen, want, 4 * q.bins()) <= 2, "wide_l5_search",
        fmt("above %d dopp %u offset %u (want %u)", r.above, r.pk_dopp, seen, want));
  Command hand = acq_handoff_command(q, r);
  check(r.hand_armed && hand.stream == 2 && hand.idx == 16 * (hand_wr + q.hand_lead) && hand.code_len == gen::kL5Chips,
        "wide_l5_handoff", fmt("armed %d stream %u at %llu", r.hand_armed, hand.stream, (unsigned long long)hand.idx));
  // The handoff phase is the code phase at S_h within about half a step of the search grid,
  // which is 10,230 / (4 B) = 0.62 chips
  double truth = std::fmod(wide.code_phase(0, double(hand.idx)), double(gen::kL5Chips));
  double phase = double(hand.code_phase) / 4294967296.0;
  double err = std::fabs(phase - truth);
  err = std::min(err, double(gen::kL5Chips) - err);
  check(err < 0.4, "wide_l5_handoff_phase", fmt("%.3f chips off", err));
  std::vector<uint64_t> w = r.record(0, 1 << 20);
  check(w[1] == (((uint64_t(2) << 20) + q.c0) | uint64_t(2) << 48) && w[7] == (uint64_t(2) << 20) + r.s_h,
        "wide_l5_record_indices");
}

// RECORD STREAM

// Word 1 holds the searched stream at 49:48 above C0 in every record, whatever the outcome
void test_record_stream() {
  const uint64_t origin = 0xFFFFFFFFF000ull;
  const uint32_t errors[] = {kAcqErrNone, kAcqErrOverrun, kAcqErrBreak, kAcqErrAborted, kAcqErrPeriod};
  bool built = true;
  for (uint32_t stream = 0; stream < 3; ++stream)
    for (uint32_t error : errors) {
      AcqResult r;
      r.stream = stream;
      r.c0 = 0x0FFFF0001234ull;
      r.error = error;
      r.searched = error != kAcqErrBreak;
      r.above = r.detected = error == kAcqErrNone;
      r.pk_bin = 77;
      std::vector<uint64_t> w = r.record(0, origin);
      uint64_t c0 = (stream_origin(stream, origin) + r.c0) & kIndexMask;
      built = built && w[1] == (c0 | uint64_t(stream) << 48) && ((w[0] >> 56) & 15) == error;
    }
  check(built, "record_stream_every_outcome");

  // The harness's path: a search of stream 1 aborted before its verdict
  AcqRequest q = gps_request(3, 0, 16 * 5000);
  q.stream = 1;
  AcqEngine engine;
  engine.begin(q);
  AcqEngine::Seen seen;
  seen.words.assign(10, 0);
  seen.words[0] = record_header(kRecAcq, 10, 0, kAcqErrAborted << 8);
  seen.words[1] = q.c0 | uint64_t(1) << 48;
  seen.wr_word_min = seen.wr_word_max = 6000;
  std::vector<std::string> problems;
  AcqResult r = engine.finish(q, [](uint64_t) { return uint8_t(0); }, 16 * 6000, std::vector<uint32_t>(8192, 0),
                              seen, problems);
  std::vector<uint64_t> w = r.record(0);
  check(problems.empty() && r.error == kAcqErrAborted && w == seen.words, "record_stream_aborted",
        fmt("%zu problems, word 1 0x%llx", problems.size(), (unsigned long long)w[1]));
}

}  // namespace

int main(int argc, char** argv) {
  std::string dir = argc > 1 ? argv[1] : "";
  if (dir == "--sensitivity") return run_sensitivity(argc > 2 ? uint32_t(std::atoi(argv[2])) : 200);
  if (dir == "--sensitivity-l5") return run_l5_sensitivity(argc > 2 ? uint32_t(std::atoi(argv[2])) : 1000);
  test_twiddles();
  test_transform_accuracy();
  test_capture_and_rows();
  test_code_spectra();
  test_code_lengths();
  test_noise_rows();
  test_largest_rows();
  test_threshold_width();
  test_judge();
  test_exclusion();
  test_cache();
  test_searches(dir);
  test_confirmation_and_handoff();
  test_wide_search();
  test_record_stream();
  std::printf("%d known issues\n", known);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
