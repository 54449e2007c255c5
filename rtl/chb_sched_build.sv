// Run builder: validates the tree's candidate, sizes its run and commits it with a prefetch.
module chb_sched_build
  import chb_pkg::*;
  import chb_sched_pkg::*;
#(
    parameter  int CHANNELS   = NUM_CHAN,
    localparam int CHAN_IDX_W = $clog2(CHANNELS)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_break,
    input  logic                        i_cand_vld,
    input  logic       [CHAN_IDX_W-1:0] i_cand_chan,
    input  chan_view_t [  CHANNELS-1:0] i_view,
    input  logic       [  CHANNELS-1:0] i_loop_owned,
    input  widx_t                       i_wr_word,
    input  widx_t                       i_wr_word2,
    input  logic       [     RUN_W-1:0] i_min_run,
    input  logic       [     RUN_W-1:0] i_loop_cap,
    input  logic                        i_judge_busy,
    input  logic       [CHAN_IDX_W-1:0] i_judge_chan,
    input  logic       [  CHANNELS-1:0] i_arm_mask,
    input  logic                        i_next_free,    // the issuer can take a run this cycle
    output logic                        o_lock_vld,
    output logic       [CHAN_IDX_W-1:0] o_lock_chan,
    output commit_t                     o_commit,
    output logic       [CHAN_IDX_W-1:0] o_commit_chan,
    output logic                        o_run_vld,
    output run_t                        o_run,
    output logic       [CHAN_IDX_W-1:0] o_run_chan,
    output chan_evt_t                   o_pf
);

  // STAGE VALIDS
  logic b1_r, b2_r, b3_r;
  logic [CHAN_IDX_W-1:0] chan_r;
  logic [CHAN_IDX_W-1:0] run_chan_r;

  // B0: TAKE A CANDIDATE
  // Arms go first: a channel with an arm waiting is not taken, and a run that waits for the
  // issuer is dropped when an arm for its channel turns up, so the judge is never held off.
  logic take;
  assign take = i_cand_vld && !b1_r && !b2_r && !b3_r && !i_break
      && !i_view[i_cand_chan].busy && !(i_judge_busy && i_judge_chan == i_cand_chan)
      && !i_arm_mask[i_cand_chan];

  // only the fields the run needs are kept, the update queue in sample order
  typedef struct packed {
    ch_state_e   st;
    widx_t       pos;
    slot_op_e    slot_op;
    sidx_t       slot_idx;
    logic [1:0]  q_vld;
    sidx_t [1:0] q_idx;
    logic        q_head;
    stream_t     stream;
    logic        hold_vld;
    widx_t       hold_word;
    logic        primed;
    logic        busy;
  } snap_t;

  snap_t view_r;
  logic  loop_r;
  widx_t wr_r;
  always_ff @(posedge i_clk) begin
    if (take) begin
      chan_r <= i_cand_chan;
      view_r <= '{
          st: i_view[i_cand_chan].st,
          pos: i_view[i_cand_chan].pos,
          slot_op: i_view[i_cand_chan].slot_op,
          slot_idx: i_view[i_cand_chan].slot_idx,
          q_vld:
          i_view[i_cand_chan].q_head
          ?
          {i_view[i_cand_chan].q_vld[0], i_view[i_cand_chan].q_vld[1]}
          :
          i_view[i_cand_chan].q_vld,
          q_idx:
          i_view[i_cand_chan].q_head
          ?
          {i_view[i_cand_chan].q_idx[0], i_view[i_cand_chan].q_idx[1]}
          :
          i_view[i_cand_chan].q_idx,
          q_head: i_view[i_cand_chan].q_head,
          stream: i_view[i_cand_chan].stream,
          hold_vld: i_view[i_cand_chan].hold_vld,
          hold_word: i_view[i_cand_chan].hold_word,
          primed: i_view[i_cand_chan].primed,
          busy: i_view[i_cand_chan].busy
      };
      loop_r <= i_loop_owned[i_cand_chan];
      wr_r <= i_view[i_cand_chan].stream == STREAM_WIDE ? i_wr_word2 : i_wr_word;
    end
  end

  // B1: DISTANCES FROM THE POSITION, LOW PART AND FLAGS
  dist_part_t lag_r, stop_r, hold_r;
  dist_part_t [1:0] upd_r;
  logic [1:0] upd_p_r;
  logic [1:0] upd_entry_r;
  logic ok_r;
  always_ff @(posedge i_clk) begin
    lag_r  <= dist_part(wr_r, view_r.pos);
    stop_r <= dist_part(view_r.slot_idx[SIDX_W-1:LANE_W], view_r.pos);
    hold_r <= dist_part(view_r.hold_word, view_r.pos);
    for (int k = 0; k < 2; k++) begin
      upd_entry_r[k] <= view_r.q_head ^ k[0];
      upd_p_r[k] <= view_r.q_vld[k];
      upd_r[k] <= dist_part(view_r.q_idx[k][SIDX_W-1:LANE_W], view_r.pos);
    end
    ok_r <= !view_r.busy && (view_r.st == CH_ACTIVE || (view_r.st == CH_ARMED && view_r.primed));
  end

  // B2: SATURATION, RUN LENGTH AND EVENTS
  logic [LAG_W-1:0] lag_d, stop_d, hold_d;
  logic [1:0][LAG_W-1:0] upd_d;
  assign lag_d  = dist_join(lag_r);
  assign stop_d = dist_join(stop_r);
  assign hold_d = dist_join(hold_r);
  for (genvar k = 0; k < 2; k++) begin : g_upd_dist
    assign upd_d[k] = dist_join(upd_r[k]);
  end

  logic stop_p, hold_p, start_p;
  assign stop_p  = view_r.slot_op == SLOT_STOP;
  assign start_p = view_r.st == CH_ARMED && view_r.slot_op == SLOT_START;
  assign hold_p  = view_r.hold_vld;

  logic [LAG_W-1:0] avail;
  logic run_ok, overrun;
  always_comb begin
    logic stop_in_lag;
    avail = lag_d;
    if (avail > LAG_W'(RUN_MAX)) avail = LAG_W'(RUN_MAX);
    if (loop_r && avail > LAG_W'(i_loop_cap)) avail = LAG_W'(i_loop_cap);
    if (hold_p && avail > hold_d) avail = hold_d;
    if (stop_p && avail > stop_d) avail = stop_d + 1'b1;
    stop_in_lag = stop_p && stop_d < lag_d;
    overrun = lag_d > (view_r.stream == STREAM_WIDE ? LAG_W'(OVERRUN_LAG_WIDE)
        : LAG_W'(OVERRUN_LAG));
    run_ok = avail != '0 && (lag_d >= LAG_W'(i_min_run) || stop_in_lag);
  end

  run_t run_nxt;
  logic [1:0] q_chosen;
  always_comb begin
    run_nxt = '0;
    q_chosen = '0;
    run_nxt.stream = view_r.stream;
    run_nxt.word = view_r.pos;
    run_nxt.len = RUN_W'(avail);
    run_nxt.active = view_r.st == CH_ACTIVE;
    run_nxt.start_vld = start_p;
    run_nxt.start_lane = view_r.slot_idx[LANE_W-1:0];
    run_nxt.stop_vld = stop_p && stop_d < avail;
    run_nxt.stop_ofs = OFS_W6'(stop_d);
    run_nxt.stop_lane = view_r.slot_idx[LANE_W-1:0];
    for (int k = 0; k < 2; k++) begin
      run_nxt.upd_vld[k]   = upd_p_r[k] && upd_d[k] < avail;
      run_nxt.upd_ofs[k]   = OFS_W6'(upd_d[k]);
      run_nxt.upd_lane[k]  = view_r.q_idx[k][LANE_W-1:0];
      run_nxt.upd_entry[k] = upd_entry_r[k];
      if (run_nxt.upd_vld[k]) q_chosen[upd_entry_r[k]] = 1'b1;
    end
  end

  run_t run_r;
  logic overrun_r;
  logic [1:0] q_chosen_r;
  always_ff @(posedge i_clk) begin
    if (b2_r) begin
      run_r      <= run_nxt;
      run_chan_r <= chan_r;
      overrun_r  <= overrun;
      q_chosen_r <= q_chosen;
    end
  end

  // B3: COMMIT WHEN THE ISSUER HAS ROOM
  logic commit;
  logic drop;
  assign commit = b3_r && !i_break && (overrun_r || i_next_free);
  assign drop   = b3_r && !commit && i_arm_mask[chan_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b1_r <= 1'b0;
      b2_r <= 1'b0;
      b3_r <= 1'b0;
    end else begin
      b1_r <= take;
      b2_r <= b1_r && !i_break;
      if (i_break) b3_r <= 1'b0;
      else if (b2_r) b3_r <= ok_r && (overrun || run_ok);
      else if (commit || drop) b3_r <= 1'b0;
    end
  end

  always_comb begin
    o_commit = '0;
    o_commit.vld = commit;
    o_commit.overrun = overrun_r;
    o_commit.pos = run_r.word + WIDX_W'(run_r.len);
    o_commit.start_chosen = run_r.start_vld;
    o_commit.stop_chosen = run_r.stop_vld;
    o_commit.q_chosen = overrun_r ? 2'b00 : q_chosen_r;
  end
  assign o_commit_chan = run_chan_r;
  assign o_run_vld = commit && !overrun_r;
  assign o_run = run_r;
  assign o_run_chan = run_chan_r;

  chan_evt_t pf_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pf_r <= '0;
    else pf_r <= '{vld: o_run_vld, chan: chan_t'(run_chan_r)};
  end
  assign o_pf = pf_r;

  assign o_lock_vld = b1_r || b2_r || b3_r;
  assign o_lock_chan = chan_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  run_length_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_run_vld |-> o_run.len != '0 && o_run.len <= RUN_W'(RUN_MAX));
  no_prefetch_in_write_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_run_vld |-> !i_view[o_run_chan].busy);
  stop_ends_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_run_vld && o_run.stop_vld |-> RUN_W'(o_run.stop_ofs) == o_run.len - 1'b1);
  start_in_first_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_run_vld && o_run.start_vld |-> i_view[o_run_chan].slot_idx[SIDX_W-1:LANE_W] == o_run.word);
  run_within_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_run_vld |-> !widx_later(
      o_commit.pos, o_run.stream == STREAM_WIDE ? i_wr_word2 : i_wr_word
  ));
  run_within_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_run_vld && i_view[o_run_chan].hold_vld |-> !widx_later(
      o_commit.pos, i_view[o_run_chan].hold_word
  ));
`endif

endmodule
