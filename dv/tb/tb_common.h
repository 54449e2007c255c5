#pragma once

#include <cmath>

#include "tb_bench.h"

namespace tb {

inline double sample_rate(Env& env) { return 1e12 / double(env.options().clocks.smp_ps); }

inline chb::gen::GenConfig gen_config(Env& env)
{
  chb::gen::GenConfig cfg;
  cfg.fs = 1e12 / double(env.options().clocks.smp_ps);
  cfg.noise_sigma = 8.0;
  cfg.seed = env.options().seed ^ 0x5A5A5A5Aull;
  return cfg;
}

inline chb::gen::Satellite satellite(Env& env, int prn, double cn0 = 45.0)
{
  chb::gen::Satellite sat;
  sat.prn = prn;
  sat.code_phase = double(env.rand(1023 * 64)) / 64.0;
  sat.carr_phase = double(env.rand(1000)) / 1000.0;
  sat.doppler_hz = double(int64_t(env.rand(10001)) - 5000);
  sat.doppler_rate = double(int64_t(env.rand(201)) - 100) * 0.1;
  sat.cn0_dbhz = cn0;
  return sat;
}

// An L5 signal: I5 with NH10 and data, or Q5 (pilot) with NH20
inline chb::gen::Satellite l5_sat(Env& env, int prn, bool pilot, double cn0, double doppler)
{
  chb::gen::Satellite sat;
  sat.prn = 0;
  sat.chips = chb::gen::SigGen::l5_code(prn, pilot);
  sat.secondary = chb::gen::SigGen::nh_code(pilot);
  sat.chip_hz = chb::gen::kL5ChipHz;
  sat.carrier_hz = chb::gen::kL5Hz;
  sat.code_phase =
      double(env.rand(chb::kL5Length * 64)) / 64.0 + chb::kL5Length * 20.0 * double(1 + env.rand(4));
  sat.carr_phase = double(env.rand(1000)) / 1000.0;
  sat.doppler_hz = doppler;
  sat.cn0_dbhz = cn0;
  if (!pilot) {
    sat.bit_periods = 10;
    for (int k = 0; k < 64; k++) sat.data.push_back(uint8_t(env.rand(2)));
  }
  return sat;
}

// A random 10,230-chip memory code on the L5 carrier
inline chb::gen::Satellite l5_memory_sat(Env& env, double cn0, double doppler)
{
  chb::gen::Satellite sat = l5_sat(env, 1, true, cn0, doppler);
  sat.chips = chb::gen::SigGen::random_code(chb::kL5Length, env.rand(1u << 30) + 1);
  sat.secondary.clear();
  return sat;
}

// Length of a run in samples: the option if given, else the test's default.
inline uint64_t run_samples(Env& env, double default_ms)
{
  double ms = env.options().length_ms > 0 ? env.options().length_ms : default_ms;
  return uint64_t(ms * 1e-3 * 1e12 / double(env.options().clocks.smp_ps));
}

// Sub-sample step of the time base: core period over sample period
inline void program_sub_step(Env& env)
{
  const ClockConfig& clocks = env.sim().clocks();
  env.wr(CHB_TIME_SUB_STEP, uint32_t(std::llround(std::ldexp(double(clocks.core_ps) / double(clocks.smp_ps), 32))));
}

// Measurement epochs every period_ms milliseconds of the sample clock in use
inline chb::EpochConfig epochs_every(Env& env, uint64_t first, double period_ms)
{
  double per_epoch = 1e9 / double(env.options().clocks.smp_ps) * period_ms;
  chb::EpochConfig cfg;
  cfg.first = first;
  cfg.per_int = uint32_t(per_epoch);
  cfg.den = 1000;
  cfg.num = uint32_t((per_epoch - double(cfg.per_int)) * 1000.0);
  return cfg;
}

inline chb::EpochConfig epochs_1ms(Env& env, uint64_t first) { return epochs_every(env, first, 1.0); }

// Start one channel at a sample, with the model held there until it is judged. On the
// wide stream (stream 2) the sample is a wide sample and sat a satellite of bench.wide.
inline uint32_t start_channel(Bench& bench, int ch, size_t sat, uint64_t sample, uint32_t int_len,
                              uint32_t stream = 0)
{
  chb::Command cmd = bench.start_for(ch, sat, sample, int_len, stream);
  uint64_t held = bench.hold_point(cmd);
  bench.hold(held);
  uint32_t outcome = bench.command(cmd);
  bench.release(held);
  return outcome;
}

inline uint32_t issue(Bench& bench, const chb::Command& cmd, uint32_t* discarded = nullptr)
{
  uint64_t held = bench.hold_point(cmd);
  bench.hold(held);
  uint32_t outcome = bench.command(cmd, discarded);
  bench.release(held);
  return outcome;
}

// Cancel of the pending start or stop of a channel
// The payload registers of a start, written without issuing it
inline void load_start(Env& env, const chb::Command& cmd)
{
  CmdPayload payload;
  payload.idx = env.index_in(cmd.stream, cmd.idx);
  payload.carr_phase = cmd.carr_phase;
  payload.carr_rate = cmd.carr_rate;
  payload.code_phase_frac = uint32_t(cmd.code_phase);
  payload.code_phase_int = uint32_t(cmd.code_phase >> 32);
  payload.code_rate = cmd.code_rate;
  payload.code_len = cmd.code_len;
  payload.stream = cmd.stream;
  payload.int_len = cmd.int_len;
  env.load_payload(payload);
}

inline chb::Command cancel_command(int ch)
{
  chb::Command cmd;
  cmd.op = chb::kOpCancel;
  cmd.channel = ch;
  return cmd;
}

// Rates near the satellite's, so that the correlators still see it.
inline chb::Command jittered_update(Bench& bench, int ch, size_t sat, uint64_t sample)
{
  chb::Command cmd = bench.update_for(ch, sat, sample);
  cmd.carr_rate += int32_t(bench.env.rand(2001)) - 1000;
  cmd.code_rate += uint32_t(bench.env.rand(64));
  return cmd;
}

inline unsigned ch_state(Env& env, int ch)
{
  return env.rd(chb_ch_reg(ch, CHB_CH_STATUS)) & CHB_CH_STATUS_STATE_MASK;
}

// MEASUREMENT EPOCHS
inline uint64_t epoch_done(Env& env) { return env.sample_of(env.rd48(CHB_TIME_EPOCH_DONE_LO, CHB_TIME_EPOCH_DONE_HI)); }

inline unsigned epochs_open(Env& env)
{
  return CHB_FIELD_GET(env.rd(CHB_TIME_STATUS), CHB_TIME_STATUS_OPEN_SHIFT, CHB_TIME_STATUS_OPEN_MASK);
}

inline uint32_t meas_overruns(Env& env) { return env.rd(CHB_TIME_STATUS) & CHB_TIME_STATUS_MEAS_OVERRUNS_MASK; }

struct EpochState {
  bool valid;     // an epoch has completed in this run
  uint64_t done;  // the last one
  unsigned open;
  uint32_t overruns;
};

// Read until no epoch completes between the two reads of TIME_EPOCH_DONE
inline EpochState read_epoch_state(Env& env)
{
  for (;;) {
    uint64_t before = epoch_done(env);
    uint32_t status = env.rd(CHB_TIME_STATUS);
    if (epoch_done(env) == before)
      return {!(status & CHB_TIME_STATUS_NO_EPOCH), before,
              CHB_FIELD_GET(status, CHB_TIME_STATUS_OPEN_SHIFT, CHB_TIME_STATUS_OPEN_MASK),
              status & CHB_TIME_STATUS_MEAS_OVERRUNS_MASK};
  }
}

inline void expect_outcome(Env& env, uint32_t seen, uint32_t want, const char* what)
{
  env.check(seen == want, strf("%s: outcome %u (%s), expected %u (%s)", what, seen, chb::outcome_name(seen), want,
                               chb::outcome_name(want)));
}

}  // namespace tb
