// Queue in a two-port RAM with a head register in front, refilled as the head is issued.
module chb_ram_queue #(
    parameter  int DEPTH = 64,
    parameter  int WIDTH = 8,
    localparam int PTR_W = $clog2(DEPTH),
    localparam int CNT_W = PTR_W + 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_take,      // only while o_free is nonzero
    input  logic [WIDTH-1:0] i_data,
    output logic [CNT_W-1:0] o_free,      // entries not yet taken or freed by an issue
    output logic             o_head_vld,
    output logic [WIDTH-1:0] o_head,
    input  logic             i_issue      // only while o_head_vld
);

  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [CNT_W-1:0] stored_r;
  logic [CNT_W-1:0] free_r;
  logic             read_pending_r;
  logic             head_vld_r;
  logic [WIDTH-1:0] head_r;
  logic [WIDTH-1:0] read_data;
  logic             read_en;

  // The take of a caller often comes late in the cycle, so it only picks one of two counts.
  logic [CNT_W-1:0] free_same;
  logic [CNT_W-1:0] free_less;

  assign free_same = free_r + CNT_W'(i_issue);
  assign free_less = free_r - CNT_W'(!i_issue);

  // The head is refilled in the cycle it is issued, so a full queue can issue every cycle.
  assign read_en   = stored_r != '0 && !read_pending_r && (!head_vld_r || i_issue);

  chb_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_take),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(i_data),
      .i_rd_en  (read_en),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(read_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r       <= '0;
      rd_ptr_r       <= '0;
      stored_r       <= '0;
      free_r         <= CNT_W'(DEPTH);
      read_pending_r <= 1'b0;
      head_vld_r     <= 1'b0;
    end else begin
      if (i_take) wr_ptr_r <= wr_ptr_r == PTR_W'(DEPTH - 1) ? '0 : wr_ptr_r + 1'b1;
      if (read_en) rd_ptr_r <= rd_ptr_r == PTR_W'(DEPTH - 1) ? '0 : rd_ptr_r + 1'b1;
      stored_r       <= stored_r + CNT_W'(i_take) - CNT_W'(read_en);
      free_r         <= i_take ? free_less : free_same;
      read_pending_r <= read_en;
      if (read_pending_r) head_vld_r <= 1'b1;
      else if (i_issue) head_vld_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_pending_r) head_r <= read_data;
  end

  assign o_free     = free_r;
  assign o_head_vld = head_vld_r;
  assign o_head     = head_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // A reference queue of sequence numbers follows the entries, so that every issued head is the
  // oldest entry not yet issued and none is lost or issued twice.
  localparam int SEQ_W = CNT_W + 1;
  logic [SEQ_W-1:0] seq_ram_r   [DEPTH];
  logic [SEQ_W-1:0] seq_taken_r;
  logic [SEQ_W-1:0] seq_issued_r;
  logic [SEQ_W-1:0] seq_read_r;
  logic [SEQ_W-1:0] seq_head_r;
  logic [WIDTH-1:0] data_ram_r  [DEPTH];
  logic [WIDTH-1:0] data_read_r;
  logic [WIDTH-1:0] data_head_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_taken_r  <= '0;
      seq_issued_r <= '0;
    end else begin
      seq_taken_r  <= seq_taken_r + SEQ_W'(i_take);
      seq_issued_r <= seq_issued_r + SEQ_W'(i_issue);
    end
    if (i_take) begin
      seq_ram_r[wr_ptr_r]  <= seq_taken_r;
      data_ram_r[wr_ptr_r] <= i_data;
    end
    if (read_en) begin
      seq_read_r  <= seq_ram_r[rd_ptr_r];
      data_read_r <= data_ram_r[rd_ptr_r];
    end
    if (read_pending_r) begin
      seq_head_r  <= seq_read_r;
      data_head_r <= data_read_r;
    end
  end

  take_with_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> free_r != '0);

  issue_with_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> head_vld_r);

  free_count_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(free_r) + 32'(stored_r) + 32'(read_pending_r) + 32'(head_vld_r) == DEPTH);

  issued_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> seq_head_r == seq_issued_r);

  issued_intact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> head_r == data_head_r);

  head_refilled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stored_r != '0 && !head_vld_r && !read_pending_r |=> read_pending_r);
`endif

endmodule
