module tb;

  localparam int NUM_LANES = 3;
  localparam int WIDTH = 32;
  localparam int TRANSFERS_PER_PHASE = 1500;
  localparam int WATCHDOG_CYCLES = 4000;

  // Half periods in ns: sample clock into core clock, the reverse, and two close rates.
  localparam real WR_HALF_PERIOD[NUM_LANES] = '{7.635, 1.25, 1.25};
  localparam real RD_HALF_PERIOD[NUM_LANES] = '{1.25, 7.635, 1.45};
  localparam real WR_START[NUM_LANES] = '{3.1, 0.7, 0.2};
  localparam real RD_START[NUM_LANES] = '{0.4, 5.3, 1.9};
  localparam int LANE_ADDR_W[NUM_LANES] = '{4, 2, 1};

  int errors = 0;
  logic [NUM_LANES-1:0] lane_done = '0;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    localparam int ADDR_W = LANE_ADDR_W[lane];
    localparam int DEPTH = 1 << ADDR_W;

    logic             wr_clk = 1'b0;
    logic             rd_clk = 1'b0;
    logic             wr_rst_n = 1'b0;
    logic             rd_rst_n = 1'b0;
    logic             wr_valid;
    logic             wr_ready;
    logic [WIDTH-1:0] wr_data;
    logic [ ADDR_W:0] wr_level;
    logic             rd_valid;
    logic             rd_ready;
    logic [WIDTH-1:0] rd_data;

    logic [WIDTH-1:0] scoreboard          [$];
    int               wr_percent = 0;
    int               rd_percent = 0;
    bit               broken = 1'b1;
    bit               wr_first = 1'b0;
    bit               rd_first = 1'b0;
    int               wr_reset_cycles = 0;
    int               rd_reset_cycles = 0;
    int               reads = 0;
    int               idle_cycles = 0;
    bit               saw_full = 1'b0;
    bit               saw_empty = 1'b0;

    chb_async_fifo #(
        .WIDTH (WIDTH),
        .ADDR_W(ADDR_W)
    ) u_dut (
        .i_wr_clk  (wr_clk),
        .i_wr_rst_n(wr_rst_n),
        .i_wr_valid(wr_valid),
        .o_wr_ready(wr_ready),
        .i_wr_data (wr_data),
        .o_wr_level(wr_level),
        .i_rd_clk  (rd_clk),
        .i_rd_rst_n(rd_rst_n),
        .o_rd_valid(rd_valid),
        .i_rd_ready(rd_ready),
        .o_rd_data (rd_data)
    );

    // CLOCKS
    initial begin
      #(WR_START[lane]);
      forever #(WR_HALF_PERIOD[lane]) wr_clk = !wr_clk;
    end

    initial begin
      #(RD_START[lane]);
      forever #(RD_HALF_PERIOD[lane]) rd_clk = !rd_clk;
    end

    // WRITER
    always @(posedge wr_clk) begin
      if (!wr_rst_n) begin
        wr_reset_cycles++;
        if (wr_reset_cycles > 1 && wr_ready !== 1'b0) begin
          report_error(lane, "write side ready while in reset");
        end
        wr_valid <= 1'b0;
        wr_first <= 1'b1;
      end else begin
        wr_reset_cycles = 0;
        if (wr_valid && wr_ready) begin
          scoreboard.push_back(wr_data);
        end
        if (wr_first && wr_valid && !wr_ready) begin
          report_error(lane, "first write after reset not taken");
        end
        if (wr_valid && !wr_ready && !broken) begin
          saw_full = 1'b1;
        end
        if (!broken && wr_level > (ADDR_W + 1)'(DEPTH)) begin
          report_error(lane, "write level past the depth");
        end

        if (!wr_valid || wr_ready) begin
          wr_first <= 1'b0;
          if (wr_first || $urandom_range(99) < wr_percent) begin
            wr_valid <= 1'b1;
            wr_data  <= $urandom;
          end else begin
            wr_valid <= 1'b0;
          end
        end
      end
    end

    // READER
    always @(posedge rd_clk) begin
      if (!rd_rst_n) begin
        rd_reset_cycles++;
        if (rd_reset_cycles > 1 && rd_valid !== 1'b0) begin
          report_error(lane, "read side valid while in reset");
        end
        rd_ready <= 1'b0;
        rd_first <= 1'b1;
      end else begin
        rd_reset_cycles = 0;
        if (rd_valid && rd_ready) begin
          if (scoreboard.size() == 0) begin
            report_error(lane, "read with nothing written");
          end else if (rd_data !== scoreboard[0]) begin
            report_error(lane, $sformatf("read %h, expected %h", rd_data, scoreboard[0]));
            void'(scoreboard.pop_front());
          end else begin
            void'(scoreboard.pop_front());
          end
          reads++;
          idle_cycles = 0;
        end else if (scoreboard.size() != 0 && rd_percent != 0 && !broken) begin
          idle_cycles++;
          if (idle_cycles == WATCHDOG_CYCLES) begin
            report_error(lane, "no read for the watchdog period");
          end
        end
        if (!rd_valid && !broken && scoreboard.size() == 0) begin
          saw_empty = 1'b1;
        end

        rd_first <= 1'b0;
        rd_ready <= !broken && (rd_first || $urandom_range(99) < rd_percent);
      end
    end

    // SEQUENCE
    task automatic run_phase(input int wr_chance, input int rd_chance);
      int target;
      target     = reads + TRANSFERS_PER_PHASE;
      wr_percent = wr_chance;
      rd_percent = rd_chance;
      while (reads < target && errors == 0) begin
        @(posedge rd_clk);
      end
    endtask

    // Both sides are held in reset together, as the front end does, so the reader stops and
    // the words left in the FIFO are dropped from the scoreboard.
    task automatic reset_both(input bit write_first, input bit release_write_first);
      broken = 1'b1;
      repeat (2) @(posedge rd_clk);
      if (write_first) begin
        @(posedge wr_clk) wr_rst_n <= 1'b0;
        repeat ($urandom_range(3)) @(posedge rd_clk);
        @(posedge rd_clk) rd_rst_n <= 1'b0;
      end else begin
        @(posedge rd_clk) rd_rst_n <= 1'b0;
        repeat ($urandom_range(3)) @(posedge wr_clk);
        @(posedge wr_clk) wr_rst_n <= 1'b0;
      end

      // Each side sees its reset on at least one clock edge, and the side released first may
      // see it on that one edge alone.
      if (release_write_first) begin
        repeat (1 + $urandom_range(2)) @(posedge rd_clk);
        repeat (1 + $urandom_range(2)) @(posedge wr_clk);
        scoreboard.delete();
        broken = 1'b0;
        wr_rst_n <= 1'b1;
        repeat ($urandom_range(5)) @(posedge rd_clk);
        @(posedge rd_clk) rd_rst_n <= 1'b1;
      end else begin
        repeat (1 + $urandom_range(2)) @(posedge wr_clk);
        repeat (1 + $urandom_range(2)) @(posedge rd_clk);
        scoreboard.delete();
        broken = 1'b0;
        rd_rst_n <= 1'b1;
        repeat ($urandom_range(5)) @(posedge wr_clk);
        @(posedge wr_clk) wr_rst_n <= 1'b1;
      end
    endtask

    initial begin
      wr_valid = 1'b0;
      wr_data  = '0;
      rd_ready = 1'b0;
      repeat (3) @(posedge wr_clk);
      reset_both(1'b1, lane[0]);

      run_phase(95, 5);
      reset_both(1'b1, 1'b0);
      run_phase(30, 90);
      reset_both(1'b0, 1'b1);
      run_phase(60, 60);

      // DRAIN
      wr_percent = 0;
      rd_percent = 100;
      while (scoreboard.size() != 0 && errors == 0) begin
        @(posedge rd_clk);
      end
      repeat (8) @(posedge wr_clk);
      if (wr_level != '0) begin
        report_error(lane, "write level not back to zero");
      end
      if (!saw_full || !saw_empty) begin
        report_error(lane, "traffic never filled or never emptied the FIFO");
      end
      $display("lane %0d: %0d words read by %t", lane, reads, $time);
      lane_done[lane] = 1'b1;
    end
  end

  function automatic void report_error(input int lane, input string message);
    errors++;
    $display("ERROR lane %0d at %t: %s", lane, $time, message);
  endfunction

  // END OF TEST
  initial begin
    $timeformat(-9, 0, " ns", 0);
    fork
      wait (lane_done == '1 || errors != 0);
      #2ms;
    join_any
    disable fork;
    if (lane_done != '1 && errors == 0) begin
      $display("ERROR: timeout with lanes %b done", lane_done);
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
