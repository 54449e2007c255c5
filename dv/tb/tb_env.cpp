#include "tb_env.h"

#include <cstdio>
#include <cstdlib>

namespace tb {

std::vector<TestCase>& registry()
{
  static std::vector<TestCase> tests;
  return tests;
}

Env::Env(const Options& options) : options_(options), rng_(options.seed)
{
  const std::string key = "+chb_index_start=";
  for (const std::string& arg : options_.plusargs) {
    if (arg.compare(0, key.size(), key) != 0) continue;
    char* end = nullptr;
    first_index_ = std::strtoull(arg.c_str() + key.size(), &end, 10);
    if (!end || *end || first_index_ % 16 || first_index_ > chb::kIndexMask)
      throw Fatal(strf("%s: a multiple of 16 below 2^48 is needed", arg.c_str()));
  }
  sim_.reset(new Sim(options_.clocks, options_.seed, options_.plusargs));
  axil_.reset(new AxilDriver(*sim_, rng_()));
  mem_.reset(new AxiMem(*sim_, rng_()));
  samples_.reset(new SampleDriver(*sim_, rng_()));
  pps_.reset(new PpsMonitor(*sim_));
  sim_->add(axil_.get());
  sim_->add(mem_.get());
  sim_->add(samples_.get());
  sim_->add(pps_.get());
  trk_.reset(new RingReader(*axil_, *mem_, CHB_RING_TRK, "tracking ring"));
  meas_.reset(new RingReader(*axil_, *mem_, CHB_RING_MEAS, "measurement ring"));
  if (!options_.backpressure) {
    mem_->set_backpressure(0, 0, 0);
    axil_->set_stall(0);
  }
}

Env::~Env() = default;

uint64_t Env::sample_of(uint64_t index)
{
  uint64_t taken = samples_->taken();
  return taken + uint64_t(chb::index_diff(index, index_of(taken)));
}

uint64_t Env::wide_sample_of(uint64_t index)
{
  uint64_t taken = 2 * samples_->taken();
  return taken + uint64_t(chb::index_diff(index, wide_index_of(taken)));
}

uint64_t Env::rd48(uint32_t lo, uint32_t hi)
{
  uint32_t low = rd(lo);
  uint32_t high = rd(hi);
  return (uint64_t(high & 0xFFFF) << 32) | low;
}

void Env::reset_all(unsigned cycles)
{
  auto& t = top();
  t.i_core_rst_n = 0;
  samples_->set_reset(true);
  axil_->abandon();
  mem_->reset();
  // Both domains must see their reset at several edges, whatever the clocks
  uint64_t smp_start = sim_->smp_edges();
  sim_->cycles(cycles);
  while (sim_->smp_edges() < smp_start + 4) sim_->step();
  t.i_smp_rst_n = 1;
  release_core_reset();
  sim_->kick();
}

void Env::release_core_reset()
{
  top().i_core_rst_n = 1;
  top().eval();
  sim_->step();
}

void Env::setup_rings(unsigned trk_log2, unsigned meas_log2)
{
  // Rings sit in separate 16 MiB windows above 4 GiB to exercise the upper address bits
  uint64_t trk_base = 0x1'0000'0000ull + (rand(256) << 24);
  uint64_t meas_base = trk_base + (1ull << 24);
  trk_->configure(trk_base, trk_log2, 1u << (trk_log2 - 1));
  meas_->configure(meas_base, meas_log2, 1u << (meas_log2 - 1));
  trk_->enable(true);
  meas_->enable(true);
}

void Env::fe_start(uint32_t ctrl_mode)
{
  sim_->wait_until([&] { return (rd(CHB_FE_STATUS) & CHB_FE_STATUS_READY) != 0; }, 20000, "FE_STATUS.ready");
  wr(CHB_FE_CTRL, CHB_FE_CTRL_ENABLE | ctrl_mode);
  sim_->wait_until([&] { return (rd(CHB_STATUS) & CHB_STATUS_TIME_VALID) != 0; }, 20000, "STATUS.time_valid");
}

void Env::fe_stop()
{
  wr(CHB_FE_CTRL, 0);
}

void Env::load_payload(const CmdPayload& p)
{
  wr(CHB_CMD_IDX_LO, uint32_t(p.idx));
  wr(CHB_CMD_IDX_HI, uint32_t(p.idx >> 32) & 0xFFFF);
  wr(CHB_CMD_CARR_PHASE, p.carr_phase);
  wr(CHB_CMD_CARR_RATE, uint32_t(p.carr_rate));
  wr(CHB_CMD_CODE_PHASE_FRAC, p.code_phase_frac);
  wr(CHB_CMD_CODE_PHASE_INT, (p.code_phase_int & CHB_CMD_CODE_PHASE_INT_MASK) |
                                 ((p.sec_idx & CHB_CMD_SEC_IDX_MASK) << CHB_CMD_SEC_IDX_SHIFT));
  wr(CHB_CMD_CODE_RATE, p.code_rate);
  wr(CHB_CMD_CODE, chb_cmd_code(p.code_len, p.stream & 1, p.sec_len) |
                       (((p.stream >> 1) & 1) << wide_reg::kCmdStreamHiShift));
  wr(CHB_CMD_INT, (p.int_len & CHB_CMD_INT_LEN_MASK) | (p.set_int ? CHB_CMD_INT_SET : 0) |
                      (p.restart ? CHB_CMD_INT_RESTART : 0));
}

CmdResult Env::issue(unsigned chan, unsigned op)
{
  wr(CHB_CMD_ISSUE, chb_cmd_issue(chan, op));
  uint32_t word = rd(CHB_CMD_RESULT);
  CmdResult result;
  result.code = CHB_FIELD_GET(word, CHB_CMD_RESULT_CODE_SHIFT, CHB_CMD_RESULT_CODE_MASK);
  result.discarded = CHB_FIELD_GET(word, CHB_CMD_RESULT_DISCARD_SHIFT, CHB_CMD_RESULT_DISCARD_MASK);
  result.chan = CHB_FIELD_GET(word, CHB_CMD_RESULT_CHAN_SHIFT, CHB_CMD_RESULT_CHAN_MASK);
  result.op = CHB_FIELD_GET(word, CHB_CMD_RESULT_OP_SHIFT, CHB_CMD_RESULT_OP_MASK);
  result.valid = (word & CHB_CMD_RESULT_VALID) != 0;
  check(result.valid && result.chan == chan && result.op == op,
        strf("CMD_RESULT 0x%08x does not describe channel %u op %u", word, chan, op));
  return result;
}

void Env::run_to_sample(uint64_t index)
{
  uint64_t next_poll = sim_->core_cycle() + 2000;
  while (!samples_->running() || samples_->taken() < index) {
    sim_->step();
    if (sim_->core_cycle() >= next_poll) {
      service();
      next_poll = sim_->core_cycle() + 2000;
    }
  }
}

void Env::run_cycles(uint64_t cycles)
{
  uint64_t end = sim_->core_cycle() + cycles;
  uint64_t next_poll = sim_->core_cycle() + 2000;
  while (sim_->core_cycle() < end) {
    sim_->step();
    if (sim_->core_cycle() >= next_poll) {
      service();
      next_poll = sim_->core_cycle() + 2000;
    }
  }
}

void Env::service()
{
  trk_->poll();
  meas_->poll();
  collect_ring_errors();
}

void Env::collect_ring_errors()
{
  for (RingReader* ring : {trk_.get(), meas_.get()}) {
    for (const auto& text : ring->errors()) check(false, text);
    ring->errors().clear();
  }
}

void Env::check(bool ok, const std::string& text)
{
  if (ok) return;
  failures_++;
  if (messages_.size() < 50) messages_.push_back(text);
  if (options_.verbose || failures_ <= 20)
    std::printf("  ERROR @%llu ps: %s\n", (unsigned long long)sim_->now_ps(), text.c_str());
}

void Env::note(const std::string& text)
{
  std::printf("  %s\n", text.c_str());
}

}  // namespace tb
