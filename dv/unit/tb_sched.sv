`timescale 1ns / 1ps

module tb;
  import chb_pkg::*;

  localparam longint SEED = 64'h5C4E_D000_0000_0031;
  localparam longint WATCHDOG_CYCLES = 3_000_000;
  localparam int WORD_STEP = 4;  // one word every 391 / 4 = 97.75 cycles
  localparam int WORD_PERIOD = 391;
  localparam int CORR_RETIRE_LAT = 20;
  localparam int CODE_RETIRE_LAT = 23;
  localparam int DUMP_LAT = 8;
  localparam int LATCH_LAT = 10;
  localparam int OVERRUN_LAT = 5;
  localparam int PRIME_LAT = 12;
  localparam int PRIME_LONG_LAT = 4100;  // Gold prime of 16,383 chips at 4 chips a cycle
  localparam int PRIME_CA_LAT = 260;  // C/A prime that steps over 1,020 chips
  localparam int PRIME_ENGINE = 3;  // primes the code generator queues and builds
  localparam int START_OLD_WORDS = 4096 - 72;  // start_old limit behind the writer
  localparam int START_OLD_WIDE = 8192 - 144;  // the same on the wide ring, in wide words
  localparam int OVERRUN_WIDE = 8192 - 16;  // overrun stop of an unchosen wide start
  localparam longint START_AHEAD_WORDS = 64'd1 << 41;  // start_old limit ahead of the writer
  localparam longint EPOCH_AGE_WORDS = 64'd1 << 41;  // the start_epoch rule ends this far back
  localparam int HOST_J1 = 4;  // register response to the judge's read of the channel
  localparam int PORT_J1 = 3;  // handoff and loop results to the judge's read
  localparam int MODEL_LAG = 4;
  localparam int EPOCH_PERIOD = 8000;
  localparam int HIST = 64;
  localparam int NUM_BINS_TB = 7;
  localparam int NUM_REASONS_TB = 11;

  // DUT PORTS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  reg_req_t i_reg = '0;
  reg_rsp_t o_reg;
  logic i_fe_running = 1'b1;
  logic i_break = 1'b0;
  logic i_time_valid = 1'b1;
  logic [1:0] i_num_streams = 2'd2;
  logic i_has_loop = 1'b1;
  logic i_has_wide = 1'b1;
  widx_t i_wr_word = '0;
  widx_t i_wr_word2 = '0;
  logic [NUM_CHAN-1:0] i_owner = '0;
  chan_evt_t i_cfg_ignored = '0;
  logic [NUM_CHAN-1:0] o_chan_idle;
  chan_evt_t o_pf;
  blk_t o_blk;
  logic o_prime_vld;
  prime_t o_prime;
  logic i_prime_ready = 1'b0;
  chan_evt_t i_prime_done = '0;
  chan_evt_t i_corr_retire = '0;
  chan_evt_t i_code_retire = '0;
  chan_evt_t i_overrun = '0;
  dump_evt_t i_dump_evt = '0;
  logic [6:0] i_dump_free = 7'd32;
  logic [1:0] i_epoch_vld = '0;
  sidx_t [1:0] i_epoch_idx = '0;
  logic [1:0] i_epoch_open = '0;
  sidx_t i_epoch_done = '0;
  logic i_epoch_done_vld = 1'b0;
  sidx_t o_progress_min;
  logic o_progress_vld;
  logic [1:0][6:0] o_latch_cnt;
  logic i_hand_vld = 1'b0;
  arm_t i_hand = '0;
  logic o_hand_ready;
  arm_result_t o_hand_result;
  logic i_loop_vld = 1'b0;
  arm_t i_loop = '0;
  logic o_loop_ready;
  arm_result_t o_loop_result;
  logic [15:0] o_loop_delay;
  logic o_irq_refused;
  logic o_irq_overrun;

  always #1.25 clk = !clk;

  chb_sched dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_reg           (i_reg),
      .o_reg           (o_reg),
      .i_fe_running    (i_fe_running),
      .i_break         (i_break),
      .i_time_valid    (i_time_valid),
      .i_num_streams   (i_num_streams),
      .i_has_loop      (i_has_loop),
      .i_has_wide      (i_has_wide),
      .i_wr_word       (i_wr_word),
      .i_wr_word2      (i_wr_word2),
      .i_ring_run      (2'b00),
      .i_owner         (i_owner),
      .i_cfg_ignored   (i_cfg_ignored),
      .o_chan_idle     (o_chan_idle),
      .o_pf            (o_pf),
      .o_blk           (o_blk),
      .o_prime_vld     (o_prime_vld),
      .o_prime         (o_prime),
      .i_prime_ready   (i_prime_ready),
      .i_prime_done    (i_prime_done),
      .i_corr_retire   (i_corr_retire),
      .i_code_retire   (i_code_retire),
      .i_overrun       (i_overrun),
      .i_dump_evt      (i_dump_evt),
      .i_dump_free     (i_dump_free),
      .i_epoch_vld     (i_epoch_vld),
      .i_epoch_idx     (i_epoch_idx),
      .i_epoch_open    (i_epoch_open),
      .i_epoch_done    (i_epoch_done),
      .i_epoch_done_vld(i_epoch_done_vld),
      .o_progress_min  (o_progress_min),
      .o_progress_vld  (o_progress_vld),
      .o_latch_cnt     (o_latch_cnt),
      .i_hand_vld      (i_hand_vld),
      .i_hand          (i_hand),
      .o_hand_ready    (o_hand_ready),
      .o_hand_result   (o_hand_result),
      .i_loop_vld      (i_loop_vld),
      .i_loop          (i_loop),
      .o_loop_ready    (o_loop_ready),
      .o_loop_result   (o_loop_result),
      .o_loop_delay    (o_loop_delay),
      .o_irq_refused   (o_irq_refused),
      .o_irq_overrun   (o_irq_overrun)
  );

  // RANDOM SOURCE
  longint unsigned rng_state = SEED;
  function automatic longint unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction
  function automatic int pick(input int range);
    return int'(next_random() % longint'(range));
  endfunction

  int errors = 0;
  task automatic fail(input string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cyc, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // BENCH CONTROL, set by the sequencer and applied by the bench at the next edge
  longint cyc = 0;
  logic ring_burst = 1'b0;
  logic ring_run = 1'b1;
  logic [6:0] dump_free_set = 7'd32;
  logic time_valid_set = 1'b1;
  logic break_req = 1'b0;
  int loop_delay = 1024;
  int loop_wait_min = 100;
  int loop_wait_span = 500;
  logic [NUM_CHAN-1:0] dump_period_vld = '0;
  int dump_at_start = -1;  // channel whose next judged start meets a dump
  gen_t dump_at_gen;
  sidx_t dump_at_idx;
  int dump_period[NUM_CHAN];
  logic ep_freeze = 1'b0;  // no epoch completes
  bit model_on = 1'b1;  // replay blocks and results into the model
  int prime_lat = PRIME_LAT;
  bit prime_serial = 1'b0;  // primes built one at a time behind a queue, as in the code generator

  // register access
  logic reg_busy = 1'b0;
  logic reg_sent = 1'b0;
  reg_req_t reg_pend = '0;
  logic [31:0] reg_rdata;
  logic host_issue = 1'b0;
  arm_t host_arm;

  // arm ports
  arm_t hand_q[$];
  arm_t loop_q[$];
  int hand_id_q[$];
  int loop_id_q[$];
  cmd_result_e port_res[int];
  int next_ticket = 1;
  logic hand_wait = 1'b0;
  logic loop_wait = 1'b0;
  typedef struct {
    longint due;
    arm_t   arm;
  } timed_arm_t;
  timed_arm_t loop_sched_q[$];

  // RESULT LOG
  int results_seen = 0;
  arm_result_t last_result;
  int reason_count[16];
  int loop_late = 0;
  int loop_results = 0;

  // REFERENCE MODEL OF THE CHANNELS
  ch_state_e m_st[NUM_CHAN];
  bit m_slot_vld[NUM_CHAN];
  bit m_slot_start[NUM_CHAN];
  sidx_t m_slot_idx[NUM_CHAN];
  int m_slot_run[NUM_CHAN];  // first run that can hold the stop in the slot
  bit m_start_chosen[NUM_CHAN];  // start in a chosen run, not yet applied
  start_t m_start_pay[NUM_CHAN];
  sidx_t m_q_idx[NUM_CHAN][$];
  upd_t m_q_pay[NUM_CHAN][$];
  gen_t m_gen[NUM_CHAN];
  int m_stream[NUM_CHAN];
  int m_code_len[NUM_CHAN];
  int m_int_len[NUM_CHAN];
  longint m_next_word[NUM_CHAN];
  sidx_t m_start_idx[NUM_CHAN];
  int m_last_run[NUM_CHAN];
  int m_dead_run[NUM_CHAN];
  // the stopping run of a channel taken over by a start, still to issue
  bit m_tail[NUM_CHAN];
  int m_tail_run[NUM_CHAN];
  longint m_tail_word[NUM_CHAN];  // its next block
  sidx_t m_tail_stop[NUM_CHAN];
  int m_tail_stream[NUM_CHAN];
  int tail_latches = 0;
  int m_refused[NUM_CHAN];
  int m_disc[NUM_CHAN];
  bit m_overrun_flag[NUM_CHAN];
  bit m_break_flag[NUM_CHAN];
  int latch_seen[NUM_CHAN];
  int blk_seen[NUM_CHAN];
  bit m_hold_vld[NUM_CHAN];
  longint m_hold_end[NUM_CHAN];  // last sample a run may reach
  int hold_binds = 0;
  longint m_accept_cyc[NUM_CHAN];
  bit m_primed[NUM_CHAN];
  int prime_out[NUM_CHAN];
  int retire_out[NUM_CHAN];
  longint retire_seen[NUM_CHAN];
  longint last_first_cyc = -10;
  int applied_cmds = 0;
  int discarded_cmds = 0;
  int accepted_cmds = 0;
  int stopping_cmds = 0;  // judged while a chosen stop waits

  // runs in prefetch order
  typedef struct {
    int     chan;
    longint pf_cyc;
    longint word;
    int     len;
    bit     done;
    longint wr_at_pf;
    bit     hold_vld;
    longint hold;
  } mrun_t;
  mrun_t runs[$];
  int run_issue = 0;
  int run_cur = -1;
  int run_len_min_seen = 99;
  int short_runs = 0;
  bit check_min_run = 1'b0;
  int ready_bubbles = 0;

  // late decisions that wait for the end of the run they depend on
  typedef struct {
    int    run;
    int    chan;
    sidx_t idx;
    bit    late;
  } defer_t;
  defer_t defer_q[$];
  int defer_checked = 0;

  // observed events replayed into the model in cycle order
  typedef enum int {
    EV_BLK,
    EV_OVERRUN,
    EV_BREAK
  } ev_kind_e;
  typedef struct {
    ev_kind_e    kind;
    longint      cyc;
    blk_t        blk;
    logic [1:0]  ep_vld;
    sidx_t [1:0] ep_idx;
    int          chan;
  } ev_t;
  ev_t ev_q[$];

  // input histories, by cycle
  widx_t h_wr[HIST];
  widx_t h_wr2[HIST];
  logic h_wide[HIST];
  logic h_fe[HIST];
  logic h_tv[HIST];
  sidx_t h_done[HIST];
  logic h_done_vld[HIST];
  bit h_stale[HIST];  // the epoch lay 2^41 words or more behind the writer since it changed
  bit epoch_stale = 1'b0;
  logic [NUM_CHAN-1:0] h_owner[HIST];
  logic [1:0] h_ep_vld[HIST];
  logic [6:0] h_free[HIST];
  int irq_overruns = 0;
  sidx_t [1:0] h_ep_idx[HIST];
  logic h_brk[HIST];
  logic [NUM_CHAN-1:0] h_stopped[HIST];

  // STAND-IN STATE
  int wr_acc = 0;
  widx_t wr_word = 64'd10000;
  widx_t wr_word2 = 64'd20000;
  logic wide_behind = 1'b0;  // the second wide word of the last main word follows a cycle later
  typedef struct {
    longint due;
    int     chan;
  } timed_chan_t;
  timed_chan_t corr_ret_q[$];
  timed_chan_t code_ret_q[$];
  timed_chan_t prime_done_q[$];
  timed_chan_t overrun_q[$];
  typedef struct {
    longint due;
    int     chan;
    gen_t   gen;
    sidx_t  idx;
  } timed_dump_t;
  timed_dump_t dump_q[$];
  typedef struct {
    longint due;
    int     slot;
  } timed_latch_t;
  timed_latch_t latch_q[$];
  logic [NUM_CHAN-1:0] overrun_next_run = '0;

  // epoch stand-in
  sidx_t ep_next = 64'd163000;
  logic [1:0] ep_open = '0;
  sidx_t ep_idx[2];
  int ep_written[2];
  longint ep_done_cyc[2];
  sidx_t ep_done_idx = '0;
  logic ep_done_vld = 1'b0;
  int epochs_done = 0;
  typedef struct {
    sidx_t  idx;
    longint cyc;
  } done_t;
  done_t done_log[$];

  // MODEL HELPERS
  function automatic longint t_of_run(input int r);
    return (runs[r].word + runs[r].len) * 16 - 1;
  endfunction

  // a channel's index in wide samples, the unit of time of the progress
  function automatic longint time_of(input int c, input longint idx);
    return m_stream[c] == 2 ? idx : 2 * idx;
  endfunction

  function automatic bit loop_owned(input int c, input longint at);
    return h_owner[at%HIST][c];
  endfunction

  // rule order of the command table
  // With stopping set, the stop in the slot is taken as chosen and not yet applied.
  function automatic cmd_result_e model_judge(input int src, input arm_t a, input longint j1,
                                              input bit stopping, output bit defer,
                                              output int run_ref);
    int c;
    bit owner_loop;
    bit int_bad;
    int int_len;
    int code_len;
    longint code_rate;
    longint t_idx;
    bit t_known;
    bit late;
    longint old_limit;
    longint wr_at;
    c = a.chan;
    defer = 1'b0;
    run_ref = -1;
    owner_loop = loop_owned(c, j1);

    begin
      int sn = a.op == OP_START ? int'(a.start.stream) : m_stream[c];
      if (!(h_fe[(j1+1)%HIST] && h_tv[(j1+1)%HIST]
            && (sn < int'(i_num_streams) || (sn == 2 && h_wide[(j1+1)%HIST]))))
        return RES_STREAM;
    end

    if (a.op == OP_START) begin
      int_len   = a.start.int_len;
      code_len  = a.start.code_len;
      code_rate = a.start.code_rate;
      int_bad   = int_len < 1 || int_len > INT_LEN_MAX;
      if (code_rate > longint'(CODE_RATE_MAX) || a.start.code_phase[45:32] >= a.start.code_len
          || code_len < CODE_LEN_MIN || a.start.sec_idx > a.start.sec_len_m1 || int_bad)
        return RES_RANGE;
    end else if (a.op == OP_UPDATE) begin
      int_len   = a.upd.set_int ? int'(a.upd.int_len) : m_int_len[c];
      code_len  = m_code_len[c];
      code_rate = a.upd.code_rate;
      int_bad   = a.upd.set_int && (a.upd.int_len < 1 || a.upd.int_len > INT_LEN_MAX);
      if (code_rate > longint'(CODE_RATE_MAX) || int_bad) return RES_RANGE;
    end else if (a.op != OP_STOP && a.op != OP_CANCEL) begin
      return RES_RANGE;
    end
    if (owner_loop && (a.op == OP_START || a.op == OP_UPDATE)) begin
      // integration of int_len periods must be longer than the loop delay, in samples
      if (!(real'(int_len) * real'(code_len) * 4294967296.0 > real'(loop_delay) * real'(code_rate)))
        return RES_RANGE;
    end

    if (a.op == OP_UPDATE) begin
      if (src == 1 || (src == 0 && owner_loop) || (src == 2 && !owner_loop)) return RES_OWNER;
    end else if (src == 2) begin
      return RES_OWNER;
    end
    if (a.op == OP_UPDATE && src == 2 && a.gen != m_gen[c]) return RES_STALE;

    if (a.op == OP_START && m_st[c] != CH_IDLE && !stopping) return RES_STATE;
    if ((a.op == OP_STOP || a.op == OP_UPDATE) && (m_st[c] == CH_IDLE || stopping))
      return RES_STATE;
    if (a.op == OP_CANCEL) begin
      // the slot command must not be in a chosen run yet
      if (!m_slot_vld[c]) return RES_STATE;
      if (m_last_run[c] >= 0) begin
        int r = m_last_run[c];
        if (m_slot_start[c]) return RES_STATE;
        if (runs[r].done) begin
          if (longint'(m_slot_idx[c]) <= t_of_run(r)) return RES_STATE;
        end else begin
          defer   = 1'b1;
          run_ref = r;
        end
      end
      return RES_ACCEPTED;
    end
    if ((a.op == OP_START || a.op == OP_STOP) && m_slot_vld[c] && !stopping) return RES_SLOT_FULL;
    if (a.op == OP_UPDATE && m_q_idx[c].size() >= 2) return RES_QUEUE_FULL;
    if (a.op == OP_UPDATE) begin
      foreach (m_q_idx[c][k]) if (a.idx <= m_q_idx[c][k]) return RES_ORDER;
      if (m_slot_vld[c] && m_slot_start[c] && a.idx <= m_slot_idx[c]) return RES_ORDER;
      if (m_slot_vld[c] && !m_slot_start[c] && a.idx >= m_slot_idx[c]) return RES_ORDER;
    end
    if (a.op == OP_STOP || a.op == OP_UPDATE) begin
      if (m_last_run[c] < 0) begin
        t_idx   = longint'(m_start_idx[c]) - 1;
        t_known = 1'b1;
      end else begin
        t_known = runs[m_last_run[c]].done;
        t_idx   = t_known ? t_of_run(m_last_run[c]) : 0;
      end
      if (!t_known) begin
        defer   = 1'b1;
        run_ref = m_last_run[c];
        return RES_ACCEPTED;
      end
      late = longint'(a.idx) <= t_idx;
      if (late) return RES_LATE;
      return RES_ACCEPTED;
    end
    wr_at = a.start.stream == 2 ? longint'(h_wr2[(j1-1)%HIST]) : longint'(h_wr[(j1-1)%HIST]);
    old_limit = wr_at - (a.start.stream == 2 ? START_OLD_WIDE : START_OLD_WORDS);
    if (old_limit > 0 && longint'(a.idx >> 4) < old_limit) return RES_START_OLD;
    if (longint'(a.idx >> 4) - wr_at >= START_AHEAD_WORDS) return RES_START_OLD;
    // no limit once the epoch lay 2^41 words behind the writer, unless it changed since
    if (h_stale[j1%HIST] && h_done[(j1+1)%HIST] == h_done[j1%HIST]
        && h_done_vld[(j1+1)%HIST] == h_done_vld[j1%HIST])
      return RES_ACCEPTED;
    // a wide start compares with the wide sample of the epoch
    if (h_done_vld[(j1+1)%HIST] && longint'(a.idx)
        <= (a.start.stream == 2 ? 2 : 1) * longint'(h_done[(j1+1)%HIST]))
      return RES_START_EPOCH;
    return RES_ACCEPTED;
  endfunction

  // apply an accepted command to the model
  task automatic model_accept(input arm_t a, input arm_result_t r, input bit stopping,
                              input int stop_run);
    int c = a.chan;
    int removed = 0;
    accepted_cmds++;
    case (a.op)
      OP_START: begin
        // the rest of the stopping run belongs to the old generation
        if (stopping) begin
          m_tail[c] = 1'b1;
          m_tail_run[c] = stop_run;
          m_tail_word[c] = m_next_word[c];
          m_tail_stop[c] = m_slot_idx[c];
          m_tail_stream[c] = m_stream[c];
          m_dead_run[c] = stop_run;
          m_q_idx[c].delete();
          m_q_pay[c].delete();
        end
        m_st[c] = CH_ARMED;
        m_hold_vld[c] = 1'b0;
        m_slot_vld[c] = 1'b1;
        m_slot_start[c] = 1'b1;
        m_slot_idx[c] = a.idx;
        m_gen[c] = m_gen[c] + 1'b1;
        m_start_pay[c] = a.start;
        m_start_pay[c].gen = m_gen[c];
        m_stream[c] = a.start.stream;
        m_code_len[c] = a.start.code_len;
        m_int_len[c] = a.start.int_len;
        m_start_idx[c] = a.idx;
        m_accept_cyc[c] = cyc;
        m_primed[c] = 1'b0;
        m_last_run[c] = -1;
        m_start_chosen[c] = 1'b0;
        m_next_word[c] = a.idx >> 4;
        if (m_q_idx[c].size() != 0) fail($sformatf("start on channel %0d with queued updates", c));
      end
      OP_STOP: begin
        while (m_q_idx[c].size() != 0 && m_q_idx[c][$] >= a.idx) begin
          void'(m_q_idx[c].pop_back());
          void'(m_q_pay[c].pop_back());
          removed++;
        end
        m_slot_vld[c]   = 1'b1;
        m_slot_start[c] = 1'b0;
        m_slot_idx[c]   = a.idx;
        m_slot_run[c]   = runs.size();
      end
      OP_UPDATE: begin
        m_q_idx[c].push_back(a.idx);
        m_q_pay[c].push_back(a.upd);
        if (a.upd.set_int) m_int_len[c] = a.upd.int_len;
      end
      OP_CANCEL: begin
        if (m_slot_start[c]) begin
          removed = m_q_idx[c].size();
          m_q_idx[c].delete();
          m_q_pay[c].delete();
          m_st[c] = CH_IDLE;
        end
        m_slot_vld[c] = 1'b0;
      end
      default: ;
    endcase
    discarded_cmds += removed;
    m_disc[c] = (m_disc[c] + removed > 7) ? 7 : m_disc[c] + removed;
    if (removed != int'(r.discarded))
      fail($sformatf("channel %0d: %0d updates discarded, result says %0d", c, removed, r.discarded
           ));
  endtask

  task automatic model_stop_all(input int c);
    m_hold_vld[c] = 1'b0;
    discarded_cmds += m_q_idx[c].size() + (m_slot_vld[c] ? 1 : 0);
    m_st[c] = CH_IDLE;
    m_slot_vld[c] = 1'b0;
    m_start_chosen[c] = 1'b0;
    m_q_idx[c].delete();
    m_q_pay[c].delete();
  endtask

  // a stop in the slot whose run may hold it, chosen and still issuing
  function automatic bit stop_maybe_chosen(input int c, output int r);
    r = m_last_run[c];
    return m_slot_vld[c] && !m_slot_start[c] && r >= m_slot_run[c] && !runs[r].done;
  endfunction

  // judge one result against the model
  task automatic check_result(input int src, input arm_t a, input arm_result_t r, input longint j1);
    cmd_result_e exp, exp_stopping;
    bit defer, defer_stopping;
    int run_ref, run_stopping;
    bit maybe_stopping, ok_now, ok_stopping, stopping;
    bit kill_break, kill_stop;
    int stop_run;
    exp = model_judge(src, a, j1, 1'b0, defer, run_ref);
    maybe_stopping = a.op != OP_CANCEL && stop_maybe_chosen(a.chan, stop_run);
    exp_stopping = maybe_stopping ? model_judge(src, a, j1, 1'b1, defer_stopping, run_stopping) :
        exp;

    // a break, or an overrun stop of the channel, between the read and the write of the judge
    kill_break = 1'b0;
    kill_stop = 1'b0;
    for (longint k = j1; k < j1 + 3; k++) begin
      kill_break |= h_brk[k%HIST];
      kill_stop |= h_stopped[k%HIST][a.chan];
    end
    if (kill_break || (kill_stop && a.op != OP_START)) begin
      if (kill_break) exp = RES_STREAM;
      else if (exp != RES_STREAM && exp != RES_RANGE && exp != RES_OWNER && exp != RES_STALE)
        exp = RES_STATE;
      defer = 1'b0;
      maybe_stopping = 1'b0;
    end
    results_seen++;
    last_result = r;
    reason_count[r.result]++;
    if (src == 2 && a.op == OP_UPDATE && a.gen == m_gen[a.chan]) m_hold_vld[a.chan] = 1'b0;
    if (src == 2) begin
      loop_results++;
      if (r.result == RES_LATE) loop_late++;
    end
    if (r.chan != a.chan || r.op != a.op) fail("result names another command");

    // the result tells whether the stop's run was chosen, checked when that run ends
    ok_now = defer ? r.result == RES_ACCEPTED || r.result == RES_LATE : r.result == exp;
    ok_stopping = maybe_stopping && r.result == exp_stopping;
    stopping = ok_stopping && !ok_now;
    if (maybe_stopping && ok_now != ok_stopping)
      defer_q.push_back('{run: stop_run, chan: a.chan, idx: m_slot_idx[a.chan], late: stopping
                        });
    if (stopping) begin
      defer = 1'b0;
      exp   = exp_stopping;
      stopping_cmds++;
    end

    if (defer) begin
      // T is the end of a run still issuing: accepted or late, checked when the run ends
      if (r.result != RES_ACCEPTED && !(a.op == OP_CANCEL ? r.result == RES_STATE
                                        : r.result == RES_LATE))
        fail($sformatf(
             "channel %0d op %0d: result %0d where late or accepted was due", a.chan, a.op, r.result
             ));
      else if (a.op != OP_CANCEL)
        defer_q.push_back('{run: run_ref, chan: a.chan, idx: a.idx, late: r.result == RES_LATE
                          });
      else
        defer_q.push_back('{run: run_ref, chan: a.chan, idx: m_slot_idx[a.chan],
                          late: r.result == RES_STATE});
    end else if (r.result != exp) begin
      fail($sformatf(
           "channel %0d op %0d idx %0d src %0d: result %0d, model %0d (j1 %0d fe %0d tv %0d)",
           a.chan,
           a.op,
           a.idx,
           src,
           r.result,
           exp,
           j1,
           h_fe[(j1+1)%HIST],
           h_tv[(j1+1)%HIST]
           ));
    end
    if (r.result == RES_ACCEPTED) model_accept(a, r, stopping, stop_run);
    else if (r.result != RES_ACCEPTED) m_refused[a.chan] |= 1 << (r.result - 1);
  endtask

  // resolve deferred decisions once the run has ended
  task automatic resolve_defer();
    for (int k = 0; k < defer_q.size(); k++) begin
      if (runs[defer_q[k].run].done) begin
        bit late = longint'(defer_q[k].idx) <= t_of_run(defer_q[k].run);
        if (late != defer_q[k].late)
          fail($sformatf(
               "channel %0d idx %0d: late %0d but the chosen run ends at %0d",
               defer_q[k].chan,
               defer_q[k].idx,
               defer_q[k].late,
               t_of_run(
                   defer_q[k].run
               )
               ));
        defer_checked++;
        defer_q.delete(k);
        k--;
      end
    end
  endtask

  // a block of the stopping run of a taken-over channel, which latches up to its stop
  task automatic model_tail_block(input ev_t e);
    blk_t b = e.blk;
    int c = b.chan;
    longint w = b.word;
    longint f = m_tail_stream[c] == 2 ? 2 : 1;
    bit exp_stop = (longint'(m_tail_stop[c]) >> 4) == w;
    bit exp_latch = 1'b0;
    int exp_slot = 0;
    if (w != m_tail_word[c])
      fail($sformatf("channel %0d stopping run: block %0d, position %0d", c, w, m_tail_word[c]));
    for (int j = 0; j < 2; j++) begin
      longint ex = f * longint'(e.ep_idx[j]);
      if (e.ep_vld[j] && (ex >> 4) == w && !(exp_stop && lane_t'(ex) >= m_tail_stop[c][3:0])) begin
        exp_latch = 1'b1;
        exp_slot  = j;
      end
    end
    if (b.stop_vld != exp_stop || (exp_stop && !b.last))
      fail($sformatf("channel %0d stopping run word %0d: stop %0d last %0d, expected stop %0d", c, w,
                     b.stop_vld, b.last, exp_stop));
    if (b.start_vld) fail($sformatf("channel %0d: start in its stopping run", c));
    if (b.latch_vld != exp_latch)
      fail($sformatf("channel %0d stopping run word %0d: latch %0d expected %0d", c, w, b.latch_vld,
                     exp_latch));
    if (exp_latch) begin
      tail_latches++;
      foreach (done_log[k])
      if (done_log[k].idx == e.ep_idx[exp_slot] && done_log[k].cyc <= e.cyc)
        fail($sformatf("epoch %0d completed before the stopping run of channel %0d latched it",
                       e.ep_idx[exp_slot], c));
    end
    m_tail_word[c] = w + 1;
    if (exp_stop) m_tail[c] = 1'b0;
  endtask

  // replay one issued block against the model
  task automatic model_block(input ev_t e);
    blk_t b = e.blk;
    int c = b.chan;
    longint w = b.word;
    bit trunc;
    bit active_before;
    bit exp_start, exp_stop;
    int n_upd;
    lane_t start_lane, stop_lane;
    // run bookkeeping
    if (b.first) begin
      if (run_issue >= runs.size()) begin
        fail("block without a prefetch");
        return;
      end
      run_cur = run_issue++;
      if (runs[run_cur].chan != c) fail("run issued out of prefetch order");
      if (e.cyc - runs[run_cur].pf_cyc < PF_LEAD) fail("prefetch too close to the first block");
      runs[run_cur].word = w;
    end
    if (run_cur < 0) return;
    trunc = b.stop_vld && b.stop_lane == 0 && b.last && !b.start_vld && b.upd_vld == '0
        && m_st[c] == CH_IDLE;
    if (m_dead_run[c] == run_cur || trunc) begin
      if (m_tail[c] && m_tail_run[c] == run_cur) model_tail_block(e);
      if (b.last) begin
        runs[run_cur].len  = int'(w - runs[run_cur].word) + 1;
        runs[run_cur].done = 1'b1;
      end
      return;
    end
    if (w >= longint'(runs[run_cur].wr_at_pf)) fail("block beyond the written words at choice");
    if (runs[run_cur].hold_vld && w * 16 + 15 > runs[run_cur].hold)
      fail($sformatf("channel %0d ran past its loop hold", c));
    if (runs[run_cur].hold_vld && b.last && (w + 1) * 16 + 15 > runs[run_cur].hold
        && w + 1 < runs[run_cur].wr_at_pf && int'(w - runs[run_cur].word) + 1 < loop_delay / 16)
      hold_binds++;
    if (m_st[c] == CH_IDLE) fail($sformatf("block for idle channel %0d", c));
    if (w != m_next_word[c])
      fail($sformatf("channel %0d: block %0d, position %0d", c, w, m_next_word[c]));

    // expected events
    active_before = m_st[c] == CH_ACTIVE;
    exp_start = m_start_chosen[c] && (m_start_idx[c] >> 4) == w;
    exp_stop = m_slot_vld[c] && !m_slot_start[c] && (m_slot_idx[c] >> 4) == w;
    if (m_slot_vld[c] && (m_slot_idx[c] >> 4) < w)
      fail($sformatf("channel %0d lost its slot command", c));
    if (b.start_vld != exp_start)
      fail($sformatf("channel %0d word %0d: start %0d expected %0d", c, w, b.start_vld, exp_start));
    if (exp_start && (b.start_lane != m_start_idx[c][3:0] || b.start != m_start_pay[c]))
      fail("start lane or payload");
    if (b.stop_vld != exp_stop)
      fail($sformatf("channel %0d word %0d: stop %0d expected %0d", c, w, b.stop_vld, exp_stop));
    if (exp_stop && b.stop_lane != m_slot_idx[c][3:0]) fail("stop lane");
    if (exp_stop && !b.last) fail("stop not in the last block of its run");
    start_lane = m_start_idx[c][3:0];
    stop_lane = m_slot_idx[c][3:0];
    n_upd = 0;
    while (m_q_idx[c].size() > n_upd && (m_q_idx[c][n_upd] >> 4) <= w) begin
      if ((m_q_idx[c][n_upd] >> 4) < w) fail($sformatf("channel %0d lost an update", c));
      n_upd++;
    end
    if (b.upd_vld != (n_upd == 2 ? 2'b11 : n_upd == 1 ? 2'b01 : 2'b00))
      fail($sformatf("channel %0d word %0d: updates %b, expected %0d", c, w, b.upd_vld, n_upd));
    for (int k = 0; k < n_upd && k < 2; k++) begin
      if (b.upd_lane[k] != m_q_idx[c][k][3:0] || b.upd[k] != m_q_pay[c][k])
        fail("update lane or payload");
    end
    // latch of an open epoch
    begin
      bit exp_latch = 1'b0;
      int exp_slot = 0;
      for (int j = 0; j < 2; j++) begin
        // epoch E falls on wide sample 2E
        longint ex = (m_stream[c] == 2 ? 2 : 1) * longint'(e.ep_idx[j]);
        if (e.ep_vld[j] && (ex >> 4) == w) begin
          lane_t l = lane_t'(ex);
          bit act = (active_before || (exp_start && start_lane <= l)) && !(exp_stop && stop_lane <= l);
          if (act) begin
            exp_latch = 1'b1;
            exp_slot  = j;
          end
        end
      end
      if (b.latch_vld != exp_latch)
        fail($sformatf("channel %0d word %0d: latch %0d expected %0d", c, w, b.latch_vld, exp_latch
             ));
      if (exp_latch && (b.latch_slot != exp_slot[0]
          || b.latch_lane != lane_t'((m_stream[c] == 2 ? 2 : 1) * longint'(e.ep_idx[exp_slot]))))
        fail("latch slot or lane");
      if (exp_latch) latch_seen[c]++;
      if (exp_latch) begin
        foreach (done_log[k])
        if (done_log[k].idx == e.ep_idx[exp_slot] && done_log[k].cyc <= e.cyc)
          fail("epoch completed before a channel latched it");
      end
    end
    // apply
    if (exp_start) begin
      m_st[c] = CH_ACTIVE;
      m_start_chosen[c] = 1'b0;
      applied_cmds++;
    end
    for (int k = 0; k < n_upd; k++) begin
      void'(m_q_idx[c].pop_front());
      void'(m_q_pay[c].pop_front());
      applied_cmds++;
    end
    if (exp_stop) begin
      m_st[c] = CH_IDLE;
      m_slot_vld[c] = 1'b0;
      m_hold_vld[c] = 1'b0;
      applied_cmds++;
      if (m_q_idx[c].size() != 0) fail("updates left after a stop");
    end
    m_next_word[c] = w + 1;
    if (b.last) begin
      runs[run_cur].len  = int'(w - runs[run_cur].word) + 1;
      runs[run_cur].done = 1'b1;
      if (runs[run_cur].len < run_len_min_seen) run_len_min_seen = runs[run_cur].len;
      if (runs[run_cur].len > 64) fail("run longer than 64 blocks");
      if (loop_owned(c, e.cyc) && runs[run_cur].len > loop_delay / 16)
        fail("run of a loop-owned channel longer than LOOP_DELAY / 16");
      if (check_min_run && !loop_owned(c, e.cyc) && !exp_stop && runs[run_cur].len < 8)
        short_runs++;
    end
  endtask

  task automatic model_upto(input longint upto);
    while (ev_q.size() != 0 && ev_q[0].cyc <= upto) begin
      ev_t e = ev_q.pop_front();
      case (e.kind)
        EV_BLK:  model_block(e);
        EV_OVERRUN: begin
          if (m_st[e.chan] != CH_IDLE) begin
            model_stop_all(e.chan);
            m_overrun_flag[e.chan] = 1'b1;
            m_dead_run[e.chan] = run_cur;
          end
        end
        EV_BREAK: begin
          for (int c = 0; c < NUM_CHAN; c++) begin
            m_tail[c] = 1'b0;
            if (m_st[c] != CH_IDLE) begin
              m_break_flag[c] = 1'b1;
              model_stop_all(c);
            end
          end
        end
        default: ;
      endcase
    end
    resolve_defer();
  endtask

  // THE BENCH, one pass per clock edge
  always @(posedge clk) begin
    longint t;
    t = cyc;
    if (rst_n) begin
      // histories of the inputs of this cycle
      h_wr[t%HIST] = i_wr_word;
      h_wr2[t%HIST] = i_wr_word2;
      h_wide[t%HIST] = i_has_wide;
      h_fe[t%HIST] = i_fe_running;
      h_tv[t%HIST] = i_time_valid;
      begin
        widx_t gap = i_wr_word - i_epoch_done[SIDX_W-1:LANE_W];
        if (i_epoch_done != h_done[(t-1)%HIST] || i_epoch_done_vld != h_done_vld[(t-1)%HIST])
          epoch_stale = 1'b0;
        else if (!gap[WIDX_W-1] && longint'(gap) >= EPOCH_AGE_WORDS) epoch_stale = 1'b1;
        h_stale[t%HIST] = epoch_stale;
      end
      h_done[t%HIST] = i_epoch_done;
      h_done_vld[t%HIST] = i_epoch_done_vld;
      h_owner[t%HIST] = i_has_loop ? i_owner : '0;
      h_ep_vld[t%HIST] = i_epoch_vld;
      h_free[t%HIST] = i_dump_free;
      if (o_irq_overrun) irq_overruns++;
      // a run starts only with room for every dump the correlator may still produce
      if (o_blk.vld && o_blk.first && h_free[(t-2)%HIST] <= 7'(CORR_PIPE_MAX + 4))
        fail("run started without credit");
      h_ep_idx[t%HIST] = i_epoch_idx;
      h_brk[t%HIST] = i_break;
      h_stopped[t%HIST] = dut.overrun_set;

      // an armed channel holds the progress at its start sample from the cycle after the judge
      for (int c = 0; c < NUM_CHAN && model_on; c++) begin
        if (m_st[c] == CH_ARMED && t >= m_accept_cyc[c] + 2
            && (!o_progress_vld || longint'(o_progress_min) > time_of(
                c, m_start_idx[c]
            )))
          fail($sformatf(
               "progress passes the start of armed channel %0d (%0d, valid %0b, start %0d)",
               c,
               o_progress_min,
               o_progress_vld,
               m_start_idx[c]
               ));
      end

      // a prefetched run that could start but no block goes out
      if (check_min_run && !o_blk.vld && runs.size() > run_issue
          && runs[run_issue].pf_cyc + PF_LEAD < t && last_first_cyc != t - 1)
        ready_bubbles++;

      // prefetches and blocks
      if (o_pf.vld) begin
        // the context is written back and a fresh start has its code state prepared
        if (retire_out[o_pf.chan] != 0 || retire_seen[o_pf.chan] >= t)
          fail($sformatf("prefetch of channel %0d before its write-back", o_pf.chan));
        if (m_st[o_pf.chan] == CH_ARMED && m_last_run[o_pf.chan] < 0
            && (!m_primed[o_pf.chan] || prime_out[o_pf.chan] != 0))
          fail($sformatf("channel %0d chosen before its prime was done", o_pf.chan));
        runs.push_back('{chan: o_pf.chan, pf_cyc: t, word: 0, len: 0, done: 1'b0,
                       wr_at_pf: m_stream[o_pf.chan] == 2 ? h_wr2[t%HIST] : h_wr[t%HIST],
                       hold_vld: m_hold_vld[o_pf.chan], hold: m_hold_end[o_pf.chan]});
        // the start's slot is free once its run is chosen
        if (m_st[o_pf.chan] == CH_ARMED && m_last_run[o_pf.chan] < 0) begin
          if (!m_slot_vld[o_pf.chan] || !m_slot_start[o_pf.chan])
            fail($sformatf("channel %0d chosen without its start", o_pf.chan));
          m_slot_vld[o_pf.chan] = 1'b0;
          m_start_chosen[o_pf.chan] = 1'b1;
        end
        m_last_run[o_pf.chan] = runs.size() - 1;
      end
      if (o_blk.vld) begin
        blk_seen[o_blk.chan]++;
        ev_q.push_back('{kind: EV_BLK, cyc: t, blk: o_blk, ep_vld: h_ep_vld[(t-1)%HIST],
                       ep_idx: h_ep_idx[(t-1)%HIST], chan: o_blk.chan});
        if (o_blk.first) begin
          if (last_first_cyc == t - 1) fail("two runs started in consecutive cycles");
          last_first_cyc = t;
        end
        if (o_blk.last) begin
          retire_out[o_blk.chan] += 2;
          corr_ret_q.push_back('{due: t + CORR_RETIRE_LAT, chan: o_blk.chan});
          code_ret_q.push_back('{due: t + CODE_RETIRE_LAT, chan: o_blk.chan});
        end
        if (o_blk.latch_vld) latch_q.push_back('{due: t + LATCH_LAT, slot: o_blk.latch_slot});
        if (o_blk.first && overrun_next_run[o_blk.chan]) begin
          overrun_q.push_back('{due: t + OVERRUN_LAT, chan: o_blk.chan});
          overrun_next_run[o_blk.chan] <= 1'b0;
        end
        // dumps of loop-owned channels every dump_period samples from the start
        if (dump_period_vld[o_blk.chan] && m_st[o_blk.chan] != CH_IDLE) begin
          longint s, first, k, x;
          s = m_start_idx[o_blk.chan];
          first = o_blk.word * 16;
          k = (first - s + dump_period[o_blk.chan]) / dump_period[o_blk.chan];
          x = s + k * dump_period[o_blk.chan];
          if (x >= first && x < first + 16 && k >= 1)
            dump_q.push_back('{due: t + DUMP_LAT, chan: o_blk.chan, gen: m_gen[o_blk.chan],
                             idx: x});
        end
      end
      if (i_break)
        ev_q.push_back('{kind: EV_BREAK, cyc: t + 1, blk: '0, ep_vld: '0, ep_idx: '0, chan: 0
                       });
      if (|dut.overrun_set) begin
        for (int c = 0; c < NUM_CHAN; c++) begin
          if (dut.overrun_set[c])
            ev_q.push_back('{kind: EV_OVERRUN, cyc: t + 1, blk: '0, ep_vld: '0, ep_idx: '0,
                           chan: c});
        end
      end

      // results
      if (o_hand_result.vld) begin
        if (model_on) begin
          model_upto(t - PORT_J1);
          check_result(1, hand_q[0], o_hand_result, t - PORT_J1);
        end
        void'(hand_q.pop_front());
        port_res[hand_id_q.pop_front()] = o_hand_result.result;
      end
      if (o_loop_result.vld) begin
        if (model_on) begin
          model_upto(t - PORT_J1);
          check_result(2, loop_q[0], o_loop_result, t - PORT_J1);
        end
        void'(loop_q.pop_front());
        port_res[loop_id_q.pop_front()] = o_loop_result.result;
      end
      if (o_reg.vld && host_issue) begin
        arm_result_t r;
        r.vld = 1'b1;
        r.chan = dut.cmd_result_r[13:8];
        r.op = cmd_op_e'(dut.cmd_result_r[18:16]);
        r.result = cmd_result_e'(dut.cmd_result_r[3:0]);
        r.discarded = dut.cmd_result_r[5:4];
        if (model_on) begin
          model_upto(t - HOST_J1);
          check_result(0, host_arm, r, t - HOST_J1);
        end
      end
      if (model_on) model_upto(t - MODEL_LAG);
    end

    if (!rst_n) begin
      corr_ret_q.delete();
      code_ret_q.delete();
      prime_done_q.delete();
      overrun_q.delete();
      dump_q.delete();
      latch_q.delete();
      loop_sched_q.delete();
      ev_q.delete();
      defer_q.delete();
      runs.delete();
      run_issue = 0;
      run_cur = -1;
      ep_open = '0;
      ep_done_vld = 1'b0;
    end

    // REGISTER BUS
    i_reg <= '0;
    if (reg_busy && !reg_sent) begin
      i_reg <= reg_pend;
      reg_sent <= 1'b1;
    end
    if (rst_n && o_reg.vld) begin
      if (!reg_busy || !reg_sent) fail("register response without a request");
      reg_rdata  <= o_reg.rdata;
      reg_busy   <= 1'b0;
      reg_sent   <= 1'b0;
      host_issue <= 1'b0;
    end

    // ARM PORTS, the head stays offered until taken
    if (i_hand_vld && o_hand_ready) i_hand_vld <= 1'b0;
    else if (!i_hand_vld && hand_q.size() != 0 && !hand_wait) begin
      i_hand_vld <= 1'b1;
      i_hand <= hand_q[0];
    end
    if (i_loop_vld && o_loop_ready) i_loop_vld <= 1'b0;
    else if (!i_loop_vld && loop_q.size() != 0 && !loop_wait) begin
      i_loop_vld <= 1'b1;
      i_loop <= loop_q[0];
    end
    if (i_hand_vld && o_hand_ready) hand_wait <= 1'b1;
    if (o_hand_result.vld) hand_wait <= 1'b0;
    if (i_loop_vld && o_loop_ready) loop_wait <= 1'b1;
    if (o_loop_result.vld) loop_wait <= 1'b0;
    while (loop_sched_q.size() != 0 && loop_sched_q[0].due <= t) begin
      loop_q.push_back(loop_sched_q[0].arm);
      loop_id_q.push_back(0);
      void'(loop_sched_q.pop_front());
    end

    // RING WRITER
    if (wide_behind) wr_word2 = wr_word2 + 1;
    wide_behind = 1'b0;
    if (ring_burst || (ring_run && wr_acc + WORD_STEP >= WORD_PERIOD)) begin
      wr_word2 = wr_word2 + 1;
      wide_behind = 1'b1;
    end
    if (ring_burst) wr_word = wr_word + 1;
    else if (ring_run) begin
      wr_acc += WORD_STEP;
      if (wr_acc >= WORD_PERIOD) begin
        wr_acc -= WORD_PERIOD;
        wr_word = wr_word + 1;
      end
    end
    i_wr_word <= wr_word;
    i_wr_word2 <= wr_word2;

    // RETIRES, PRIMES, OVERRUNS, DUMPS
    i_corr_retire <= '0;
    if (corr_ret_q.size() != 0 && corr_ret_q[0].due <= t) begin
      i_corr_retire <= '{vld: 1'b1, chan: corr_ret_q[0].chan};
      retire_out[corr_ret_q[0].chan]--;
      retire_seen[corr_ret_q[0].chan] = t + 1;
      void'(corr_ret_q.pop_front());
    end
    i_code_retire <= '0;
    if (code_ret_q.size() != 0 && code_ret_q[0].due <= t) begin
      i_code_retire <= '{vld: 1'b1, chan: code_ret_q[0].chan};
      retire_out[code_ret_q[0].chan]--;
      retire_seen[code_ret_q[0].chan] = t + 1;
      void'(code_ret_q.pop_front());
    end
    if (rst_n && o_prime_vld && i_prime_ready) begin
      int pc;
      longint build_at;
      pc = o_prime.chan;
      build_at = t;
      if (prime_serial && prime_done_q.size() != 0 && prime_done_q[$].due >= build_at)
        build_at = prime_done_q[$].due + 1;
      prime_done_q.push_back('{due: build_at + prime_lat, chan: o_prime.chan});
      prime_out[pc]++;
      if (m_st[pc] == CH_ARMED && m_slot_vld[pc] && m_slot_start[pc]
          && o_prime.code_int == m_start_pay[pc].code_phase[45:32]
          && o_prime.code_len == m_start_pay[pc].code_len
          && o_prime.sec_len_m1 == m_start_pay[pc].sec_len_m1
          && o_prime.sec_idx == m_start_pay[pc].sec_idx)
        m_primed[pc] = 1'b1;
    end
    i_prime_ready <= pick(4) != 0;
    i_prime_done  <= '0;
    if (prime_done_q.size() != 0 && prime_done_q[0].due <= t) begin
      i_prime_done <= '{vld: 1'b1, chan: prime_done_q[0].chan};
      prime_out[prime_done_q[0].chan]--;
      void'(prime_done_q.pop_front());
    end
    if (prime_serial) i_prime_ready <= prime_done_q.size() < PRIME_ENGINE;
    i_overrun <= '0;
    if (overrun_q.size() != 0 && overrun_q[0].due <= t) begin
      i_overrun <= '{vld: 1'b1, chan: overrun_q[0].chan};
      void'(overrun_q.pop_front());
    end
    i_dump_evt <= '0;
    if (dump_at_start >= 0 && dut.u_judge.wr_nxt.vld && dut.u_judge.wr_nxt.start
        && int'(dut.u_judge.arm2_r.chan) == dump_at_start) begin
      i_dump_evt <= '{vld: 1'b1, chan: chan_t'(dump_at_start), gen: dump_at_gen,
                      epoch_idx: dump_at_idx};
      dump_at_start = -1;
    end else if (dump_q.size() != 0 && dump_q[0].due <= t) begin
      timed_dump_t d;
      arm_t a;
      d = dump_q.pop_front();
      a = '0;
      i_dump_evt <= '{vld: 1'b1, chan: d.chan, gen: d.gen, epoch_idx: d.idx};
      if (d.gen == m_gen[d.chan] && m_st[d.chan] == CH_ACTIVE) begin
        m_hold_vld[d.chan] = 1'b1;
        m_hold_end[d.chan] = longint'(d.idx) + loop_delay - 1;
      end
      // the loop engine answers every dump with an update for the dump sample plus the delay
      a.chan = d.chan;
      a.op = OP_UPDATE;
      a.idx = d.idx + loop_delay;
      a.gen = d.gen;
      a.upd.carr_rate = 32'(next_random());
      a.upd.code_rate = CODE_RATE_MAX;
      loop_sched_q.push_back('{due: t + loop_wait_min + pick(loop_wait_span), arm: a});
    end
    i_dump_free <= dump_free_set;
    i_time_valid <= time_valid_set;
    i_break <= break_req && !i_break;
    if (i_break) break_req <= 1'b0;

    // EPOCH SLOTS
    i_epoch_open <= '0;
    // no epochs without the model, whose sample count does not wrap
    while (model_on && longint'(ep_next) < longint'(wr_word) * 16) ep_next = ep_next + EPOCH_PERIOD;
    for (int j = 0; j < 2; j++) begin
      if (ep_open[j] && !ep_freeze && (!o_progress_vld || o_progress_min > 2 * ep_idx[j])
          && ep_written[j] == int'(o_latch_cnt[j])
          && sidx_t'(wr_word) * 16 > ep_idx[j]) begin
        // the stopping run of a taken-over channel latches every epoch before its stop
        for (int c = 0; c < NUM_CHAN; c++) begin
          longint ex;
          ex = (m_tail_stream[c] == 2 ? 2 : 1) * longint'(ep_idx[j]);
          if (model_on && m_tail[c] && ex >= m_tail_word[c] * 16 && ex < longint'(m_tail_stop[c]))
            fail($sformatf(
                 "epoch %0d completed before the stopping run of channel %0d latched it",
                 ep_idx[j],
                 c
                 ));
        end
        ep_open[j]  = 1'b0;
        ep_done_idx = ep_idx[j];
        ep_done_vld = 1'b1;
        epochs_done++;
        done_log.push_back('{idx: ep_idx[j], cyc: t});
      end
    end
    for (int j = 0; j < 2; j++) begin
      if (rst_n && model_on && !ep_open[j] && ep_next >= sidx_t'(wr_word) * 16) begin
        ep_open[j] = 1'b1;
        ep_idx[j] = ep_next;
        ep_written[j] = 0;
        ep_next = ep_next + EPOCH_PERIOD;
        i_epoch_open[j] <= 1'b1;
        break;
      end
    end
    while (latch_q.size() != 0 && latch_q[0].due <= t) begin
      ep_written[latch_q[0].slot]++;
      void'(latch_q.pop_front());
    end
    i_epoch_vld <= ep_open;
    i_epoch_idx <= '{ep_idx[1], ep_idx[0]};
    i_epoch_done <= ep_done_idx;
    i_epoch_done_vld <= ep_done_vld;

    cyc <= cyc + 1;
    if (cyc > WATCHDOG_CYCLES) $fatal(1, "watchdog");
  end

  // SEQUENCER TASKS
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic reg_access(input logic we, input logic [AXIL_AW-1:0] addr,
                            input logic [31:0] wdata, output logic [31:0] rdata);
    reg_pend <= '{vld: 1'b1, we: we, addr: addr, wdata: wdata};
    reg_busy <= 1'b1;
    @(posedge clk);
    while (reg_busy) @(posedge clk);
    rdata = reg_rdata;
  endtask

  task automatic reg_write(input logic [AXIL_AW-1:0] addr, input logic [31:0] wdata);
    logic [31:0] unused;
    reg_access(1'b1, addr, wdata, unused);
  endtask

  task automatic reg_read(input logic [AXIL_AW-1:0] addr, output logic [31:0] rdata);
    reg_access(1'b0, addr, '0, rdata);
  endtask

  // a start payload that passes the range rule
  function automatic start_t good_start(input int stream);
    start_t s = '0;
    s.carr_phase = 32'(next_random());
    s.carr_rate = 32'(next_random());
    s.code_phase = {14'(pick(64)), 32'(next_random())};
    s.code_rate = CODE_RATE_MAX;
    s.code_len = 14'd64;
    s.sec_len_m1 = 10'(pick(1024));
    s.sec_idx = 10'(pick(int'(s.sec_len_m1) < 19 ? int'(s.sec_len_m1) + 1 : 20));
    s.int_len = 5'd4;
    s.stream = stream_t'(stream);
    return s;
  endfunction

  function automatic upd_t good_upd();
    upd_t u = '0;
    u.carr_rate = 32'(next_random());
    u.code_rate = 32'(next_random() % 64'h4000_0001);
    if (u.code_rate < 32'h1000_0000) u.code_rate = 32'h1000_0000;
    u.set_int = pick(4) == 0;
    u.restart = pick(4) == 0;
    u.int_len = 5'd4;
    return u;
  endfunction

  task automatic host_cmd(input int chan, input cmd_op_e op, input longint idx, input start_t s,
                          input upd_t u, output cmd_result_e res);
    arm_t a = '0;
    logic [31:0] rd;
    a.chan = chan_t'(chan);
    a.op = op;
    a.idx = sidx_t'(idx);
    a.start = s;
    a.upd = u;
    reg_write(REG_CMD_IDX_LO, a.idx[31:0]);
    reg_write(REG_CMD_IDX_HI, 32'(a.idx[47:32]));
    if (op == OP_START) begin
      reg_write(REG_CMD_CARR_PHASE, s.carr_phase);
      reg_write(REG_CMD_CARR_RATE, s.carr_rate);
      reg_write(REG_CMD_CODE_PHASE_FRAC, s.code_phase[31:0]);
      reg_write(REG_CMD_CODE_PHASE_INT, {6'd0, s.sec_idx, 2'd0, s.code_phase[45:32]});
      reg_write(REG_CMD_CODE_RATE, s.code_rate);
      reg_write(REG_CMD_CODE, {2'd0, s.sec_len_m1, 2'd0, s.stream, 2'd0, s.code_len});
      reg_write(REG_CMD_INT, {27'd0, s.int_len});
    end else if (op == OP_UPDATE) begin
      reg_write(REG_CMD_CARR_RATE, u.carr_rate);
      reg_write(REG_CMD_CODE_RATE, u.code_rate);
      reg_write(REG_CMD_INT, {22'd0, u.restart, u.set_int, 3'd0, u.int_len});
    end
    host_arm = a;
    host_issue <= 1'b1;
    reg_write(REG_CMD_ISSUE, {21'd0, 3'(op), 2'd0, 6'(chan)});
    reg_read(REG_CMD_RESULT, rd);
    if (!rd[31] || rd[13:8] != 6'(chan) || rd[18:16] != 3'(op)) fail("CMD_RESULT fields");
    res = cmd_result_e'(rd[3:0]);
  endtask

  task automatic port_arm(input int port, input int chan, input cmd_op_e op, input longint idx,
                          input start_t st, input upd_t u, input gen_t gen,
                          output cmd_result_e res);
    arm_t a = '0;
    int   ticket = next_ticket++;
    a.chan = chan_t'(chan);
    a.op = op;
    a.idx = sidx_t'(idx);
    a.start = st;
    a.upd = u;
    a.gen = gen;
    if (port == 1) begin
      hand_q.push_back(a);
      hand_id_q.push_back(ticket);
    end else begin
      loop_q.push_back(a);
      loop_id_q.push_back(ticket);
    end
    while (!port_res.exists(ticket)) @(posedge clk);
    res = port_res[ticket];
  endtask

  task automatic expect_result(input cmd_result_e got, input cmd_result_e want, input string what);
    if (got != want) fail($sformatf("%s: result %0d, expected %0d", what, got, want));
  endtask

  // a start sample some words in the past, but after the last completed epoch
  function automatic longint past_idx(input int words, input int lane);
    longint idx = (longint'(wr_word) - words) * 16 + lane;
    if (ep_done_vld && idx <= longint'(ep_done_idx)) idx = longint'(ep_done_idx) + 1 + lane;
    return idx;
  endfunction

  // the same on the wide stream, in wide samples
  function automatic longint past_idx_wide(input int words, input int lane);
    longint idx = (longint'(wr_word2) - words) * 16 + lane;
    if (ep_done_vld && idx <= 2 * longint'(ep_done_idx)) idx = 2 * longint'(ep_done_idx) + 1 + lane;
    return idx;
  endfunction

  // channels that the random commands run on the wide stream
  function automatic bit offsets_wide(input int c);
    return c == 5 || c == 6;
  endfunction

  // a start some main words of time in the past on the channel's stream
  function automatic longint chan_past_idx(input int c, input int words, input int lane);
    return offsets_wide(c) ? past_idx_wide(2 * words, lane) : past_idx(words, lane);
  endfunction

  // T estimate from the model: the next word to issue, as a sample
  function automatic longint pos_sample(input int c);
    return m_next_word[c] * 16;
  endfunction

  task automatic wait_active(input int c, input int limit);
    int n = 0;
    while (m_st[c] != CH_ACTIVE && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (m_st[c] != CH_ACTIVE) fail($sformatf("channel %0d never became active", c));
  endtask

  task automatic wait_idle(input int c, input int limit);
    int n = 0;
    while (m_st[c] != CH_IDLE && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (m_st[c] != CH_IDLE) fail($sformatf("channel %0d never became idle", c));
  endtask

  task automatic check_status(input int c);
    logic [31:0] rd;
    reg_read(REG_CH_BASE + AXIL_AW'(32 * c) + AXIL_AW'(CH_STATUS_OFS), rd);
    if (rd[18:8] != 11'(m_refused[c]))
      fail($sformatf("CH_STATUS %0d refused %03x, model %03x", c, rd[18:8], m_refused[c]));
    if (rd[29:27] != 3'(m_disc[c]))
      fail($sformatf("CH_STATUS %0d discarded %0d, model %0d", c, rd[29:27], m_disc[c]));
    if (rd[24] != m_overrun_flag[c]) fail($sformatf("CH_STATUS %0d overrun flag", c));
    if (rd[25] != m_break_flag[c]) fail($sformatf("CH_STATUS %0d break flag", c));
    if (rd[5:2] != m_gen[c]) fail($sformatf("CH_STATUS %0d generation", c));
  endtask

  // SEQUENCE
  localparam int LOOP_A = 8;  // loop-owned channels
  localparam int LOOP_B = 9;

  cmd_result_e res;
  start_t st;
  upd_t up;
  logic [31:0] rd;

  // start a host-owned channel and wait until it runs
  task automatic start_host(input int c, input longint idx, input int stream = 0);
    host_cmd(c, OP_START, idx, good_start(stream), '0, res);
    expect_result(res, RES_ACCEPTED, $sformatf("start of channel %0d", c));
  endtask

  // register fields, clamps and the sticky flags
  task automatic phase_regs();
    logic [AXIL_AW-1:0] status40;
    status40 = REG_CH_BASE + AXIL_AW'(32 * 40) + AXIL_AW'(CH_STATUS_OFS);
    reg_write(REG_LOOP_DELAY, 32'd100);
    reg_read(REG_LOOP_DELAY, rd);
    if (rd != 32'd128) fail("LOOP_DELAY below 128 not clamped");
    reg_write(REG_LOOP_DELAY, 32'hFFFF_0400);
    reg_read(REG_LOOP_DELAY, rd);
    if (rd != 32'd1024) fail("LOOP_DELAY field");
    reg_write(REG_SCHED_MIN_RUN, 32'hFFFF_FFFF);
    reg_read(REG_SCHED_MIN_RUN, rd);
    if (rd != 32'h7F) fail("SCHED_MIN_RUN field");
    reg_write(REG_SCHED_MIN_RUN, 32'd8);
    reg_write(REG_CMD_CODE, 32'hFFFF_FFFF);
    reg_read(REG_CMD_CODE, rd);
    if (rd != 32'h3FF3_3FFF) fail("CMD_CODE fields");
    reg_write(REG_CMD_CODE_PHASE_INT, 32'hFFFF_FFFF);
    reg_read(REG_CMD_CODE_PHASE_INT, rd);
    if (rd != 32'h03FF_3FFF) fail("CMD_CODE_PHASE_INT fields");
    reg_write(REG_CMD_INT, 32'hFFFF_FFFF);
    reg_read(REG_CMD_INT, rd);
    if (rd != 32'h0000_031F) fail("CMD_INT fields");
    reg_write(REG_CMD_IDX_HI, 32'hFFFF_FFFF);
    reg_read(REG_CMD_IDX_HI, rd);
    if (rd != 32'h0000_FFFF) fail("CMD_IDX_HI field");
    reg_read(17'h0_0514, rd);
    if (rd != '0) fail("unlisted address reads non-zero");
    reg_read(REG_CMD_RESULT, rd);
    if (rd != '0) fail("CMD_RESULT not zero before any command");
    // configuration write ignored, and a refusal on a high channel
    @(posedge clk);
    i_cfg_ignored <= '{vld: 1'b1, chan: 6'd40};
    @(posedge clk);
    i_cfg_ignored <= '0;
    host_cmd(40, OP_STOP, 100, '0, '0, res);
    expect_result(res, RES_STATE, "stop of an idle channel");
    reg_read(status40, rd);
    if (rd[26] != 1'b1 || rd[14] != 1'b1) fail("CH_STATUS cfg_ignored or state refusal missing");
    reg_read(REG_REFUSED_HI, rd);
    if (rd != 32'h0000_0100) fail("REFUSED_HI");
    reg_write(status40, 32'h0400_0000);
    reg_read(status40, rd);
    if (rd[26] != 1'b0 || rd[14] != 1'b1) fail("CH_STATUS clear of cfg_ignored alone");
    reg_write(status40, 32'h0007_FF00);
    m_refused[40] = 0;
    reg_read(status40, rd);
    if (rd != '0) fail("CH_STATUS not cleared");
    reg_read(REG_REFUSED_HI, rd);
    if (rd != '0) fail("REFUSED_HI not cleared");
  endtask

  task automatic phase_reasons();
    longint s0;
    // stream: the time base is not valid
    time_valid_set <= 1'b0;
    wait_cycles(4);
    host_cmd(5, OP_START, longint'(wr_word) * 16, good_start(0), '0, res);
    expect_result(res, RES_STREAM, "start without a time base");
    time_valid_set <= 1'b1;
    wait_cycles(4);

    // range
    st = good_start(0);
    st.code_rate = CODE_RATE_MAX + 1;
    host_cmd(2, OP_START, longint'(wr_word) * 16, st, '0, res);
    expect_result(res, RES_RANGE, "code rate above 2^30");
    st = good_start(0);
    st.code_len = 14'd63;
    host_cmd(2, OP_START, longint'(wr_word) * 16, st, '0, res);
    expect_result(res, RES_RANGE, "code length 63");
    st = good_start(0);
    st.int_len = 5'd21;
    host_cmd(2, OP_START, longint'(wr_word) * 16, st, '0, res);
    expect_result(res, RES_RANGE, "int_len 21");
    st = good_start(0);
    st.code_phase[45:32] = 14'd64;
    host_cmd(2, OP_START, longint'(wr_word) * 16, st, '0, res);
    expect_result(res, RES_RANGE, "code phase at the code length");
    // loop-owned: 4 periods of 256 samples are not longer than LOOP_DELAY 1024
    host_cmd(LOOP_A, OP_START, longint'(wr_word + 30) * 16, good_start(0), '0, res);
    expect_result(res, RES_RANGE, "integration not longer than the loop delay");

    // start_old and start_epoch
    host_cmd(2, OP_START, (longint'(wr_word) - 5000) * 16, good_start(0), '0, res);
    expect_result(res, RES_START_OLD, "start older than the ring");
    while (!ep_done_vld) @(posedge clk);
    host_cmd(2, OP_START, longint'(ep_done_idx), good_start(0), '0, res);
    expect_result(res, RES_START_EPOCH, "start at the completed epoch");
    // the ring boundary, judged by the model against the write count the judge saw
    for (int k = 0; k < 4; k++) begin
      port_arm(1, 2, OP_START,
               (longint'(wr_word) - START_OLD_WORDS - 1 + k / 2) * 16 + 15 * (k % 2), good_start(0),
               '0, '0, res);
      if (res == RES_ACCEPTED) port_arm(1, 2, OP_CANCEL, 0, '0, '0, '0, res);
    end

    // state, slot, queue and order on a start far enough ahead
    s0 = longint'(wr_word + 40) * 16 + 5;
    start_host(0, s0);
    host_cmd(0, OP_START, s0 + 16, good_start(0), '0, res);
    expect_result(res, RES_STATE, "start of an armed channel");
    host_cmd(0, OP_STOP, s0 + 100, '0, '0, res);
    expect_result(res, RES_SLOT_FULL, "stop while the start is pending");
    host_cmd(1, OP_STOP, s0 + 100, '0, '0, res);
    expect_result(res, RES_STATE, "stop of an idle channel");
    host_cmd(1, OP_CANCEL, 0, '0, '0, res);
    expect_result(res, RES_STATE, "cancel with nothing pending");
    host_cmd(0, OP_UPDATE, s0 + 50, '0, good_upd(), res);
    expect_result(res, RES_ACCEPTED, "first update");
    host_cmd(0, OP_UPDATE, s0 + 30, '0, good_upd(), res);
    expect_result(res, RES_ORDER, "update before a queued one");
    host_cmd(0, OP_UPDATE, s0, '0, good_upd(), res);
    expect_result(res, RES_ORDER, "update at the start sample");
    host_cmd(0, OP_UPDATE, s0 + 60, '0, good_upd(), res);
    expect_result(res, RES_ACCEPTED, "second update");
    host_cmd(0, OP_UPDATE, s0 + 70, '0, good_upd(), res);
    expect_result(res, RES_QUEUE_FULL, "third update");
    host_cmd(0, OP_CANCEL, 0, '0, '0, res);
    expect_result(res, RES_ACCEPTED, "cancel of a pending start");
    if (last_result.discarded != 2'd2) fail("cancel did not report the two queued updates");

    // owner and stale
    port_arm(2, 3, OP_UPDATE, s0 + 50, '0, good_upd(), '0, res);
    expect_result(res, RES_OWNER, "loop update of a host-owned channel");
    port_arm(1, 3, OP_UPDATE, s0 + 50, '0, good_upd(), '0, res);
    expect_result(res, RES_OWNER, "handoff update");
    reg_write(REG_LOOP_DELAY, 32'd512);
    loop_delay = 512;
    wait_cycles(2);
    port_arm(1, LOOP_A, OP_START, s0 + 3, good_start(0), '0, '0, res);
    expect_result(res, RES_ACCEPTED, "handoff start of a loop-owned channel");
    host_cmd(LOOP_A, OP_UPDATE, s0 + 50, '0, good_upd(), res);
    expect_result(res, RES_OWNER, "host update of a loop-owned channel");
    port_arm(2, LOOP_A, OP_UPDATE, s0 + 600, '0, good_upd(), m_gen[LOOP_A] + 1'b1, res);
    expect_result(res, RES_STALE, "loop update of another generation");
    up = good_upd();
    up.code_rate = CODE_RATE_MAX;
    up.set_int = 1'b0;
    port_arm(2, LOOP_A, OP_UPDATE, s0 + 600, '0, up, m_gen[LOOP_A], res);
    expect_result(res, RES_ACCEPTED, "loop update");
    port_arm(1, LOOP_A, OP_STOP, s0 + 2000, '0, '0, '0, res);
    expect_result(res, RES_SLOT_FULL, "handoff stop while the start is pending");
    wait_active(LOOP_A, 20000);
    port_arm(1, LOOP_A, OP_STOP, pos_sample(LOOP_A) + 800, '0, '0, '0, res);
    expect_result(res, RES_ACCEPTED, "handoff stop of a loop-owned channel");
    wait_idle(LOOP_A, 20000);

    // late
    start_host(1, past_idx(100, 7));
    wait_active(1, 20000);
    host_cmd(1, OP_UPDATE, pos_sample(1) - 300, '0, good_upd(), res);
    expect_result(res, RES_LATE, "update behind the scheduled-through index");
    host_cmd(1, OP_STOP, pos_sample(1) - 1, '0, '0, res);
    expect_result(res, RES_LATE, "stop behind the scheduled-through index");
    for (int c = 0; c < 9; c++) check_status(c);
    reg_read(REG_REFUSED_LO, rd);
    for (int c = 0; c < 32; c++) if (rd[c] != (m_refused[c] != 0)) fail("REFUSED_LO");
  endtask

  // commands at every offset from the scheduled-through index, also inside the issuing run
  task automatic phase_offsets(input int count);
    for (int c = 2; c < 7; c++)
      if (m_st[c] == CH_IDLE)
        start_host(c, chan_past_idx(c, 150 + pick(100), pick(16)), offsets_wide(c) ? 2 : 0);
    for (int n = 0; n < count; n++) begin
      bit fast = pick(2) == 0;
      int c = fast ? LOOP_A : 1 + pick(6);
      int roll = pick(100);
      longint base = pos_sample(c);
      longint ofs = pick(4) == 0 ? longint'(pick(2200)) - 200 : longint'(pick(1200)) - 40;
      if (m_st[c] == CH_IDLE) begin
        if (!fast && pick(2) == 0)
          host_cmd(c, OP_START, chan_past_idx(c, pick(300), pick(16)), good_start(
                   offsets_wide(c) ? 2 : 0), '0, res);
        else
          port_arm(1, c, OP_START, chan_past_idx(c, pick(400), pick(16)), good_start(
                   offsets_wide(c) ? 2 : 0), '0, '0, res);
      end else if (roll < 75) begin
        up = good_upd();
        if (fast) begin
          up.code_rate = CODE_RATE_MAX;
          up.set_int   = 1'b0;
          port_arm(2, c, OP_UPDATE, base + ofs, '0, up, m_gen[c], res);
        end else begin
          host_cmd(c, OP_UPDATE, base + ofs, '0, up, res);
        end
      end else if (roll < 92) begin
        if (!fast && pick(2) == 0) host_cmd(c, OP_STOP, base + ofs, '0, '0, res);
        else port_arm(1, c, OP_STOP, base + ofs, '0, '0, '0, res);
      end else begin
        if (!fast && pick(2) == 0) host_cmd(c, OP_CANCEL, 0, '0, '0, res);
        else port_arm(1, c, OP_CANCEL, 0, '0, '0, '0, res);
      end
      wait_cycles(pick(fast ? 12 : 40));
      if (pick(8) == 0) dump_free_set <= 7'(26 + pick(7));
    end
    dump_free_set <= 7'd32;
    if (defer_checked < 60)
      fail($sformatf("only %0d commands met a run still issuing", defer_checked));
    // the wide channels leave the stream 0 load of the later phases
    for (int c = 5; c < 7; c++) begin
      int n = 0;
      while (m_st[c] != CH_IDLE && n < 10) begin
        if (!(m_slot_vld[c] && !m_slot_start[c]))
          host_cmd(c, m_slot_vld[c] ? OP_CANCEL : OP_STOP, pos_sample(c) + 2000, '0, '0, res);
        wait_cycles(2000);
        n++;
      end
      wait_idle(c, 40000);
    end
  endtask

  // two updates in one block and stops that meet queued updates
  task automatic phase_directed();
    longint w;
    int c = 12;
    start_host(c, past_idx(20, 1));
    wait_active(c, 20000);
    w = longint'(wr_word) + 30;
    host_cmd(c, OP_UPDATE, w * 16 + 3, '0, good_upd(), res);
    expect_result(res, RES_ACCEPTED, "first update of the block");
    host_cmd(c, OP_UPDATE, w * 16 + 15, '0, good_upd(), res);
    expect_result(res, RES_ACCEPTED, "second update of the block");
    while (m_q_idx[c].size() != 0) @(posedge clk);

    w = longint'(wr_word) + 40;
    host_cmd(c, OP_UPDATE, w * 16 + 1, '0, good_upd(), res);
    host_cmd(c, OP_UPDATE, w * 16 + 90, '0, good_upd(), res);
    host_cmd(c, OP_STOP, w * 16 + 50, '0, '0, res);
    expect_result(res, RES_ACCEPTED, "stop between two updates");
    if (last_result.discarded != 2'd1) fail("stop did not discard the later update");
    host_cmd(c, OP_UPDATE, w * 16 + 60, '0, good_upd(), res);
    expect_result(res, RES_ORDER, "update after a pending stop");
    host_cmd(c, OP_CANCEL, 0, '0, '0, res);
    expect_result(res, RES_ACCEPTED, "cancel of a pending stop");
    host_cmd(c, OP_UPDATE, w * 16 + 200, '0, good_upd(), res);
    host_cmd(c, OP_STOP, w * 16 + 1, '0, '0, res);
    expect_result(res, RES_ACCEPTED, "stop at the first update");
    if (last_result.discarded != 2'd2) fail("stop did not discard both updates");
    wait_idle(c, 30000);
    host_cmd(c, OP_CANCEL, 0, '0, '0, res);
    expect_result(res, RES_STATE, "cancel after the stop was applied");
    check_status(c);
  endtask

  // starts and stops on the lanes around a measurement epoch
  task automatic phase_epoch_lanes();
    sidx_t e;
    int seen0[NUM_CHAN];
    start_host(15, past_idx(30, 2));
    start_host(16, past_idx(30, 9));
    wait_active(15, 20000);
    wait_active(16, 20000);
    e = '0;
    while (e == '0) begin
      for (int j = 0; j < 2; j++) begin
        // the earliest open epoch, so that the running channels latch no other in between
        if (ep_open[j] && longint'(ep_idx[j]) > (longint'(wr_word) + 60) * 16
            && ep_idx[j][3:0] != 4'd0 && ep_idx[j][3:0] != 4'd15
            && !(ep_open[1-j] && ep_idx[1-j] < ep_idx[j]))
          e = ep_idx[j];
      end
      if (e == '0) @(posedge clk);
    end
    seen0 = latch_seen;
    start_host(13, longint'(e) - longint'(e[3:0]));
    start_host(14, longint'(e) + 1);
    host_cmd(15, OP_STOP, longint'(e), '0, '0, res);
    expect_result(res, RES_ACCEPTED, "stop at the epoch sample");
    host_cmd(16, OP_STOP, longint'(e) + 1, '0, '0, res);
    expect_result(res, RES_ACCEPTED, "stop after the epoch sample");
    host_cmd(13, OP_UPDATE, longint'(e), '0, good_upd(), res);
    expect_result(res, RES_ACCEPTED, "update at the epoch sample");
    while (longint'(wr_word) * 16 < longint'(e) + 40 * 16) @(posedge clk);
    wait_cycles(3000);
    if (latch_seen[13] != seen0[13] + 1 || latch_seen[14] != seen0[14]
        || latch_seen[15] != seen0[15] || latch_seen[16] != seen0[16] + 1)
      fail($sformatf(
           "latches around the epoch lane: %0d %0d %0d %0d more",
           latch_seen[13] - seen0[13],
           latch_seen[14] - seen0[14],
           latch_seen[15] - seen0[15],
           latch_seen[16] - seen0[16]
           ));
    for (int c = 13; c < 17; c++)
      if (m_st[c] != CH_IDLE) begin
        host_cmd(c, OP_STOP, pos_sample(c) + 2000, '0, '0, res);
      end
  endtask

  // a loop-owned channel started 100 blocks in the past
  task automatic phase_loop();
    int late_before = loop_late;
    int results_before = loop_results;
    dump_period[LOOP_B] = 1000;
    dump_period_vld[LOOP_B] <= 1'b1;
    loop_wait_min  = 300;
    loop_wait_span = 900;
    while (ep_done_vld && (longint'(wr_word) - 100) * 16 <= longint'(ep_done_idx)) @(posedge clk);
    port_arm(1, LOOP_B, OP_START, (longint'(wr_word) - 100) * 16 + 9, good_start(0), '0, '0, res);
    expect_result(res, RES_ACCEPTED, "start of the loop-owned channel");
    // a second one far behind, so the hold meets many runs
    if (m_st[LOOP_A] != CH_IDLE) begin
      port_arm(1, LOOP_A, OP_STOP, pos_sample(LOOP_A) + 600, '0, '0, '0, res);
      wait_idle(LOOP_A, 20000);
    end
    dump_period[LOOP_A] = 1000;
    dump_period_vld[LOOP_A] <= 1'b1;
    port_arm(1, LOOP_A, OP_START, past_idx(480, 3), good_start(0), '0, '0, res);
    expect_result(res, RES_ACCEPTED, "start of the second loop-owned channel");
    wait_cycles(40000);
    $display("loop-owned channel: %0d loop results, %0d words behind, state %0d",
             loop_results - results_before, longint'(wr_word) - m_next_word[LOOP_B], m_st[LOOP_B]);
    if (loop_late != late_before) fail("a loop update was refused as late");
    if (loop_results - results_before < 5) fail("too few loop updates");
    if (hold_binds == 0) fail("the loop hold never limited a run");
    $display("loop hold limited %0d runs", hold_binds);
    if (longint'(wr_word) - m_next_word[LOOP_B] > 40)
      fail($sformatf(
           "loop-owned channel stalled %0d words behind", longint'(wr_word) - m_next_word[LOOP_B]));
  endtask

  // every channel caught up
  task automatic phase_full();
    logic [31:0] cycles, busy, runs_n;
    logic [NUM_BINS_TB-1:0][31:0] hist;
    real occ;
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (m_st[c] == CH_IDLE && !i_owner[c]) start_host(c, past_idx(pick(60), pick(16)));
    end
    wait_cycles(30000);
    reg_write(REG_STAT_CTRL, 32'd1);
    check_min_run = 1'b1;
    wait_cycles(60000);
    check_min_run = 1'b0;
    reg_read(REG_STAT_CYCLES, cycles);
    reg_read(REG_STAT_BUSY, busy);
    reg_read(REG_STAT_RUNS, runs_n);
    for (int b = 0; b < NUM_BINS_TB; b++) reg_read(REG_STAT_RUN_HIST + AXIL_AW'(4 * b), hist[b]);
    occ = real'(busy) / real'(cycles);
    $display(
        "64 channels: %0d cycles, %0d busy (%.1f%%), %0d runs, histogram %0d %0d %0d %0d %0d %0d %0d",
        cycles, busy, 100.0 * occ, runs_n, hist[0], hist[1], hist[2], hist[3], hist[4], hist[5],
        hist[6]);
    $display("cycles with a prefetched run waiting and no block: %0d", ready_bubbles);
    if (ready_bubbles != 0) fail("bubbles between runs in steady state");
    if (occ >= 0.70) fail("occupancy at 70% or more");
    if (occ < 0.60) fail("occupancy too low for 64 channels: the scheduler falls behind");
    if (short_runs != 0)
      fail($sformatf("%0d runs of caught-up host channels below the minimum", short_runs));
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (m_st[c] == CH_ACTIVE && longint'(wr_word) - m_next_word[c] > 40)
        fail($sformatf("channel %0d fell %0d words behind", c, longint'(wr_word) - m_next_word[c]));
    end
  endtask

  // overruns reported by the correlator and found at choice, then a stream break
  task automatic phase_errors();
    overrun_next_run[3] <= 1'b1;
    wait_idle(3, 20000);
    check_status(3);
    $display("correlator overrun done at cycle %0d", cyc);
    dump_period_vld <= '0;
    wait_cycles(3000);
    dump_free_set <= 7'd0;
    wait_cycles(200);
    ring_burst <= 1'b1;
    wait_cycles(4200);
    ring_burst <= 1'b0;
    dump_free_set <= 7'd32;
    wait_cycles(3000);
    $display("overruns at choice done at cycle %0d", cyc);
    for (int c = 0; c < NUM_CHAN; c++)
      if (m_st[c] != CH_IDLE) fail($sformatf("channel %0d survived the overrun", c));
    for (int c = 0; c < 12; c++) check_status(c);
    if (irq_overruns == 0) fail("no overrun interrupt");
    for (int c = 0; c < 4; c++) start_host(c, past_idx(10, c));
    wait_cycles(2000);
    break_req <= 1'b1;
    wait_cycles(200);
    for (int c = 0; c < 4; c++) check_status(c);
    for (int c = 0; c < NUM_CHAN; c++) if (m_st[c] != CH_IDLE) fail("channel survived the break");
  endtask

  // the control slot is free once the run holding its command is chosen
  task automatic phase_slot_free();
    int c = 20;
    longint s, x;
    // a stop and an update while the chosen start waits for the issuer
    s = past_idx(30, 5);
    start_host(c, s);
    while (!(o_pf.vld && o_pf.chan == c)) @(posedge clk);
    dump_free_set <= 7'd0;
    host_cmd(c, OP_START, s + 64, good_start(0), '0, res);
    expect_result(res, RES_STATE, "start on a chosen start");
    host_cmd(c, OP_STOP, s + 16 * 100000, '0, '0, res);
    expect_result(res, RES_ACCEPTED, "stop while the chosen start waits");
    host_cmd(c, OP_UPDATE, s + 16 * 50000, '0, good_upd(), res);
    expect_result(res, RES_ACCEPTED, "update while the chosen start waits");
    host_cmd(c, OP_CANCEL, 0, '0, '0, res);
    expect_result(res, RES_ACCEPTED, "cancel of that stop");
    if (m_st[c] != CH_ARMED) fail("cancel of the stop dropped the chosen start");
    dump_free_set <= 7'd32;
    wait_active(c, 20000);
    host_cmd(c, OP_STOP, pos_sample(c) + 2000, '0, '0, res);
    expect_result(res, RES_ACCEPTED, "stop after the start was applied");

    // commands while the chosen stop waits, with runs held back to the one that ends at the stop
    c = 21;
    start_host(c, past_idx(20, 2));
    wait_active(c, 20000);
    wait_cycles(3000);
    reg_write(REG_SCHED_MIN_RUN, 32'd100);
    wait_cycles(300);
    x = (longint'(wr_word) + 2) * 16 + 7;
    host_cmd(c, OP_STOP, x, '0, '0, res);
    expect_result(res, RES_ACCEPTED, "stop two words ahead of the writer");
    while (!(o_pf.vld && o_pf.chan == c)) @(posedge clk);
    dump_free_set <= 7'd0;
    port_arm(1, c, OP_STOP, x + 1000, '0, '0, '0, res);
    expect_result(res, RES_STATE, "stop while the chosen stop waits");
    host_cmd(c, OP_UPDATE, x - 3, '0, good_upd(), res);
    expect_result(res, RES_STATE, "update while the chosen stop waits");
    host_cmd(c, OP_CANCEL, 0, '0, '0, res);
    expect_result(res, RES_STATE, "cancel of a chosen stop");
    // the new start lies before the old stop, so those samples are run twice
    s = past_idx(60, 9);
    host_cmd(c, OP_START, s, good_start(0), '0, res);
    expect_result(res, RES_ACCEPTED, "start while the chosen stop waits");
    host_cmd(c, OP_START, s + 16, good_start(0), '0, res);
    expect_result(res, RES_STATE, "second start");
    dump_free_set <= 7'd32;
    reg_write(REG_SCHED_MIN_RUN, 32'd8);
    wait_active(c, 20000);
    host_cmd(c, OP_STOP, pos_sample(c) + 2000, '0, '0, res);
    expect_result(res, RES_ACCEPTED, "stop of the restarted channel");
    wait_idle(20, 30000);
    wait_idle(c, 30000);
    check_status(20);
    check_status(c);
  endtask

  // a restart while the run that met an overrun still issues
  task automatic phase_overrun_restart();
    int c = 23;
    int seen;
    longint s;
    ep_freeze <= 1'b1;
    s = past_idx(300, 4);
    overrun_next_run[c] <= 1'b1;
    start_host(c, s);
    while (!dut.overrun_set[c]) @(posedge clk);
    port_arm(1, c, OP_START, s + 1, good_start(0), '0, '0, res);
    expect_result(res, RES_ACCEPTED, "restart after the overrun");
    seen = blk_seen[c];
    while (m_st[c] == CH_ARMED) @(posedge clk);
    if (blk_seen[c] - seen < 2) fail("the restart did not meet the old run");
    ep_freeze <= 1'b0;
    wait_active(c, 20000);
    host_cmd(c, OP_STOP, pos_sample(c) + 2000, '0, '0, res);
    expect_result(res, RES_ACCEPTED, "stop of the restarted channel");
    wait_idle(c, 30000);
    check_status(c);
  endtask

  // starts near the start_old limit with a prime of the longest Gold code
  task automatic phase_prime_margin();
    int c = 24;
    ep_freeze  <= 1'b1;
    ring_burst <= 1'b1;
    wait_cycles(4100);
    ring_burst <= 1'b0;
    wait_cycles(4);
    prime_lat = PRIME_LONG_LAT;
    port_arm(1, c, OP_START, (longint'(wr_word) - 4080) * 16 + 3, good_start(0), '0, '0, res);
    expect_result(res, RES_START_OLD, "start 4,080 words behind the writer");
    if (res == RES_ACCEPTED) begin
      int n = 0;
      while (m_st[c] == CH_ARMED && n < 10000) begin
        @(posedge clk);
        n++;
      end
      if (m_overrun_flag[c]) fail("accepted start stopped by an overrun during its prime");
    end
    port_arm(1, c + 1, OP_START, (longint'(wr_word) - START_OLD_WORDS + 10) * 16 + 3, good_start(0),
             '0, '0, res);
    expect_result(res, RES_ACCEPTED, "start 10 words inside the start_old limit");
    wait_active(c + 1, 10000);
    check_status(c);
    check_status(c + 1);
    prime_lat = PRIME_LAT;
    ep_freeze <= 1'b0;
  endtask

  // C/A starts from the host and the handoff port cancelled back to back while their primes queue
  // up, then a start that must wait for every prime of the channel
  task automatic phase_cancel_primes();
    int c = 29;
    start_t s;
    prime_serial = 1'b1;
    prime_lat = PRIME_CA_LAT;
    for (int k = 0; k < 10; k++) begin
      s = good_start(0);
      s.code_len = 14'd1023;
      s.code_phase[45:32] = 14'(pick(4));
      s.code_rate = 32'h1000_0000;
      s.int_len = 5'd1;
      if (k % 2 == 0) host_cmd(c, OP_START, (longint'(wr_word) + 6250) * 16, s, '0, res);
      else port_arm(1, c, OP_START, (longint'(wr_word) + 6250) * 16, s, '0, '0, res);
      expect_result(res, RES_ACCEPTED, "start ahead of the writer");
      host_cmd(c, OP_CANCEL, 0, '0, '0, res);
      expect_result(res, RES_ACCEPTED, "cancel of that start");
    end
    s = good_start(0);
    s.code_len = 14'd1023;
    s.code_phase[45:32] = 14'(900 + pick(121));
    s.int_len = 5'd1;
    host_cmd(c, OP_START, past_idx(20, 5), s, '0, res);
    expect_result(res, RES_ACCEPTED, "start behind the cancelled ones");
    wait_active(c, 20000);
    prime_serial = 1'b0;
    prime_lat = PRIME_LAT;
    host_cmd(c, OP_STOP, pos_sample(c) + 2000, '0, '0, res);
    expect_result(res, RES_ACCEPTED, "stop after the cancelled starts");
    wait_idle(c, 30000);
    check_status(c);
  endtask

  // a start in the judge when a break comes, at every cycle up to the write
  task automatic phase_break_judge();
    int c = 30;
    int refused = 0;
    int taken = 0;
    for (int d = 0; d < 6; d++) begin
      fork
        port_arm(1, c, OP_START, past_idx(10, d), good_start(0), '0, '0, res);
        begin
          do @(posedge clk); while (!(i_hand_vld && o_hand_ready));
          repeat (d) @(posedge clk);
          break_req <= 1'b1;
        end
      join
      if (res == RES_STREAM) refused++;
      if (res == RES_ACCEPTED) taken++;
      wait_cycles(200);
      check_status(c);
      if (m_st[c] != CH_IDLE) fail("channel survived the break");
    end
    if (refused == 0 || taken == 0)
      fail($sformatf("break against the judge: %0d refused, %0d accepted", refused, taken));
  endtask

  // WIDE STREAM
  // stream numbers, the start_old and start_epoch limits in wide samples, and late on a wide
  // channel against its own scheduled-through index
  task automatic phase_wide_reasons();
    int c = 26;
    sidx_t e;
    host_cmd(c, OP_START, past_idx_wide(20, 3), good_start(3), '0, res);
    expect_result(res, RES_STREAM, "start on stream 3");
    i_has_wide <= 1'b0;
    wait_cycles(4);
    host_cmd(c, OP_START, past_idx_wide(20, 3), good_start(2), '0, res);
    expect_result(res, RES_STREAM, "wide start without the wide stream");
    i_has_wide <= 1'b1;
    i_num_streams <= 2'd1;
    wait_cycles(4);
    host_cmd(c, OP_START, past_idx(20, 3), good_start(1), '0, res);
    expect_result(res, RES_STREAM, "start on stream 1 with one main stream");
    port_arm(1, c, OP_START, past_idx_wide(40, 3), good_start(2), '0, '0, res);
    expect_result(res, RES_ACCEPTED, "wide start with one main stream");
    wait_cycles(4);
    i_num_streams <= 2'd2;
    wait_active(c, 20000);
    host_cmd(c, OP_UPDATE, pos_sample(c) - 17, '0, good_upd(), res);
    expect_result(res, RES_LATE, "update behind a wide channel's scheduled-through index");
    i_has_wide <= 1'b0;
    wait_cycles(4);
    host_cmd(c, OP_STOP, pos_sample(c) + 4000, '0, '0, res);
    expect_result(res, RES_STREAM, "stop of a wide channel without the wide stream");
    i_has_wide <= 1'b1;
    wait_cycles(4);
    host_cmd(c, OP_STOP, pos_sample(c) + 4000, '0, '0, res);
    expect_result(res, RES_ACCEPTED, "stop of a wide channel");

    // the wide ring boundary, judged by the model against the wide count the judge saw
    for (int k = 0; k < 4; k++) begin
      port_arm(1, c + 1, OP_START,
               (longint'(wr_word2) - START_OLD_WIDE - 1 + k / 2) * 16 + 15 * (k % 2), good_start(2),
               '0, '0, res);
      if (res == RES_ACCEPTED) port_arm(1, c + 1, OP_CANCEL, 0, '0, '0, '0, res);
    end
    host_cmd(c + 1, OP_START, (longint'(wr_word2) - START_OLD_WIDE - 40) * 16, good_start(2), '0,
             res);
    expect_result(res, RES_START_OLD, "wide start 40 words outside the start_old limit");

    // start_epoch at 2E of the last completed epoch
    e = ep_done_idx;
    while (ep_done_idx == e) @(posedge clk);
    ep_freeze <= 1'b1;
    wait_cycles(2);
    e = ep_done_idx;
    host_cmd(c + 1, OP_START, 2 * longint'(e), good_start(2), '0, res);
    expect_result(res, RES_START_EPOCH, "wide start at 2E");
    host_cmd(c + 1, OP_START, 2 * longint'(e) + 1, good_start(2), '0, res);
    expect_result(res, RES_ACCEPTED, "wide start at 2E + 1");
    host_cmd(c + 2, OP_START, longint'(e) + 1, good_start(0), '0, res);
    expect_result(res, RES_ACCEPTED, "main start at E + 1");
    ep_freeze <= 1'b0;
    for (int k = 1; k < 3; k++) begin
      wait_active(c + k, 20000);
      host_cmd(c + k, OP_STOP, pos_sample(c + k) + 2000, '0, '0, res);
      expect_result(res, RES_ACCEPTED, "stop after the start_epoch edge");
    end
    for (int k = 0; k < 3; k++) wait_idle(c + k, 40000);
    for (int k = 0; k < 3; k++) check_status(c + k);
  endtask

  // latches of wide channels started and stopped around wide sample 2E
  task automatic phase_wide_latch();
    sidx_t e;
    longint e2;
    int seen0[NUM_CHAN];
    start_host(44, past_idx_wide(60, 2), 2);
    start_host(45, past_idx_wide(60, 9), 2);
    wait_active(44, 20000);
    wait_active(45, 20000);
    e = '0;
    while (e == '0) begin
      for (int j = 0; j < 2; j++) begin
        if (ep_open[j] && 2 * longint'(ep_idx[j]) > (longint'(wr_word2) + 120) * 16
            && !(ep_open[1-j] && ep_idx[1-j] < ep_idx[j]))
          e = ep_idx[j];
      end
      if (e == '0) @(posedge clk);
    end
    e2 = 2 * longint'(e);
    seen0 = latch_seen;
    start_host(42, e2, 2);
    start_host(43, e2 + 1, 2);
    host_cmd(44, OP_STOP, e2, '0, '0, res);
    expect_result(res, RES_ACCEPTED, "wide stop at 2E");
    host_cmd(45, OP_STOP, e2 + 1, '0, '0, res);
    expect_result(res, RES_ACCEPTED, "wide stop after 2E");
    start_host(46, longint'(e));
    while (longint'(wr_word2) * 16 < e2 + 80 * 16) @(posedge clk);
    wait_cycles(3000);
    if (latch_seen[42] != seen0[42] + 1 || latch_seen[43] != seen0[43]
        || latch_seen[44] != seen0[44] || latch_seen[45] != seen0[45] + 1
        || latch_seen[46] != seen0[46] + 1)
      fail("latches of wide channels around 2E");
    for (int c = 42; c < 47; c++)
      if (m_st[c] != CH_IDLE) begin
        host_cmd(c, OP_STOP, pos_sample(c) + 2000, '0, '0, res);
      end
    for (int c = 42; c < 47; c++) wait_idle(c, 40000);
  endtask

  // 32 main and 16 wide channels caught up, the same load in time as 64 main channels
  task automatic phase_mixed();
    logic [31:0] cycles, busy;
    int  started;
    real occ;
    started = 0;
    for (int c = 0; c < NUM_CHAN && started < 32; c++) begin
      if (!i_owner[c]) begin
        start_host(c, past_idx(pick(60), pick(16)));
        started++;
      end
    end
    for (int c = 40; c < 56; c++) start_host(c, past_idx_wide(pick(120), pick(16)), 2);
    wait_cycles(30000);
    reg_write(REG_STAT_CTRL, 32'd1);
    ready_bubbles = 0;
    short_runs = 0;
    check_min_run = 1'b1;
    wait_cycles(60000);
    check_min_run = 1'b0;
    reg_read(REG_STAT_CYCLES, cycles);
    reg_read(REG_STAT_BUSY, busy);
    occ = real'(busy) / real'(cycles);
    $display("32 main and 16 wide channels: %0d cycles, %0d busy (%.1f%%)", cycles, busy,
             100.0 * occ);
    if (ready_bubbles != 0) fail("bubbles between runs with wide channels");
    if (occ >= 0.70) fail("occupancy at 70% or more with 32 main and 16 wide channels");
    if (occ < 0.60) fail("occupancy too low for 32 main and 16 wide channels");
    if (short_runs != 0)
      fail($sformatf("%0d runs below the minimum with wide channels", short_runs));
    for (int c = 0; c < NUM_CHAN; c++) begin
      if (m_st[c] == CH_ACTIVE && m_stream[c] == 2 && longint'(wr_word2) - m_next_word[c] > 80)
        fail($sformatf(
             "wide channel %0d fell %0d wide words behind", c, longint'(wr_word2) - m_next_word[c]
             ));
      if (m_st[c] == CH_ACTIVE && m_stream[c] != 2 && longint'(wr_word) - m_next_word[c] > 40)
        fail($sformatf("channel %0d fell %0d words behind", c, longint'(wr_word) - m_next_word[c]));
    end
    break_req <= 1'b1;
    wait_cycles(200);
    for (int c = 0; c < NUM_CHAN; c++) if (m_st[c] != CH_IDLE) fail("channel survived the break");
  endtask

  // the most-lagging channel in time goes first, a main word counting two wide words
  task automatic phase_lag_order();
    int cm, cw, main_lag, wide_lag, want;
    longint s, wm;
    reg_write(REG_SCHED_MIN_RUN, 32'd127);
    // progress in wide samples: a main start at s holds it at 2s, a wide one at its own sample
    s = (longint'(wr_word) + 300) * 16 + 5;
    start_host(32, s);
    wait_cycles(20);
    if (!o_progress_vld || longint'(o_progress_min) != 2 * s)
      fail($sformatf("progress %0d with a main start at %0d", o_progress_min, s));
    start_host(33, 2 * s - 7, 2);
    wait_cycles(20);
    if (!o_progress_vld || longint'(o_progress_min) != 2 * s - 7)
      fail($sformatf("progress %0d with a wide start at %0d", o_progress_min, 2 * s - 7));
    host_cmd(32, OP_CANCEL, 0, '0, '0, res);
    host_cmd(33, OP_CANCEL, 0, '0, '0, res);
    wait_cycles(20);
    if (o_progress_vld) fail("progress valid with every channel idle");

    for (int k = 0; k < 4; k++) begin
      // main lag 40 words against wide lags of 77 and 83 wide words, either channel lower
      cm = k % 2 == 0 ? 32 + 2 * k : 33 + 2 * k;
      cw = k % 2 == 0 ? 33 + 2 * k : 32 + 2 * k;
      main_lag = 40;
      wide_lag = k < 2 ? 77 : 83;
      want = 2 * main_lag > wide_lag ? cm : cw;
      // both starts after the last completed epoch, which then holds still
      while (ep_done_vld && (longint'(wr_word) - 100) * 16 <= longint'(ep_done_idx)) @(posedge clk);
      ep_freeze <= 1'b1;
      wm = longint'(wr_word);
      start_host(cm, (wm - main_lag) * 16 + pick(16));
      start_host(cw, (2 * wm - wide_lag) * 16 + pick(16), 2);
      wait_cycles(400);
      if (m_st[cm] != CH_ARMED || m_st[cw] != CH_ARMED) fail("lag order: a channel ran early");
      reg_write(REG_SCHED_MIN_RUN, 32'd8);
      ep_freeze <= 1'b0;
      while (!o_pf.vld) @(posedge clk);
      if (o_pf.chan != chan_t'(want))
        fail($sformatf(
             "lag order: main lag %0d words, wide lag %0d wide words, chose %0d not %0d",
             main_lag,
             wide_lag,
             o_pf.chan,
             want
             ));
      wait_active(cm, 20000);
      wait_active(cw, 20000);
      host_cmd(cm, OP_STOP, pos_sample(cm) + 1000, '0, '0, res);
      host_cmd(cw, OP_STOP, pos_sample(cw) + 2000, '0, '0, res);
      wait_idle(cm, 30000);
      wait_idle(cw, 30000);
      reg_write(REG_SCHED_MIN_RUN, 32'd127);
    end
    reg_write(REG_SCHED_MIN_RUN, 32'd8);
  endtask

  // wide starts at the start_old limit and at the overrun stop, with the writer held
  task automatic phase_wide_edges();
    int c = 36;
    longint w2;
    // the writer moves past the last completed epoch, which would refuse the starts
    ep_freeze  <= 1'b1;
    ring_burst <= 1'b1;
    wait_cycles(4200);
    ring_burst <= 1'b0;
    ring_run   <= 1'b0;
    // the overrun flags of earlier phases are cleared
    for (int k = 0; k < 2; k++) begin
      reg_write(REG_CH_BASE + AXIL_AW'(32 * (c + k)) + AXIL_AW'(CH_STATUS_OFS), 32'h0100_0000);
      m_overrun_flag[c+k] = 1'b0;
    end
    wait_cycles(4);
    w2 = longint'(wr_word2);
    port_arm(1, c + 2, OP_START, (w2 - START_OLD_WIDE) * 16 - 1, good_start(2), '0, '0, res);
    expect_result(res, RES_START_OLD, "wide start one sample before the start_old limit");
    port_arm(1, c + 2, OP_START, (w2 - START_OLD_WIDE) * 16, good_start(2), '0, '0, res);
    expect_result(res, RES_ACCEPTED, "wide start at the start_old limit");
    port_arm(1, c + 2, OP_CANCEL, 0, '0, '0, '0, res);
    expect_result(res, RES_ACCEPTED, "cancel of the wide start at the limit");
    // lags at choice of 8,176 and 8,177 wide words: the first runs, the second is stopped
    prime_lat = 3000;
    port_arm(1, c, OP_START, (w2 - OVERRUN_WIDE + 136) * 16 + 5, good_start(2), '0, '0, res);
    expect_result(res, RES_ACCEPTED, "wide start 8,040 words behind");
    port_arm(1, c + 1, OP_START, (w2 - OVERRUN_WIDE + 135) * 16 + 5, good_start(2), '0, '0, res);
    expect_result(res, RES_ACCEPTED, "wide start 8,041 words behind");
    wr_word  = wr_word + 68;
    wr_word2 = wr_word2 + 136;
    wait_cycles(7000);
    prime_lat = PRIME_LAT;
    if (m_overrun_flag[c] || m_st[c] != CH_ACTIVE)
      fail("wide start chosen 8,176 words behind the writer did not run");
    if (!m_overrun_flag[c+1] || m_st[c+1] != CH_IDLE)
      fail("wide start still unchosen 8,177 words behind the writer was not stopped");
    ring_run  <= 1'b1;
    ep_freeze <= 1'b0;
    wait_cycles(2000);
    host_cmd(c, OP_STOP, pos_sample(c) + 2000, '0, '0, res);
    expect_result(res, RES_ACCEPTED, "stop of the wide channel at the edge");
    wait_idle(c, 40000);
    for (int k = 0; k < 3; k++) check_status(c + k);
  endtask

  // TAKEOVER OF A STOPPING CHANNEL
  function automatic longint wr_of(input int stream);
    return stream == 2 ? longint'(wr_word2) : longint'(wr_word);
  endfunction

  function automatic longint scale_of(input int stream);
    return stream == 2 ? 2 : 1;
  endfunction

  function automatic bit epoch_done(input sidx_t e);
    foreach (done_log[k]) if (done_log[k].idx == e) return 1'b1;
    return 1'b0;
  endfunction

  // the earliest open epoch once it lies at most some words ahead of the writer, which runs in
  // bursts up to it
  task automatic near_epoch(input int words, output sidx_t e);
    e = '0;
    while (e == '0) begin
      sidx_t first = '0;
      longint ahead;
      for (int j = 0; j < 2; j++) if (ep_open[j] && (first == '0 || ep_idx[j] < first)) first = ep_idx[j];
      ahead = longint'(first) / 16 - longint'(wr_word);
      if (first != '0 && ahead <= words && ahead >= 40) begin
        e = first;
      end else begin
        ring_burst <= first != '0 && ahead > words;
        @(posedge clk);
      end
    end
    ring_burst <= 1'b0;
  endtask

  // A channel started shortly before an open epoch E and stopped at ofs samples past E (in its
  // own samples), with the run that holds the stop chosen and held back by the dump credit
  task automatic stop_held(input int c, input int stream, input int ofs, output sidx_t e,
                           output longint x);
    longint f = scale_of(stream);
    near_epoch(60, e);
    start_host(c, stream == 2 ? past_idx_wide(20, 3) : past_idx(10, 3), stream);
    wait_active(c, 20000);
    while ((f * longint'(e)) / 16 - wr_of(stream) > 8 * f) @(posedge clk);
    reg_write(REG_SCHED_MIN_RUN, 32'd100);
    wait_cycles(300);
    x = f * longint'(e) + ofs;
    host_cmd(c, OP_STOP, x, '0, '0, res);
    expect_result(res, RES_ACCEPTED, "stop near the epoch");
    while (!(o_pf.vld && o_pf.chan == c)) @(posedge clk);
    dump_free_set <= 7'd0;
    reg_write(REG_SCHED_MIN_RUN, 32'd8);
  endtask

  // the writer passes the epoch while the stopping run waits, then the run goes out
  task automatic release_tail(input int c, input sidx_t e);
    while (longint'(wr_word) * 16 <= longint'(e) + 64) @(posedge clk);
    wait_cycles(600);
    if (!m_tail[c]) fail($sformatf("channel %0d: the stopping run was not held", c));
    dump_free_set <= 7'd32;
    while (m_tail[c]) @(posedge clk);
  endtask

  task automatic expect_progress(input bit vld, input longint want, input string what);
    wait_cycles(40);
    if (o_progress_vld != vld || (vld && longint'(o_progress_min) != want))
      fail($sformatf("%s: progress %0d valid %0b, expected %0d valid %0b", what, o_progress_min,
                     o_progress_vld, want, vld));
  endtask

  task automatic end_channel(input int c);
    if (m_st[c] == CH_ARMED) begin
      host_cmd(c, OP_CANCEL, 0, '0, '0, res);
      if (res != RES_ACCEPTED) wait_active(c, 100000);
    end
    if (m_st[c] == CH_ACTIVE) begin
      host_cmd(c, OP_STOP, pos_sample(c) + 2000, '0, '0, res);
      wait_idle(c, 40000);
    end
  endtask

  // directed cases: far start, start between the progress and the stop, start behind the
  // progress, and a cancel of the new start while the stopping run waits
  task automatic phase_takeover();
    sidx_t e;
    longint x, s, s2;
    int latches = tail_latches;
    for (int c = 0; c < NUM_CHAN; c++) end_channel(c);
    for (int c = 0; c < NUM_CHAN; c++) if (m_st[c] != CH_IDLE) fail("takeover: a channel is busy");

    // far start: the epoch past the stop completes before the new start runs
    stop_held(40, 0, 20, e, x);
    s = longint'(e) + EPOCH_PERIOD + 16 * 30 + 5;
    host_cmd(40, OP_START, s, good_start(0), '0, res);
    expect_result(res, RES_ACCEPTED, "far start on the stopping channel");
    release_tail(40, e);
    expect_progress(1'b1, 2 * s, "far start after the stopping run");
    while (!epoch_done(e)) @(posedge clk);
    ring_burst <= 1'b1;
    while (!epoch_done(sidx_t'(longint'(e) + EPOCH_PERIOD)) && m_st[40] != CH_ACTIVE) @(posedge clk);
    ring_burst <= 1'b0;
    if (!epoch_done(sidx_t'(longint'(e) + EPOCH_PERIOD)))
      fail("the epoch between the stop and a far start waited for the start");
    end_channel(40);

    // start after the epoch and before the stop
    stop_held(41, 0, 40, e, x);
    host_cmd(41, OP_START, longint'(e) + 20, good_start(0), '0, res);
    expect_result(res, RES_ACCEPTED, "start between the epoch and the stop");
    release_tail(41, e);
    expect_progress(1'b1, 2 * (longint'(e) + 20), "start before the stop");
    wait_active(41, 20000);
    end_channel(41);

    // wide start behind the progress, whose run latches the epoch once more
    stop_held(42, 2, 30, e, x);
    s = past_idx_wide(120, 9);
    host_cmd(42, OP_START, s, good_start(2), '0, res);
    expect_result(res, RES_ACCEPTED, "wide start behind the progress of the stopping channel");
    expect_progress(1'b1, s, "wide start behind the progress");
    release_tail(42, e);
    wait_active(42, 20000);
    end_channel(42);

    // cancel and a second start while the stopping run waits
    stop_held(43, 0, 24, e, x);
    s = longint'(e) + EPOCH_PERIOD + 16 * 40 + 1;
    host_cmd(43, OP_START, s, good_start(0), '0, res);
    expect_result(res, RES_ACCEPTED, "start on the stopping channel");
    host_cmd(43, OP_CANCEL, 0, '0, '0, res);
    expect_result(res, RES_ACCEPTED, "cancel of that start");
    wait_cycles(300);
    s2 = longint'(e) + 16 * 200 + 7;
    host_cmd(43, OP_START, s2, good_start(0), '0, res);
    expect_result(res, RES_ACCEPTED, "second start while the stopping run waits");
    release_tail(43, e);
    expect_progress(1'b1, 2 * s2, "second start after the stopping run");
    end_channel(43);

    // cancel alone: the progress is released once the stopping run has gone out
    stop_held(40, 0, 8, e, x);
    host_cmd(40, OP_START, longint'(e) + 16 * 300, good_start(0), '0, res);
    expect_result(res, RES_ACCEPTED, "start on the stopping channel");
    host_cmd(40, OP_CANCEL, 0, '0, '0, res);
    expect_result(res, RES_ACCEPTED, "cancel of the start");
    release_tail(40, e);
    expect_progress(1'b0, 0, "cancelled start after the stopping run");
    while (!epoch_done(e)) @(posedge clk);
    if (tail_latches - latches < 5) fail("a stopping run missed its epoch");
    $display("takeover: %0d latches of stopping runs", tail_latches - latches);
  endtask

  // random takeovers on a main and a wide channel
  task automatic phase_takeover_random(input int count);
    sidx_t e;
    longint x, s, f;
    int c, stream;
    int latches = tail_latches;
    for (int n = 0; n < count; n++) begin
      c = 44 + pick(2);
      stream = c == 45 ? 2 : 0;
      f = scale_of(stream);
      stop_held(c, stream, pick(100) - 40, e, x);
      wait_cycles(pick(200));
      for (int k = 0; k < 1 + pick(2); k++) begin
        case (pick(4))
          0: s = x + 1 + pick(16 * 40);
          1: s = f * (longint'(e) + EPOCH_PERIOD) + pick(16 * 60);
          2: s = x - 1 - pick(48);
          default: s = stream == 2 ? past_idx_wide(20 + pick(200), pick(16)) : past_idx(10 + pick(100), pick(16));
        endcase
        host_cmd(c, OP_START, s, good_start(stream), '0, res);
        if (res == RES_ACCEPTED && pick(3) == 0) begin
          wait_cycles(pick(300));
          host_cmd(c, OP_CANCEL, 0, '0, '0, res);
        end
        wait_cycles(pick(300));
      end
      if (pick(2) == 0) begin
        wait_cycles(pick(1500));
        dump_free_set <= 7'd32;
        while (m_tail[c]) @(posedge clk);
      end else begin
        release_tail(c, e);
      end
      wait_cycles(pick(400));
      end_channel(c);
    end
    $display("random takeovers: %0d latches of stopping runs", tail_latches - latches);
    if (tail_latches == latches) fail("no stopping run latched an epoch");
  endtask

  // A dump of the stopping run on a loop-owned channel in the cycle that writes a takeover start.
  // The new start lies past the hold that dump would set, so it must run once the writer is there.
  task automatic phase_takeover_dump();
    sidx_t e;
    longint x, s;
    int c = LOOP_A;
    int n = 0;
    end_channel(c);
    stop_held(c, 0, 20, e, x);
    dump_at_gen = m_gen[c];
    dump_at_idx = sidx_t'(x - 16);
    dump_at_start = c;
    s = x + loop_delay + 16 * 40 + 3;
    host_cmd(c, OP_START, s, good_start(0), '0, res);
    expect_result(res, RES_ACCEPTED, "takeover start on a stopping loop-owned channel");
    if (dump_at_start >= 0) fail("takeover with a dump: no dump in the cycle of the start");
    dump_at_start = -1;
    release_tail(c, e);
    while (longint'(wr_word) < s / 16 + 200 && n < 200000) begin
      @(posedge clk);
      n++;
    end
    if (m_st[c] != CH_ACTIVE)
      fail($sformatf("takeover with a dump: channel %0d not active 200 words past its start %0d",
                     c, s));
    end_channel(c);
  endtask

  // starts up to 2^45 samples ahead of the ring writer, with the writer held
  task automatic phase_start_window();
    longint w;
    ring_run <= 1'b0;
    wait_cycles(4);
    for (int k = 0; k < 2; k++) begin
      int stream = k == 0 ? 0 : 2;
      int c = 46 + k;
      w = wr_of(stream) * 16;
      host_cmd(c, OP_START, w + (64'd1 << 45) - 16, good_start(stream), '0, res);
      expect_result(res, RES_ACCEPTED, "start 2^45 - 16 samples ahead");
      host_cmd(c, OP_CANCEL, 0, '0, '0, res);
      host_cmd(c, OP_START, w + (64'd1 << 45) - 1, good_start(stream), '0, res);
      expect_result(res, RES_ACCEPTED, "start 2^45 - 1 samples ahead");
      host_cmd(c, OP_CANCEL, 0, '0, '0, res);
      host_cmd(c, OP_START, w + (64'd1 << 45), good_start(stream), '0, res);
      expect_result(res, RES_START_OLD, "start 2^45 samples ahead");
      host_cmd(c, OP_START, w + (64'd1 << 47) - 16, good_start(stream), '0, res);
      expect_result(res, RES_START_OLD, "start 2^47 - 16 samples ahead");
      check_status(c);
    end
    ring_run <= 1'b1;
  endtask

  // START_EPOCH AGE
  // The writer is moved on in jumps from a completed epoch E, with the model off because the
  // wide index wraps. The rule ends 2^41 words after E, and a wide start at the writer would
  // compare as earlier than 2E from 2^42 words, a main start from 2^43 words.
  task automatic phase_epoch_age();
    localparam longint WRAP = 64'd1 << SIDX_W;
    longint e, w;
    rst_n <= 1'b0;
    wait_cycles(1);
    model_on = 1'b0;
    dump_period_vld <= '0;
    ring_run <= 1'b0;
    e = 64'd5000 * 16 + 3;
    wr_word = widx_t'(e / 16 + 3000);
    wr_word2 = wr_word << 1;
    wide_behind = 1'b0;
    wait_cycles(4);
    model_reset();
    rst_n <= 1'b1;
    wait_cycles(8);
    ep_done_idx = sidx_t'(e);
    ep_done_vld = 1'b1;
    wait_cycles(8);
    host_cmd(2, OP_START, e, good_start(0), '0, res);
    expect_result(res, RES_START_EPOCH, "main start at the epoch");
    host_cmd(3, OP_START, 2 * e, good_start(2), '0, res);
    expect_result(res, RES_START_EPOCH, "wide start at the wide sample of the epoch");

    for (int k = 0; k < 4; k++) begin
      longint gap;
      string what;
      case (k)
        0: gap = EPOCH_AGE_WORDS - 1;
        1: gap = EPOCH_AGE_WORDS;
        2: gap = 2 * EPOCH_AGE_WORDS + 64;
        default: gap = 4 * EPOCH_AGE_WORDS + 64'd65536;
      endcase
      what = $sformatf("%0d words after the epoch", gap);
      w = e / 16 + gap;
      wr_word = widx_t'(w);
      wr_word2 = widx_t'(2 * w);
      wait_cycles(8);
      host_cmd(2, OP_START, ((w + 40) * 16 + 5) % WRAP, good_start(0), '0, res);
      expect_result(res, RES_ACCEPTED, {"main start at the writer ", what});
      host_cmd(2, OP_CANCEL, 0, '0, '0, res);
      expect_result(res, RES_ACCEPTED, {"cancel of the main start ", what});
      host_cmd(3, OP_START, ((2 * w + 80) * 16 + 5) % WRAP, good_start(2), '0, res);
      expect_result(res, RES_ACCEPTED, {"wide start at the writer ", what});
      host_cmd(3, OP_CANCEL, 0, '0, '0, res);
      expect_result(res, RES_ACCEPTED, {"cancel of the wide start ", what});
    end

    // a newer epoch just behind the writer brings the rule back
    e = (w - 64) * 16 + 7;
    ep_done_idx = sidx_t'(e % WRAP);
    wait_cycles(8);
    host_cmd(2, OP_START, e % WRAP, good_start(0), '0, res);
    expect_result(res, RES_START_EPOCH, "main start at a newer epoch");
    host_cmd(3, OP_START, (2 * e) % WRAP, good_start(2), '0, res);
    expect_result(res, RES_START_EPOCH, "wide start at a newer epoch");
    host_cmd(2, OP_START, (e + 1) % WRAP, good_start(0), '0, res);
    expect_result(res, RES_ACCEPTED, "main start after a newer epoch");
    host_cmd(2, OP_CANCEL, 0, '0, '0, res);
    ring_run <= 1'b1;
  endtask

  task automatic model_reset();
    for (int c = 0; c < NUM_CHAN; c++) begin
      m_st[c] = CH_IDLE;
      m_gen[c] = '0;
      m_last_run[c] = -1;
      m_dead_run[c] = -2;
      m_tail[c] = 1'b0;
      m_tail_stream[c] = 0;
      m_slot_vld[c] = 1'b0;
      m_start_chosen[c] = 1'b0;
      m_q_idx[c].delete();
      m_q_pay[c].delete();
      m_refused[c] = 0;
      m_disc[c] = 0;
      m_overrun_flag[c] = 1'b0;
      m_break_flag[c] = 1'b0;
      m_hold_vld[c] = 1'b0;
      dump_period[c] = 0;
      prime_out[c] = 0;
      retire_out[c] = 0;
      retire_seen[c] = 0;
    end
  endtask

  // core reset in mid-traffic, then an access in the first cycle after it
  task automatic phase_reset();
    for (int c = 0; c < 6; c++) start_host(c, past_idx(40, c));
    up = good_upd();
    host_cmd(2, OP_UPDATE, pos_sample(2) + 3000, '0, up, res);
    wait_cycles(300 + pick(100));
    rst_n <= 1'b0;
    wait_cycles(1);
    hand_q.delete();
    loop_q.delete();
    hand_id_q.delete();
    loop_id_q.delete();
    i_hand_vld <= 1'b0;
    i_loop_vld <= 1'b0;
    hand_wait <= 1'b0;
    loop_wait <= 1'b0;
    dump_period_vld <= '0;
    wait_cycles(4);
    model_reset();
    loop_delay = 1024;
    rst_n <= 1'b1;
    reg_read(REG_CH_BASE + AXIL_AW'(32 * 2) + AXIL_AW'(CH_STATUS_OFS), rd);
    if (rd != '0) fail("CH_STATUS not cleared by the reset");
    reg_read(REG_LOOP_DELAY, rd);
    if (rd != 32'd1024) fail("LOOP_DELAY not at its reset value");
    reg_read(REG_SCHED_MIN_RUN, rd);
    if (rd != 32'd8) fail("SCHED_MIN_RUN not at its reset value");
    for (int c = 0; c < 6; c++) check_status(c);
    start_host(4, past_idx(40, 4));
    wait_active(4, 20000);
    host_cmd(4, OP_STOP, pos_sample(4) + 2000, '0, '0, res);
    expect_result(res, RES_ACCEPTED, "stop after the reset");
    wait_idle(4, 20000);
  endtask

  // LOOP-OWNED CHANNEL ACROSS THE INDEX WRAP
  // The model counts samples without a wrap, so it is left out here, and the case checks the
  // start, the hold and the catch-up against values worked out from the wrap directly. Both
  // positions are in samples from the wrap, and the dump sits 400 samples before it. On the wide
  // stream they are wide samples, and the main index is then near 2^47.
  task automatic phase_wrap(input longint live, input longint start, input bit wide);
    localparam longint WRAP = 64'd1 << SIDX_W;
    longint start_idx;
    sidx_t dump_idx;
    longint hold_last;  // last word the hold allows
    longint prog_want;
    widx_t writer;
    int behind;
    widx_t dump_word;
    widx_t last_word;
    gen_t gen;
    bit dumped;
    bit released;
    int n;

    // restart with the writer at its place
    rst_n <= 1'b0;
    wait_cycles(1);
    model_on = 1'b0;
    hand_q.delete();
    loop_q.delete();
    hand_id_q.delete();
    loop_id_q.delete();
    loop_sched_q.delete();
    i_hand_vld <= 1'b0;
    i_loop_vld <= 1'b0;
    hand_wait <= 1'b0;
    loop_wait <= 1'b0;
    dump_period_vld <= '0;
    if (wide) wr_word = widx_t'(((WRAP + live) % WRAP) >> (LANE_W + 1));
    else wr_word = widx_t'(((WRAP + live) % WRAP) >> LANE_W);
    wr_word2 = wr_word << 1;
    wide_behind = 1'b0;
    wr_acc = 0;
    wait_cycles(4);
    model_reset();
    loop_delay = 1024;
    rst_n <= 1'b1;
    wait_cycles(8);

    // start in the ring before the wrap
    start_idx = WRAP + start - pick(16);
    st = good_start(wide ? 2 : 0);
    st.code_len = 14'd1023;
    st.code_phase[45:32] = 14'(pick(1023));
    st.int_len = 5'd1;
    host_cmd(LOOP_A, OP_START, start_idx, st, '0, res);
    expect_result(res, RES_ACCEPTED, "loop-owned start before the wrap, armed after it");
    reg_read(REG_CH_BASE + AXIL_AW'(32 * LOOP_A) + AXIL_AW'(CH_STATUS_OFS), rd);
    gen = gen_t'(rd[5:2]);

    // one dump before the wrap, its update armed late so that the hold binds after the wrap
    dump_idx = sidx_t'(WRAP - 400);
    dump_word = widx_t'(dump_idx >> LANE_W);
    hold_last = ((longint'(dump_idx) + loop_delay - 1) % WRAP) >> LANE_W;
    loop_wait_min = 20000;
    loop_wait_span = 1;
    last_word = widx_t'((start_idx >> LANE_W) - 1);
    dumped = 1'b0;
    released = 1'b0;
    n = 0;
    while (!released && n < 80000) begin
      @(posedge clk);
      n++;
      if (o_blk.vld && o_blk.chan == chan_t'(LOOP_A)) begin
        if (o_blk.word != last_word + 1'b1)
          fail($sformatf("wrap: block %0d after block %0d", o_blk.word, last_word));
        if (widx_later(o_blk.word, widx_t'(hold_last)))
          fail($sformatf("wrap: block %0d past the hold at word %0d", o_blk.word, hold_last));
        last_word = o_blk.word;
        if (o_blk.word == dump_word && !dumped) begin
          dump_q.push_back('{due: cyc + DUMP_LAT, chan: LOOP_A, gen: gen, idx: dump_idx});
          dumped = 1'b1;
        end
      end
      if (o_loop_result.vld && o_loop_result.chan == chan_t'(LOOP_A)) begin
        expect_result(o_loop_result.result, RES_ACCEPTED, "wrap: update at the hold");
        released = 1'b1;
      end
    end
    if (!dumped) fail($sformatf("wrap: no block reached the dump word, last %0d", last_word));
    if (!released) fail("wrap: the update after the dump never came");
    if (last_word != widx_t'(hold_last))
      fail($sformatf("wrap: channel held at word %0d, the hold allows %0d", last_word, hold_last));
    // the only busy channel gives the progress, in wide samples modulo 2^48
    prog_want = ((hold_last + 1) * 16 * (wide ? 1 : 2)) % WRAP;
    if (!o_progress_vld || longint'(o_progress_min) != prog_want)
      fail($sformatf("wrap: progress %0d at the hold, expected %0d", o_progress_min, prog_want));

    // released, it catches up with the writer
    n = 0;
    behind = wide ? 80 : 40;
    writer = wide ? wr_word2 : wr_word;
    while (widx_later(
        writer, last_word + widx_t'(behind)
    ) && n < 40000) begin
      @(posedge clk);
      n++;
      writer = wide ? wr_word2 : wr_word;
      if (o_blk.vld && o_blk.chan == chan_t'(LOOP_A)) last_word = o_blk.word;
    end
    if (widx_later(writer, last_word + widx_t'(behind)))
      fail($sformatf("wrap: channel stalled at word %0d, writer at %0d", last_word, writer));
    $display("wrap: hold at word %0d, caught up to word %0d", hold_last, last_word);
    loop_wait_min  = 300;
    loop_wait_span = 900;
  endtask

  // PROGRESS ACROSS THE WRAP OF TIME
  // Main index 2^47 is wide index 0, so a main channel's progress wraps there while its own index
  // does not. The model is left out, and the expected minimum is the earlier of the two modulo
  // 2^48.
  task automatic phase_time_wrap();
    localparam longint WRAP = 64'd1 << SIDX_W;
    localparam longint HALF = 64'd1 << (SIDX_W - 1);
    longint main_start, wide_start, writer_time;
    int n;
    rst_n <= 1'b0;
    wait_cycles(1);
    model_on = 1'b0;
    dump_period_vld <= '0;
    wr_word = widx_t'((HALF - 64'd4000) >> LANE_W);
    wr_word2 = wr_word << 1;
    wide_behind = 1'b0;
    wr_acc = 0;
    wait_cycles(4);
    model_reset();
    rst_n <= 1'b1;
    wait_cycles(8);

    // both armed ahead of their writers, on either side of the wrap of time
    main_start = HALF - 8;
    wide_start = 8;
    host_cmd(2, OP_START, main_start, good_start(0), '0, res);
    expect_result(res, RES_ACCEPTED, "main start just before main sample 2^47");
    host_cmd(3, OP_START, wide_start, good_start(2), '0, res);
    expect_result(res, RES_ACCEPTED, "wide start just after the wide wrap");
    wait_cycles(20);
    if (!o_progress_vld || longint'(o_progress_min) != (2 * main_start) % WRAP)
      fail($sformatf(
           "time wrap: progress %0d, expected %0d", o_progress_min, (2 * main_start) % WRAP));
    host_cmd(2, OP_CANCEL, 0, '0, '0, res);
    expect_result(res, RES_ACCEPTED, "cancel of the main start");
    wait_cycles(20);
    if (!o_progress_vld || longint'(o_progress_min) != wide_start)
      fail($sformatf("time wrap: progress %0d, expected %0d", o_progress_min, wide_start));
    host_cmd(3, OP_CANCEL, 0, '0, '0, res);
    expect_result(res, RES_ACCEPTED, "cancel of the wide start");

    // running channels of both streams across it, the progress a little behind the writers
    host_cmd(2, OP_START, (longint'(wr_word) - 100) * 16 + 3, good_start(0), '0, res);
    expect_result(res, RES_ACCEPTED, "main start before the wrap of time");
    host_cmd(3, OP_START, (longint'(wr_word2) - 150) * 16 + 5, good_start(2), '0, res);
    expect_result(res, RES_ACCEPTED, "wide start before the wrap of time");
    n = 0;
    while (longint'(wr_word) * 16 < HALF + 4000 && n < 100000) begin
      @(posedge clk);
      n++;
      writer_time = (longint'(wr_word) * 32) % WRAP;
      if (n > 20000 && n % 1000 == 0 && !(o_progress_vld && !sidx_later(
              o_progress_min, sidx_t'(writer_time)
          ) && sidx_later(
              o_progress_min, sidx_t'((writer_time + WRAP - 64'd6400) % WRAP)
          )))
        fail($sformatf("time wrap: progress %0d with the writer at %0d", o_progress_min, writer_time
             ));
    end
    if (longint'(wr_word) * 16 < HALF + 4000) fail("time wrap: the writer never passed 2^47");
    $display("time wrap: progress %0d with the writer at time %0d", o_progress_min,
             (longint'(wr_word) * 32) % WRAP);
  endtask

  // a build without the loop engine: every channel belongs to the host
  task automatic phase_no_loop();
    i_has_loop <= 1'b0;
    wait_cycles(4);
    reg_read(REG_LOOP_DELAY, rd);
    if (rd != '0) fail("LOOP_DELAY reads non-zero without the loop engine");
    start_host(LOOP_A, past_idx(20, 5));
    port_arm(2, LOOP_A, OP_UPDATE, pos_sample(LOOP_A) + 3000, '0, good_upd(), m_gen[LOOP_A], res);
    expect_result(res, RES_OWNER, "loop update without the loop engine");
    host_cmd(LOOP_A, OP_UPDATE, pos_sample(LOOP_A) + 3000, '0, good_upd(), res);
    expect_result(res, RES_ACCEPTED, "host update of a channel with the owner bit set");
    wait_active(LOOP_A, 20000);
    host_cmd(LOOP_A, OP_STOP, pos_sample(LOOP_A) + 4000, '0, '0, res);
    expect_result(res, RES_ACCEPTED, "stop without the loop engine");
    wait_idle(LOOP_A, 30000);
    i_has_loop <= 1'b1;
  endtask

  initial begin
    longint seed_arg;
    if ($value$plusargs("seed=%d", seed_arg)) rng_state = seed_arg;
    model_reset();
    i_owner[LOOP_A] = 1'b1;
    i_owner[LOOP_B] = 1'b1;
    wait_cycles(8);
    rst_n <= 1'b1;
    wait_cycles(8);
    phase_regs();
    phase_reasons();
    phase_wide_reasons();
    $display("refusal reasons done at cycle %0d", cyc);
    phase_offsets(3000);
    $display("offsets done at cycle %0d", cyc);
    phase_directed();
    phase_slot_free();
    phase_overrun_restart();
    $display("directed cases done at cycle %0d", cyc);
    phase_epoch_lanes();
    phase_wide_latch();
    $display("epoch lanes done at cycle %0d", cyc);
    phase_loop();
    $display("loop-owned catch-up done at cycle %0d", cyc);
    phase_full();
    phase_errors();
    $display("errors and break done at cycle %0d", cyc);
    phase_prime_margin();
    phase_break_judge();
    phase_cancel_primes();
    $display("prime margin, break in the judge and cancelled primes done at cycle %0d", cyc);
    phase_mixed();
    phase_lag_order();
    phase_wide_edges();
    $display("wide stream done at cycle %0d", cyc);
    phase_start_window();
    phase_takeover();
    phase_takeover_random(12);
    phase_takeover_dump();
    $display("takeovers and the start window done at cycle %0d", cyc);
    phase_reset();
    phase_no_loop();
    phase_epoch_age();
    phase_wrap(6000, -3000, 1'b0);
    phase_wrap(-4800, -6400, 1'b0);
    phase_wrap(12000, -6000, 1'b1);
    phase_wrap(-9600, -12800, 1'b1);
    phase_time_wrap();
    $display("loop-owned channel across the wrap done at cycle %0d", cyc);
    wait_cycles(500);
    for (int r = 1; r <= NUM_REASONS_TB; r++)
    if (reason_count[r] == 0) fail($sformatf("reason %0d never seen", r));
    if (defer_q.size() != 0) fail("late decisions left unchecked");
    $display(
        "%0d results, %0d accepted, %0d applied, %0d discarded, %0d run-end checks, %0d epochs",
        results_seen, accepted_cmds, applied_cmds, discarded_cmds, defer_checked, epochs_done);
    $display("%0d commands met a chosen stop not yet applied", stopping_cmds);
    if (stopping_cmds < 3) fail("too few commands met a chosen stop");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
