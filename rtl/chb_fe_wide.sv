// Wide stream's sample path: two complex samples a clock through DC removal and requantization.
module chb_fe_wide
  import chb_pkg::*;
#(
    parameter  bit HAS_ITF = 1'b0,
    parameter  int GAIN_W  = 12,
    parameter  int SHIFT_W = 4,
    localparam int IN_W    = 8,
    localparam int PAIR    = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,  // clear the state for a new run
    input logic i_take,  // a pair is taken at this edge
    input logic i_apply,  // the pair taken carries the new settings
    input logic [PAIR-1:0][IN_W-1:0] i_smp_i,  // element 0 is the earlier sample
    input logic [PAIR-1:0][IN_W-1:0] i_smp_q,
    input logic [GAIN_W-1:0] i_new_gain,
    input logic [SHIFT_W-1:0] i_new_shift,
    input logic [ITF_EN_W-1:0] i_new_itf_en,
    input logic [ITF_CFG_W-1:0] i_new_itf_cfg,
    output logic o_itf_snap_vld,
    output logic [ITF_SNAP_W-1:0] o_itf_snap,
    output logic o_valid,
    output logic o_apply,
    output logic [PAIR-1:0][SMP_W-1:0] o_q_i,
    output logic [PAIR-1:0][SMP_W-1:0] o_q_q
);

  localparam int U_W = 16;
  localparam int DC_W = 32;  // DC accumulator
  localparam int D_W = U_W + 1;
  localparam int P_W = D_W + GAIN_W + 1;
  localparam int STAGES = 5;  // up to the DC-free pair, as in the main paths
  localparam int DELAY = 3;  // input stages ahead of DC removal
  localparam int QUANT_SHIFT = 20;
  localparam logic [GAIN_W-1:0] GAIN_RESET = FE_GAIN_RESET;
  localparam logic [SHIFT_W-1:0] SHIFT_RESET = FE_DC_SHIFT_RESET;

  typedef logic signed [IN_W-1:0] in_t;
  typedef logic signed [U_W-1:0] u_t;
  typedef logic signed [D_W-1:0] d_t;
  typedef logic signed [DC_W-1:0] dc_acc_t;
  typedef logic signed [P_W-1:0] product_t;

  // PIPELINE CONTROL
  logic [STAGES-1:0] valid_r;
  logic [STAGES-1:0] apply_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      valid_r <= '0;
      apply_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_take};
      apply_r <= {apply_r[STAGES-2:0], i_take && i_apply};
    end
  end

  // STAGE 0: INPUT
  in_t [PAIR-1:0] in_i_r;
  in_t [PAIR-1:0] in_q_r;

  always_ff @(posedge i_clk) begin
    if (i_take) begin
      in_i_r <= i_smp_i;
      in_q_r <= i_smp_q;
    end
  end

  // STAGES 1 TO 3: ALIGNMENT WITH THE MAIN PATHS
  // The main paths spend these stages on the mixer and the half-band filter.
  u_t [DELAY-1:0][PAIR-1:0] u_i_r;
  u_t [DELAY-1:0][PAIR-1:0] u_q_r;

  always_ff @(posedge i_clk) begin
    for (int sample = 0; sample < PAIR; sample ++) begin
      u_i_r[0][sample] <= U_W'(in_i_r[sample]) <<< 7;
      u_q_r[0][sample] <= U_W'(in_q_r[sample]) <<< 7;
    end
    for (int stage = 1; stage < DELAY; stage++) begin
      u_i_r[stage] <= u_i_r[stage-1];
      u_q_r[stage] <= u_q_r[stage-1];
    end
  end

  // STAGE 4: DC REMOVAL
  // Two recursion steps a clock, the earlier sample first.
  logic    [SHIFT_W-1:0] shift_r;
  logic    [SHIFT_W-1:0] shift;
  dc_acc_t               acc_i_r;
  dc_acc_t               acc_q_r;
  dc_acc_t               acc_mid_i;
  dc_acc_t               acc_mid_q;
  dc_acc_t               acc_i;
  dc_acc_t               acc_q;
  d_t                    d_first_i;
  d_t                    d_first_q;
  d_t                    d_second_i;
  d_t                    d_second_q;
  d_t      [   PAIR-1:0] d_i_r;
  d_t      [   PAIR-1:0] d_q_r;

  function automatic d_t dc_remove(input u_t u, input dc_acc_t acc);
    return D_W'(u) - D_W'(acc >>> 16);
  endfunction

  // (d * 2^16) >>> k is exact for k up to 16, so it is formed as a left shift.
  function automatic dc_acc_t dc_update(input dc_acc_t acc, input d_t d,
                                        input logic [SHIFT_W-1:0] k);
    return k == '0 ? acc : acc + (DC_W'(d) <<< (5'd16 - 5'(k)));
  endfunction

  assign shift      = apply_r[3] ? i_new_shift : shift_r;
  assign d_first_i  = dc_remove(u_i_r[DELAY-1][0], acc_i_r);
  assign d_first_q  = dc_remove(u_q_r[DELAY-1][0], acc_q_r);
  assign acc_mid_i  = dc_update(acc_i_r, d_first_i, shift);
  assign acc_mid_q  = dc_update(acc_q_r, d_first_q, shift);
  assign d_second_i = dc_remove(u_i_r[DELAY-1][1], acc_mid_i);
  assign d_second_q = dc_remove(u_q_r[DELAY-1][1], acc_mid_q);
  assign acc_i      = dc_update(acc_mid_i, d_second_i, shift);
  assign acc_q      = dc_update(acc_mid_q, d_second_q, shift);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      shift_r <= SHIFT_RESET;
      acc_i_r <= '0;
      acc_q_r <= '0;
    end else if (valid_r[3]) begin
      shift_r <= shift;
      acc_i_r <= acc_i;
      acc_q_r <= acc_q;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[3]) begin
      d_i_r <= {d_second_i, d_first_i};
      d_q_r <= {d_second_q, d_first_q};
    end
  end

  // INTERFERENCE
  // The unit adds the same three stages as in the main paths, and a build
  // without it has none.
  logic            mid_valid;
  logic            mid_apply;
  d_t   [PAIR-1:0] mid_i;
  d_t   [PAIR-1:0] mid_q;

  if (HAS_ITF) begin : g_itf
    chb_itf #(
        .SAMPLES(PAIR)
    ) u_itf (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_start   (i_start),
        .i_valid   (valid_r[4]),
        .i_apply   (apply_r[4]),
        .i_new_en  (i_new_itf_en),
        .i_new_cfg (i_new_itf_cfg),
        .i_d_re    (d_i_r),
        .i_d_im    (d_q_r),
        .o_valid   (mid_valid),
        .o_apply   (mid_apply),
        .o_e_re    (mid_i),
        .o_e_im    (mid_q),
        .o_snap_vld(o_itf_snap_vld),
        .o_snap    (o_itf_snap)
    );
  end else begin : g_no_itf
    logic unused_itf;

    assign unused_itf     = ^{i_new_itf_en, i_new_itf_cfg};
    assign mid_valid      = valid_r[4];
    assign mid_apply      = apply_r[4];
    assign mid_i          = d_i_r;
    assign mid_q          = d_q_r;
    assign o_itf_snap_vld = 1'b0;
    assign o_itf_snap     = '0;
  end

  // STAGE 5: GAIN
  logic     [GAIN_W-1:0] gain_r;
  logic     [GAIN_W-1:0] gain;
  product_t [  PAIR-1:0] p_i_r;
  product_t [  PAIR-1:0] p_q_r;
  logic                  p_valid_r;
  logic                  p_apply_r;

  assign gain = mid_apply ? i_new_gain : gain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      gain_r    <= GAIN_RESET;
      p_valid_r <= 1'b0;
      p_apply_r <= 1'b0;
    end else begin
      p_valid_r <= mid_valid;
      p_apply_r <= mid_valid && mid_apply;
      if (mid_valid) begin
        gain_r <= gain;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (mid_valid) begin
      for (int sample = 0; sample < PAIR; sample ++) begin
        p_i_r[sample] <= P_W'(mid_i[sample]) * P_W'(signed'({1'b0, gain}));
        p_q_r[sample] <= P_W'(mid_q[sample]) * P_W'(signed'({1'b0, gain}));
      end
    end
  end

  // STAGE 6: REQUANTIZATION
  function automatic logic signed [SMP_W-1:0] requantize(input product_t product);
    logic signed [P_W-QUANT_SHIFT-1:0] level;
    level = (P_W - QUANT_SHIFT)'((product + P_W'(1 << (QUANT_SHIFT - 1))) >>> QUANT_SHIFT);
    if (level > (P_W - QUANT_SHIFT)'(7)) begin
      return SMP_W'(7);
    end else if (level < -(P_W - QUANT_SHIFT)'(8)) begin
      return -SMP_W'(8);
    end else begin
      return SMP_W'(level);
    end
  endfunction

  logic [PAIR-1:0][SMP_W-1:0] q_i_r;
  logic [PAIR-1:0][SMP_W-1:0] q_q_r;
  logic                       q_valid_r;
  logic                       q_apply_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      q_valid_r <= 1'b0;
      q_apply_r <= 1'b0;
    end else begin
      q_valid_r <= p_valid_r;
      q_apply_r <= p_apply_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p_valid_r) begin
      for (int sample = 0; sample < PAIR; sample ++) begin
        q_i_r[sample] <= requantize(p_i_r[sample]);
        q_q_r[sample] <= requantize(p_q_r[sample]);
      end
    end
  end

  assign o_valid = q_valid_r;
  assign o_apply = q_apply_r;
  assign o_q_i   = q_i_r;
  assign o_q_q   = q_q_r;

  // ASSERTIONS
  pairs_back_to_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      i_rst_n && valid_r[0] && !i_take |=> !i_take until_with i_start);

endmodule
