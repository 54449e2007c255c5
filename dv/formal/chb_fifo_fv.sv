// Formal wrapper of the synchronous FIFO that follows every word from write to read.
module chb_fifo_fv #(
    parameter int WIDTH = 2,
    parameter int DEPTH = 3
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_valid,
    input logic [WIDTH-1:0] i_data,
    input logic             i_ready,
    input logic             i_pick
);

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int TRACK_W = $clog2(DEPTH) + 2;
  localparam logic [TRACK_W-1:0] FULL = TRACK_W'(DEPTH);

  // RESET
  // The first two cycles are a reset, so the unit never leaves reset from an unknown state.
  // Later resets are free.
  logic [1:0] reset_edges_r = '0;
  logic       rst_n;

  always_ff @(posedge i_clk) reset_edges_r <= {reset_edges_r[0], 1'b1};

  assign rst_n = reset_edges_r[1] && i_rst_n;

  // UNIT
  logic               ready;
  logic               valid;
  logic [  WIDTH-1:0] data;
  logic [COUNT_W-1:0] count;

  // The proof script elaborates the unit at this size, where parameters cannot be passed.
`ifdef CHB_FV_ELABORATED
  chb_fifo u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_valid(i_valid),
      .o_ready(ready),
      .i_data (i_data),
      .o_valid(valid),
      .i_ready(i_ready),
      .o_data (data),
      .o_count(count)
  );
`else
  chb_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_valid(i_valid),
      .o_ready(ready),
      .i_data (i_data),
      .o_valid(valid),
      .i_ready(i_ready),
      .o_data (data),
      .o_count(count)
  );
`endif

  // WORDS IN FLIGHT
  logic               push;
  logic               pop;
  logic [TRACK_W-1:0] wr_count_r;
  logic [TRACK_W-1:0] rd_count_r;
  logic [TRACK_W-1:0] in_flight;

  assign push      = i_valid && ready;
  assign pop       = valid && i_ready;
  assign in_flight = wr_count_r - rd_count_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      wr_count_r <= '0;
      rd_count_r <= '0;
    end else begin
      wr_count_r <= wr_count_r + TRACK_W'(push);
      rd_count_r <= rd_count_r + TRACK_W'(pop);
    end
  end

  // TRACKED WORD
  // Any one write may be picked. Its read must be the one at the same position in the sequence,
  // so for every position the words come out in order, once each.
  logic               picked_r;
  logic [TRACK_W-1:0] pick_index_r;
  logic [  WIDTH-1:0] pick_data_r;
  logic               pick_read_r;
  logic               pick_due;

  assign pick_due = picked_r && !pick_read_r && rd_count_r == pick_index_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      picked_r    <= 1'b0;
      pick_read_r <= 1'b0;
    end else begin
      if (push && i_pick && !picked_r) begin
        picked_r     <= 1'b1;
        pick_index_r <= wr_count_r;
        pick_data_r  <= i_data;
      end
      if (pop && pick_due) begin
        pick_read_r <= 1'b1;
      end
    end
  end

  // ASSERTIONS
  no_pop_when_empty :
  assert property (@(posedge i_clk) !(rst_n && pop) || in_flight != '0);

  no_push_when_full :
  assert property (@(posedge i_clk) !(rst_n && push) || in_flight != FULL);

  count_exact :
  assert property (@(posedge i_clk) !rst_n || TRACK_W'(count) == in_flight);

  valid_exact :
  assert property (@(posedge i_clk) !rst_n || valid == (in_flight != '0));

  ready_exact :
  assert property (@(posedge i_clk) !rst_n || ready == (in_flight != FULL));

  word_in_order :
  assert property (@(posedge i_clk) !(rst_n && pop && pick_due) || data == pick_data_r);

endmodule
