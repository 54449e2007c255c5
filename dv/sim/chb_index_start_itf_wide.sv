// Testbench start of the wide interference window at +chb_index_start=N, bound into chb_itf_wide.
module chb_index_start_itf_wide
  import chb_pkg::*;
  import chb_itf_pkg::*;
(
    input logic i_clk,
    input logic i_start
);

  bit              enabled;
  longint unsigned start_value;

  initial enabled = $value$plusargs("chb_index_start=%d", start_value) != 0;

  // The window counts pairs, and pair N starts at wide sample 2N, so it takes the low bits of N
  // at the falling edge after the start, as the main streams' window does.
  logic started_r;

  always_ff @(posedge i_clk) started_r <= i_start;

  always @(negedge i_clk) begin
    if (enabled && started_r) begin
      chb_itf_wide.index_r = start_value[ITF_WINDOW_W-1:0];
    end
  end

endmodule

bind chb_itf_wide chb_index_start_itf_wide u_index_start (
    .i_clk  (i_clk),
    .i_start(i_start)
);
