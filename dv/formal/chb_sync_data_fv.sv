// Formal wrapper of the handshake synchronizer that follows every transfer across.
module chb_sync_data_fv #(
    parameter int WIDTH  = 2,
    parameter int STAGES = 2
) (
    input logic             i_src_clk,
    input logic             i_dst_clk,
    input logic             i_valid,
    input logic [WIDTH-1:0] i_data,
    input logic             i_pick
);

  // RESET
  // Each side is held in reset for its first two edges and runs once both have had them, so no
  // side leaves reset from an unknown state. A later reset of both sides together leads back to
  // a state this start covers, so it is not modelled.
  logic [1:0] src_reset_edges_r = '0;
  logic [1:0] dst_reset_edges_r = '0;
  logic       rst_n;

  always_ff @(posedge i_src_clk) src_reset_edges_r <= {src_reset_edges_r[0], 1'b1};
  always_ff @(posedge i_dst_clk) dst_reset_edges_r <= {dst_reset_edges_r[0], 1'b1};

  assign rst_n = src_reset_edges_r[1] && dst_reset_edges_r[1];

  // UNIT
  logic             busy;
  logic             dst_valid;
  logic [WIDTH-1:0] dst_data;

  // The proof script elaborates the unit at this size, where parameters cannot be passed.
`ifdef CHB_FV_ELABORATED
  chb_sync_data u_sync (
      .i_src_clk  (i_src_clk),
      .i_src_rst_n(rst_n),
      .i_valid    (i_valid),
      .i_data     (i_data),
      .o_busy     (busy),
      .i_dst_clk  (i_dst_clk),
      .i_dst_rst_n(rst_n),
      .o_valid    (dst_valid),
      .o_data     (dst_data)
  );
`else
  chb_sync_data #(
      .WIDTH (WIDTH),
      .STAGES(STAGES)
  ) u_sync (
      .i_src_clk  (i_src_clk),
      .i_src_rst_n(rst_n),
      .i_valid    (i_valid),
      .i_data     (i_data),
      .o_busy     (busy),
      .i_dst_clk  (i_dst_clk),
      .i_dst_rst_n(rst_n),
      .o_valid    (dst_valid),
      .o_data     (dst_data)
  );
`endif

  // TRANSFERS IN FLIGHT
  // A transfer counts as delivered from the cycle it shows at the output, and every destination
  // edge that sees it adds one.
  logic       accept;
  logic [1:0] src_count_r;
  logic [1:0] dst_count_r;
  logic [1:0] in_flight;

  assign accept    = i_valid && !busy;
  assign in_flight = src_count_r - dst_count_r - 2'(dst_valid);

  always_ff @(posedge i_src_clk) begin
    if (!rst_n) begin
      src_count_r <= '0;
    end else if (accept) begin
      src_count_r <= src_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_dst_clk) begin
    if (!rst_n) begin
      dst_count_r <= '0;
    end else if (dst_valid) begin
      dst_count_r <= dst_count_r + 1'b1;
    end
  end

  // TRACKED TRANSFER
  // Any one accepted transfer may be picked, and the output that delivers it must carry its data.
  logic             picked_r;
  logic [      1:0] pick_index_r;
  logic [WIDTH-1:0] pick_data_r;
  logic             pick_read_r;
  logic             pick_due;

  always_ff @(posedge i_src_clk) begin
    if (!rst_n) begin
      picked_r <= 1'b0;
    end else if (accept && i_pick && !picked_r) begin
      picked_r     <= 1'b1;
      pick_index_r <= src_count_r;
      pick_data_r  <= i_data;
    end
  end

  assign pick_due = picked_r && !pick_read_r && dst_count_r == pick_index_r;

  always_ff @(posedge i_dst_clk) begin
    if (!rst_n) begin
      pick_read_r <= 1'b0;
    end else if (dst_valid && pick_due) begin
      pick_read_r <= 1'b1;
    end
  end

  // WAIT
  // Destination edges until the transfer in flight shows. An edge that sees one transfer at the
  // output is the first for the next.
  logic [2:0] dst_wait_r;

  always_ff @(posedge i_dst_clk) begin
    if (!rst_n || in_flight == '0) begin
      dst_wait_r <= '0;
    end else if (dst_valid) begin
      dst_wait_r <= 3'd1;
    end else if (dst_wait_r != 3'd7) begin
      dst_wait_r <= dst_wait_r + 1'b1;
    end
  end

  // ASSERTIONS
  src_one_in_flight :
  assert property (@(posedge i_src_clk) !rst_n || in_flight <= 2'd1);

  dst_one_in_flight :
  assert property (@(posedge i_dst_clk) !rst_n || in_flight <= 2'd1);

  dst_data_matches :
  assert property (@(posedge i_dst_clk) !(rst_n && dst_valid && pick_due) || dst_data == pick_data_r);

  dst_valid_within_sync :
  assert property (@(posedge i_dst_clk) !rst_n || dst_wait_r <= 3'(STAGES + 1));

endmodule
