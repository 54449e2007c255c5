// Formal wrapper of the RAM queue that follows one entry from take to issue.
module chb_ram_queue_fv #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 2
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_take,
    input logic [WIDTH-1:0] i_data,
    input logic             i_issue,
    input logic             i_pick
);

  localparam int CNT_W = $clog2(DEPTH) + 1;
  localparam int TRACK_W = CNT_W + 1;
  localparam int WAIT_W = 3;

  // RESET
  // The first two cycles are a reset, so the unit never leaves reset from an unknown state.
  // Later resets are free.
  logic [1:0] reset_edges_r = '0;
  logic       rst_n;

  always_ff @(posedge i_clk) reset_edges_r <= {reset_edges_r[0], 1'b1};

  assign rst_n = reset_edges_r[1] && i_rst_n;

  // UNIT
  // An entry is offered only while the free count says there is room, as the dump credit of
  // both users does, and only a valid head is issued (the loop engine's issue and the host's
  // last record word).
  logic             take;
  logic             issue;
  logic [CNT_W-1:0] free;
  logic             head_vld;
  logic [WIDTH-1:0] head;

  assign take  = i_take && free != '0;
  assign issue = i_issue && head_vld;

  // The proof script elaborates the unit at this size, where parameters cannot be passed.
`ifdef CHB_FV_ELABORATED
  chb_ram_queue u_queue (
      .i_clk     (i_clk),
      .i_rst_n   (rst_n),
      .i_take    (take),
      .i_data    (i_data),
      .o_free    (free),
      .o_head_vld(head_vld),
      .o_head    (head),
      .i_issue   (issue)
  );
`else
  chb_ram_queue #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_queue (
      .i_clk     (i_clk),
      .i_rst_n   (rst_n),
      .i_take    (take),
      .i_data    (i_data),
      .o_free    (free),
      .o_head_vld(head_vld),
      .o_head    (head),
      .i_issue   (issue)
  );
`endif

  // ENTRIES IN FLIGHT
  logic [TRACK_W-1:0] taken_r;
  logic [TRACK_W-1:0] issued_r;
  logic [TRACK_W-1:0] in_flight;

  assign in_flight = taken_r - issued_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      taken_r  <= '0;
      issued_r <= '0;
    end else begin
      taken_r  <= taken_r + TRACK_W'(take);
      issued_r <= issued_r + TRACK_W'(issue);
    end
  end

  // TRACKED ENTRY
  // Any one entry may be picked. It must be issued at its own place in the sequence, so every
  // entry is issued once, in order and unchanged.
  logic               picked_r;
  logic [TRACK_W-1:0] pick_index_r;
  logic [  WIDTH-1:0] pick_data_r;
  logic               pick_issued_r;
  logic               pick_due;

  assign pick_due = picked_r && !pick_issued_r && issued_r == pick_index_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      picked_r      <= 1'b0;
      pick_issued_r <= 1'b0;
    end else begin
      if (take && i_pick && !picked_r) begin
        picked_r     <= 1'b1;
        pick_index_r <= taken_r;
        pick_data_r  <= i_data;
      end
      if (issue && pick_due) begin
        pick_issued_r <= 1'b1;
      end
    end
  end

  // PROGRESS
  // An entry waiting behind an empty head reaches it within two cycles.
  logic [WAIT_W-1:0] wait_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n || head_vld || in_flight == '0) wait_r <= '0;
    else if (wait_r != '1) wait_r <= wait_r + 1'b1;
  end

  // ASSERTIONS
  free_exact :
  assert property (@(posedge i_clk) !rst_n || TRACK_W'(free) == TRACK_W'(DEPTH) - in_flight);

  head_only_when_stored :
  assert property (@(posedge i_clk) !(rst_n && head_vld) || in_flight != '0);

  entry_in_order :
  assert property (@(posedge i_clk) !(rst_n && issue && pick_due) || head == pick_data_r);

  picked_not_skipped :
  assert property (@(posedge i_clk)
      !(rst_n && picked_r && !pick_issued_r) || TRACK_W'(pick_index_r - issued_r) < in_flight);

  head_within_two :
  assert property (@(posedge i_clk) !rst_n || wait_r <= WAIT_W'(2));

endmodule
