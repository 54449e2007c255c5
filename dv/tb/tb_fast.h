#pragma once

#include <cmath>

#include "tb_acq.h"
#include "tb_common.h"

namespace tb {

// The C/A code at four times its chip rate has a period of 0.25 ms, so captures, dwells and
// dumps come four times as often while the bins, phases and chip geometry stay those of 1 ms.
constexpr double kFast = 4.0;
constexpr uint64_t kFastPeriodWords = 1023;

// The C/N0 is raised by 6 dB so that a period holds the SNR of a 1 ms period at cn0
inline chb::gen::Satellite fast_sat(Env& env, int prn, double cn0, double doppler)
{
  chb::gen::Satellite sat = satellite(env, prn, cn0 + 10.0 * std::log10(kFast));
  sat.chip_hz = chb::gen::kChipHz * kFast;
  sat.doppler_hz = doppler;
  sat.doppler_rate = 0.0;
  return sat;
}

// Bins of 500 / C Hz on the 1 ms code become bins of 2,000 / C Hz
inline chb::AcqRequest fast_gps(AcqDriver& acq, int prn, uint64_t c0, uint32_t size = 0, uint32_t nd = 8,
                                double centre_hz = 0.0, uint32_t coh = 1)
{
  chb::AcqRequest q = acq.gps(prn, c0, size, nd, centre_hz, coh);
  q.dec_step = acq.dec_step(uint32_t(kFast) * q.bins());
  q.dopp_step = acq.dopp_word(kFast * 500.0 / coh, q.dec_step);
  q.dopp_start = int32_t(acq.dopp_word(centre_hz, q.dec_step) - int64_t(nd / 2) * q.dopp_step);
  q.chip_rate = uint32_t(std::llround(kFast * chb::gen::kChipHz / sample_rate(acq.env) * 4294967296.0));
  q.aid = uint32_t(kFast * 4294967296.0 / 1540.0);
  return q;
}

// Measurement epochs once a fast code period
inline chb::EpochConfig epochs_fast(Env& env, uint64_t first) { return epochs_every(env, first, 1.0 / kFast); }

}  // namespace tb
