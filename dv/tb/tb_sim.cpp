#include "tb_sim.h"

#include <cstdarg>
#include <cstdio>

namespace tb {

std::string strf(const char* fmt, ...)
{
  char buffer[1024];
  va_list args;
  va_start(args, fmt);
  vsnprintf(buffer, sizeof buffer, fmt, args);
  va_end(args);
  return buffer;
}

Sim::Sim(const ClockConfig& clocks, uint64_t seed, const std::vector<std::string>& plusargs)
    : clocks_(clocks), context_(new VerilatedContext)
{
  if (clocks_.core_ps < 2 || clocks_.smp_ps < 2 || (clocks_.core_ps & 1) || (clocks_.smp_ps & 1))
    throw Fatal("clock periods must be even and at least 2 ps");

  // Random initial state of every register and memory, drawn from the seed
  std::vector<std::string> args = {"tb_top", "+verilator+rand+reset+2",
                                   strf("+verilator+seed+%u", unsigned(seed % 0x7FFFFFFFu) + 1u)};
  args.insert(args.end(), plusargs.begin(), plusargs.end());
  std::vector<const char*> argv;
  for (const auto& arg : args) argv.push_back(arg.c_str());
  context_->commandArgs(int(argv.size()), argv.data());
  context_->fatalOnError(false);
  top_.reset(new Vchb_top(context_.get(), "top"));

  top_->i_core_clk = 0;
  top_->i_smp_clk = 0;
  top_->i_core_rst_n = 0;
  top_->i_smp_rst_n = 0;
  top_->i_time_mark = 0;
  top_->eval();

  core_next_ps_ = clocks_.core_ps;
  smp_next_ps_ = clocks_.smp_phase_ps + clocks_.smp_ps;
}

Sim::~Sim() { finish(); }

void Sim::finish()
{
  if (top_) {
    top_->final();
    top_.reset();
  }
}

void Sim::at(uint64_t time_ps, std::function<void()> action)
{
  if (time_ps < now_ps_) time_ps = now_ps_;
  timed_.push(Timed{time_ps, timed_order_++, std::move(action)});
}

void Sim::advance()
{
  uint64_t edge = std::min(core_next_ps_, smp_next_ps_);

  // Asynchronous events strictly before the next clock edge
  if (!timed_.empty() && timed_.top().time_ps < edge) {
    Timed event = timed_.top();
    timed_.pop();
    now_ps_ = event.time_ps;
    context_->time(now_ps_);
    event.action();
    top_->eval();
    return;
  }

  now_ps_ = edge;
  context_->time(now_ps_);
  bool core_edge = core_next_ps_ == edge;
  bool smp_edge = smp_next_ps_ == edge;
  bool core_rise = core_edge && !core_level_;
  bool smp_rise = smp_edge && !smp_level_;

  // Sample what the design sees at this edge
  if (core_rise)
    for (Agent* agent : agents_) agent->pre_core();
  if (smp_rise)
    for (Agent* agent : agents_) agent->pre_smp();

  if (core_edge) {
    core_level_ = !core_level_;
    top_->i_core_clk = core_level_;
    core_next_ps_ += clocks_.core_ps / 2;
  }
  if (smp_edge) {
    smp_level_ = !smp_level_;
    top_->i_smp_clk = smp_level_;
    smp_next_ps_ += clocks_.smp_ps / 2;
  }
  top_->eval();

  // Drive the inputs for the next edge
  if (core_rise) {
    core_cycle_++;
    last_core_edge_ps_ = edge;
    for (Agent* agent : agents_) agent->post_core();
  }
  if (smp_rise) {
    smp_edges_++;
    last_smp_edge_ps_ = edge;
    for (Agent* agent : agents_) agent->post_smp();
  }
  if (core_rise || smp_rise) top_->eval();

  if (core_rise && watchdog_limit_ && core_cycle_ - watchdog_mark_ > watchdog_limit_)
    throw Fatal(strf("watchdog: no progress for %llu core cycles", (unsigned long long)watchdog_limit_));
  if (context_->gotError()) throw Fatal("simulation error (assertion or $error)");
  if (context_->gotFinish()) throw Fatal("unexpected $finish");
}

void Sim::step()
{
  uint64_t cycle = core_cycle_;
  while (core_cycle_ == cycle) advance();
}

void Sim::cycles(uint64_t n)
{
  for (uint64_t k = 0; k < n; k++) step();
}

void Sim::wait_until(const std::function<bool()>& pred, uint64_t limit, const std::string& what)
{
  uint64_t start = core_cycle_;
  while (!pred()) {
    if (limit && core_cycle_ - start > limit)
      throw Fatal(strf("timeout after %llu core cycles waiting for %s", (unsigned long long)limit,
                       what.c_str()));
    step();
  }
}

}  // namespace tb
