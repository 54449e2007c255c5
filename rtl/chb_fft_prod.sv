// Product of a forward output point with the conjugate of the cached code spectrum.
module chb_fft_prod
  import chb_acq_pkg::*;
  import chb_fft_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_clear,
    input  fft_beat_t                i_pt,
    input  logic        [GAIN_W-1:0] i_gain,
    input  logic signed [FFT_DW-1:0] i_code_re,
    input  logic signed [FFT_DW-1:0] i_code_im,
    output fft_beat_t                o_pt
);

  localparam int PROD_W = 2 * FFT_DW;
  localparam int ACC_W = PROD_W + 1;
  localparam int LOW_W = FFT_DW / 2;  // low half of a code component, unsigned
  localparam int HIGH_W = FFT_DW - LOW_W;  // high half, signed
  localparam int PART_W = FFT_DW + LOW_W + 1;

  // Each full product is the sum of a signed high half and an unsigned low half, so a product
  // spans two register steps and the sums with the rounding constant take the third.
  function automatic logic signed [PART_W-1:0] low_part(input logic signed [FFT_DW-1:0] point,
                                                        input logic [LOW_W-1:0] code_low);
    return PART_W'(point) * $signed({1'b0, code_low});
  endfunction

  function automatic logic signed [PART_W-1:0] high_part(input logic signed [FFT_DW-1:0] point,
                                                         input logic signed [HIGH_W-1:0] code_high);
    return PART_W'(point) * PART_W'(code_high);
  endfunction

  // STEP 1: HALF PRODUCTS
  fft_beat_t                point1_r;
  logic        [GAIN_W-1:0] gain1_r;
  logic signed [PART_W-1:0] re_re_high_r;
  logic signed [PART_W-1:0] re_re_low_r;
  logic signed [PART_W-1:0] im_im_high_r;
  logic signed [PART_W-1:0] im_im_low_r;
  logic signed [PART_W-1:0] im_re_high_r;
  logic signed [PART_W-1:0] im_re_low_r;
  logic signed [PART_W-1:0] re_im_high_r;
  logic signed [PART_W-1:0] re_im_low_r;

  always_ff @(posedge i_clk) begin
    point1_r     <= i_pt;
    gain1_r      <= i_gain;
    re_re_high_r <= high_part(i_pt.re, i_code_re[FFT_DW-1:LOW_W]);
    re_re_low_r  <= low_part(i_pt.re, i_code_re[LOW_W-1:0]);
    im_im_high_r <= high_part(i_pt.im, i_code_im[FFT_DW-1:LOW_W]);
    im_im_low_r  <= low_part(i_pt.im, i_code_im[LOW_W-1:0]);
    im_re_high_r <= high_part(i_pt.im, i_code_re[FFT_DW-1:LOW_W]);
    im_re_low_r  <= low_part(i_pt.im, i_code_re[LOW_W-1:0]);
    re_im_high_r <= high_part(i_pt.re, i_code_im[FFT_DW-1:LOW_W]);
    re_im_low_r  <= low_part(i_pt.re, i_code_im[LOW_W-1:0]);
    if (!i_rst_n || i_clear) begin
      point1_r.vld <= 1'b0;
    end
  end

  // STEP 2: PRODUCTS
  fft_beat_t                point2_r;
  logic        [GAIN_W-1:0] gain2_r;
  logic signed [PROD_W-1:0] re_re_r;
  logic signed [PROD_W-1:0] im_im_r;
  logic signed [PROD_W-1:0] im_re_r;
  logic signed [PROD_W-1:0] re_im_r;

  function automatic logic signed [PROD_W-1:0] join_parts(input logic signed [PART_W-1:0] high,
                                                          input logic signed [PART_W-1:0] low);
    return (PROD_W'(high) <<< LOW_W) + PROD_W'(low);
  endfunction

  always_ff @(posedge i_clk) begin
    point2_r <= point1_r;
    gain2_r  <= gain1_r;
    re_re_r  <= join_parts(re_re_high_r, re_re_low_r);
    im_im_r  <= join_parts(im_im_high_r, im_im_low_r);
    im_re_r  <= join_parts(im_re_high_r, im_re_low_r);
    re_im_r  <= join_parts(re_im_high_r, re_im_low_r);
    if (!i_rst_n || i_clear) begin
      point2_r.vld <= 1'b0;
    end
  end

  // STEP 3: SUMS AND ROUNDING
  // The frame's gain g takes 15 - g bits off, with the rounding constant to match. The first
  // point of a frame is the DC bin of both spectra and is dropped.
  fft_beat_t               out_r;
  logic        [      4:0] shift;
  logic signed [ACC_W-1:0] half_lsb;
  logic signed [ACC_W-1:0] acc_re;
  logic signed [ACC_W-1:0] acc_im;
  logic signed [ACC_W-1:0] rounded_re;
  logic signed [ACC_W-1:0] rounded_im;

  assign shift      = 5'(PROD_SHIFT) - 5'(gain2_r);
  assign half_lsb   = ACC_W'(1) <<< (shift - 1'b1);
  assign acc_re     = ACC_W'(re_re_r) + ACC_W'(im_im_r) + half_lsb;
  assign acc_im     = ACC_W'(im_re_r) - ACC_W'(re_im_r) + half_lsb;
  assign rounded_re = acc_re >>> shift;
  assign rounded_im = acc_im >>> shift;

  always_ff @(posedge i_clk) begin
    out_r    <= point2_r;
    out_r.re <= point2_r.sop ? '0 : FFT_DW'(rounded_re);
    out_r.im <= point2_r.sop ? '0 : FFT_DW'(rounded_im);
    if (!i_rst_n || i_clear) begin
      out_r.vld <= 1'b0;
    end
  end

  assign o_pt = out_r;

  // ASSERTIONS
  product_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      point2_r.vld |-> rounded_re == ACC_W'($signed(
      rounded_re[FFT_DW-1:0]
  )) && rounded_im == ACC_W'($signed(
      rounded_im[FFT_DW-1:0]
  )));

  known_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_pt.vld |-> !$isunknown(
      {i_pt.re, i_pt.im, i_code_re, i_code_im}
  ));

endmodule
