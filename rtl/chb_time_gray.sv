// Gray-coded count of samples taken, registered in the sample domain for the crossing.
module chb_time_gray
  import chb_pkg::*;
(
    input  logic               i_smp_clk,
    input  logic               i_smp_rst_n,
    input  logic               i_smp_run,
    input  sidx_t              i_smp_cnt,
    output logic  [SIDX_W-1:0] o_count_gray
);

  sidx_t              taken;
  logic  [SIDX_W-1:0] gray_r;

  // Samples taken once this edge has passed, zero while stopped
  assign taken = i_smp_run ? i_smp_cnt + 1'b1 : '0;

  always_ff @(posedge i_smp_clk) begin
    if (!i_smp_rst_n) begin
      gray_r <= '0;
    end else begin
      gray_r <= taken ^ (taken >> 1);
    end
  end

  assign o_count_gray = gray_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // While running the count steps by one, so at most one gray bit moves per sample edge. Both
  // compared values must come from edges out of reset, because the inputs before a reset are
  // power-on values.
  gray_single_step :
  assert property (@(posedge i_smp_clk) disable iff (!i_smp_rst_n) $past(
      i_smp_rst_n
  ) && $past(
      i_smp_rst_n, 2
  ) && $past(
      i_smp_run
  ) && $past(
      i_smp_run, 2
  ) |-> $countones(
      gray_r ^ $past(gray_r)
  ) <= 1);
`endif

endmodule
