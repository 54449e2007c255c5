// Threshold test of a search or a dwell: peak * factor * 256 > thresh * (sum >> N_B).
module chb_det_thresh
  import chb_acq_pkg::*;
  import chb_det_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_go,
    input  logic [CELL_W-1:0]     i_peak,
    input  logic [FACTOR_W-1:0]   i_factor,  // ND * NP for the search, 1 for a dwell
    input  logic [MEAN_W-1:0]     i_sum,
    input  logic [FFT_SIZE_W-1:0] i_size,
    input  logic [THRESH_W-1:0]   i_thresh,
    output logic                  o_done,
    output logic                  o_above,
    output logic [MEAN_W-1:0]     o_mean
);

  localparam int PROD_W = 80;
  localparam int CHUNK = 20;
  localparam int PART = 16;
  localparam int PEAK_PARTS = CELL_W / PART;
  localparam int MEAN_PARTS = 4;  // the mean is below 2^54
  localparam int LEFT_PP_W = PART + FACTOR_W;
  localparam int RIGHT_PP_W = PART + THRESH_W;

  // STAGE 0: MEAN
  logic go0_r;
  logic [MEAN_W-1:0] mean_r;
  logic [CELL_W-1:0] peak0_r;
  logic [FACTOR_W-1:0] factor0_r;
  logic [THRESH_W-1:0] thresh0_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) go0_r <= 1'b0;
    else go0_r <= i_go;
  end

  always_ff @(posedge i_clk) begin
    if (i_go) begin
      mean_r    <= i_sum >> (10 + 32'(i_size));
      peak0_r   <= i_peak;
      factor0_r <= i_factor;
      thresh0_r <= i_thresh;
    end
  end

  // STAGE 1: 16-BIT PARTIAL PRODUCTS
  logic go1_r;
  logic [LEFT_PP_W-1:0] left_pp_r[PEAK_PARTS];
  logic [RIGHT_PP_W-1:0] right_pp_r[MEAN_PARTS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) go1_r <= 1'b0;
    else go1_r <= go0_r;
  end

  always_ff @(posedge i_clk) begin
    for (int part = 0; part < PEAK_PARTS; part++) begin
      left_pp_r[part] <= LEFT_PP_W'(peak0_r[part*PART+:PART]) * LEFT_PP_W'(factor0_r);
    end
    for (int part = 0; part < MEAN_PARTS; part++) begin
      right_pp_r[part] <= RIGHT_PP_W'(mean_r[part*PART+:PART]) * RIGHT_PP_W'(thresh0_r);
    end
  end

  // STAGE 2 ON: SUMS OF THE EVEN AND ODD PARTS
  // The even parts and the odd parts do not overlap among themselves, so each side is one add.
  logic [PROD_W-1:0] left_even, left_odd, right_even, right_odd;
  assign left_even = PROD_W'({left_pp_r[2], 7'd0, left_pp_r[0]});
  assign left_odd = PROD_W'({left_pp_r[1], 16'd0});
  assign right_even = PROD_W'({right_pp_r[2], right_pp_r[0]});
  assign right_odd = PROD_W'({right_pp_r[3], right_pp_r[1], 16'd0});

  logic left_vld, right_vld;
  logic [PROD_W-1:0] left_sum, right_sum;
  logic left_carry, right_carry;

  chb_det_add #(
      .W    (PROD_W),
      .CHUNK(CHUNK)
  ) u_left (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_vld  (go1_r),
      .i_a    (left_even),
      .i_b    (left_odd),
      .i_carry(1'b0),
      .o_vld  (left_vld),
      .o_sum  (left_sum),
      .o_carry(left_carry)
  );

  chb_det_add #(
      .W    (PROD_W),
      .CHUNK(CHUNK)
  ) u_right (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_vld  (go1_r),
      .i_a    (right_even),
      .i_b    (right_odd),
      .i_carry(1'b0),
      .o_vld  (right_vld),
      .o_sum  (right_sum),
      .o_carry(right_carry)
  );

  // COMPARE
  // right - (left << 8) has no carry out exactly when the left side is the greater.
  logic diff_vld;
  logic [PROD_W-1:0] diff;
  logic diff_carry;

  chb_det_add #(
      .W    (PROD_W),
      .CHUNK(CHUNK)
  ) u_compare (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_vld  (left_vld),
      .i_a    (right_sum),
      .i_b    (~(left_sum << THRESH_SHIFT)),
      .i_carry(1'b1),
      .o_vld  (diff_vld),
      .o_sum  (diff),
      .o_carry(diff_carry)
  );

  assign o_done  = diff_vld;
  assign o_above = !diff_carry;
  assign o_mean  = mean_r;

  logic unused_thresh;
  assign unused_thresh = ^{right_vld, left_carry, right_carry, diff};

  // ASSERTIONS
`ifndef SYNTHESIS
  sides_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) left_vld == right_vld);

  no_product_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) left_vld |-> !left_carry && !right_carry
      && left_sum[PROD_W-1-:THRESH_SHIFT] == '0);

  one_test_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_go |-> !go0_r && !go1_r);
`endif

endmodule
