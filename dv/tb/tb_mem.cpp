#include "tb_mem.h"

namespace tb {

namespace {
constexpr uint64_t PAGE_WORDS = 512;
constexpr uint64_t UNWRITTEN = 0xA5A5A5A5A5A5A5A5ull;
}  // namespace

AxiMem::AxiMem(Sim& sim, uint64_t seed) : sim_(sim), rng_(seed)
{
  auto& top = sim_.top();
  top.i_axi_awready = 0;
  top.i_axi_wready = 0;
  top.i_axi_bvalid = 0;
  top.i_axi_bid = 0;
  top.i_axi_bresp = 0;
}

uint64_t AxiMem::read64(uint64_t addr) const
{
  auto page = pages_.find(addr >> 12);
  if (page == pages_.end()) return UNWRITTEN;
  return page->second[(addr >> 3) % PAGE_WORDS];
}

void AxiMem::write64(uint64_t addr, uint64_t value)
{
  auto& page = pages_[addr >> 12];
  if (page.empty()) page.assign(PAGE_WORDS, UNWRITTEN);
  page[(addr >> 3) % PAGE_WORDS] = value;
}

void AxiMem::reset()
{
  aw_.clear();
  w_done_.clear();
  w_cur_.clear();
  w_open_ = false;
  bresp_.clear();
  aw_wait_ = w_wait_ = false;
  auto& top = sim_.top();
  top.i_axi_awready = 0;
  top.i_axi_wready = 0;
  top.i_axi_bvalid = 0;
}

void AxiMem::pre_core()
{
  auto& top = sim_.top();
  bool in_reset = !top.i_core_rst_n;
  bool settled = in_reset && reset_edges_ > 0;
  reset_edges_ = in_reset ? reset_edges_ + 1 : 0;
  if (in_reset) {
    if (settled && (top.o_axi_awvalid || top.o_axi_wvalid)) throw Fatal("AXI4 master active during core reset");
    aw_fire_ = w_fire_ = b_fire_ = false;
    return;
  }

  // Payload stability while valid waits for ready
  if (aw_wait_ && (!top.o_axi_awvalid || top.o_axi_awaddr != aw_addr_ || top.o_axi_awlen != aw_len_))
    throw Fatal("AXI4 AW changed or dropped before awready");
  if (w_wait_ && (!top.o_axi_wvalid || top.o_axi_wdata != w_data_ || bool(top.o_axi_wlast) != w_last_))
    throw Fatal("AXI4 W changed or dropped before wready");

  aw_fire_ = top.o_axi_awvalid && top.i_axi_awready;
  w_fire_ = top.o_axi_wvalid && top.i_axi_wready;
  b_fire_ = top.i_axi_bvalid && top.o_axi_bready;
  aw_wait_ = top.o_axi_awvalid && !top.i_axi_awready;
  w_wait_ = top.o_axi_wvalid && !top.i_axi_wready;
  aw_addr_ = top.o_axi_awaddr;
  aw_len_ = top.o_axi_awlen;
  w_data_ = top.o_axi_wdata;
  w_last_ = top.o_axi_wlast;

  if (aw_fire_) {
    unsigned beats = aw_len_ + 1;
    if (top.o_axi_awid != 0 || top.o_axi_awsize != 3 || top.o_axi_awburst != 1 ||
        top.o_axi_awcache != 3 || top.o_axi_awprot != 0)
      throw Fatal(strf("AXI4 AW attributes id %u size %u burst %u cache %u prot %u", unsigned(top.o_axi_awid),
                       unsigned(top.o_axi_awsize), unsigned(top.o_axi_awburst),
                       unsigned(top.o_axi_awcache), unsigned(top.o_axi_awprot)));
    if (beats > 16) throw Fatal(strf("AXI4 burst of %u beats", beats));
    if (aw_addr_ & 7) throw Fatal(strf("AXI4 unaligned address 0x%010llx", (unsigned long long)aw_addr_));
    if ((aw_addr_ >> 12) != ((aw_addr_ + 8 * beats - 1) >> 12))
      throw Fatal(strf("AXI4 burst at 0x%010llx of %u beats crosses 4 KiB", (unsigned long long)aw_addr_, beats));
    aw_.push_back(Aw{aw_addr_, beats});
  }
  if (w_fire_) {
    if (top.o_axi_wstrb != 0xFF) throw Fatal("AXI4 wstrb not all ones");
    w_open_ = true;
    w_cur_.push_back(w_data_);
    beats_++;
    if (w_last_) {
      w_done_.push_back(std::move(w_cur_));
      w_cur_.clear();
      w_open_ = false;
    }
  }
  if (b_fire_) bresp_.pop_front();
}

void AxiMem::complete()
{
  // A W burst whose length disagrees with its AW is caught here; an early
  // W burst is held until its AW arrives.
  while (!aw_.empty() && !w_done_.empty()) {
    Aw aw = aw_.front();
    std::vector<uint64_t> data = std::move(w_done_.front());
    aw_.pop_front();
    w_done_.pop_front();
    if (data.size() != aw.beats)
      throw Fatal(strf("AXI4 burst at 0x%010llx: awlen+1 = %u but wlast after %zu beats",
                       (unsigned long long)aw.addr, aw.beats, data.size()));
    Burst burst;
    burst.number = bursts_++;
    burst.addr = aw.addr;
    burst.beats = aw.beats;
    burst.data = std::move(data);
    burst.resp = inject ? inject(burst) : RESP_OKAY;
    if (burst.resp == RESP_OKAY) {
      for (unsigned k = 0; k < burst.beats; k++) write64(burst.addr + 8 * k, burst.data[k]);
    } else {
      errors_++;
      // A failed burst leaves junk behind to expose a reader that trusts it
      for (unsigned k = 0; k < burst.beats; k++) write64(burst.addr + 8 * k, 0xDEADDEAD00000000ull | k);
    }
    if (observe) observe(burst);
    bresp_.push_back(Bresp{burst.resp, sim_.core_cycle() + 1 + rng_() % 4});
  }
  if (!w_open_ && w_cur_.empty() && w_done_.size() > 64) throw Fatal("AXI4 W bursts without AW");
}

void AxiMem::post_core()
{
  auto& top = sim_.top();
  if (!top.i_core_rst_n) {
    reset();
    return;
  }
  // W data beyond its address is not a protocol error, but a W stream that
  // runs far ahead of AW indicates a lost address.
  if (aw_fire_ || w_fire_) complete();

  top.i_axi_awready = !stall(stall_aw_) && aw_.size() < 8;
  top.i_axi_wready = !stall(stall_w_);
  bool b_ready = !bresp_.empty() && bresp_.front().ready_cycle <= sim_.core_cycle();
  if (top.i_axi_bvalid && !b_fire_) {
    // hold a presented response until it is taken
  } else {
    top.i_axi_bvalid = b_ready && !stall(stall_b_);
  }
  top.i_axi_bresp = top.i_axi_bvalid ? bresp_.front().resp : 0;
  top.i_axi_bid = 0;
}

}  // namespace tb
