// Wide adder pipelined over short chunks, lowest chunk first.
module chb_det_add #(
    parameter  int W     = 80,
    parameter  int CHUNK = 20,
    localparam int STEPS = (W + CHUNK - 1) / CHUNK
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_vld,
    input  logic [W-1:0] i_a,
    input  logic [W-1:0] i_b,
    input  logic         i_carry,
    output logic         o_vld,    // STEPS + 1 cycles after i_vld
    output logic [W-1:0] o_sum,
    output logic         o_carry
);

  localparam int PAD_W = STEPS * CHUNK;

  logic [STEPS:0] vld_r;
  logic [PAD_W-1:0] a_r[STEPS+1];
  logic [PAD_W-1:0] b_r[STEPS+1];
  logic [PAD_W-1:0] sum_r[STEPS+1];
  logic [STEPS:0] carry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vld_r <= '0;
    end else begin
      vld_r <= {vld_r[STEPS-1:0], i_vld};
    end
  end

  // INPUT
  always_ff @(posedge i_clk) begin
    a_r[0]     <= PAD_W'(i_a);
    b_r[0]     <= PAD_W'(i_b);
    sum_r[0]   <= '0;
    carry_r[0] <= i_carry;
  end

  // ONE CHUNK A STAGE
  for (genvar step = 1; step <= STEPS; step++) begin : g_step
    localparam int LOW = (step - 1) * CHUNK;
    logic [CHUNK:0] chunk;

    assign chunk = (CHUNK + 1)'(a_r[step-1][LOW+:CHUNK]) + (CHUNK + 1)'(b_r[step-1][LOW+:CHUNK])
        + (CHUNK + 1)'(carry_r[step-1]);

    always_ff @(posedge i_clk) begin
      a_r[step]               <= a_r[step-1];
      b_r[step]               <= b_r[step-1];
      sum_r[step]             <= sum_r[step-1];
      sum_r[step][LOW+:CHUNK] <= chunk[CHUNK-1:0];
      carry_r[step]           <= chunk[CHUNK];
    end
  end

  assign o_vld = vld_r[STEPS];

  // The carry out of the padded width is that of W when the operands are padded with zeros.
  if (PAD_W == W) begin : g_exact
    assign o_sum   = sum_r[STEPS];
    assign o_carry = carry_r[STEPS];
  end else begin : g_padded
    assign o_sum   = sum_r[STEPS][W-1:0];
    assign o_carry = sum_r[STEPS][W];
    logic unused_pad;
    assign unused_pad = ^{carry_r[STEPS], sum_r[STEPS][PAD_W-1:W]};
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_vld));
`endif

endmodule
