// Formal wrapper of the gray-pointer FIFO that follows every entry from write to read.
module chb_async_fifo_fv #(
    parameter  int IDX_W      = 2,
    parameter  int WORD_W     = 1,
    parameter  int MAIN_WORDS = 2,
    parameter  int WIDE_WORDS = 2,
    parameter  int ADDR_W     = 2,
    localparam int WIDTH      = IDX_W + (MAIN_WORDS + WIDE_WORDS) * WORD_W
) (
    input logic             i_wr_clk,
    input logic             i_rd_clk,
    input logic             i_wr_valid,
    input logic [WIDTH-1:0] i_wr_data,
    input logic             i_rd_ready,
    input logic             i_pick
);

  localparam int DEPTH = 1 << ADDR_W;
  localparam int PTR_W = ADDR_W + 1;
  localparam int COUNT_W = ADDR_W + 2;
  localparam int SYNC_STAGES = 2;
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);
  localparam logic [1:0] WAIT_MAX = 2'd3;

  // RESET
  // Each side is held in reset for its first two edges and runs once both have had them, so no
  // side leaves reset from an unknown state. A later reset of both sides together leads back to
  // a state this start covers, so it is not modelled.
  logic [1:0] wr_reset_edges_r = '0;
  logic [1:0] rd_reset_edges_r = '0;
  logic       rst_n;

  always_ff @(posedge i_wr_clk) wr_reset_edges_r <= {wr_reset_edges_r[0], 1'b1};
  always_ff @(posedge i_rd_clk) rd_reset_edges_r <= {rd_reset_edges_r[0], 1'b1};

  assign rst_n = wr_reset_edges_r[1] && rd_reset_edges_r[1];

  // ENTRY DATA
  // Only the tracked entry carries data, and every other entry is zero. The FIFO never reads its
  // data and moves every bit alike, so a lost, repeated or reordered entry still puts zeros
  // where a nonzero tracked entry is due.
  logic             picked_r;
  logic [WIDTH-1:0] wr_data;

  assign wr_data = i_pick && !picked_r ? i_wr_data : '0;

  // UNIT
  logic             wr_ready;
  logic [ ADDR_W:0] wr_level;
  logic             rd_valid;
  logic [WIDTH-1:0] rd_data;
  logic [PTR_W-1:0] wr_gray;
  logic [PTR_W-1:0] rd_gray;

`ifdef CHB_FV_EXPOSED
  // The proof script elaborates the unit at this size and brings the pointers out as ports.
  chb_async_fifo u_fifo (
      .i_wr_clk  (i_wr_clk),
      .i_wr_rst_n(rst_n),
      .i_wr_valid(i_wr_valid),
      .o_wr_ready(wr_ready),
      .i_wr_data (wr_data),
      .o_wr_level(wr_level),
      .i_rd_clk  (i_rd_clk),
      .i_rd_rst_n(rst_n),
      .o_rd_valid(rd_valid),
      .i_rd_ready(i_rd_ready),
      .o_rd_data (rd_data),
      .wr_gray_r (wr_gray),
      .rd_gray_r (rd_gray)
  );
`else
  chb_async_fifo #(
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_fifo (
      .i_wr_clk  (i_wr_clk),
      .i_wr_rst_n(rst_n),
      .i_wr_valid(i_wr_valid),
      .o_wr_ready(wr_ready),
      .i_wr_data (wr_data),
      .o_wr_level(wr_level),
      .i_rd_clk  (i_rd_clk),
      .i_rd_rst_n(rst_n),
      .o_rd_valid(rd_valid),
      .i_rd_ready(i_rd_ready),
      .o_rd_data (rd_data)
  );

  assign wr_gray = u_fifo.wr_gray_r;
  assign rd_gray = u_fifo.rd_gray_r;
`endif

  // WORDS IN FLIGHT
  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] wr_count_r;
  logic [COUNT_W-1:0] rd_count_r;
  logic [COUNT_W-1:0] in_flight;

  assign push      = i_wr_valid && wr_ready;
  assign pop       = rd_valid && i_rd_ready;
  assign in_flight = wr_count_r - rd_count_r;

  always_ff @(posedge i_wr_clk) begin
    if (!rst_n) begin
      wr_count_r <= '0;
    end else if (push) begin
      wr_count_r <= wr_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_rd_clk) begin
    if (!rst_n) begin
      rd_count_r <= '0;
    end else if (pop) begin
      rd_count_r <= rd_count_r + 1'b1;
    end
  end

  // TRACKED ENTRY
  // Any one write may be picked. Its read must be the one at the same position in the sequence,
  // so for every position the entries come out in order, once each. An entry is laid out as the
  // front end packs it, the word index above the main words above the wide words.
  logic [COUNT_W-1:0] pick_index_r;
  logic [  WIDTH-1:0] pick_data_r;
  logic               pick_read_r;
  logic               pick_due;

  always_ff @(posedge i_wr_clk) begin
    if (!rst_n) begin
      picked_r <= 1'b0;
    end else if (push && i_pick && !picked_r) begin
      picked_r     <= 1'b1;
      pick_index_r <= wr_count_r;
      pick_data_r  <= wr_data;
    end
  end

  assign pick_due = picked_r && !pick_read_r && rd_count_r == pick_index_r;

  always_ff @(posedge i_rd_clk) begin
    if (!rst_n) begin
      pick_read_r <= 1'b0;
    end else if (pop && pick_due) begin
      pick_read_r <= 1'b1;
    end
  end

  // GRAY STEPS
  logic [PTR_W-1:0] wr_gray_step;
  logic [PTR_W-1:0] rd_gray_step;
  logic [PTR_W-1:0] wr_gray_last_r;
  logic [PTR_W-1:0] rd_gray_last_r;
  logic             wr_gray_last_valid_r;
  logic             rd_gray_last_valid_r;

  assign wr_gray_step = wr_gray ^ wr_gray_last_r;
  assign rd_gray_step = rd_gray ^ rd_gray_last_r;

  always_ff @(posedge i_wr_clk) begin
    wr_gray_last_r       <= wr_gray;
    wr_gray_last_valid_r <= rst_n;
  end

  always_ff @(posedge i_rd_clk) begin
    rd_gray_last_r       <= rd_gray;
    rd_gray_last_valid_r <= rst_n;
  end

  // WAITS
  // Edges of each side's clock while the other side's last step is not yet visible.
  logic [1:0] rd_wait_r;
  logic [1:0] wr_wait_r;

  always_ff @(posedge i_rd_clk) begin
    if (!rst_n || rd_valid || in_flight == '0) begin
      rd_wait_r <= '0;
    end else if (rd_wait_r != WAIT_MAX) begin
      rd_wait_r <= rd_wait_r + 1'b1;
    end
  end

  always_ff @(posedge i_wr_clk) begin
    if (!rst_n || wr_ready || in_flight == FULL) begin
      wr_wait_r <= '0;
    end else if (wr_wait_r != WAIT_MAX) begin
      wr_wait_r <= wr_wait_r + 1'b1;
    end
  end

  // ASSERTIONS
  no_pop_when_empty :
  assert property (@(posedge i_rd_clk) !(rst_n && pop) || in_flight != '0);

  no_push_when_full :
  assert property (@(posedge i_wr_clk) !(rst_n && push) || in_flight != FULL);

  in_flight_in_range :
  assert property (@(posedge i_wr_clk) !rst_n || in_flight <= FULL);

  // The tracked entry is compared whole, so this covers every field.
  entry_in_order :
  assert property (@(posedge i_rd_clk) !(rst_n && pop && pick_due) || rd_data == pick_data_r);

  wr_gray_one_bit :
  assert property (@(posedge i_wr_clk)
      !(rst_n && wr_gray_last_valid_r) || (wr_gray_step & (wr_gray_step - 1'b1)) == '0);

  rd_gray_one_bit :
  assert property (@(posedge i_rd_clk)
      !(rst_n && rd_gray_last_valid_r) || (rd_gray_step & (rd_gray_step - 1'b1)) == '0);

  rd_valid_within_sync :
  assert property (@(posedge i_rd_clk) !rst_n || rd_wait_r <= 2'(SYNC_STAGES));

  wr_ready_within_sync :
  assert property (@(posedge i_wr_clk) !rst_n || wr_wait_r <= 2'(SYNC_STAGES));

endmodule
