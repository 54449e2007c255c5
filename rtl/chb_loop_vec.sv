// Vector tracking: common state, commit judge, set slots, retirement and the sweep.
module chb_loop_vec
  import chb_pkg::*;
  import chb_loop_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  reg_req_t                    i_reg,           // VEC_* and VEC_GEOM only
    output reg_rsp_t                    o_reg,
    input  logic                        i_break,
    input  logic                        i_time_valid,
    input  sidx_t                       i_time_now,
    input  logic        [         15:0] i_loop_delay,
    input  sidx_t                       i_progress_min,  // wide samples
    input  logic                        i_progress_vld,
    input  logic        [ NUM_CHAN-1:0] i_chan_busy,
    input  gen_t        [ NUM_CHAN-1:0] i_gen,
    input  logic        [ NUM_CHAN-1:0] i_wide,
    input  logic                        i_take,          // a dump enters the queue
    input  logic                        i_done,          // a dump leaves the filters
    // Coefficient A of a sweep row
    output logic                        o_coef_rd,
    output chan_t                       o_coef_chan,
    input  logic                        i_coef_gnt,
    input  logic                        i_coef_vld,
    input  coef_t                       i_coef,
    output vec_sets_t                   o_sets,
    output logic        [VEC_AGE_W-1:0] o_age,
    output vec_row_wr_t                 o_row_wr,
    output logic                        o_irq_refused
);

  localparam int COUNT_W = VEC_SET_W + 1;
  localparam int AHEAD_W = 45;  // S lies less than 2^45 samples after TIME_NOW + LOOP_DELAY

  // DECODE
  logic req_geom;
  logic [3:0] req_word;
  logic reg_wr;
  logic commit_req;

  assign req_geom   = i_reg.addr[12:11] == 2'b11;
  assign req_word   = i_reg.addr[5:2];
  assign reg_wr     = i_reg.vld && i_reg.we && !req_geom;
  assign commit_req = reg_wr && req_word == 4'((REG_VEC_COMMIT_HI - REG_VEC_STATUS) >> 2);

  // COMMON STATE AND SETTINGS
  vec_state_t state_r;
  logic [VEC_AGE_W-1:0] age_r;
  logic [31:0] commit_lo_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= '0;
      age_r       <= VEC_AGE_RESET;
      commit_lo_r <= '0;
    end else if (reg_wr) begin
      unique casez (req_word)
        4'd1: age_r <= i_reg.wdata[VEC_AGE_W-1:0];
        4'd2: commit_lo_r <= i_reg.wdata;
        4'b01??: state_r.rate[req_word[1:0]] <= i_reg.wdata;
        4'b10??: state_r.slope[req_word[1:0]] <= i_reg.wdata;
        4'b11??: state_r.code[req_word[1:0]] <= i_reg.wdata;
        default: ;
      endcase
    end
  end

  assign o_age = age_r;

  // SET SLOTS
  // Sets are held in commit order from oldest_r, and retire and are freed in that order, so the
  // next free slot is always oldest_r + count_r.
  logic [VEC_SETS-1:0] held_r;
  logic [VEC_SETS-1:0] ready_r;
  logic [VEC_SETS-1:0] aborted_r;
  logic [VEC_SETS-1:0] cleared_r;
  logic [VEC_SETS-1:0] marked_r;
  mark_t marker_r[VEC_SETS];
  sidx_t start_r[VEC_SETS];
  vec_set_t oldest_r;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] retired_r;  // sets from the oldest on that have retired
  vec_set_t next_set;
  vec_set_t newest_set;

  assign next_set   = oldest_r + VEC_SET_W'(count_r);
  assign newest_set = next_set - 1'b1;

  // COMMIT JUDGE
  // The request cycle forms S, S - LOOP_DELAY and the compare with every held S, and the judge
  // rules in the next cycle with TIME_NOW of the request cycle, which the host cannot tell from
  // that of the judgment.
  logic judge_r;
  sidx_t commit_s_r;
  sidx_t limit_r;  // S - LOOP_DELAY
  sidx_t now_r;
  logic later_sets_r;
  logic sweep_busy;
  logic stream_ok;
  logic late_ok;
  logic accept;
  commit_result_e result;
  commit_result_e result_r;
  logic refused_r;
  sidx_t commit_s;
  sidx_t now_diff;

  assign commit_s = {i_reg.wdata[SIDX_W-33:0], commit_lo_r};

  logic later_sets;

  always_comb begin
    later_sets = 1'b1;
    for (int s = 0; s < VEC_SETS; s++) begin
      if (held_r[s] && !sidx_later(commit_s, start_r[s])) later_sets = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) judge_r <= 1'b0;
    else judge_r <= commit_req;
  end

  always_ff @(posedge i_clk) begin
    if (commit_req) begin
      commit_s_r   <= commit_s;
      limit_r      <= commit_s - SIDX_W'(i_loop_delay);
      now_r        <= i_time_now;
      later_sets_r <= later_sets;
    end
  end

  assign now_diff  = limit_r - now_r;
  assign late_ok   = now_diff[SIDX_W-1:AHEAD_W] == '0 && now_diff != '0 && later_sets_r;
  assign stream_ok = i_time_valid && !i_break && (cleared_r & held_r) == '0;

  always_comb begin
    if (!stream_ok) result = COMMIT_STREAM;
    else if (sweep_busy) result = COMMIT_BUSY;
    else if (count_r == COUNT_W'(VEC_SETS)) result = COMMIT_FULL;
    else if (!late_ok) result = COMMIT_LATE;
    else result = COMMIT_ACCEPTED;
  end

  assign accept = judge_r && result == COMMIT_ACCEPTED;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_r  <= COMMIT_ACCEPTED;
      refused_r <= 1'b0;
    end else begin
      if (judge_r) result_r <= result;
      refused_r <= judge_r && result != COMMIT_ACCEPTED;
    end
  end

  assign o_irq_refused = refused_r;

  // SHADOW
  vec_state_t shadow_r;
  gen_t [NUM_CHAN-1:0] gen_r;
  logic [NUM_CHAN-1:0] wide_r;

  always_ff @(posedge i_clk) begin
    if (accept) begin
      shadow_r <= state_r;
      gen_r    <= i_gen;
      wide_r   <= i_wide;
    end
  end

  // SWEEP
  logic sweep_done;
  logic geom_done;
  logic [31:0] geom_rdata;

  chb_loop_vec_sweep u_sweep (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (accept),
      .i_set       (next_set),
      .i_state     (shadow_r),
      .i_gen       (gen_r),
      .i_wide      (wide_r),
      .i_abort     (i_break),
      .o_busy      (sweep_busy),
      .o_done      (sweep_done),
      .i_geom_vld  (i_reg.vld && req_geom),
      .i_geom_we   (i_reg.we),
      .i_geom_addr (i_reg.addr[GEOM_AW+1:2]),
      .i_geom_wdata(i_reg.wdata),
      .o_geom_done (geom_done),
      .o_geom_rdata(geom_rdata),
      .o_coef_rd   (o_coef_rd),
      .o_coef_chan (o_coef_chan),
      .i_coef_gnt  (i_coef_gnt),
      .i_coef_vld  (i_coef_vld),
      .i_coef      (i_coef),
      .o_row_wr    (o_row_wr)
  );

  // RETIREMENT
  // The oldest set that has not retired does so once a later set is held and the progress of
  // every channel has passed that set's S, in wide samples. A run still in the correlator then
  // can hold a dump that needs the retiring set, so the retirement waits until every channel
  // that was busy has left the correlator once, and then marks the set with the count of dumps
  // taken. The set is freed when the engine has finished that many dumps. A stream break marks
  // every held set in the same way.
  sidx_t progress_r;
  logic progress_vld_r;
  logic passed_r;
  vec_set_t passed_set_r;  // the later set that passed_r compared with
  vec_set_t cand_set;
  vec_set_t later_set;
  logic can_retire;
  logic draining_r;
  logic drain_all_r;
  logic [NUM_CHAN-1:0] drain_mask_r;
  logic drain_end;
  mark_t taken_r;
  mark_t done_r;
  mark_t oldest_ahead;
  logic free_oldest;

  assign cand_set = oldest_r + VEC_SET_W'(retired_r);
  assign later_set = cand_set + 1'b1;
  assign can_retire = !draining_r && retired_r + 1'b1 < count_r && passed_r
      && passed_set_r == later_set;
  assign drain_end = draining_r && drain_mask_r == '0;

  always_ff @(posedge i_clk) begin
    progress_r <= i_progress_min;
    progress_vld_r <= i_progress_vld;
    passed_r <= held_r[later_set] && (!progress_vld_r || sidx_later(
        progress_r, {start_r[later_set][SIDX_W-2:0], 1'b0}
    ));
    passed_set_r <= later_set;
  end

  assign oldest_ahead = done_r - marker_r[oldest_r];
  assign free_oldest  = count_r != '0 && marked_r[oldest_r] && !oldest_ahead[MARK_W-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r      <= '0;
      done_r       <= '0;
      draining_r   <= 1'b0;
      drain_all_r  <= 1'b0;
      drain_mask_r <= '0;
    end else begin
      taken_r <= taken_r + MARK_W'(i_take);
      done_r  <= done_r + MARK_W'(i_done);
      if (i_break && count_r != '0) begin
        draining_r   <= 1'b1;
        drain_all_r  <= 1'b1;
        drain_mask_r <= i_chan_busy;
      end else if (can_retire) begin
        draining_r   <= 1'b1;
        drain_all_r  <= 1'b0;
        drain_mask_r <= i_chan_busy;
      end else if (drain_end) begin
        draining_r <= 1'b0;
      end else begin
        drain_mask_r <= drain_mask_r & i_chan_busy;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r    <= '0;
      ready_r   <= '0;
      aborted_r <= '0;
      cleared_r <= '0;
      marked_r  <= '0;
      oldest_r  <= '0;
      count_r   <= '0;
      retired_r <= '0;
      for (int s = 0; s < VEC_SETS; s++) begin
        marker_r[s] <= '0;
        start_r[s]  <= '0;
      end
    end else begin
      automatic logic [COUNT_W-1:0] count_nxt = count_r;
      automatic logic [COUNT_W-1:0] retired_nxt = retired_r;

      // free
      if (free_oldest) begin
        held_r[oldest_r]    <= 1'b0;
        ready_r[oldest_r]   <= 1'b0;
        aborted_r[oldest_r] <= 1'b0;
        cleared_r[oldest_r] <= 1'b0;
        marked_r[oldest_r]  <= 1'b0;
        oldest_r            <= oldest_r + 1'b1;
        count_nxt   = count_nxt - 1'b1;
        retired_nxt = retired_nxt - 1'b1;
      end

      // marks at the end of a drain
      if (drain_end && !i_break) begin
        for (int s = 0; s < VEC_SETS; s++) begin
          if (held_r[s] && (drain_all_r || vec_set_t'(s) == cand_set)) begin
            marked_r[s] <= 1'b1;
            marker_r[s] <= taken_r;
          end
        end
        if (!drain_all_r) retired_nxt = retired_nxt + 1'b1;
      end

      // sweep end
      if (sweep_done) ready_r[newest_set] <= 1'b1;

      // commit
      if (accept) begin
        held_r[next_set]    <= 1'b1;
        ready_r[next_set]   <= 1'b0;
        aborted_r[next_set] <= 1'b0;
        cleared_r[next_set] <= 1'b0;
        marked_r[next_set]  <= 1'b0;
        start_r[next_set]   <= commit_s_r;
        count_nxt = count_nxt + 1'b1;
      end

      // stream break
      if (i_break) begin
        cleared_r <= held_r;
        if (sweep_busy) aborted_r[newest_set] <= 1'b1;
        retired_nxt = count_nxt;
      end

      count_r   <= count_nxt;
      retired_r <= retired_nxt;
    end
  end

  always_comb begin
    o_sets.held     = held_r;
    o_sets.ready    = ready_r & ~aborted_r;
    o_sets.oldest   = oldest_r;
    o_sets.count    = count_r;
    o_sets.sweeping = sweep_busy;
    for (int s = 0; s < VEC_SETS; s++) o_sets.start[s] = start_r[s];
  end

  // REGISTER READ AND RESPONSE
  vec_status_t status;
  logic [31:0] rdata;
  reg_rsp_t rsp_r;

  assign status = '{result: result_r, busy: sweep_busy, held: count_r};

  always_comb begin
    unique casez (req_word)
      4'd0: rdata = 32'(status);
      4'd1: rdata = 32'(age_r);
      4'd2: rdata = commit_lo_r;
      4'b01??: rdata = state_r.rate[req_word[1:0]];
      4'b10??: rdata = state_r.slope[req_word[1:0]];
      4'b11??: rdata = state_r.code[req_word[1:0]];
      default: rdata = '0;
    endcase
  end

  // A commit is answered after its judgment and a geometry access when the table has taken it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r <= '0;
    end else begin
      rsp_r.vld   <= (i_reg.vld && !req_geom && !commit_req) || judge_r;
      rsp_r.rdata <= i_reg.vld && !i_reg.we ? rdata : '0;
    end
  end

  always_comb begin
    o_reg.vld   = rsp_r.vld || geom_done;
    o_reg.rdata = geom_done ? geom_rdata : rsp_r.rdata;
  end

  logic unused_vec;
  assign unused_vec = ^{i_reg.addr[16:13], i_reg.addr[1:0]};

  // ASSERTIONS
`ifndef SYNTHESIS
  // Refusal order: stream, busy, full, late
  judged_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      judge_r |-> (result == COMMIT_STREAM) == !stream_ok
      && (result == COMMIT_BUSY) == (stream_ok && sweep_busy)
      && (result == COMMIT_FULL) == (stream_ok && !sweep_busy && count_r == COUNT_W'(VEC_SETS))
      && (result == COMMIT_LATE) == (stream_ok && !sweep_busy && count_r != COUNT_W'(VEC_SETS)
      && !late_ok));

  // A fifth set is never taken, and a commit takes a free slot.
  at_most_four :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(VEC_SETS));

  commit_takes_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !held_r[next_set]);

  held_matches_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(held_r) == 32'(count_r));

  // No set is freed while a dump taken before its mark is still in the engine.
  freed_after_mark :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_oldest |-> (held_r[oldest_r] && marked_r[oldest_r] && done_r == marker_r[oldest_r])
      || $past(
      free_oldest
  ));

  mark_not_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drain_end |-> mark_t'(taken_r - done_r) <= mark_t'(QUEUE_DEPTH + SLOTS + 1));

  only_newest_swept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sweep_busy |-> held_r[newest_set] && !ready_r[newest_set]);

  retired_within_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retired_r <= count_r);

  one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_req |=> !i_reg.vld);

  accepted_near :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> now_diff[SIDX_W-1:AHEAD_W] == '0 && now_diff != '0);
`endif

endmodule
