// Cell power of the correlation stream, with the frames realigned to even gaps for the row banks.
module chb_det_power
  import chb_acq_pkg::*;
  import chb_det_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_flush,  // abort or start: drop every cell inside
    input  fft_cell_t             i_cell,
    output cell_pos_t             o_pos,
    output logic      [POW_W-1:0] o_power
);

  // INPUT REGISTER
  fft_cell_t in_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_r <= '0;
    end else begin
      in_r <= i_cell;
      if (i_flush) in_r.vld <= 1'b0;
    end
  end

  // REALIGNMENT
  // The row banks take a read and a write five cycles apart, which fall into different banks only
  // while the cells of consecutive frames are an even number of cycles apart. A frame that would
  // follow its predecessor after an odd gap is therefore taken one cycle later, through dly_r.
  logic      gap_odd_r;
  logic      late_r;  // the current frame goes through dly_r
  logic      late_in;
  fft_cell_t dly_r;
  logic      dly_late_r;
  fft_cell_t aligned;

  assign late_in = in_r.sop ? gap_odd_r ^ late_r : late_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      gap_odd_r  <= 1'b0;
      late_r     <= 1'b0;
      dly_late_r <= 1'b0;
    end else begin
      if (in_r.vld) begin
        late_r <= late_in;
        if (in_r.eop) gap_odd_r <= 1'b0;
      end else begin
        gap_odd_r <= !gap_odd_r;
      end
      dly_late_r <= in_r.vld && late_in;
    end
  end

  always_ff @(posedge i_clk) begin
    dly_r     <= in_r;
    dly_r.vld <= in_r.vld && late_in && i_rst_n && !i_flush;
  end

  always_comb begin
    if (dly_r.vld && dly_late_r) begin
      aligned = dly_r;
    end else begin
      aligned = in_r;
      aligned.vld = in_r.vld && !late_in;
    end
  end

  // STAGE 1: BIN, MAGNITUDES AND SHIFT
  // The power is scaled by 2^(22 - 2 * s0), a left shift up to s0 = 11 and a right one above.
  cell_pos_t                   pos1_r;
  logic      [      MAG_W-1:0] mag_i1_r;
  logic      [      MAG_W-1:0] mag_q1_r;
  logic                        left1_r;
  logic      [    SHIFT_W-1:0] shift1_r;
  logic      [     FFT_AW-1:0] bin_r;
  logic      [FRAME_EXP_W-1:0] frame_exp;
  logic      [FRAME_EXP_W-1:0] exp_legal;

  function automatic logic [MAG_W-1:0] magnitude(input logic signed [FFT_DW-1:0] value);
    return value[FFT_DW-1] ? MAG_W'(-value) : MAG_W'(value);
  endfunction

  // The frame's exponent is s0 + g. Below the legal range it is taken as 7.
  assign frame_exp = FRAME_EXP_W'(aligned.exp.s0) + FRAME_EXP_W'(aligned.exp.gain);
  assign exp_legal = frame_exp >= FRAME_EXP_W'(EXP_MIN) ? frame_exp : FRAME_EXP_W'(EXP_MIN);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      bin_r <= '0;
    end else if (aligned.vld) begin
      bin_r <= aligned.sop ? FFT_AW'(1) : bin_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    pos1_r.vld <= aligned.vld && i_rst_n && !i_flush;
    pos1_r.sop <= aligned.sop;
    pos1_r.eop <= aligned.eop;
    pos1_r.bin <= aligned.sop ? '0 : bin_r;
    pos1_r.tag <= aligned.tag;
    mag_i1_r <= magnitude(aligned.re);
    mag_q1_r <= magnitude(aligned.im);
    left1_r <= exp_legal <= FRAME_EXP_W'(EXP_UNIT);
    shift1_r   <= exp_legal <= FRAME_EXP_W'(EXP_UNIT)
        ? SHIFT_W'({FRAME_EXP_W'(EXP_UNIT) - exp_legal, 1'b0})
        : SHIFT_W'({exp_legal - FRAME_EXP_W'(EXP_UNIT), 1'b0});
  end

  // STAGE 2: HALF PRODUCTS
  // |z|^2 = hi^2 * 2^18 + hi * lo * 2^10 + lo^2 with 9-bit halves.
  localparam int PP_W = 2 * HALF_W;
  cell_pos_t               pos2_r;
  logic                    left2_r;
  logic      [SHIFT_W-1:0] shift2_r;
  logic      [   PP_W-1:0] hh_i2_r;
  logic      [   PP_W-1:0] hl_i2_r;
  logic      [   PP_W-1:0] ll_i2_r;
  logic      [   PP_W-1:0] hh_q2_r;
  logic      [   PP_W-1:0] hl_q2_r;
  logic      [   PP_W-1:0] ll_q2_r;

  always_ff @(posedge i_clk) begin
    pos2_r   <= pos1_r;
    left2_r  <= left1_r;
    shift2_r <= shift1_r;
    hh_i2_r  <= PP_W'(mag_i1_r[MAG_W-1:HALF_W]) * PP_W'(mag_i1_r[MAG_W-1:HALF_W]);
    hl_i2_r  <= PP_W'(mag_i1_r[MAG_W-1:HALF_W]) * PP_W'(mag_i1_r[HALF_W-1:0]);
    ll_i2_r  <= PP_W'(mag_i1_r[HALF_W-1:0]) * PP_W'(mag_i1_r[HALF_W-1:0]);
    hh_q2_r  <= PP_W'(mag_q1_r[MAG_W-1:HALF_W]) * PP_W'(mag_q1_r[MAG_W-1:HALF_W]);
    hl_q2_r  <= PP_W'(mag_q1_r[MAG_W-1:HALF_W]) * PP_W'(mag_q1_r[HALF_W-1:0]);
    ll_q2_r  <= PP_W'(mag_q1_r[HALF_W-1:0]) * PP_W'(mag_q1_r[HALF_W-1:0]);
    if (!i_rst_n || i_flush) pos2_r.vld <= 1'b0;
  end

  // STAGE 3: LOWER SUMS
  localparam int LOW_W = PP_W + HALF_W + 2;
  cell_pos_t               pos3_r;
  logic                    left3_r;
  logic      [SHIFT_W-1:0] shift3_r;
  logic      [   PP_W-1:0] hh_i3_r;
  logic      [   PP_W-1:0] hh_q3_r;
  logic      [  LOW_W-1:0] low_i3_r;
  logic      [  LOW_W-1:0] low_q3_r;

  always_ff @(posedge i_clk) begin
    pos3_r   <= pos2_r;
    left3_r  <= left2_r;
    shift3_r <= shift2_r;
    hh_i3_r  <= hh_i2_r;
    hh_q3_r  <= hh_q2_r;
    low_i3_r <= LOW_W'(ll_i2_r) + {hl_i2_r, (HALF_W + 1)'(0)};
    low_q3_r <= LOW_W'(ll_q2_r) + {hl_q2_r, (HALF_W + 1)'(0)};
    if (!i_rst_n || i_flush) pos3_r.vld <= 1'b0;
  end

  // STAGE 4: SQUARES
  cell_pos_t               pos4_r;
  logic                    left4_r;
  logic      [SHIFT_W-1:0] shift4_r;
  logic      [   SQ_W-1:0] sq_i4_r;
  logic      [   SQ_W-1:0] sq_q4_r;

  always_ff @(posedge i_clk) begin
    pos4_r   <= pos3_r;
    left4_r  <= left3_r;
    shift4_r <= shift3_r;
    sq_i4_r  <= {hh_i3_r, MAG_W'(0)} + SQ_W'(low_i3_r);
    sq_q4_r  <= {hh_q3_r, MAG_W'(0)} + SQ_W'(low_q3_r);
    if (!i_rst_n || i_flush) pos4_r.vld <= 1'b0;
  end

  // STAGE 5 AND 6: SUM OF SQUARES, IN TWO HALVES
  localparam int SQ_HALF = SQ_W / 2;
  cell_pos_t                pos5_r;
  cell_pos_t                pos6_r;
  logic                     left5_r;
  logic                     left6_r;
  logic      [ SHIFT_W-1:0] shift5_r;
  logic      [ SHIFT_W-1:0] shift6_r;
  logic      [   SQ_HALF:0] low5_r;
  logic      [ SQ_HALF-1:0] high_i5_r;
  logic      [ SQ_HALF-1:0] high_q5_r;
  logic      [SUM_SQ_W-1:0] sum_sq6_r;

  always_ff @(posedge i_clk) begin
    pos5_r <= pos4_r;
    left5_r <= left4_r;
    shift5_r <= shift4_r;
    low5_r <= (SQ_HALF + 1)'(sq_i4_r[SQ_HALF-1:0]) + (SQ_HALF + 1)'(sq_q4_r[SQ_HALF-1:0]);
    high_i5_r <= sq_i4_r[SQ_W-1:SQ_HALF];
    high_q5_r <= sq_q4_r[SQ_W-1:SQ_HALF];
    pos6_r <= pos5_r;
    left6_r <= left5_r;
    shift6_r <= shift5_r;
    sum_sq6_r <= {
      (SQ_HALF + 1)'(high_i5_r) + (SQ_HALF + 1)'(high_q5_r) + (SQ_HALF + 1)'(low5_r[SQ_HALF]),
      low5_r[SQ_HALF-1:0]
    };
    if (!i_rst_n || i_flush) begin
      pos5_r.vld <= 1'b0;
      pos6_r.vld <= 1'b0;
    end
  end

  // STAGE 7: EXPONENT SHIFT
  localparam int WIDE_POW_W = SUM_SQ_W + 8;
  cell_pos_t                  pos7_r;
  logic      [     POW_W-1:0] power7_r;
  logic      [WIDE_POW_W-1:0] shifted;

  assign shifted = left6_r ? WIDE_POW_W'(sum_sq6_r) << shift6_r : WIDE_POW_W'(sum_sq6_r >> shift6_r);

  always_ff @(posedge i_clk) begin
    pos7_r   <= pos6_r;
    power7_r <= POW_W'(shifted);
    if (!i_rst_n || i_flush) pos7_r.vld <= 1'b0;
  end

  assign o_pos   = pos7_r;
  assign o_power = power7_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  one_aligned_cell :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(dly_r.vld && dly_late_r && in_r.vld && !late_in));

  // The flush is a one-cycle pulse, so it is named in the consequent rather than only in the
  // disable, which simulators sample differently around the pulse.
  frames_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_r.vld && !in_r.eop |=> in_r.vld || i_flush || $past(
      i_flush
  ));

  exponent_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_r.vld |-> in_r.exp.s0 >= EXP_W'(EXP_MIN));

  power_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      pos6_r.vld |-> shifted[WIDE_POW_W-1:POW_W] == '0);

  no_single_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      aligned.vld && aligned.eop ##1 !aligned.vld |=> !aligned.vld);
`endif

endmodule
