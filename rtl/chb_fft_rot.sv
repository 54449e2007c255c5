// Twiddle rotation of the points of one stage, in four register steps.
module chb_fft_rot
  import chb_acq_pkg::*;
  import chb_fft_pkg::*;
#(
    parameter int STAGE   = 0,
    parameter bit FORWARD = 1'b1
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_clear,
    input  fft_beat_t i_pt,
    output fft_wide_t o_pt
);

  localparam int HALF = stage_half(FORWARD, STAGE);
  localparam int POS_W = $clog2(2 * HALF);
  localparam int INDEX_SHIFT = FORWARD ? STAGE : FFT_STAGES - 1 - STAGE;
  localparam bit HAS_MULT = HALF > 2;  // smaller stages only see t = 0 and t = 1024
  localparam int PROD_W = FFT_DW + TWID_W;
  localparam int ACC_W = PROD_W + 1;
  localparam int ROUND_SHIFT = TWID_W - 1;
  localparam int ROUNDED_W = ACC_W - ROUND_SHIFT;
  localparam logic signed [ACC_W-1:0] HALF_LSB = ACC_W'(1 << (ROUND_SHIFT - 1));
  localparam logic [TWID_AW-1:0] QUARTER = TWID_AW'(1 << (TWID_AW - 2));

  // TWIDDLE INDEX
  logic      [  POS_W-1:0] count_r;
  logic      [  POS_W-1:0] pos;
  logic      [  POS_W-1:0] count_nxt;
  logic      [  POS_W-2:0] count_ahead;
  logic      [TWID_AW-1:0] index;
  logic      [TWID_AW-2:0] index_nxt;  // the second half circle is never reached
  logic      [        9:0] index_ahead;  // in the quadrant
  logic                    second;
  rot_kind_e               kind;

  // The index is taken from the count alone, so the table does not wait for the start flag of
  // the incoming point. A first point is never in the second half and never multiplied.
  assign pos         = i_pt.sop ? '0 : count_r;
  assign count_nxt   = pos + 1'b1;
  assign count_ahead = count_nxt[POS_W-2:0] + 1'b1;
  assign index       = TWID_AW'(count_r[POS_W-2:0]) << INDEX_SHIFT;
  assign index_nxt   = (TWID_AW - 1)'(count_nxt[POS_W-2:0]) << INDEX_SHIFT;
  assign index_ahead = 10'((TWID_AW - 1)'(count_ahead) << INDEX_SHIFT);
  assign second      = i_pt.vld && stage_active(FORWARD, STAGE, i_pt.size) && pos[POS_W-1];

  always_comb begin
    if (!second || index == '0) begin
      kind = ROT_PASS;
    end else if (index == QUARTER) begin
      kind = ROT_EXACT;
    end else begin
      kind = ROT_MULT;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      count_r <= '0;
    end else if (i_pt.vld) begin
      count_r <= count_nxt;
    end
  end

  // TWIDDLE FROM THE OCTANT
  // Index 1024 - r mirrors the octant and a quarter turn swaps the components. Both are exact on
  // the rounded values, so the table keeps 2^15 unsaturated and the folded twiddle saturates.
  // Index 1024 itself never multiplies.
  localparam int ROUND_W = TWID_W + 1;
  localparam logic [TWID_AW-2:0] FIRST_INDEX = (TWID_AW - 1)'(1) << INDEX_SHIFT;

  function automatic logic mirrored_of(input logic [9:0] in_quadrant);
    return in_quadrant > 10'd512;
  endfunction

  function automatic logic [9:0] entry_of(input logic [9:0] in_quadrant);
    return mirrored_of(in_quadrant) ? 10'd0 - in_quadrant : in_quadrant;
  endfunction

  logic                      quadrant_r;
  logic                      mirrored_r;
  logic        [        9:0] ahead_entry_r;  // table entry of count_r + 1
  logic signed [ROUND_W-1:0] ahead_cos;
  logic signed [ROUND_W-1:0] ahead_sin;
  logic signed [ROUND_W-1:0] first_cos;
  logic signed [ROUND_W-1:0] first_sin;
  logic signed [ROUND_W-1:0] table_cos_r;
  logic signed [ROUND_W-1:0] table_sin_r;
  logic signed [ROUND_W-1:0] octant_cos;
  logic signed [ROUND_W-1:0] octant_sin;
  logic signed [ROUND_W-1:0] turned_cos;
  logic signed [ROUND_W-1:0] turned_sin;
  logic signed [ TWID_W-1:0] twiddle_cos;
  logic signed [ TWID_W-1:0] twiddle_sin;

  // The table is read a point ahead from the registered entry of the next count, and its output
  // is registered beside the count, so only the fold and the saturation lie in front of the
  // operand copies. A start point moves the count to 1, whose entry is a constant.
  chb_fft_twiddle u_twiddle (
      .i_index(ahead_entry_r),
      .o_cos  (ahead_cos),
      .o_sin  (ahead_sin)
  );

  chb_fft_twiddle u_first (
      .i_index(entry_of(FIRST_INDEX[9:0])),
      .o_cos  (first_cos),
      .o_sin  (first_sin)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      quadrant_r    <= 1'b0;
      mirrored_r    <= 1'b0;
      ahead_entry_r <= entry_of(FIRST_INDEX[9:0]);
      table_cos_r   <= ROUND_W'(1 << (TWID_W - 1));
      table_sin_r   <= '0;
    end else if (i_pt.vld) begin
      quadrant_r    <= index_nxt[10];
      mirrored_r    <= mirrored_of(index_nxt[9:0]);
      ahead_entry_r <= entry_of(index_ahead);
      table_cos_r   <= i_pt.sop ? first_cos : ahead_cos;
      table_sin_r   <= i_pt.sop ? first_sin : ahead_sin;
    end
  end

  assign octant_cos  = mirrored_r ? -table_sin_r : table_cos_r;
  assign octant_sin  = mirrored_r ? -table_cos_r : table_sin_r;
  assign turned_cos  = quadrant_r ? octant_sin : octant_cos;
  assign turned_sin  = quadrant_r ? -octant_cos : octant_sin;
  assign twiddle_cos = sat_twiddle(turned_cos);
  assign twiddle_sin = sat_twiddle(turned_sin);

  function automatic logic signed [TWID_W-1:0] sat_twiddle(input logic signed [ROUND_W-1:0] value);
    if (value > ROUND_W'((1 << (TWID_W - 1)) - 1)) begin
      return TWID_W'((1 << (TWID_W - 1)) - 1);
    end
    return value[TWID_W-1:0];
  endfunction

  // STEP 1: OPERANDS
  fft_beat_t point1_r;
  rot_kind_e kind1_r;

  always_ff @(posedge i_clk) begin
    point1_r <= i_pt;
    kind1_r  <= kind;
    if (!i_rst_n || i_clear) begin
      point1_r.vld <= 1'b0;
    end
  end

  // STEP 2: HALF PRODUCTS
  // Each product is split at the twiddle's low byte, and the halves are joined in the sums of
  // step 3, so no register step holds a whole 18x16 multiplication.
  localparam int LOW_W = TWID_W / 2;
  localparam int HIGH_W = TWID_W - LOW_W;
  localparam int PART_W = FFT_DW + LOW_W + 1;

  fft_beat_t                point2_r;
  rot_kind_e                kind2_r;
  logic signed [PART_W-1:0] re_cos_high_r;
  logic signed [PART_W-1:0] re_cos_low_r;
  logic signed [PART_W-1:0] im_sin_high_r;
  logic signed [PART_W-1:0] im_sin_low_r;
  logic signed [PART_W-1:0] re_sin_high_r;
  logic signed [PART_W-1:0] re_sin_low_r;
  logic signed [PART_W-1:0] im_cos_high_r;
  logic signed [PART_W-1:0] im_cos_low_r;

  function automatic logic signed [PART_W-1:0] low_part(input logic signed [FFT_DW-1:0] point,
                                                        input logic [LOW_W-1:0] twiddle_low);
    return PART_W'(point) * $signed({1'b0, twiddle_low});
  endfunction

  function automatic logic signed [PART_W-1:0] high_part(
      input logic signed [FFT_DW-1:0] point, input logic signed [HIGH_W-1:0] twiddle_high);
    return PART_W'(point) * PART_W'(twiddle_high);
  endfunction

  function automatic logic signed [ACC_W-1:0] join_parts(input logic signed [PART_W-1:0] high,
                                                         input logic signed [PART_W-1:0] low);
    return (ACC_W'(high) <<< LOW_W) + ACC_W'(low);
  endfunction

  always_ff @(posedge i_clk) begin
    point2_r <= point1_r;
    kind2_r  <= kind1_r;
    if (!i_rst_n || i_clear) begin
      point2_r.vld <= 1'b0;
    end
  end

  if (HAS_MULT) begin : g_mult
    // Every product reads its own copy of both operands in step 1, so a flop drives the rows of
    // one multiplier only. The copies are equal and carry keep, or synthesis would join them.
    (* keep *)logic signed [FFT_DW-1:0] re_cos_point1_r;
    (* keep *)logic signed [TWID_W-1:0] re_cos_twiddle1_r;
    (* keep *)logic signed [FFT_DW-1:0] im_sin_point1_r;
    (* keep *)logic signed [TWID_W-1:0] im_sin_twiddle1_r;
    (* keep *)logic signed [FFT_DW-1:0] re_sin_point1_r;
    (* keep *)logic signed [TWID_W-1:0] re_sin_twiddle1_r;
    (* keep *)logic signed [FFT_DW-1:0] im_cos_point1_r;
    (* keep *)logic signed [TWID_W-1:0] im_cos_twiddle1_r;

    always_ff @(posedge i_clk) begin
      re_cos_point1_r   <= i_pt.re;
      re_cos_twiddle1_r <= twiddle_cos;
      im_sin_point1_r   <= i_pt.im;
      im_sin_twiddle1_r <= twiddle_sin;
      re_sin_point1_r   <= i_pt.re;
      re_sin_twiddle1_r <= twiddle_sin;
      im_cos_point1_r   <= i_pt.im;
      im_cos_twiddle1_r <= twiddle_cos;
    end

    always_ff @(posedge i_clk) begin
      re_cos_high_r <= high_part(re_cos_point1_r, re_cos_twiddle1_r[TWID_W-1:LOW_W]);
      re_cos_low_r  <= low_part(re_cos_point1_r, re_cos_twiddle1_r[LOW_W-1:0]);
      im_sin_high_r <= high_part(im_sin_point1_r, im_sin_twiddle1_r[TWID_W-1:LOW_W]);
      im_sin_low_r  <= low_part(im_sin_point1_r, im_sin_twiddle1_r[LOW_W-1:0]);
      re_sin_high_r <= high_part(re_sin_point1_r, re_sin_twiddle1_r[TWID_W-1:LOW_W]);
      re_sin_low_r  <= low_part(re_sin_point1_r, re_sin_twiddle1_r[LOW_W-1:0]);
      im_cos_high_r <= high_part(im_cos_point1_r, im_cos_twiddle1_r[TWID_W-1:LOW_W]);
      im_cos_low_r  <= low_part(im_cos_point1_r, im_cos_twiddle1_r[LOW_W-1:0]);
    end
  end else begin : g_no_mult
    logic unused_twiddle;

    assign re_cos_high_r  = '0;
    assign re_cos_low_r   = '0;
    assign im_sin_high_r  = '0;
    assign im_sin_low_r   = '0;
    assign re_sin_high_r  = '0;
    assign re_sin_low_r   = '0;
    assign im_cos_high_r  = '0;
    assign im_cos_low_r   = '0;
    assign unused_twiddle = ^{twiddle_cos, twiddle_sin};
  end

  // STEP 3: SUMS
  // The inverse rotates by the conjugate twiddle.
  fft_beat_t               point3_r;
  rot_kind_e               kind3_r;
  logic signed [ACC_W-1:0] acc_re_r;
  logic signed [ACC_W-1:0] acc_im_r;
  logic signed [ACC_W-1:0] re_cos;
  logic signed [ACC_W-1:0] im_sin;
  logic signed [ACC_W-1:0] re_sin;
  logic signed [ACC_W-1:0] im_cos;

  assign re_cos = join_parts(re_cos_high_r, re_cos_low_r);
  assign im_sin = join_parts(im_sin_high_r, im_sin_low_r);
  assign re_sin = join_parts(re_sin_high_r, re_sin_low_r);
  assign im_cos = join_parts(im_cos_high_r, im_cos_low_r);

  always_ff @(posedge i_clk) begin
    point3_r <= point2_r;
    kind3_r  <= kind2_r;
    if (FORWARD) begin
      acc_re_r <= re_cos - im_sin + HALF_LSB;
      acc_im_r <= re_sin + im_cos + HALF_LSB;
    end else begin
      acc_re_r <= re_cos + im_sin + HALF_LSB;
      acc_im_r <= im_cos - re_sin + HALF_LSB;
    end
    if (!i_rst_n || i_clear) begin
      point3_r.vld <= 1'b0;
    end
  end

  // STEP 4: ROUNDING
  // The forward product is a stage output of FFT_DW bits. The inverse one keeps the wider type
  // of the butterfly input.
  logic signed [ROUNDED_W-1:0] rounded_re;
  logic signed [ROUNDED_W-1:0] rounded_im;
  logic signed [   WIDE_W-1:0] exact_re;
  logic signed [   WIDE_W-1:0] exact_im;
  fft_wide_t                   out_nxt;
  fft_wide_t                   out_r;

  assign rounded_re = ROUNDED_W'(acc_re_r >>> ROUND_SHIFT);
  assign rounded_im = ROUNDED_W'(acc_im_r >>> ROUND_SHIFT);
  assign exact_re   = FORWARD ? WIDE_W'(point3_r.im) : -WIDE_W'(point3_r.im);
  assign exact_im   = FORWARD ? -WIDE_W'(point3_r.re) : WIDE_W'(point3_r.re);

  always_comb begin
    out_nxt = widen(point3_r);
    unique case (kind3_r)
      ROT_EXACT: begin
        out_nxt.re = FORWARD ? WIDE_W'(FFT_DW'(exact_re)) : exact_re;
        out_nxt.im = FORWARD ? WIDE_W'(FFT_DW'(exact_im)) : exact_im;
      end
      ROT_MULT: begin
        out_nxt.re = FORWARD ? WIDE_W'(FFT_DW'(rounded_re)) : WIDE_W'(rounded_re);
        out_nxt.im = FORWARD ? WIDE_W'(FFT_DW'(rounded_im)) : WIDE_W'(rounded_im);
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    out_r <= out_nxt;
    if (!i_rst_n || i_clear) begin
      out_r.vld <= 1'b0;
    end
  end

  assign o_pt = out_r;

  // ASSERTIONS
  index_in_half_circle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) second |-> !index[11]);

  logic [POS_W-2:0] count_after;
  logic [      9:0] index_after;

  assign count_after = count_r[POS_W-2:0] + 1'b1;
  assign index_after = 10'((TWID_AW - 1)'(count_after) << INDEX_SHIFT);

  folded_index_follows_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      quadrant_r == index[10] && mirrored_r == mirrored_of(
      index[9:0]
  ) && ahead_entry_r == entry_of(
      index_after
  ));

  table_read_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_pt.vld && !i_pt.sop |=> $past(
      ahead_cos
  ) == table_cos_r && $past(
      ahead_sin
  ) == table_sin_r);

  if (!HAS_MULT) begin : g_no_mult_check
    no_multiply :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) kind != ROT_MULT);
  end

  product_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      point3_r.vld && kind3_r == ROT_MULT
      |-> fits_dw(
      SAT_IN_W'(rounded_re)
  ) && fits_dw(
      SAT_IN_W'(rounded_im)
  ));

  quarter_turn_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      point3_r.vld && kind3_r == ROT_EXACT
      |-> fits_dw(
      SAT_IN_W'(exact_re)
  ) && fits_dw(
      SAT_IN_W'(exact_im)
  ));

endmodule
