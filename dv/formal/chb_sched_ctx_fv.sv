// Formal wrapper of the scheduler's channel state that follows rate updates and control slots.
module chb_sched_ctx_fv
  import chb_pkg::*;
  import chb_sched_pkg::*;
#(
    parameter int CHANNELS = 2,
    parameter int IDX_W = 3,  // free low bits of a command's sample index
    localparam int SEL_W = $clog2(CHANNELS)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_break,
    input logic             i_judge_vld,
    input logic [SEL_W-1:0] i_judge_chan,
    input logic [      1:0] i_judge_op,
    input logic [IDX_W-1:0] i_judge_idx,
    input logic [      1:0] i_judge_remove,
    input logic             i_commit_vld,
    input logic [SEL_W-1:0] i_commit_chan,
    input logic [      1:0] i_commit_take,
    input logic             i_commit_slot,
    input logic             i_commit_overrun,
    input logic             i_apply_vld,
    input logic [SEL_W-1:0] i_apply_chan,
    input logic [      1:0] i_apply_take,
    input logic             i_apply_start,
    input logic             i_apply_stop,
    input logic             i_retire_vld,
    input logic [SEL_W-1:0] i_retire_chan,
    input logic             i_overrun_vld,
    input logic [SEL_W-1:0] i_overrun_chan,
    input logic             i_pick
);

  localparam logic [1:0] OP_START_CMD = 2'd0;
  localparam logic [1:0] OP_STOP_CMD = 2'd1;
  localparam logic [1:0] OP_UPDATE_CMD = 2'd2;
  localparam logic [1:0] OP_CANCEL_CMD = 2'd3;

  // RESET
  // The first two cycles are a reset, so the unit never leaves reset from an unknown state.
  // Later resets are free.
  logic [1:0] reset_edges_r = '0;
  logic       rst_n;

  always_ff @(posedge i_clk) reset_edges_r <= {reset_edges_r[0], 1'b1};

  assign rst_n = reset_edges_r[1] && i_rst_n;

  // UNIT
  judge_wr_t                 judge;
  chan_t                     judge_chan;
  commit_t                   commit;
  chan_t                     commit_chan;
  apply_t                    apply;
  chan_t                     apply_chan;
  chan_evt_t                 retire;
  chan_evt_t                 overrun;
  chan_view_t [CHANNELS-1:0] view;
  sidx_t      [CHANNELS-1:0] prog;
  logic       [CHANNELS-1:0] prog_vld;
  logic       [CHANNELS-1:0] prime_pend;
  logic       [CHANNELS-1:0] overrun_set;
  logic       [CHANNELS-1:0] break_set;

  // The proof script elaborates the unit at this size, where parameters cannot be passed.
`ifdef CHB_FV_ELABORATED
  chb_sched_ctx u_ctx (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_break      (i_break),
      .i_has_loop   (1'b0),
      .i_owner      ('0),
      .i_loop_delay (16'd128),
      .i_judge      (judge),
      .i_judge_chan (i_judge_chan),
      .i_commit     (commit),
      .i_commit_chan(i_commit_chan),
      .i_apply      (apply),
      .i_apply_chan (i_apply_chan),
      .i_corr_retire(retire),
      .i_code_retire(retire),
      .i_prime_take ('0),
      .i_prime_done ('0),
      .i_overrun    (overrun),
      .i_dump_evt   ('0),
      .o_view       (view),
      .o_prog       (prog),
      .o_prog_vld   (prog_vld),
      .o_tail       (),
      .o_prime_pend (prime_pend),
      .o_overrun_set(overrun_set),
      .o_break_set  (break_set)
  );
`else
  chb_sched_ctx #(
      .CHANNELS(CHANNELS)
  ) u_ctx (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_break      (i_break),
      .i_has_loop   (1'b0),
      .i_owner      ('0),
      .i_loop_delay (16'd128),
      .i_judge      (judge),
      .i_judge_chan (i_judge_chan),
      .i_commit     (commit),
      .i_commit_chan(i_commit_chan),
      .i_apply      (apply),
      .i_apply_chan (i_apply_chan),
      .i_corr_retire(retire),
      .i_code_retire(retire),
      .i_prime_take ('0),
      .i_prime_done ('0),
      .i_overrun    (overrun),
      .i_dump_evt   ('0),
      .o_view       (view),
      .o_prog       (prog),
      .o_prog_vld   (prog_vld),
      .o_tail       (),
      .o_prime_pend (prime_pend),
      .o_overrun_set(overrun_set),
      .o_break_set  (break_set)
  );
`endif

  // JUDGE
  // Commands are written back as the judge accepts them. A start or stop takes a free slot, a
  // start only on an idle or stopping channel, an update goes behind the newest queued one with a
  // later sample, and removals take the newest update or, with nothing chosen, all of them.
  chan_view_t judge_view;
  logic       judge_newest;
  logic       judge_legal;

  assign judge_chan   = chan_t'(i_judge_chan);
  assign judge_view   = view[i_judge_chan];
  assign judge_newest = judge_view.q_vld == 2'b11 ? ~judge_view.q_head : judge_view.q_head;

  always_comb begin
    unique case (i_judge_op)
      OP_START_CMD:
      judge_legal = judge_view.slot_op == SLOT_NONE
          && (judge_view.st == CH_IDLE || judge_view.stopping);
      OP_STOP_CMD: judge_legal = judge_view.slot_op == SLOT_NONE && judge_view.st != CH_IDLE;
      OP_UPDATE_CMD: begin
        judge_legal = judge_view.st != CH_IDLE && judge_view.q_vld != 2'b11
            && !judge_view.stopping
            && !(judge_view.slot_op == SLOT_STOP && sidx_t'(i_judge_idx) >= judge_view.slot_idx);
        for (int e = 0; e < 2; e++) begin
          if (judge_view.q_vld[e] && judge_view.q_idx[e] >= sidx_t'(i_judge_idx)) begin
            judge_legal = 1'b0;
          end
        end
      end
      default: judge_legal = judge_view.slot_op != SLOT_NONE;
    endcase
  end

  always_comb begin
    judge = '0;
    judge.vld = i_judge_vld && judge_legal && CHANNELS > int'(i_judge_chan);
    judge.idx = sidx_t'(i_judge_idx);
    judge.start = i_judge_op == OP_START_CMD;
    judge.stop = i_judge_op == OP_STOP_CMD;
    judge.update = i_judge_op == OP_UPDATE_CMD;
    judge.upd_entry = judge_view.q_vld == 2'b00 ? judge_view.q_head : ~judge_view.q_head;
    judge.cancel = i_judge_op == OP_CANCEL_CMD;
    judge.cancel_start = judge.cancel && judge_view.slot_op == SLOT_START;
    if (judge.stop) begin
      if (i_judge_remove[0] && judge_view.q_vld[judge_newest]
          && !judge_view.q_chosen[judge_newest]) begin
        judge.q_remove[judge_newest] = 1'b1;
      end
      if (i_judge_remove[1] && judge_view.q_chosen == 2'b00) judge.q_remove = judge_view.q_vld;
    end
  end

  // SHADOW START CHOICE
  // The view shows a chosen stop but not a chosen start, so the wrapper follows the start.
  logic [CHANNELS-1:0] start_chosen_r;
  logic [CHANNELS-1:0] stop_all;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      stop_all[c] = i_break || (((commit.vld && commit.overrun && commit_chan == chan_t'(c))
          || (overrun.vld && overrun.chan == chan_t'(c) && view[c].st == CH_ACTIVE))
          && !(judge.vld && judge.start && judge_chan == chan_t'(c)));
    end
  end

  // SHADOW TAKEOVER
  // A start judged on a stopping channel leaves the stopping run to issue up to its stop, and the
  // run retires only after that.
  logic [CHANNELS-1:0] tail_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      tail_r <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (judge.vld && judge.start && judge_chan == chan_t'(c) && view[c].stopping
            && !(apply.vld && apply_chan == chan_t'(c) && apply.stop)) begin
          tail_r[c] <= 1'b1;
        end
        if ((apply.vld && apply_chan == chan_t'(c) && apply.stop && tail_r[c]) || stop_all[c]) begin
          tail_r[c] <= 1'b0;
        end
      end
    end
  end

  // BUILDER
  // A run is chosen for a retired channel and takes the oldest updates in order. The first run
  // of an armed channel carries its start. A chosen stop takes every queued update, because the
  // judge removes those at or after the stop.
  chan_view_t commit_view;
  logic       commit_legal;

  assign commit_chan = chan_t'(i_commit_chan);
  assign commit_view = view[i_commit_chan];
  assign commit_legal = CHANNELS > int'(i_commit_chan) && !commit_view.busy
      && (commit_view.st == CH_ACTIVE || (commit_view.st == CH_ARMED
      && (i_commit_overrun || (commit_view.slot_op == SLOT_START && i_commit_slot))))
      && !(judge.vld && judge_chan == chan_t'(i_commit_chan));

  always_comb begin
    commit = '0;
    commit.vld = i_commit_vld && commit_legal;
    commit.overrun = i_commit_overrun;
    commit.pos = commit_view.pos + 1'b1;
    if (!i_commit_overrun) begin
      commit.start_chosen = i_commit_slot && commit_view.slot_op == SLOT_START
          && commit_view.st == CH_ARMED;
      commit.stop_chosen = i_commit_slot && commit_view.slot_op == SLOT_STOP
          && commit_view.st == CH_ACTIVE;
      if (i_commit_take != 2'd0 || commit.stop_chosen) begin
        commit.q_chosen[commit_view.q_head] = commit_view.q_vld[commit_view.q_head];
      end
      if (i_commit_take == 2'd2 || commit.stop_chosen) commit.q_chosen = commit_view.q_vld;
    end
  end

  // ISSUE
  // Blocks issue while the run is out and apply chosen updates oldest first. The stop comes
  // after every chosen update, also in the stopping run of a channel taken over by a start.
  chan_view_t apply_view;
  logic [1:0] apply_clear;

  assign apply_chan = chan_t'(i_apply_chan);
  assign apply_view = view[i_apply_chan];

  always_comb begin
    apply_clear = '0;
    if (i_apply_take != 2'd0 && apply_view.q_chosen[apply_view.q_head]) begin
      apply_clear[apply_view.q_head] = 1'b1;
    end
    if (i_apply_take == 2'd2 && apply_view.q_chosen == 2'b11) apply_clear = 2'b11;

    apply = '0;
    apply.vld = i_apply_vld && CHANNELS > int'(i_apply_chan) && apply_view.busy;
    apply.q_clear = apply_clear;
    apply.q_toggle = ^apply_clear;
    apply.start = i_apply_start && start_chosen_r[i_apply_chan];
    apply.stop = i_apply_stop && (apply_view.stopping || tail_r[i_apply_chan])
        && (apply_view.q_chosen & ~apply_clear) == '0;
  end

  // RETIRE AND OVERRUN
  // A run retires once all it chose was applied.
  chan_view_t retire_view;

  assign retire_view = view[i_retire_chan];
  assign retire.vld = i_retire_vld && CHANNELS > int'(i_retire_chan) && retire_view.busy
      && retire_view.q_chosen == 2'b00 && !retire_view.stopping && !start_chosen_r[i_retire_chan]
      && !tail_r[i_retire_chan]
      && !(apply.vld && apply_chan == chan_t'(i_retire_chan));
  assign retire.chan = chan_t'(i_retire_chan);
  assign overrun.vld = i_overrun_vld && CHANNELS > int'(i_overrun_chan);
  assign overrun.chan = chan_t'(i_overrun_chan);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      start_chosen_r <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (commit.vld && commit_chan == chan_t'(c) && commit.start_chosen) begin
          start_chosen_r[c] <= 1'b1;
        end
        if ((apply.vld && apply_chan == chan_t'(c) && apply.start) || stop_all[c]
            || (judge.vld && judge.start && judge_chan == chan_t'(c))) begin
          start_chosen_r[c] <= 1'b0;
        end
      end
    end
  end

  // SHADOW SLOTS
  // A slot is taken by one accepted start or stop and given up only when that command is in a
  // chosen run, is cancelled or is swept away by a break or an overrun.
  slot_op_e [CHANNELS-1:0] slot_op_r;
  sidx_t    [CHANNELS-1:0] slot_idx_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      slot_op_r  <= '0;
      slot_idx_r <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (judge.vld && judge_chan == chan_t'(c) && (judge.start || judge.stop)) begin
          slot_op_r[c]  <= judge.start ? SLOT_START : SLOT_STOP;
          slot_idx_r[c] <= judge.idx;
        end
        if ((judge.vld && judge_chan == chan_t'(c) && judge.cancel) || stop_all[c]
            || (commit.vld && commit_chan == chan_t'(c)
            && (commit.start_chosen || commit.stop_chosen))) begin
          slot_op_r[c] <= SLOT_NONE;
        end
      end
    end
  end

  // TRACKED UPDATE
  // Any accepted update may be picked while no other is tracked. It must stay queued with its sample until it is
  // applied or discarded, and leave the queue at its application. A stop is not a discard,
  // because every update before it must be applied first. A break or overrun stop in the
  // cycle of its write discards it at once.
  logic       pick_pending_r;
  logic       pick_applied_r;
  logic       pick_behind_r;  // written behind an older update
  chan_t      pick_chan_r;
  logic       pick_entry_r;
  sidx_t      pick_idx_r;
  chan_view_t pick_view;
  logic       pick_other;
  logic       pick_apply;
  logic       pick_discard;

  assign pick_view = view[pick_chan_r[SEL_W-1:0]];
  assign pick_other = !pick_entry_r;
  assign pick_apply = apply.vld && apply_chan == pick_chan_r && apply.q_clear[pick_entry_r];
  assign pick_discard = stop_all[pick_chan_r[SEL_W-1:0]]
      || (judge.vld && judge_chan == pick_chan_r
      && (judge.q_remove[pick_entry_r] || judge.cancel_start || judge.start));

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      pick_pending_r <= 1'b0;
      pick_applied_r <= 1'b0;
      pick_behind_r  <= 1'b0;
      pick_chan_r    <= '0;
      pick_entry_r   <= 1'b0;
      pick_idx_r     <= '0;
    end else begin
      pick_applied_r <= 1'b0;
      if (judge.vld && judge.update && i_pick && !pick_pending_r) begin
        pick_pending_r <= !stop_all[judge_chan[SEL_W-1:0]];
        pick_chan_r    <= judge_chan;
        pick_entry_r   <= judge.upd_entry;
        pick_idx_r     <= judge.idx;
        pick_behind_r  <= judge_view.q_vld != 2'b00;
      end
      if (pick_pending_r && (pick_apply || pick_discard)) begin
        pick_pending_r <= 1'b0;
        pick_applied_r <= pick_apply && !pick_discard;
      end
    end
  end

  // ASSERTIONS
  for (genvar c = 0; c < CHANNELS; c++) begin : g_slot
    slot_one_owner :
    assert property (@(posedge i_clk) !rst_n || view[c].slot_op == slot_op_r[c]);

    slot_keeps_sample :
    assert property (@(posedge i_clk)
        !rst_n || view[c].slot_op == SLOT_NONE || view[c].slot_idx == slot_idx_r[c]);

    queue_head_oldest :
    assert property (@(posedge i_clk) !rst_n || view[c].q_vld != (2'b01 << !view[c].q_head));
  end

  update_not_lost :
  assert property (@(posedge i_clk) !(rst_n && pick_pending_r)
      || (pick_view.q_vld[pick_entry_r] && pick_view.q_idx[pick_entry_r] == pick_idx_r));

  update_in_order :
  assert property (@(posedge i_clk) !(rst_n && pick_pending_r && pick_view.q_vld[pick_other])
      || ((pick_view.q_head == pick_entry_r) == (pick_view.q_idx[pick_other] > pick_idx_r)));

  update_applied_once :
  assert property (@(posedge i_clk) !(rst_n && pick_applied_r)
      || (!pick_view.q_vld[pick_entry_r] && !pick_view.q_chosen[pick_entry_r]));

  // COVERS
  pick_applied_behind_other :
  cover property (@(posedge i_clk) rst_n && pick_applied_r && pick_behind_r);

  pick_applied_with_stop :
  cover property (@(posedge i_clk) rst_n && pick_pending_r && pick_apply && apply.stop);

  tail_stop_with_new_update :
  cover property (@(posedge i_clk) rst_n && apply.vld && apply.stop && tail_r[i_apply_chan]
      && view[i_apply_chan].q_vld != 2'b00);

  stop_chosen_with_updates :
  cover property (@(posedge i_clk) rst_n && commit.vld && commit.stop_chosen && commit.q_chosen == 2'b11);

endmodule
