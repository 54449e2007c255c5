`timescale 1ns / 1ps

module tb;

  localparam int DEPTH = 64;
  localparam int WIDTH = 16;
  localparam int CNT_W = $clog2(DEPTH) + 1;
  localparam int CYCLES = 200_000;
  localparam longint SEED = 64'h5EED_100B_0000_0001;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  logic i_take = 1'b0;
  logic [WIDTH-1:0] i_data = '0;
  logic [CNT_W-1:0] o_free;
  logic o_head_vld;
  logic [WIDTH-1:0] o_head;
  logic i_issue = 1'b0;

  always #1.25 i_clk = !i_clk;

  chb_ram_queue #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_take    (i_take),
      .i_data    (i_data),
      .o_free    (o_free),
      .o_head_vld(o_head_vld),
      .o_head    (o_head),
      .i_issue   (i_issue)
  );

  // RANDOM SOURCE
  longint unsigned rng_state = SEED;

  function automatic longint unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int unsigned pick(input int unsigned range);
    return int'(next_random() % longint'(range));
  endfunction

  // STIMULUS AND SCOREBOARD
  // Phases of heavy and light issue fill the queue to the brim and drain it. A dump is offered
  // only while the free count shows room, as the dump credit does.
  logic [WIDTH-1:0] expected[$];
  int errors = 0;
  int issued = 0;
  int full_seen = 0;

  initial begin
    int issue_pct;
    repeat (4) @(posedge i_clk);
    i_rst_n <= 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 5000 == 0) issue_pct = pick(100);
      @(negedge i_clk);
      if (i_rst_n && 32'(o_free) != DEPTH - expected.size() && errors++ < 8)
        $display("cycle %0d: free count %0d with %0d dumps held", cycle, o_free, expected.size());
      if (i_rst_n && o_free == '0) full_seen++;
      i_take  = pick(100) < 60 && o_free != '0;
      i_data  = WIDTH'(next_random());
      i_issue = o_head_vld && pick(100) < issue_pct;
      if (cycle % 40_000 == 39_999) begin
        i_rst_n = 1'b0;
        i_take  = 1'b0;
        i_issue = 1'b0;
        expected.delete();
      end else begin
        i_rst_n = 1'b1;
      end
      if (i_issue) begin
        if (expected.size() == 0 || o_head != expected[0]) begin
          if (errors++ < 8)
            $display(
                "issue %0d: head 0x%04x, expected 0x%04x",
                issued,
                o_head,
                expected.size() ? expected[0] : '0
            );
        end
        if (expected.size() != 0) void'(expected.pop_front());
        issued++;
      end
      if (i_take) expected.push_back(i_data);
    end
    $display("%0d dumps issued, full in %0d cycles, %0d errors", issued, full_seen, errors);
    if (errors == 0 && full_seen > 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
