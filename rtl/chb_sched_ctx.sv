// Per-channel command and position state of the scheduler, held in flops.
module chb_sched_ctx
  import chb_pkg::*;
  import chb_sched_pkg::*;
#(
    parameter  int CHANNELS   = NUM_CHAN,
    localparam int CHAN_IDX_W = $clog2(CHANNELS)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_break,
    input  logic                        i_has_loop,
    input  logic       [  CHANNELS-1:0] i_owner,
    input  logic       [          15:0] i_loop_delay,
    input  judge_wr_t                   i_judge,
    input  logic       [CHAN_IDX_W-1:0] i_judge_chan,
    input  commit_t                     i_commit,
    input  logic       [CHAN_IDX_W-1:0] i_commit_chan,
    input  apply_t                      i_apply,
    input  logic       [CHAN_IDX_W-1:0] i_apply_chan,
    input  chan_evt_t                   i_corr_retire,
    input  chan_evt_t                   i_code_retire,
    input  chan_evt_t                   i_prime_take,   // prime read for sending
    input  chan_evt_t                   i_prime_done,
    input  chan_evt_t                   i_overrun,
    input  dump_evt_t                   i_dump_evt,
    output chan_view_t [  CHANNELS-1:0] o_view,
    output sidx_t      [  CHANNELS-1:0] o_prog,         // in wide samples
    output logic       [  CHANNELS-1:0] o_prog_vld,     // channel busy, o_prog holds its progress
    output logic       [  CHANNELS-1:0] o_tail,         // stopping run still to issue
    output logic       [  CHANNELS-1:0] o_prime_pend,
    output logic       [  CHANNELS-1:0] o_overrun_set,
    output logic       [  CHANNELS-1:0] o_break_set
);

  // STATE
  ch_state_e                        st_r           [CHANNELS];
  widx_t                            pos_r          [CHANNELS];
  logic      [   CHANNELS-1:0]      any_chosen_r;
  slot_op_e                         slot_op_r      [CHANNELS];
  sidx_t                            slot_idx_r     [CHANNELS];
  logic      [   CHANNELS-1:0]      start_chosen_r;
  logic      [   CHANNELS-1:0]      stop_chosen_r;
  logic      [   CHANNELS-1:0][1:0] q_vld_r;
  sidx_t     [   CHANNELS-1:0][1:0] q_idx_r;
  logic      [   CHANNELS-1:0][1:0] q_chosen_r;
  logic      [   CHANNELS-1:0]      q_head_r;
  gen_t                             gen_r          [CHANNELS];
  stream_t   [   CHANNELS-1:0]      stream_r;
  logic      [ CODE_INT_W-1:0]      code_len_r     [CHANNELS];
  logic      [  INT_LEN_W-1:0]      int_len_r      [CHANNELS];
  logic      [   CHANNELS-1:0]      hold_vld_r;
  widx_t                            hold_word_r    [CHANNELS];
  logic      [   CHANNELS-1:0]      prime_pend_r;
  logic      [PRIME_OUT_W-1:0]      prime_out_r    [CHANNELS];
  logic      [   CHANNELS-1:0]      corr_busy_r;
  logic      [   CHANNELS-1:0]      code_busy_r;
  sidx_t                            prog_r         [CHANNELS];
  logic      [   CHANNELS-1:0]      prog_vld_r;
  logic      [   CHANNELS-1:0]      tail_r;

  // DUMP HOLD
  // The sum is split at the width of the delay and the upper part is chosen by the carry, so
  // that no 48-bit carry chain sits in front of the 64 hold words.
  localparam int DELAY_W = 16;
  logic [DELAY_W:0] hold_low;
  logic [SIDX_W-DELAY_W-1:0] epoch_high;
  widx_t hold_word;
  assign hold_low = {1'b0, i_dump_evt.epoch_idx[DELAY_W-1:0]} + {1'b0, i_loop_delay};
  assign epoch_high = i_dump_evt.epoch_idx[SIDX_W-1:DELAY_W];
  assign hold_word = {
    hold_low[DELAY_W] ? epoch_high + 1'b1 : epoch_high, hold_low[DELAY_W-1:LANE_W]
  };

  // OVERRUN STOPS
  logic [CHANNELS-1:0] overrun_stop;
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      overrun_stop[c] = (i_commit.vld && i_commit.overrun && i_commit_chan == CHAN_IDX_W'(c))
          || (i_overrun.vld && i_overrun.chan == chan_t'(c) && st_r[c] == CH_ACTIVE);
    end
  end
  assign o_overrun_set = i_break ? '0 : overrun_stop;

  // a start written in the cycle of a break counts as armed when the break comes
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      o_break_set[c] = i_break && (st_r[c] != CH_IDLE
          || (i_judge.vld && i_judge.start && i_judge_chan == CHAN_IDX_W'(c)));
    end
  end

  // TAKEOVER
  // A start judged on a stopping channel leaves the stopping run's blocks still to issue, and
  // they can hold latches. The progress therefore stays at the earlier of its value and the new
  // start until the run's stop block applies. The earlier of the two is written one cycle after
  // the judge, from one compare behind a mux on the judge's channel. The progress minimum holds
  // the start index through that cycle.
  logic                   old_stop_now;
  logic                   take_nxt;
  logic                   take_vld_r;
  logic  [CHAN_IDX_W-1:0] take_chan_r;
  sidx_t                  take_start_r;
  sidx_t                  take_prog_r;
  sidx_t                  take_min;
  assign old_stop_now = i_apply.vld && i_apply.stop && i_apply_chan == i_judge_chan
      && (tail_r[i_judge_chan] || st_r[i_judge_chan] == CH_ACTIVE);
  assign take_nxt = i_judge.vld && i_judge.start && !i_break && !old_stop_now
      && (tail_r[i_judge_chan] || st_r[i_judge_chan] == CH_ACTIVE);
  assign take_min = sidx_earlier(take_start_r, take_prog_r) ? take_start_r : take_prog_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_vld_r <= 1'b0;
    end else begin
      take_vld_r <= take_nxt;
    end
    take_chan_r  <= i_judge_chan;
    take_start_r <= i_judge.stream == STREAM_WIDE ? i_judge.idx : wide_idx(i_judge.idx);
    take_prog_r  <= prog_r[i_judge_chan];
  end

  // UPDATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < CHANNELS; c++) begin
        st_r[c]        <= CH_IDLE;
        pos_r[c]       <= '0;
        slot_op_r[c]   <= SLOT_NONE;
        slot_idx_r[c]  <= '0;
        gen_r[c]       <= '0;
        code_len_r[c]  <= '0;
        int_len_r[c]   <= '0;
        hold_word_r[c] <= '0;
        prime_out_r[c] <= '0;
        prog_r[c]      <= '0;
      end
      prog_vld_r     <= '0;
      tail_r         <= '0;
      any_chosen_r   <= '0;
      start_chosen_r <= '0;
      stop_chosen_r  <= '0;
      q_vld_r        <= '0;
      q_idx_r        <= '0;
      q_chosen_r     <= '0;
      q_head_r       <= '0;
      stream_r       <= '0;
      hold_vld_r     <= '0;
      prime_pend_r   <= '0;
      corr_busy_r    <= '0;
      code_busy_r    <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        automatic logic judge_here = i_judge.vld && i_judge_chan == CHAN_IDX_W'(c);
        automatic logic commit_here = i_commit.vld && i_commit_chan == CHAN_IDX_W'(c);
        automatic logic apply_here = i_apply.vld && i_apply_chan == CHAN_IDX_W'(c);
        automatic logic judge_start = judge_here && i_judge.start;
        // A start judged on a stopping channel takes it over, so the old run's stop and an
        // overrun stop of the old run in the same cycle leave the new start alone.
        automatic logic stop_all = i_break || (overrun_stop[c] && !judge_start);
        automatic logic apply_start = apply_here && i_apply.start && start_chosen_r[c];
        automatic logic apply_stop = apply_here && i_apply.stop && stop_chosen_r[c] && !judge_start;
        automatic logic stop_here = apply_here && i_apply.stop;
        automatic logic tail_end = stop_here && tail_r[c];
        automatic logic running = tail_r[c] || st_r[c] == CH_ACTIVE;
        automatic logic take_here = judge_start && !stop_here && running;

        // earlier of the frozen progress and the new start
        if (take_vld_r && take_chan_r == CHAN_IDX_W'(c) && tail_r[c] && !tail_end)
          prog_r[c] <= take_min;

        // the stopping run has issued, so the progress moves on to the new start
        if (tail_end) begin
          tail_r[c] <= 1'b0;
          if (st_r[c] == CH_ARMED)
            prog_r[c] <= stream_r[c] == STREAM_WIDE ? slot_idx_r[c] : wide_idx(slot_idx_r[c]);
          else prog_vld_r[c] <= 1'b0;
        end

        // judge
        if (judge_start) begin
          st_r[c]           <= CH_ARMED;
          pos_r[c]          <= i_judge.idx[SIDX_W-1:LANE_W];
          any_chosen_r[c]   <= 1'b0;
          slot_op_r[c]      <= SLOT_START;
          slot_idx_r[c]     <= i_judge.idx;
          start_chosen_r[c] <= 1'b0;
          stop_chosen_r[c]  <= 1'b0;
          gen_r[c]          <= gen_r[c] + 1'b1;
          stream_r[c]       <= i_judge.stream;
          code_len_r[c]     <= i_judge.code_len;
          int_len_r[c]      <= i_judge.int_len;
          hold_vld_r[c]     <= 1'b0;
          prime_pend_r[c]   <= 1'b1;
          if (take_here) begin
            tail_r[c] <= 1'b1;
          end else begin
            prog_r[c]     <= i_judge.stream == STREAM_WIDE ? i_judge.idx : wide_idx(i_judge.idx);
            prog_vld_r[c] <= 1'b1;
          end
        end
        if (judge_here && i_judge.stop) begin
          slot_op_r[c]  <= SLOT_STOP;
          slot_idx_r[c] <= i_judge.idx;
        end
        if (judge_here && i_judge.update) begin
          q_idx_r[c][i_judge.upd_entry] <= i_judge.idx;
          if (i_judge.set_int) int_len_r[c] <= i_judge.int_len;
        end
        if (judge_here && i_judge.cancel) begin
          slot_op_r[c] <= SLOT_NONE;
          if (i_judge.cancel_start) begin
            st_r[c]         <= CH_IDLE;
            prime_pend_r[c] <= 1'b0;
            if (!tail_r[c] || tail_end) prog_vld_r[c] <= 1'b0;
          end
        end
        if (judge_here && i_judge.hold_release) hold_vld_r[c] <= 1'b0;

        // update queue valid bits, merged from judge and issue
        begin
          automatic logic [1:0] q_set = '0;
          automatic logic [1:0] q_clr = '0;
          if (judge_here && i_judge.update) q_set[i_judge.upd_entry] = 1'b1;
          if (judge_here) q_clr = q_clr | i_judge.q_remove;
          if (judge_here && i_judge.cancel_start) q_clr = 2'b11;
          if (judge_start) q_clr = 2'b11;
          if (apply_here) q_clr = q_clr | (i_apply.q_clear & q_chosen_r[c]);
          if (apply_stop || stop_all) q_clr = 2'b11;
          q_vld_r[c] <= (q_vld_r[c] | q_set) & ~q_clr;
          q_chosen_r[c] <= (q_chosen_r[c] | (commit_here ? i_commit.q_chosen : 2'b00))
              & ~q_clr & ~q_set;
          if (apply_here && i_apply.q_toggle && |(i_apply.q_clear & q_chosen_r[c]))
            q_head_r[c] <= ~q_head_r[c];
        end

        // builder, the slot is free again once its command is in a chosen run
        if (commit_here && !i_commit.overrun) begin
          pos_r[c]        <= i_commit.pos;
          any_chosen_r[c] <= 1'b1;
          if (i_commit.start_chosen) start_chosen_r[c] <= 1'b1;
          if (i_commit.stop_chosen) stop_chosen_r[c] <= 1'b1;
          if (i_commit.start_chosen || i_commit.stop_chosen) slot_op_r[c] <= SLOT_NONE;
          corr_busy_r[c] <= 1'b1;
          code_busy_r[c] <= 1'b1;
        end

        // issue
        // Blocks of a run that an overrun or a new start left behind can still issue, so the
        // progress follows only an active channel and the block that applies its start.
        if (apply_here && (st_r[c] == CH_ACTIVE || apply_start) && !judge_start) begin
          prog_r[c]     <= i_apply.prog;
          prog_vld_r[c] <= !i_apply.stop;
        end
        if (apply_start) begin
          st_r[c]           <= CH_ACTIVE;
          start_chosen_r[c] <= 1'b0;
        end
        if (apply_stop) begin
          st_r[c]          <= CH_IDLE;
          stop_chosen_r[c] <= 1'b0;
          hold_vld_r[c]    <= 1'b0;
          prog_vld_r[c]    <= 1'b0;
        end

        // retire
        if (i_corr_retire.vld && i_corr_retire.chan == chan_t'(c)) corr_busy_r[c] <= 1'b0;
        if (i_code_retire.vld && i_code_retire.chan == chan_t'(c)) code_busy_r[c] <= 1'b0;

        // prime
        if (i_prime_take.vld && i_prime_take.chan == chan_t'(c) && !judge_start)
          prime_pend_r[c] <= 1'b0;
        prime_out_r[c] <= prime_out_r[c]
            + PRIME_OUT_W'(i_prime_take.vld && i_prime_take.chan == chan_t'(c))
            - PRIME_OUT_W'(i_prime_done.vld && i_prime_done.chan == chan_t'(c));

        // dump hold of a loop-owned channel
        // A dump of the old generation in the cycle of a start or a stop would set the hold
        // again after the judge or the stop cleared it, so their clear comes after it. The hold
        // word is written all the same, because it counts only with the valid bit, and its
        // enable stays clear of those terms behind the late dump input.
        if (i_dump_evt.vld && i_dump_evt.chan == chan_t'(c) && i_has_loop && i_owner[c]
            && st_r[c] == CH_ACTIVE && i_dump_evt.gen == gen_r[c]) begin
          hold_vld_r[c]  <= 1'b1;
          hold_word_r[c] <= hold_word;
        end
        if (judge_start || apply_stop) hold_vld_r[c] <= 1'b0;

        // break and overrun stops win over everything above
        if (stop_all) begin
          st_r[c]           <= CH_IDLE;
          slot_op_r[c]      <= SLOT_NONE;
          start_chosen_r[c] <= 1'b0;
          stop_chosen_r[c]  <= 1'b0;
          hold_vld_r[c]     <= 1'b0;
          prime_pend_r[c]   <= 1'b0;
          prog_vld_r[c]     <= 1'b0;
          tail_r[c]         <= 1'b0;
        end
      end
    end
  end

  // VIEW
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      o_view[c].st         = st_r[c];
      o_view[c].pos        = pos_r[c];
      o_view[c].any_chosen = any_chosen_r[c];
      o_view[c].slot_op    = slot_op_r[c];
      o_view[c].slot_idx   = slot_idx_r[c];
      o_view[c].stopping   = stop_chosen_r[c];
      o_view[c].q_vld      = q_vld_r[c];
      o_view[c].q_idx      = q_idx_r[c];
      o_view[c].q_chosen   = q_chosen_r[c];
      o_view[c].q_head     = q_head_r[c];
      o_view[c].gen        = gen_r[c];
      o_view[c].stream     = stream_r[c];
      o_view[c].code_len   = code_len_r[c];
      o_view[c].int_len    = int_len_r[c];
      o_view[c].hold_vld   = hold_vld_r[c];
      o_view[c].hold_word  = hold_word_r[c];
      o_view[c].primed     = !prime_pend_r[c] && prime_out_r[c] == '0;
      o_view[c].busy       = corr_busy_r[c] || code_busy_r[c];
      o_prog[c]            = prog_r[c];
      o_prog_vld[c]        = prog_vld_r[c];
    end
  end
  assign o_prime_pend = prime_pend_r;
  assign o_tail = tail_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar c = 0; c < CHANNELS; c++) begin : g_check
    retire_of_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_corr_retire.vld && i_corr_retire.chan == chan_t'(c) |-> corr_busy_r[c]);
    code_retire_of_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_code_retire.vld && i_code_retire.chan == chan_t'(c) |-> code_busy_r[c]);
    commit_not_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_commit.vld && i_commit_chan == CHAN_IDX_W'(c) |-> !corr_busy_r[c] && !code_busy_r[c]);
    positions_advance :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_commit.vld && !i_commit.overrun && i_commit_chan == CHAN_IDX_W'(c)
        |-> widx_later(
        i_commit.pos, pos_r[c]
    ));
    prime_count_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_prime_take.vld && i_prime_take.chan == chan_t'(c)
        |-> prime_out_r[c] < PRIME_OUT_W'(PRIME_OUT_MAX));
    prime_done_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_prime_done.vld && i_prime_done.chan == chan_t'(c) |-> prime_out_r[c] != '0);
    queue_ordered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) &q_vld_r[c] |-> sidx_earlier(
        q_idx_r[c][q_head_r[c]], q_idx_r[c][~q_head_r[c]]
    ));
    queue_head_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) q_vld_r[c] != (2'b01 << ~q_head_r[c]));
    start_applied_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_apply.vld && i_apply_chan == CHAN_IDX_W'(c) && i_apply.start |-> start_chosen_r[c]);
    stop_applied_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_apply.vld && i_apply_chan == CHAN_IDX_W'(c) && i_apply.stop
        |-> stop_chosen_r[c] || st_r[c] != CH_ACTIVE);
    stop_finds_no_pending_update :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_apply.vld && i_apply_chan == CHAN_IDX_W'(c) && i_apply.stop && stop_chosen_r[c]
        |-> (q_vld_r[c] & ~q_chosen_r[c]) == '0);
    chosen_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(start_chosen_r[c] && stop_chosen_r[c]) && !(start_chosen_r[c] && st_r[c] != CH_ARMED)
        && !(stop_chosen_r[c] && st_r[c] != CH_ACTIVE));
    slot_freed_by_choice :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_commit.vld && i_commit_chan == CHAN_IDX_W'(c) && (i_commit.start_chosen || i_commit.stop_chosen)
        |=> slot_op_r[c] == SLOT_NONE);
    hold_only_active :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_vld_r[c] |-> st_r[c] == CH_ACTIVE);
    tail_not_active :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_r[c] |-> st_r[c] != CH_ACTIVE);
    tail_keeps_progress :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_r[c] |-> prog_vld_r[c]);
    tail_before_new_start :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        tail_r[c] |-> !start_chosen_r[c]
        && !(i_apply.vld && i_apply_chan == CHAN_IDX_W'(c) && i_apply.start));
    tail_progress_by_start :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        tail_r[c] && st_r[c] == CH_ARMED && !(take_vld_r && take_chan_r == CHAN_IDX_W'(c))
        |-> !sidx_later(
        prog_r[c], stream_r[c] == STREAM_WIDE ? slot_idx_r[c] : wide_idx(slot_idx_r[c])
    ));
    for (genvar e = 0; e < 2; e++) begin : g_entry
      chosen_update_leaves_by_issue :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          q_chosen_r[c][e] && !(i_apply.vld && i_apply_chan == CHAN_IDX_W'(c)
          && (i_apply.q_clear[e] || i_apply.stop)) && !i_break && !overrun_stop[c]
          && !(i_judge.vld && i_judge_chan == CHAN_IDX_W'(c) && i_judge.start)
          |=> q_chosen_r[c][e] && q_vld_r[c][e]);
      update_kept_until_issue :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          q_vld_r[c][e] && !q_chosen_r[c][e] && !(i_judge.vld && i_judge_chan == CHAN_IDX_W'(c)
          && (i_judge.q_remove[e] || i_judge.cancel_start || i_judge.start)) && !i_break
          && !overrun_stop[c]
          |=> q_vld_r[c][e] && $stable(
          q_idx_r[c][e]
      ));
    end
  end
`endif

endmodule
