// Scheduler statistics: cycles, busy cycles, runs and the run-length histogram.
module chb_sched_stat
  import chb_sched_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_clear,
    input  logic                      i_busy,
    input  logic                      i_run_start,
    input  logic [   RUN_W-1:0]       i_run_len,
    output logic [        31:0]       o_cycles,
    output logic [        31:0]       o_busy,
    output logic [        31:0]       o_runs,
    output logic [NUM_BINS-1:0][31:0] o_hist
);

  function automatic logic [31:0] sat_inc(input logic [31:0] value, input logic en);
    return (en && value != '1) ? value + 1'b1 : value;
  endfunction

  // bins 1, 2-3, 4-7, 8-15, 16-31, 32-63 and 64 follow the highest set bit of the length
  logic [NUM_BINS-1:0] bin;
  always_comb begin
    bin = '0;
    for (int b = 0; b < NUM_BINS; b++) begin
      if (i_run_len >= RUN_W'(1 << b) && (b == NUM_BINS - 1 || i_run_len < RUN_W'(2 << b)))
        bin[b] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      o_cycles <= '0;
      o_busy   <= '0;
      o_runs   <= '0;
      o_hist   <= '0;
    end else begin
      o_cycles <= sat_inc(o_cycles, 1'b1);
      o_busy   <= sat_inc(o_busy, i_busy);
      o_runs   <= sat_inc(o_runs, i_run_start);
      for (int b = 0; b < NUM_BINS; b++) o_hist[b] <= sat_inc(o_hist[b], i_run_start && bin[b]);
    end
  end

`ifndef SYNTHESIS
  one_bin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_run_start |-> $onehot(bin));
`endif

endmodule
