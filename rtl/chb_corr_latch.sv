// Measurement latch pipeline of the correlator, held until the ring response of its block.
module chb_corr_latch
  import chb_pkg::*;
#(
    parameter int STAGES = 3  // count stage to ring response
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // Count stage
    input  logic                        i_vld,
    input  logic                        i_slot,
    input  chan_t                       i_chan,
    input  stream_t                     i_stream,
    input  gen_t                        i_gen,
    input  code_ph_t                    i_code_phase,
    input  logic                        i_after_epoch,  // the epoch lane is at or before the latch
    input  logic     [      KCNT_W-1:0] i_kcnt,
    input  logic     [      KCNT_W-1:0] i_kcnt_inc,
    input  logic     [       SEC_W-1:0] i_sec_idx,
    input  logic     [       SEC_W-1:0] i_sec_inc,
    input  logic     [CYC_W+CARR_W-1:0] i_carr,
    // Ring response stage
    input  logic                        i_dead,
    output logic                        o_latch_vld,
    output latch_t                      o_latch
);

  logic   latch_vld_r[1:STAGES];
  latch_t latch_r    [1:STAGES];
  logic   out_vld_r;
  latch_t out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      latch_vld_r[1] <= 1'b0;
    end else begin
      latch_vld_r[1] <= i_vld;
    end
    latch_r[1].valid       <= 1'b1;
    latch_r[1].slot        <= i_slot;
    latch_r[1].chan        <= i_chan;
    latch_r[1].stream      <= i_stream;
    latch_r[1].gen         <= i_gen;
    latch_r[1].code_phase  <= i_code_phase;
    latch_r[1].kcnt        <= i_after_epoch ? i_kcnt_inc : i_kcnt;
    latch_r[1].sec_idx     <= i_after_epoch ? i_sec_inc : i_sec_idx;
    latch_r[1].carr_cycles <= i_carr[CYC_W+CARR_W-1:CARR_W];
    latch_r[1].carr_frac   <= i_carr[CARR_W-1:0];
    for (int stage = 2; stage <= STAGES; stage++) begin
      if (!i_rst_n) begin
        latch_vld_r[stage] <= 1'b0;
      end else begin
        latch_vld_r[stage] <= latch_vld_r[stage-1];
      end
      latch_r[stage] <= latch_r[stage-1];
    end
  end

  // A block lost to an overrun, and every later block of its run, still sends its latch so that
  // the scheduler's count holds, but with the valid bit clear.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_vld_r <= 1'b0;
    end else begin
      out_vld_r <= latch_vld_r[STAGES];
    end
    out_r       <= latch_r[STAGES];
    out_r.valid <= !i_dead;
  end

  assign o_latch_vld = out_vld_r;
  assign o_latch     = out_r;

endmodule
