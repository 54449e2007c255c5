// Formal wrapper of the whole scheduler with its host, handoff, loop engine and correlator free.
module chb_sched_fv
  import chb_pkg::*;
  import chb_sched_pkg::*;
#(
    parameter  int CHANNELS = 2,
    parameter  int IDX_W    = 8,                 // free low bits of a sample index
    localparam int SEL_W    = $clog2(CHANNELS),
    localparam int WORDS_W  = IDX_W - LANE_W
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_break,
    input logic                i_fe_running,
    input logic                i_time_valid,
    input logic                i_has_loop,
    input logic                i_has_wide,
    input logic [CHANNELS-1:0] i_owner,
    input logic                i_wr_step,
    // host register accesses
    input logic                i_host_vld,
    input logic [         2:0] i_host_sel,
    input logic [   IDX_W-1:0] i_host_data,
    // handoff starts and loop engine updates
    input logic                i_hand_vld,
    input logic [   SEL_W-1:0] i_hand_chan,
    input logic [   IDX_W-1:0] i_hand_idx,
    input logic [         1:0] i_hand_stream,
    input logic                i_loop_vld,
    input logic [   SEL_W-1:0] i_loop_chan,
    input logic [   IDX_W-1:0] i_loop_idx,
    input logic [         1:0] i_loop_tag,
    input logic [   GEN_W-1:0] i_loop_gen,
    // correlator and code generator
    input logic                i_prime_ready,
    input logic                i_prime_done_vld,
    input logic [   SEL_W-1:0] i_prime_done_chan,
    input logic                i_corr_retire_vld,
    input logic [   SEL_W-1:0] i_corr_retire_chan,
    input logic                i_code_retire_vld,
    input logic [   SEL_W-1:0] i_code_retire_chan,
    input logic                i_overrun_vld,
    input logic [   SEL_W-1:0] i_overrun_chan,
    input logic                i_dump_vld,
    input logic [   SEL_W-1:0] i_dump_chan,
    input logic [   GEN_W-1:0] i_dump_gen,
    input logic [   IDX_W-1:0] i_dump_idx,
    input logic [         6:0] i_dump_free,
    // epochs
    input logic [         1:0] i_epoch_vld,
    input logic [   IDX_W-1:0] i_epoch_idx,
    input logic [         1:0] i_epoch_open,
    input logic                i_epoch_done_vld,
    input logic [   IDX_W-1:0] i_epoch_done
);

  // Tracked updates carry a tag in the two low bits of their carrier rate.
  localparam logic [1:0] TAG_A = 2'b01;
  localparam logic [1:0] TAG_B = 2'b10;
  localparam int TRACKED = 2;

  // RESET
  // The first two cycles are a reset, so the unit never leaves reset from an unknown state.
  // Later resets are free.
  logic [1:0] reset_edges_r = '0;
  logic       rst_n;

  always_ff @(posedge i_clk) reset_edges_r <= {reset_edges_r[0], 1'b1};

  assign rst_n = reset_edges_r[1] && i_rst_n;

  // BUILD CHOICES
  // Whether the loop engine exists and which channels it owns are chosen in reset and then held,
  // since the owner of a channel may change only while it is idle.
  logic                has_loop_r;
  logic                has_wide_r;
  logic [CHANNELS-1:0] owner_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      has_loop_r <= i_has_loop;
      has_wide_r <= i_has_wide;
      owner_r    <= i_owner;
    end
  end

  // RING WRITER
  // Both wide words of a main word are written with it.
  logic  [WORDS_W-1:0] wr_word_r;
  widx_t               wr_word2;

  assign wr_word2 = widx_t'(wr_word_r) << 1;

  always_ff @(posedge i_clk) begin
    if (!rst_n) wr_word_r <= '0;
    else if (i_wr_step && wr_word_r != '1) wr_word_r <= wr_word_r + 1'b1;
  end

  // UNIT
  reg_req_t                        reg_req;
  reg_rsp_t                        reg_rsp;
  logic        [CHANNELS-1:0]      chan_idle;
  chan_evt_t                       pf;
  blk_t                            blk;
  logic                            prime_vld;
  prime_t                          prime;
  chan_evt_t                       prime_done;
  chan_evt_t                       corr_retire;
  chan_evt_t                       code_retire;
  chan_evt_t                       overrun;
  dump_evt_t                       dump_evt;
  logic        [         1:0]      epoch_vld;
  sidx_t       [         1:0]      epoch_idx;
  sidx_t                           progress_min;
  logic                            progress_vld;
  logic        [         1:0][6:0] latch_cnt;
  logic                            hand_vld;
  arm_t                            hand;
  logic                            hand_ready;
  arm_result_t                     hand_result;
  logic                            loop_vld;
  arm_t                            loop;
  logic                            loop_ready;
  arm_result_t                     loop_result;
  logic        [        15:0]      loop_delay;
  logic        [CHANNELS-1:0]      overrun_stop;
  logic                            irq_refused;
  logic                            irq_overrun;

  chb_sched #(
      .CHANNELS(CHANNELS)
  ) u_sched (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_reg           (reg_req),
      .o_reg           (reg_rsp),
      .i_fe_running    (i_fe_running),
      .i_break         (i_break),
      .i_time_valid    (i_time_valid),
      .i_num_streams   (2'd2),
      .i_has_loop      (has_loop_r),
      .i_has_wide      (has_wide_r),
      .i_wr_word       (widx_t'(wr_word_r)),
      .i_wr_word2      (wr_word2),
      .i_ring_run      ('0),
      .i_owner         (owner_r),
      .i_cfg_ignored   ('0),
      .o_chan_idle     (chan_idle),
      .o_pf            (pf),
      .o_blk           (blk),
      .o_prime_vld     (prime_vld),
      .o_prime         (prime),
      .i_prime_ready   (i_prime_ready),
      .i_prime_done    (prime_done),
      .i_corr_retire   (corr_retire),
      .i_code_retire   (code_retire),
      .i_overrun       (overrun),
      .i_dump_evt      (dump_evt),
      .i_dump_free     (i_dump_free),
      .i_epoch_vld     (epoch_vld),
      .i_epoch_idx     (epoch_idx),
      .i_epoch_open    (i_epoch_open),
      .i_epoch_done    (sidx_t'(i_epoch_done)),
      .i_epoch_done_vld(i_epoch_done_vld),
      .o_progress_min  (progress_min),
      .o_progress_vld  (progress_vld),
      .o_latch_cnt     (latch_cnt),
      .i_hand_vld      (hand_vld),
      .i_hand          (hand),
      .o_hand_ready    (hand_ready),
      .o_hand_result   (hand_result),
      .i_loop_vld      (loop_vld),
      .i_loop          (loop),
      .o_loop_ready    (loop_ready),
      .o_loop_result   (loop_result),
      .o_loop_delay    (loop_delay),
      .o_overrun_stop  (overrun_stop),
      .o_irq_refused   (irq_refused),
      .o_irq_overrun   (irq_overrun)
  );

  // A latch slot is opened only while it holds no epoch, and the second slot sits one block
  // after the first.
  assign epoch_vld = i_epoch_vld & ~i_epoch_open;
  assign epoch_idx[0] = sidx_t'(i_epoch_idx);
  assign epoch_idx[1] = sidx_t'(i_epoch_idx) + sidx_t'(LANES);

  // TAG RESERVATION
  // Tag A goes to one update and tag B to one update judged after it, so every tracked update
  // is unique. A tag is reserved when the host issues its update or when a port arm carrying it
  // is taken, and tag B only once the judge has taken A. A refused update never enters the
  // queue, so its tag is given out again, tag A only while tag B is unused.
  logic [TRACKED-1:0] tag_used_r;
  logic [TRACKED-1:0] tag_take;
  logic [TRACKED-1:0] tag_release;
  logic               first_taken;

  function automatic logic tag_free(input logic [1:0] tag, input logic [TRACKED-1:0] used,
                                    input logic older_taken);
    return tag != 2'b11 && !(tag[0] && used[0]) && !(tag[1] && (used[1] || !older_taken));
  endfunction

  // HOST
  // One access at a time. Payload registers get legal start values, so starts from the host can
  // be accepted, and the carrier rate carries the tag.
  logic                host_wait_r;
  logic                host_req;
  logic    [      1:0] host_tag_r;
  logic    [IDX_W-1:0] host_idx_r;
  logic    [SEL_W-1:0] host_chan;
  cmd_op_e             host_op;
  logic                host_issue;
  logic                host_issue_ok;
  logic    [      1:0] host_reserve;

  assign host_chan = i_host_data[3+:SEL_W];
  assign host_op = cmd_op_e'(3'(i_host_data[1:0]) + 3'd1);
  assign host_issue = i_host_sel == 3'd4;
  assign host_issue_ok = int'(host_chan) < CHANNELS && (host_op != OP_UPDATE || tag_free(
      host_tag_r, tag_used_r, first_taken
  ));
  assign host_req = i_host_vld && !host_wait_r && (!host_issue || host_issue_ok);
  assign host_reserve = host_req && host_issue && host_op == OP_UPDATE ? host_tag_r : 2'b00;

  always_comb begin
    reg_req = '0;
    reg_req.vld = host_req;
    reg_req.we = 1'b1;
    unique case (i_host_sel)
      3'd0: begin
        reg_req.addr  = REG_CMD_IDX_LO;
        reg_req.wdata = 32'(i_host_data);
      end
      3'd1: begin
        reg_req.addr  = REG_CMD_CARR_RATE;
        reg_req.wdata = 32'(i_host_data[1:0]);
      end
      3'd2: begin
        reg_req.addr  = REG_CMD_CODE;
        reg_req.wdata = {14'd0, i_host_data[1:0], 16'(CODE_LEN_MIN)};
      end
      3'd3: begin
        reg_req.addr  = REG_CMD_INT;
        reg_req.wdata = {22'd0, i_host_data[1:0], 8'd1};
      end
      3'd4: begin
        reg_req.addr  = REG_CMD_ISSUE;
        reg_req.wdata = {21'd0, host_op, 2'd0, CHAN_W'(host_chan)};
      end
      3'd5: begin
        reg_req.addr  = REG_SCHED_MIN_RUN;
        reg_req.wdata = 32'(i_host_data[2:0]);
      end
      3'd6: begin
        reg_req.addr  = REG_LOOP_DELAY;
        reg_req.wdata = 32'(i_host_data);
      end
      default: begin
        reg_req.addr = REG_CMD_RESULT;
        reg_req.we   = 1'b0;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      host_wait_r <= 1'b0;
      host_tag_r  <= '0;
      host_idx_r  <= '0;
    end else begin
      if (host_req) host_wait_r <= 1'b1;
      else if (reg_rsp.vld) host_wait_r <= 1'b0;
      if (host_req && i_host_sel == 3'd0) host_idx_r <= i_host_data;
      if (host_req && i_host_sel == 3'd1) host_tag_r <= i_host_data[1:0];
    end
  end

  // HANDOFF AND LOOP ENGINE
  // The handoff arms starts with legal payloads, the loop engine arms updates.
  logic loop_tag_ok;

  assign loop_tag_ok = tag_free(i_loop_tag, tag_used_r | host_reserve, first_taken);
  assign hand_vld = i_hand_vld && int'(i_hand_chan) < CHANNELS;
  assign loop_vld = i_loop_vld && int'(i_loop_chan) < CHANNELS && loop_tag_ok;

  always_comb begin
    hand = '0;
    hand.chan = CHAN_W'(i_hand_chan);
    hand.op = OP_START;
    hand.idx = sidx_t'(i_hand_idx);
    hand.start.code_len = CODE_INT_W'(CODE_LEN_MIN);
    hand.start.int_len = INT_LEN_W'(1);
    hand.start.stream = i_hand_stream;

    loop = '0;
    loop.chan = CHAN_W'(i_loop_chan);
    loop.op = OP_UPDATE;
    loop.idx = sidx_t'(i_loop_idx);
    loop.upd.carr_rate = CARR_W'(i_loop_tag);
    loop.gen = i_loop_gen;
  end

  // CORRELATOR AND CODE GENERATOR
  // A run retires in each unit only after its last block left the scheduler, a dump closes and an
  // overrun is reported only while a run of its channel is in the correlator, and a prime is
  // reported done only after it was sent. The correlator reports an overrun 13 cycles after its
  // block and retires the run 18 cycles after the last block, and the builder takes only a
  // channel that both units have retired, so an overrun report never meets a run being built for
  // its channel.
  logic [CHANNELS-1:0] corr_run_r;
  logic [CHANNELS-1:0] corr_due_r;
  logic [CHANNELS-1:0] code_due_r;
  logic [CHANNELS-1:0][PRIME_OUT_W-1:0] primes_out_r;
  logic prime_sent;

  assign prime_sent = prime_vld && i_prime_ready;
  assign corr_retire.vld = i_corr_retire_vld && int'(i_corr_retire_chan) < CHANNELS
      && corr_due_r[i_corr_retire_chan];
  assign corr_retire.chan = CHAN_W'(i_corr_retire_chan);
  assign code_retire.vld = i_code_retire_vld && int'(i_code_retire_chan) < CHANNELS
      && code_due_r[i_code_retire_chan];
  assign code_retire.chan = CHAN_W'(i_code_retire_chan);
  assign prime_done.vld = i_prime_done_vld && int'(i_prime_done_chan) < CHANNELS
      && primes_out_r[i_prime_done_chan] != '0;
  assign prime_done.chan = CHAN_W'(i_prime_done_chan);
  assign overrun.vld = i_overrun_vld && int'(i_overrun_chan) < CHANNELS
      && corr_run_r[i_overrun_chan];
  assign overrun.chan = CHAN_W'(i_overrun_chan);
  assign dump_evt.vld = i_dump_vld && int'(i_dump_chan) < CHANNELS && corr_run_r[i_dump_chan];
  assign dump_evt.chan = CHAN_W'(i_dump_chan);
  assign dump_evt.gen = i_dump_gen;
  assign dump_evt.epoch_idx = sidx_t'(i_dump_idx);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      corr_run_r   <= '0;
      corr_due_r   <= '0;
      code_due_r   <= '0;
      primes_out_r <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        automatic logic last_here = blk.vld && blk.last && blk.chan == CHAN_W'(c);
        if (blk.vld && blk.chan == CHAN_W'(c)) corr_run_r[c] <= 1'b1;
        else if (corr_retire.vld && corr_retire.chan == CHAN_W'(c)) corr_run_r[c] <= 1'b0;
        if (last_here) corr_due_r[c] <= 1'b1;
        else if (corr_retire.vld && corr_retire.chan == CHAN_W'(c)) corr_due_r[c] <= 1'b0;
        if (last_here) code_due_r[c] <= 1'b1;
        else if (code_retire.vld && code_retire.chan == CHAN_W'(c)) code_due_r[c] <= 1'b0;
        primes_out_r[c] <= primes_out_r[c]
            + PRIME_OUT_W'(prime_sent && prime.chan == CHAN_W'(c))
            - PRIME_OUT_W'(prime_done.vld && prime_done.chan == CHAN_W'(c));
      end
    end
  end

  // JUDGED COMMANDS
  // The judge takes one arm at a time, so the taken arm's sample and tag are kept until its
  // result. The host's take and result are read inside the unit, since the host sees them only
  // through CMD_RESULT.
  logic                    take;
  logic        [      1:0] take_tag;
  logic        [IDX_W-1:0] take_idx;
  logic        [      1:0] judged_tag_r;
  logic        [IDX_W-1:0] judged_idx_r;
  arm_result_t             result;
  logic                    accepted;
  logic        [SEL_W-1:0] result_chan;

  assign take = u_sched.host_take || (hand_vld && hand_ready) || (loop_vld && loop_ready);
  assign result = u_sched.result;
  assign accepted = result.vld && result.result == RES_ACCEPTED;
  assign result_chan = result.chan[SEL_W-1:0];

  always_comb begin
    take_tag = '0;
    take_idx = host_idx_r;
    if (loop_vld && loop_ready) begin
      take_tag = i_loop_tag;
      take_idx = i_loop_idx;
    end else if (hand_vld && hand_ready) begin
      take_idx = i_hand_idx;
    end else if (u_sched.host_take && u_sched.host_op_r == OP_UPDATE) begin
      take_tag = host_tag_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      tag_used_r   <= '0;
      judged_tag_r <= '0;
      judged_idx_r <= '0;
    end else begin
      if (take) begin
        judged_tag_r <= take_tag;
        judged_idx_r <= take_idx;
      end
      tag_used_r <= (tag_used_r & ~tag_release) | tag_take | host_reserve;
    end
  end

  assign tag_take = loop_vld && loop_ready ? i_loop_tag : 2'b00;

  // STOPS AND STARTS OF EARLIER RUNS
  // Blocks of a run that a break, an overrun stop or a new start left behind can still issue.
  // Until the first block of the next start, blocks of that channel are not held against its
  // updates.
  logic [CHANNELS-1:0] old_run_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      old_run_r <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (i_break || overrun_stop[c] || (accepted && result.op == OP_START
            && result_chan == SEL_W'(c) && !chan_idle[c])) begin
          old_run_r[c] <= 1'b1;
        end else if (blk.vld && blk.start_vld && blk.chan == CHAN_W'(c)) begin
          old_run_r[c] <= 1'b0;
        end
      end
    end
  end

  // TRACKED UPDATES
  // Each tracked update is followed from its take to its application or discard. A stop at or
  // before its sample and a cancelled start discard it, a break discards it at once, and after an
  // overrun stop it may still be applied once by a run already chosen.
  typedef enum logic [2:0] {
    UPD_IDLE,
    UPD_TAKEN,
    UPD_PENDING,
    UPD_LOOSE,
    UPD_DONE,
    UPD_REFUSED,
    UPD_DEAD
  } upd_state_e;

  upd_state_e [TRACKED-1:0] upd_st_r;
  logic [TRACKED-1:0][SEL_W-1:0] upd_chan_r;
  logic [TRACKED-1:0][IDX_W-1:0] upd_idx_r;
  logic [TRACKED-1:0] upd_hit;
  logic [TRACKED-1:0] upd_slot;  // second update of the block
  logic [TRACKED-1:0] upd_twice;
  logic [TRACKED-1:0] upd_at_sample;
  logic [TRACKED-1:0] upd_passed;
  logic [TRACKED-1:0] upd_waiting;
  logic brk_blk_r;

  assign tag_release[0] = upd_st_r[0] == UPD_REFUSED && !tag_used_r[1];
  assign tag_release[1] = upd_st_r[1] == UPD_REFUSED;
  assign first_taken = upd_st_r[0] != UPD_IDLE && !tag_release[0];

  always_comb begin
    for (int t = 0; t < TRACKED; t++) begin
      automatic logic [1:0] tag = 2'b01 << t;
      automatic logic [1:0] hit_k;
      for (int k = 0; k < 2; k++) hit_k[k] = blk.upd_vld[k] && blk.upd[k].carr_rate[1:0] == tag;
      upd_hit[t] = blk.vld && |hit_k;
      upd_slot[t] = !hit_k[0];
      upd_twice[t] = blk.vld && &hit_k;
      upd_at_sample[t] = blk.chan == CHAN_W'(upd_chan_r[t])
          && {blk.word, blk.upd_lane[upd_slot[t]]} == sidx_t'(upd_idx_r[t]);
      upd_waiting[t] = upd_st_r[t] == UPD_PENDING && !old_run_r[upd_chan_r[t]];
      upd_passed[t] = upd_waiting[t] && blk.vld && blk.chan == CHAN_W'(upd_chan_r[t])
          && (blk.word > widx_t'(upd_idx_r[t][IDX_W-1:LANE_W])
          || (blk.stop_vld && !brk_blk_r && !upd_hit[t]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      upd_st_r   <= '{default: UPD_IDLE};
      upd_chan_r <= '0;
      upd_idx_r  <= '0;
    end else begin
      for (int t = 0; t < TRACKED; t++) begin
        automatic upd_state_e st = upd_st_r[t];
        automatic logic here = upd_chan_r[t] == result_chan;
        if (tag_release[t]) st = UPD_IDLE;
        if (result.vld && judged_tag_r[t] && st == UPD_TAKEN) begin
          st = accepted ? UPD_PENDING : UPD_REFUSED;
        end
        if (take && take_tag[t] && st == UPD_IDLE) begin
          st = UPD_TAKEN;
          upd_chan_r[t] <= loop_vld && loop_ready ? i_loop_chan : SEL_W'(u_sched.host_chan_r);
          upd_idx_r[t]  <= take_idx;
        end
        if (upd_hit[t]) begin
          st = UPD_DONE;
        end else if (st == UPD_PENDING || st == UPD_LOOSE) begin
          if (i_break) st = UPD_DEAD;
          else if (accepted && here && result.op == OP_STOP && judged_idx_r <= upd_idx_r[t])
            st = UPD_DEAD;
          else if (accepted && here && result.op == OP_CANCEL && result.discarded != '0)
            st = UPD_DEAD;
          else if (overrun_stop[upd_chan_r[t]]) st = UPD_LOOSE;
        end
        upd_st_r[t] <= st;
      end
    end
  end

  // CONTROL SLOTS
  // An accepted start or stop holds the slot until its run is chosen, it is cancelled, or a
  // break or an overrun stop clears it. A chosen start or stop is applied once at its sample.
  logic [CHANNELS-1:0] slot_vld_r;
  logic [CHANNELS-1:0][IDX_W-1:0] slot_idx_r;
  logic [CHANNELS-1:0] start_chosen_r;
  logic [CHANNELS-1:0] stop_chosen_r;
  logic [CHANNELS-1:0][IDX_W-1:0] chosen_idx_r;
  logic [CHANNELS-1:0] slot_taken;
  logic [CHANNELS-1:0] slot_chosen;
  logic [SEL_W-1:0] blk_chan;

  assign blk_chan = blk.chan[SEL_W-1:0];

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      slot_taken[c] = accepted && result_chan == SEL_W'(c)
          && (result.op == OP_START || result.op == OP_STOP);
      slot_chosen[c] = u_sched.commit.vld && !u_sched.commit.overrun
          && u_sched.commit_chan == SEL_W'(c)
          && (u_sched.commit.start_chosen || u_sched.commit.stop_chosen);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      slot_vld_r     <= '0;
      slot_idx_r     <= '0;
      start_chosen_r <= '0;
      stop_chosen_r  <= '0;
      chosen_idx_r   <= '0;
      brk_blk_r      <= 1'b0;
    end else begin
      brk_blk_r <= u_sched.u_issue.brk;
      for (int c = 0; c < CHANNELS; c++) begin
        if (slot_chosen[c]) begin
          start_chosen_r[c] <= u_sched.commit.start_chosen;
          stop_chosen_r[c]  <= u_sched.commit.stop_chosen;
          chosen_idx_r[c]   <= slot_idx_r[c];
        end
        if (blk.vld && blk_chan == SEL_W'(c) && blk.start_vld) start_chosen_r[c] <= 1'b0;
        if (blk.vld && blk_chan == SEL_W'(c) && blk.stop_vld && !brk_blk_r)
          stop_chosen_r[c] <= 1'b0;
        if (slot_taken[c]) begin
          slot_vld_r[c] <= 1'b1;
          slot_idx_r[c] <= judged_idx_r;
        end
        if (slot_chosen[c] || (accepted && result_chan == SEL_W'(c) && result.op == OP_CANCEL)
            || i_break || overrun_stop[c]) begin
          slot_vld_r[c] <= 1'b0;
        end
        if (i_break) begin
          start_chosen_r[c] <= 1'b0;
          stop_chosen_r[c]  <= 1'b0;
        end
      end
    end
  end

  // CHOICE ACROSS STREAMS
  // The candidate tree shows three cycles later the channel that lagged most in time, with a
  // wide word counting once and a main word twice. The lags are formed here from the positions
  // and write counts the tree read.
  localparam int CHOICE_LAT = 3;
  typedef logic [WIDX_W:0] time_lag_t;

  function automatic time_lag_t time_lag(input widx_t writer, input widx_t pos, input logic wide);
    widx_t words;
    words = writer - pos;
    if (words[WIDX_W-1]) return '0;
    return wide ? {1'b0, words} : {words, 1'b0};
  endfunction

  time_lag_t [CHOICE_LAT-1:0][CHANNELS-1:0] time_lag_r;
  logic [CHOICE_LAT:0] run_r = '0;

  always_ff @(posedge i_clk) begin
    run_r <= {run_r[CHOICE_LAT-1:0], rst_n};
    for (int c = 0; c < CHANNELS; c++) begin
      automatic logic wide = u_sched.view[c].stream == STREAM_WIDE;
      time_lag_r[0][c] <= time_lag(
          wide ? u_sched.wr_word2_r : u_sched.wr_word_r, u_sched.view[c].pos, wide
      );
    end
    for (int d = 1; d < CHOICE_LAT; d++) time_lag_r[d] <= time_lag_r[d-1];
  end

  // ASSERTIONS
  for (genvar c = 0; c < CHANNELS; c++) begin : g_choice
    choice_most_lagging_in_time :
    assert property (@(posedge i_clk) !(&run_r && u_sched.cand_vld && $past(
        u_sched.u_tree.leaf_r[c].vld
    )) || time_lag_r[CHOICE_LAT-1][c] <= time_lag_r[CHOICE_LAT-1][u_sched.cand_chan]);
  end

  for (genvar t = 0; t < TRACKED; t++) begin : g_update
    update_applied_once_at_sample :
    assert property (@(posedge i_clk) !(rst_n && upd_hit[t])
        || ((upd_st_r[t] == UPD_PENDING || upd_st_r[t] == UPD_LOOSE) && upd_at_sample[t]
        && !upd_twice[t]));

    update_not_passed :
    assert property (@(posedge i_clk) !(rst_n && upd_passed[t]));
  end

  updates_in_order :
  assert property (@(posedge i_clk) !(rst_n && upd_hit[1] && upd_st_r[0] == UPD_PENDING
      && upd_chan_r[0] == upd_chan_r[1]) || (upd_hit[0] && !upd_slot[0] && upd_slot[1]));

  for (genvar c = 0; c < CHANNELS; c++) begin : g_slot
    slot_one_owner :
    assert property (@(posedge i_clk) !(rst_n && slot_taken[c]) || !slot_vld_r[c]);

    slot_chosen_once :
    assert property (@(posedge i_clk) !(rst_n && slot_chosen[c]) || slot_vld_r[c]);

    start_applied_once_at_sample :
    assert property (@(posedge i_clk)
        !(rst_n && blk.vld && blk_chan == SEL_W'(c) && blk.start_vld)
        || (start_chosen_r[c] && {blk.word, blk.start_lane} == sidx_t'(chosen_idx_r[c])));

    stop_applied_once_at_sample :
    assert property (@(posedge i_clk)
        !(rst_n && blk.vld && blk_chan == SEL_W'(c) && blk.stop_vld && !brk_blk_r)
        || (stop_chosen_r[c] && {blk.word, blk.stop_lane} == sidx_t'(chosen_idx_r[c])));
  end

  blocks_only_written :
  assert property (@(posedge i_clk) !(rst_n && blk.vld)
      || blk.word < (blk.stream == STREAM_WIDE ? wr_word2 : widx_t'(wr_word_r)));

  // COVERS
  update_applied :
  cover property (@(posedge i_clk) rst_n && upd_hit[0]);

  updates_applied_in_turn :
  cover property (@(posedge i_clk) rst_n && upd_hit[1] && upd_st_r[0] == UPD_DONE
      && upd_chan_r[0] == upd_chan_r[1]);

  stop_applied :
  cover property (@(posedge i_clk) rst_n && blk.vld && blk.stop_vld && !brk_blk_r);

  wide_block_issued :
  cover property (@(posedge i_clk) rst_n && blk.vld && blk.stream == STREAM_WIDE);

endmodule
