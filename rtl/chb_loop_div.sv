// Code discriminator divider: |num| * cnt * 2^12 / sum, one quotient bit per stage.
module chb_loop_div
  import chb_loop_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_vld,
    input  logic signed [          32:0] i_num,
    input  logic        [           3:0] i_cnt,
    input  logic        [MEAN_SUM_W-1:0] i_sum,
    output logic                         o_vld,
    output logic signed [    DISC_W-1:0] o_quot,   // 2^-12
    output logic                         o_clip
);

  localparam int Q_BITS = 15;
  localparam int FRAC = 12;
  localparam int NN_W = 37;  // |num| * cnt
  localparam int R_W = MEAN_SUM_W + 1;

  // STAGE 0: MAGNITUDE
  logic vld0_r;
  logic neg0_r;
  logic [32:0] mag0_r;
  logic [3:0] cnt0_r;
  logic [MEAN_SUM_W-1:0] sum0_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) vld0_r <= 1'b0;
    else vld0_r <= i_vld;
  end

  always_ff @(posedge i_clk) begin
    neg0_r <= i_num < 0;
    mag0_r <= i_num < 0 ? 33'(-i_num) : 33'(i_num);
    cnt0_r <= i_cnt;
    sum0_r <= i_sum;
  end

  // STAGE 1: SCALE BY THE COUNT
  logic vld1_r;
  logic neg1_r;
  logic [NN_W-1:0] nn1_r;
  logic [MEAN_SUM_W-1:0] sum1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) vld1_r <= 1'b0;
    else vld1_r <= vld0_r;
  end

  always_ff @(posedge i_clk) begin
    neg1_r <= neg0_r;
    nn1_r  <= NN_W'(mag0_r) * NN_W'(cnt0_r);
    sum1_r <= sum0_r;
  end

  // STAGE 2: OVERFLOW AND FIRST REMAINDER
  // The quotient fits 15 bits unless |num| * cnt >= 8 * sum, so only the last 15 numerator bits
  // (three of nn and twelve zeros) are shifted in.
  logic [Q_BITS:0] vld_r;
  logic [Q_BITS:0] neg_r;
  logic [Q_BITS:0] ovf_r;
  logic [Q_BITS:0] zero_r;
  logic [R_W-1:0] rem_r[Q_BITS+1];
  logic [Q_BITS-1:0] feed_r[Q_BITS+1];
  logic [Q_BITS-1:0] quot_r[Q_BITS+1];
  logic [MEAN_SUM_W-1:0] sum_r[Q_BITS+1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) vld_r[0] <= 1'b0;
    else vld_r[0] <= vld1_r;
  end

  always_ff @(posedge i_clk) begin
    neg_r[0]  <= neg1_r;
    zero_r[0] <= sum1_r == '0;
    ovf_r[0]  <= {3'b000, nn1_r} >= {1'b0, sum1_r, 3'b000};
    rem_r[0]  <= R_W'(nn1_r >> 3);
    feed_r[0] <= {nn1_r[2:0], {FRAC{1'b0}}};
    quot_r[0] <= '0;
    sum_r[0]  <= sum1_r;
  end

  // QUOTIENT BITS
  // The trial subtraction forms its upper half for either borrow of the lower half, so no
  // stage holds a borrow chain of the full remainder width.
  localparam int LOW_W = R_W / 2;

  function automatic logic [R_W:0] trial_diff(input logic [R_W-1:0] shifted,
                                              input logic [MEAN_SUM_W-1:0] sum);
    logic [    LOW_W:0] low;
    logic [R_W-LOW_W:0] high;
    logic [R_W-LOW_W:0] high_borrow;
    low         = {1'b0, shifted[LOW_W-1:0]} - {1'b0, sum[LOW_W-1:0]};
    high        = {1'b0, shifted[R_W-1:LOW_W]} - (R_W - LOW_W + 1)'(sum[MEAN_SUM_W-1:LOW_W]);
    high_borrow = {1'b0, shifted[R_W-1:LOW_W]} + ~(R_W - LOW_W + 1)'(sum[MEAN_SUM_W-1:LOW_W]);
    return {low[LOW_W] ? high_borrow : high, low[LOW_W-1:0]};
  endfunction

  for (genvar j = 0; j < Q_BITS; j++) begin : g_bit
    logic [R_W-1:0] shifted;
    logic [  R_W:0] diff;  // the borrow at the top is the compare
    assign shifted = {rem_r[j][R_W-2:0], feed_r[j][Q_BITS-1]};
    assign diff    = trial_diff(shifted, sum_r[j]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) vld_r[j+1] <= 1'b0;
      else vld_r[j+1] <= vld_r[j];
    end

    always_ff @(posedge i_clk) begin
      neg_r[j+1]  <= neg_r[j];
      zero_r[j+1] <= zero_r[j];
      ovf_r[j+1]  <= ovf_r[j];
      sum_r[j+1]  <= sum_r[j];
      feed_r[j+1] <= feed_r[j] << 1;
      if (!diff[R_W]) begin
        rem_r[j+1]  <= diff[R_W-1:0];
        quot_r[j+1] <= {quot_r[j][Q_BITS-2:0], 1'b1};
      end else begin
        rem_r[j+1]  <= shifted;
        quot_r[j+1] <= {quot_r[j][Q_BITS-2:0], 1'b0};
      end
    end
  end

  // RESULT
  logic vld_out_r;
  logic clip_r;
  logic signed [DISC_W-1:0] quot_out_r;
  logic [Q_BITS-1:0] magnitude;

  assign magnitude = ovf_r[Q_BITS] ? '1 : quot_r[Q_BITS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) vld_out_r <= 1'b0;
    else vld_out_r <= vld_r[Q_BITS];
  end

  always_ff @(posedge i_clk) begin
    if (zero_r[Q_BITS]) begin
      quot_out_r <= '0;
      clip_r     <= 1'b0;
    end else begin
      quot_out_r <= neg_r[Q_BITS] ? -$signed({1'b0, magnitude}) : $signed({1'b0, magnitude});
      clip_r     <= ovf_r[Q_BITS];
    end
  end

  assign o_vld  = vld_out_r;
  assign o_quot = quot_out_r;
  assign o_clip = clip_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  latency_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vld |-> ##DIV_LAT o_vld);

  remainder_below_divisor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      vld_r[Q_BITS] && !ovf_r[Q_BITS] && !zero_r[Q_BITS] |-> rem_r[Q_BITS] < R_W'(sum_r[Q_BITS]));
`endif

endmodule
