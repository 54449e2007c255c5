// AGC magnitude histogram of one stream over the current window.
module chb_fe_hist
  import chb_pkg::*;
#(
    parameter  int COUNT_W = 22,
    parameter  int SAMPLES = 1,  // samples a clock, in index order
    localparam int BINS    = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,
    input logic i_valid,
    input logic i_window_end,  // the sample is the window's last
    input logic [SAMPLES-1:0][SMP_W-1:0] i_q_i,
    input logic [SAMPLES-1:0][SMP_W-1:0] i_q_q,
    output logic [BINS-1:0][COUNT_W-1:0] o_counts  // the window's counts, with this sample
);

  function automatic logic [2:0] magnitude(input logic signed [SMP_W-1:0] level);
    return level == -SMP_W'(8) ? 3'd7 : 3'(level < 0 ? -level : level);
  endfunction

  logic [BINS-1:0][COUNT_W-1:0] count_r;
  logic [BINS-1:0][COUNT_W-1:0] count_nxt;

  always_comb begin
    count_nxt = count_r;
    for (int sample = 0; sample < SAMPLES; sample ++) begin
      for (int bin = 0; bin < BINS; bin++) begin
        count_nxt[bin] = count_nxt[bin] + COUNT_W'(magnitude(i_q_i[sample]) == 3'(bin)) +
            COUNT_W'(magnitude(i_q_q[sample]) == 3'(bin));
      end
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
