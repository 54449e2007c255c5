// Front end: per-stream sample paths in the sample domain and their crossing into the core.
module chb_fe
  import chb_pkg::*;
#(
    parameter int NUM_STREAMS = 2,
    parameter bit HAS_ITF     = 1'b0,
    parameter bit HAS_WIDE    = 1'b0
) (
    input  logic                                       i_core_clk,
    input  logic                                       i_core_rst_n,
    input  logic                                       i_smp_clk,
    input  logic                                       i_smp_rst_n,
    input  logic     [NUM_STREAMS-1:0][           7:0] i_smp_i,
    input  logic     [NUM_STREAMS-1:0][           7:0] i_smp_q,
    input  logic     [            1:0][           7:0] i_wide_i,
    input  logic     [            1:0][           7:0] i_wide_q,
    output logic                                       o_smp_run,
    output sidx_t                                      o_smp_cnt,
    input  reg_req_t                                   i_reg,
    output reg_rsp_t                                   o_reg,
    output logic                                       o_word_vld,
    output widx_t                                      o_word_idx,
    output logic     [NUM_STREAMS-1:0][    WORD_W-1:0] o_word,
    output logic     [            1:0][    WORD_W-1:0] o_wide_word,
    output logic                                       o_running,
    output logic                                       o_ready,
    output logic                                       o_break,
    output logic                                       o_irq_applied,
    output logic                                       o_irq_hist,
    input  widx_t                                      i_wr_word,
    input  widx_t                                      i_wr_word2,
    input  logic     [           31:0]                 i_ring_overruns,
    // interference settings and snapshots, core domain
    input  logic     [NUM_STREAMS-1:0][  ITF_EN_W-1:0] i_itf_en,
    input  logic     [  ITF_CFG_W-1:0]                 i_itf_cfg,
    input  logic     [   ITF_EN_W-1:0]                 i_itf_wide_en,
    output logic                                       o_itf_snap_vld,
    output logic     [NUM_STREAMS-1:0][ITF_SNAP_W-1:0] o_itf_snap,
    output logic     [ ITF_SNAP_W-1:0]                 o_itf_wide_snap,
    output logic     [           31:0]                 o_itf_seq
);

  localparam int GAIN_W = 12;
  localparam int SHIFT_W = 4;
  localparam int LOG2_W = 5;
  localparam int HIST_W = 22;  // two components per sample over up to 2^20 samples
  localparam int WIDE_HIST_W = 23;  // four components per main sample
  localparam int BINS = 8;
  localparam int PAIR = 2;
  localparam int WIDE_APPLY_W = HAS_WIDE ? GAIN_W + SHIFT_W : 0;
  localparam int APPLY_W = NUM_STREAMS * (GAIN_W + SHIFT_W) + LOG2_W + WIDE_APPLY_W;
  localparam int HIST_DATA_W = NUM_STREAMS * BINS * HIST_W + (HAS_WIDE ? BINS * WIDE_HIST_W : 0);
  localparam int FIFO_W = WIDX_W + (NUM_STREAMS + (HAS_WIDE ? PAIR : 0)) * WORD_W;
  localparam int FIFO_ADDR_W = 3;  // eight entries, which the array keeps in flops
  localparam int ITF_APPLY_W = (NUM_STREAMS + (HAS_WIDE ? 1 : 0)) * ITF_EN_W + ITF_CFG_W;
  localparam int ITF_SNAPS_W = (NUM_STREAMS + (HAS_WIDE ? 1 : 0)) * ITF_SNAP_W + 32;
  localparam int APPLY_BUS_W = APPLY_W + (HAS_ITF ? ITF_APPLY_W : 0);

  // RUN HANDSHAKE
  logic core_req;
  logic smp_req;
  logic smp_ack;
  logic core_ack;
  logic smp_alive;
  logic core_alive;
  logic smp_beat;
  logic core_beat;

  // The request reads as set while the sample side leaves reset, so it waits
  // for the core to show a request that is really low before it can start.
  chb_sync_bit #(
      .RESET_VALUE(1'b1)
  ) u_sync_req (
      .i_clk  (i_smp_clk),
      .i_rst_n(i_smp_rst_n),
      .i_d    (core_req),
      .o_q    (smp_req)
  );

  // The acknowledge reads as set while the core leaves reset, so the core
  // waits for the sample side to show that it has stopped.
  chb_sync_bit #(
      .RESET_VALUE(1'b1)
  ) u_sync_ack (
      .i_clk  (i_core_clk),
      .i_rst_n(i_core_rst_n),
      .i_d    (smp_ack),
      .o_q    (core_ack)
  );

  chb_sync_bit #(
      .RESET_VALUE(1'b0)
  ) u_sync_alive (
      .i_clk  (i_core_clk),
      .i_rst_n(i_core_rst_n),
      .i_d    (smp_alive),
      .o_q    (core_alive)
  );

  chb_sync_bit #(
      .RESET_VALUE(1'b0)
  ) u_sync_beat (
      .i_clk  (i_core_clk),
      .i_rst_n(i_core_rst_n),
      .i_d    (smp_beat),
      .o_q    (core_beat)
  );

  // SETTINGS TO THE SAMPLE SIDE
  logic                                 apply_vld;
  logic                                 apply_busy;
  logic [NUM_STREAMS-1:0][  GAIN_W-1:0] apply_gain;
  logic [NUM_STREAMS-1:0][ SHIFT_W-1:0] apply_shift;
  logic [     LOG2_W-1:0]               apply_log2;
  logic                                 smp_apply_vld;
  logic [NUM_STREAMS-1:0][  GAIN_W-1:0] smp_apply_gain;
  logic [NUM_STREAMS-1:0][ SHIFT_W-1:0] smp_apply_shift;
  logic [     LOG2_W-1:0]               smp_apply_log2;
  logic [     GAIN_W-1:0]               apply_wide_gain;
  logic [    SHIFT_W-1:0]               apply_wide_shift;
  logic [     GAIN_W-1:0]               smp_apply_wide_gain;
  logic [    SHIFT_W-1:0]               smp_apply_wide_shift;
  logic [   ITF_EN_W-1:0]               smp_apply_wide_itf_en;
  logic [    APPLY_W-1:0]               fe_bus;
  logic [    APPLY_W-1:0]               smp_fe_bus;

  logic [NUM_STREAMS-1:0][ITF_EN_W-1:0] smp_apply_itf_en;
  logic [  ITF_CFG_W-1:0]               smp_apply_itf_cfg;
  logic [APPLY_BUS_W-1:0]               apply_bus;
  logic [APPLY_BUS_W-1:0]               smp_apply_bus;

  // The wide stream's and the interference settings ride on the same
  // transfer, so they reach the sample side together with the main settings.
  if (HAS_WIDE) begin : g_apply_wide
    assign fe_bus = {apply_gain, apply_shift, apply_log2, apply_wide_gain, apply_wide_shift};
    assign {smp_apply_gain, smp_apply_shift, smp_apply_log2, smp_apply_wide_gain,
            smp_apply_wide_shift} = smp_fe_bus;
  end else begin : g_apply_main
    logic unused_wide_settings;

    assign unused_wide_settings = ^{apply_wide_gain, apply_wide_shift};
    assign fe_bus = {apply_gain, apply_shift, apply_log2};
    assign {smp_apply_gain, smp_apply_shift, smp_apply_log2} = smp_fe_bus;
    assign smp_apply_wide_gain = FE_GAIN_RESET;
    assign smp_apply_wide_shift = FE_DC_SHIFT_RESET;
  end

  if (HAS_ITF && HAS_WIDE) begin : g_apply_itf_wide
    assign apply_bus = {fe_bus, i_itf_en, i_itf_cfg, i_itf_wide_en};
    assign {smp_fe_bus, smp_apply_itf_en, smp_apply_itf_cfg, smp_apply_wide_itf_en} = smp_apply_bus;
  end else if (HAS_ITF) begin : g_apply_itf
    logic unused_itf_wide_settings;

    assign unused_itf_wide_settings = ^i_itf_wide_en;
    assign apply_bus = {fe_bus, i_itf_en, i_itf_cfg};
    assign {smp_fe_bus, smp_apply_itf_en, smp_apply_itf_cfg} = smp_apply_bus;
    assign smp_apply_wide_itf_en = '0;
  end else begin : g_apply
    logic unused_itf_settings;

    assign unused_itf_settings = ^{i_itf_en, i_itf_cfg, i_itf_wide_en};
    assign apply_bus = fe_bus;
    assign smp_fe_bus = smp_apply_bus;
    assign smp_apply_itf_en = '0;
    assign smp_apply_itf_cfg = '0;
    assign smp_apply_wide_itf_en = '0;
  end

  chb_sync_data #(
      .WIDTH(APPLY_BUS_W)
  ) u_sync_apply (
      .i_src_clk  (i_core_clk),
      .i_src_rst_n(i_core_rst_n),
      .i_valid    (apply_vld),
      .i_data     (apply_bus),
      .o_busy     (apply_busy),
      .i_dst_clk  (i_smp_clk),
      .i_dst_rst_n(i_smp_rst_n),
      .o_valid    (smp_apply_vld),
      .o_data     (smp_apply_bus)
  );

  // APPLIED INDEX AND HISTOGRAM TO THE CORE
  logic                                                 smp_applied_vld;
  sidx_t                                                smp_applied_idx;
  logic                                                 smp_applied_busy;
  logic                                                 core_applied_vld;
  sidx_t                                                core_applied_idx;
  logic                                                 smp_hist_vld;
  logic  [NUM_STREAMS-1:0][       BINS-1:0][HIST_W-1:0] smp_hist;
  logic                                                 smp_hist_busy;
  logic                                                 core_hist_vld;
  logic  [NUM_STREAMS-1:0][       BINS-1:0][HIST_W-1:0] core_hist;
  logic  [       BINS-1:0][WIDE_HIST_W-1:0]             smp_wide_hist;
  logic  [       BINS-1:0][WIDE_HIST_W-1:0]             core_wide_hist;
  logic  [HIST_DATA_W-1:0]                              smp_hist_data;
  logic  [HIST_DATA_W-1:0]                              core_hist_data;

  // Both histograms of a window cross in one transfer.
  if (HAS_WIDE) begin : g_hist_wide
    assign smp_hist_data = {smp_hist, smp_wide_hist};
    assign {core_hist, core_wide_hist} = core_hist_data;
  end else begin : g_hist
    logic unused_wide_hist;

    assign unused_wide_hist = ^smp_wide_hist;
    assign smp_hist_data = smp_hist;
    assign core_hist = core_hist_data;
    assign core_wide_hist = '0;
  end

  chb_sync_data #(
      .WIDTH(SIDX_W)
  ) u_sync_applied (
      .i_src_clk  (i_smp_clk),
      .i_src_rst_n(i_smp_rst_n),
      .i_valid    (smp_applied_vld),
      .i_data     (smp_applied_idx),
      .o_busy     (smp_applied_busy),
      .i_dst_clk  (i_core_clk),
      .i_dst_rst_n(i_core_rst_n),
      .o_valid    (core_applied_vld),
      .o_data     (core_applied_idx)
  );

  chb_sync_data #(
      .WIDTH(HIST_DATA_W)
  ) u_sync_hist (
      .i_src_clk  (i_smp_clk),
      .i_src_rst_n(i_smp_rst_n),
      .i_valid    (smp_hist_vld),
      .i_data     (smp_hist_data),
      .o_busy     (smp_hist_busy),
      .i_dst_clk  (i_core_clk),
      .i_dst_rst_n(i_core_rst_n),
      .o_valid    (core_hist_vld),
      .o_data     (core_hist_data)
  );

  // INTERFERENCE SNAPSHOTS TO THE CORE
  logic                                   smp_itf_snap_vld;
  logic [NUM_STREAMS-1:0][ITF_SNAP_W-1:0] smp_itf_snap;
  logic [           31:0]                 smp_itf_seq;
  logic                                   smp_itf_snap_busy;
  logic [ ITF_SNAP_W-1:0]                 smp_itf_wide_snap;
  logic [ITF_SNAPS_W-1:0]                 smp_itf_snaps;
  logic [ITF_SNAPS_W-1:0]                 core_itf_snaps;

  if (HAS_WIDE) begin : g_snap_wide
    assign smp_itf_snaps = {smp_itf_snap, smp_itf_wide_snap, smp_itf_seq};
    assign {o_itf_snap, o_itf_wide_snap, o_itf_seq} = core_itf_snaps;
  end else begin : g_snap_main
    logic unused_itf_wide_snap;

    assign unused_itf_wide_snap = ^smp_itf_wide_snap;
    assign smp_itf_snaps = {smp_itf_snap, smp_itf_seq};
    assign {o_itf_snap, o_itf_seq} = core_itf_snaps;
    assign o_itf_wide_snap = '0;
  end

  if (HAS_ITF) begin : g_snap_itf
    chb_sync_data #(
        .WIDTH(ITF_SNAPS_W)
    ) u_sync_itf (
        .i_src_clk  (i_smp_clk),
        .i_src_rst_n(i_smp_rst_n),
        .i_valid    (smp_itf_snap_vld),
        .i_data     (smp_itf_snaps),
        .o_busy     (smp_itf_snap_busy),
        .i_dst_clk  (i_core_clk),
        .i_dst_rst_n(i_core_rst_n),
        .o_valid    (o_itf_snap_vld),
        .o_data     (core_itf_snaps)
    );
  end else begin : g_no_snap
    logic unused_itf_snap;

    assign unused_itf_snap   = ^{smp_itf_snap_vld, smp_itf_snaps};
    assign smp_itf_snap_busy = 1'b0;
    assign o_itf_snap_vld    = 1'b0;
    assign core_itf_snaps    = '0;
  end

  // SAMPLE FIFO
  logic                                fifo_wr_rst_n;
  logic                                fifo_wr_vld;
  logic                                fifo_wr_ready;
  widx_t                               fifo_wr_idx;
  logic  [NUM_STREAMS-1:0][WORD_W-1:0] fifo_wr_word;
  logic  [  FIFO_ADDR_W:0]             fifo_wr_level;
  logic                                fifo_rd_rst_n;
  logic                                fifo_rd_vld;
  logic                                fifo_rd_ready;
  widx_t                               fifo_rd_idx;
  logic  [NUM_STREAMS-1:0][WORD_W-1:0] fifo_rd_word;
  logic  [       PAIR-1:0][WORD_W-1:0] fifo_wr_wide_word;
  logic  [       PAIR-1:0][WORD_W-1:0] fifo_rd_wide_word;
  logic  [     FIFO_W-1:0]             fifo_wr_data;
  logic  [     FIFO_W-1:0]             fifo_rd_data;

  // One entry holds main word w of every main stream and wide words 2w and
  // 2w + 1, so the wide stream needs no index of its own.
  if (HAS_WIDE) begin : g_fifo_wide
    assign fifo_wr_data = {fifo_wr_idx, fifo_wr_word, fifo_wr_wide_word};
    assign {fifo_rd_idx, fifo_rd_word, fifo_rd_wide_word} = fifo_rd_data;
  end else begin : g_fifo
    logic unused_fifo_wide;

    assign unused_fifo_wide = ^fifo_wr_wide_word;
    assign fifo_wr_data = {fifo_wr_idx, fifo_wr_word};
    assign {fifo_rd_idx, fifo_rd_word} = fifo_rd_data;
    assign fifo_rd_wide_word = '0;
  end

  chb_async_fifo #(
      .WIDTH (FIFO_W),
      .ADDR_W(FIFO_ADDR_W)
  ) u_fifo (
      .i_wr_clk  (i_smp_clk),
      .i_wr_rst_n(fifo_wr_rst_n),
      .i_wr_valid(fifo_wr_vld),
      .o_wr_ready(fifo_wr_ready),
      .i_wr_data (fifo_wr_data),
      .o_wr_level(fifo_wr_level),
      .i_rd_clk  (i_core_clk),
      .i_rd_rst_n(fifo_rd_rst_n),
      .o_rd_valid(fifo_rd_vld),
      .i_rd_ready(fifo_rd_ready),
      .o_rd_data (fifo_rd_data)
  );

  // SAMPLE DOMAIN
  logic        run_mode;
  logic [31:0] run_step;

  chb_fe_smp #(
      .NUM_STREAMS(NUM_STREAMS),
      .HAS_ITF    (HAS_ITF),
      .HAS_WIDE   (HAS_WIDE),
      .GAIN_W     (GAIN_W),
      .SHIFT_W    (SHIFT_W),
      .LOG2_W     (LOG2_W),
      .HIST_W     (HIST_W),
      .WIDE_HIST_W(WIDE_HIST_W)
  ) u_smp (
      .i_clk              (i_smp_clk),
      .i_rst_n            (i_smp_rst_n),
      .i_smp_i            (i_smp_i),
      .i_smp_q            (i_smp_q),
      .i_wide_i           (i_wide_i),
      .i_wide_q           (i_wide_q),
      .o_smp_run          (o_smp_run),
      .o_smp_cnt          (o_smp_cnt),
      .i_run_req          (smp_req),
      .o_run_ack          (smp_ack),
      .o_alive            (smp_alive),
      .o_beat             (smp_beat),
      .i_mode             (run_mode),
      .i_if_step          (run_step),
      .i_apply_vld        (smp_apply_vld),
      .i_apply_gain       (smp_apply_gain),
      .i_apply_shift      (smp_apply_shift),
      .i_apply_log2       (smp_apply_log2),
      .i_apply_itf_en     (smp_apply_itf_en),
      .i_apply_itf_cfg    (smp_apply_itf_cfg),
      .i_apply_wide_gain  (smp_apply_wide_gain),
      .i_apply_wide_shift (smp_apply_wide_shift),
      .i_apply_wide_itf_en(smp_apply_wide_itf_en),
      .o_applied_vld      (smp_applied_vld),
      .o_applied_idx      (smp_applied_idx),
      .i_applied_busy     (smp_applied_busy),
      .o_hist_vld         (smp_hist_vld),
      .o_hist             (smp_hist),
      .o_wide_hist        (smp_wide_hist),
      .i_hist_busy        (smp_hist_busy),
      .o_itf_snap_vld     (smp_itf_snap_vld),
      .o_itf_snap         (smp_itf_snap),
      .o_wide_itf_snap    (smp_itf_wide_snap),
      .o_itf_seq          (smp_itf_seq),
      .i_itf_snap_busy    (smp_itf_snap_busy),
      .o_fifo_rst_n       (fifo_wr_rst_n),
      .o_fifo_vld         (fifo_wr_vld),
      .o_fifo_idx         (fifo_wr_idx),
      .o_fifo_word        (fifo_wr_word),
      .o_fifo_wide_word   (fifo_wr_wide_word),
      .i_fifo_ready       (fifo_wr_ready)
  );

  // CORE DOMAIN
  chb_fe_core #(
      .NUM_STREAMS(NUM_STREAMS),
      .HAS_WIDE   (HAS_WIDE),
      .GAIN_W     (GAIN_W),
      .SHIFT_W    (SHIFT_W),
      .LOG2_W     (LOG2_W),
      .HIST_W     (HIST_W),
      .WIDE_HIST_W(WIDE_HIST_W)
  ) u_core (
      .i_clk             (i_core_clk),
      .i_rst_n           (i_core_rst_n),
      .i_reg             (i_reg),
      .o_reg             (o_reg),
      .o_run_req         (core_req),
      .i_run_ack         (core_ack),
      .i_alive           (core_alive),
      .i_beat            (core_beat),
      .o_mode            (run_mode),
      .o_if_step         (run_step),
      .o_apply_vld       (apply_vld),
      .o_apply_gain      (apply_gain),
      .o_apply_shift     (apply_shift),
      .o_apply_log2      (apply_log2),
      .o_apply_wide_gain (apply_wide_gain),
      .o_apply_wide_shift(apply_wide_shift),
      .i_apply_busy      (apply_busy),
      .i_applied_vld     (core_applied_vld),
      .i_applied_idx     (core_applied_idx),
      .i_hist_vld        (core_hist_vld),
      .i_hist            (core_hist),
      .i_wide_hist       (core_wide_hist),
      .o_fifo_rst_n      (fifo_rd_rst_n),
      .i_fifo_vld        (fifo_rd_vld),
      .i_fifo_idx        (fifo_rd_idx),
      .i_fifo_word       (fifo_rd_word),
      .i_fifo_wide_word  (fifo_rd_wide_word),
      .o_fifo_ready      (fifo_rd_ready),
      .o_word_vld        (o_word_vld),
      .o_word_idx        (o_word_idx),
      .o_word            (o_word),
      .o_wide_word       (o_wide_word),
      .o_running         (o_running),
      .o_ready           (o_ready),
      .o_break           (o_break),
      .o_irq_applied     (o_irq_applied),
      .o_irq_hist        (o_irq_hist),
      .i_wr_word         (i_wr_word),
      .i_wr_word2        (i_wr_word2),
      .i_ring_overruns   (i_ring_overruns)
  );

  // ASSERTIONS
  // The core drains the FIFO every cycle, so it never holds more than a few words.
  fifo_level_low :
  assert property (@(posedge i_smp_clk) disable iff (!fifo_wr_rst_n) fifo_wr_level <= (FIFO_ADDR_W + 1)'(4));

endmodule
