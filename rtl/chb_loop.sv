// Loop engine: carrier and code tracking loops of the loop-owned channels.
module chb_loop
  import chb_pkg::*;
  import chb_loop_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  reg_req_t                   i_reg,
    output reg_rsp_t                   o_reg,
    input  logic        [NUM_CHAN-1:0] i_owner,
    input  logic                       i_dump_vld,
    input  dump_t                      i_dump,
    output logic        [         6:0] o_dump_free,
    input  logic        [        15:0] i_loop_delay,
    output logic                       o_arm_vld,
    output arm_t                       o_arm,
    input  logic                       i_arm_ready,
    input  arm_result_t                i_arm_result,
    output rec_word_t                  o_rec,
    input  logic                       i_rec_ready,
    output logic                       o_irq
);

  localparam int Q_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int Q_CNT_W = Q_PTR_W + 1;
  localparam int DUMP_W = $bits(loop_dump_t);
  localparam int SLOT_W = $clog2(SLOTS);

  // DUMP QUEUE
  logic take;
  loop_dump_t take_dump;

  assign take = i_dump_vld && i_owner[i_dump.head.chan];

  always_comb begin
    take_dump.chan       = i_dump.head.chan;
    take_dump.gen        = i_dump.head.gen;
    take_dump.first      = i_dump.head.first;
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

  logic [Q_PTR_W-1:0] wr_ptr_r, rd_ptr_r;
  logic [Q_CNT_W-1:0] stored_r, free_r;
  logic read_pending_r, head_vld_r;
  loop_dump_t head_r;
  logic [DUMP_W-1:0] read_data;
  logic read_en, issue;

  assign read_en = stored_r != '0 && !read_pending_r && (!head_vld_r || issue);

  chb_ram_1r1w #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(DUMP_W)
  ) u_queue (
      .i_clk    (i_clk),
      .i_wr_en  (take),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(take_dump),
      .i_rd_en  (read_en),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(read_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r       <= '0;
      rd_ptr_r       <= '0;
      stored_r       <= '0;
      free_r         <= Q_CNT_W'(QUEUE_DEPTH);
      read_pending_r <= 1'b0;
      head_vld_r     <= 1'b0;
    end else begin
      if (take) wr_ptr_r <= wr_ptr_r + 1'b1;
      if (read_en) rd_ptr_r <= rd_ptr_r + 1'b1;
      stored_r       <= stored_r + Q_CNT_W'(take) - Q_CNT_W'(read_en);
      free_r         <= free_r - Q_CNT_W'(take) + Q_CNT_W'(issue);
      read_pending_r <= read_en;
      if (read_pending_r) head_vld_r <= 1'b1;
      else if (issue) head_vld_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_pending_r) head_r <= loop_dump_t'(read_data);
  end

  assign o_dump_free = 7'(free_r);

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

  chb_loop_regs u_regs (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_reg       (i_reg),
      .o_reg       (o_reg),
      .i_cfg_chan  (head_r.chan),
      .o_cfg       (head_cfg),
      .i_ofs_chan  (ofs_chan),
      .o_cn0_ofs   (cn0_ofs),
      .o_lock      (lock),
      .o_cl_thr    (cl_thr),
      .o_cn0_shift (cn0_shift),
      .o_bs_thr    (bs_thr),
      .i_coef_fetch(coef_fetch),
      .i_coef_chan (coef_chan),
      .o_coef      (coef),
      .o_ss_start  (ss_start),
      .o_ss_req    (ss_req),
      .i_ss_stat   (ss_stat),
      .i_stat      (stat),
      .i_refused   (refused),
      .o_irq       (o_irq)
  );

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
      if (busy_r[s] && slot_r[s].chan == head_r.chan) conflict = 1'b1;
      in_flight = in_flight + 3'(busy_r[s]);
    end
  end

  assign issue = head_vld_r && gap_r == 5'(ISSUE_GAP) && !conflict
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
  val_t prompt_i, prompt_q;
  logic signed [32:0] fll_x, fll_y, num;
  logic [3:0] cnt;
  logic [MEAN_SUM_W-1:0] mean_sum;
  logic [AVG_W-1:0] avg_p, avg_n;
  logic [INT_LEN_W-1:0] int_len;
  logic bs_valid, front_clip;
  logic [4:0] bs_offset;
  logic ss_rd, ss_grant;
  chan_t ss_chan;
  logic [HIST_W-1:0] ss_hist;
  logic [6:0] ss_hist_cnt;
  logic [SEC_W-1:0] ss_sec;

  chb_loop_front u_front (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_issue      (issue),
      .i_dump       (head_r),
      .i_cfg        (head_cfg),
      .i_cn0_shift  (cn0_shift),
      .i_bs_thr     (bs_thr),
      .i_ss_rd      (ss_rd),
      .i_ss_chan    (ss_chan),
      .o_ss_grant   (ss_grant),
      .o_ss_hist    (ss_hist),
      .o_ss_hist_cnt(ss_hist_cnt),
      .o_ss_sec     (ss_sec),
      .o_vld        (front_vld),
      .o_prompt_i   (prompt_i),
      .o_prompt_q   (prompt_q),
      .o_fll_x      (fll_x),
      .o_fll_y      (fll_y),
      .o_num        (num),
      .o_cnt        (cnt),
      .o_sum        (mean_sum),
      .o_avg_p      (avg_p),
      .o_avg_n      (avg_n),
      .o_int_len    (int_len),
      .o_bs_valid   (bs_valid),
      .o_bs_offset  (bs_offset),
      .o_clipped    (front_clip)
  );

  // DISCRIMINATORS
  // The Costas vector enters the CORDIC with the front results and the FLL vector one cycle
  // later.
  logic fll_vld_r;
  logic signed [32:0] fll_x_r, fll_y_r;
  logic cordic_in_vld, cordic_four;
  logic signed [32:0] cordic_x, cordic_y;
  logic cordic_vld, cordic_clip;
  logic signed [DISC_W-1:0] cordic_angle;
  logic div_vld, div_clip;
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

  // TOKEN SLOTS
  always_ff @(posedge i_clk) begin
    if (issue) begin
      slot_r[next_slot_r] <= '{
          chan: head_r.chan,
          gen: head_r.gen,
          first: head_r.first,
          epoch_idx: head_r.epoch_idx,
          carr_rate: head_r.carr_rate,
          code_rate: head_r.code_rate,
          cfg: head_cfg,
          clipped: 1'b0,
          bs_valid: 1'b0,
          bs_offset: '0,
          cn0: '0
      };
      upd_idx_r[next_slot_r] <= head_r.epoch_idx + SIDX_W'(i_loop_delay);
    end
    if (front_vld) begin
      slot_r[id_r[FRONT_LAT]].clipped   <= front_clip;
      slot_r[id_r[FRONT_LAT]].bs_valid  <= bs_valid;
      slot_r[id_r[FRONT_LAT]].bs_offset <= bs_offset;
    end
    if (cn0_vld) slot_r[id_r[T_CN0]].cn0 <= cn0;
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
  logic filt_vld;
  token_t filt_tok;
  logic [CARR_W-1:0] carr_new;
  logic [CODE_RATE_W-1:0] code_new;
  logic pl, cl, freewheel, lost;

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
      .i_e_phase  (e_phase_r[id_r[T_FILT]]),
      .i_e_freq   (cordic_angle),
      .i_e_code   (e_code_r[id_r[T_FILT]]),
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
      .o_used      (out_used),
      .o_arm_vld   (o_arm_vld),
      .o_arm       (o_arm),
      .i_arm_ready (i_arm_ready),
      .i_arm_result(i_arm_result),
      .o_rec       (o_rec),
      .i_rec_ready (i_rec_ready),
      .o_refused   (refused)
  );

  // SECONDARY-CODE SEARCH
  chb_loop_ss u_ss (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (ss_start),
      .i_req     (ss_req),
      .o_rd      (ss_rd),
      .o_rd_chan (ss_chan),
      .i_rd_grant(ss_grant),
      .i_hist    (ss_hist),
      .i_hist_cnt(ss_hist_cnt),
      .i_sec     (ss_sec),
      .o_stat    (ss_stat)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  queue_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> free_r != '0)
  else $error("loop dump queue overflow");

  queue_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(free_r) + 32'(stored_r) + 32'(read_pending_r) + 32'(head_vld_r) == QUEUE_DEPTH);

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

  slot_free_at_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> !busy_r[next_slot_r]);
`endif

endmodule
