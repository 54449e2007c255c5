// Formal wrapper of the detector's realignment of the cell stream into frames at even gaps.
module chb_det_power_fv
  import chb_pkg::*;
  import chb_acq_pkg::*;
  import chb_det_pkg::*;
#(
    parameter int MIN_FRAME_W = 1
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_flush,
    input logic                      i_frame_try,
    input logic     [FFT_SIZE_W-1:0] i_size,
    input row_tag_t                  i_tag,
    input logic                      i_pick
);

  // Cycles from a cell at the input to its position at the output, when its frame is taken on
  // time, and one more when it is taken late.
  localparam int LATENCY = 8;
  localparam int AGE_W = $clog2(LATENCY + (1 << (MIN_FRAME_W + 2)) + 2);
  localparam int FRAMES_W = 3;

  // RESET
  // The first two cycles are a reset, and later resets are free.
  logic [1:0] reset_edges_r = '0;
  logic       rst_n;
  logic       flush;

  always_ff @(posedge i_clk) reset_edges_r <= {reset_edges_r[0], 1'b1};

  assign rst_n = reset_edges_r[1] && i_rst_n;
  assign flush = rst_n && i_flush;

  // CELLS IN
  // Frames of 2^MIN_FRAME_W to 4 * 2^MIN_FRAME_W cells, each cell in the cycle after the one
  // before, with any gap between frames and one tag for the frame. A flush ends the frame in
  // flight. The cell values are zero, because the power data path is not under proof.
  logic                       gen_act_r;
  logic      [    FFT_AW-1:0] gen_pos_r;
  logic      [FFT_SIZE_W-1:0] gen_size_r;
  row_tag_t                   gen_tag_r;
  logic                       go;
  logic      [FFT_SIZE_W-1:0] size;
  logic      [    FFT_AW-1:0] pos;
  logic      [    FFT_AW-1:0] last;
  fft_cell_t                  in_cell;

  assign go   = rst_n && !i_flush && (gen_act_r || i_frame_try);
  assign size = gen_act_r ? gen_size_r : i_size > FFT_SIZE_W'(2) ? FFT_SIZE_W'(2) : i_size;
  assign pos  = gen_act_r ? gen_pos_r : '0;
  assign last = FFT_AW'((1 << (MIN_FRAME_W + 32'(size))) - 1);

  always_comb begin
    in_cell        = '0;
    in_cell.vld    = go;
    in_cell.sop    = !gen_act_r;
    in_cell.eop    = pos == last;
    in_cell.exp.s0 = EXP_W'(EXP_MIN);
    in_cell.tag    = gen_act_r ? gen_tag_r : i_tag;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n || i_flush) begin
      gen_act_r <= 1'b0;
    end else if (go) begin
      gen_act_r <= pos != last;
    end
    gen_pos_r <= pos + 1'b1;
    if (!gen_act_r) begin
      gen_size_r <= size;
      gen_tag_r  <= i_tag;
    end
  end

  // UNIT
  cell_pos_t             out_pos;
  logic      [POW_W-1:0] power;

  chb_det_power u_power (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_flush(flush),
      .i_cell (in_cell),
      .o_pos  (out_pos),
      .o_power(power)
  );

  logic unused_power;
  assign unused_power = ^power;

  // FRAMES IN FLIGHT
  // Frames in and out, and cells in by age, cleared with the unit by a reset or a flush.
  logic [FRAMES_W-1:0] frames_r;
  logic [ LATENCY+1:1] cells_r;
  logic                out_started_r;  // a frame has left since the flush
  logic                out_gap_odd_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n || i_flush) begin
      frames_r      <= '0;
      cells_r       <= '0;
      out_started_r <= 1'b0;
      out_gap_odd_r <= 1'b0;
    end else begin
      frames_r <= frames_r + FRAMES_W'(go && in_cell.sop) - FRAMES_W'(out_pos.vld && out_pos.sop);
      cells_r  <= {cells_r[LATENCY:1], go};
      if (out_pos.vld) begin
        out_started_r <= 1'b1;
        out_gap_odd_r <= 1'b0;
      end else begin
        out_gap_odd_r <= !out_gap_odd_r;
      end
    end
  end

  // PICKED FRAME
  // One freely chosen frame is followed by its age. Its first cell leaves on time or one cycle
  // late, and the rest follow it without a gap.
  logic                      pick_r;
  logic     [     AGE_W-1:0] pick_age_r;
  logic                      pick_late_r;
  logic     [FFT_SIZE_W-1:0] pick_size_r;
  row_tag_t                  pick_tag_r;
  logic     [    FFT_AW-1:0] pick_last;
  logic                      pick_on_time;
  logic                      pick_late;
  logic     [     AGE_W-1:0] out_index;
  logic                      pick_out;
  logic                      pick_end;

  assign pick_last = FFT_AW'((1 << (MIN_FRAME_W + 32'(pick_size_r))) - 1);
  assign pick_on_time = pick_age_r == AGE_W'(LATENCY) && out_pos.vld && out_pos.sop;
  assign pick_late = pick_age_r == AGE_W'(LATENCY) ? !pick_on_time : pick_late_r;
  assign out_index = pick_age_r - AGE_W'(LATENCY) - AGE_W'(pick_late);
  assign pick_out = pick_r && pick_age_r >= AGE_W'(LATENCY) + AGE_W'(pick_late)
      && 32'(out_index) <= 32'(pick_last);
  assign pick_end = pick_out && 32'(out_index) == 32'(pick_last);

  always_ff @(posedge i_clk) begin
    if (!rst_n || i_flush || pick_end) begin
      pick_r <= 1'b0;
    end else if (go && in_cell.sop && i_pick && !pick_r) begin
      pick_r <= 1'b1;
    end
    if (!pick_r) begin
      pick_age_r  <= AGE_W'(1);
      pick_late_r <= 1'b0;
      pick_size_r <= size;
      pick_tag_r  <= in_cell.tag;
    end else begin
      pick_age_r  <= pick_age_r + 1'b1;
      pick_late_r <= pick_late;
    end
  end

  // ASSERTIONS
  // Every cell leaves on time or one cycle late, a frame leaves whole with its own tag and
  // positions, no frame leaves that did not enter, and frames leave at even gaps.
  cells_on_time :
  assert property (@(posedge i_clk) !(rst_n && out_pos.vld) || cells_r[LATENCY] || cells_r[LATENCY+1]);

  picked_frame :
  assert property (@(posedge i_clk) !(rst_n && pick_out)
      || out_pos.vld && out_pos.sop == (out_index == '0) && out_pos.eop == (32'(out_index) == 32'(pick_last))
      && 32'(out_pos.bin) == 32'(out_index) && out_pos.tag == pick_tag_r);

  frame_of_an_input :
  assert property (@(posedge i_clk) !(rst_n && out_pos.vld && out_pos.sop) || frames_r != '0);

  nothing_left :
  assert property (@(posedge i_clk) !(rst_n && cells_r == '0 && !gen_act_r)
      || frames_r == '0 && !out_pos.vld);

  even_gaps :
  assert property (@(posedge i_clk) !(rst_n && out_pos.vld && out_pos.sop && out_started_r)
      || !out_gap_odd_r);

  // COVER
  picked_late :
  cover property (@(posedge i_clk) rst_n && pick_end && pick_late_r);

  picked_on_time_after_late :
  cover property (@(posedge i_clk) rst_n && pick_end && !pick_late_r && out_started_r);

endmodule
