`timescale 1ns / 1ps

// The front end in the default build's parameter set, the same without the interference unit,
// and the minimal build's, side by side.
module tb;

  bit default_passed;
  bit plain_passed;
  bit minimal_passed;

  tb_fe_bench #(
      .NUM_STREAMS(2),
      .HAS_ITF    (1'b1),
      .HAS_WIDE   (1'b1),
      .SEED       (32'h0FE0_2026)
  ) u_default (
      .o_passed(default_passed)
  );

  tb_fe_bench #(
      .NUM_STREAMS(2),
      .HAS_ITF    (1'b0),
      .HAS_WIDE   (1'b1),
      .SEED       (32'h0FE0_2027)
  ) u_plain (
      .o_passed(plain_passed)
  );

  tb_fe_bench #(
      .NUM_STREAMS(1),
      .HAS_ITF    (1'b0),
      .HAS_WIDE   (1'b0),
      .SEED       (32'h0FE0_2028)
  ) u_minimal (
      .o_passed(minimal_passed)
  );

  initial begin
    wait (default_passed && plain_passed && minimal_passed);
    $display("PASS");
    $finish;
  end

endmodule
