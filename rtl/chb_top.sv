// Top level of the dual-antenna GNSS baseband: front end to records in memory.
module chb_top
  import chb_pkg::*;
#(
  parameter int NUM_STREAMS = 2,
  parameter bit HAS_ITF     = 1,
  parameter bit HAS_LOOP    = 1
) (
  input  logic                                 i_core_clk,
  input  logic                                 i_core_rst_n,
  input  logic                                 i_smp_clk,
  input  logic                                 i_smp_rst_n,
  input  logic [NUM_STREAMS-1:0][         7:0] i_smp_i,
  input  logic [NUM_STREAMS-1:0][         7:0] i_smp_q,
  output logic                                 o_smp_run,
  input  logic                                 i_time_mark,
  output logic                                 o_pps,
  output logic                                 o_irq,
  // AXI4-Lite slave
  input  logic                                 i_axil_awvalid,
  output logic                                 o_axil_awready,
  input  logic [                  AXIL_AW-1:0] i_axil_awaddr,
  input  logic [                          2:0] i_axil_awprot,
  input  logic                                 i_axil_wvalid,
  output logic                                 o_axil_wready,
  input  logic [                         31:0] i_axil_wdata,
  input  logic [                          3:0] i_axil_wstrb,
  output logic                                 o_axil_bvalid,
  input  logic                                 i_axil_bready,
  output logic [                          1:0] o_axil_bresp,
  input  logic                                 i_axil_arvalid,
  output logic                                 o_axil_arready,
  input  logic [                  AXIL_AW-1:0] i_axil_araddr,
  input  logic [                          2:0] i_axil_arprot,
  output logic                                 o_axil_rvalid,
  input  logic                                 i_axil_rready,
  output logic [                         31:0] o_axil_rdata,
  output logic [                          1:0] o_axil_rresp,
  // AXI4 write master
  output logic                                 o_axi_awvalid,
  input  logic                                 i_axi_awready,
  output logic [                 AXI_IDW-1:0] o_axi_awid,
  output logic [                   AXI_AW-1:0] o_axi_awaddr,
  output logic [                          7:0] o_axi_awlen,
  output logic [                          2:0] o_axi_awsize,
  output logic [                          1:0] o_axi_awburst,
  output logic [                          3:0] o_axi_awcache,
  output logic [                          2:0] o_axi_awprot,
  output logic                                 o_axi_wvalid,
  input  logic                                 i_axi_wready,
  output logic [                   AXI_DW-1:0] o_axi_wdata,
  output logic [                 AXI_DW/8-1:0] o_axi_wstrb,
  output logic                                 o_axi_wlast,
  input  logic                                 i_axi_bvalid,
  output logic                                 o_axi_bready,
  input  logic [                 AXI_IDW-1:0] i_axi_bid,
  input  logic [                          1:0] i_axi_bresp
);

  // REGISTER BUSES
  reg_req_t reg_fe_req;
  reg_rsp_t reg_fe_rsp;
  reg_req_t reg_itf_req;
  reg_rsp_t reg_itf_rsp;
  reg_req_t reg_time_req;
  reg_rsp_t reg_time_rsp;
  reg_req_t reg_sched_req;
  reg_rsp_t reg_sched_rsp;
  reg_req_t reg_code_req;
  reg_rsp_t reg_code_rsp;
  reg_req_t reg_acq_req;
  reg_rsp_t reg_acq_rsp;
  reg_req_t reg_loop_req;
  reg_rsp_t reg_loop_rsp;

  // FRONT END AND RING
  sidx_t                                 smp_cnt;
  logic                                  word_vld;
  widx_t                                 word_idx;
  logic       [NUM_STREAMS-1:0][WORD_W-1:0] word;
  logic                                  fe_running;
  logic                                  fe_ready;
  logic                                  fe_break;
  logic                                  irq_fe_applied;
  logic                                  irq_fe_hist;
  widx_t                                 wr_word;
  logic       [                    31:0] ring_overruns;
  ring_rd_t                              corr_rd;
  ring_rsp_t                             corr_rsp;
  ring_rd_t                              acq_rd;
  logic                                  acq_rd_ready;
  ring_rsp_t                             acq_rsp;

  // SCHEDULER, CODE AND CORRELATOR
  logic       [            NUM_CHAN-1:0] owner;
  logic       [            NUM_CHAN-1:0] chan_idle;
  chan_evt_t                             cfg_ignored;
  chan_evt_t                             pf;
  blk_t                                  blk;
  logic                                  prime_vld;
  prime_t                                prime;
  logic                                  prime_ready;
  chan_evt_t                             prime_done;
  chan_evt_t                             corr_retire;
  chan_evt_t                             code_retire;
  chan_evt_t                             corr_overrun;
  dump_evt_t                             dump_evt;
  logic       [                     6:0] dump_free;
  code_req_t                             code_req;
  code_taps_t                            code_taps;
  logic                                  dump_vld;
  dump_t                                 dump;
  logic                                  latch_vld;
  latch_t                                latch;
  logic                                  acq_cram_vld;
  logic       [             CRAM_AW-1:0] acq_cram_addr;
  logic                                  acq_cram_ready;
  logic                                  acq_cram_rvld;
  logic       [                    31:0] acq_cram_rdata;
  logic                                  cram_wr_vld;
  logic       [             CRAM_AW-1:0] cram_wr_addr;
  logic                                  hand_vld;
  arm_t                                  hand;
  logic                                  hand_ready;
  arm_result_t                           hand_result;
  logic                                  loop_vld;
  arm_t                                  loop_arm;
  logic                                  loop_ready;
  arm_result_t                           loop_result;
  logic       [                    15:0] loop_delay;
  logic                                  dump_loop;
  logic       [                     6:0] host_dump_free;
  logic       [                     6:0] loop_dump_free;
  logic                                  irq_loop;
  logic                                  irq_refused;
  logic                                  irq_overrun;

  // TIME BASE
  logic                                  time_valid;
  logic       [                     1:0] epoch_vld;
  sidx_t      [                     1:0] epoch_idx;
  logic       [                     1:0] epoch_open;
  sidx_t                                 epoch_done;
  logic                                  epoch_done_vld;
  sidx_t                                 progress_min;
  logic       [                1:0][6:0] latch_cnt;
  rec_word_t                             time_rec;
  logic                                  time_rec_ready;
  logic                                  irq_meas_overrun;
  logic                                  irq_tmark;
  logic                                  irq_pps;

  // RECORD SOURCES OF UNITS NOT IN THIS RELEASE
  rec_word_t                             loop_rec;
  logic                                  loop_rec_ready;
  rec_word_t                             acq_rec;
  logic                                  acq_rec_ready;
  logic       [               IRQ_W-1:0] irq_evt;

  chb_fe #(
    .NUM_STREAMS(NUM_STREAMS)
  ) u_fe (
    .i_core_clk     (i_core_clk),
    .i_core_rst_n   (i_core_rst_n),
    .i_smp_clk      (i_smp_clk),
    .i_smp_rst_n    (i_smp_rst_n),
    .i_smp_i        (i_smp_i),
    .i_smp_q        (i_smp_q),
    .o_smp_run      (o_smp_run),
    .o_smp_cnt      (smp_cnt),
    .i_reg          (reg_fe_req),
    .o_reg          (reg_fe_rsp),
    .o_word_vld     (word_vld),
    .o_word_idx     (word_idx),
    .o_word         (word),
    .o_running      (fe_running),
    .o_ready        (fe_ready),
    .o_break        (fe_break),
    .o_irq_applied  (irq_fe_applied),
    .o_irq_hist     (irq_fe_hist),
    .i_wr_word      (wr_word),
    .i_ring_overruns(ring_overruns)
  );

  chb_buf #(
    .NUM_STREAMS(NUM_STREAMS)
  ) u_buf (
    .i_clk         (i_core_clk),
    .i_rst_n       (i_core_rst_n),
    .i_break       (fe_break),
    .i_word_vld    (word_vld),
    .i_word_idx    (word_idx),
    .i_word        (word),
    .o_wr_word     (wr_word),
    .i_corr_rd     (corr_rd),
    .o_corr_rsp    (corr_rsp),
    .i_acq_rd      (acq_rd),
    .o_acq_rd_ready(acq_rd_ready),
    .o_acq_rsp     (acq_rsp),
    .o_overruns    (ring_overruns)
  );

  chb_sched u_sched (
    .i_clk           (i_core_clk),
    .i_rst_n         (i_core_rst_n),
    .i_reg           (reg_sched_req),
    .o_reg           (reg_sched_rsp),
    .i_fe_running    (fe_running),
    .i_break         (fe_break),
    .i_time_valid    (time_valid),
    .i_num_streams   (2'(NUM_STREAMS)),
    .i_has_loop      (HAS_LOOP),
    .i_wr_word       (wr_word),
    .i_owner         (owner),
    .i_cfg_ignored   (cfg_ignored),
    .o_chan_idle     (chan_idle),
    .o_pf            (pf),
    .o_blk           (blk),
    .o_prime_vld     (prime_vld),
    .o_prime         (prime),
    .i_prime_ready   (prime_ready),
    .i_prime_done    (prime_done),
    .i_corr_retire   (corr_retire),
    .i_code_retire   (code_retire),
    .i_overrun       (corr_overrun),
    .i_dump_evt      (dump_evt),
    .i_dump_free     (dump_free),
    .i_epoch_vld     (epoch_vld),
    .i_epoch_idx     (epoch_idx),
    .i_epoch_open    (epoch_open),
    .i_epoch_done    (epoch_done),
    .i_epoch_done_vld(epoch_done_vld),
    .o_progress_min  (progress_min),
    .o_latch_cnt     (latch_cnt),
    .i_hand_vld      (hand_vld),
    .i_hand          (hand),
    .o_hand_ready    (hand_ready),
    .o_hand_result   (hand_result),
    .i_loop_vld      (loop_vld),
    .i_loop          (loop_arm),
    .o_loop_ready    (loop_ready),
    .o_loop_result   (loop_result),
    .o_loop_delay    (loop_delay),
    .o_irq_refused   (irq_refused),
    .o_irq_overrun   (irq_overrun)
  );

  chb_code u_code (
    .i_clk         (i_core_clk),
    .i_rst_n       (i_core_rst_n),
    .i_reg         (reg_code_req),
    .o_reg         (reg_code_rsp),
    .i_chan_idle   (chan_idle),
    .i_has_loop    (HAS_LOOP),
    .o_owner       (owner),
    .o_cfg_ignored (cfg_ignored),
    .i_pf          (pf),
    .i_prime_vld   (prime_vld),
    .i_prime       (prime),
    .o_prime_ready (prime_ready),
    .o_prime_done  (prime_done),
    .i_req         (code_req),
    .o_taps        (code_taps),
    .o_retire      (code_retire),
    .i_acq_vld     (acq_cram_vld),
    .i_acq_addr    (acq_cram_addr),
    .o_acq_ready   (acq_cram_ready),
    .o_acq_rvld    (acq_cram_rvld),
    .o_acq_rdata   (acq_cram_rdata),
    .o_cram_wr_vld (cram_wr_vld),
    .o_cram_wr_addr(cram_wr_addr)
  );

  chb_corr u_corr (
    .i_clk     (i_core_clk),
    .i_rst_n   (i_core_rst_n),
    .i_pf      (pf),
    .i_blk     (blk),
    .o_ring_rd (corr_rd),
    .i_ring_rsp(corr_rsp),
    .o_code_req(code_req),
    .i_taps    (code_taps),
    .o_dump_vld(dump_vld),
    .o_dump    (dump),
    .o_dump_evt(dump_evt),
    .o_latch_vld(latch_vld),
    .o_latch   (latch),
    .o_retire  (corr_retire),
    .o_overrun (corr_overrun)
  );

  chb_time u_time (
    .i_core_clk      (i_core_clk),
    .i_core_rst_n    (i_core_rst_n),
    .i_smp_clk       (i_smp_clk),
    .i_smp_rst_n     (i_smp_rst_n),
    .i_smp_run       (o_smp_run),
    .i_smp_cnt       (smp_cnt),
    .i_time_mark     (i_time_mark),
    .o_pps           (o_pps),
    .i_reg           (reg_time_req),
    .o_reg           (reg_time_rsp),
    .i_fe_running    (fe_running),
    .i_break         (fe_break),
    .i_wr_word       (wr_word),
    .o_time_valid    (time_valid),
    .o_epoch_vld     (epoch_vld),
    .o_epoch_idx     (epoch_idx),
    .o_epoch_open    (epoch_open),
    .o_epoch_done    (epoch_done),
    .o_epoch_done_vld(epoch_done_vld),
    .i_progress_min  (progress_min),
    .i_latch_cnt     (latch_cnt),
    .i_latch_vld     (latch_vld),
    .i_latch         (latch),
    .o_rec           (time_rec),
    .i_rec_ready     (time_rec_ready),
    .o_irq_meas_overrun(irq_meas_overrun),
    .o_irq_tmark     (irq_tmark),
    .o_irq_pps       (irq_pps)
  );

  // INTERRUPT EVENTS
  always_comb begin
    irq_evt                   = '0;
    irq_evt[IRQ_CMD_REFUSED]  = irq_refused;
    irq_evt[IRQ_CHAN_OVERRUN] = irq_overrun;
    irq_evt[IRQ_MEAS_OVERRUN] = irq_meas_overrun;
    irq_evt[IRQ_STREAM_BREAK] = fe_break;
    irq_evt[IRQ_FE_APPLIED]   = irq_fe_applied;
    irq_evt[IRQ_HIST]         = irq_fe_hist;
    irq_evt[IRQ_TIME_MARK]    = irq_tmark;
    irq_evt[IRQ_PPS]          = irq_pps;
    irq_evt[IRQ_LOOP]         = irq_loop;
  end

  chb_host #(
    .NUM_STREAMS(NUM_STREAMS),
    .HAS_ITF    (HAS_ITF),
    .HAS_LOOP   (HAS_LOOP)
  ) u_host (
    .i_clk           (i_core_clk),
    .i_rst_n         (i_core_rst_n),
    .i_axil_awvalid  (i_axil_awvalid),
    .o_axil_awready  (o_axil_awready),
    .i_axil_awaddr   (i_axil_awaddr),
    .i_axil_awprot   (i_axil_awprot),
    .i_axil_wvalid   (i_axil_wvalid),
    .o_axil_wready   (o_axil_wready),
    .i_axil_wdata    (i_axil_wdata),
    .i_axil_wstrb    (i_axil_wstrb),
    .o_axil_bvalid   (o_axil_bvalid),
    .i_axil_bready   (i_axil_bready),
    .o_axil_bresp    (o_axil_bresp),
    .i_axil_arvalid  (i_axil_arvalid),
    .o_axil_arready  (o_axil_arready),
    .i_axil_araddr   (i_axil_araddr),
    .i_axil_arprot   (i_axil_arprot),
    .o_axil_rvalid   (o_axil_rvalid),
    .i_axil_rready   (i_axil_rready),
    .o_axil_rdata    (o_axil_rdata),
    .o_axil_rresp    (o_axil_rresp),
    .o_axi_awvalid   (o_axi_awvalid),
    .i_axi_awready   (i_axi_awready),
    .o_axi_awid      (o_axi_awid),
    .o_axi_awaddr    (o_axi_awaddr),
    .o_axi_awlen     (o_axi_awlen),
    .o_axi_awsize    (o_axi_awsize),
    .o_axi_awburst   (o_axi_awburst),
    .o_axi_awcache   (o_axi_awcache),
    .o_axi_awprot    (o_axi_awprot),
    .o_axi_wvalid    (o_axi_wvalid),
    .i_axi_wready    (i_axi_wready),
    .o_axi_wdata     (o_axi_wdata),
    .o_axi_wstrb     (o_axi_wstrb),
    .o_axi_wlast     (o_axi_wlast),
    .i_axi_bvalid    (i_axi_bvalid),
    .o_axi_bready    (o_axi_bready),
    .i_axi_bid       (i_axi_bid),
    .i_axi_bresp     (i_axi_bresp),
    .o_irq           (o_irq),
    .o_reg_fe        (reg_fe_req),
    .i_reg_fe        (reg_fe_rsp),
    .o_reg_itf       (reg_itf_req),
    .i_reg_itf       (reg_itf_rsp),
    .o_reg_time      (reg_time_req),
    .i_reg_time      (reg_time_rsp),
    .o_reg_sched     (reg_sched_req),
    .i_reg_sched     (reg_sched_rsp),
    .o_reg_code      (reg_code_req),
    .i_reg_code      (reg_code_rsp),
    .o_reg_acq       (reg_acq_req),
    .i_reg_acq       (reg_acq_rsp),
    .o_reg_loop      (reg_loop_req),
    .i_reg_loop      (reg_loop_rsp),
    .i_dump_vld      (dump_vld),
    .i_dump          (dump),
    .i_dump_loop     (dump_loop),
    .o_dump_free     (host_dump_free),
    .i_loop_rec      (loop_rec),
    .o_loop_rec_ready(loop_rec_ready),
    .i_time_rec      (time_rec),
    .o_time_rec_ready(time_rec_ready),
    .i_acq_rec       (acq_rec),
    .o_acq_rec_ready (acq_rec_ready),
    .i_irq_evt       (irq_evt),
    .i_time_valid    (time_valid),
    .i_fe_running    (fe_running),
    .i_fe_ready      (fe_ready)
  );

  // UNITS NOT IN THIS RELEASE
  // The interference, acquisition and loop units are not built yet. Their
  // register ranges read as zero, and their ports to the built units are
  // held idle.
  chb_reg_null u_itf_regs (
    .i_clk  (i_core_clk),
    .i_rst_n(i_core_rst_n),
    .i_reg  (reg_itf_req),
    .o_reg  (reg_itf_rsp)
  );

  chb_reg_null u_acq_regs (
    .i_clk  (i_core_clk),
    .i_rst_n(i_core_rst_n),
    .i_reg  (reg_acq_req),
    .o_reg  (reg_acq_rsp)
  );

  assign acq_rd        = '0;
  assign acq_cram_vld  = 1'b0;
  assign acq_cram_addr = '0;
  assign hand_vld      = 1'b0;
  assign hand          = '0;
  assign acq_rec       = '0;

  logic unused_absent;

  // Outputs towards the units that are not built
  assign unused_absent = ^{acq_rd_ready, acq_rsp, acq_cram_ready, acq_cram_rvld, acq_cram_rdata,
                           cram_wr_vld, cram_wr_addr, hand_ready, hand_result, acq_rec_ready};

  // LOOP ENGINE
  // A dump belongs to the engine when its channel is loop-owned as it arrives, and the host
  // keeps the same decision to place the loop record right after the dump's record.
  assign dump_loop = HAS_LOOP && owner[dump.head.chan];

  // Runs wait for room in both dump queues.
  assign dump_free = loop_dump_free < host_dump_free ? loop_dump_free : host_dump_free;

  if (HAS_LOOP) begin : g_loop
    chb_loop u_loop (
      .i_clk       (i_core_clk),
      .i_rst_n     (i_core_rst_n),
      .i_reg       (reg_loop_req),
      .o_reg       (reg_loop_rsp),
      .i_owner     (owner),
      .i_dump_vld  (dump_vld),
      .i_dump      (dump),
      .o_dump_free (loop_dump_free),
      .i_loop_delay(loop_delay),
      .o_arm_vld   (loop_vld),
      .o_arm       (loop_arm),
      .i_arm_ready (loop_ready),
      .i_arm_result(loop_result),
      .o_rec       (loop_rec),
      .i_rec_ready (loop_rec_ready),
      .o_irq       (irq_loop)
    );
  end else begin : g_no_loop
    chb_reg_null u_loop_regs (
      .i_clk  (i_core_clk),
      .i_rst_n(i_core_rst_n),
      .i_reg  (reg_loop_req),
      .o_reg  (reg_loop_rsp)
    );

    assign loop_dump_free = '1;
    assign loop_vld       = 1'b0;
    assign loop_arm       = '0;
    assign loop_rec       = '0;
    assign irq_loop       = 1'b0;

    logic unused_loop;
    assign unused_loop = ^{loop_ready, loop_result, loop_delay, loop_rec_ready};
  end

endmodule
