#include "tb_axil.h"

namespace tb {

AxilDriver::AxilDriver(Sim& sim, uint64_t seed) : sim_(sim), rng_(seed)
{
  auto& top = sim_.top();
  top.i_axil_awvalid = 0;
  top.i_axil_wvalid = 0;
  top.i_axil_arvalid = 0;
  top.i_axil_bready = 0;
  top.i_axil_rready = 0;
  top.i_axil_awprot = 0;
  top.i_axil_arprot = 0;
  top.i_axil_wstrb = 0xF;
}

void AxilDriver::begin_write(uint32_t addr, uint32_t data, bool no_delay)
{
  if (busy()) throw Fatal("AXI4-Lite driver busy");
  auto& top = sim_.top();
  state_ = State::write;
  addr_ = addr;
  wdata_ = data;
  addr_done_ = data_done_ = false;
  // address bits 1:0 are ignored by the slave
  top.i_axil_awaddr = addr | unsigned(rng_() % 4 == 0 ? rng_() % 4 : 0);
  top.i_axil_wdata = data;
  // partial strobes are legal and must act as all ones
  top.i_axil_wstrb = (rng_() % 8 == 0) ? unsigned(rng_() % 16) : 0xFu;
  top.i_axil_awvalid = no_delay || !stall();
  top.i_axil_wvalid = no_delay || !stall();
  top.i_axil_bready = no_delay || !stall();
  top.eval();
}

void AxilDriver::begin_read(uint32_t addr, bool no_delay)
{
  if (busy()) throw Fatal("AXI4-Lite driver busy");
  auto& top = sim_.top();
  state_ = State::read;
  addr_ = addr;
  addr_done_ = data_done_ = false;
  top.i_axil_araddr = addr | unsigned(rng_() % 4 == 0 ? rng_() % 4 : 0);
  top.i_axil_arvalid = no_delay || !stall();
  top.i_axil_rready = no_delay || !stall();
  top.eval();
}

void AxilDriver::abandon()
{
  auto& top = sim_.top();
  state_ = State::idle;
  top.i_axil_awvalid = 0;
  top.i_axil_wvalid = 0;
  top.i_axil_arvalid = 0;
  top.i_axil_bready = 0;
  top.i_axil_rready = 0;
}

void AxilDriver::pre_core()
{
  auto& top = sim_.top();
  aw_fire_ = top.i_axil_awvalid && top.o_axil_awready;
  w_fire_ = top.i_axil_wvalid && top.o_axil_wready;
  ar_fire_ = top.i_axil_arvalid && top.o_axil_arready;
  b_fire_ = top.o_axil_bvalid && top.i_axil_bready;
  r_fire_ = top.o_axil_rvalid && top.i_axil_rready;
  b_resp_ = top.o_axil_bresp;
  r_resp_ = top.o_axil_rresp;
  r_seen_ = top.o_axil_rdata;

  // Outputs are defined once the synchronous reset has been sampled
  bool in_reset = !top.i_core_rst_n;
  bool settled = in_reset && reset_edges_ > 0;
  reset_edges_ = in_reset ? reset_edges_ + 1 : 0;
  if (in_reset) {
    if (settled && (top.o_axil_awready || top.o_axil_wready || top.o_axil_arready || top.o_axil_bvalid ||
        top.o_axil_rvalid))
      throw Fatal("AXI4-Lite slave active during core reset");
    aw_fire_ = w_fire_ = ar_fire_ = b_fire_ = r_fire_ = false;
    return;
  }
  if (b_fire_ && !(state_ == State::write && addr_done_ && data_done_))
    throw Fatal("AXI4-Lite write response without a complete write");
  if (r_fire_ && !(state_ == State::read && addr_done_))
    throw Fatal("AXI4-Lite read data without a read");
}

void AxilDriver::post_core()
{
  auto& top = sim_.top();
  if (state_ == State::write) {
    if (aw_fire_) {
      addr_done_ = true;
      accept_cycle_ = sim_.core_cycle();
    }
    if (w_fire_) data_done_ = true;
    if (b_fire_) {
      if (b_resp_ != 0) throw Fatal(strf("AXI4-Lite BRESP %u at 0x%05x", b_resp_, addr_));
      state_ = State::idle;
      accesses_++;
      top.i_axil_bready = 0;
      return;
    }
    top.i_axil_awvalid = !addr_done_ && (top.i_axil_awvalid || !stall());
    top.i_axil_wvalid = !data_done_ && (top.i_axil_wvalid || !stall());
    top.i_axil_bready = !stall();
  } else if (state_ == State::read) {
    if (ar_fire_) {
      addr_done_ = true;
      accept_cycle_ = sim_.core_cycle();
    }
    if (r_fire_) {
      if (r_resp_ != 0) throw Fatal(strf("AXI4-Lite RRESP %u at 0x%05x", r_resp_, addr_));
      rdata_ = r_seen_;
      state_ = State::idle;
      accesses_++;
      top.i_axil_rready = 0;
      return;
    }
    top.i_axil_arvalid = !addr_done_ && (top.i_axil_arvalid || !stall());
    top.i_axil_rready = !stall();
  }
}

void AxilDriver::wait_done(const char* what)
{
  sim_.wait_until([this] { return !busy(); }, 20000, what);
}

uint32_t AxilDriver::read(uint32_t addr)
{
  begin_read(addr);
  wait_done("AXI4-Lite read");
  return rdata_;
}

void AxilDriver::write(uint32_t addr, uint32_t data)
{
  begin_write(addr, data);
  wait_done("AXI4-Lite write");
}

}  // namespace tb
