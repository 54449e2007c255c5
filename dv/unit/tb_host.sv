`timescale 1ns / 1ps

module tb;
  import chb_pkg::*;

  localparam int unsigned SEED = 32'h51C0_0A11;
  localparam int WATCHDOG = 3_000_000;
  localparam logic [AXI_AW-1:0] TRK_BASE = 40'h01_0000_0A48;  // not page aligned
  localparam logic [AXI_AW-1:0] MEAS_BASE = 40'h02_0000_0F40;
  localparam int TRK_LOG2 = 12;
  localparam int MEAS_LOG2 = 13;
  localparam int DUMP_DEPTH = 64;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [1:0] DECERR = 2'b11;
  localparam logic [31:0] RING_IDLE = 32'h8;  // RING_STATUS.idle

  // sources
  localparam int SRC_DUMP = 0;
  localparam int SRC_LOOP = 1;
  localparam int SRC_TIME = 2;
  localparam int SRC_ACQ = 3;

  // CLOCK, RESET, RANDOM
  logic clk = 1'b0;
  logic rst_n;
  always #1.25 clk = ~clk;

  int unsigned rnd_state = SEED;
  function automatic int unsigned rnd();
    rnd_state ^= rnd_state << 13;
    rnd_state ^= rnd_state >> 17;
    rnd_state ^= rnd_state << 5;
    return rnd_state;
  endfunction

  longint cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog expired");
  end

  int errors = 0;
  task automatic fail(input string msg);
    errors++;
    $error("%0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // DUT
  logic axil_awvalid, axil_awready, axil_wvalid, axil_wready, axil_bvalid, axil_bready;
  logic axil_arvalid, axil_arready, axil_rvalid, axil_rready;
  logic [AXIL_AW-1:0] axil_awaddr, axil_araddr;
  logic [31:0] axil_wdata, axil_rdata;
  logic [1:0] axil_bresp, axil_rresp;
  logic axi_awvalid, axi_awready, axi_wvalid, axi_wready, axi_wlast, axi_bvalid, axi_bready;
  logic [AXI_IDW-1:0] axi_awid;
  logic [AXI_AW-1:0] axi_awaddr;
  logic [7:0] axi_awlen;
  logic [2:0] axi_awsize, axi_awprot;
  logic [1:0] axi_awburst, axi_bresp;
  logic [3:0] axi_awcache;
  logic [AXI_DW-1:0] axi_wdata;
  logic [7:0] axi_wstrb;
  logic irq;
  reg_req_t unit_req[7];
  reg_rsp_t unit_rsp[7];
  logic dump_vld;
  dump_t dump;
  logic [6:0] dump_free;
  rec_word_t src_rec[1:3];
  logic src_ready[1:3];
  logic [IRQ_W-1:0] irq_evt;

  chb_host #(
      .NUM_STREAMS(2),
      .HAS_ITF(1),
      .HAS_LOOP(1),
      .HAS_WIDE(1),
      .DUMP_DEPTH(DUMP_DEPTH)
  ) dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_axil_awvalid(axil_awvalid),
      .o_axil_awready(axil_awready),
      .i_axil_awaddr(axil_awaddr),
      .i_axil_awprot(3'b000),
      .i_axil_wvalid(axil_wvalid),
      .o_axil_wready(axil_wready),
      .i_axil_wdata(axil_wdata),
      .i_axil_wstrb(4'hF),
      .o_axil_bvalid(axil_bvalid),
      .i_axil_bready(axil_bready),
      .o_axil_bresp(axil_bresp),
      .i_axil_arvalid(axil_arvalid),
      .o_axil_arready(axil_arready),
      .i_axil_araddr(axil_araddr),
      .i_axil_arprot(3'b000),
      .o_axil_rvalid(axil_rvalid),
      .i_axil_rready(axil_rready),
      .o_axil_rdata(axil_rdata),
      .o_axil_rresp(axil_rresp),
      .o_axi_awvalid(axi_awvalid),
      .i_axi_awready(axi_awready),
      .o_axi_awid(axi_awid),
      .o_axi_awaddr(axi_awaddr),
      .o_axi_awlen(axi_awlen),
      .o_axi_awsize(axi_awsize),
      .o_axi_awburst(axi_awburst),
      .o_axi_awcache(axi_awcache),
      .o_axi_awprot(axi_awprot),
      .o_axi_wvalid(axi_wvalid),
      .i_axi_wready(axi_wready),
      .o_axi_wdata(axi_wdata),
      .o_axi_wstrb(axi_wstrb),
      .o_axi_wlast(axi_wlast),
      .i_axi_bvalid(axi_bvalid),
      .o_axi_bready(axi_bready),
      .i_axi_bid(4'h0),
      .i_axi_bresp(axi_bresp),
      .o_irq(irq),
      .o_reg_fe(unit_req[0]),
      .i_reg_fe(unit_rsp[0]),
      .o_reg_itf(unit_req[1]),
      .i_reg_itf(unit_rsp[1]),
      .o_reg_time(unit_req[2]),
      .i_reg_time(unit_rsp[2]),
      .o_reg_sched(unit_req[3]),
      .i_reg_sched(unit_rsp[3]),
      .o_reg_code(unit_req[4]),
      .i_reg_code(unit_rsp[4]),
      .o_reg_acq(unit_req[5]),
      .i_reg_acq(unit_rsp[5]),
      .o_reg_loop(unit_req[6]),
      .i_reg_loop(unit_rsp[6]),
      .i_dump_vld(dump_vld),
      .i_dump(dump),
      .i_dump_loop(dump_loop),
      .o_dump_free(dump_free),
      .i_loop_rec(src_rec[1]),
      .o_loop_rec_ready(src_ready[1]),
      .i_time_rec(src_rec[2]),
      .o_time_rec_ready(src_ready[2]),
      .i_acq_rec(src_rec[3]),
      .o_acq_rec_ready(src_ready[3]),
      .i_irq_evt(irq_evt),
      .i_time_valid(1'b1),
      .i_fe_running(1'b0),
      .i_fe_ready(1'b1)
  );

  // UNIT STUBS
  // Each unit answers after a unit-dependent delay with a signature of its own and the address.
  for (genvar u = 0; u < 7; u++) begin : g_unit
    int delay;
    always @(posedge clk) begin
      unit_rsp[u] <= '0;
      if (!rst_n) begin
        delay <= 0;
      end else if (unit_req[u].vld) begin
        delay <= u + 1;
      end else if (delay != 0) begin
        delay <= delay - 1;
        if (delay == 1) begin
          unit_rsp[u].vld   <= 1'b1;
          unit_rsp[u].rdata <= {8'hA0 + 8'(u), 7'h0, unit_req_addr[u]};
        end
      end
    end
  end
  logic [AXIL_AW-1:0] unit_req_addr[7];
  for (genvar u = 0; u < 7; u++) begin : g_unit_addr
    always @(posedge clk) if (unit_req[u].vld) unit_req_addr[u] <= unit_req[u].addr;
  end

  // REGISTERED HANDSHAKE OUTPUTS
  // Every valid and ready output changes only at a rising clock edge, whatever the reset and the
  // bus inputs do in between.
  realtime edge_time = 0;
  always @(posedge clk) edge_time = $realtime;

  always @(axil_awready or axil_wready or axil_arready or axil_bvalid or axil_rvalid or
           axi_awvalid or axi_wvalid or axi_bready) begin
    if ($realtime > 0 && $realtime != edge_time)
      fail($sformatf("handshake output changed at %0t, between clock edges", $realtime));
  end

  // AXI4-LITE DRIVER
  task automatic axil_write(input logic [AXIL_AW-1:0] addr, input logic [31:0] data);
    fork
      begin
        repeat (rnd() % 3) @(posedge clk);
        axil_awvalid <= 1'b1;
        axil_awaddr  <= addr;
        do @(posedge clk); while (!axil_awready);
        axil_awvalid <= 1'b0;
      end
      begin
        repeat (rnd() % 3) @(posedge clk);
        axil_wvalid <= 1'b1;
        axil_wdata  <= data;
        do @(posedge clk); while (!axil_wready);
        axil_wvalid <= 1'b0;
      end
    join
    axil_bready <= (rnd() % 2) == 0;
    forever begin
      @(posedge clk);
      if (axil_bvalid && axil_bready) break;
      axil_bready <= 1'b1;
    end
    if (axil_bresp != OKAY) fail("AXI4-Lite write response not OKAY");
    axil_bready <= 1'b0;
  endtask

  task automatic axil_read(input logic [AXIL_AW-1:0] addr, output logic [31:0] data);
    repeat (rnd() % 3) @(posedge clk);
    axil_arvalid <= 1'b1;
    axil_araddr  <= addr;
    do @(posedge clk); while (!axil_arready);
    axil_arvalid <= 1'b0;
    axil_rready  <= (rnd() % 2) == 0;
    forever begin
      @(posedge clk);
      if (axil_rvalid && axil_rready) break;
      axil_rready <= 1'b1;
    end
    if (axil_rresp != OKAY) fail("AXI4-Lite read response not OKAY");
    data = axil_rdata;
    axil_rready <= 1'b0;
  endtask

  task automatic expect_reg(input logic [AXIL_AW-1:0] addr, input logic [31:0] value,
                            input logic [31:0] mask = '1);
    logic [31:0] data;
    axil_read(addr, data);
    if ((data & mask) != (value & mask))
      fail($sformatf("register %05h reads %08h, expected %08h", addr, data, value));
  endtask

  // MEMORY MODEL
  typedef struct {
    logic [AXI_AW-1:0] addr;
    int beats;
  } aw_t;
  typedef struct {
    logic [AXI_DW-1:0] data;
    logic last;
  } w_t;
  typedef struct {
    logic [1:0] resp;
    longint due;
  } b_t;

  logic [AXI_DW-1:0] mem[logic [AXI_AW-4:0]];
  aw_t aw_q[$];
  w_t w_q[$];
  b_t b_q[$];
  int aw_ready_pct = 70;
  int w_ready_pct = 70;
  int b_delay_min = 0;
  int b_delay_max = 12;
  logic [AXI_AW-1:0] victim_addr;
  int victim_count = 0;
  int random_err_permil = 0;
  logic [1:0] victim_resp;
  int bursts_total = 0;
  int bursts_error = 0;
  int aw_outstanding = 0;
  logic [AXI_AW-1:0] aw_log[$];  // burst addresses in order
  bit trk_freed = 0;  // software has taken the tracking ring memory back

  function automatic bit in_ring(input logic [AXI_AW-1:0] addr, input int beats);
    logic [AXI_AW-1:0] last;
    last = addr + AXI_AW'(beats * 8 - 1);
    if (addr >= TRK_BASE && last < TRK_BASE + (1 << TRK_LOG2)) return 1;
    if (addr >= MEAS_BASE && last < MEAS_BASE + (1 << MEAS_LOG2)) return 1;
    return 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      axi_awready <= 1'b0;
      axi_wready  <= 1'b0;
      axi_bvalid  <= 1'b0;
      axi_bresp   <= OKAY;
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      aw_outstanding = 0;
    end else begin
      if (axi_awvalid && axi_awready) begin
        aw_t aw;
        aw.addr  = axi_awaddr;
        aw.beats = int'(axi_awlen) + 1;
        if (axi_awsize != 3'd3 || axi_awburst != 2'b01 || axi_awcache != 4'b0011 ||
            axi_awprot != 3'b000 || axi_awid != '0)
          fail("AW attributes differ from the specification");
        if (aw.beats > 16) fail("burst longer than 16 beats");
        if (int'(aw.addr[11:0]) + aw.beats * 8 > 4096) fail("burst crosses 4 KiB");
        if (aw.addr[2:0] != 3'b000) fail("unaligned burst");
        if (!in_ring(aw.addr, aw.beats)) fail($sformatf("burst outside the rings at %h", aw.addr));
        if (trk_freed && aw.addr >= TRK_BASE && aw.addr < TRK_BASE + (1 << TRK_LOG2))
          fail($sformatf("burst at %h into the tracking ring memory after it was idle", aw.addr));
        aw_q.push_back(aw);
        aw_log.push_back(aw.addr);
        aw_outstanding++;
      end
      if (axi_wvalid && axi_wready) begin
        w_t w;
        if (axi_wstrb != 8'hFF) fail("partial write strobe");
        w.data = axi_wdata;
        w.last = axi_wlast;
        w_q.push_back(w);
      end
      while (aw_q.size() != 0 && w_q.size() >= aw_q[0].beats) begin
        aw_t aw;
        b_t b;
        aw = aw_q.pop_front();
        b.resp = OKAY;
        if (victim_count > 0 && victim_addr >= aw.addr &&
            victim_addr < aw.addr + AXI_AW'(aw.beats * 8)) begin
          b.resp = victim_resp;
          victim_count--;
          bursts_error++;
        end else if (w_q[0].data[7:0] != REC_LOST && int'(rnd() % 1000) < random_err_permil) begin
          // random errors leave markers alone, so no ring freezes
          b.resp = (rnd() % 2) ? SLVERR : DECERR;
          bursts_error++;
        end
        for (int i = 0; i < aw.beats; i++) begin
          w_t w;
          w = w_q.pop_front();
          if (w.last != (i == aw.beats - 1)) fail("wlast not on the last beat");
          if (b.resp == OKAY) mem[(aw.addr>>3)+AXI_AW'(i)] = w.data;
        end
        b.due = cycle + longint'(b_delay_min) + longint'(rnd() % (b_delay_max + 1));
        b_q.push_back(b);
        bursts_total++;
      end
      if (axi_bvalid && axi_bready) begin
        void'(b_q.pop_front());
        aw_outstanding--;
      end
      if (b_q.size() != 0 && b_q[0].due <= cycle && !(axi_bvalid && !axi_bready)) begin
        axi_bvalid <= 1'b1;
        axi_bresp  <= b_q[0].resp;
        if (axi_bvalid && axi_bready && b_q.size() != 0) begin
          axi_bresp <= b_q[0].resp;
        end
      end else if (!(axi_bvalid && !axi_bready)) begin
        axi_bvalid <= 1'b0;
      end
      axi_awready <= int'(rnd() % 100) < aw_ready_pct;
      axi_wready  <= int'(rnd() % 100) < w_ready_pct;
    end
  end

  // RECORD SOURCES
  class record;
    logic [AXI_DW-1:0] w[$];
  endclass

  record exp_q[4][$];
  record src_q[1:3][$];
  int src_pos[1:3];
  dump_t dump_q[$];
  bit dump_loop_q[$];  // the dump is followed by a loop record
  logic dump_loop;
  int src_bubble_pct = 25;

  function automatic logic [AXI_DW-1:0] header(input logic [7:0] rtype, input int len,
                                                input logic [15:0] spec);
    return {spec, 16'h0000, 12'h000, 12'(len), rtype};
  endfunction

  // Dump record as laid out in the interface specification, Memory rings and records
  function automatic record dump_words(input dump_t d);
    record r = new();
    r.w.push_back(header(8'h01, 10, {2'b00, d.head.stream, d.head.restarted, d.head.first, d.head.gen, d.head.chan}));
    r.w.push_back({d.head.seq, d.head.epoch_idx});
    r.w.push_back({17'h0, d.head.int_len, d.head.sec_idx, d.head.kcnt});
    r.w.push_back({d.head.code_rate, d.head.carr_rate});
    for (int t = 0; t < 6; t++) r.w.push_back({d.acc[2*t+1], d.acc[2*t]});
    return r;
  endfunction

  function automatic dump_t random_dump();
    dump_t d;
    d.head.chan = 6'(rnd());
    d.head.gen = 4'(rnd());
    d.head.first = 1'(rnd());
    d.head.restarted = 1'(rnd());
    d.head.stream = 2'(rnd() % 3);
    d.head.epoch_idx = {16'(rnd()), 32'(rnd())};
    d.head.seq = 16'(rnd());
    d.head.kcnt = rnd();
    d.head.sec_idx = 10'(rnd());
    d.head.int_len = 5'(rnd());
    d.head.carr_rate = rnd();
    d.head.code_rate = rnd();
    for (int i = 0; i < 12; i++) d.acc[i] = rnd();
    return d;
  endfunction

  function automatic record random_stream_record(input int src);
    record r = new();
    int len;
    logic [7:0] rtype;
    case (src)
      SRC_LOOP: begin
        len = 4;
        rtype = 8'h05;
      end
      SRC_ACQ: begin
        len = 6;
        rtype = 8'h03;
      end
      default: begin
        if (rnd() % 3 == 0) begin
          len = 194;
          rtype = 8'h02;
        end else begin
          len = 2;
          rtype = 8'h04;
        end
      end
    endcase
    r.w.push_back(header(rtype, len, 16'(rnd())));
    for (int i = 1; i < len; i++) r.w.push_back({rnd(), rnd()});
    return r;
  endfunction

  task automatic produce(input int src);
    record r;
    // A loop record comes only with the dump it was computed from.
    if (src == SRC_DUMP || src == SRC_LOOP) begin
      dump_t d = random_dump();
      dump_q.push_back(d);
      dump_loop_q.push_back(src == SRC_LOOP);
      exp_q[SRC_DUMP].push_back(dump_words(d));
    end
    if (src != SRC_DUMP) begin
      r = random_stream_record(src);
      src_q[src].push_back(r);
      exp_q[src].push_back(r);
    end
  endtask

  // Stream drivers keep a presented word until it is taken and may pause between words.
  for (genvar s = 1; s <= 3; s++) begin : g_src
    record r;
    always @(posedge clk) begin
      if (!rst_n) begin
        src_rec[s] <= '0;
        src_pos[s] = 0;
      end else if (!src_rec[s].vld || src_ready[s]) begin
        if (src_q[s].size() != 0 && int'(rnd() % 100) >= src_bubble_pct) begin
          r = src_q[s][0];
          src_rec[s].vld  <= 1'b1;
          src_rec[s].sop  <= src_pos[s] == 0;
          src_rec[s].eop  <= src_pos[s] == r.w.size() - 1;
          src_rec[s].data <= r.w[src_pos[s]];
          if (src_pos[s] == r.w.size() - 1) begin
            src_pos[s] = 0;
            void'(src_q[s].pop_front());
          end else begin
            src_pos[s]++;
          end
        end else begin
          src_rec[s].vld <= 1'b0;
        end
      end
    end
  end

  int dump_pct = 60;
  always @(posedge clk) begin
    if (!rst_n) begin
      dump_vld <= 1'b0;
    end else if (dump_q.size() != 0 && dump_free > 7'd2 && int'(rnd() % 100) < dump_pct) begin
      dump_vld  <= 1'b1;
      dump      <= dump_q.pop_front();
      dump_loop <= dump_loop_q.pop_front();
    end else begin
      dump_vld <= 1'b0;
    end
  end

  // SOFTWARE SIDE
  int ring_log2[2] = '{TRK_LOG2, MEAS_LOG2};
  logic [AXI_AW-1:0] ring_base[2] = '{TRK_BASE, MEAS_BASE};
  logic [AXIL_AW-1:0] ring_reg[2] = '{REG_TRK_RING, REG_MEAS_RING};
  int sw_rd[2];
  int next_seq[2];
  int published[2];
  int skipped[2];
  int markers[2];
  bit allow_skip = 0;

  function automatic int src_of(input logic [7:0] rtype);
    case (rtype)
      8'h01: return SRC_DUMP;
      8'h05: return SRC_LOOP;
      8'h03: return SRC_ACQ;
      default: return SRC_TIME;
    endcase
  endfunction

  function automatic logic [AXI_DW-1:0] mem_word(input int ring, input int ofs);
    logic [AXI_AW-1:0] addr;
    addr = ring_base[ring] + AXI_AW'(ofs % (1 << ring_log2[ring]));
    if (!mem.exists(addr >> 3)) return 64'hDEAD_DEAD_DEAD_DEAD;
    return mem[addr>>3];
  endfunction

  function automatic bit same_record(input record e, input logic [AXI_DW-1:0] got[$]);
    if (e.w.size() != got.size()) return 0;
    if (e.w[0][63:48] != got[0][63:48] || e.w[0][31:0] != got[0][31:0]) return 0;
    for (int i = 1; i < e.w.size(); i++) if (e.w[i] != got[i]) return 0;
    return 1;
  endfunction

  task automatic check_record(input int ring, input logic [AXI_DW-1:0] got[$]);
    logic [7:0] rtype;
    int seq;
    int src;
    record e;
    rtype = got[0][7:0];
    seq = int'(got[0][47:32]);
    if (got[0][31:20] != '0) fail("reserved header bits set");
    if (seq < next_seq[ring]) fail($sformatf("ring %0d sequence %0d went back", ring, seq));
    if (seq > next_seq[ring] && !allow_skip)
      fail($sformatf("ring %0d sequence gap %0d to %0d", ring, next_seq[ring], seq));
    skipped[ring] += seq - next_seq[ring];
    next_seq[ring] = seq + 1;
    published[ring]++;
    if (rtype == REC_LOST) begin
      src = src_of(got[0][55:48]);
      if (got[0][63:56] != 8'h00) fail("marker type-specific bits");
      if (exp_q[src].size() == 0) begin
        fail("marker without a record");
        return;
      end
      e = exp_q[src].pop_front();
      if (int'(got[0][19:8]) != e.w.size()) fail("marker length differs from the lost record");
      if (got[0][55:48] != e.w[0][7:0]) fail("marker keeps the wrong type");
      markers[ring]++;
      return;
    end
    src = src_of(rtype);
    if ((ring == 0) != (src == SRC_DUMP || src == SRC_LOOP)) fail("record in the wrong ring");
    while (exp_q[src].size() != 0) begin
      e = exp_q[src].pop_front();
      if (same_record(e, got)) return;
      if (!allow_skip) begin
        for (int i = 0; i < got.size() && i < e.w.size(); i++)
          if (got[i] != e.w[i] && !(i == 0 && got[0][47:32] == 16'(seq)))
            $display("  word %0d got %016h expected %016h", i, got[i], e.w[i]);
        fail($sformatf("ring %0d record of type %02h differs from the expected one", ring, rtype));
        return;
      end
    end
    fail($sformatf("ring %0d record of type %02h was never produced", ring, rtype));
  endtask

  // Reads every published record, as driver software would, and frees it by moving RD.
  task automatic drain(input int ring, input bit move_rd = 1);
    logic [31:0] wr;
    logic [AXI_DW-1:0] got[$];
    int len;
    axil_read(ring_reg[ring] + RING_WR_OFS, wr);
    while (sw_rd[ring] != int'(wr)) begin
      got.delete();
      len = int'(mem_word(ring, sw_rd[ring])) >> 8 & 12'hFFF;
      if (len == 0) begin
        fail("zero-length record");
        return;
      end
      for (int i = 0; i < len; i++) got.push_back(mem_word(ring, sw_rd[ring] + 8 * i));
      check_record(ring, got);
      sw_rd[ring] = (sw_rd[ring] + 8 * len) % (1 << ring_log2[ring]);
    end
    if (move_rd) axil_write(ring_reg[ring] + RING_RD_OFS, sw_rd[ring]);
  endtask

  task automatic ring_enable(input int ring);
    axil_write(ring_reg[ring] + RING_CTRL_OFS, 32'h0);
    axil_write(ring_reg[ring] + RING_BASE_LO_OFS, ring_base[ring][31:0]);
    axil_write(ring_reg[ring] + RING_BASE_HI_OFS, {24'h0, ring_base[ring][39:32]});
    axil_write(ring_reg[ring] + RING_RD_OFS, 0);
    axil_write(ring_reg[ring] + RING_CTRL_OFS, (ring_log2[ring] << 8) | 1);
    sw_rd[ring] = 0;
    next_seq[ring] = 0;
    published[ring] = 0;
    skipped[ring] = 0;
    markers[ring] = 0;
  endtask

  function automatic bit sources_empty();
    return dump_q.size() == 0 && src_q[1].size() == 0 && src_q[2].size() == 0 &&
        src_q[3].size() == 0 && !dump_vld && !src_rec[1].vld && !src_rec[2].vld &&
        !src_rec[3].vld;
  endfunction

  task automatic settle();
    int quiet = 0;
    while (quiet < 40) begin
      @(posedge clk);
      quiet = (sources_empty() && aw_outstanding == 0 && !axi_awvalid && !axi_wvalid &&
               dump_free == 7'(DUMP_DEPTH)) ? quiet + 1 : 0;
    end
  endtask

  task automatic expect_all_seen(input string phase);
    for (int s = 0; s < 4; s++)
      if (exp_q[s].size() != 0)
        fail($sformatf("%s: %0d records of source %0d never appeared", phase, exp_q[s].size(), s));
  endtask

  // IRQ status read and clear
  task automatic irq_take(output logic [31:0] status);
    axil_read(REG_IRQ_STATUS, status);
    axil_write(REG_IRQ_STATUS, status);
  endtask

  // TESTS
  logic [31:0] data;

  task automatic reset_dut(input bit hold_read);
    rst_n <= 1'b0;
    axil_awvalid <= 1'b0;
    axil_wvalid <= 1'b0;
    axil_bready <= 1'b0;
    axil_arvalid <= hold_read;
    axil_araddr <= REG_ID;
    axil_rready <= 1'b0;
    // The outputs are flops, so they are defined from the first edge that samples the reset.
    @(posedge clk);
    repeat (5) begin
      @(posedge clk);
      if (axil_arready || axil_awready || axil_wready) fail("slave ready during reset");
      if (axil_bvalid || axil_rvalid) fail("slave response during reset");
      if (axi_awvalid || axi_wvalid || axi_bready) fail("master valid or ready during reset");
    end
    rst_n <= 1'b1;
    @(posedge clk);  // reset sampled high here
    if (hold_read) begin
      @(posedge clk);
      if (!axil_arready) fail("read not accepted in the first cycle after reset");
      axil_arvalid <= 1'b0;
      axil_rready  <= 1'b1;
      do @(posedge clk); while (!axil_rvalid);
      if (axil_rdata != CHB_ID) fail("first read after reset");
      axil_rready <= 1'b0;
    end
  endtask

  task automatic test_registers();
    logic [31:0] status;
    expect_reg(REG_ID, CHB_ID);
    expect_reg(REG_VERSION, CHB_VERSION);
    expect_reg(REG_BUILD, {16'h0, 8'd64, 2'b01, 1'b1, 1'b1, 1'b1, 1'b1, 2'd2});
    expect_reg(REG_CTRL, 0);
    axil_write(REG_CTRL, 32'hFFFF_FFFF);
    expect_reg(REG_CTRL, 1);
    expect_reg(REG_STATUS, 32'hB);  // idle, time_valid, fe_ready
    axil_write(REG_CTRL, 0);
    expect_reg(REG_STATUS, 32'hA);
    // decode by the ownership table
    expect_reg(17'h00104, {8'hA0, 7'h0, 17'h00104});
    expect_reg(17'h002FC, {8'hA1, 7'h0, 17'h002FC});
    expect_reg(17'h00320, {8'hA2, 7'h0, 17'h00320});
    expect_reg(17'h00030, {8'hA3, 7'h0, 17'h00030});
    expect_reg(17'h00034, {8'hA3, 7'h0, 17'h00034});
    expect_reg(17'h00600, {8'hA3, 7'h0, 17'h00600});
    expect_reg(17'h0203C, {8'hA3, 7'h0, 17'h0203C});
    expect_reg(17'h027FC, {8'hA3, 7'h0, 17'h027FC});
    expect_reg(17'h02020, {8'hA4, 7'h0, 17'h02020});
    expect_reg(17'h10000, {8'hA4, 7'h0, 17'h10000});
    expect_reg(17'h17FFC, {8'hA4, 7'h0, 17'h17FFC});
    expect_reg(17'h00710, {8'hA5, 7'h0, 17'h00710});
    expect_reg(17'h00800, {8'hA6, 7'h0, 17'h00800});
    expect_reg(17'h00FF0, {8'hA6, 7'h0, 17'h00FF0});
    expect_reg(17'h00040, 0);
    expect_reg(17'h00480, 0);
    expect_reg(17'h01000, {8'hA6, 7'h0, 17'h01000});
    expect_reg(17'h01FFC, {8'hA6, 7'h0, 17'h01FFC});
    expect_reg(17'h02800, 0);
    expect_reg(17'h18000, 0);
    axil_write(17'h00104, 32'h1234);  // a write reaches the unit and is answered
    axil_write(17'h18000, 32'h1234);
    // ring registers
    axil_write(REG_TRK_RING + RING_CTRL_OFS, 32'h0000_0300);
    expect_reg(REG_TRK_RING + RING_CTRL_OFS, 32'h0000_0C00);
    axil_write(REG_TRK_RING + RING_CTRL_OFS, 32'h0000_1F00);
    expect_reg(REG_TRK_RING + RING_CTRL_OFS, 32'h0000_1800);
    axil_write(REG_MEAS_RING + RING_BASE_LO_OFS, 32'hFFFF_FFFF);
    expect_reg(REG_MEAS_RING + RING_BASE_LO_OFS, 32'hFFFF_FFF8);
    axil_write(REG_MEAS_RING + RING_RD_OFS, 32'h0000_1237);
    expect_reg(REG_MEAS_RING + RING_RD_OFS, 32'h0000_1230);
    axil_write(REG_MEAS_RING + RING_WATERMARK_OFS, 32'h0000_0100);
    expect_reg(REG_MEAS_RING + RING_WATERMARK_OFS, 32'h0000_0100);
    // interrupts: W1C, enable and the event-wins rule
    axil_write(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    expect_reg(REG_IRQ_ENABLE, 32'({IRQ_W{1'b1}}));
    @(posedge clk);
    irq_evt <= 16'h8001;
    @(posedge clk);
    irq_evt <= '0;
    repeat (3) @(posedge clk);
    if (!irq) fail("o_irq low with an enabled status bit");
    expect_reg(REG_IRQ_STATUS, 32'h8001);
    axil_write(REG_IRQ_ENABLE, 32'h0000_0001);
    axil_write(REG_IRQ_STATUS, 32'h0000_0001);
    repeat (3) @(posedge clk);
    if (irq) fail("o_irq high with only disabled bits set");
    // An event in the cycle of the clearing write keeps its bit.
    fork
      axil_write(REG_IRQ_STATUS, 32'h0000_8000);
      begin
        while (!(dut.u_axil.req_r.vld === 1'b0 && dut.u_axil.write_go)) @(posedge clk);
        irq_evt <= 16'h8000;
        @(posedge clk);
        irq_evt <= '0;
      end
    join
    if (dut.u_regs.irq_status_r[15] !== 1'b1) fail("event lost against the clearing write");
    expect_reg(REG_IRQ_STATUS, 32'h8000);
    axil_write(REG_IRQ_STATUS, 32'h0000_8000);
    expect_reg(REG_IRQ_STATUS, 32'h0000);
    axil_write(REG_IRQ_ENABLE, 32'h0);
    irq_take(status);
  endtask

  // Random traffic into both rings with software draining them.
  task automatic test_traffic(input int records, input bit errors_on);
    int made = 0;
    bit done = 0;
    fork
      begin
        while (made < records) begin
          int src = int'(rnd() % 4);
          produce(src);
          made++;
          repeat (rnd() % 20) @(posedge clk);
        end
        settle();
        done = 1;
      end
      begin
        while (!done) begin
          drain(0);
          drain(1);
          repeat (rnd() % 50) @(posedge clk);
        end
        drain(0);
        drain(1);
      end
    join
    expect_all_seen("traffic");
    for (int r = 0; r < 2; r++) begin
      expect_reg(ring_reg[r] + RING_DROPS_OFS, 0);
      if (!errors_on) expect_reg(ring_reg[r] + RING_STATUS_OFS, RING_IDLE);
    end
  endtask

  // Error on the burst that carries word p of a record, for every p of the record.
  task automatic test_error_positions(input int src, input int ring);
    logic [31:0] status;
    int len;
    record r;
    irq_take(status);
    len = (src == SRC_DUMP) ? 10 : 194;
    for (int p = 0; p < len; p++) begin
      victim_addr = ring_base[ring] + AXI_AW'((sw_rd[ring] + 8 * p) % (1 << ring_log2[ring]));
      victim_resp = (p % 2) ? SLVERR : DECERR;
      victim_count = 1;
      if (src == SRC_DUMP) begin
        produce(SRC_DUMP);
      end else begin
        r = new();
        r.w.push_back(header(8'h02, 194, 16'(p)));
        for (int i = 1; i < 194; i++) r.w.push_back({rnd(), rnd()});
        src_q[SRC_TIME].push_back(r);
        exp_q[SRC_TIME].push_back(r);
      end
      settle();
      if (victim_count != 0) fail($sformatf("no burst covered beat %0d", p));
      begin
        int markers_before = markers[ring];
        drain(ring);
        if (markers[ring] != markers_before + 1) fail($sformatf("no marker for an error at beat %0d", p));
      end
      axil_read(REG_IRQ_STATUS, status);
      if (!status[IRQ_AXI_ERROR]) fail("axi_error interrupt not set");
      axil_write(REG_IRQ_STATUS, status);
      axil_read(ring_reg[ring] + RING_STATUS_OFS, status);
      if (status[2:0] != 3'b010) fail($sformatf("ring status %0h after an error", status));
      axil_write(ring_reg[ring] + RING_STATUS_OFS, 32'h2);
    end
    expect_all_seen("error positions");
  endtask

  // The marker fails too: the ring freezes, later records are dropped, enable clears it.
  task automatic test_freeze();
    logic [31:0] status;
    logic [31:0] wr_before;
    irq_take(status);
    axil_read(REG_TRK_RING + RING_WR_OFS, wr_before);
    victim_addr = TRK_BASE + AXI_AW'(sw_rd[0]);  // header beat, so the marker hits it again
    victim_resp = SLVERR;
    victim_count = 2;
    produce(SRC_DUMP);
    settle();
    if (victim_count != 0) fail("marker not written");
    void'(exp_q[SRC_DUMP].pop_front());
    expect_reg(REG_TRK_RING + RING_WR_OFS, wr_before);
    expect_reg(REG_TRK_RING + RING_STATUS_OFS, RING_IDLE | 32'h6);
    axil_read(REG_IRQ_STATUS, status);
    if (!status[IRQ_RING_FATAL] || !status[IRQ_AXI_ERROR]) fail("freeze interrupts");
    axil_write(REG_IRQ_STATUS, status);
    for (int i = 0; i < 5; i++) produce(SRC_DUMP);
    produce(SRC_LOOP);
    settle();
    expect_reg(REG_TRK_RING + RING_WR_OFS, wr_before);
    expect_reg(REG_TRK_RING + RING_DROPS_OFS, 7);
    expect_reg(REG_TRK_RING + RING_STATUS_OFS, RING_IDLE | 32'h7);
    axil_read(REG_IRQ_STATUS, status);
    if (!status[IRQ_RING_DROP]) fail("drop interrupt");
    axil_write(REG_IRQ_STATUS, status);
    for (int i = 0; i < 7; i++) void'(exp_q[(i == 6) ? SRC_LOOP : SRC_DUMP].pop_front());
    ring_enable(0);
    expect_reg(REG_TRK_RING + RING_STATUS_OFS, RING_IDLE | 32'h3);
    axil_write(REG_TRK_RING + RING_STATUS_OFS, 32'h3);
    expect_reg(REG_TRK_RING + RING_STATUS_OFS, RING_IDLE);
    expect_reg(REG_TRK_RING + RING_DROPS_OFS, 0);
    expect_reg(REG_TRK_RING + RING_WR_OFS, 0);
    for (int i = 0; i < 4; i++) produce(SRC_DUMP);
    settle();
    drain(0);
    if (published[0] != 4 || next_seq[0] != 4) fail("ring did not restart at sequence 0");
    expect_all_seen("freeze");
  endtask

  // The marker fails while later records of the ring are in flight: they are counted as drops.
  task automatic test_freeze_in_flight();
    logic [31:0] status;
    logic [31:0] wr_before;
    irq_take(status);
    axil_read(REG_TRK_RING + RING_WR_OFS, wr_before);
    victim_addr = TRK_BASE + AXI_AW'(sw_rd[0]);
    victim_resp = DECERR;
    victim_count = 2;
    b_delay_min = 60;
    dump_pct = 100;
    for (int i = 0; i < 4; i++) produce(SRC_DUMP);
    while (!dut.g_ring[0].u_ring.frozen_r) @(posedge clk);
    if (dut.u_master.count_r < 2) fail("no record in flight behind the failed one");
    b_delay_min = 0;
    dump_pct = 60;
    settle();
    if (victim_count != 0) fail("marker not written");
    for (int i = 0; i < 2; i++) produce(SRC_DUMP);
    settle();
    expect_reg(REG_TRK_RING + RING_WR_OFS, wr_before);
    expect_reg(REG_TRK_RING + RING_DROPS_OFS, 5);
    expect_reg(REG_TRK_RING + RING_STATUS_OFS, RING_IDLE | 32'h7);
    axil_read(REG_IRQ_STATUS, status);
    if (!status[IRQ_RING_FATAL] || !status[IRQ_RING_DROP]) fail("freeze and drop interrupts");
    axil_write(REG_IRQ_STATUS, status);
    exp_q[SRC_DUMP].delete();
    ring_enable(0);
    axil_write(REG_TRK_RING + RING_STATUS_OFS, 32'h3);
    for (int i = 0; i < 3; i++) produce(SRC_DUMP);
    settle();
    drain(0);
    expect_reg(REG_TRK_RING + RING_DROPS_OFS, 0);
    expect_all_seen("freeze in flight");
  endtask

  // BASE and SIZE_LOG2 hold while the ring is enabled, and a record in flight across a disable
  // keeps the ring it was taken for.
  task automatic test_config_locked();
    logic [31:0] ctrl;
    record r;
    ctrl = (MEAS_LOG2 << 8) | 1;
    ring_enable(1);
    axil_write(REG_MEAS_RING + RING_BASE_LO_OFS, 32'h0000_4000);
    axil_write(REG_MEAS_RING + RING_BASE_HI_OFS, 32'h0000_0003);
    axil_write(REG_MEAS_RING + RING_CTRL_OFS, (12 << 8) | 1);
    expect_reg(REG_MEAS_RING + RING_BASE_LO_OFS, MEAS_BASE[31:0]);
    expect_reg(REG_MEAS_RING + RING_BASE_HI_OFS, {24'h0, MEAS_BASE[39:32]});
    expect_reg(REG_MEAS_RING + RING_CTRL_OFS, ctrl);
    // five epoch records leave WR 432 bytes before the ring end
    for (int i = 0; i < 5; i++) begin
      r = new();
      r.w.push_back(header(8'h02, 194, 16'(i)));
      for (int j = 1; j < 194; j++) r.w.push_back({rnd(), rnd()});
      src_q[SRC_TIME].push_back(r);
      exp_q[SRC_TIME].push_back(r);
    end
    settle();
    drain(1);
    expect_reg(REG_MEAS_RING + RING_WR_OFS, 5 * 194 * 8);
    // the next one wraps, and the ring is disabled and moved while its bursts wait
    aw_ready_pct = 0;
    r = new();
    r.w.push_back(header(8'h02, 194, 16'h0005));
    for (int j = 1; j < 194; j++) r.w.push_back({rnd(), rnd()});
    src_q[SRC_TIME].push_back(r);
    while (dut.u_master.count_r == 0) @(posedge clk);
    axil_write(REG_MEAS_RING + RING_CTRL_OFS, MEAS_LOG2 << 8);
    axil_write(REG_MEAS_RING + RING_BASE_LO_OFS, 32'h0000_4000);
    axil_write(REG_MEAS_RING + RING_BASE_HI_OFS, 32'h0000_0003);
    axil_write(REG_MEAS_RING + RING_CTRL_OFS, 24 << 8);
    expect_reg(REG_MEAS_RING + RING_BASE_LO_OFS, 32'h0000_4000);
    expect_reg(REG_MEAS_RING + RING_CTRL_OFS, 24 << 8);
    aw_ready_pct = 70;
    settle();
    expect_reg(REG_MEAS_RING + RING_WR_OFS, 5 * 194 * 8);
    ring_enable(1);
    produce(SRC_ACQ);
    settle();
    drain(1);
    expect_all_seen("configuration locked");
  endtask

  // RD held: exactly the records that fit are written, the rest dropped at full speed.
  task automatic test_full_ring();
    logic [31:0] status;
    longint start;
    irq_take(status);
    ring_enable(0);
    axil_write(REG_TRK_RING + RING_WATERMARK_OFS, 800);
    dump_pct = 100;
    // Memory at full speed, so the bound below measures the master alone.
    aw_ready_pct = 100;
    w_ready_pct = 100;
    for (int i = 0; i < 80; i++) produce(SRC_DUMP);
    start = cycle;
    while (dump_q.size() != 0 || dump_free != 7'(DUMP_DEPTH)) @(posedge clk);
    aw_ready_pct = 70;
    w_ready_pct = 70;
    $display("full ring: 80 dumps through the queue in %0d cycles", cycle - start);
    // 51 records of 80 bytes fit in 4 KiB less 8, so the queue drains in bounded time
    if (cycle - start > 80 * 14 + 200) fail($sformatf("dump queue took %0d cycles", cycle - start));
    settle();
    expect_reg(REG_TRK_RING + RING_WR_OFS, 51 * 80);
    expect_reg(REG_TRK_RING + RING_DROPS_OFS, 29);
    expect_reg(REG_TRK_RING + RING_STATUS_OFS, RING_IDLE | 32'h1);
    axil_read(REG_IRQ_STATUS, status);
    if (!status[IRQ_RING_DROP] || !status[IRQ_TRK_WM]) fail("drop or watermark interrupt");
    if (status[IRQ_MEAS_WM]) fail("measurement watermark set");
    axil_write(REG_IRQ_STATUS, status);
    allow_skip = 1;
    drain(0);
    allow_skip = 0;
    if (published[0] != 51 || skipped[0] != 0) fail("full ring published count");
    exp_q[SRC_DUMP].delete();
    // frees space: the next dumps fit again
    for (int i = 0; i < 3; i++) produce(SRC_DUMP);
    settle();
    allow_skip = 1;
    drain(0);
    allow_skip = 0;
    if (skipped[0] != 29) fail($sformatf("sequence gap %0d for 29 drops", skipped[0]));
    expect_all_seen("full ring");
    axil_write(REG_TRK_RING + RING_WATERMARK_OFS, 32'hFFFF_FFFF);
    dump_pct = 60;
  endtask

  // Both rings ready: records alternate; time records go ahead of acquisition results.
  task automatic test_alternation();
    logic [AXI_AW-1:0] first_addr[$];
    int ring_seq[$];
    aw_ready_pct = 0;
    for (int i = 0; i < 4; i++) produce(SRC_DUMP);
    for (int i = 0; i < 2; i++) begin
      record r = new();
      r.w.push_back(header(8'h04, 2, 16'h0));
      r.w.push_back({rnd(), rnd()});
      src_q[SRC_TIME].push_back(r);
      exp_q[SRC_TIME].push_back(r);
      produce(SRC_ACQ);
    end
    repeat (200) @(posedge clk);
    aw_log.delete();
    aw_ready_pct = 70;
    settle();
    for (int i = 0; i < aw_log.size(); i++) ring_seq.push_back(aw_log[i] >= MEAS_BASE);
    for (int i = 1; i < 7 && i < ring_seq.size(); i++)
      if (ring_seq[i] == ring_seq[i-1]) fail("rings not alternating record by record");
    drain(0);
    drain(1);
    expect_all_seen("alternation");
  endtask

  // Quiesce: bursts finish, new records are dropped, idle rises, then a core reset.
  task automatic test_quiesce();
    logic [31:0] status;
    int drops0;
    int drops1;
    for (int i = 0; i < 30; i++) produce(int'(rnd() % 4));
    repeat (60) @(posedge clk);
    axil_write(REG_CTRL, 1);
    do axil_read(REG_STATUS, status); while (!status[0]);
    if (aw_outstanding != 0 || axi_awvalid || axi_wvalid) fail("idle with transfers outstanding");
    if (dut.u_master.count_r != 0) fail("idle with records in flight");
    for (int i = 0; i < 10; i++) produce(int'(rnd() % 4));
    while (!sources_empty()) @(posedge clk);
    repeat (20) @(posedge clk);
    if (aw_outstanding != 0 || axi_awvalid) fail("master wrote while quiesced");
    expect_reg(REG_STATUS, 32'h1, 32'h1);
    allow_skip = 1;
    drain(0);
    drain(1);
    allow_skip = 0;
    axil_read(REG_TRK_RING + RING_DROPS_OFS, drops0);
    axil_read(REG_MEAS_RING + RING_DROPS_OFS, drops1);
    if (drops0 + drops1 < 10) fail("records produced while quiesced were not all dropped");
    for (int s = 0; s < 4; s++) exp_q[s].delete();
    // core reset while idle, a write in the first cycle after it
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    axil_awvalid <= 1'b1;
    axil_awaddr  <= REG_IRQ_ENABLE;
    axil_wvalid  <= 1'b1;
    axil_wdata   <= 32'h0000_00AA;
    @(posedge clk);  // reset sampled high
    @(posedge clk);
    if (!axil_awready || !axil_wready) fail("write not accepted in the first cycle after reset");
    axil_awvalid <= 1'b0;
    axil_wvalid  <= 1'b0;
    axil_bready  <= 1'b1;
    do @(posedge clk); while (!axil_bvalid);
    axil_bready <= 1'b0;
    expect_reg(REG_IRQ_ENABLE, 32'hAA);
    expect_reg(REG_CTRL, 0);
    expect_reg(REG_TRK_RING + RING_CTRL_OFS, 32'h0C00);
    axil_write(REG_IRQ_ENABLE, 0);
  endtask

  // A ring disabled under traffic reports idle once its last burst has its response, and its
  // memory can then be reused with nothing more written into it.
  task automatic test_disable_under_traffic();
    logic [31:0] status;
    int polls;
    ring_enable(0);
    b_delay_min = 60;
    dump_pct = 100;
    for (int i = 0; i < 24; i++) produce(SRC_DUMP);
    while (dut.u_master.count_r < 2) @(posedge clk);
    axil_write(REG_TRK_RING + RING_CTRL_OFS, TRK_LOG2 << 8);
    axil_read(REG_TRK_RING + RING_STATUS_OFS, status);
    if (aw_outstanding == 0) fail("no burst outstanding when the ring was disabled");
    if (status & RING_IDLE) fail("ring idle with bursts of its records unanswered");
    polls = 0;
    do begin
      axil_read(REG_TRK_RING + RING_STATUS_OFS, status);
      polls++;
    end while (!(status & RING_IDLE) && polls < 200);
    if (!(status & RING_IDLE)) fail("ring never idle after the disable");
    if (aw_outstanding != 0) fail($sformatf("ring idle with %0d bursts unanswered", aw_outstanding));
    // reuse: software overwrites the old ring and expects it to stay so
    trk_freed = 1;
    for (int i = 0; i < (1 << TRK_LOG2) / 8; i++) mem[(TRK_BASE>>3)+AXI_AW'(i)] = 64'hC0FF_EE00_0000_0000 | i;
    b_delay_min = 0;
    dump_pct = 60;
    while (!sources_empty()) @(posedge clk);
    repeat (300) @(posedge clk);
    for (int i = 0; i < (1 << TRK_LOG2) / 8; i++)
      if (mem[(TRK_BASE>>3)+AXI_AW'(i)] != (64'hC0FF_EE00_0000_0000 | i))
        fail($sformatf("reused ring memory overwritten at word %0d", i));
    expect_reg(REG_TRK_RING + RING_STATUS_OFS, RING_IDLE, RING_IDLE);
    trk_freed = 0;
    exp_q[SRC_DUMP].delete();
    axil_write(REG_TRK_RING + RING_STATUS_OFS, 32'h3);
    ring_enable(0);
    for (int i = 0; i < 6; i++) produce(SRC_DUMP);
    settle();
    drain(0);
    if (published[0] != 6) fail($sformatf("%0d records published after the ring was reused", published[0]));
    expect_all_seen("disable under traffic");
  endtask

  // Reset between clock edges with bursts under way: nothing at the ports moves before the next
  // edge, and everything is quiet after it.
  task automatic test_reset_between_edges();
    ring_enable(0);
    ring_enable(1);
    aw_ready_pct = 20;
    w_ready_pct = 20;
    for (int i = 0; i < 30; i++) produce(int'(rnd() % 4));
    while (!(axi_awvalid && axi_wvalid)) @(posedge clk);
    #0.6 rst_n = 1'b0;
    @(posedge clk);
    #0.1;
    if (axi_awvalid || axi_wvalid || axi_bready || axil_awready || axil_wready || axil_arready)
      fail("handshake outputs still high after the reset edge");
    dump_q.delete();
    for (int src = 1; src <= 3; src++) src_q[src].delete();
    for (int src = 0; src < 4; src++) exp_q[src].delete();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    aw_ready_pct = 70;
    w_ready_pct = 70;
    repeat (4) @(posedge clk);
    expect_reg(REG_ID, CHB_ID);
  endtask

  // A disabled ring drops and counts its records; enabling clears the count.
  task automatic test_disabled();
    logic [31:0] status;
    axil_write(REG_MEAS_RING + RING_CTRL_OFS, MEAS_LOG2 << 8);
    for (int i = 0; i < 3; i++) produce(SRC_TIME);
    produce(SRC_ACQ);
    settle();
    expect_reg(REG_MEAS_RING + RING_DROPS_OFS, 4);
    expect_reg(REG_MEAS_RING + RING_STATUS_OFS, RING_IDLE | 32'h1);
    axil_read(REG_IRQ_STATUS, status);
    if (!status[IRQ_RING_DROP]) fail("drop interrupt for a disabled ring");
    axil_write(REG_IRQ_STATUS, status);
    exp_q[SRC_TIME].delete();
    exp_q[SRC_ACQ].delete();
    ring_enable(1);
    expect_reg(REG_MEAS_RING + RING_DROPS_OFS, 0);
    axil_write(REG_MEAS_RING + RING_STATUS_OFS, 32'h1);
    produce(SRC_ACQ);
    settle();
    drain(1);
    expect_all_seen("disabled ring");
  endtask

  initial begin
    irq_evt = '0;
    axil_awvalid = 0;
    axil_wvalid = 0;
    axil_arvalid = 0;
    axil_bready = 0;
    axil_rready = 0;
    dump = '0;
    reset_dut(1'b1);
    test_registers();
    if (dump_free != 7'(DUMP_DEPTH) || DUMP_DEPTH < 32) fail("dump queue free count");
    $display("registers done at %0d", cycle);

    ring_enable(0);
    ring_enable(1);
    test_traffic(400, 0);
    $display("traffic done at %0d", cycle);

    aw_ready_pct = 40;
    w_ready_pct = 50;
    b_delay_max = 40;
    test_traffic(300, 0);
    aw_ready_pct = 70;
    w_ready_pct = 70;
    b_delay_max = 12;
    $display("slow traffic done at %0d", cycle);

    // random errors under traffic, with responses slow enough to fill the record table
    b_delay_max = 80;
    random_err_permil = 30;
    test_traffic(300, 1);
    random_err_permil = 0;
    b_delay_max = 12;
    $display("traffic with errors done at %0d: %0d + %0d markers", cycle, markers[0], markers[1]);
    for (int r = 0; r < 2; r++) axil_write(ring_reg[r] + RING_STATUS_OFS, 32'h3);
    begin
      logic [31:0] status;
      irq_take(status);
    end

    test_error_positions(SRC_DUMP, 0);
    test_error_positions(SRC_TIME, 1);
    $display("error positions done at %0d", cycle);

    test_freeze();
    $display("freeze done at %0d", cycle);

    test_freeze_in_flight();
    $display("freeze in flight done at %0d", cycle);

    test_disabled();
    $display("disabled ring done at %0d", cycle);

    test_config_locked();
    $display("configuration locked done at %0d", cycle);

    test_full_ring();
    $display("full ring done at %0d", cycle);

    ring_enable(0);
    test_alternation();
    $display("alternation done at %0d", cycle);

    test_disable_under_traffic();
    $display("disable under traffic done at %0d", cycle);

    test_quiesce();
    $display("quiesce done at %0d", cycle);

    test_reset_between_edges();
    $display("reset between edges done at %0d", cycle);

    $display("published %0d + %0d records, %0d bursts, %0d error responses", published[0],
             published[1], bursts_total, bursts_error);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
