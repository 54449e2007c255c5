// Fixed delay of the frame bits that stands in for a transform pipeline in the frame proofs.
module chb_fft_pipe
  import chb_acq_pkg::*;
  import chb_fft_pkg::*;
#(
    parameter bit FORWARD = 1'b1,
    parameter int LATENCY = FORWARD ? 4 : 2
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_clear,
    input  logic      i_run,
    input  fft_beat_t i_pt,
    output fft_beat_t o_pt
);

  // The frame queues see only the valid, start and size bits, so the data is not carried.
  fft_beat_t line_r[LATENCY];

  always_ff @(posedge i_clk) begin
    line_r[0]    <= '0;
    line_r[0].vld <= i_pt.vld;
    line_r[0].sop <= i_pt.sop;
    line_r[0].size <= i_pt.size;
    for (int stage = 1; stage < LATENCY; stage++) begin
      line_r[stage] <= line_r[stage-1];
    end
    if (!i_rst_n || i_clear) begin
      for (int stage = 0; stage < LATENCY; stage++) begin
        line_r[stage].vld <= 1'b0;
      end
    end
  end

  assign o_pt = line_r[LATENCY-1];

  logic unused_pipe;
  assign unused_pipe = ^{i_run, i_pt.re, i_pt.im};

endmodule
