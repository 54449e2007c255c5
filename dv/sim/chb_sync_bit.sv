// Simulation model of the synchronizer flop chain that lets some changes resolve a cycle late.
module chb_sync_bit #(
    parameter int STAGES      = 2,
    parameter bit RESET_VALUE = 1'b0
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_d,
    output logic o_q
);

  // With the jitter on (CHB_SYNC_JITTER defined, or +chb_sync_jitter at run time), each change
  // reaches o_q after STAGES or STAGES + 1 destination cycles, chosen at random from the run's
  // seed. The choice is only redrawn while no change waits at the output, so changes keep their
  // order and no pulse is lost or merged. With the jitter off the model is the flop chain of
  // rtl/common/chb_sync_bit.sv.

  logic [STAGES:0] stage_r;
  logic            late_r;
  bit              jitter;

  initial begin
    jitter = $test$plusargs("chb_sync_jitter");
`ifdef CHB_SYNC_JITTER
    jitter = 1'b1;
`endif
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= {(STAGES + 1) {RESET_VALUE}};
      late_r  <= 1'b0;
    end else begin
      stage_r <= {stage_r[STAGES-1:0], i_d};
      if (stage_r[STAGES] == stage_r[STAGES-1]) begin
        late_r <= jitter && $urandom_range(1) == 1;
      end
    end
  end

  assign o_q = late_r ? stage_r[STAGES] : stage_r[STAGES-1];

  // ASSERTIONS
  if (STAGES < 2) begin : g_stages_check
    $error("chb_sync_bit needs at least two stages");
  end

  late_only_when_on :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) late_r |-> jitter);

endmodule
