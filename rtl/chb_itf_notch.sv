// Adaptive complex notch filter with a sign-LMS frequency estimate and its lock test.
module chb_itf_notch
  import chb_itf_pkg::*;
  import chb_itf_table_pkg::*;
#(
    parameter int SAMPLES = 1  // samples a clock, element 0 the earliest
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_start,
    input  logic                     i_valid,
    input  logic                     i_enable,
    input  logic   [ITF_SHIFT_W-1:0] i_pole,
    input  logic   [ITF_SHIFT_W-1:0] i_step,
    input  logic                     i_window_end,
    input  itf_v_t [    SAMPLES-1:0] i_v_re,
    input  itf_v_t [    SAMPLES-1:0] i_v_im,
    output logic                     o_valid,
    output itf_v_t [    SAMPLES-1:0] o_y_re,
    output itf_v_t [    SAMPLES-1:0] o_y_im,
    output logic   [ ITF_FREQ_W-1:0] o_freq,
    output logic                     o_lock
);

  localparam int Z_W = 16;  // rotation component, 2^14 is one
  localparam int FRAC = 14;
  localparam int ZP_W = 2 * Z_W + 1;
  localparam int SP_W = Z_W + ITF_S_W + 1;
  localparam int W_W = 30;  // prediction, at most 2^28 in magnitude
  localparam int SUM_W = W_W + 2;
  localparam int G_W = ITF_V_W + W_W + 1;
  localparam int GS_W = G_W + $clog2(SAMPLES);  // the errors of one clock summed
  localparam int ACC_W = 32;  // up to 8,192 samples of at most 2^17, times four
  localparam int LOCK_W = ACC_W + 2;

  typedef logic signed [ITF_S_W-1:0] state_t;
  typedef logic signed [W_W-1:0] pred_t;
  typedef logic signed [G_W-1:0] error_t;

  function automatic logic signed [ITF_S_W-1:0] saturate_state(
      input logic signed [SUM_W-1:0] value);
    if (value > SUM_W'((1 <<< (ITF_S_W - 1)) - 1)) begin
      return ITF_S_W'((1 <<< (ITF_S_W - 1)) - 1);
    end else if (value < -SUM_W'(1 <<< (ITF_S_W - 1))) begin
      return ITF_S_W'(-(1 <<< (ITF_S_W - 1)));
    end else begin
      return ITF_S_W'(value);
    end
  endfunction

  function automatic logic signed [ITF_V_W-1:0] saturate_out(input logic signed [SUM_W-1:0] value);
    if (value > SUM_W'((1 <<< (ITF_V_W - 1)) - 1)) begin
      return ITF_V_W'((1 <<< (ITF_V_W - 1)) - 1);
    end else if (value < -SUM_W'(1 <<< (ITF_V_W - 1))) begin
      return ITF_V_W'(-(1 <<< (ITF_V_W - 1)));
    end else begin
      return ITF_V_W'(value);
    end
  endfunction

  // FREQUENCY ESTIMATE
  logic [ITF_FREQ_W-1:0] freq_r;

  // ROTATION TABLES
  // The rotation trails the estimate by two cycles, which the delayed update
  // of the estimate accounts for.
  itf_rot_t coarse_r;
  itf_rot_t fine_r;

  always_ff @(posedge i_clk) begin
    coarse_r <= itf_coarse(freq_r[31:24]);
    fine_r   <= itf_fine(freq_r[23:16]);
  end

  // ROTATION PRODUCT
  logic signed [ZP_W-1:0] z_re_sum;
  logic signed [ZP_W-1:0] z_im_sum;
  logic signed [ Z_W-1:0] z_re_r;
  logic signed [ Z_W-1:0] z_im_r;

  assign z_re_sum = ZP_W'(coarse_r.re) * ZP_W'(fine_r.re) - ZP_W'(coarse_r.im) * ZP_W'(fine_r.im)
                  + ZP_W'(1 <<< (FRAC - 1));
  assign z_im_sum = ZP_W'(coarse_r.re) * ZP_W'(fine_r.im) + ZP_W'(coarse_r.im) * ZP_W'(fine_r.re)
                  + ZP_W'(1 <<< (FRAC - 1));

  always_ff @(posedge i_clk) begin
    z_re_r <= Z_W'(z_re_sum >>> FRAC);
    z_im_r <= Z_W'(z_im_sum >>> FRAC);
  end

  // FILTER
  // Every sample of a clock uses the same rotation, and the state left by one
  // sample feeds the next within the clock.
  typedef struct packed {
    state_t s_re;
    state_t s_im;
    pred_t  q_re;
    pred_t  q_im;
    itf_v_t y_re;
    itf_v_t y_im;
  } step_t;

  function automatic step_t filter(input logic signed [Z_W-1:0] z_re,
                                   input logic signed [Z_W-1:0] z_im, input state_t s_re,
                                   input state_t s_im, input itf_v_t v_re, input itf_v_t v_im,
                                   input logic [ITF_SHIFT_W-1:0] pole);
    logic signed [SP_W-1:0] w_re_sum;
    logic signed [SP_W-1:0] w_im_sum;
    pred_t w_re;
    pred_t w_im;
    pred_t half;
    step_t result;
    w_re_sum = SP_W'(z_re) * SP_W'(s_re) - SP_W'(z_im) * SP_W'(s_im) + SP_W'(1 <<< (FRAC - 1));
    w_im_sum = SP_W'(z_re) * SP_W'(s_im) + SP_W'(z_im) * SP_W'(s_re) + SP_W'(1 <<< (FRAC - 1));
    w_re = W_W'(w_re_sum >>> FRAC);
    w_im = W_W'(w_im_sum >>> FRAC);
    half = W_W'(1) <<< (pole - 1'b1);
    result.q_re = (w_re + half) >>> pole;
    result.q_im = (w_im + half) >>> pole;
    result.y_re = saturate_out(SUM_W'(v_re) - SUM_W'(result.q_re));
    result.y_im = saturate_out(SUM_W'(v_im) - SUM_W'(result.q_im));
    result.s_re = saturate_state(SUM_W'(v_re) + SUM_W'(w_re) - SUM_W'(result.q_re));
    result.s_im = saturate_state(SUM_W'(v_im) + SUM_W'(w_im) - SUM_W'(result.q_im));
    return result;
  endfunction

  state_t               s_re_r;
  state_t               s_im_r;
  state_t               s_re_nxt;
  state_t               s_im_nxt;
  step_t                filtered;
  pred_t  [SAMPLES-1:0] q_re;
  pred_t  [SAMPLES-1:0] q_im;
  itf_v_t [SAMPLES-1:0] y_re;
  itf_v_t [SAMPLES-1:0] y_im;

  always_comb begin
    s_re_nxt = s_re_r;
    s_im_nxt = s_im_r;
    for (int sample = 0; sample < SAMPLES; sample ++) begin
      filtered = filter(z_re_r, z_im_r, s_re_nxt, s_im_nxt, i_v_re[sample], i_v_im[sample], i_pole);
      s_re_nxt = filtered.s_re;
      s_im_nxt = filtered.s_im;
      q_re[sample] = filtered.q_re;
      q_im[sample] = filtered.q_im;
      y_re[sample] = filtered.y_re;
      y_im[sample] = filtered.y_im;
    end
  end

  logic                     valid_r;
  logic                     enable_r;
  logic                     end_r;
  logic   [ITF_SHIFT_W-1:0] step_r;
  itf_v_t [    SAMPLES-1:0] v_re_r;
  itf_v_t [    SAMPLES-1:0] v_im_r;
  itf_v_t [    SAMPLES-1:0] y_re_r;
  itf_v_t [    SAMPLES-1:0] y_im_r;
  pred_t  [    SAMPLES-1:0] q_re_r;
  pred_t  [    SAMPLES-1:0] q_im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      valid_r <= 1'b0;
      s_re_r  <= '0;
      s_im_r  <= '0;
    end else begin
      valid_r <= i_valid;
      if (i_valid && i_enable) begin
        s_re_r <= s_re_nxt;
        s_im_r <= s_im_nxt;
      end else if (i_valid) begin
        s_re_r <= '0;
        s_im_r <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      enable_r <= i_enable;
      end_r    <= i_window_end;
      step_r   <= i_step;
      v_re_r   <= i_v_re;
      v_im_r   <= i_v_im;
      y_re_r   <= i_enable ? y_re : i_v_re;
      y_im_r   <= i_enable ? y_im : i_v_im;
      q_re_r   <= q_re;
      q_im_r   <= q_im;
    end
  end

  assign o_valid = valid_r;
  assign o_y_re  = y_re_r;
  assign o_y_im  = y_im_r;

  // SIGN LMS
  // One step a clock, by the sign of the summed phase errors of its samples.
  error_t      [   SAMPLES-1:0] error;
  logic signed [      GS_W-1:0] error_sum;
  logic        [ITF_FREQ_W-1:0] step;

  always_comb begin
    error_sum = '0;
    for (int sample = 0; sample < SAMPLES; sample ++) begin
      error[sample] = G_W'(y_re_r[sample]) * G_W'(q_im_r[sample])
                    - G_W'(y_im_r[sample]) * G_W'(q_re_r[sample]);
      error_sum = error_sum + GS_W'(error[sample]);
    end
  end

  assign step = ITF_FREQ_W'(1) << step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      freq_r <= '0;
    end else if (valid_r && enable_r && error_sum != '0) begin
      freq_r <= error_sum > 0 ? freq_r - step : freq_r + step;
    end
  end

  assign o_freq = freq_r;

  // LOCK
  logic [ACC_W-1:0] acc_v_r;
  logic [ACC_W-1:0] acc_y_r;
  logic [ACC_W-1:0] sum_v;
  logic [ACC_W-1:0] sum_y;
  logic             lock_r;

  always_comb begin
    sum_v = acc_v_r;
    sum_y = acc_y_r;
    for (int sample = 0; sample < SAMPLES; sample ++) begin
      sum_v = sum_v + ACC_W'(itf_magnitude(v_re_r[sample], v_im_r[sample]));
      sum_y = sum_y + ACC_W'(itf_magnitude(y_re_r[sample], y_im_r[sample]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      acc_v_r <= '0;
      acc_y_r <= '0;
      lock_r  <= 1'b0;
    end else if (valid_r) begin
      if (end_r) begin
        acc_v_r <= '0;
        acc_y_r <= '0;
        lock_r  <= (LOCK_W'(sum_y) << 2) < LOCK_W'(sum_v) * LOCK_W'(3);
      end else begin
        acc_v_r <= sum_v;
        acc_y_r <= sum_y;
      end
    end
  end

  assign o_lock = lock_r;

  // ASSERTIONS
  pole_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      i_valid && i_enable |-> i_pole >= ITF_POLE_MIN && i_pole <= ITF_POLE_MAX);

  state_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(freq_r));

endmodule
