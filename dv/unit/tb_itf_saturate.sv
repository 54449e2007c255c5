// Interference unit blank count through 2^32 blanked samples, clocked from C++.
module tb_itf_saturate (
    input logic i_clk
);
  import chb_pkg::*;
  import chb_itf_pkg::*;

  localparam longint WINDOW = longint'(1) << ITF_WINDOW_W;
  localparam longint SATURATED = 64'hFFFF_FFFF;
  localparam longint LAST_WINDOW = (longint'(1) << 32) / WINDOW + 2;
  localparam longint TIMEOUT = (longint'(1) << 32) + (longint'(1) << 20);

  logic                      rst_n;
  logic                      start;
  logic                      valid;
  logic                      apply;
  itf_en_t                   new_en;
  itf_cfg_t                  new_cfg;
  logic signed [ITF_V_W-1:0] d_re;
  logic signed [ITF_V_W-1:0] d_im;
  logic                      out_valid;
  logic                      out_apply;
  logic signed [ITF_V_W-1:0] e_re;
  logic signed [ITF_V_W-1:0] e_im;
  logic                      snap_vld;
  itf_snap_t                 snap;

  chb_itf dut (
      .i_clk     (i_clk),
      .i_rst_n   (rst_n),
      .i_start   (start),
      .i_valid   (valid),
      .i_apply   (apply),
      .i_new_en  (new_en),
      .i_new_cfg (new_cfg),
      .i_d_re    (d_re),
      .i_d_im    (d_im),
      .o_valid   (out_valid),
      .o_apply   (out_apply),
      .o_e_re    (e_re),
      .o_e_im    (e_im),
      .o_snap_vld(snap_vld),
      .o_snap    (snap)
  );

  // STIMULUS
  // Blanking from sample 0 at threshold 0, on an input that is never zero,
  // so every sample is blanked and window q ends with a count of 4096 q.
  longint cycle = 0;
  longint windows = 0;
  longint blanked_out = 0;
  int     errors = 0;

  always_comb begin
    rst_n   = cycle >= 4;
    start   = cycle == 5;
    valid   = cycle >= 7;
    apply   = cycle == 7;
    new_en  = '{blank: 1'b1, notch0: 1'b0, notch1: 1'b0};
    new_cfg = ITF_CFG_RESET;
    new_cfg.threshold = '0;
    new_cfg.hold = '0;
    d_re    = ITF_V_W'(1);
    d_im    = '0;
  end

  // CHECK
  always @(posedge i_clk) begin
    longint expected;
    cycle <= cycle + 1;
    if (out_valid) begin
      if (e_re != 0 || e_im != 0) begin
        if (errors < 10) $error("output %0d not blanked: (%0d, %0d)", blanked_out, e_re, e_im);
        errors++;
      end
      blanked_out++;
    end
    if (snap_vld) begin
      windows++;
      expected = windows * WINDOW > SATURATED ? SATURATED : windows * WINDOW;
      if (longint'(snap.blanked) != expected) begin
        if (errors < 10)
          $error("window %0d: blank count %0d, expected %0d", windows, snap.blanked, expected);
        errors++;
      end
      if (windows % (longint'(1) << 14) == 0)
        $display("window %0d: blank count %0d", windows, snap.blanked);
      if (windows == LAST_WINDOW) begin
        if (errors != 0) $fatal(1, "tb_itf_saturate: %0d errors", errors);
        $display("blank count %0d after %0d windows", snap.blanked, windows);
        $display("PASS");
        $finish;
      end
    end
    if (cycle > TIMEOUT) $fatal(1, "tb_itf_saturate: %0d windows after %0d cycles", windows, cycle);
  end

endmodule
