// Radix-2 butterfly of one single-path delay feedback stage.
module chb_fft_bf
  import chb_acq_pkg::*;
  import chb_fft_pkg::*;
#(
    parameter int STAGE   = 0,
    parameter bit FORWARD = 1'b1
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_clear,
    input  logic      i_run,
    input  fft_wide_t i_pt,
    output fft_beat_t o_pt
);

  localparam int HALF = stage_half(FORWARD, STAGE);
  localparam int POS_W = $clog2(2 * HALF);
  localparam int CLEAN_W = $clog2(HALF + 1);
  localparam int SUM_W = WIDE_W + 1;
  localparam bit SCALED = FORWARD;  // every forward stage halves, the inverse never scales

  // POSITION IN THE FRAME
  logic [POS_W-1:0] count_r;
  logic [POS_W-1:0] pos;
  logic             active;
  logic             second;

  assign pos    = i_pt.sop ? '0 : count_r;
  assign active = stage_active(FORWARD, STAGE, i_pt.size);
  assign second = i_pt.vld && active && pos[POS_W-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      count_r <= '0;
    end else if (i_pt.vld) begin
      count_r <= pos + 1'b1;
    end
  end

  // DELAY LINE
  // The line still holds points from before a reset or clear for HALF cycles, so its valid bit
  // is masked until every entry has been rewritten.
  logic      [CLEAN_W-1:0] clean_r;
  logic                    clean;
  fft_beat_t               held_raw;
  fft_beat_t               held;
  fft_beat_t               stored;

  assign clean = clean_r == CLEAN_W'(HALF);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      clean_r <= '0;
    end else if (!clean) begin
      clean_r <= clean_r + 1'b1;
    end
  end

  chb_fft_delay #(
      .DEPTH(HALF),
      .WIDTH($bits(fft_beat_t))
  ) u_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_run  (i_run),
      .i_data (stored),
      .o_data (held_raw)
  );

  always_comb begin
    held     = held_raw;
    held.vld = held_raw.vld && clean;
  end

  // BUTTERFLY
  logic signed [SUM_W-1:0] sum_re;
  logic signed [SUM_W-1:0] sum_im;
  logic signed [SUM_W-1:0] diff_re;
  logic signed [SUM_W-1:0] diff_im;
  logic signed [SUM_W-1:0] scaled_sum_re;
  logic signed [SUM_W-1:0] scaled_sum_im;
  logic signed [SUM_W-1:0] scaled_diff_re;
  logic signed [SUM_W-1:0] scaled_diff_im;

  assign sum_re         = SUM_W'(held.re) + SUM_W'(i_pt.re);
  assign sum_im         = SUM_W'(held.im) + SUM_W'(i_pt.im);
  assign diff_re        = SUM_W'(held.re) - SUM_W'(i_pt.re);
  assign diff_im        = SUM_W'(held.im) - SUM_W'(i_pt.im);
  assign scaled_sum_re  = SCALED ? (sum_re + SUM_W'(1)) >>> 1 : sum_re;
  assign scaled_sum_im  = SCALED ? (sum_im + SUM_W'(1)) >>> 1 : sum_im;
  assign scaled_diff_re = SCALED ? (diff_re + SUM_W'(1)) >>> 1 : diff_re;
  assign scaled_diff_im = SCALED ? (diff_im + SUM_W'(1)) >>> 1 : diff_im;

  // The first half of a group waits in the line; the second half leaves the sum at once and puts
  // the difference in its place.
  fft_beat_t out_nxt;
  fft_beat_t out_r;

  always_comb begin
    if (second) begin
      out_nxt.vld = 1'b1;
      out_nxt.sop = held.sop;
      out_nxt.size = held.size;
      out_nxt.re = FFT_DW'(scaled_sum_re);
      out_nxt.im = FFT_DW'(scaled_sum_im);
      stored.vld = 1'b1;
      stored.sop = 1'b0;
      stored.size = i_pt.size;
      stored.re = FFT_DW'(scaled_diff_re);
      stored.im = FFT_DW'(scaled_diff_im);
    end else begin
      out_nxt = held;
      stored  = narrow(i_pt);
    end
  end

  // Only the valid bit is control state.
  always_ff @(posedge i_clk) begin
    out_r <= out_nxt;
    if (!i_rst_n || i_clear) begin
      out_r.vld <= 1'b0;
    end
  end

  assign o_pt = out_r;

  // ASSERTIONS
  empty_when_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) !i_run |-> !i_pt.vld);

  partner_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) second |-> held.vld);

  partner_same_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      second |-> held.size == i_pt.size);

  sums_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) second |-> fits_dw(
      SAT_IN_W'(scaled_sum_re)
  ) && fits_dw(
      SAT_IN_W'(scaled_sum_im)
  ) && fits_dw(
      SAT_IN_W'(scaled_diff_re)
  ) && fits_dw(
      SAT_IN_W'(scaled_diff_im)
  ));

  waiting_point_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_pt.vld && !second |-> i_pt.re == WIDE_W'(narrow(
      i_pt
  ).re) && i_pt.im == WIDE_W'(narrow(
      i_pt
  ).im));

endmodule
