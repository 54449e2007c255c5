// Formal wrapper of the toggle synchronizer that counts pulses on both sides.
module chb_sync_pulse_fv #(
    parameter int STAGES = 2
) (
    input logic i_src_clk,
    input logic i_dst_clk,
    input logic i_pulse
);

  localparam logic [1:0] WAIT_MAX = 2'd3;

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
  // Pulses are offered only while the source is not busy, which is the spacing the unit needs.
  logic pulse;
  logic busy;
  logic dst_pulse;

  assign pulse = i_pulse && !busy;

  // The proof script elaborates the unit at this size, where parameters cannot be passed.
`ifdef CHB_FV_ELABORATED
  chb_sync_pulse u_sync (
      .i_src_clk  (i_src_clk),
      .i_src_rst_n(rst_n),
      .i_pulse    (pulse),
      .o_busy     (busy),
      .i_dst_clk  (i_dst_clk),
      .i_dst_rst_n(rst_n),
      .o_pulse    (dst_pulse)
  );
`else
  chb_sync_pulse #(
      .STAGES(STAGES)
  ) u_sync (
      .i_src_clk  (i_src_clk),
      .i_src_rst_n(rst_n),
      .i_pulse    (pulse),
      .o_busy     (busy),
      .i_dst_clk  (i_dst_clk),
      .i_dst_rst_n(rst_n),
      .o_pulse    (dst_pulse)
  );
`endif

  // PULSES IN FLIGHT
  // A pulse counts as delivered from the cycle it shows at the output, and every destination
  // edge that sees it high adds one.
  logic [1:0] src_count_r;
  logic [1:0] dst_count_r;
  logic [1:0] in_flight;

  assign in_flight = src_count_r - dst_count_r - 2'(dst_pulse);

  always_ff @(posedge i_src_clk) begin
    if (!rst_n) begin
      src_count_r <= '0;
    end else if (pulse) begin
      src_count_r <= src_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_dst_clk) begin
    if (!rst_n) begin
      dst_count_r <= '0;
    end else if (dst_pulse) begin
      dst_count_r <= dst_count_r + 1'b1;
    end
  end

  // WAITS
  // Destination edges until the pulse in flight shows, and source edges until the source is free
  // again once it has. An edge that sees one pulse at the output is the first for the next.
  logic [2:0] dst_wait_r;
  logic [1:0] src_wait_r;

  always_ff @(posedge i_dst_clk) begin
    if (!rst_n || in_flight == '0) begin
      dst_wait_r <= '0;
    end else if (dst_pulse) begin
      dst_wait_r <= 3'd1;
    end else if (dst_wait_r != 3'(WAIT_MAX) + 3'd1) begin
      dst_wait_r <= dst_wait_r + 1'b1;
    end
  end

  always_ff @(posedge i_src_clk) begin
    if (!rst_n || !busy || in_flight != '0) begin
      src_wait_r <= '0;
    end else if (src_wait_r != WAIT_MAX) begin
      src_wait_r <= src_wait_r + 1'b1;
    end
  end

  // ASSERTIONS
  src_one_in_flight :
  assert property (@(posedge i_src_clk) !rst_n || in_flight <= 2'd1);

  dst_one_in_flight :
  assert property (@(posedge i_dst_clk) !rst_n || in_flight <= 2'd1);

  dst_pulse_within_sync :
  assert property (@(posedge i_dst_clk) !rst_n || dst_wait_r <= 3'(STAGES + 1));

  src_free_within_sync :
  assert property (@(posedge i_src_clk) !rst_n || src_wait_r <= 2'(STAGES));

endmodule
