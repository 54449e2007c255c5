// Latch-based clock gate, the only latch in the design.
module chb_clock_gate (
    input  logic i_clk,
    input  logic i_en,
    input  logic i_test_en,
    output logic o_clk
);

`ifdef CHB_ASAP7_MACROS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (i_clk),
      .ENA (i_en),
      .SE  (i_test_en),
      .GCLK(o_clk)
  );
`else
  logic enable_latch;

  always_latch begin
    if (!i_clk) begin
      enable_latch = i_en || i_test_en;
    end
  end

  assign o_clk = i_clk && enable_latch;
`endif

endmodule
