// Flop chain that brings one level signal into the i_clk domain.
module chb_sync_bit #(
    parameter int STAGES      = 2,
    parameter bit RESET_VALUE = 1'b0
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_d,
    output logic o_q
);

  logic [STAGES-1:0] stage_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= {STAGES{RESET_VALUE}};
    end else begin
      stage_r <= {stage_r[STAGES-2:0], i_d};
    end
  end

  assign o_q = stage_r[STAGES-1];

  // ASSERTIONS
  if (STAGES < 2) begin : g_stages_check
    $error("chb_sync_bit needs at least two stages");
  end

endmodule
