// Product of a forward output point with the conjugate of the cached code spectrum.
module chb_fft_prod
  import chb_acq_pkg::*;
  import chb_fft_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_clear,
    input  fft_beat_t                i_pt,
    input  logic signed [FFT_DW-1:0] i_code_re,
    input  logic signed [FFT_DW-1:0] i_code_im,
    output fft_beat_t                o_pt
);

  localparam int PROD_W = 2 * FFT_DW;
  localparam int ACC_W = PROD_W + 1;
  localparam logic signed [ACC_W-1:0] HALF_LSB = ACC_W'(1 << (PROD_SHIFT - 1));

  // STEP 1: PRODUCTS
  fft_beat_t                point1_r;
  logic signed [PROD_W-1:0] re_re_r;
  logic signed [PROD_W-1:0] im_im_r;
  logic signed [PROD_W-1:0] im_re_r;
  logic signed [PROD_W-1:0] re_im_r;

  always_ff @(posedge i_clk) begin
    point1_r <= i_pt;
    re_re_r  <= PROD_W'(i_pt.re) * PROD_W'(i_code_re);
    im_im_r  <= PROD_W'(i_pt.im) * PROD_W'(i_code_im);
    im_re_r  <= PROD_W'(i_pt.im) * PROD_W'(i_code_re);
    re_im_r  <= PROD_W'(i_pt.re) * PROD_W'(i_code_im);
    if (!i_rst_n || i_clear) begin
      point1_r.vld <= 1'b0;
    end
  end

  // STEP 2: SUMS
  fft_beat_t               point2_r;
  logic signed [ACC_W-1:0] acc_re_r;
  logic signed [ACC_W-1:0] acc_im_r;

  always_ff @(posedge i_clk) begin
    point2_r <= point1_r;
    acc_re_r <= ACC_W'(re_re_r) + ACC_W'(im_im_r) + HALF_LSB;
    acc_im_r <= ACC_W'(im_re_r) - ACC_W'(re_im_r) + HALF_LSB;
    if (!i_rst_n || i_clear) begin
      point2_r.vld <= 1'b0;
    end
  end

  // STEP 3: ROUNDING
  fft_beat_t out_r;

  always_ff @(posedge i_clk) begin
    out_r    <= point2_r;
    out_r.re <= FFT_DW'(acc_re_r >>> PROD_SHIFT);
    out_r.im <= FFT_DW'(acc_im_r >>> PROD_SHIFT);
    if (!i_rst_n || i_clear) begin
      out_r.vld <= 1'b0;
    end
  end

  assign o_pt = out_r;

  // ASSERTIONS
  product_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) point2_r.vld |-> fits_dw(
      SAT_IN_W'(acc_re_r >>> PROD_SHIFT)
  ) && fits_dw(
      SAT_IN_W'(acc_im_r >>> PROD_SHIFT)
  ));

  known_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_pt.vld |-> !$isunknown(
      {i_pt.re, i_pt.im, i_code_re, i_code_im}
  ));

endmodule
