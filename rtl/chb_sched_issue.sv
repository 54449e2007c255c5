// Run issuer: holds the prefetched run and the current one and sends one block a cycle.
module chb_sched_issue
  import chb_pkg::*;
  import chb_sched_pkg::*;
#(
    parameter  int CHANNELS   = NUM_CHAN,
    localparam int CHAN_IDX_W = $clog2(CHANNELS)
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_break,
    input  logic                            i_run_vld,
    input  run_t                            i_run,
    input  logic      [CHAN_IDX_W-1:0]      i_run_chan,
    input  ring_run_t                       i_ring_run,    // tag of the blocks issued now
    output logic                            o_next_free,
    // payload reads, data one cycle after the request
    output logic                            o_pay_rd,
    output logic      [CHAN_IDX_W-1:0]      o_pay_chan,
    input  start_t                          i_start_pay,
    input  upd_t      [           1:0]      i_upd_pay,     // by queue entry
    // credit and epochs
    input  logic      [           6:0]      i_dump_free,
    input  logic      [           1:0]      i_epoch_vld,
    input  sidx_t     [           1:0]      i_epoch_idx,
    input  logic      [           1:0]      i_epoch_open,
    // outputs
    output blk_t                            o_blk,
    output apply_t                          o_apply,
    output logic      [CHAN_IDX_W-1:0]      o_apply_chan,
    output logic      [           1:0][6:0] o_latch_cnt,
    output logic                            o_run_start,
    output logic      [     RUN_W-1:0]      o_run_len
);

  localparam int WAIT_W = 3;
  localparam logic [WAIT_W-1:0] PF_WAIT = WAIT_W'(PF_LEAD - 2);
  localparam logic [6:0] CREDIT_MIN = 7'(CORR_PIPE_MAX + RUN_DUMPS_MAX);

  // NEXT RUN
  logic nx_vld_r, nx_fill_r;
  logic [WAIT_W-1:0] nx_wait_r;
  run_t nx_r;
  logic [CHAN_IDX_W-1:0] nx_chan_r;
  start_t nx_start_r;
  upd_t [1:0] nx_upd_r;

  // CURRENT RUN
  logic cur_vld_r;
  run_t cur_r;
  logic [CHAN_IDX_W-1:0] cur_chan_r;
  start_t cur_start_r;
  upd_t [1:0] cur_upd_r;
  logic [OFS_W6-1:0] cur_b_r;
  widx_t cur_word_inc_r;
  logic brk_mode_r;

  // BLOCK OF THIS CYCLE
  logic emit, last, first, brk;
  logic start_here, stop_here;
  logic [1:0] upd_here;
  assign brk = i_break || brk_mode_r;
  assign emit = cur_vld_r;
  assign first = cur_b_r == '0;
  assign last = brk || RUN_W'(cur_b_r) == cur_r.len - 1'b1;
  assign start_here = !brk && cur_r.start_vld && first;
  assign stop_here = !brk && cur_r.stop_vld && cur_b_r == cur_r.stop_ofs;
  always_comb begin
    for (int k = 0; k < 2; k++)
    upd_here[k] = !brk && cur_r.upd_vld[k] && cur_b_r == cur_r.upd_ofs[k];
  end

  // latch of an open epoch whose sample lies in this block while the channel is active
  // Epoch E falls on wide sample 2E, so a wide channel latches on an even lane.
  logic latch_here;
  logic latch_slot;
  lane_t latch_lane;
  logic [1:0] latch_hit;
  sidx_t [1:0] epoch_at;
  always_comb begin
    for (int j = 0; j < 2; j++) begin
      logic  active_at;
      lane_t lane;
      epoch_at[j] = cur_r.stream == STREAM_WIDE ? wide_idx(i_epoch_idx[j]) : i_epoch_idx[j];
      lane = epoch_at[j][LANE_W-1:0];
      active_at = (cur_r.active || (start_here && cur_r.start_lane <= lane))
          && !(stop_here && cur_r.stop_lane <= lane);
      latch_hit[j] = emit && !brk && i_epoch_vld[j]
          && epoch_at[j][SIDX_W-1:LANE_W] == cur_r.word && active_at;
    end
    latch_here = |latch_hit;
    latch_slot = !latch_hit[0];
    latch_lane = epoch_at[latch_slot][LANE_W-1:0];
  end

  blk_t blk_nxt;
  always_comb begin
    blk_nxt = '0;
    blk_nxt.vld = emit;
    blk_nxt.first = first;
    blk_nxt.last = last;
    blk_nxt.chan = chan_t'(cur_chan_r);
    blk_nxt.stream = cur_r.stream;
    blk_nxt.ring_run = i_ring_run;
    blk_nxt.word = cur_r.word;
    blk_nxt.start_vld = start_here;
    blk_nxt.start_lane = cur_r.start_lane;
    blk_nxt.start = cur_start_r;
    blk_nxt.stop_vld = stop_here || brk;
    blk_nxt.stop_lane = brk ? '0 : cur_r.stop_lane;
    if (upd_here[0]) begin
      blk_nxt.upd_vld = {upd_here[1], 1'b1};
      blk_nxt.upd_lane = cur_r.upd_lane;
      blk_nxt.upd = cur_upd_r;
    end else if (upd_here[1]) begin
      blk_nxt.upd_vld = 2'b01;
      blk_nxt.upd_lane[0] = cur_r.upd_lane[1];
      blk_nxt.upd[0] = cur_upd_r[1];
    end
    blk_nxt.latch_vld  = latch_here;
    blk_nxt.latch_lane = latch_lane;
    blk_nxt.latch_slot = latch_slot;
    if (!emit) blk_nxt = '0;
  end

  // events applied to the channel state with the block
  always_comb begin
    o_apply = '0;
    o_apply.vld = emit && !brk;
    o_apply.start = start_here;
    o_apply.stop = stop_here;
    for (int k = 0; k < 2; k++) if (upd_here[k]) o_apply.q_clear[cur_r.upd_entry[k]] = 1'b1;
    o_apply.q_toggle = upd_here[0] ^ upd_here[1];
    o_apply.prog = cur_r.stream == STREAM_WIDE ? {cur_word_inc_r, LANE_W'(0)} :
        wide_idx({cur_word_inc_r, LANE_W'(0)});
  end

  // LOADING THE NEXT RUN
  // Two runs never start in consecutive cycles, and the first block follows the prefetch by
  // at least PF_LEAD cycles.
  logic load;
  assign load = nx_vld_r && !nx_fill_r && nx_wait_r == '0 && (!emit || last) && !(emit && first)
      && i_dump_free > CREDIT_MIN;
  assign o_next_free = !nx_vld_r && !i_break && !brk_mode_r;
  assign o_pay_rd = i_run_vld;
  assign o_pay_chan = i_run_chan;
  assign o_apply_chan = cur_chan_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nx_vld_r   <= 1'b0;
      nx_fill_r  <= 1'b0;
      nx_wait_r  <= '0;
      cur_vld_r  <= 1'b0;
      brk_mode_r <= 1'b0;
    end else begin
      if (i_break) brk_mode_r <= 1'b1;
      else if (!cur_vld_r && !nx_vld_r) brk_mode_r <= 1'b0;

      nx_fill_r <= i_run_vld;
      if (i_run_vld) begin
        nx_vld_r  <= 1'b1;
        nx_wait_r <= PF_WAIT;
      end else if (load) begin
        nx_vld_r <= 1'b0;
      end else if (nx_wait_r != '0) begin
        nx_wait_r <= nx_wait_r - 1'b1;
      end

      if (load) cur_vld_r <= 1'b1;
      else if (emit && last) cur_vld_r <= 1'b0;
    end
  end

  // current run descriptor and block counter
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_r          <= '0;
      cur_chan_r     <= '0;
      cur_b_r        <= '0;
      cur_word_inc_r <= '0;
    end else if (load) begin
      cur_r          <= nx_r;
      cur_chan_r     <= nx_chan_r;
      cur_b_r        <= '0;
      cur_word_inc_r <= nx_r.word + 1'b1;
    end else if (emit) begin
      cur_b_r        <= cur_b_r + 1'b1;
      cur_r.word     <= cur_word_inc_r;
      cur_word_inc_r <= cur_word_inc_r + 1'b1;
      if (start_here) cur_r.active <= 1'b1;
    end
  end

  // run payloads
  always_ff @(posedge i_clk) begin
    if (i_run_vld) begin
      nx_r      <= i_run;
      nx_chan_r <= i_run_chan;
    end
    if (nx_fill_r) begin
      nx_start_r  <= i_start_pay;
      nx_upd_r[0] <= i_upd_pay[nx_r.upd_entry[0]];
      nx_upd_r[1] <= i_upd_pay[nx_r.upd_entry[1]];
    end
    if (load) begin
      cur_start_r <= nx_start_r;
      cur_upd_r   <= nx_upd_r;
    end
  end

  // OUTPUT AND LATCH COUNTS
  blk_t blk_r;
  logic [1:0][6:0] latch_cnt_r;
  logic run_start_r;
  logic [RUN_W-1:0] run_len_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blk_r       <= '0;
      latch_cnt_r <= '0;
      run_start_r <= 1'b0;
      run_len_r   <= '0;
    end else begin
      blk_r <= blk_nxt;
      for (int j = 0; j < 2; j++) begin
        if (i_epoch_open[j]) latch_cnt_r[j] <= '0;
        else if (emit && latch_here && latch_slot == j[0]) latch_cnt_r[j] <= latch_cnt_r[j] + 1'b1;
      end
      run_start_r <= emit && first;
      run_len_r   <= brk ? RUN_W'(1) : cur_r.len;
    end
  end

  assign o_blk = blk_r;
  assign o_latch_cnt = latch_cnt_r;
  assign o_run_start = run_start_r;
  assign o_run_len = run_len_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  no_run_without_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> i_dump_free > CREDIT_MIN);
  run_consecutive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      blk_r.vld && !blk_r.last |=> blk_r.vld && !blk_r.first && blk_r.chan == $past(
      blk_r.chan
  ) && blk_r.word == $past(
      blk_r.word
  ) + 1'b1);
  run_starts_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      blk_r.vld && blk_r.first |=> !(blk_r.vld && blk_r.first));
  one_waiting_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_run_vld |-> !nx_vld_r);
  events_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      blk_r.vld |-> (blk_r.upd_vld != 2'b11 || blk_r.upd_lane[0] < blk_r.upd_lane[1])
      && (blk_r.upd_vld != 2'b10)
      && !(blk_r.start_vld && blk_r.upd_vld[0] && blk_r.upd_lane[0] <= blk_r.start_lane)
      && !(blk_r.stop_vld && blk_r.upd_vld[0] && blk_r.upd_lane[0] >= blk_r.stop_lane)
      && !(blk_r.stop_vld && blk_r.upd_vld[1] && blk_r.upd_lane[1] >= blk_r.stop_lane));
  one_latch_per_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&latch_hit));
  latch_in_open_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      latch_here |-> emit && i_epoch_vld[latch_slot] && !i_epoch_open[latch_slot]
      && epoch_at[latch_slot] == {cur_r.word, latch_lane});
`endif

endmodule
