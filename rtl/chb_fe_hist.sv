// AGC magnitude histogram of one stream over the current window.
module chb_fe_hist
  import chb_pkg::*;
#(
    parameter  int COUNT_W = 22,
    localparam int BINS    = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,
    input logic i_valid,
    input logic i_window_end,  // the sample is the window's last
    input logic signed [SMP_W-1:0] i_q_i,
    input logic signed [SMP_W-1:0] i_q_q,
    output logic [BINS-1:0][COUNT_W-1:0] o_counts  // the window's counts, with this sample
);

  function automatic logic [2:0] magnitude(input logic signed [SMP_W-1:0] level);
    return level == -SMP_W'(8) ? 3'd7 : 3'(level < 0 ? -level : level);
  endfunction

  logic [2:0] mag_i;
  logic [2:0] mag_q;
  logic [BINS-1:0][COUNT_W-1:0] count_r;
  logic [BINS-1:0][COUNT_W-1:0] count_nxt;

  assign mag_i = magnitude(i_q_i);
  assign mag_q = magnitude(i_q_q);

  always_comb begin
    for (int bin = 0; bin < BINS; bin++) begin
      count_nxt[bin] = count_r[bin] + COUNT_W'(mag_i == 3'(bin)) + COUNT_W'(mag_q == 3'(bin));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      count_r <= '0;
    end else if (i_valid) begin
      count_r <= i_window_end ? '0 : count_nxt;
    end
  end

  assign o_counts = count_nxt;

  // ASSERTIONS
  counts_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      i_valid |-> count_r[0] <= COUNT_W'(1 << (COUNT_W - 1)));

endmodule
