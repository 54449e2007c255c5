// Finished updates: arm to the scheduler, outcome, then the loop record.
module chb_loop_out
  import chb_pkg::*;
  import chb_loop_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_vld,
    input  result_t                    i_res,
    input  logic                       i_cut,         // taken before a stop of its channel
    input  logic        [NUM_CHAN-1:0] i_stop,        // break or overrun stop, this cycle
    output logic        [         2:0] o_used,        // entries taken and not yet recorded
    output logic                       o_arm_vld,
    output arm_t                       o_arm,
    input  logic                       i_arm_ready,
    input  arm_result_t                i_arm_result,
    output rec_word_t                  o_rec,
    input  logic                       i_rec_ready,
    output chan_evt_t                  o_refused
);

  localparam int PTR_W = $clog2(OUT_DEPTH);

  result_t entry_r[OUT_DEPTH];
  logic [OUT_DEPTH-1:0] cut_r;
  logic [OUT_DEPTH-1:0] refused_r;
  logic [OUT_DEPTH-1:0] dropped_r;
  logic [PTR_W:0] wr_ptr_r;
  logic [PTR_W:0] arm_ptr_r;
  logic [PTR_W:0] res_ptr_r;
  logic [PTR_W:0] rd_ptr_r;
  logic [1:0] word_r;

  // POINTERS
  // One arm is outstanding at a time, which keeps the judge's outcomes in entry order when an
  // entry is dropped without an arm. The judge rules within a few cycles, far inside the 16
  // cycles between dumps.
  logic arm_take;
  logic rec_pop;
  logic arm_pending;
  logic head_cut;
  logic skip;
  logic [PTR_W-1:0] arm_idx;
  logic [PTR_W-1:0] res_idx;
  logic res_cut;

  assign arm_idx     = arm_ptr_r[PTR_W-1:0];
  assign res_idx     = res_ptr_r[PTR_W-1:0];
  assign arm_pending = arm_ptr_r != wr_ptr_r && res_ptr_r == arm_ptr_r;
  assign head_cut    = cut_r[arm_idx];
  assign res_cut     = cut_r[res_idx] || i_stop[entry_r[res_idx].chan];
  assign o_arm_vld   = arm_pending && !head_cut;
  assign skip        = arm_pending && head_cut;
  assign arm_take    = o_arm_vld && i_arm_ready;
  assign rec_pop     = o_rec.vld && i_rec_ready && word_r == 2'd3;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r  <= '0;
      arm_ptr_r <= '0;
      res_ptr_r <= '0;
      rd_ptr_r  <= '0;
      word_r    <= '0;
    end else begin
      if (i_vld) wr_ptr_r <= wr_ptr_r + 1'b1;
      if (arm_take || skip) arm_ptr_r <= arm_ptr_r + 1'b1;
      if (i_arm_result.vld || skip) res_ptr_r <= res_ptr_r + 1'b1;
      if (rec_pop) rd_ptr_r <= rd_ptr_r + 1'b1;
      if (o_rec.vld && i_rec_ready) word_r <= word_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_vld) entry_r[wr_ptr_r[PTR_W-1:0]] <= i_res;
  end

  // OUTCOMES
  // A refusal of an entry taken before a stop of its channel is reported as dropped.
  logic refused;
  assign refused = i_arm_result.vld && i_arm_result.result != RES_ACCEPTED;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_r     <= '0;
      refused_r <= '0;
      dropped_r <= '0;
    end else begin
      for (int e = 0; e < OUT_DEPTH; e++) begin
        if (i_vld && wr_ptr_r[PTR_W-1:0] == PTR_W'(e)) cut_r[e] <= i_cut || i_stop[i_res.chan];
        else if (i_stop[entry_r[e].chan]) cut_r[e] <= 1'b1;
      end
      if (skip) begin
        refused_r[res_idx] <= 1'b0;
        dropped_r[res_idx] <= 1'b1;
      end else if (i_arm_result.vld) begin
        refused_r[res_idx] <= refused && !res_cut;
        dropped_r[res_idx] <= refused && res_cut;
      end
    end
  end

  assign o_used = 3'(wr_ptr_r - rd_ptr_r);

  // ARM
  result_t arm_entry;
  assign arm_entry = entry_r[arm_ptr_r[PTR_W-1:0]];

  always_comb begin
    o_arm               = '0;
    o_arm.chan          = arm_entry.chan;
    o_arm.op            = OP_UPDATE;
    o_arm.idx           = arm_entry.upd_idx;
    o_arm.upd.carr_rate = arm_entry.carr_rate;
    o_arm.upd.code_rate = arm_entry.code_rate;
    o_arm.gen           = arm_entry.gen;
  end

  assign o_refused.vld  = refused && !res_cut;
  assign o_refused.chan = i_arm_result.chan;

  // RECORD
  result_t rec_entry;
  rec_hdr_t header;
  logic [AXI_DW-1:0] data;

  assign rec_entry = entry_r[rd_ptr_r[PTR_W-1:0]];

  assign header = '{
          spec: {
            dropped_r[rd_ptr_r[PTR_W-1:0]],
            rec_entry.first,
            rec_entry.freewheel,
            refused_r[rd_ptr_r[PTR_W-1:0]],
            rec_entry.cl,
            rec_entry.pl,
            rec_entry.gen,
            rec_entry.chan
          },
          seq: '0,
          rsvd: '0,
          len: REC_LEN_W'(REC_LOOP_WORDS),
          rtype: REC_LOOP
      };

  always_comb begin
    unique case (word_r)
      2'd0: data = header;
      2'd1: data = {rec_entry.e_freq, rec_entry.epoch_idx};
      2'd2: data = {rec_entry.code_rate, rec_entry.carr_rate};
      default:
      data = {
        rec_entry.e_code,
        rec_entry.e_phase,
        3'h0,
        rec_entry.vec.stale,
        rec_entry.vec.set,
        rec_entry.vec.used,
        rec_entry.vec.mode,
        rec_entry.clipped,
        rec_entry.bs_valid,
        rec_entry.bs_offset,
        rec_entry.cn0
      };
    endcase
  end

  always_comb begin
    o_rec      = '0;
    o_rec.vld  = rd_ptr_r != res_ptr_r;
    o_rec.sop  = word_r == 2'd0;
    o_rec.eop  = word_r == 2'd3;
    o_rec.data = data;
  end

  logic unused_out;
  assign unused_out = ^{i_arm_result.discarded, arm_entry, rec_entry};

  // ASSERTIONS
`ifndef SYNTHESIS
  no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_vld |-> (wr_ptr_r - rd_ptr_r) < (PTR_W + 1)'(OUT_DEPTH));

  result_follows_arm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_arm_result.vld |-> res_ptr_r != arm_ptr_r);

  result_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_arm_result.vld |-> i_arm_result.chan == entry_r[res_ptr_r[PTR_W-1:0]].chan
      && i_arm_result.op == OP_UPDATE);

  // An offered arm is withdrawn only when a stop of its channel drops it.
  arm_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_arm_vld && !i_arm_ready |=> (o_arm_vld && $stable(
      o_arm
  )) || skip);

  one_arm_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arm_ptr_r - res_ptr_r <= (PTR_W + 1)'(1));

  no_result_when_skipping :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skip |-> !i_arm_result.vld);

  // Bits 28:25 of word 3 are zero unless a set was used.
  vector_bits_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_vld && !i_res.vec.used |-> i_res.vec.set == '0 && !i_res.vec.stale);

  record_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec.vld && !i_rec_ready |=> o_rec.vld && $stable(
      o_rec.data
  ));
`endif

endmodule
