// Loop engine front: prescaling, products, prompt mean, C/N0 averages, bit sync and sign history.
module chb_loop_front
  import chb_pkg::*;
  import chb_loop_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_issue,
    input  loop_dump_t                   i_dump,
    input  loop_cfg_t                    i_cfg,
    input  logic        [           3:0] i_cn0_shift,
    input  logic        [     BIN_W-1:0] i_bs_thr,
    // Sign history read for the secondary-code search
    input  logic                         i_ss_rd,
    input  chan_t                        i_ss_chan,
    output logic                         o_ss_grant,
    output hist_snap_t                   o_ss_snap,
    input  logic                         i_hist_rd,
    input  logic        [    CHAN_W+4:0] i_hist_addr,
    output logic        [          31:0] o_hist_data,
    // State sweep after reset, no issue and no snapshot while high
    output logic                         o_clearing,
    // Results, FRONT_LAT cycles after the issue
    output logic                         o_vld,
    output val_t                         o_prompt_i,
    output val_t                         o_prompt_q,
    output logic signed [          32:0] o_fll_x,
    output logic signed [          32:0] o_fll_y,
    output logic signed [          32:0] o_num,
    output logic        [           3:0] o_cnt,
    output logic        [MEAN_SUM_W-1:0] o_sum,
    output logic        [     AVG_W-1:0] o_avg_p,
    output logic        [     AVG_W-1:0] o_avg_n,
    output logic        [ INT_LEN_W-1:0] o_int_len,
    output logic                         o_bs_valid,
    output logic        [           4:0] o_bs_offset,
    output logic                         o_clipped
);

  localparam int EARLY_W = $bits(early_t);
  localparam int WIN_AW = CHAN_W + 4;

  typedef struct packed {
    chan_t                chan;
    logic                 first;
    loop_cfg_t            cfg;
    logic [INT_LEN_W-1:0] int_len;
    logic [SEC_W-1:0]     sec_idx;
  } ctl_t;

  // STATE MEMORIES
  logic                 early_rd_en;
  chan_t                early_rd_addr;
  logic   [EARLY_W-1:0] early_rd_data;
  logic                 early_wr_en;
  chan_t                early_wr_addr;
  early_t               early_wr_data;
  logic                 win_rd_en;
  logic   [ WIN_AW-1:0] win_rd_addr;
  logic   [  POW_W-1:0] win_rd_data;
  logic                 win_wr_en;
  logic   [ WIN_AW-1:0] win_wr_addr;
  logic   [  POW_W-1:0] win_wr_data;

  // The search reads only while the front holds no dump, so its snapshot is taken between two
  // dumps and never meets the pipeline on the port or on an address.
  logic   [FRONT_LAT:1] vld_r;

  // STATE SWEEP
  // After reset every channel's early state is written to zero, one channel a cycle, so a search
  // of a channel with no dump since the reset reads an empty history. The history RAM itself is
  // left as it is because an empty count masks every slot.
  logic                 clearing_r;
  chan_t                clear_chan_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clearing_r   <= 1'b1;
      clear_chan_r <= '0;
    end else if (clearing_r) begin
      clear_chan_r <= clear_chan_r + 1'b1;
      if (clear_chan_r == CHAN_W'(NUM_CHAN - 1)) clearing_r <= 1'b0;
    end
  end

  assign o_clearing    = clearing_r;

  assign o_ss_grant    = i_ss_rd && !i_issue && vld_r == '0 && !clearing_r;
  assign early_rd_en   = i_issue || o_ss_grant;
  assign early_rd_addr = i_issue ? i_dump.chan : i_ss_chan;

  chb_ram_1r1w #(
      .DEPTH(NUM_CHAN),
      .WIDTH(EARLY_W)
  ) u_early (
      .i_clk    (i_clk),
      .i_wr_en  (early_wr_en),
      .i_wr_addr(early_wr_addr),
      .i_wr_data(early_wr_data),
      .i_rd_en  (early_rd_en),
      .i_rd_addr(early_rd_addr),
      .o_rd_data(early_rd_data)
  );

  chb_ram_1r1w #(
      .DEPTH(NUM_CHAN * MEAN_SLOTS),
      .WIDTH(POW_W)
  ) u_window (
      .i_clk    (i_clk),
      .i_wr_en  (win_wr_en),
      .i_wr_addr(win_wr_addr),
      .i_wr_data(win_wr_data),
      .i_rd_en  (win_rd_en),
      .i_rd_addr(win_rd_addr),
      .o_rd_data(win_rd_data)
  );

  early_t early_rd;
  assign early_rd = early_t'(early_rd_data);

  assign o_ss_snap = '{
          word: early_rd.hist_word,
          pos: early_rd.hist_pos,
          cnt: early_rd.hist_cnt,
          sec: early_rd.hist_sec
      };

  // SIGN HISTORY RAM
  // Word w of a channel holds the signs of dumps 32w to 32w + 31 modulo HIST_LEN, written once
  // the word is full. The partial word stays in the early state.
  logic              hist_wr_en;
  logic [CHAN_W+4:0] hist_wr_addr;
  logic [      31:0] hist_wr_data;

  chb_ram_1r1w #(
      .DEPTH(NUM_CHAN * HIST_WORDS),
      .WIDTH(32)
  ) u_history (
      .i_clk    (i_clk),
      .i_wr_en  (hist_wr_en),
      .i_wr_addr(hist_wr_addr),
      .i_wr_data(hist_wr_data),
      .i_rd_en  (i_hist_rd),
      .i_rd_addr(i_hist_addr),
      .o_rd_data(o_hist_data)
  );

  // STAGE VALIDS

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) vld_r <= '0;
    else vld_r <= {vld_r[FRONT_LAT-1:1], i_issue};
  end

  // STAGE 1: STATE IN, ROUNDING
  ctl_t ctl1_r;
  acc_t [NUM_SUMS-1:0] sum1_r;

  // The dump's fields and its state are held, not shifted: the next dump is issued only after
  // this one has left the front.
  always_ff @(posedge i_clk) begin
    if (i_issue)
      ctl1_r <= '{
          chan: i_dump.chan,
          first: i_dump.first,
          cfg: i_cfg,
          int_len: i_dump.int_len,
          sec_idx: i_dump.sec_idx
      };
    if (i_issue) sum1_r <= i_dump.corr;
  end

  assign win_rd_en   = vld_r[1];
  assign win_rd_addr = {ctl1_r.chan, early_rd.mean_slot};

  early_t early2_r;
  logic signed [32:0] round2_r[NUM_SUMS];

  always_ff @(posedge i_clk) begin
    if (vld_r[1]) early2_r <= early_rd;
    for (int k = 0; k < NUM_SUMS; k++) begin
      round2_r[k] <= 33'(sum1_r[k])
          + (ctl1_r.cfg.prescale == '0 ? 33'sd0 : 33'sd1 <<< (ctl1_r.cfg.prescale - 1'b1));
    end
  end

  // STAGE 2: SHIFT AND CLAMP
  val_t x3_r[NUM_SUMS];
  logic clip3_r;
  logic [POW_W-1:0] old3_r;

  // The previous prompt is copied out of the held state a stage early, once for the cross and
  // once for the dot multipliers, because one flop driving both misses the cycle. The cross copy
  // loads only with the dump so that synthesis does not merge the two.
  val_t cross_i3_r;
  val_t cross_q3_r;
  val_t dot_i3_r;
  val_t dot_q3_r;

  always_ff @(posedge i_clk) begin
    if (vld_r[2]) begin
      cross_i3_r <= early2_r.prev_i;
      cross_q3_r <= early2_r.prev_q;
    end
    dot_i3_r <= early2_r.prev_i;
    dot_q3_r <= early2_r.prev_q;
  end

  always_ff @(posedge i_clk) begin
    logic clip;
    old3_r <= win_rd_data;
    clip = 1'b0;
    for (int k = 0; k < NUM_SUMS; k++) begin
      logic signed [32:0] shifted;
      shifted = round2_r[k] >>> ctl1_r.cfg.prescale;
      if (shifted > 33'sd32767) begin
        x3_r[k] <= 16'sh7FFF;
        clip = 1'b1;
      end else if (shifted < -33'sd32768) begin
        x3_r[k] <= -16'sh8000;
        clip = 1'b1;
      end else begin
        x3_r[k] <= VAL_W'(shifted);
      end
    end
    clip3_r <= clip;
  end

  // STAGE 3: PRODUCTS
  val_t x4_r[NUM_SUMS];
  logic clip4_r;
  logic [POW_W-1:0] old4_r;
  logic [POW_W-1:0] sq4_r[NUM_SUMS];
  logic signed [31:0] cross_a4_r;
  logic signed [31:0] cross_b4_r;
  logic signed [31:0] dot_a4_r;
  logic signed [31:0] dot_b4_r;
  logic signed [17:0] el4_r;
  logic neg4_r;

  always_ff @(posedge i_clk) begin
    clip4_r <= clip3_r;
    old4_r  <= old3_r;
    for (int k = 0; k < NUM_SUMS; k++) begin
      x4_r[k]  <= x3_r[k];
      sq4_r[k] <= POW_W'(32'(x3_r[k]) * 32'(x3_r[k]));
    end
    cross_a4_r <= 32'(cross_i3_r) * 32'(x3_r[S_QP]);
    cross_b4_r <= 32'(cross_q3_r) * 32'(x3_r[S_IP]);
    dot_a4_r   <= 32'(dot_i3_r) * 32'(x3_r[S_IP]);
    dot_b4_r   <= 32'(dot_q3_r) * 32'(x3_r[S_QP]);
    el4_r      <= 18'(x3_r[S_IE]) - 18'(x3_r[S_IL]);
    neg4_r     <= x3_r[S_IP] < 0;
  end

  // STAGE 4: POWERS, CROSS AND DOT
  // The value leaving the mean window is taken off the sum here, a stage ahead of the new one.
  // Whether one leaves is known from stage 2 on, because the dump's state is held.
  logic [3:0] mean_k;
  logic drop_r;
  logic [MEAN_SUM_W-1:0] base5_r;

  always_ff @(posedge i_clk) begin
    drop_r  <= !ctl1_r.first && early2_r.mean_cnt == mean_k;
    base5_r <= early2_r.mean_sum - (drop_r ? MEAN_SUM_W'(old4_r) : '0);
  end

  val_t ip5_r;
  val_t qp5_r;
  logic clip5_r;
  logic neg5_r;
  logic [POW_W-1:0] pe5_r;
  logic [POW_W-1:0] pl5_r;
  logic [POW_W-1:0] pp5_r;
  logic [POW_W-1:0] pn5_r;
  logic signed [32:0] cross5_r;
  logic signed [32:0] dot5_r;
  logic signed [17:0] coh5_r;
  logic [VAL_W:0] abs5_r;

  always_ff @(posedge i_clk) begin
    ip5_r    <= x4_r[S_IP];
    qp5_r    <= x4_r[S_QP];
    clip5_r  <= clip4_r;
    neg5_r   <= neg4_r;
    pe5_r    <= sq4_r[S_IE] + sq4_r[S_QE];
    pl5_r    <= sq4_r[S_IL] + sq4_r[S_QL];
    pp5_r    <= sq4_r[S_IP] + sq4_r[S_QP];
    pn5_r    <= sq4_r[S_IN] + sq4_r[S_QN];
    cross5_r <= 33'(cross_a4_r) - 33'(cross_b4_r);
    dot5_r   <= 33'(dot_a4_r) + 33'(dot_b4_r);
    coh5_r   <= neg4_r ? -el4_r : el4_r;
    abs5_r   <= neg4_r ? (VAL_W + 1)'(-32'(x4_r[S_IP])) : (VAL_W + 1)'(x4_r[S_IP]);
  end

  // Upper half formed for both carries, because synthesis builds one long carry chain for a
  // plain sum and that misses the cycle.
  function automatic logic [MEAN_SUM_W-1:0] add_mean(input logic [MEAN_SUM_W-1:0] a,
                                                     input logic [MEAN_SUM_W-1:0] b);
    logic [  MEAN_SUM_W/2:0] low;
    logic [MEAN_SUM_W/2-1:0] high0;
    logic [MEAN_SUM_W/2-1:0] high1;
    low = {1'b0, a[MEAN_SUM_W/2-1:0]} + {1'b0, b[MEAN_SUM_W/2-1:0]};
    high0 = a[MEAN_SUM_W-1:MEAN_SUM_W/2] + b[MEAN_SUM_W-1:MEAN_SUM_W/2];
    high1 = (MEAN_SUM_W / 2)'(({a[MEAN_SUM_W-1:MEAN_SUM_W/2], 1'b1}
        + {b[MEAN_SUM_W-1:MEAN_SUM_W/2], 1'b1}) >> 1);
    return {low[MEAN_SUM_W/2] ? high1 : high0, low[MEAN_SUM_W/2-1:0]};
  endfunction

  // STAGE 5: DISCRIMINATOR NUMERATOR, MEAN SUM, AVERAGE STEPS, BIT PHASE
  val_t ip6_r;
  val_t qp6_r;
  logic clip6_r;
  logic neg6_r;
  logic signed [32:0] cross6_r;
  logic signed [32:0] dot6_r;
  logic signed [32:0] num6_r;
  logic [POW_W-1:0] u6_r;
  logic [3:0] k6_r;
  logic [MEAN_SUM_W-1:0] sum6_r;
  logic [AVG_W-1:0] yp6_r;
  logic [AVG_W-1:0] yn6_r;
  logic signed [AVG_W-1:0] dp6_r;
  logic signed [AVG_W-1:0] dn6_r;
  logic [4:0] phase6_r;
  logic edge6_r;
  logic [BIN_W-1:0] bin6_r;

  logic [4:0] phase_next;
  logic [POW_W-1:0] u5;
  logic [AVG_W-1:0] yp5;
  logic [AVG_W-1:0] yn5;

  assign u5  = ctl1_r.cfg.coherent ? POW_W'(abs5_r) : pp5_r;
  assign yp5 = {pp5_r, 8'h00};
  assign yn5 = {pn5_r, 8'h00};

  always_comb begin
    if (ctl1_r.first) begin
      mean_k = ctl1_r.cfg.mean_len == '0 ? 4'd1 : ctl1_r.cfg.mean_len;
    end else begin
      mean_k = early2_r.mean_k;
    end
    if (ctl1_r.first) begin
      phase_next = '0;
    end else if (early2_r.bs_valid) begin
      phase_next = early2_r.bs_phase;
    end else if (6'(early2_r.bs_phase) + 6'd1 >= 6'(ctl1_r.cfg.bit_period) + 6'd1) begin
      phase_next = '0;
    end else begin
      phase_next = early2_r.bs_phase + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    ip6_r    <= ip5_r;
    qp6_r    <= qp5_r;
    clip6_r  <= clip5_r;
    neg6_r   <= neg5_r;
    cross6_r <= cross5_r;
    dot6_r   <= dot5_r;
    num6_r   <= ctl1_r.cfg.coherent ? 33'(coh5_r) : $signed({1'b0, pe5_r}) - $signed({1'b0, pl5_r});
    u6_r     <= u5;
    k6_r     <= mean_k;
    sum6_r   <= ctl1_r.first ? MEAN_SUM_W'(u5) : add_mean(base5_r, MEAN_SUM_W'(u5));
    yp6_r    <= yp5;
    yn6_r    <= yn5;
    dp6_r    <= AVG_W'(($signed({1'b0, yp5}) - $signed({1'b0, early2_r.avg_p})) >>> i_cn0_shift);
    dn6_r    <= AVG_W'(($signed({1'b0, yn5}) - $signed({1'b0, early2_r.avg_n})) >>> i_cn0_shift);
    phase6_r <= phase_next;
    edge6_r  <= neg5_r != early2_r.bs_sign;
    bin6_r   <= early2_r.bs_bin[phase_next];
  end

  // STAGE 6: NEW STATE
  // Upper half formed for both carries, as for the mean sum
  function automatic logic [AVG_W-1:0] add_avg(input logic [AVG_W-1:0] a,
                                               input logic [AVG_W-1:0] b);
    logic [  AVG_W/2:0] low;
    logic [AVG_W/2-1:0] high0;
    logic [AVG_W/2-1:0] high1;
    low   = {1'b0, a[AVG_W/2-1:0]} + {1'b0, b[AVG_W/2-1:0]};
    high0 = a[AVG_W-1:AVG_W/2] + b[AVG_W-1:AVG_W/2];
    high1 = (AVG_W / 2)'(({a[AVG_W-1:AVG_W/2], 1'b1} + {b[AVG_W-1:AVG_W/2], 1'b1}) >> 1);
    return {low[AVG_W/2] ? high1 : high0, low[AVG_W/2-1:0]};
  endfunction

  early_t early_nxt;
  logic hist_full_nxt;
  logic [MEAN_SUM_W-1:0] sum_nxt;
  logic [3:0] cnt_nxt;
  logic [3:0] slot_nxt;
  logic [BIN_W-1:0] bin_nxt;

  always_comb begin
    early_nxt = early2_r;
    sum_nxt   = sum6_r;
    bin_nxt   = bin6_r == '1 ? bin6_r : bin6_r + 1'b1;

    // prompt mean
    if (ctl1_r.first) begin
      cnt_nxt  = 4'd1;
      slot_nxt = k6_r == 4'd1 ? 4'd0 : 4'd1;
    end else begin
      cnt_nxt  = early2_r.mean_cnt == k6_r ? k6_r : early2_r.mean_cnt + 1'b1;
      slot_nxt = early2_r.mean_slot + 1'b1 == k6_r ? 4'd0 : early2_r.mean_slot + 1'b1;
    end
    early_nxt.mean_k    = k6_r;
    early_nxt.mean_cnt  = cnt_nxt;
    early_nxt.mean_slot = slot_nxt;
    early_nxt.mean_sum  = sum_nxt;

    // FLL prompt
    early_nxt.prev_i = ip6_r;
    early_nxt.prev_q = qp6_r;

    // C/N0 averages
    if (ctl1_r.first) begin
      early_nxt.avg_p = yp6_r;
      early_nxt.avg_n = yn6_r;
    end else begin
      early_nxt.avg_p = add_avg(early2_r.avg_p, dp6_r);
      early_nxt.avg_n = add_avg(early2_r.avg_n, dn6_r);
    end

    // bit sync
    if (ctl1_r.first) begin
      early_nxt.bs_phase  = '0;
      early_nxt.bs_sign   = neg6_r;
      early_nxt.bs_best   = '0;
      early_nxt.bs_bcnt   = '0;
      early_nxt.bs_second = '0;
      early_nxt.bs_valid  = 1'b0;
      early_nxt.bs_bin    = '0;
    end else if (!early2_r.bs_valid) begin
      early_nxt.bs_phase = phase6_r;
      early_nxt.bs_sign  = neg6_r;
      if (edge6_r) begin
        early_nxt.bs_bin[phase6_r] = bin_nxt;
        if (phase6_r == early2_r.bs_best) begin
          early_nxt.bs_bcnt = bin_nxt;
        end else if (bin_nxt > early2_r.bs_bcnt) begin
          early_nxt.bs_second = early2_r.bs_bcnt;
          early_nxt.bs_best   = phase6_r;
          early_nxt.bs_bcnt   = bin_nxt;
        end else if (bin_nxt > early2_r.bs_second) begin
          early_nxt.bs_second = bin_nxt;
        end
      end
      early_nxt.bs_valid = early_nxt.bs_bcnt >= i_bs_thr
          && {1'b0, early_nxt.bs_second, 1'b0} <= {2'b00, early_nxt.bs_bcnt};
    end

    // sign history
    hist_full_nxt = 1'b0;
    if (ctl1_r.first) begin
      early_nxt.hist_word = 32'(neg6_r);
      early_nxt.hist_pos  = HIST_POS_W'(1);
      early_nxt.hist_cnt  = HIST_CNT_W'(1);
    end else begin
      early_nxt.hist_word[early2_r.hist_pos[4:0]] = neg6_r;
      early_nxt.hist_pos = early2_r.hist_pos + 1'b1;
      early_nxt.hist_cnt = early2_r.hist_cnt == HIST_CNT_W'(HIST_LEN) ? early2_r.hist_cnt
          : early2_r.hist_cnt + 1'b1;
      hist_full_nxt = early2_r.hist_pos[4:0] == 5'd31;
    end
    early_nxt.hist_sec = ctl1_r.sec_idx;
  end

  early_t early7_r;
  logic hist_full7_r;
  logic [4:0] hist_slot7_r;
  val_t ip7_r;
  val_t qp7_r;
  logic clip7_r;
  logic signed [32:0] cross7_r;
  logic signed [32:0] dot7_r;
  logic signed [32:0] num7_r;
  logic [POW_W-1:0] u7_r;
  logic [3:0] slot7_r;

  always_ff @(posedge i_clk) begin
    early7_r     <= early_nxt;
    hist_full7_r <= hist_full_nxt;
    hist_slot7_r <= early2_r.hist_pos[HIST_POS_W-1:5];
    ip7_r        <= ip6_r;
    qp7_r        <= qp6_r;
    clip7_r      <= clip6_r;
    cross7_r     <= cross6_r;
    dot7_r       <= dot6_r;
    num7_r       <= num6_r;
    u7_r         <= u6_r;
    slot7_r      <= ctl1_r.first ? 4'd0 : early2_r.mean_slot;
  end

  // STAGE 7: WRITE-BACK AND RESULTS
  assign early_wr_en   = vld_r[FRONT_LAT] || clearing_r;
  assign early_wr_addr = clearing_r ? clear_chan_r : ctl1_r.chan;
  assign early_wr_data = clearing_r ? '0 : early7_r;
  assign win_wr_en     = vld_r[FRONT_LAT];
  assign win_wr_addr   = {ctl1_r.chan, slot7_r};
  assign win_wr_data   = u7_r;
  assign hist_wr_en    = vld_r[FRONT_LAT] && hist_full7_r;
  assign hist_wr_addr  = {ctl1_r.chan, hist_slot7_r};
  assign hist_wr_data  = early7_r.hist_word;

  logic fll_on;
  assign fll_on      = ctl1_r.cfg.fll && !ctl1_r.first;

  assign o_vld       = vld_r[FRONT_LAT];
  assign o_prompt_i  = ip7_r;
  assign o_prompt_q  = qp7_r;
  assign o_fll_x     = fll_on ? dot7_r : '0;
  assign o_fll_y     = fll_on ? cross7_r : '0;
  assign o_num       = num7_r;
  assign o_cnt       = early7_r.mean_cnt;
  assign o_sum       = early7_r.mean_sum;
  assign o_avg_p     = early7_r.avg_p;
  assign o_avg_n     = early7_r.avg_n;
  assign o_int_len   = ctl1_r.int_len;
  assign o_bs_valid  = early7_r.bs_valid;
  assign o_bs_offset = early7_r.bs_best;
  assign o_clipped   = clip7_r;

  logic unused_front;
  assign unused_front = ^{ctl1_r.sec_idx, i_dump.gen, i_dump.stream, i_dump.epoch_idx, i_dump.carr_rate,
                          i_dump.code_rate};

  // ASSERTIONS
`ifndef SYNTHESIS
  // Issues are 16 cycles apart, so the front holds one dump at a time.
  one_dump_in_front :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> vld_r == '0);

  mean_count_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      vld_r[FRONT_LAT] |-> early7_r.mean_cnt <= early7_r.mean_k && early7_r.mean_k != '0);

  hist_count_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      vld_r[FRONT_LAT] |-> early7_r.hist_cnt <= HIST_CNT_W'(HIST_LEN));

  // State sweep
  no_issue_while_clearing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> !clearing_r);

  front_empty_while_clearing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clearing_r |-> vld_r == '0);

  sweep_runs_to_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      clearing_r && clear_chan_r != CHAN_W'(NUM_CHAN - 1) |=> clearing_r);

  sweep_ends_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      clearing_r && clear_chan_r == CHAN_W'(NUM_CHAN - 1) |=> !clearing_r);

  sweep_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !clearing_r |=> !clearing_r);

  search_between_dumps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ss_grant |-> !early_wr_en);
`endif

endmodule
