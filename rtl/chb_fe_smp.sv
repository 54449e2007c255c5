// Sample-domain side of the front end: run control, sample index, settings apply and word packing.
module chb_fe_smp
  import chb_pkg::*;
#(
    parameter  int NUM_STREAMS = 2,
    parameter  bit HAS_ITF     = 1'b0,
    parameter  bit HAS_WIDE    = 1'b0,
    parameter  int GAIN_W      = 12,
    parameter  int SHIFT_W     = 4,
    parameter  int LOG2_W      = 5,
    parameter  int HIST_W      = 22,
    parameter  int WIDE_HIST_W = 23,
    localparam int BINS        = 8,
    localparam int PAIR        = 2
) (
    input  logic                                                 i_clk,
    input  logic                                                 i_rst_n,
    input  logic  [NUM_STREAMS-1:0][            7:0]             i_smp_i,
    input  logic  [NUM_STREAMS-1:0][            7:0]             i_smp_q,
    input  logic  [       PAIR-1:0][            7:0]             i_wide_i,
    input  logic  [       PAIR-1:0][            7:0]             i_wide_q,
    output logic                                                 o_smp_run,
    output sidx_t                                                o_smp_cnt,
    // run handshake with the core
    input  logic                                                 i_run_req,
    output logic                                                 o_run_ack,
    output logic                                                 o_alive,
    output logic                                                 o_beat,
    input  logic                                                 i_mode,
    input  logic  [           31:0]                              i_if_step,
    // settings
    input  logic                                                 i_apply_vld,
    input  logic  [NUM_STREAMS-1:0][     GAIN_W-1:0]             i_apply_gain,
    input  logic  [NUM_STREAMS-1:0][    SHIFT_W-1:0]             i_apply_shift,
    input  logic  [     LOG2_W-1:0]                              i_apply_log2,
    input  logic  [NUM_STREAMS-1:0][   ITF_EN_W-1:0]             i_apply_itf_en,
    input  logic  [  ITF_CFG_W-1:0]                              i_apply_itf_cfg,
    input  logic  [     GAIN_W-1:0]                              i_apply_wide_gain,
    input  logic  [    SHIFT_W-1:0]                              i_apply_wide_shift,
    input  logic  [   ITF_EN_W-1:0]                              i_apply_wide_itf_en,
    output logic                                                 o_applied_vld,
    output sidx_t                                                o_applied_idx,
    input  logic                                                 i_applied_busy,
    // histogram snapshot
    output logic                                                 o_hist_vld,
    output logic  [NUM_STREAMS-1:0][       BINS-1:0][HIST_W-1:0] o_hist,
    output logic  [       BINS-1:0][WIDE_HIST_W-1:0]             o_wide_hist,
    input  logic                                                 i_hist_busy,
    // interference snapshot
    output logic                                                 o_itf_snap_vld,
    output logic  [NUM_STREAMS-1:0][ ITF_SNAP_W-1:0]             o_itf_snap,
    output logic  [ ITF_SNAP_W-1:0]                              o_wide_itf_snap,
    output logic  [           31:0]                              o_itf_seq,
    input  logic                                                 i_itf_snap_busy,
    // words into the sample FIFO
    output logic                                                 o_fifo_rst_n,
    output logic                                                 o_fifo_vld,
    output widx_t                                                o_fifo_idx,
    output logic  [NUM_STREAMS-1:0][     WORD_W-1:0]             o_fifo_word,
    output logic  [       PAIR-1:0][     WORD_W-1:0]             o_fifo_wide_word,
    input  logic                                                 i_fifo_ready
);

  localparam int WINDOW_W = 20;  // largest histogram window
  localparam widx_t APPLY_LEAD_WORDS = widx_t'(4);  // 64 samples
  localparam logic [LOG2_W-1:0] LOG2_RESET = FE_HIST_LOG2_RESET;

  // RUN CONTROL
  // After its own reset the sample side waits to see the request low, so a
  // request left high from before the reset never starts a run.
  logic  block_r;
  logic  beat_r;
  logic  run_r;
  logic  start;
  logic  stop;
  logic  clear;
  sidx_t count_r;

  assign start = i_run_req && !block_r && !run_r;
  assign stop  = run_r && !i_run_req;
  assign clear = start || stop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      block_r <= 1'b1;
      beat_r  <= 1'b0;
      run_r   <= 1'b0;
      count_r <= '0;
    end else begin
      beat_r <= !beat_r;
      if (!i_run_req) begin
        block_r <= 1'b0;
      end
      if (start) begin
        run_r <= 1'b1;
      end else if (stop) begin
        run_r <= 1'b0;
      end
      if (clear) begin
        count_r <= '0;
      end else if (run_r) begin
        count_r <= count_r + 1'b1;
      end
    end
  end

  assign o_smp_run    = run_r;
  assign o_smp_cnt    = count_r;
  assign o_run_ack    = run_r;
  assign o_alive      = !block_r;
  assign o_beat       = beat_r;

  // The FIFO write side enters reset at the same edge as the acknowledge
  // drops, so the core never reopens its read side over a stale write pointer.
  assign o_fifo_rst_n = i_rst_n && run_r && !stop;

  // APPLY SCHEDULE
  // The new settings go with the first sample whose index is a multiple of 16
  // and at least 64 after the one taken when they arrive.
  logic                                  armed_r;
  sidx_t                                 apply_idx_r;
  logic  [NUM_STREAMS-1:0][  GAIN_W-1:0] new_gain_r;
  logic  [NUM_STREAMS-1:0][ SHIFT_W-1:0] new_shift_r;
  logic  [     LOG2_W-1:0]               new_log2_r;
  logic  [NUM_STREAMS-1:0][ITF_EN_W-1:0] new_itf_en_r;
  logic  [  ITF_CFG_W-1:0]               new_itf_cfg_r;
  logic  [     GAIN_W-1:0]               new_wide_gain_r;
  logic  [    SHIFT_W-1:0]               new_wide_shift_r;
  logic  [   ITF_EN_W-1:0]               new_wide_itf_en_r;
  logic                                  apply_take;
  widx_t                                 apply_word;

  assign apply_word = count_r[SIDX_W-1:LANE_W] + APPLY_LEAD_WORDS + widx_t'(|count_r[LANE_W-1:0]);
  assign apply_take = run_r && armed_r && count_r == apply_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      armed_r <= 1'b0;
    end else if (i_apply_vld && run_r) begin
      armed_r <= 1'b1;
    end else if (apply_take) begin
      armed_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_apply_vld && run_r) begin
      apply_idx_r <= {apply_word, LANE_W'(0)};
      new_gain_r <= i_apply_gain;
      new_shift_r <= i_apply_shift;
      new_log2_r <= i_apply_log2;
      new_itf_en_r <= i_apply_itf_en;
      new_itf_cfg_r <= i_apply_itf_cfg;
      new_wide_gain_r <= i_apply_wide_gain;
      new_wide_shift_r <= i_apply_wide_shift;
      new_wide_itf_en_r <= i_apply_wide_itf_en;
    end
  end

  // SAMPLE PATHS
  logic [NUM_STREAMS-1:0]                        path_valid;
  logic [NUM_STREAMS-1:0]                        path_apply;
  logic [NUM_STREAMS-1:0][SMP_W-1:0]             q_i;
  logic [NUM_STREAMS-1:0][SMP_W-1:0]             q_q;
  logic [NUM_STREAMS-1:0][ BINS-1:0][HIST_W-1:0] counts;
  logic                                          out_valid;
  logic                                          out_apply;
  logic                                          window_end;
  logic [NUM_STREAMS-1:0]                        itf_snap_vld;

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_stream
    chb_fe_path #(
        .HAS_ITF(HAS_ITF),
        .GAIN_W (GAIN_W),
        .SHIFT_W(SHIFT_W)
    ) u_path (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_start       (clear),
        .i_take        (run_r),
        .i_apply       (apply_take),
        .i_mode        (i_mode),
        .i_if_step     (i_if_step),
        .i_smp_i       (i_smp_i[stream]),
        .i_smp_q       (i_smp_q[stream]),
        .i_new_gain    (new_gain_r[stream]),
        .i_new_shift   (new_shift_r[stream]),
        .i_new_itf_en  (new_itf_en_r[stream]),
        .i_new_itf_cfg (new_itf_cfg_r),
        .o_itf_snap_vld(itf_snap_vld[stream]),
        .o_itf_snap    (o_itf_snap[stream]),
        .o_valid       (path_valid[stream]),
        .o_apply       (path_apply[stream]),
        .o_q_i         (q_i[stream]),
        .o_q_q         (q_q[stream])
    );

    chb_fe_hist #(
        .COUNT_W(HIST_W)
    ) u_hist (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_start     (clear),
        .i_valid     (out_valid),
        .i_window_end(window_end),
        .i_q_i       (q_i[stream]),
        .i_q_q       (q_q[stream]),
        .o_counts    (counts[stream])
    );
  end

  assign out_valid = path_valid[0];
  assign out_apply = path_apply[0];

  // WIDE PATH
  // Its latency equals the main paths', so each pair leaves with the main
  // sample taken at the same edge and shares its window and word.
  logic                       wide_valid;
  logic                       wide_apply;
  logic                       wide_snap_vld;
  logic [PAIR-1:0][SMP_W-1:0] wide_q_i;
  logic [PAIR-1:0][SMP_W-1:0] wide_q_q;

  if (HAS_WIDE) begin : g_wide
    chb_fe_path #(
        .HAS_ITF(HAS_ITF),
        .GAIN_W (GAIN_W),
        .SHIFT_W(SHIFT_W),
        .SAMPLES(PAIR)
    ) u_wide (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_start       (clear),
        .i_take        (run_r),
        .i_apply       (apply_take),
        .i_mode        (1'b0),
        .i_if_step     ('0),
        .i_smp_i       (i_wide_i),
        .i_smp_q       (i_wide_q),
        .i_new_gain    (new_wide_gain_r),
        .i_new_shift   (new_wide_shift_r),
        .i_new_itf_en  (new_wide_itf_en_r),
        .i_new_itf_cfg (new_itf_cfg_r),
        .o_itf_snap_vld(wide_snap_vld),
        .o_itf_snap    (o_wide_itf_snap),
        .o_valid       (wide_valid),
        .o_apply       (wide_apply),
        .o_q_i         (wide_q_i),
        .o_q_q         (wide_q_q)
    );

    chb_fe_hist #(
        .COUNT_W(WIDE_HIST_W),
        .SAMPLES(PAIR)
    ) u_wide_hist (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_start     (clear),
        .i_valid     (out_valid),
        .i_window_end(window_end),
        .i_q_i       (wide_q_i),
        .i_q_q       (wide_q_q),
        .o_counts    (o_wide_hist)
    );
  end else begin : g_no_wide
    logic unused_wide;

    assign unused_wide = ^{
      i_wide_i, i_wide_q, new_wide_gain_r, new_wide_shift_r, new_wide_itf_en_r, wide_q_i, wide_q_q
    };
    assign wide_valid = out_valid;
    assign wide_apply = out_apply;
    assign wide_snap_vld = itf_snap_vld[0];
    assign wide_q_i = '0;
    assign wide_q_q = '0;
    assign o_wide_itf_snap = '0;
    assign o_wide_hist = '0;
  end

  // HISTOGRAM WINDOW
  // out_index_r is the low part of the index of the sample leaving the paths.
  logic [WINDOW_W-1:0] out_index_r;
  logic [  LOG2_W-1:0] log2_r;
  logic [  LOG2_W-1:0] log2;
  logic [WINDOW_W-1:0] window_mask;

  assign log2        = out_apply ? new_log2_r : log2_r;
  assign window_mask = WINDOW_W'((1 << log2) - 1);
  assign window_end  = out_valid && (out_index_r & window_mask) == window_mask;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      out_index_r <= '0;
      log2_r      <= LOG2_RESET;
    end else if (out_valid) begin
      out_index_r <= out_index_r + 1'b1;
      log2_r      <= log2;
    end
  end

  assign o_hist_vld = window_end;
  assign o_hist     = counts;

  // INTERFERENCE SNAPSHOT
  logic [31:0] itf_seq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      itf_seq_r <= '0;
    end else if (itf_snap_vld[0]) begin
      itf_seq_r <= itf_seq_r + 1'b1;
    end
  end

  // The count goes out with its own snapshot, one ahead of the register.
  assign o_itf_snap_vld = itf_snap_vld[0];
  assign o_itf_seq      = itf_seq_r + 1'b1;

  // APPLIED REPORT
  logic applied_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      applied_r <= 1'b0;
    end else begin
      applied_r <= out_valid && out_apply;
    end
  end

  assign o_applied_vld = applied_r;
  assign o_applied_idx = apply_idx_r;

  // WORD PACKING
  // Samples shift in from the top, so after 16 of them the first sits in byte 0.
  logic  [NUM_STREAMS-1:0][WORD_W-1:0] pack_r;
  logic  [NUM_STREAMS-1:0][WORD_W-1:0] packed_word;
  logic                                fifo_vld_r;
  widx_t                               fifo_idx_r;
  logic  [NUM_STREAMS-1:0][WORD_W-1:0] fifo_word_r;
  widx_t                               word_count_r;
  logic                                word_done;

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_pack
    assign packed_word[stream] = {q_q[stream], q_i[stream], pack_r[stream][WORD_W-1:2*SMP_W]};
  end

  assign word_done = out_valid && out_index_r[LANE_W-1:0] == '1;

  always_ff @(posedge i_clk) begin
    if (out_valid) begin
      pack_r <= packed_word;
    end
    if (word_done) begin
      fifo_word_r <= packed_word;
      fifo_idx_r  <= word_count_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      fifo_vld_r   <= 1'b0;
      word_count_r <= '0;
    end else begin
      fifo_vld_r <= word_done;
      if (word_done) begin
        word_count_r <= word_count_r + 1'b1;
      end
    end
  end

  assign o_fifo_vld  = fifo_vld_r;
  assign o_fifo_idx  = fifo_idx_r;
  assign o_fifo_word = fifo_word_r;

  // WIDE WORD PACKING
  // A main word's 16 clocks bring 32 wide samples, so the two wide words fill
  // together, word 2w in the lower half.
  if (HAS_WIDE) begin : g_wide_pack
    logic [PAIR*WORD_W-1:4*SMP_W] wide_pack_r;
    logic [      PAIR*WORD_W-1:0] wide_packed;
    logic [      PAIR*WORD_W-1:0] fifo_wide_r;

    assign wide_packed = {wide_q_q[1], wide_q_i[1], wide_q_q[0], wide_q_i[0], wide_pack_r};

    always_ff @(posedge i_clk) begin
      if (out_valid) begin
        wide_pack_r <= wide_packed[PAIR*WORD_W-1:4*SMP_W];
      end
      if (word_done) begin
        fifo_wide_r <= wide_packed;
      end
    end

    assign o_fifo_wide_word = fifo_wide_r;
  end else begin : g_no_wide_pack
    assign o_fifo_wide_word = '0;
  end

  // ASSERTIONS
  // The core stops reading only when it ends the run, and it drops the request at the same
  // edge, so a refused word belongs to a run whose stop arrives here within a few clocks.
  fifo_never_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !run_r)
      o_fifo_vld && !i_fifo_ready |-> ##[0:4] !i_run_req);

  hist_handshake_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hist_vld |-> !i_hist_busy);

  applied_handshake_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_applied_vld |-> !i_applied_busy);

  one_apply_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apply_vld && run_r |-> !armed_r);

  streams_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      path_valid == '0 || (path_valid == '1 && path_apply == {NUM_STREAMS{out_apply}}));

  snapshots_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      itf_snap_vld == '0 || itf_snap_vld == '1);

  wide_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wide_valid == out_valid && (!out_valid || wide_apply == out_apply)
      && wide_snap_vld == itf_snap_vld[0]);

  itf_handshake_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_itf_snap_vld |-> !i_itf_snap_busy);

  index_steps_by_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && run_r && !stop |=> count_r == $past(
      count_r
  ) + 1'b1);

  no_run_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_smp_run);

endmodule
