// Command judge: takes one arm at a time from the host, the handoff or the loop engine and rules on it.
module chb_sched_judge
  import chb_pkg::*;
  import chb_sched_pkg::*;
#(
    parameter  int CHANNELS   = NUM_CHAN,
    localparam int CHAN_IDX_W = $clog2(CHANNELS)
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_break,
    input  logic        [  CHANNELS-1:0] i_stopped,         // overrun stops this cycle
    // arm sources
    input  logic                         i_host_vld,
    input  arm_t                         i_host,
    output logic                         o_host_take,
    input  logic                         i_hand_vld,
    input  arm_t                         i_hand,
    output logic                         o_hand_ready,
    input  logic                         i_loop_vld,
    input  arm_t                         i_loop,
    output logic                         o_loop_ready,
    // channel state and environment
    input  chan_view_t  [  CHANNELS-1:0] i_view,
    input  logic        [  CHANNELS-1:0] i_owner,
    input  logic                         i_has_loop,
    input  logic        [          15:0] i_loop_delay,
    input  logic                         i_fe_running,
    input  logic                         i_time_valid,
    input  logic        [           1:0] i_num_streams,
    input  logic                         i_has_wide,
    input  widx_t                        i_wr_word,
    input  widx_t                        i_wr_word2,
    input  sidx_t                        i_epoch_done,
    input  logic                         i_epoch_done_vld,
    // exclusion with the run builder
    input  logic                         i_lock_vld,
    input  logic        [CHAN_IDX_W-1:0] i_lock_chan,
    output logic                         o_busy,
    output logic        [CHAN_IDX_W-1:0] o_busy_chan,
    output logic        [  CHANNELS-1:0] o_arm_mask,        // channels with an arm waiting
    // outcome
    output judge_wr_t                    o_wr,
    output logic        [CHAN_IDX_W-1:0] o_wr_chan,
    output arm_result_t                  o_result,
    output logic        [           1:0] o_result_src,      // 0 host, 1 handoff, 2 loop
    output logic                         o_start_wr,
    output logic        [CHAN_IDX_W-1:0] o_start_addr,
    output start_t                       o_start_data,
    output logic        [           1:0] o_upd_wr,          // one per queue entry
    output logic        [CHAN_IDX_W-1:0] o_upd_addr,
    output upd_t                         o_upd_data
);

  // STAGE VALIDS
  logic s1_r;
  logic s2_r;
  logic s3_r;
  logic [1:0] src_r;
  arm_t arm_r;
  logic [CHAN_IDX_W-1:0] arm_chan;
  assign arm_chan = arm_r.chan[CHAN_IDX_W-1:0];

  // ARBITRATION, loop first because its updates hold a channel
  logic free;
  logic take_loop;
  logic take_hand;
  logic take_host;
  assign free = !s1_r && !s2_r && !s3_r;
  assign take_loop = free && i_loop_vld
      && !(i_lock_vld && i_lock_chan == i_loop.chan[CHAN_IDX_W-1:0]);
  assign take_hand = free && !take_loop && i_hand_vld
      && !(i_lock_vld && i_lock_chan == i_hand.chan[CHAN_IDX_W-1:0]);
  assign take_host = free && !take_loop && !take_hand && i_host_vld
      && !(i_lock_vld && i_lock_chan == i_host.chan[CHAN_IDX_W-1:0]);
  always_comb begin
    o_arm_mask = '0;
    if (i_loop_vld) o_arm_mask[i_loop.chan[CHAN_IDX_W-1:0]] = 1'b1;
    if (i_hand_vld) o_arm_mask[i_hand.chan[CHAN_IDX_W-1:0]] = 1'b1;
    if (i_host_vld) o_arm_mask[i_host.chan[CHAN_IDX_W-1:0]] = 1'b1;
  end

  assign o_loop_ready = take_loop;
  assign o_hand_ready = take_hand;
  assign o_host_take  = take_host;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_r  <= 1'b0;
      src_r <= SRC_HOST;
      arm_r <= '0;
    end else begin
      s1_r <= take_loop || take_hand || take_host;
      if (take_loop) begin
        arm_r <= i_loop;
        src_r <= SRC_LOOP;
      end else if (take_hand) begin
        arm_r <= i_hand;
        src_r <= SRC_HAND;
      end else if (take_host) begin
        arm_r <= i_host;
        src_r <= SRC_HOST;
      end
    end
  end

  // LOOP-DELAY PRODUCT
  // D * rate / 2^32 is formed from two 16-bit partial products in stage 1 and summed in stage 2,
  // because one 16x32 multiply does not fit a cycle. Both factors are taken into flops of their
  // own with the arm, so that each multiply starts at a flop.
  localparam int HALF_W = CODE_RATE_W / 2;
  localparam int DELAY_W = 16;
  logic [CODE_RATE_W-1:0] rate_in;
  logic [CODE_RATE_W-1:0] rate_r;
  logic [DELAY_W-1:0] loop_delay_r;
  logic [HALF_W+DELAY_W-1:0] delay_lo_r;
  logic [HALF_W+DELAY_W-1:0] delay_hi_r;
  always_comb begin
    if (take_loop) rate_in = i_loop.op == OP_START ? i_loop.start.code_rate : i_loop.upd.code_rate;
    else if (take_hand)
      rate_in = i_hand.op == OP_START ? i_hand.start.code_rate : i_hand.upd.code_rate;
    else rate_in = i_host.op == OP_START ? i_host.start.code_rate : i_host.upd.code_rate;
  end
  always_ff @(posedge i_clk) begin
    if (take_loop || take_hand || take_host) begin
      rate_r <= rate_in;
      loop_delay_r <= i_loop_delay;
    end
    delay_lo_r <= (HALF_W + DELAY_W)'(loop_delay_r) * (HALF_W + DELAY_W)'(rate_r[HALF_W-1:0]);
    delay_hi_r <= (HALF_W + DELAY_W)'(loop_delay_r)
        * (HALF_W + DELAY_W)'(rate_r[CODE_RATE_W-1:HALF_W]);
  end

  // STAGE 1: READ THE CHANNEL
  typedef struct packed {
    ch_state_e             st;
    widx_t                 pos;
    logic                  any_chosen;
    slot_op_e              slot_op;
    sidx_t                 slot_idx;
    logic                  stopping;
    logic [1:0]            q_vld;
    sidx_t [1:0]           q_idx;
    logic                  q_head;
    gen_t                  gen;
    stream_t               stream;
    logic [CODE_INT_W-1:0] code_len;
    logic [INT_LEN_W-1:0]  int_len;
  } snap_t;

  snap_t view_r;
  logic  owner_loop_r;
  widx_t old_limit_r;
  widx_t ahead_r;  // start word less the writer word
  always_ff @(posedge i_clk) begin
    view_r <= '{
        st: i_view[arm_chan].st,
        pos: i_view[arm_chan].pos,
        any_chosen: i_view[arm_chan].any_chosen,
        slot_op: i_view[arm_chan].slot_op,
        slot_idx: i_view[arm_chan].slot_idx,
        stopping: i_view[arm_chan].stopping,
        q_vld: i_view[arm_chan].q_vld,
        q_idx: i_view[arm_chan].q_idx,
        q_head: i_view[arm_chan].q_head,
        gen: i_view[arm_chan].gen,
        stream: i_view[arm_chan].stream,
        code_len: i_view[arm_chan].code_len,
        int_len: i_view[arm_chan].int_len
    };
    owner_loop_r <= i_has_loop && i_owner[arm_chan];
    old_limit_r <= arm_r.start.stream == STREAM_WIDE ? i_wr_word2 - WIDX_W'(START_OLD_LAG_WIDE)
        : i_wr_word - WIDX_W'(START_OLD_LAG);
    ahead_r <= arm_r.idx[SIDX_W-1:LANE_W]
        - (arm_r.start.stream == STREAM_WIDE ? i_wr_word2 : i_wr_word);
  end

  // STAGE 2: COMPARES
  logic is_start;
  logic is_stop;
  logic is_update;
  logic is_cancel;
  assign is_start  = arm_r.op == OP_START;
  assign is_stop   = arm_r.op == OP_STOP;
  assign is_update = arm_r.op == OP_UPDATE;
  assign is_cancel = arm_r.op == OP_CANCEL;

  stream_t stream_sel;
  logic [INT_LEN_W-1:0] int_len_sel;
  logic [CODE_INT_W-1:0] code_len_sel;
  assign stream_sel = is_start ? arm_r.start.stream : view_r.stream;
  assign int_len_sel = is_start ? arm_r.start.int_len
      : (arm_r.upd.set_int ? arm_r.upd.int_len : view_r.int_len);
  assign code_len_sel = is_start ? arm_r.start.code_len : view_r.code_len;

  logic f_stream;
  logic f_range_base;
  logic f_owner;
  logic f_stale;
  logic f_state;
  logic f_slot;
  logic f_queue;
  logic f_order;
  logic f_late;
  logic f_old;
  logic [1:0] remove;
  logic upd_entry;
  logic [2*INT_LEN_W+CODE_INT_W-1:0] period_prod;

  always_comb begin
    logic int_bad;
    logic late_vs_t;
    f_stream = !(i_fe_running && i_time_valid
        && (stream_sel < i_num_streams || (stream_sel == STREAM_WIDE && i_has_wide)));

    int_bad = int_len_sel == '0 || int_len_sel > INT_LEN_W'(INT_LEN_MAX);
    f_range_base = 1'b0;
    if (is_start) begin
      f_range_base = arm_r.start.code_rate > CODE_RATE_MAX
          || arm_r.start.code_phase[CODE_PH_W-1:CODE_FRAC_W] >= arm_r.start.code_len
          || arm_r.start.code_len < CODE_INT_W'(CODE_LEN_MIN)
          || arm_r.start.sec_idx > arm_r.start.sec_len_m1 || int_bad;
    end else if (is_update) begin
      f_range_base = arm_r.upd.code_rate > CODE_RATE_MAX || (arm_r.upd.set_int && int_bad);
    end else if (!is_stop && !is_cancel) begin
      f_range_base = 1'b1;
    end

    if (is_update) begin
      f_owner = src_r == SRC_HAND || (src_r == SRC_HOST && owner_loop_r)
          || (src_r == SRC_LOOP && !owner_loop_r);
    end else begin
      f_owner = src_r == SRC_LOOP;
    end
    f_stale = is_update && src_r == SRC_LOOP && arm_r.gen != view_r.gen;

    // a channel whose stop is in a chosen run counts as idle
    if (is_start) f_state = view_r.st != CH_IDLE && !view_r.stopping;
    else if (is_cancel) f_state = view_r.slot_op == SLOT_NONE;
    else f_state = view_r.st == CH_IDLE || view_r.stopping;

    f_slot = view_r.slot_op != SLOT_NONE;
    f_queue = &view_r.q_vld;
    f_order = (view_r.q_vld[0] && !sidx_later(arm_r.idx, view_r.q_idx[0])) ||
        (view_r.q_vld[1] && !sidx_later(arm_r.idx, view_r.q_idx[1])) ||
        (view_r.slot_op == SLOT_START && !sidx_later(arm_r.idx, view_r.slot_idx)) ||
        (view_r.slot_op == SLOT_STOP && !sidx_earlier(arm_r.idx, view_r.slot_idx));

    // the scheduled-through index T is 16 * pos - 1 once a block was chosen, else start - 1
    late_vs_t = view_r.any_chosen ? !sidx_later_prev(arm_r.idx, {view_r.pos, LANE_W'(0)}) :
        !sidx_later_prev(arm_r.idx, view_r.slot_idx);
    f_late = late_vs_t;

    // A start 2^41 words or more ahead of the writer counts as in the past, because a main
    // start that far ahead would look earlier than every channel in the progress minimum.
    f_old = widx_earlier(arm_r.idx[SIDX_W-1:LANE_W], old_limit_r) ||
        (!ahead_r[WIDX_W-1] && |ahead_r[WIDX_W-2:START_AHEAD_LOG2]);

    for (int e = 0; e < 2; e++) begin
      remove[e] = view_r.q_vld[e] && !sidx_earlier(view_r.q_idx[e], arm_r.idx);
    end
    upd_entry = view_r.q_vld == 2'b00 ? view_r.q_head : ~view_r.q_head;

    period_prod = (2 * INT_LEN_W + CODE_INT_W)'(int_len_sel)
        * (2 * INT_LEN_W + CODE_INT_W)'(code_len_sel);
  end

  typedef struct packed {
    logic f_stream;
    logic f_range_base;
    logic f_owner;
    logic f_stale;
    logic f_state;
    logic f_slot;
    logic f_queue;
    logic f_order;
    logic f_late;
    logic f_old;
    logic [1:0] remove;
    logic upd_entry;
    logic loop_check;
  } flags_t;

  flags_t fl_r;
  logic [2*INT_LEN_W+CODE_INT_W-1:0] period_r;
  logic [16+CODE_RATE_W-33:0] delay_r;
  arm_t arm2_r;
  gen_t gen2_r;
  slot_op_e slot_op2_r;
  logic [1:0] q_vld2_r;
  logic [1:0] src2_r;

  // A break between the read and the write discards the command, which is refused as stream as if
  // judged after the break. An overrun stop of the channel discards a stop, update or cancel,
  // refused as state. A start is still written, because the stop leaves the channel idle.
  typedef struct packed {
    logic by_break;
    logic by_stop;
  } kill_t;
  kill_t kill_r;
  kill_t kill_now;
  logic  kill;
  assign kill_now = '{by_break: i_break, by_stop: i_stopped[arm_chan] && arm_r.op != OP_START};
  assign kill = |(kill_r | kill_now);
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_r   <= 1'b0;
      kill_r <= '0;
    end else begin
      s2_r <= s1_r;
      if (take_loop || take_hand || take_host) kill_r <= '0;
      else if (s1_r || s2_r || s3_r) kill_r <= kill_r | kill_now;
    end
  end

  always_ff @(posedge i_clk) begin
    fl_r <= '{
        f_stream: f_stream,
        f_range_base: f_range_base,
        f_owner: f_owner,
        f_stale: f_stale,
        f_state: f_state,
        f_slot: f_slot,
        f_queue: f_queue,
        f_order: f_order,
        f_late: f_late,
        f_old: f_old,
        remove: remove,
        upd_entry: upd_entry,
        loop_check: owner_loop_r && (is_start || is_update)
    };
    period_r <= period_prod;
    delay_r <= (16 + CODE_RATE_W - 32)'((delay_hi_r + (HALF_W + DELAY_W)'(delay_lo_r >> HALF_W))
        >> HALF_W);
    arm2_r <= arm_r;
    gen2_r <= view_r.gen;
    slot_op2_r <= view_r.slot_op;
    q_vld2_r <= view_r.q_vld;
    src2_r <= src_r;
  end

  // EPOCH RULE
  // The completed epoch is taken into flops at the port and compared in stage 3, where those
  // flops hold the value that stage 2 saw at the port, so every ruling stays in its cycle. In
  // stage 2 the index compare sat behind the port's input delay and the layout's hold buffers,
  // and missed setup.
  sidx_t epoch_done_r;
  logic  epoch_done_vld_r;
  logic  f_epoch;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_done_vld_r <= 1'b0;
    end else begin
      epoch_done_vld_r <= i_epoch_done_vld;
    end
    epoch_done_r <= i_epoch_done;
  end

  // EPOCH AGE
  // The rule ends once the word of the epoch lies 2^41 words or more before the writer. The
  // difference is taken from the epoch's flops, not from its port, whose hold buffers left no
  // time for the 44-bit subtract. The flag it sets is sticky until the epoch or its valid
  // changes, because the difference wraps at 2^44 words. In the cycle after a change both the
  // flag and the difference still belong to the old epoch, so neither is used.
  widx_t epoch_gap_r;  // writer word less the word of the epoch
  sidx_t epoch_prev_r;
  logic  epoch_prev_vld_r;
  logic  epoch_new;
  logic  epoch_far;
  logic  epoch_stale_r;
  assign epoch_new = epoch_done_r != epoch_prev_r || epoch_done_vld_r != epoch_prev_vld_r;
  assign epoch_far = !epoch_gap_r[WIDX_W-1] && |epoch_gap_r[WIDX_W-2:EPOCH_AGE_LOG2];
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_prev_vld_r <= 1'b0;
      epoch_stale_r    <= 1'b0;
    end else begin
      epoch_prev_vld_r <= epoch_done_vld_r;
      epoch_stale_r    <= (epoch_far || epoch_stale_r) && !epoch_new;
    end
    epoch_gap_r  <= i_wr_word - epoch_done_r[SIDX_W-1:LANE_W];
    epoch_prev_r <= epoch_done_r;
  end

  // a wide start compares with the epoch's wide sample 2E
  assign f_epoch = epoch_done_vld_r && !(epoch_stale_r && !epoch_new) && !sidx_later(
      arm2_r.idx, arm2_r.start.stream == STREAM_WIDE ? wide_idx(epoch_done_r) : epoch_done_r
  );

  // STAGE 3: DECISION IN RULE ORDER
  cmd_result_e res;
  logic f_range;
  always_comb begin
    logic op_start;
    logic op_stop;
    logic op_update;
    op_start = arm2_r.op == OP_START;
    op_stop = arm2_r.op == OP_STOP;
    op_update = arm2_r.op == OP_UPDATE;
    // the integration must be longer than the loop delay: int_len * L * 2^32 > D * rate
    f_range = fl_r.f_range_base
        || (fl_r.loop_check && !(period_r > (2 * INT_LEN_W + CODE_INT_W)'(delay_r)));
    if (fl_r.f_stream) res = RES_STREAM;
    else if (f_range) res = RES_RANGE;
    else if (fl_r.f_owner) res = RES_OWNER;
    else if (fl_r.f_stale) res = RES_STALE;
    else if (fl_r.f_state) res = RES_STATE;
    else if ((op_start || op_stop) && fl_r.f_slot) res = RES_SLOT_FULL;
    else if (op_update && fl_r.f_queue) res = RES_QUEUE_FULL;
    else if (op_update && fl_r.f_order) res = RES_ORDER;
    else if ((op_stop || op_update) && fl_r.f_late) res = RES_LATE;
    else if (op_start && fl_r.f_old) res = RES_START_OLD;
    else if (op_start && f_epoch) res = RES_START_EPOCH;
    else res = RES_ACCEPTED;
  end

  // a command caught by a break or an overrun stop is judged against the state after it
  cmd_result_e outcome;
  always_comb begin
    outcome = res;
    if (kill_r.by_break || kill_now.by_break) outcome = RES_STREAM;
    else if ((kill_r.by_stop || kill_now.by_stop)
        && !(res inside {RES_STREAM, RES_RANGE, RES_OWNER, RES_STALE}))
      outcome = RES_STATE;
  end

  logic accept;
  logic [1:0] disc;
  judge_wr_t wr_nxt;
  assign accept = outcome == RES_ACCEPTED;

  always_comb begin
    wr_nxt = '0;
    disc = '0;
    wr_nxt.vld = s3_r && !kill;
    wr_nxt.idx = arm2_r.idx;
    wr_nxt.stream = arm2_r.start.stream;
    wr_nxt.code_len = arm2_r.start.code_len;
    wr_nxt.set_int = arm2_r.op == OP_START || arm2_r.upd.set_int;
    wr_nxt.int_len = arm2_r.op == OP_START ? arm2_r.start.int_len : arm2_r.upd.int_len;
    wr_nxt.upd_entry = fl_r.upd_entry;
    wr_nxt.hold_release = src2_r == SRC_LOOP && arm2_r.op == OP_UPDATE && arm2_r.gen == gen2_r;
    if (accept) begin
      unique case (arm2_r.op)
        OP_START:  wr_nxt.start = 1'b1;
        OP_STOP: begin
          wr_nxt.stop = 1'b1;
          wr_nxt.q_remove = fl_r.remove;
          disc = 2'(fl_r.remove[0]) + 2'(fl_r.remove[1]);
        end
        OP_UPDATE: wr_nxt.update = 1'b1;
        OP_CANCEL: begin
          wr_nxt.cancel = 1'b1;
          wr_nxt.cancel_start = slot_op2_r == SLOT_START;
          if (slot_op2_r == SLOT_START) disc = 2'(q_vld2_r[0]) + 2'(q_vld2_r[1]);
        end
        default:   ;
      endcase
    end
  end

  // STAGE 4: WRITE
  judge_wr_t wr_r;
  logic [CHAN_IDX_W-1:0] wr_chan_r;
  arm_result_t result_r;
  logic [1:0] result_src_r;
  start_t start_data_r;
  upd_t upd_data_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_r         <= 1'b0;
      wr_r         <= '0;
      wr_chan_r    <= '0;
      result_r     <= '0;
      result_src_r <= SRC_HOST;
    end else begin
      s3_r <= s2_r;
      wr_r <= wr_nxt;
      wr_chan_r <= arm2_r.chan[CHAN_IDX_W-1:0];
      result_r <= '{
          vld: s3_r,
          chan: arm2_r.chan,
          op: arm2_r.op,
          result: outcome,
          discarded: disc
      };
      result_src_r <= src2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    start_data_r     <= arm2_r.start;
    start_data_r.gen <= gen2_r + 1'b1;
    upd_data_r       <= arm2_r.upd;
  end

  assign o_wr = wr_r;
  assign o_wr_chan = wr_chan_r;
  assign o_result = result_r;
  assign o_result_src = result_src_r;
  assign o_start_wr = o_wr.vld && o_wr.start;
  assign o_start_addr = wr_chan_r;
  assign o_start_data = start_data_r;
  assign o_upd_wr = (o_wr.vld && o_wr.update) ? (2'b01 << wr_r.upd_entry) : 2'b00;
  assign o_upd_addr = wr_chan_r;
  assign o_upd_data = upd_data_r;

  assign o_busy = s1_r || s2_r || s3_r || wr_r.vld;
  assign o_busy_chan = arm_chan;

  // ASSERTIONS
`ifndef SYNTHESIS
  one_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {take_loop, take_hand, take_host}
  ));
  one_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({s1_r, s2_r, s3_r}));
  take_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (take_loop || take_hand || take_host) |-> free);
  chan_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_r |=> arm2_r.chan == $past(
      arm_r.chan
  ));
  result_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_r |=> result_r.vld);
`endif

endmodule
