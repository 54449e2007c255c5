// Synchronous valid and ready FIFO in flops for short queues, first-word-fall-through.
module chb_fifo #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    output logic               o_ready,
    input  logic [  WIDTH-1:0] i_data,
    output logic               o_valid,
    input  logic               i_ready,
    output logic [  WIDTH-1:0] o_data,
    output logic [COUNT_W-1:0] o_count
);

  localparam int PTR_W = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  logic [  WIDTH-1:0] mem_r    [DEPTH];
  logic [  PTR_W-1:0] wr_ptr_r;
  logic [  PTR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic               push;
  logic               pop;

  assign o_ready = count_r != FULL;
  assign o_valid = count_r != '0;
  assign push    = i_valid && o_ready;
  assign pop     = o_valid && i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (push) begin
        wr_ptr_r <= wr_ptr_r == LAST ? '0 : wr_ptr_r + 1'b1;
      end
      if (pop) begin
        rd_ptr_r <= rd_ptr_r == LAST ? '0 : rd_ptr_r + 1'b1;
      end
      count_r <= count_r + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // One register per entry, so that synthesis keeps the storage in flops at any size.
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    always_ff @(posedge i_clk) begin
      if (push && wr_ptr_r == PTR_W'(entry)) begin
        mem_r[entry] <= i_data;
      end
    end
  end

  assign o_data  = mem_r[rd_ptr_r];
  assign o_count = count_r;

  // ASSERTIONS
  count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= FULL);

  no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> count_r < FULL);

  no_pop_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> count_r != '0);

  pointers_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (count_r == '0 || count_r == FULL) == (wr_ptr_r == rd_ptr_r));

  output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));

  control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_valid, o_ready}));

endmodule
