// Loop engine: carrier and code tracking loops of the loop-owned channels.
module chb_loop
  import chb_pkg::*;
  import chb_loop_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input reg_req_t i_reg,
    output reg_rsp_t o_reg,
    input logic [NUM_CHAN-1:0] i_owner,
    input vec_mode_t [NUM_CHAN-1:0] i_vec_mode,  // CH_CFG.vec
    input gen_t [NUM_CHAN-1:0] i_gen,  // CH_STATUS generation
    input logic [NUM_CHAN-1:0] i_wide,  // that generation's start named stream 2
    input logic [NUM_CHAN-1:0] i_chan_busy,  // a run of the channel is in the correlator
    input logic i_time_valid,
    input sidx_t i_time_now,
    input sidx_t i_progress_min,  // wide samples
    input logic i_progress_vld,
    input logic i_dump_vld,
    input dump_t i_dump,
    output logic [6:0] o_dump_free,
    input logic [15:0] i_loop_delay,
    input logic i_break,
    input logic [NUM_CHAN-1:0] i_overrun_stop,
    output logic o_arm_vld,
    output arm_t o_arm,
    input logic i_arm_ready,
    input arm_result_t i_arm_result,
    output rec_word_t o_rec,
    input logic i_rec_ready,
    // Secondary code in the code RAM
    output chan_t o_ss_chan,
    input logic [CRAM_AW-1:0] i_sec_base,
    output logic o_code_rd,
    output logic [CRAM_AW-1:0] o_code_addr,
    input logic i_code_gnt,
    input logic i_code_rvld,
    input logic [31:0] i_code_data,
    output logic o_irq_lost,
    output logic o_irq_refused,
    output logic o_irq_vec_refused,
    output logic o_irq_vec_stale
);

  localparam int Q_CNT_W = $clog2(QUEUE_DEPTH) + 1;
  localparam int DUMP_W = $bits(loop_dump_t);
  localparam int SLOT_W = $clog2(SLOTS);

  // DUMP QUEUE
  logic take;
  logic take_r;
  loop_dump_t take_dump;

  assign take = i_dump_vld && i_owner[i_dump.head.chan];

  always_comb begin
    take_dump.chan       = i_dump.head.chan;
    take_dump.gen        = i_dump.head.gen;
    take_dump.first      = i_dump.head.first;
    take_dump.stream     = i_dump.head.stream;
    take_dump.epoch_idx  = i_dump.head.epoch_idx;
    take_dump.int_len    = i_dump.head.int_len;
    take_dump.sec_idx    = i_dump.head.sec_idx;
    take_dump.carr_rate  = i_dump.head.carr_rate;
    take_dump.code_rate  = i_dump.head.code_rate;
    take_dump.corr[S_IE] = i_dump.acc[2*TAP_E];
    take_dump.corr[S_QE] = i_dump.acc[2*TAP_E+1];
    take_dump.corr[S_IP] = i_dump.acc[2*TAP_P];
    take_dump.corr[S_QP] = i_dump.acc[2*TAP_P+1];
    take_dump.corr[S_IL] = i_dump.acc[2*TAP_L];
    take_dump.corr[S_QL] = i_dump.acc[2*TAP_L+1];
    take_dump.corr[S_IN] = i_dump.acc[2*TAP_N];
    take_dump.corr[S_QN] = i_dump.acc[2*TAP_N+1];
  end

  logic [Q_CNT_W-1:0] free;
  logic head_valid;
  loop_dump_t head;
  logic [DUMP_W-1:0] head_data;
  logic issue;

  chb_ram_queue #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(DUMP_W)
  ) u_queue (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_take    (take),
      .i_data    (take_dump),
      .o_free    (free),
      .o_head_vld(head_valid),
      .o_head    (head_data),
      .i_issue   (issue)
  );

  assign head = loop_dump_t'(head_data);
  assign o_dump_free = 7'(free);

  // REGISTERS
  loop_cfg_t head_cfg;
  logic [15:0] cn0_ofs;
  logic [31:0] lock;
  logic [CN0_W-1:0] cl_thr;
  logic [3:0] cn0_shift;
  logic [BIN_W-1:0] bs_thr;
  logic coef_fetch;
  chan_t coef_chan;
  coef_t [NUM_COEF-1:0] coef;
  logic ss_start;
  ss_req_t ss_req;
  ss_stat_t ss_stat;
  stat_upd_t stat;
  chan_evt_t refused;
  chan_t ofs_chan;
  reg_req_t vec_reg_req;
  reg_rsp_t vec_reg_rsp;
  logic vec_coef_rd;
  chan_t vec_coef_chan;
  logic vec_coef_gnt;
  logic vec_coef_vld;
  coef_t vec_coef;

  chb_loop_regs u_regs (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_reg          (i_reg),
      .o_reg          (o_reg),
      .i_cfg_chan     (head.chan),
      .o_cfg          (head_cfg),
      .i_ofs_chan     (ofs_chan),
      .o_cn0_ofs      (cn0_ofs),
      .o_lock         (lock),
      .o_cl_thr       (cl_thr),
      .o_cn0_shift    (cn0_shift),
      .o_bs_thr       (bs_thr),
      .i_coef_fetch   (coef_fetch),
      .i_coef_chan    (coef_chan),
      .o_coef         (coef),
      .o_ss_start     (ss_start),
      .o_ss_req       (ss_req),
      .i_ss_stat      (ss_stat),
      .i_stat         (stat),
      .i_refused      (refused),
      .o_vec_reg      (vec_reg_req),
      .i_vec_reg      (vec_reg_rsp),
      .i_vec_coef_rd  (vec_coef_rd),
      .i_vec_coef_chan(vec_coef_chan),
      .o_vec_coef_gnt (vec_coef_gnt),
      .o_vec_coef_vld (vec_coef_vld),
      .o_vec_coef     (vec_coef),
      .o_irq_lost     (o_irq_lost),
      .o_irq_refused  (o_irq_refused)
  );

  // VECTOR STATE
  // The delay is fixed while loop-owned channels run, so a copy a cycle late is exact.
  logic [15:0] loop_delay_r;

  always_ff @(posedge i_clk) begin
    loop_delay_r <= i_loop_delay;
  end

  vec_sets_t sets;
  logic [VEC_AGE_W-1:0] vec_age;
  vec_row_wr_t row_wr;
  logic filt_vld;

  chb_loop_vec u_vec (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_reg         (vec_reg_req),
      .o_reg         (vec_reg_rsp),
      .i_break       (i_break),
      .i_time_valid  (i_time_valid),
      .i_time_now    (i_time_now),
      .i_loop_delay  (loop_delay_r),
      .i_progress_min(i_progress_min),
      .i_progress_vld(i_progress_vld),
      .i_chan_busy   (i_chan_busy),
      .i_gen         (i_gen),
      .i_wide        (i_wide),
      .i_take        (take_r),
      .i_done        (filt_vld),
      .o_coef_rd     (vec_coef_rd),
      .o_coef_chan   (vec_coef_chan),
      .i_coef_gnt    (vec_coef_gnt),
      .i_coef_vld    (vec_coef_vld),
      .i_coef        (vec_coef),
      .o_sets        (sets),
      .o_age         (vec_age),
      .o_row_wr      (row_wr),
      .o_irq_refused (o_irq_vec_refused)
  );

  // SWEEP WAIT
  // A dump waits while the set it needs is being swept. The test takes two cycles from the queue
  // head, so a dump that finds the queue empty issues two cycles later than it would otherwise.
  // A commit in those cycles only adds a set later than the head's update, and the test compares
  // the slot it used with the newest one to see that.
  logic [1:0] head_age_r;
  sidx_t y_a_r;
  vec_mode_t mode_a_r;
  logic wide_a_r;
  sidx_t y_b_r;
  vec_mode_t mode_b_r;
  logic wide_b_r;
  logic after_b_r;
  vec_set_t newest_b_r;
  vec_set_t newest;
  sidx_t newest_start;
  sidx_t y_diff;
  logic head_ready;
  logic vec_wait;

  assign newest = sets.oldest + VEC_SET_W'(sets.count - 1'b1);
  assign newest_start = wide_a_r ? {sets.start[newest][SIDX_W-2:0], 1'b0} : sets.start[newest];
  assign y_diff = y_a_r - newest_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_age_r <= '0;
    end else if (!head_valid || issue) begin
      head_age_r <= '0;
    end else if (head_age_r != 2'd2) begin
      head_age_r <= head_age_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    y_a_r      <= head.epoch_idx + SIDX_W'(loop_delay_r);
    mode_a_r   <= i_vec_mode[head.chan];
    wide_a_r   <= head.stream == STREAM_WIDE;
    y_b_r      <= y_a_r;
    mode_b_r   <= mode_a_r;
    wide_b_r   <= wide_a_r;
    after_b_r  <= !y_diff[SIDX_W-1] || y_diff[SIDX_W-2:0] == '0;
    newest_b_r <= newest;
  end

  assign head_ready = head_age_r == 2'd2;
  assign vec_wait = (mode_b_r == VEC_CODE || mode_b_r == VEC_BOTH) && after_b_r && sets.sweeping
      && newest_b_r == newest;

  // ISSUE
  // One dump every ISSUE_GAP cycles, none while an earlier dump of its channel is in the
  // pipeline, and only with an output entry for every dump in flight.
  logic [4:0] gap_r;
  logic [SLOTS-1:0] busy_r;
  logic [SLOT_W-1:0] next_slot_r;
  logic [2:0] out_used;
  logic [2:0] in_flight;
  logic conflict;
  token_t slot_r[SLOTS];
  sidx_t upd_idx_r[SLOTS];
  logic signed [DISC_W-1:0] e_phase_r[SLOTS];
  logic signed [DISC_W-1:0] e_freq_r[SLOTS];
  logic signed [DISC_W-1:0] e_code_r[SLOTS];

  always_comb begin
    conflict  = 1'b0;
    in_flight = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (busy_r[s] && slot_r[s].chan == head.chan) conflict = 1'b1;
      in_flight = in_flight + 3'(busy_r[s]);
    end
  end

  logic  ss_hold;
  chan_t ss_chan;
  logic  clearing;

  assign issue = head_valid && head_ready && !vec_wait && !clearing && gap_r == 5'(ISSUE_GAP)
      && !conflict
      && !(ss_hold && head.chan == ss_chan)
      && 4'(in_flight) + 4'(out_used) < 4'(OUT_DEPTH);

  // STAGE TRACKING
  logic [PIPE_LEN-1:1] vld_r;
  logic [  SLOT_W-1:0] id_r  [PIPE_LEN];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vld_r <= '0;
    end else begin
      vld_r <= {vld_r[PIPE_LEN-2:1], issue};
    end
  end

  always_ff @(posedge i_clk) begin
    id_r[1] <= next_slot_r;
    for (int t = 2; t < PIPE_LEN; t++) id_r[t] <= id_r[t-1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r       <= 5'(ISSUE_GAP);
      busy_r      <= '0;
      next_slot_r <= '0;
    end else begin
      if (issue) gap_r <= 5'd1;
      else if (gap_r != 5'(ISSUE_GAP)) gap_r <= gap_r + 1'b1;
      if (issue) begin
        next_slot_r <= next_slot_r + 1'b1;
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (issue && next_slot_r == SLOT_W'(s)) busy_r[s] <= 1'b1;
        else if (vld_r[LOOP_LAT] && id_r[LOOP_LAT] == SLOT_W'(s)) busy_r[s] <= 1'b0;
      end
    end
  end

  // FRONT
  logic front_vld;
  val_t prompt_i;
  val_t prompt_q;
  logic signed [32:0] fll_x;
  logic signed [32:0] fll_y;
  logic signed [32:0] num;
  logic [3:0] cnt;
  logic [MEAN_SUM_W-1:0] mean_sum;
  logic [AVG_W-1:0] avg_p;
  logic [AVG_W-1:0] avg_n;
  logic [INT_LEN_W-1:0] int_len;
  logic bs_valid;
  logic front_clip;
  logic [4:0] bs_offset;
  logic ss_rd;
  logic ss_grant;
  hist_snap_t ss_snap;
  logic hist_rd;
  logic [CHAN_W+4:0] hist_addr;
  logic [31:0] hist_data;

  chb_loop_front u_front (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_issue    (issue),
      .i_dump     (head),
      .i_cfg      (head_cfg),
      .i_cn0_shift(cn0_shift),
      .i_bs_thr   (bs_thr),
      .i_ss_rd    (ss_rd),
      .i_ss_chan  (ss_chan),
      .o_ss_grant (ss_grant),
      .o_ss_snap  (ss_snap),
      .i_hist_rd  (hist_rd),
      .i_hist_addr(hist_addr),
      .o_hist_data(hist_data),
      .o_clearing (clearing),
      .o_vld      (front_vld),
      .o_prompt_i (prompt_i),
      .o_prompt_q (prompt_q),
      .o_fll_x    (fll_x),
      .o_fll_y    (fll_y),
      .o_num      (num),
      .o_cnt      (cnt),
      .o_sum      (mean_sum),
      .o_avg_p    (avg_p),
      .o_avg_n    (avg_n),
      .o_int_len  (int_len),
      .o_bs_valid (bs_valid),
      .o_bs_offset(bs_offset),
      .o_clipped  (front_clip)
  );

  // DISCRIMINATORS
  // The Costas vector enters the CORDIC with the front results and the FLL vector one cycle
  // later.
  logic fll_vld_r;
  logic signed [32:0] fll_x_r;
  logic signed [32:0] fll_y_r;
  logic cordic_in_vld;
  logic cordic_four;
  logic signed [32:0] cordic_x;
  logic signed [32:0] cordic_y;
  logic cordic_vld;
  logic cordic_clip;
  logic signed [DISC_W-1:0] cordic_angle;
  logic div_vld;
  logic div_clip;
  logic signed [DISC_W-1:0] div_quot;
  logic cn0_vld;
  logic [CN0_W-1:0] cn0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fll_vld_r <= 1'b0;
    else fll_vld_r <= front_vld;
  end

  always_ff @(posedge i_clk) begin
    fll_x_r <= fll_x;
    fll_y_r <= fll_y;
  end

  assign cordic_in_vld = front_vld || fll_vld_r;
  assign cordic_four   = fll_vld_r;
  assign cordic_x      = fll_vld_r ? fll_x_r : 33'(prompt_i);
  assign cordic_y      = fll_vld_r ? fll_y_r : 33'(prompt_q);

  chb_loop_cordic u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_vld  (cordic_in_vld),
      .i_four (cordic_four),
      .i_x    (cordic_x),
      .i_y    (cordic_y),
      .o_vld  (cordic_vld),
      .o_angle(cordic_angle),
      .o_clip (cordic_clip)
  );

  chb_loop_div u_div (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_vld  (front_vld),
      .i_num  (num),
      .i_cnt  (cnt),
      .i_sum  (mean_sum),
      .o_vld  (div_vld),
      .o_quot (div_quot),
      .o_clip (div_clip)
  );

  assign ofs_chan = slot_r[id_r[FRONT_LAT]].chan;

  chb_loop_cn0 u_cn0 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_vld    (front_vld),
      .i_avg_p  (avg_p),
      .i_avg_n  (avg_n),
      .i_int_len(int_len),
      .i_ofs    (cn0_ofs),
      .o_vld    (cn0_vld),
      .o_cn0    (cn0)
  );

  // PREDICTION
  vec_req_t pred_req;
  logic pred_vld;
  vec_rsp_t pred_rsp;
  vec_pred_t pred_r[SLOTS];

  assign pred_req = '{
          chan: head.chan,
          gen: head.gen,
          wide: wide_b_r,
          mode: mode_b_r,
          upd_idx: y_b_r
      };

  chb_loop_vec_pred u_pred (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_issue (issue),
      .i_req   (pred_req),
      .i_sets  (sets),
      .i_age   (vec_age),
      .i_row_wr(row_wr),
      .o_vld   (pred_vld),
      .o_rsp   (pred_rsp)
  );

  // TOKEN SLOTS
  always_ff @(posedge i_clk) begin
    if (issue) begin
      slot_r[next_slot_r] <= '{
          chan: head.chan,
          gen: head.gen,
          first: head.first,
          epoch_idx: head.epoch_idx,
          carr_rate: head.carr_rate,
          code_rate: head.code_rate,
          cfg: head_cfg,
          vec: '0,
          clipped: 1'b0,
          bs_valid: 1'b0,
          bs_offset: '0,
          cn0: '0
      };
      upd_idx_r[next_slot_r] <= head.epoch_idx + SIDX_W'(loop_delay_r);
    end
    if (front_vld) begin
      slot_r[id_r[FRONT_LAT]].clipped   <= front_clip;
      slot_r[id_r[FRONT_LAT]].bs_valid  <= bs_valid;
      slot_r[id_r[FRONT_LAT]].bs_offset <= bs_offset;
    end
    if (cn0_vld) slot_r[id_r[T_CN0]].cn0 <= cn0;
    if (pred_vld) begin
      slot_r[id_r[PRED_LAT]].vec <= pred_rsp.tag;
      pred_r[id_r[PRED_LAT]]     <= pred_rsp.pred;
    end
    if (div_vld) begin
      e_code_r[id_r[T_DIV]] <= div_quot;
      if (div_clip) slot_r[id_r[T_DIV]].clipped <= 1'b1;
    end
    if (cordic_vld && vld_r[T_COSTAS]) begin
      e_phase_r[id_r[T_COSTAS]] <= cordic_angle;
      if (cordic_clip) slot_r[id_r[T_COSTAS]].clipped <= 1'b1;
    end
    if (cordic_vld && vld_r[T_FLL]) begin
      e_freq_r[id_r[T_FLL]] <= cordic_angle;
      if (cordic_clip) slot_r[id_r[T_FLL]].clipped <= 1'b1;
    end
  end

  // FILTERS
  // Issues are further apart than the discriminators are from the filters, so the filters take
  // the latest Costas angle and quotient from plain registers rather than through the slots.
  logic signed [DISC_W-1:0] phase_last_r;
  logic signed [DISC_W-1:0] code_last_r;

  always_ff @(posedge i_clk) begin
    if (cordic_vld && vld_r[T_COSTAS]) phase_last_r <= cordic_angle;
    if (div_vld) code_last_r <= div_quot;
  end

  token_t filt_tok;
  logic [CARR_W-1:0] carr_new;
  logic [CODE_RATE_W-1:0] code_new;
  logic pl;
  logic cl;
  logic freewheel;
  logic lost;

  assign coef_fetch = vld_r[T_COEF];
  assign coef_chan  = slot_r[id_r[T_COEF]].chan;

  always_comb begin
    filt_tok = slot_r[id_r[T_FILT]];
  end

  chb_loop_filt u_filt (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_pre_vld  (vld_r[T_FILT-1]),
      .i_pre_chan (slot_r[id_r[T_FILT-1]].chan),
      .i_vld      (vld_r[T_FILT]),
      .i_tok      (filt_tok),
      .i_pred     (pred_r[id_r[T_FILT]]),
      .i_e_phase  (phase_last_r),
      .i_e_freq   (cordic_angle),
      .i_e_code   (code_last_r),
      .i_coef     (coef),
      .i_lock     (lock),
      .i_cl_thr   (cl_thr),
      .o_vld      (filt_vld),
      .o_carr_rate(carr_new),
      .o_code_rate(code_new),
      .o_pl       (pl),
      .o_cl       (cl),
      .o_freewheel(freewheel),
      .o_lost     (lost)
  );

  // STOPS
  // inflight_r counts the dumps of a channel between the take and the output buffer. A break or
  // an overrun stop cuts them all: as many of the channel's next dumps to reach the buffer are
  // marked, and the buffer marks its own entries of the channel.
  localparam int FLIGHT_W = 7;
  logic [NUM_CHAN-1:0] stop_r;
  chan_t take_chan_r;
  logic [FLIGHT_W-1:0] inflight_r[NUM_CHAN];
  logic [FLIGHT_W-1:0] cut_r[NUM_CHAN];
  chan_t enter_chan;
  logic enter_cut;

  // Stops and takes are both counted a cycle late, so a cut still covers exactly the dumps taken
  // up to the cycle of its event.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_r <= '0;
      take_r <= 1'b0;
    end else begin
      stop_r <= i_overrun_stop | {NUM_CHAN{i_break}};
      take_r <= take;
    end
    take_chan_r <= i_dump.head.chan;
  end
  assign enter_chan = slot_r[id_r[LOOP_LAT]].chan;
  assign enter_cut  = cut_r[enter_chan] != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CHAN; c++) begin
        inflight_r[c] <= '0;
        cut_r[c]      <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CHAN; c++) begin
        logic taken;
        logic entered;
        logic [FLIGHT_W-1:0] flight_nxt;
        taken = take_r && take_chan_r == chan_t'(c);
        entered = filt_vld && enter_chan == chan_t'(c);
        flight_nxt = inflight_r[c] + FLIGHT_W'(taken) - FLIGHT_W'(entered);
        inflight_r[c] <= flight_nxt;
        if (stop_r[c]) cut_r[c] <= flight_nxt;
        else if (entered && cut_r[c] != '0) cut_r[c] <= cut_r[c] - 1'b1;
      end
    end
  end

  // RESULT
  result_t result;
  token_t done_tok;
  logic [SLOT_W-1:0] done_id;

  logic unused_tok;
  assign unused_tok = ^{done_tok.cfg, done_tok.carr_rate, done_tok.code_rate};

  assign done_id = id_r[LOOP_LAT];
  assign done_tok = slot_r[done_id];

  always_comb begin
    result = '{
        chan: done_tok.chan,
        gen: done_tok.gen,
        first: done_tok.first,
        epoch_idx: done_tok.epoch_idx,
        upd_idx: upd_idx_r[done_id],
        carr_rate: carr_new,
        code_rate: code_new,
        pl: pl,
        cl: cl,
        freewheel: freewheel,
        vec: done_tok.vec,
        clipped: done_tok.clipped,
        bs_valid: done_tok.bs_valid,
        bs_offset: done_tok.bs_offset,
        cn0: done_tok.cn0,
        e_phase: e_phase_r[done_id],
        e_freq: e_freq_r[done_id],
        e_code: e_code_r[done_id]
    };
    stat = '{
        vld: filt_vld,
        chan: done_tok.chan,
        pl: pl,
        cl: cl,
        freewheel: freewheel,
        bs_valid: done_tok.bs_valid,
        bs_offset: done_tok.bs_offset,
        cn0: done_tok.cn0,
        lost: lost
    };
  end

  chb_loop_out u_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_vld       (filt_vld),
      .i_res       (result),
      .i_cut       (enter_cut),
      .i_stop      (stop_r),
      .o_used      (out_used),
      .o_arm_vld   (o_arm_vld),
      .o_arm       (o_arm),
      .i_arm_ready (i_arm_ready),
      .i_arm_result(i_arm_result),
      .o_rec       (o_rec),
      .i_rec_ready (i_rec_ready),
      .o_refused   (refused)
  );

  logic irq_stale_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) irq_stale_r <= 1'b0;
    else irq_stale_r <= filt_vld && done_tok.vec.stale;
  end

  assign o_irq_vec_stale = irq_stale_r;

  // SECONDARY-CODE SEARCH
  chb_loop_ss u_ss (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (ss_start),
      .i_req       (ss_req),
      .o_snap_rd   (ss_rd),
      .o_chan      (ss_chan),
      .i_snap_grant(ss_grant),
      .i_snap      (ss_snap),
      .o_hist_rd   (hist_rd),
      .o_hist_addr (hist_addr),
      .i_hist_data (hist_data),
      .o_hold      (ss_hold),
      .i_sec_base  (i_sec_base),
      .o_code_rd   (o_code_rd),
      .o_code_addr (o_code_addr),
      .i_code_gnt  (i_code_gnt),
      .i_code_rvld (i_code_rvld),
      .i_code_data (i_code_data),
      .o_stat      (ss_stat)
  );

  assign o_ss_chan = ss_chan;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Every dump taken is in the queue, in the pipeline or already in the output buffer, so each
  // gives exactly one output entry.
  logic [31:0] taken_r;
  logic [31:0] entered_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r   <= '0;
      entered_r <= '0;
    end else begin
      taken_r   <= taken_r + 32'(take);
      entered_r <= entered_r + 32'(filt_vld);
    end
  end

  dumps_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      taken_r - entered_r == 32'(QUEUE_DEPTH) - 32'(free) + 32'(in_flight));

  issue_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> vld_r[ISSUE_GAP-1:1] == '0);

  filter_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vld_r[T_FILT] |-> cordic_vld);

  result_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) filt_vld == vld_r[LOOP_LAT]);

  divider_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_vld == vld_r[T_DIV]);

  cn0_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cn0_vld == vld_r[T_CN0]);

  cut_within_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid |-> cut_r[head.chan] <= inflight_r[head.chan]);

  flight_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_r |-> inflight_r[take_chan_r] < FLIGHT_W'(QUEUE_DEPTH + SLOTS));

  slot_free_at_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> !busy_r[next_slot_r]);

  prediction_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pred_vld == vld_r[PRED_LAT]);

  // The sweep does not slow the engine down: a head that does not wait for a sweep still issues
  // once the gap and the output buffer allow it.
  // With a second dump queued at an issue, the vector test is done before the gap has passed,
  // so the engine keeps taking one dump every ISSUE_GAP cycles.
  engine_rate_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && 32'(QUEUE_DEPTH) - 32'(free) >= 2 |-> ##(ISSUE_GAP - 1) head_ready);

  no_wait_without_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vec_wait |-> sets.sweeping);
`endif

endmodule
