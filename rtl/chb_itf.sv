// Interference unit of one stream: pulse blanker and two cascaded notch filters.
module chb_itf
  import chb_pkg::*;
  import chb_itf_pkg::*;
#(
    parameter int SAMPLES = 1  // samples a clock, element 0 the earliest
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_start,     // clear the state for a new run
    input  logic                    i_valid,
    input  logic                    i_apply,     // these samples carry the new settings
    input  itf_en_t                 i_new_en,
    input  itf_cfg_t                i_new_cfg,
    input  itf_v_t    [SAMPLES-1:0] i_d_re,
    input  itf_v_t    [SAMPLES-1:0] i_d_im,
    output logic                    o_valid,
    output logic                    o_apply,
    output itf_v_t    [SAMPLES-1:0] o_e_re,
    output itf_v_t    [SAMPLES-1:0] o_e_im,
    output logic                    o_snap_vld,
    output itf_snap_t               o_snap
);

  localparam int THRESHOLD_SHIFT = 7;  // the threshold counts 128 LSB of d

  if ($bits(
          itf_en_t
      ) != ITF_EN_W || $bits(
          itf_cfg_t
      ) != ITF_CFG_W || $bits(
          itf_snap_t
      ) != ITF_SNAP_W) begin : g_layout_check
    $error("chb_itf_pkg layouts differ from the bus widths in chb_pkg");
  end

  // SETTINGS
  itf_en_t  en_r;
  itf_en_t  en;
  itf_cfg_t cfg_r;
  itf_cfg_t cfg;

  assign en  = i_apply ? i_new_en : en_r;
  assign cfg = i_apply ? i_new_cfg : cfg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      en_r  <= '0;
      cfg_r <= ITF_CFG_RESET;
    end else if (i_valid) begin
      en_r  <= en;
      cfg_r <= cfg;
    end
  end

  // WINDOW
  // The index counts clocks, so a window of the wide stream holds 8,192 samples.
  logic [ITF_WINDOW_W-1:0] index_r;
  logic                    window_end;

  assign window_end = index_r == '1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      index_r <= '0;
    end else if (i_valid) begin
      index_r <= index_r + 1'b1;
    end
  end

  // BLANKER
  // The hold count runs through the samples of a clock in index order.
  logic [  ITF_MAG_W-1:0] level_max;
  logic [    SAMPLES-1:0] over;
  logic [    SAMPLES-1:0] blanked;
  logic [ ITF_HOLD_W-1:0] hold_r;
  logic [ ITF_HOLD_W-1:0] hold_nxt;
  logic [ITF_COUNT_W-1:0] count_r;
  logic [  ITF_COUNT_W:0] count_sum;

  assign level_max = ITF_MAG_W'({cfg.threshold, THRESHOLD_SHIFT'(0)});

  always_comb begin
    hold_nxt  = hold_r;
    count_sum = {1'b0, count_r};
    for (int sample = 0; sample < SAMPLES; sample ++) begin
      over[sample] = itf_magnitude(i_d_re[sample], i_d_im[sample]) > level_max;
      blanked[sample] = en.blank && (over[sample] || hold_nxt != '0);
      if (!en.blank) begin
        hold_nxt = '0;
      end else if (over[sample]) begin
        hold_nxt = cfg.hold;
      end else if (hold_nxt != '0) begin
        hold_nxt = hold_nxt - 1'b1;
      end
      count_sum = count_sum + (ITF_COUNT_W + 1)'(blanked[sample]);
    end
  end

  // The count stops at its top, which the samples of one clock can pass together.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      hold_r  <= '0;
      count_r <= '0;
    end else if (i_valid) begin
      hold_r  <= hold_nxt;
      count_r <= count_sum[ITF_COUNT_W] ? '1 : count_sum[ITF_COUNT_W-1:0];
    end
  end

  // BLANKER OUTPUT AND NOTCH 0 SETTINGS
  logic                                      b_valid_r;
  logic                                      b_apply_r;
  logic                                      b_end_r;
  itf_v_t [    SAMPLES-1:0]                  b_re_r;
  itf_v_t [    SAMPLES-1:0]                  b_im_r;
  logic   [ITF_NOTCHES-1:0]                  b_enable_r;
  logic   [ITF_NOTCHES-1:0][ITF_SHIFT_W-1:0] b_pole_r;
  logic   [ITF_NOTCHES-1:0][ITF_SHIFT_W-1:0] b_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      b_valid_r <= 1'b0;
      b_apply_r <= 1'b0;
      b_end_r   <= 1'b0;
    end else begin
      b_valid_r <= i_valid;
      b_apply_r <= i_valid && i_apply;
      b_end_r   <= i_valid && window_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int sample = 0; sample < SAMPLES; sample ++) begin
        b_re_r[sample] <= blanked[sample] ? '0 : i_d_re[sample];
        b_im_r[sample] <= blanked[sample] ? '0 : i_d_im[sample];
      end
      b_enable_r <= {en.notch1, en.notch0};
      b_pole_r   <= cfg.pole;
      b_step_r   <= cfg.step;
    end
  end

  // NOTCH 0
  logic                    n0_valid;
  itf_v_t [   SAMPLES-1:0] n0_re;
  itf_v_t [   SAMPLES-1:0] n0_im;
  logic   [ITF_FREQ_W-1:0] n0_freq;
  logic                    n0_lock;

  chb_itf_notch #(
      .SAMPLES(SAMPLES)
  ) u_notch0 (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (i_start),
      .i_valid     (b_valid_r),
      .i_enable    (b_enable_r[0]),
      .i_pole      (b_pole_r[0]),
      .i_step      (b_step_r[0]),
      .i_window_end(b_end_r),
      .i_v_re      (b_re_r),
      .i_v_im      (b_im_r),
      .o_valid     (n0_valid),
      .o_y_re      (n0_re),
      .o_y_im      (n0_im),
      .o_freq      (n0_freq),
      .o_lock      (n0_lock)
  );

  // NOTCH 1 SETTINGS
  logic                   n1_apply_r;
  logic                   n1_end_r;
  logic                   n1_enable_r;
  logic [ITF_SHIFT_W-1:0] n1_pole_r;
  logic [ITF_SHIFT_W-1:0] n1_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      n1_apply_r <= 1'b0;
      n1_end_r   <= 1'b0;
    end else begin
      n1_apply_r <= b_apply_r;
      n1_end_r   <= b_end_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_valid_r) begin
      n1_enable_r <= b_enable_r[1];
      n1_pole_r   <= b_pole_r[1];
      n1_step_r   <= b_step_r[1];
    end
  end

  // NOTCH 1
  logic                  n1_valid;
  logic [ITF_FREQ_W-1:0] n1_freq;
  logic                  n1_lock;

  chb_itf_notch #(
      .SAMPLES(SAMPLES)
  ) u_notch1 (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (i_start),
      .i_valid     (n0_valid),
      .i_enable    (n1_enable_r),
      .i_pole      (n1_pole_r),
      .i_step      (n1_step_r),
      .i_window_end(n1_end_r),
      .i_v_re      (n0_re),
      .i_v_im      (n0_im),
      .o_valid     (n1_valid),
      .o_y_re      (o_e_re),
      .o_y_im      (o_e_im),
      .o_freq      (n1_freq),
      .o_lock      (n1_lock)
  );

  logic out_apply_r;
  logic out_end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      out_apply_r <= 1'b0;
      out_end_r   <= 1'b0;
    end else begin
      out_apply_r <= n1_apply_r;
      out_end_r   <= n1_end_r;
    end
  end

  assign o_valid = n1_valid;
  assign o_apply = out_apply_r;

  // SNAPSHOT
  // Each estimate is taken when the window's last samples are one stage ahead
  // of their notch, which is the estimate the next samples will use. The lock
  // results follow one and two cycles after the last samples leave each notch.
  logic [ ITF_FREQ_W-1:0] freq0_r;
  logic [ ITF_FREQ_W-1:0] freq1_r;
  logic [ITF_COUNT_W-1:0] blanked_r;
  logic                   snap_vld_r;

  always_ff @(posedge i_clk) begin
    if (i_valid && window_end) begin
      freq0_r <= n0_freq;
    end
    if (b_end_r) begin
      freq1_r   <= n1_freq;
      blanked_r <= count_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      snap_vld_r <= 1'b0;
    end else begin
      snap_vld_r <= out_end_r;
    end
  end

  assign o_snap_vld = snap_vld_r;
  assign o_snap.freq = {freq1_r, freq0_r};
  assign o_snap.blanked = blanked_r;
  assign o_snap.lock = {n1_lock, n0_lock};

  // ASSERTIONS
  notches_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start) (n0_valid |-> $past(
      b_valid_r
  )) and(n1_valid |-> $past(
      n0_valid
  )));

  apply_with_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start) o_apply |-> o_valid);

  hold_only_when_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      i_valid && !en.blank |=> hold_r == '0);

endmodule
