// One stream's sample path: input mixing or half-band decimation, DC removal and requantization.
module chb_fe_path
  import chb_pkg::*;
#(
    parameter  bit HAS_ITF = 1'b0,
    parameter  int GAIN_W  = 12,
    parameter  int SHIFT_W = 4,
    parameter  int SAMPLES = 1,     // complex samples a clock, element 0 the earliest
    localparam int IN_W    = 8,
    localparam int Q_W     = SMP_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,  // clear the state for a new run
    input logic i_take,  // samples are taken at this edge
    input logic i_apply,  // the samples taken carry the new settings
    input logic i_mode,  // 0 complex, 1 real IF, with one sample a clock only
    input logic [31:0] i_if_step,
    input logic [SAMPLES-1:0][IN_W-1:0] i_smp_i,
    input logic [SAMPLES-1:0][IN_W-1:0] i_smp_q,
    input logic [GAIN_W-1:0] i_new_gain,
    input logic [SHIFT_W-1:0] i_new_shift,
    input logic [ITF_EN_W-1:0] i_new_itf_en,
    input logic [ITF_CFG_W-1:0] i_new_itf_cfg,
    output logic o_itf_snap_vld,
    output logic [ITF_SNAP_W-1:0] o_itf_snap,
    output logic o_valid,
    output logic o_apply,
    output logic [SAMPLES-1:0][Q_W-1:0] o_q_i,
    output logic [SAMPLES-1:0][Q_W-1:0] o_q_q
);

  localparam int Z_W = 16;  // mixer product and complex input
  localparam int U_W = 16;
  localparam int FIR_W = 21;
  localparam int DC_W = 32;  // DC accumulator
  localparam int D_W = U_W + 1;
  localparam int P_W = D_W + GAIN_W + 1;
  localparam int STAGES = 5;  // up to the DC-free sample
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

  // STAGES 0 TO 3: INPUT
  u_t [SAMPLES-1:0] u_i;
  u_t [SAMPLES-1:0] u_q;

  if (SAMPLES == 1) begin : g_mixer
    // IF NCO TABLE
    // 127 cos and 127 sin at the middle of each of the 16 phase sectors.
    function automatic in_t table_cos(input logic [3:0] sector);
      case (sector)
        4'd0, 4'd15: table_cos = 8'sd125;
        4'd1, 4'd14: table_cos = 8'sd106;
        4'd2, 4'd13: table_cos = 8'sd71;
        4'd3, 4'd12: table_cos = 8'sd25;
        4'd4, 4'd11: table_cos = -8'sd25;
        4'd5, 4'd10: table_cos = -8'sd71;
        4'd6, 4'd9: table_cos = -8'sd106;
        default: table_cos = -8'sd125;
      endcase
    endfunction

    function automatic in_t table_sin(input logic [3:0] sector);
      return table_cos(sector - 4'd4);
    endfunction

    // STAGE 0: INPUT AND NCO
    logic [31:0] phase_even_r;
    logic [31:0] phase_odd_r;
    in_t         in_even_r;
    in_t         in_odd_r;
    logic [ 3:0] sector_even_r;
    logic [ 3:0] sector_odd_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_start) begin
        phase_even_r <= '0;
        phase_odd_r  <= i_if_step;
      end else if (i_take) begin
        phase_even_r <= phase_even_r + {i_if_step[30:0], 1'b0};
        phase_odd_r  <= phase_odd_r + {i_if_step[30:0], 1'b0};
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_take) begin
        in_even_r     <= i_smp_i[0];
        in_odd_r      <= i_smp_q[0];
        sector_even_r <= phase_even_r[31:28];
        sector_odd_r  <= phase_odd_r[31:28];
      end
    end

    // STAGE 1: MIXER
    // In complex mode the I and Q products carry 128 times the inputs.
    logic signed [Z_W-1:0] z_even_i_r;
    logic signed [Z_W-1:0] z_even_q_r;
    logic signed [Z_W-1:0] z_odd_i_r;
    logic signed [Z_W-1:0] z_odd_q_r;

    always_ff @(posedge i_clk) begin
      if (valid_r[0]) begin
        if (i_mode) begin
          z_even_i_r <= in_even_r * table_cos(sector_even_r);
          z_even_q_r <= -(in_even_r * table_sin(sector_even_r));
          z_odd_i_r  <= in_odd_r * table_cos(sector_odd_r);
          z_odd_q_r  <= -(in_odd_r * table_sin(sector_odd_r));
        end else begin
          z_even_i_r <= Z_W'(in_even_r) <<< 7;
          z_even_q_r <= Z_W'(in_odd_r) <<< 7;
          z_odd_i_r  <= '0;
          z_odd_q_r  <= '0;
        end
      end
    end

    // STAGE 2: HALF-BAND TAPS
    // The history holds z[2m-1], z[2m-3], z[2m-5] and z[2m-2] while sample m is
    // in stage 1, and is empty at the start of a run.
    logic signed [  Z_W-1:0] odd1_i_r;
    logic signed [  Z_W-1:0] odd2_i_r;
    logic signed [  Z_W-1:0] odd3_i_r;
    logic signed [  Z_W-1:0] even1_i_r;
    logic signed [  Z_W-1:0] odd1_q_r;
    logic signed [  Z_W-1:0] odd2_q_r;
    logic signed [  Z_W-1:0] odd3_q_r;
    logic signed [  Z_W-1:0] even1_q_r;
    logic signed [FIR_W-1:0] pair_i_r;
    logic signed [FIR_W-1:0] pair_q_r;
    logic signed [FIR_W-1:0] rest_i_r;
    logic signed [FIR_W-1:0] rest_q_r;
    u_t                      bypass_i_r;
    u_t                      bypass_q_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_start) begin
        odd1_i_r  <= '0;
        odd2_i_r  <= '0;
        odd3_i_r  <= '0;
        even1_i_r <= '0;
        odd1_q_r  <= '0;
        odd2_q_r  <= '0;
        odd3_q_r  <= '0;
        even1_q_r <= '0;
      end else if (valid_r[1]) begin
        odd1_i_r  <= z_odd_i_r;
        odd2_i_r  <= odd1_i_r;
        odd3_i_r  <= odd2_i_r;
        even1_i_r <= z_even_i_r;
        odd1_q_r  <= z_odd_q_r;
        odd2_q_r  <= odd1_q_r;
        odd3_q_r  <= odd2_q_r;
        even1_q_r <= z_even_q_r;
      end
    end

    always_ff @(posedge i_clk) begin
      if (valid_r[1]) begin
        pair_i_r   <= FIR_W'(odd1_i_r) + FIR_W'(odd2_i_r);
        pair_q_r   <= FIR_W'(odd1_q_r) + FIR_W'(odd2_q_r);
        rest_i_r   <= (FIR_W'(even1_i_r) <<< 4) - FIR_W'(z_odd_i_r) - FIR_W'(odd3_i_r);
        rest_q_r   <= (FIR_W'(even1_q_r) <<< 4) - FIR_W'(z_odd_q_r) - FIR_W'(odd3_q_r);
        bypass_i_r <= z_even_i_r;
        bypass_q_r <= z_even_q_r;
      end
    end

    // STAGE 3: HALF-BAND SUM
    logic signed [FIR_W-1:0] sum_i;
    logic signed [FIR_W-1:0] sum_q;
    u_t                      u_i_r;
    u_t                      u_q_r;

    assign sum_i = (pair_i_r <<< 3) + pair_i_r + rest_i_r + FIR_W'(16);
    assign sum_q = (pair_q_r <<< 3) + pair_q_r + rest_q_r + FIR_W'(16);

    always_ff @(posedge i_clk) begin
      if (valid_r[2]) begin
        u_i_r <= i_mode ? U_W'(sum_i >>> 5) : bypass_i_r;
        u_q_r <= i_mode ? U_W'(sum_q >>> 5) : bypass_q_r;
      end
    end

    assign u_i = u_i_r;
    assign u_q = u_q_r;
  end else begin : g_align
    // Several samples a clock come in complex mode only. Stages 1 to 3 are
    // plain delays, so the samples leave with the main sample of the same edge.
    localparam int DELAY = 3;

    logic unused_mixer;
    in_t [SAMPLES-1:0] in_i_r;
    in_t [SAMPLES-1:0] in_q_r;
    u_t [DELAY-1:0][SAMPLES-1:0] u_i_r;
    u_t [DELAY-1:0][SAMPLES-1:0] u_q_r;

    assign unused_mixer = ^{i_mode, i_if_step};

    always_ff @(posedge i_clk) begin
      if (i_take) begin
        in_i_r <= i_smp_i;
        in_q_r <= i_smp_q;
      end
    end

    always_ff @(posedge i_clk) begin
      for (int sample = 0; sample < SAMPLES; sample ++) begin
        u_i_r[0][sample] <= U_W'(in_i_r[sample]) <<< 7;
        u_q_r[0][sample] <= U_W'(in_q_r[sample]) <<< 7;
      end
      for (int stage = 1; stage < DELAY; stage++) begin
        u_i_r[stage] <= u_i_r[stage-1];
        u_q_r[stage] <= u_q_r[stage-1];
      end
    end

    assign u_i = u_i_r[DELAY-1];
    assign u_q = u_q_r[DELAY-1];
  end

  // STAGE 4: DC REMOVAL
  // The samples of a clock take their recursion steps in index order.
  logic    [SHIFT_W-1:0] shift_r;
  logic    [SHIFT_W-1:0] shift;
  dc_acc_t               acc_i_r;
  dc_acc_t               acc_q_r;
  dc_acc_t               acc_i_nxt;
  dc_acc_t               acc_q_nxt;
  d_t      [SAMPLES-1:0] d_i;
  d_t      [SAMPLES-1:0] d_q;
  d_t      [SAMPLES-1:0] d_i_r;
  d_t      [SAMPLES-1:0] d_q_r;

  function automatic d_t dc_remove(input u_t u, input dc_acc_t acc);
    return D_W'(u) - D_W'(acc >>> 16);
  endfunction

  // (d * 2^16) >>> k is exact for k up to 16, so it is formed as a left shift.
  function automatic dc_acc_t dc_update(input dc_acc_t acc, input d_t d,
                                        input logic [SHIFT_W-1:0] k);
    return k == '0 ? acc : acc + (DC_W'(d) <<< (5'd16 - 5'(k)));
  endfunction

  assign shift = apply_r[3] ? i_new_shift : shift_r;

  always_comb begin
    acc_i_nxt = acc_i_r;
    acc_q_nxt = acc_q_r;
    for (int sample = 0; sample < SAMPLES; sample ++) begin
      d_i[sample] = dc_remove(u_i[sample], acc_i_nxt);
      d_q[sample] = dc_remove(u_q[sample], acc_q_nxt);
      acc_i_nxt   = dc_update(acc_i_nxt, d_i[sample], shift);
      acc_q_nxt   = dc_update(acc_q_nxt, d_q[sample], shift);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      shift_r <= SHIFT_RESET;
      acc_i_r <= '0;
      acc_q_r <= '0;
    end else if (valid_r[3]) begin
      shift_r <= shift;
      acc_i_r <= acc_i_nxt;
      acc_q_r <= acc_q_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[3]) begin
      d_i_r <= d_i;
      d_q_r <= d_q;
    end
  end

  // INTERFERENCE
  // The unit adds the same three stages whatever is enabled, and the minimal
  // build has none.
  logic               mid_valid;
  logic               mid_apply;
  d_t   [SAMPLES-1:0] mid_i;
  d_t   [SAMPLES-1:0] mid_q;

  if (HAS_ITF) begin : g_itf
    chb_itf #(
        .SAMPLES(SAMPLES)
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
  logic     [ GAIN_W-1:0] gain_r;
  logic     [ GAIN_W-1:0] gain;
  product_t [SAMPLES-1:0] p_i_r;
  product_t [SAMPLES-1:0] p_q_r;
  logic                   p_valid_r;
  logic                   p_apply_r;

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
      for (int sample = 0; sample < SAMPLES; sample ++) begin
        p_i_r[sample] <= P_W'(mid_i[sample]) * P_W'(signed'({1'b0, gain}));
        p_q_r[sample] <= P_W'(mid_q[sample]) * P_W'(signed'({1'b0, gain}));
      end
    end
  end

  // STAGE 6: REQUANTIZATION
  function automatic logic signed [Q_W-1:0] requantize(input product_t product);
    logic signed [P_W-QUANT_SHIFT-1:0] level;
    level = (P_W - QUANT_SHIFT)'((product + P_W'(1 << (QUANT_SHIFT - 1))) >>> QUANT_SHIFT);
    if (level > (P_W - QUANT_SHIFT)'(7)) begin
      return Q_W'(7);
    end else if (level < -(P_W - QUANT_SHIFT)'(8)) begin
      return -Q_W'(8);
    end else begin
      return Q_W'(level);
    end
  endfunction

  logic [SAMPLES-1:0][Q_W-1:0] q_i_r;
  logic [SAMPLES-1:0][Q_W-1:0] q_q_r;
  logic                        q_valid_r;
  logic                        q_apply_r;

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
      for (int sample = 0; sample < SAMPLES; sample ++) begin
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
  samples_back_to_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      i_rst_n && valid_r[0] && !i_take |=> !i_take until_with i_start);

endmodule
