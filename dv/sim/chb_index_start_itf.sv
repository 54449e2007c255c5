// Testbench start of the interference window at +chb_index_start=N, bound into chb_itf.
module chb_index_start_itf
  import chb_pkg::*;
  import chb_itf_pkg::*;
(
    input logic i_clk,
    input logic i_start
);

  bit              enabled;
  longint unsigned start_value;

  initial enabled = $value$plusargs("chb_index_start=%d", start_value) != 0;

  // The window counter is cleared with the sample index, so it takes the low bits of N at the
  // same falling edge. The wide stream's unit counts pairs, and pair N starts at wide sample 2N,
  // so the same low bits of N serve it too.
  logic started_r;

  always_ff @(posedge i_clk) started_r <= i_start;

  always @(negedge i_clk) begin
    if (enabled && started_r) begin
      chb_itf.index_r = start_value[ITF_WINDOW_W-1:0];
    end
  end

endmodule

bind chb_itf chb_index_start_itf u_index_start (
    .i_clk  (i_clk),
    .i_start(i_start)
);
