// Gray-pointer FIFO between two asynchronous clock domains, read side first-word-fall-through.
module chb_async_fifo #(
    parameter int WIDTH  = 32,
    parameter int ADDR_W = 4
) (
    input  logic             i_wr_clk,
    input  logic             i_wr_rst_n,
    input  logic             i_wr_valid,
    output logic             o_wr_ready,
    input  logic [WIDTH-1:0] i_wr_data,
    output logic [ ADDR_W:0] o_wr_level,
    input  logic             i_rd_clk,
    input  logic             i_rd_rst_n,
    output logic             o_rd_valid,
    input  logic             i_rd_ready,
    output logic [WIDTH-1:0] o_rd_data
);

  // Each side's reset clears only its own pointer, so both sides must be held in reset together
  // before the FIFO is used again.

  localparam int DEPTH = 1 << ADDR_W;
  localparam int PTR_W = ADDR_W + 1;
  localparam logic [PTR_W-1:0] FULL_LEVEL = PTR_W'(DEPTH);
  localparam logic [PTR_W-1:0] FULL_MASK = PTR_W'(2'b11) << (PTR_W - 2);

  function automatic logic [PTR_W-1:0] binary_to_gray(input logic [PTR_W-1:0] binary);
    return binary ^ (binary >> 1);
  endfunction

  function automatic logic [PTR_W-1:0] gray_to_binary(input logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] binary;
    binary[PTR_W-1] = gray[PTR_W-1];
    for (int bit_index = PTR_W - 2; bit_index >= 0; bit_index--) begin
      binary[bit_index] = binary[bit_index+1] ^ gray[bit_index];
    end
    return binary;
  endfunction

  logic [WIDTH-1:0] mem_r         [DEPTH];

  // WRITE SIDE
  logic             wr_active_r;
  logic [PTR_W-1:0] wr_binary_r;
  logic [PTR_W-1:0] wr_binary_nxt;
  logic [PTR_W-1:0] wr_gray_r;
  logic [PTR_W-1:0] rd_gray_in_wr;
  logic [PTR_W-1:0] wr_level_r;
  logic             wr_full;
  logic             wr_push;

  assign wr_full       = (wr_gray_r ^ rd_gray_in_wr) == FULL_MASK;
  assign o_wr_ready    = wr_active_r && !wr_full;
  assign wr_push       = i_wr_valid && o_wr_ready;
  assign wr_binary_nxt = wr_binary_r + PTR_W'(wr_push);

  always_ff @(posedge i_wr_clk) begin
    if (!i_wr_rst_n) begin
      wr_active_r <= 1'b0;
      wr_binary_r <= '0;
      wr_gray_r   <= '0;
      wr_level_r  <= '0;
    end else begin
      wr_active_r <= 1'b1;
      wr_binary_r <= wr_binary_nxt;
      wr_gray_r   <= binary_to_gray(wr_binary_nxt);
      wr_level_r  <= wr_binary_nxt - gray_to_binary(rd_gray_in_wr);
    end
  end

  // One register per entry, so that synthesis keeps the storage in flops at any size.
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    always_ff @(posedge i_wr_clk) begin
      if (wr_push && wr_binary_r[ADDR_W-1:0] == ADDR_W'(entry)) begin
        mem_r[entry] <= i_wr_data;
      end
    end
  end

  assign o_wr_level = wr_level_r;

  // POINTER CROSSINGS
  logic [PTR_W-1:0] rd_gray_r;
  logic [PTR_W-1:0] wr_gray_in_rd;

  for (genvar bit_index = 0; bit_index < PTR_W; bit_index++) begin : g_sync
    chb_sync_bit u_sync_rd_pointer (
        .i_clk  (i_wr_clk),
        .i_rst_n(i_wr_rst_n),
        .i_d    (rd_gray_r[bit_index]),
        .o_q    (rd_gray_in_wr[bit_index])
    );

    chb_sync_bit u_sync_wr_pointer (
        .i_clk  (i_rd_clk),
        .i_rst_n(i_rd_rst_n),
        .i_d    (wr_gray_r[bit_index]),
        .o_q    (wr_gray_in_rd[bit_index])
    );
  end

  // READ SIDE
  logic [PTR_W-1:0] rd_binary_r;
  logic [PTR_W-1:0] rd_binary_nxt;
  logic             rd_empty;
  logic             rd_pop;

  assign rd_empty      = rd_gray_r == wr_gray_in_rd;
  assign o_rd_valid    = !rd_empty;
  assign rd_pop        = o_rd_valid && i_rd_ready;
  assign rd_binary_nxt = rd_binary_r + PTR_W'(rd_pop);

  always_ff @(posedge i_rd_clk) begin
    if (!i_rd_rst_n) begin
      rd_binary_r <= '0;
      rd_gray_r   <= '0;
    end else begin
      rd_binary_r <= rd_binary_nxt;
      rd_gray_r   <= binary_to_gray(rd_binary_nxt);
    end
  end

  assign o_rd_data = mem_r[rd_binary_r[ADDR_W-1:0]];

  // ASSERTIONS
  if (ADDR_W < 1) begin : g_addr_check
    $error("chb_async_fifo needs ADDR_W of at least one");
  end

  wr_no_push_when_full :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n) wr_push |-> !wr_full);

  // The pointers are compared with their value one cycle back, so the first cycle after a reset
  // is left out, where that value may be from before the reset took hold.
  wr_gray_one_bit :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n) $past(
      i_wr_rst_n
  ) |-> $onehot0(
      wr_gray_r ^ $past(wr_gray_r)
  ));

  rd_no_pop_when_empty :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n) rd_pop |-> !rd_empty);

  rd_gray_one_bit :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n) $past(
      i_rd_rst_n
  ) |-> $onehot0(
      rd_gray_r ^ $past(rd_gray_r)
  ));

  // A reset of one side makes its pointer jump in the other side's view, so these two hold only
  // while neither side is in reset.
  wr_level_in_range :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n || !i_rd_rst_n)
      wr_level_r <= FULL_LEVEL);

  rd_valid_held :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n || !i_wr_rst_n)
      o_rd_valid && !i_rd_ready |=> o_rd_valid && $stable(
      o_rd_data
  ));

  rd_valid_known :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n) !$isunknown(o_rd_valid));

endmodule
