// Channel scheduler and command engine: judges commands, chooses runs and issues blocks.
module chb_sched
  import chb_pkg::*;
  import chb_sched_pkg::*;
#(
    parameter  int CHANNELS   = NUM_CHAN,
    localparam int CHAN_IDX_W = $clog2(CHANNELS)
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  reg_req_t                        i_reg,
    output reg_rsp_t                        o_reg,
    input  logic                            i_fe_running,
    input  logic                            i_break,
    input  logic                            i_time_valid,
    input  logic        [         1:0]      i_num_streams,
    input  logic                            i_has_loop,
    input  logic                            i_has_wide,
    input  widx_t                           i_wr_word,
    input  widx_t                           i_wr_word2,        // wide ring
    input  ring_run_t                       i_ring_run,
    input  logic        [CHANNELS-1:0]      i_owner,
    input  chan_evt_t                       i_cfg_ignored,
    output logic        [CHANNELS-1:0]      o_chan_idle,
    output gen_t        [CHANNELS-1:0]      o_chan_gen,
    output logic        [CHANNELS-1:0]      o_chan_wide,       // its start named stream 2
    output logic        [CHANNELS-1:0]      o_chan_busy,       // a run is in the correlator
    output chan_evt_t                       o_pf,
    output blk_t                            o_blk,
    output logic                            o_prime_vld,
    output prime_t                          o_prime,
    input  logic                            i_prime_ready,
    input  chan_evt_t                       i_prime_done,
    input  chan_evt_t                       i_corr_retire,
    input  chan_evt_t                       i_code_retire,
    input  chan_evt_t                       i_overrun,
    input  dump_evt_t                       i_dump_evt,
    input  logic        [         6:0]      i_dump_free,
    input  logic        [         1:0]      i_epoch_vld,
    input  sidx_t       [         1:0]      i_epoch_idx,
    input  logic        [         1:0]      i_epoch_open,
    input  sidx_t                           i_epoch_done,
    input  logic                            i_epoch_done_vld,
    output sidx_t                           o_progress_min,    // wide samples
    output logic                            o_progress_vld,
    output logic        [         1:0][6:0] o_latch_cnt,
    input  logic                            i_hand_vld,
    input  arm_t                            i_hand,
    output logic                            o_hand_ready,
    output arm_result_t                     o_hand_result,
    input  logic                            i_loop_vld,
    input  arm_t                            i_loop,
    output logic                            o_loop_ready,
    output arm_result_t                     o_loop_result,
    output logic        [        15:0]      o_loop_delay,
    output logic        [CHANNELS-1:0]      o_overrun_stop,
    output logic                            o_irq_refused,
    output logic                            o_irq_overrun
);

  localparam logic [15:0] LOOP_DELAY_MIN = 16'd128;

  // SHARED WIRES
  chan_view_t [CHANNELS-1:0] view;
  sidx_t [CHANNELS-1:0] prog;
  logic [CHANNELS-1:0] prog_vld;
  logic [CHANNELS-1:0] tail;
  logic [CHANNELS-1:0] prime_pend;
  logic [CHANNELS-1:0] overrun_set;
  logic [CHANNELS-1:0] break_set;
  logic [CHANNELS-1:0] loop_owned;
  judge_wr_t judge_wr;
  logic [CHAN_IDX_W-1:0] judge_wr_chan;
  commit_t commit;
  logic [CHAN_IDX_W-1:0] commit_chan;
  apply_t apply;
  logic [CHAN_IDX_W-1:0] apply_chan;
  chan_evt_t prime_take;
  widx_t wr_word_r;
  widx_t wr_word2_r;
  logic [RUN_W-1:0] min_run;
  logic [RUN_W-1:0] loop_cap;
  logic [15:0] loop_delay_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_word_r  <= '0;
      wr_word2_r <= '0;
    end else begin
      wr_word_r  <= i_wr_word;
      wr_word2_r <= i_wr_word2;
    end
  end

  assign loop_owned = i_has_loop ? i_owner : '0;

  // The cap follows a write of the loop delay one cycle later.
  localparam int LOOP_CAP_RESET = (int'(LOOP_DELAY_RESET) >> LANE_W) >= RUN_MAX ? RUN_MAX
      : int'(LOOP_DELAY_RESET) >> LANE_W;
  logic [RUN_W-1:0] loop_cap_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) loop_cap_r <= RUN_W'(LOOP_CAP_RESET);
    else
      loop_cap_r <= loop_delay_r[15:LANE_W] >= 12'(RUN_MAX) ? RUN_W'(RUN_MAX)
          : RUN_W'(loop_delay_r[15:LANE_W]);
  end
  assign loop_cap = loop_cap_r;

  // REGISTER STAGING
  logic [31:0] cmd_idx_lo_r;
  logic [15:0] cmd_idx_hi_r;
  logic [31:0] cmd_carr_phase_r;
  logic [31:0] cmd_carr_rate_r;
  logic [31:0] cmd_code_frac_r;
  logic [CODE_INT_W-1:0] cmd_code_int_r;
  logic [SEC_W-1:0] cmd_sec_idx_r;
  logic [31:0] cmd_code_rate_r;
  logic [CODE_INT_W-1:0] cmd_code_len_r;
  stream_t cmd_stream_r;
  logic [SEC_W-1:0] cmd_sec_len_m1_r;
  logic [INT_LEN_W-1:0] cmd_int_len_r;
  logic cmd_set_int_r;
  logic cmd_restart_r;
  logic [RUN_W-1:0] min_run_r;
  logic host_pend_r;
  logic host_wait_r;
  chan_t host_chan_r;
  cmd_op_e host_op_r;
  logic [31:0] cmd_result_r;
  logic stat_clear_r;

  assign min_run = min_run_r;

  arm_t host_arm;
  always_comb begin
    host_arm = '0;
    host_arm.chan = host_chan_r;
    host_arm.op = host_op_r;
    host_arm.idx = {cmd_idx_hi_r, cmd_idx_lo_r};
    host_arm.start.carr_phase = cmd_carr_phase_r;
    host_arm.start.carr_rate = cmd_carr_rate_r;
    host_arm.start.code_phase = {cmd_code_int_r, cmd_code_frac_r};
    host_arm.start.code_rate = cmd_code_rate_r;
    host_arm.start.code_len = cmd_code_len_r;
    host_arm.start.sec_len_m1 = cmd_sec_len_m1_r;
    host_arm.start.sec_idx = cmd_sec_idx_r;
    host_arm.start.int_len = cmd_int_len_r;
    host_arm.start.stream = cmd_stream_r;
    host_arm.upd.carr_rate = cmd_carr_rate_r;
    host_arm.upd.code_rate = cmd_code_rate_r;
    host_arm.upd.set_int = cmd_set_int_r;
    host_arm.upd.restart = cmd_restart_r;
    host_arm.upd.int_len = cmd_int_len_r;
  end

  // JUDGE
  logic host_take;
  logic lock_vld;
  logic [CHAN_IDX_W-1:0] lock_chan;
  logic judge_busy;
  logic [CHAN_IDX_W-1:0] judge_chan;
  logic [CHANNELS-1:0] arm_mask;
  arm_result_t result;
  logic [1:0] result_src;
  logic start_wr;
  logic [CHAN_IDX_W-1:0] start_wr_addr;
  start_t start_wr_data;
  logic [1:0] upd_wr;
  logic [CHAN_IDX_W-1:0] upd_wr_addr;
  upd_t upd_wr_data;

  chb_sched_judge #(
      .CHANNELS(CHANNELS)
  ) u_judge (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_break         (i_break),
      .i_stopped       (overrun_set),
      .i_host_vld      (host_pend_r),
      .i_host          (host_arm),
      .o_host_take     (host_take),
      .i_hand_vld      (i_hand_vld),
      .i_hand          (i_hand),
      .o_hand_ready    (o_hand_ready),
      .i_loop_vld      (i_loop_vld),
      .i_loop          (i_loop),
      .o_loop_ready    (o_loop_ready),
      .i_view          (view),
      .i_owner         (i_owner),
      .i_has_loop      (i_has_loop),
      .i_loop_delay    (loop_delay_r),
      .i_fe_running    (i_fe_running),
      .i_time_valid    (i_time_valid),
      .i_num_streams   (i_num_streams),
      .i_has_wide      (i_has_wide),
      .i_wr_word       (wr_word_r),
      .i_wr_word2      (wr_word2_r),
      .i_epoch_done    (i_epoch_done),
      .i_epoch_done_vld(i_epoch_done_vld),
      .i_lock_vld      (lock_vld),
      .i_lock_chan     (lock_chan),
      .o_busy          (judge_busy),
      .o_busy_chan     (judge_chan),
      .o_arm_mask      (arm_mask),
      .o_wr            (judge_wr),
      .o_wr_chan       (judge_wr_chan),
      .o_result        (result),
      .o_result_src    (result_src),
      .o_start_wr      (start_wr),
      .o_start_addr    (start_wr_addr),
      .o_start_data    (start_wr_data),
      .o_upd_wr        (upd_wr),
      .o_upd_addr      (upd_wr_addr),
      .o_upd_data      (upd_wr_data)
  );

  always_comb begin
    o_hand_result = result;
    o_hand_result.vld = result.vld && result_src == SRC_HAND;
    o_loop_result = result;
    o_loop_result.vld = result.vld && result_src == SRC_LOOP;
  end

  // CHANNEL STATE
  chb_sched_ctx #(
      .CHANNELS(CHANNELS)
  ) u_ctx (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_break      (i_break),
      .i_has_loop   (i_has_loop),
      .i_owner      (i_owner),
      .i_loop_delay (loop_delay_r),
      .i_judge      (judge_wr),
      .i_judge_chan (judge_wr_chan),
      .i_commit     (commit),
      .i_commit_chan(commit_chan),
      .i_apply      (apply),
      .i_apply_chan (apply_chan),
      .i_corr_retire(i_corr_retire),
      .i_code_retire(i_code_retire),
      .i_prime_take (prime_take),
      .i_prime_done (i_prime_done),
      .i_overrun    (i_overrun),
      .i_dump_evt   (i_dump_evt),
      .o_view       (view),
      .o_prog       (prog),
      .o_prog_vld   (prog_vld),
      .o_tail       (tail),
      .o_prime_pend (prime_pend),
      .o_overrun_set(overrun_set),
      .o_break_set  (break_set)
  );

  // armed channels whose progress is their start, for the progress checks
  logic [CHANNELS-1:0] armed;
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      o_chan_idle[c] = view[c].st == CH_IDLE;
      o_chan_gen[c] = view[c].gen;
      o_chan_wide[c] = view[c].stream == STREAM_WIDE;
      o_chan_busy[c] = view[c].busy;
      armed[c] = view[c].st == CH_ARMED && !tail[c];
    end
  end

  // RUN CHOICE
  logic cand_vld;
  logic [CHAN_IDX_W-1:0] cand_chan;
  logic next_free;
  logic run_vld;
  run_t run;
  logic [CHAN_IDX_W-1:0] run_chan;

  chb_sched_tree #(
      .CHANNELS(CHANNELS)
  ) u_tree (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_view      (view),
      .i_loop_owned(loop_owned),
      .i_wr_word   (wr_word_r),
      .i_wr_word2  (wr_word2_r),
      .i_min_run   (min_run),
      .i_loop_cap  (loop_cap),
      .o_cand_vld  (cand_vld),
      .o_cand_chan (cand_chan)
  );

  chb_sched_build #(
      .CHANNELS(CHANNELS)
  ) u_build (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_break      (i_break),
      .i_cand_vld   (cand_vld),
      .i_cand_chan  (cand_chan),
      .i_view       (view),
      .i_loop_owned (loop_owned),
      .i_wr_word    (wr_word_r),
      .i_wr_word2   (wr_word2_r),
      .i_min_run    (min_run),
      .i_loop_cap   (loop_cap),
      .i_judge_busy (judge_busy),
      .i_judge_chan (judge_chan),
      .i_arm_mask   (arm_mask),
      .i_next_free  (next_free),
      .o_lock_vld   (lock_vld),
      .o_lock_chan  (lock_chan),
      .o_commit     (commit),
      .o_commit_chan(commit_chan),
      .o_run_vld    (run_vld),
      .o_run        (run),
      .o_run_chan   (run_chan),
      .o_pf         (o_pf)
  );

  // PAYLOADS
  logic pay_rd;
  logic [CHAN_IDX_W-1:0] pay_chan;
  logic prime_rd;
  logic [CHAN_IDX_W-1:0] prime_chan;
  start_t start_rd_data;
  upd_t [1:0] upd_rd_data;

  chb_ram_1r1w #(
      .DEPTH(CHANNELS),
      .WIDTH($bits(start_t))
  ) u_start_ram (
      .i_clk    (i_clk),
      .i_wr_en  (start_wr),
      .i_wr_addr(start_wr_addr),
      .i_wr_data(start_wr_data),
      .i_rd_en  (pay_rd || prime_rd),
      .i_rd_addr(pay_rd ? pay_chan : prime_chan),
      .o_rd_data(start_rd_data)
  );

  for (genvar e = 0; e < 2; e++) begin : g_upd_ram
    chb_ram_1r1w #(
        .DEPTH(CHANNELS),
        .WIDTH($bits(upd_t))
    ) u_upd_ram (
        .i_clk    (i_clk),
        .i_wr_en  (upd_wr[e]),
        .i_wr_addr(upd_wr_addr),
        .i_wr_data(upd_wr_data),
        .i_rd_en  (pay_rd),
        .i_rd_addr(pay_chan),
        .o_rd_data(upd_rd_data[e])
    );
  end

  // ISSUE
  logic run_start;
  logic [RUN_W-1:0] run_len;

  chb_sched_issue #(
      .CHANNELS(CHANNELS)
  ) u_issue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_break     (i_break),
      .i_run_vld   (run_vld),
      .i_run       (run),
      .i_run_chan  (run_chan),
      .i_ring_run  (i_ring_run),
      .o_next_free (next_free),
      .o_pay_rd    (pay_rd),
      .o_pay_chan  (pay_chan),
      .i_start_pay (start_rd_data),
      .i_upd_pay   (upd_rd_data),
      .i_dump_free (i_dump_free),
      .i_epoch_vld (i_epoch_vld),
      .i_epoch_idx (i_epoch_idx),
      .i_epoch_open(i_epoch_open),
      .o_blk       (o_blk),
      .o_apply     (apply),
      .o_apply_chan(apply_chan),
      .o_latch_cnt (o_latch_cnt),
      .o_run_start (run_start),
      .o_run_len   (run_len)
  );

  // progress counts in wide samples
  sidx_t start_time;
  assign start_time = judge_wr.stream == STREAM_WIDE ? judge_wr.idx : wide_idx(judge_wr.idx);

  chb_sched_prog #(
      .CHANNELS(CHANNELS)
  ) u_prog (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_prog        (prog),
      .i_prog_vld    (prog_vld),
      .i_armed       (armed),
      .i_start_vld   (judge_wr.vld && judge_wr.start),
      .i_start_idx   (start_time),
      .o_progress_min(o_progress_min),
      .o_progress_vld(o_progress_vld)
  );

  // PRIME
  // A prime waits until the channel's last run is written back, so that the write-back of a
  // stopped run never lands on top of the freshly prepared code state.
  logic [CHANNELS-1:0] prime_cand;
  logic prime_found;
  logic [CHAN_IDX_W-1:0] prime_pick;
  always_comb begin
    prime_found = 1'b0;
    prime_pick  = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      prime_cand[c] = prime_pend[c] && !view[c].busy
          && !(start_wr && start_wr_addr == CHAN_IDX_W'(c));
    end
    for (int c = CHANNELS - 1; c >= 0; c--) begin
      if (prime_cand[c]) begin
        prime_found = 1'b1;
        prime_pick  = CHAN_IDX_W'(c);
      end
    end
  end

  logic prime_read_r;
  logic prime_hold_r;
  logic [CHAN_IDX_W-1:0] prime_chan_r;
  prime_t prime_r;
  assign prime_rd   = prime_found && !pay_rd && !prime_read_r && !prime_hold_r;
  assign prime_chan = prime_pick;
  assign prime_take = '{vld: prime_rd, chan: chan_t'(prime_pick)};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prime_read_r <= 1'b0;
      prime_hold_r <= 1'b0;
      prime_chan_r <= '0;
      prime_r      <= '0;
    end else begin
      prime_read_r <= prime_rd;
      if (prime_rd) prime_chan_r <= prime_pick;
      if (prime_read_r) begin
        prime_hold_r <= 1'b1;
        prime_r <= '{
            chan: chan_t'(prime_chan_r),
            code_int: start_rd_data.code_phase[CODE_PH_W-1:CODE_FRAC_W],
            code_len: start_rd_data.code_len,
            sec_len_m1: start_rd_data.sec_len_m1,
            sec_idx: start_rd_data.sec_idx
        };
      end else if (prime_hold_r && i_prime_ready) begin
        prime_hold_r <= 1'b0;
      end
    end
  end
  assign o_prime_vld = prime_hold_r;
  assign o_prime = prime_r;

  // STATISTICS
  logic [31:0] stat_cycles, stat_busy, stat_runs;
  logic [NUM_BINS-1:0][31:0] stat_hist;

  chb_sched_stat u_stat (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (stat_clear_r),
      .i_busy     (o_blk.vld),
      .i_run_start(run_start),
      .i_run_len  (run_len),
      .o_cycles   (stat_cycles),
      .o_busy     (stat_busy),
      .o_runs     (stat_runs),
      .o_hist     (stat_hist)
  );

  // CHANNEL STATUS FLAGS
  logic [CHANNELS-1:0][NUM_REASONS-1:0] refused_r;
  logic [CHANNELS-1:0] flag_overrun_r;
  logic [CHANNELS-1:0] flag_break_r;
  logic [CHANNELS-1:0] flag_cfg_r;
  logic [CHANNELS-1:0][DISC_W-1:0] disc_r;

  // The register map keeps room for every channel of the chip, and a status address past the
  // last channel of a smaller build reads as zero.
  reg_req_t req_r;
  logic ch_status_wr;
  chan_t req_chan_full;
  logic [CHAN_IDX_W-1:0] req_chan;
  logic req_chan_here;
  assign req_chan_full = req_r.addr[CH_STRIDE_LOG2+CHAN_W-1:CH_STRIDE_LOG2];
  assign req_chan = req_chan_full[CHAN_IDX_W-1:0];
  assign req_chan_here = CHANNELS == NUM_CHAN || int'(req_chan_full) < CHANNELS;
  assign ch_status_wr = req_r.vld && req_r.we && req_r.addr[AXIL_AW-1:CH_STRIDE_LOG2+CHAN_W]
      == REG_CH_BASE[AXIL_AW-1:CH_STRIDE_LOG2+CHAN_W]
      && req_r.addr[CH_STRIDE_LOG2-1:0] == CH_STATUS_OFS && req_chan_here;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refused_r      <= '0;
      flag_overrun_r <= '0;
      flag_break_r   <= '0;
      flag_cfg_r     <= '0;
      disc_r         <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        automatic logic clear_here = ch_status_wr && req_chan == CHAN_IDX_W'(c);
        automatic logic result_here = result.vld && result.chan == chan_t'(c);
        automatic logic [NUM_REASONS-1:0] ref_set = '0;
        automatic logic [DISC_W:0] disc_sum;
        if (result_here && result.result != RES_ACCEPTED) ref_set[result.result-1] = 1'b1;
        refused_r[c] <= (clear_here ? refused_r[c] & ~req_r.wdata[8+:NUM_REASONS] : refused_r[c])
            | ref_set;
        flag_overrun_r[c] <= (flag_overrun_r[c] && !(clear_here && req_r.wdata[24]))
            || overrun_set[c];
        flag_break_r[c] <= (flag_break_r[c] && !(clear_here && req_r.wdata[25])) || break_set[c];
        flag_cfg_r[c] <= (flag_cfg_r[c] && !(clear_here && req_r.wdata[26]))
            || (i_cfg_ignored.vld && i_cfg_ignored.chan == chan_t'(c));
        disc_sum = (clear_here && |req_r.wdata[29:27]) ? '0 : {1'b0, disc_r[c]};
        if (result_here) disc_sum = disc_sum + (DISC_W + 1)'(result.discarded);
        disc_r[c] <= disc_sum[DISC_W] ? '1 : disc_sum[DISC_W-1:0];
      end
    end
  end

  logic irq_overrun_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) irq_overrun_r <= 1'b0;
    else irq_overrun_r <= |overrun_set;
  end
  assign o_irq_refused  = result.vld && result.result != RES_ACCEPTED;
  assign o_irq_overrun  = irq_overrun_r;
  assign o_overrun_stop = overrun_set;

  // LOOP DELAY LOCK
  // The delay stays fixed while any loop-owned channel is armed or active, so that every hold,
  // update sample and range check of a generation uses one value.
  logic loop_busy;
  logic delay_ignored_r;
  assign loop_busy = |(loop_owned & ~o_chan_idle);

  // REGISTER ACCESS
  logic [NUM_CHAN-1:0] refused_any;
  always_comb begin
    refused_any = '0;
    for (int c = 0; c < CHANNELS; c++) refused_any[c] = |refused_r[c];
  end

  logic [31:0] rdata;
  logic is_ch_status;
  assign is_ch_status = req_r.addr[AXIL_AW-1:CH_STRIDE_LOG2+CHAN_W]
      == REG_CH_BASE[AXIL_AW-1:CH_STRIDE_LOG2+CHAN_W]
      && req_r.addr[CH_STRIDE_LOG2-1:0] == CH_STATUS_OFS && req_chan_here;

  always_comb begin
    rdata = '0;
    if (is_ch_status) begin
      rdata[1:0] = view[req_chan].st;
      rdata[5:2] = view[req_chan].gen;
      rdata[8+:NUM_REASONS] = refused_r[req_chan];
      rdata[24] = flag_overrun_r[req_chan];
      rdata[25] = flag_break_r[req_chan];
      rdata[26] = flag_cfg_r[req_chan];
      rdata[29:27] = disc_r[req_chan];
    end else begin
      unique case (req_r.addr)
        REG_REFUSED_LO: rdata = refused_any[31:0];
        REG_REFUSED_HI: rdata = refused_any[63:32];
        REG_SCHED_MIN_RUN: rdata = 32'(min_run_r);
        REG_STAT_CYCLES: rdata = stat_cycles;
        REG_STAT_BUSY: rdata = stat_busy;
        REG_STAT_RUNS: rdata = stat_runs;
        REG_LOOP_DELAY: rdata = i_has_loop ? {15'h0, delay_ignored_r, loop_delay_r} : '0;
        REG_CMD_IDX_LO: rdata = cmd_idx_lo_r;
        REG_CMD_IDX_HI: rdata = 32'(cmd_idx_hi_r);
        REG_CMD_CARR_PHASE: rdata = cmd_carr_phase_r;
        REG_CMD_CARR_RATE: rdata = cmd_carr_rate_r;
        REG_CMD_CODE_PHASE_FRAC: rdata = cmd_code_frac_r;
        REG_CMD_CODE_PHASE_INT: rdata = {6'd0, cmd_sec_idx_r, 2'd0, cmd_code_int_r};
        REG_CMD_CODE_RATE: rdata = cmd_code_rate_r;
        REG_CMD_CODE: rdata = {2'd0, cmd_sec_len_m1_r, 2'd0, cmd_stream_r, 2'd0, cmd_code_len_r};
        REG_CMD_INT: rdata = {22'd0, cmd_restart_r, cmd_set_int_r, 3'd0, cmd_int_len_r};
        REG_CMD_RESULT: rdata = cmd_result_r;
        default: begin
          for (int b = 0; b < NUM_BINS; b++) begin
            if (req_r.addr == REG_STAT_RUN_HIST + AXIL_AW'(4 * b)) rdata = stat_hist[b];
          end
        end
      endcase
    end
  end

  logic rsp_vld_r;
  logic [31:0] rsp_data_r;
  logic host_result;
  assign host_result = result.vld && result_src == SRC_HOST;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r            <= '0;
      rsp_vld_r        <= 1'b0;
      rsp_data_r       <= '0;
      cmd_idx_lo_r     <= '0;
      cmd_idx_hi_r     <= '0;
      cmd_carr_phase_r <= '0;
      cmd_carr_rate_r  <= '0;
      cmd_code_frac_r  <= '0;
      cmd_code_int_r   <= '0;
      cmd_sec_idx_r    <= '0;
      cmd_code_rate_r  <= '0;
      cmd_code_len_r   <= '0;
      cmd_stream_r     <= '0;
      cmd_sec_len_m1_r <= '0;
      cmd_int_len_r    <= '0;
      cmd_set_int_r    <= 1'b0;
      cmd_restart_r    <= 1'b0;
      min_run_r        <= MIN_RUN_RESET;
      loop_delay_r     <= LOOP_DELAY_RESET;
      delay_ignored_r  <= 1'b0;
      host_pend_r      <= 1'b0;
      host_wait_r      <= 1'b0;
      host_chan_r      <= '0;
      host_op_r        <= OP_NONE;
      cmd_result_r     <= '0;
      stat_clear_r     <= 1'b0;
    end else begin
      req_r <= i_reg;
      stat_clear_r <= 1'b0;

      // reads and plain writes answer one cycle after decode, CMD_ISSUE once judged
      rsp_vld_r <= 1'b0;
      rsp_data_r <= '0;
      if (req_r.vld && !(req_r.we && req_r.addr == REG_CMD_ISSUE)) begin
        rsp_vld_r  <= 1'b1;
        rsp_data_r <= req_r.we ? '0 : rdata;
      end
      if (host_result) begin
        rsp_vld_r <= 1'b1;
        host_wait_r <= 1'b0;
        cmd_result_r <= {
          1'b1, 12'd0, result.op, 2'd0, result.chan, 2'd0, result.discarded, result.result
        };
      end

      if (req_r.vld && req_r.we) begin
        unique case (req_r.addr)
          REG_SCHED_MIN_RUN:       min_run_r <= req_r.wdata[RUN_W-1:0];
          REG_STAT_CTRL:           stat_clear_r <= req_r.wdata[0];
          REG_LOOP_DELAY: begin
            if (i_has_loop && !loop_busy) begin
              loop_delay_r <= req_r.wdata[15:0] < LOOP_DELAY_MIN ? LOOP_DELAY_MIN
                  : req_r.wdata[15:0];
            end
            delay_ignored_r <= i_has_loop && loop_busy;
          end
          REG_CMD_IDX_LO:          cmd_idx_lo_r <= req_r.wdata;
          REG_CMD_IDX_HI:          cmd_idx_hi_r <= req_r.wdata[15:0];
          REG_CMD_CARR_PHASE:      cmd_carr_phase_r <= req_r.wdata;
          REG_CMD_CARR_RATE:       cmd_carr_rate_r <= req_r.wdata;
          REG_CMD_CODE_PHASE_FRAC: cmd_code_frac_r <= req_r.wdata;
          REG_CMD_CODE_PHASE_INT: begin
            cmd_code_int_r <= req_r.wdata[CODE_INT_W-1:0];
            cmd_sec_idx_r  <= req_r.wdata[16+:SEC_W];
          end
          REG_CMD_CODE_RATE:       cmd_code_rate_r <= req_r.wdata;
          REG_CMD_CODE: begin
            cmd_code_len_r   <= req_r.wdata[CODE_INT_W-1:0];
            cmd_stream_r     <= req_r.wdata[17:16];
            cmd_sec_len_m1_r <= req_r.wdata[20+:SEC_W];
          end
          REG_CMD_INT: begin
            cmd_int_len_r <= req_r.wdata[INT_LEN_W-1:0];
            cmd_set_int_r <= req_r.wdata[8];
            cmd_restart_r <= req_r.wdata[9];
          end
          REG_CMD_ISSUE: begin
            host_pend_r <= 1'b1;
            host_wait_r <= 1'b1;
            host_chan_r <= req_r.wdata[CHAN_W-1:0];
            host_op_r   <= cmd_op_e'(req_r.wdata[10:8]);
          end
          default:                 ;
        endcase
      end
      if (host_take) host_pend_r <= 1'b0;
    end
  end

  assign o_reg = '{vld: rsp_vld_r, rdata: rsp_data_r};
  assign o_loop_delay = loop_delay_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  host_result_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) host_result |-> host_wait_r);
  one_access_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reg.vld |-> !host_wait_r);
  prime_held_until_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_prime_vld && !i_prime_ready |=> o_prime_vld && $stable(
      o_prime
  ));
  prime_only_after_retires :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_prime_vld |-> !view[prime_chan_r].busy);
  prefetch_not_in_write_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_vld |-> !view[run_chan].busy);
  issue_only_chosen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apply.vld |-> view[apply_chan].busy);
  // The builder takes only a channel that is not busy, so an overrun report of a busy channel
  // never meets a run being built for it.
  overrun_only_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_overrun.vld |-> view[i_overrun.chan[CHAN_IDX_W-1:0]].busy);
`endif

endmodule
