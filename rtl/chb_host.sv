// Host interface: register slave, record rings in memory through the AXI4 master, interrupts.
module chb_host
  import chb_pkg::*;
#(
    parameter int NUM_STREAMS = 2,
    parameter bit HAS_ITF     = 1,
    parameter bit HAS_LOOP    = 1,
    parameter bit HAS_WIDE    = 1,
    parameter int DUMP_DEPTH  = 64
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // AXI4-Lite slave
    input  logic                     i_axil_awvalid,
    output logic                     o_axil_awready,
    input  logic      [ AXIL_AW-1:0] i_axil_awaddr,
    input  logic      [         2:0] i_axil_awprot,
    input  logic                     i_axil_wvalid,
    output logic                     o_axil_wready,
    input  logic      [        31:0] i_axil_wdata,
    input  logic      [         3:0] i_axil_wstrb,
    output logic                     o_axil_bvalid,
    input  logic                     i_axil_bready,
    output logic      [         1:0] o_axil_bresp,
    input  logic                     i_axil_arvalid,
    output logic                     o_axil_arready,
    input  logic      [ AXIL_AW-1:0] i_axil_araddr,
    input  logic      [         2:0] i_axil_arprot,
    output logic                     o_axil_rvalid,
    input  logic                     i_axil_rready,
    output logic      [        31:0] o_axil_rdata,
    output logic      [         1:0] o_axil_rresp,
    // AXI4 write master
    output logic                     o_axi_awvalid,
    input  logic                     i_axi_awready,
    output logic      [ AXI_IDW-1:0] o_axi_awid,
    output logic      [  AXI_AW-1:0] o_axi_awaddr,
    output logic      [         7:0] o_axi_awlen,
    output logic      [         2:0] o_axi_awsize,
    output logic      [         1:0] o_axi_awburst,
    output logic      [         3:0] o_axi_awcache,
    output logic      [         2:0] o_axi_awprot,
    output logic                     o_axi_wvalid,
    input  logic                     i_axi_wready,
    output logic      [  AXI_DW-1:0] o_axi_wdata,
    output logic      [AXI_DW/8-1:0] o_axi_wstrb,
    output logic                     o_axi_wlast,
    input  logic                     i_axi_bvalid,
    output logic                     o_axi_bready,
    input  logic      [ AXI_IDW-1:0] i_axi_bid,
    input  logic      [         1:0] i_axi_bresp,
    output logic                     o_irq,
    // Unit register buses
    output reg_req_t                 o_reg_fe,
    input  reg_rsp_t                 i_reg_fe,
    output reg_req_t                 o_reg_itf,
    input  reg_rsp_t                 i_reg_itf,
    output reg_req_t                 o_reg_time,
    input  reg_rsp_t                 i_reg_time,
    output reg_req_t                 o_reg_sched,
    input  reg_rsp_t                 i_reg_sched,
    output reg_req_t                 o_reg_code,
    input  reg_rsp_t                 i_reg_code,
    output reg_req_t                 o_reg_acq,
    input  reg_rsp_t                 i_reg_acq,
    output reg_req_t                 o_reg_loop,
    input  reg_rsp_t                 i_reg_loop,
    // Records
    input  logic                     i_dump_vld,
    input  dump_t                    i_dump,
    input  logic                     i_dump_loop,
    output logic      [         6:0] o_dump_free,
    input  rec_word_t                i_loop_rec,
    output logic                     o_loop_rec_ready,
    input  rec_word_t                i_time_rec,
    output logic                     o_time_rec_ready,
    input  rec_word_t                i_acq_rec,
    output logic                     o_acq_rec_ready,
    input  logic      [   IRQ_W-1:0] i_irq_evt,
    input  logic                     i_time_valid,
    input  logic                     i_fe_running,
    input  logic                     i_fe_ready
);

  // REGISTER SLAVE
  reg_req_t             req;
  logic     [TGT_N-1:0] req_vld;
  reg_rsp_t [TGT_N-1:0] rsp;
  reg_rsp_t             none_rsp_r;

  chb_host_axil u_axil (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr (i_axil_awaddr),
      .i_axil_awprot (i_axil_awprot),
      .i_axil_wvalid (i_axil_wvalid),
      .o_axil_wready (o_axil_wready),
      .i_axil_wdata  (i_axil_wdata),
      .i_axil_wstrb  (i_axil_wstrb),
      .o_axil_bvalid (o_axil_bvalid),
      .i_axil_bready (i_axil_bready),
      .o_axil_bresp  (o_axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .i_axil_araddr (i_axil_araddr),
      .i_axil_arprot (i_axil_arprot),
      .o_axil_rvalid (o_axil_rvalid),
      .i_axil_rready (i_axil_rready),
      .o_axil_rdata  (o_axil_rdata),
      .o_axil_rresp  (o_axil_rresp),
      .o_req         (req),
      .o_req_vld     (req_vld),
      .i_rsp         (rsp)
  );

  function automatic reg_req_t route(input reg_req_t request, input logic vld);
    reg_req_t routed;
    routed     = request;
    routed.vld = vld;
    return routed;
  endfunction

  assign o_reg_fe    = route(req, req_vld[TGT_FE]);
  assign o_reg_itf   = route(req, req_vld[TGT_ITF]);
  assign o_reg_time  = route(req, req_vld[TGT_TIME]);
  assign o_reg_sched = route(req, req_vld[TGT_SCHED]);
  assign o_reg_code  = route(req, req_vld[TGT_CODE]);
  assign o_reg_acq   = route(req, req_vld[TGT_ACQ]);
  assign o_reg_loop  = route(req, req_vld[TGT_LOOP]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      none_rsp_r <= '0;
    end else begin
      none_rsp_r.vld <= req_vld[TGT_NONE];
    end
  end

  assign rsp[TGT_FE]    = i_reg_fe;
  assign rsp[TGT_ITF]   = i_reg_itf;
  assign rsp[TGT_TIME]  = i_reg_time;
  assign rsp[TGT_SCHED] = i_reg_sched;
  assign rsp[TGT_CODE]  = i_reg_code;
  assign rsp[TGT_ACQ]   = i_reg_acq;
  assign rsp[TGT_LOOP]  = i_reg_loop;
  assign rsp[TGT_NONE]  = none_rsp_r;

  // GLOBAL REGISTERS AND INTERRUPTS
  logic             quiesce;
  logic             idle;
  logic [IRQ_W-1:0] irq_evt;
  logic [      1:0] evt_wm;
  logic [      1:0] evt_drop;
  logic [      1:0] evt_error;
  logic [      1:0] evt_fatal;

  always_comb begin
    irq_evt                 = i_irq_evt;
    irq_evt[IRQ_TRK_WM]     = i_irq_evt[IRQ_TRK_WM] | evt_wm[0];
    irq_evt[IRQ_MEAS_WM]    = i_irq_evt[IRQ_MEAS_WM] | evt_wm[1];
    irq_evt[IRQ_RING_DROP]  = i_irq_evt[IRQ_RING_DROP] | (|evt_drop);
    irq_evt[IRQ_AXI_ERROR]  = i_irq_evt[IRQ_AXI_ERROR] | (|evt_error);
    irq_evt[IRQ_RING_FATAL] = i_irq_evt[IRQ_RING_FATAL] | (|evt_fatal);
  end

  chb_host_regs #(
      .NUM_STREAMS(NUM_STREAMS),
      .HAS_ITF    (HAS_ITF),
      .HAS_LOOP   (HAS_LOOP),
      .HAS_ACQ    (1'b1),
      .HAS_WIDE   (HAS_WIDE)
  ) u_regs (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_reg       (route(req, req_vld[TGT_GLOBAL])),
      .o_reg       (rsp[TGT_GLOBAL]),
      .i_irq_evt   (irq_evt),
      .i_idle      (idle),
      .i_time_valid(i_time_valid),
      .i_fe_running(i_fe_running),
      .i_fe_ready  (i_fe_ready),
      .o_quiesce   (quiesce),
      .o_irq       (o_irq)
  );

  // RINGS
  logic [ 1:0]             ring_enable;
  logic [ 1:0]             ring_gen;
  logic [ 1:0]             ring_frozen;
  logic [ 1:0][      23:0] ring_mask;
  logic [ 1:0][      24:0] ring_limit;
  logic [ 1:0][AXI_AW-1:0] ring_base;
  logic [ 1:0][      23:0] ring_wr_issue;
  logic [ 1:0][      23:0] ring_used_issue;
  logic [ 1:0][ SEQ_W-1:0] ring_seq;
  logic [ 1:0]             ring_take;
  logic [ 1:0]             ring_drop;
  logic [ 1:0]             ring_lost;
  logic [ 1:0]             ring_accept;
  logic [14:0]             accept_bytes;
  logic [ 1:0]             ring_publish;
  logic                    publish_gen;
  logic [23:0]             publish_wr;
  logic [ 1:0]             ring_error;
  logic [ 1:0]             ring_freeze;
  logic                    freeze_gen;
  logic [ 1:0]             ring_busy;

  for (genvar r = 0; r < 2; r++) begin : g_ring
    chb_host_ring u_ring (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_reg         (route(req, req_vld[r==0?TGT_TRK : TGT_MEAS])),
        .o_reg         (rsp[r==0?TGT_TRK : TGT_MEAS]),
        .o_enable      (ring_enable[r]),
        .o_gen         (ring_gen[r]),
        .o_frozen      (ring_frozen[r]),
        .o_mask        (ring_mask[r]),
        .o_limit       (ring_limit[r]),
        .o_base        (ring_base[r]),
        .o_wr_issue    (ring_wr_issue[r]),
        .o_used_issue  (ring_used_issue[r]),
        .o_seq         (ring_seq[r]),
        .i_take        (ring_take[r]),
        .i_drop        (ring_drop[r]),
        .i_lost        (ring_lost[r]),
        .i_accept      (ring_accept[r]),
        .i_accept_bytes(accept_bytes),
        .i_publish     (ring_publish[r]),
        .i_publish_gen (publish_gen),
        .i_publish_wr  (publish_wr),
        .i_error       (ring_error[r]),
        .i_freeze      (ring_freeze[r]),
        .i_freeze_gen  (freeze_gen),
        .i_busy        (ring_busy[r]),
        .o_evt_wm      (evt_wm[r]),
        .o_evt_drop    (evt_drop[r]),
        .o_evt_error   (evt_error[r]),
        .o_evt_fatal   (evt_fatal[r])
    );
  end

  // RECORD SOURCES
  rec_word_t       dump_rec;
  logic            dump_rec_ready;
  logic            dump_rec_follow;
  rec_word_t [1:0] ring_rec;
  logic      [1:0] ring_rec_ready;

  chb_host_dumpq #(
      .DEPTH(DUMP_DEPTH)
  ) u_dumpq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_dump_vld  (i_dump_vld),
      .i_dump      (i_dump),
      .i_dump_loop (i_dump_loop),
      .o_dump_free (o_dump_free),
      .o_rec       (dump_rec),
      .o_rec_follow(dump_rec_follow),
      .i_ready     (dump_rec_ready)
  );

  // A loop record goes directly after the record of its dump.
  chb_host_recmux #(
      .FIXED_PRIORITY(1'b0),
      .FOLLOW        (1'b1)
  ) u_trk_mux (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_rec_0   (dump_rec),
      .i_follow_0(dump_rec_follow),
      .o_ready_0 (dump_rec_ready),
      .i_rec_1   (i_loop_rec),
      .o_ready_1 (o_loop_rec_ready),
      .o_rec     (ring_rec[0]),
      .i_ready   (ring_rec_ready[0])
  );

  // Epoch and time-mark records go ahead of an acquisition result that appears with them.
  chb_host_recmux #(
      .FIXED_PRIORITY(1'b1)
  ) u_meas_mux (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_rec_0   (i_time_rec),
      .i_follow_0(1'b0),
      .o_ready_0 (o_time_rec_ready),
      .i_rec_1   (i_acq_rec),
      .o_ready_1 (o_acq_rec_ready),
      .o_rec     (ring_rec[1]),
      .i_ready   (ring_rec_ready[1])
  );

  // MASTER
  chb_host_master u_master (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_axi_awvalid (o_axi_awvalid),
      .i_axi_awready (i_axi_awready),
      .o_axi_awid    (o_axi_awid),
      .o_axi_awaddr  (o_axi_awaddr),
      .o_axi_awlen   (o_axi_awlen),
      .o_axi_awsize  (o_axi_awsize),
      .o_axi_awburst (o_axi_awburst),
      .o_axi_awcache (o_axi_awcache),
      .o_axi_awprot  (o_axi_awprot),
      .o_axi_wvalid  (o_axi_wvalid),
      .i_axi_wready  (i_axi_wready),
      .o_axi_wdata   (o_axi_wdata),
      .o_axi_wstrb   (o_axi_wstrb),
      .o_axi_wlast   (o_axi_wlast),
      .i_axi_bvalid  (i_axi_bvalid),
      .o_axi_bready  (o_axi_bready),
      .i_axi_bid     (i_axi_bid),
      .i_axi_bresp   (i_axi_bresp),
      .i_rec         (ring_rec),
      .o_rec_ready   (ring_rec_ready),
      .i_enable      (ring_enable),
      .i_gen         (ring_gen),
      .i_frozen      (ring_frozen),
      .i_mask        (ring_mask),
      .i_limit       (ring_limit),
      .i_base        (ring_base),
      .i_wr_issue    (ring_wr_issue),
      .i_used_issue  (ring_used_issue),
      .i_seq         (ring_seq),
      .o_take        (ring_take),
      .o_drop        (ring_drop),
      .o_lost        (ring_lost),
      .o_accept      (ring_accept),
      .o_accept_bytes(accept_bytes),
      .o_publish     (ring_publish),
      .o_publish_gen (publish_gen),
      .o_publish_wr  (publish_wr),
      .o_error       (ring_error),
      .o_freeze      (ring_freeze),
      .o_freeze_gen  (freeze_gen),
      .i_quiesce     (quiesce),
      .o_idle        (idle),
      .o_ring_busy   (ring_busy)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  unit_answers_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(req_vld));

  loop_rec_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_loop_rec.vld && !o_loop_rec_ready |=> i_loop_rec.vld && $stable(
      i_loop_rec.data
  ));

  time_rec_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_time_rec.vld && !o_time_rec_ready |=> i_time_rec.vld && $stable(
      i_time_rec.data
  ));

  acq_rec_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acq_rec.vld && !o_acq_rec_ready |=> i_acq_rec.vld && $stable(
      i_acq_rec.data
  ));
`endif

endmodule
