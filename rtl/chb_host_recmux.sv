// Merges two record streams whole record by whole record.
module chb_host_recmux
  import chb_pkg::*;
#(
    parameter bit FIXED_PRIORITY = 1'b0,  // 1: input 0 first, 0: alternate when both wait
    parameter bit FOLLOW = 1'b0  // 1: input 1 only directly after an input-0 record that asks
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  rec_word_t i_rec_0,
    input  logic      i_follow_0,
    output logic      o_ready_0,
    input  rec_word_t i_rec_1,
    output logic      o_ready_1,
    output rec_word_t o_rec,
    input  logic      i_ready
);

  logic locked_r;
  logic owner_r;
  logic last_r;
  logic pick;
  logic owner;
  logic word_done;
  logic owe_r;  // the next record comes from input 1

  // The owner is chosen on the first word of a record and kept to its last word.
  if (FOLLOW) begin : g_follow
    assign pick = owe_r;
  end else begin : g_free
    assign pick = i_rec_1.vld && (!i_rec_0.vld || (!FIXED_PRIORITY && !last_r));
  end
  assign owner = locked_r ? owner_r : pick;

  always_comb begin
    o_rec     = owner ? i_rec_1 : i_rec_0;
    o_ready_0 = !owner && i_ready;
    o_ready_1 = owner && i_ready;
  end

  assign word_done = o_rec.vld && i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owe_r <= 1'b0;
    end else if (FOLLOW && word_done && o_rec.eop) begin
      owe_r <= !owner && i_follow_0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      locked_r <= 1'b0;
      owner_r  <= 1'b0;
      last_r   <= 1'b1;
    end else if (word_done) begin
      locked_r <= !o_rec.eop;
      owner_r  <= owner;
      if (o_rec.eop) begin
        last_r <= owner;
      end
    end else if (o_rec.vld && !locked_r) begin
      locked_r <= 1'b1;
      owner_r  <= owner;
    end
  end

  // Each mode leaves one of the two unread
  logic unused_mode;
  assign unused_mode = ^{last_r, owe_r};

  // ASSERTIONS
`ifndef SYNTHESIS
  if (FOLLOW) begin : g_follow_check
    follow_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) word_done && owner |-> owe_r);
  end

  record_starts_with_sop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !locked_r && o_rec.vld |-> o_rec.sop);

  owner_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) locked_r |=> owner == $past(
      owner
  ) || !$past(
      locked_r
  ) || $past(
      word_done && o_rec.eop
  ));
`endif

endmodule
