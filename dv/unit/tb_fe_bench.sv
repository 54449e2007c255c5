`timescale 1ns / 1ps

// One front end of a build's parameter set against a model written from its formulas.
module tb_fe_bench
  import chb_itf_pkg::*;
#(
    parameter int NUM_STREAMS = 2,
    parameter bit HAS_ITF = 1'b0,
    parameter bit HAS_WIDE = 1'b0,
    parameter int SEED = 32'h0FE0_2026
) (
    output bit o_passed
);
  import chb_pkg::*;

  localparam int PAIR = 2;
  localparam string NAME = $sformatf("tb_fe %0d/%0d/%0d", NUM_STREAMS, HAS_ITF, HAS_WIDE);
  localparam realtime CORE_HALF = 1.25ns;
  localparam realtime SMP_HALF = 7.637ns;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int BREAK_LIMIT = 16;
  localparam int STRESS_STEPS = 60;  // core cycles from a sample-side reset to the break

  logic i_core_clk = 1'b0;
  logic i_core_rst_n = 1'b0;
  logic i_smp_clk = 1'b0;
  logic i_smp_rst_n = 1'b0;
  logic [NUM_STREAMS-1:0][7:0] i_smp_i = '0;
  logic [NUM_STREAMS-1:0][7:0] i_smp_q = '0;
  logic [PAIR-1:0][7:0] i_wide_i = '0;
  logic [PAIR-1:0][7:0] i_wide_q = '0;
  logic [PAIR-1:0][WORD_W-1:0] o_wide_word;
  logic o_smp_run;
  sidx_t o_smp_cnt;
  reg_req_t i_reg = '0;
  reg_rsp_t o_reg;
  logic o_word_vld;
  widx_t o_word_idx;
  logic [NUM_STREAMS-1:0][WORD_W-1:0] o_word;
  logic o_running;
  logic o_ready;
  logic o_break;
  logic o_irq_applied;
  logic o_irq_hist;
  widx_t i_wr_word = widx_t'(44'h123_4567_89AB);
  widx_t i_wr_word2 = widx_t'(44'hFED_CBA9_8765);
  itf_cfg_t i_itf_cfg = ITF_CFG_RESET;
  itf_en_t i_itf_wide_en = '0;
  logic o_itf_snap_vld;
  itf_snap_t o_itf_wide_snap;
  logic [31:0] o_itf_seq;
  logic [31:0] i_ring_overruns = 32'h0BAD_F00D;

  always #(CORE_HALF) i_core_clk = !i_core_clk;
  always #(SMP_HALF) i_smp_clk = !i_smp_clk;

  chb_fe #(
      .NUM_STREAMS(NUM_STREAMS),
      .HAS_ITF    (HAS_ITF),
      .HAS_WIDE   (HAS_WIDE)
  ) dut (
      .i_core_clk     (i_core_clk),
      .i_core_rst_n   (i_core_rst_n),
      .i_smp_clk      (i_smp_clk),
      .i_smp_rst_n    (i_smp_rst_n),
      .i_smp_i        (i_smp_i),
      .i_smp_q        (i_smp_q),
      .i_wide_i       (i_wide_i),
      .i_wide_q       (i_wide_q),
      .o_smp_run      (o_smp_run),
      .o_smp_cnt      (o_smp_cnt),
      .i_reg          (i_reg),
      .o_reg          (o_reg),
      .o_word_vld     (o_word_vld),
      .o_word_idx     (o_word_idx),
      .o_word         (o_word),
      .o_wide_word    (o_wide_word),
      .o_running      (o_running),
      .o_ready        (o_ready),
      .o_break        (o_break),
      .o_irq_applied  (o_irq_applied),
      .o_irq_hist     (o_irq_hist),
      .i_wr_word      (i_wr_word),
      .i_wr_word2     (i_wr_word2),
      .i_ring_overruns(i_ring_overruns),
      .i_itf_en       ('0),
      .i_itf_cfg      (i_itf_cfg),
      .i_itf_wide_en  (i_itf_wide_en),
      .o_itf_snap_vld (o_itf_snap_vld),
      .o_itf_snap     (),
      .o_itf_wide_snap(o_itf_wide_snap),
      .o_itf_seq      (o_itf_seq)
  );

  int errors = 0;

  // REFERENCE MODEL
  // Written from the front-end formulas, one output sample at a time.
  typedef struct {
    longint idx;
    int gain[NUM_STREAMS];
    int shift[NUM_STREAMS];
    int wide_gain;
    int wide_shift;
    bit wide_blank;
    int threshold;
    int hold;
    int log2;
  } settings_t;

  typedef struct {
    byte i[NUM_STREAMS];
    byte q[NUM_STREAMS];
    byte wide_i[PAIR];
    byte wide_q[PAIR];
  } input_t;

  typedef struct {
    longint seq;
    int count[NUM_STREAMS][8];
    int wide_count[8];
  } hist_t;

  class run_c;
    int id;
    bit mode;
    int unsigned step;
    input_t samples[$];
    settings_t applies[$];
    // model state
    longint next_sample;
    longint z_i[NUM_STREAMS][$];
    longint z_q[NUM_STREAMS][$];
    int acc_i[NUM_STREAMS];
    int acc_q[NUM_STREAMS];
    int count[NUM_STREAMS][8];
    int wide_acc_i;
    int wide_acc_q;
    int wide_count[8];
    longint wide_hold;
    longint wide_blanked;
    longint blanked_at[$];  // wide samples blanked by the end of each interference window
    longint windows;
    longint words_seen;
    hist_t expect_hist[$];
    hist_t seen_hist[$];

    function new(int id, bit mode, int unsigned step);
      this.id = id;
      this.mode = mode;
      this.step = step;
      next_sample = 0;
      windows = 0;
      words_seen = 0;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        acc_i[s] = 0;
        acc_q[s] = 0;
        for (int b = 0; b < 8; b++) count[s][b] = 0;
      end
      wide_acc_i = 0;
      wide_acc_q = 0;
      wide_hold = 0;
      wide_blanked = 0;
      for (int b = 0; b < 8; b++) wide_count[b] = 0;
    endfunction
  endclass

  run_c runs[$];

  int table_c[16];
  int table_s[16];

  function automatic int round_away(real value);
    return value >= 0.0 ? int'($floor(value + 0.5)) : -int'($floor(-value + 0.5));
  endfunction

  function automatic settings_t settings_at(run_c run, longint n);
    settings_t current;
    current.idx = 0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      current.gain[s]  = 512;
      current.shift[s] = 8;
    end
    current.wide_gain = 512;
    current.wide_shift = 8;
    current.wide_blank = 1'b0;
    current.threshold = 0;
    current.hold = 0;
    current.log2 = 16;
    foreach (run.applies[k]) begin
      if (run.applies[k].idx <= n) current = run.applies[k];
    end
    return current;
  endfunction

  // The wide stream takes an apply at main sample A from wide sample 2A on.
  function automatic settings_t wide_settings_at(run_c run, longint k);
    settings_t current;
    current.wide_gain  = 512;
    current.wide_shift = 8;
    current.wide_blank = 1'b0;
    current.threshold  = 0;
    current.hold       = 0;
    foreach (run.applies[a]) begin
      if (2 * run.applies[a].idx <= k) current = run.applies[a];
    end
    return current;
  endfunction

  function automatic longint z_at(ref longint z[$], input longint k);
    return k < 0 ? 0 : z[k];
  endfunction

  function automatic int requantize(longint d, int gain);
    longint p;
    longint level;
    p = d * gain;
    level = (p + (64'sd1 <<< 19)) >>> 20;
    if (level > 7) level = 7;
    if (level < -8) level = -8;
    return int'(level);
  endfunction

  function automatic longint dc_step(ref int acc, input longint u, input int shift);
    longint d;
    longint add;
    d = u - longint'(acc >>> 16);
    if (shift > 0) begin
      add = (d * 65536) >>> shift;
      acc = int'(longint'(acc) + add);
    end
    return d;
  endfunction

  function automatic int magnitude(int level);
    int m;
    m = level < 0 ? -level : level;
    return m > 7 ? 7 : m;
  endfunction

  // Returns the ring byte of each stream for the next sample of the run, and those of the two
  // wide samples taken at its edge, in index order.
  function automatic void model_sample(run_c run, output byte ring[NUM_STREAMS],
                                       output byte wide_ring[PAIR]);
    longint n;
    settings_t set;
    longint u_i, u_q, d_i, d_q;
    int q_i, q_q;
    n   = run.next_sample;
    set = settings_at(run, n);
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (!run.mode) begin
        u_i = 128 * longint'(run.samples[n].i[s]);
        u_q = 128 * longint'(run.samples[n].q[s]);
      end else begin
        for (int half = 0; half < 2; half++) begin
          longint k;
          longint x;
          int t;
          k = 2 * n + half;
          x = half == 0 ? longint'(run.samples[n].i[s]) : longint'(run.samples[n].q[s]);
          t = int'(((longint'(k) * longint'(run.step)) & 64'hFFFF_FFFF) >> 28);
          run.z_i[s].push_back(x * table_c[t]);
          run.z_q[s].push_back(-x * table_s[t]);
        end
        u_i = (-z_at(run.z_i[s], 2 * n + 1) + 9 * z_at(run.z_i[s], 2 * n - 1) +
               16 * z_at(run.z_i[s], 2 * n - 2) + 9 * z_at(run.z_i[s], 2 * n - 3) -
               z_at(run.z_i[s], 2 * n - 5) + 16) >>> 5;
        u_q = (-z_at(run.z_q[s], 2 * n + 1) + 9 * z_at(run.z_q[s], 2 * n - 1) +
               16 * z_at(run.z_q[s], 2 * n - 2) + 9 * z_at(run.z_q[s], 2 * n - 3) -
               z_at(run.z_q[s], 2 * n - 5) + 16) >>> 5;
      end
      d_i = dc_step(run.acc_i[s], u_i, set.shift[s]);
      d_q = dc_step(run.acc_q[s], u_q, set.shift[s]);
      q_i = requantize(d_i, set.gain[s]);
      q_q = requantize(d_q, set.gain[s]);
      ring[s] = {4'(q_q), 4'(q_i)};
      run.count[s][magnitude(q_i)]++;
      run.count[s][magnitude(q_q)]++;
    end
    for (int e = 0; e < PAIR; e++) begin
      settings_t wide_set;
      longint k;
      k = 2 * n + e;
      wide_set = wide_settings_at(run, k);
      u_i = 128 * longint'(run.samples[k/2].wide_i[k%2]);
      u_q = 128 * longint'(run.samples[k/2].wide_q[k%2]);
      d_i = dc_step(run.wide_acc_i, u_i, wide_set.wide_shift);
      d_q = dc_step(run.wide_acc_q, u_q, wide_set.wide_shift);
      // The interference unit blanks on the wide stream only, so the main streams pass.
      if (HAS_ITF && wide_set.wide_blank) begin
        bit blank;
        blank = 1'b0;
        if ((d_i < 0 ? -d_i : d_i) + (d_q < 0 ? -d_q : d_q) > 128 * longint'(wide_set.threshold))
        begin
          blank = 1'b1;
          run.wide_hold = wide_set.hold;
        end else if (run.wide_hold > 0) begin
          blank = 1'b1;
          run.wide_hold--;
        end
        if (blank) begin
          d_i = 0;
          d_q = 0;
          run.wide_blanked++;
        end
      end else begin
        run.wide_hold = 0;
      end
      q_i = requantize(d_i, wide_set.wide_gain);
      q_q = requantize(d_q, wide_set.wide_gain);
      wide_ring[e] = {4'(q_q), 4'(q_i)};
      run.wide_count[magnitude(q_i)]++;
      run.wide_count[magnitude(q_q)]++;
    end
    if ((n + 1) % 4096 == 0) run.blanked_at.push_back(run.wide_blanked);
    if (((n + 1) & ((64'd1 << set.log2) - 1)) == 0) begin
      hist_t snap;
      run.windows++;
      snap.seq = run.windows;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        for (int b = 0; b < 8; b++) begin
          snap.count[s][b] = run.count[s][b];
          run.count[s][b]  = 0;
        end
      end
      for (int b = 0; b < 8; b++) begin
        snap.wide_count[b] = run.wide_count[b];
        run.wide_count[b]  = 0;
      end
      run.expect_hist.push_back(snap);
    end
    run.next_sample++;
  endfunction

  // SAMPLE SOURCE
  // A DC offset and a slow ramp per stream, with noise and now and then a
  // full-scale sample, so that DC removal, clamping and every magnitude show.
  int unsigned rng = SEED;
  int dc_offset[NUM_STREAMS];

  initial begin
    for (int s = 0; s < NUM_STREAMS; s++) dc_offset[s] = s == 0 ? 23 : -41;
  end
  int amplitude = 40;

  function automatic int unsigned next_random();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic byte draw_sample(int stream);
    int value;
    value = dc_offset[stream] + int'(next_random() % (2 * amplitude + 1)) - amplitude;
    if (next_random() % 64 == 0) value = (next_random() % 2) ? 127 : -128;
    if (value > 127) value = 127;
    if (value < -128) value = -128;
    return byte'(value);
  endfunction

  // The wide samples have an offset and a spread of their own.
  function automatic byte draw_wide_sample();
    int value;
    value = -57 + int'(next_random() % 161) - 80;
    if (next_random() % 32 == 0) value = (next_random() % 2) ? 127 : -128;
    if (value > 127) value = 127;
    if (value < -128) value = -128;
    return byte'(value);
  endfunction

  always @(negedge i_smp_clk) begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      i_smp_i[s] <= draw_sample(s);
      i_smp_q[s] <= draw_sample(s);
    end
    for (int e = 0; e < PAIR; e++) begin
      i_wide_i[e] <= draw_wide_sample();
      i_wide_q[e] <= draw_wide_sample();
    end
  end

  // SAMPLE-SIDE MONITOR
  bit tb_mode = 1'b0;
  int unsigned tb_step = 0;
  longint last_index = -1;
  longint samples_taken = 0;
  bit run_prev = 1'b0;
  bit smp_rst_prev = 1'b1;
  bit smp_reset_sampled = 1'b0;
  longint smp_reset_seen_at = 0;
  bit smp_reset_pending = 1'b0;
  bit in_service = 1'b0;
  longint break_latency_max = 0;

  always @(posedge i_smp_clk) begin
    input_t sample;
    run_c new_run;
    bit was_reset;
    // The outputs hold power-on values until the first reset edge, so nothing is checked before it.
    if (!smp_reset_sampled) begin
      smp_reset_sampled = !i_smp_rst_n;
    end else begin
      was_reset = smp_rst_prev;
      if (smp_rst_prev && o_smp_run) begin
        $error("samples taken in the cycle after a sample-domain reset");
        errors++;
      end
      // A reset that begins before the front end is back in service after the
      // previous break belongs to the same break.
      if (!i_smp_rst_n && !smp_rst_prev && in_service) begin
        smp_reset_seen_at = core_cycle;
        smp_reset_pending = 1'b1;
      end
      smp_rst_prev = !i_smp_rst_n;
      if (o_smp_run) begin
        if (!run_prev) begin
          new_run = new(runs.size(), tb_mode, tb_step);
          runs.push_back(new_run);
          last_index = -1;
        end
        if (o_smp_cnt != sidx_t'(last_index + 1)) begin
          $error("sample index %0d follows %0d", o_smp_cnt, last_index);
          errors++;
        end
        last_index = longint'(o_smp_cnt);
        for (int s = 0; s < NUM_STREAMS; s++) begin
          sample.i[s] = i_smp_i[s];
          sample.q[s] = i_smp_q[s];
        end
        for (int e = 0; e < PAIR; e++) begin
          sample.wide_i[e] = i_wide_i[e];
          sample.wide_q[e] = i_wide_q[e];
        end
        runs[$].samples.push_back(sample);
        samples_taken++;
      end else if (i_smp_rst_n && !was_reset && o_smp_cnt != '0) begin
        $error("sample index %0d while stopped", o_smp_cnt);
        errors++;
      end
      run_prev = o_smp_run;
    end
  end

  // CORE-SIDE MONITOR
  typedef struct {
    int run;
    longint idx;
    logic [NUM_STREAMS-1:0][WORD_W-1:0] data;
    logic [PAIR-1:0][WORD_W-1:0] wide;
    bit after_break;
  } word_t;

  word_t words[$];

  typedef struct {
    int run;
    longint seq;
    itf_snap_t wide;
  } itf_seen_t;

  itf_seen_t itf_snaps[$];
  int itf_snaps_matched = 0;
  longint itf_blanked_matched = 0;
  longint core_cycle = 0;
  int breaks = 0;
  bit break_since_word = 1'b0;
  bit hist_flag = 1'b0;
  int applied_irqs = 0;

  always @(posedge i_core_clk) begin
    core_cycle++;
    if (i_core_rst_n) begin
      if (o_word_vld) begin
        words.push_back('{runs.size() - 1, longint'(o_word_idx), o_word, o_wide_word,
                        break_since_word});
        break_since_word = 1'b0;
      end
      if (o_ready) in_service = 1'b1;
      if (o_break) begin
        in_service = 1'b0;
        breaks++;
        break_since_word = 1'b1;
        if (smp_reset_pending) begin
          if (core_cycle - smp_reset_seen_at > BREAK_LIMIT) begin
            $error("break %0d core cycles after the sample-domain reset, limit %0d",
                   core_cycle - smp_reset_seen_at, BREAK_LIMIT);
            errors++;
          end
          if (core_cycle - smp_reset_seen_at > break_latency_max) begin
            break_latency_max = core_cycle - smp_reset_seen_at;
          end
          smp_reset_pending = 1'b0;
        end
      end
      if (o_irq_hist) hist_flag = 1'b1;
      if (o_itf_snap_vld && o_running) begin
        itf_snaps.push_back('{runs.size() - 1, o_itf_seq, o_itf_wide_snap});
      end
      if (o_irq_applied) applied_irqs++;
      if (o_ready && (o_smp_run || o_running)) begin
        $error("ready while the sample side runs");
        errors++;
      end
    end
    if (smp_reset_pending && core_cycle - smp_reset_seen_at > BREAK_LIMIT + 1) begin
      $error("no break within %0d core cycles of a sample-domain reset", BREAK_LIMIT);
      errors++;
      smp_reset_pending = 1'b0;
    end
  end

  // WORD CHECKER
  bit apply_outstanding = 1'b0;
  int applies_done = 0;
  longint words_checked = 0;
  longint wide_bytes_checked = 0;
  longint words_run_start = 0;
  longint expect_idx = 0;
  int checked_run = -1;

  initial begin
    word_t word;
    byte ring[NUM_STREAMS];
    byte wide_ring[PAIR];
    run_c run;
    forever begin
      wait (words.size() != 0);
      while (apply_outstanding) @(posedge i_core_clk);
      word = words.pop_front();
      if (word.idx == 0) begin
        checked_run = word.run;
        expect_idx  = 0;
        words_run_start++;
      end else if (word.after_break) begin
        $error("first word after a break has index %0d", word.idx);
        errors++;
      end
      if (word.idx != expect_idx || checked_run < 0) begin
        $error("word %0d arrived, expected %0d", word.idx, expect_idx);
        errors++;
        continue;
      end
      run = runs[checked_run];
      if (run.samples.size() < 16 * (word.idx + 1)) begin
        $error("word %0d holds samples never taken", word.idx);
        errors++;
        continue;
      end
      // Wide words 2w and 2w + 1 travel with main word w, wide sample 32w + j in byte j.
      for (int lane = 0; lane < LANES; lane++) begin
        model_sample(run, ring, wide_ring);
        for (int s = 0; s < NUM_STREAMS; s++) begin
          if (word.data[s][8*lane+:8] !== ring[s]) begin
            $error("run %0d stream %0d sample %0d: %h, expected %h", checked_run, s,
                   16 * word.idx + lane, word.data[s][8*lane+:8], ring[s]);
            errors++;
          end
        end
        for (int e = 0; e < PAIR; e++) begin
          int byte_index;
          logic [7:0] seen;
          byte_index = 2 * lane + e;
          seen = word.wide[byte_index/LANES][8*(byte_index%LANES)+:8];
          if (!HAS_WIDE) begin
            if (seen !== 8'h00) begin
              $error("run %0d wide word %0d byte %0d: %h without a wide stream", checked_run,
                     2 * word.idx + byte_index / LANES, byte_index % LANES, seen);
              errors++;
            end
          end else if (seen !== wide_ring[e]) begin
            $error("run %0d wide sample %0d (word %0d byte %0d): %h, expected %h", checked_run,
                   32 * word.idx + byte_index, 2 * word.idx + byte_index / LANES,
                   byte_index % LANES, seen, wide_ring[e]);
            errors++;
          end else begin
            wide_bytes_checked++;
          end
        end
      end
      expect_idx++;
      words_checked++;
      run.words_seen++;
    end
  end

  // REGISTER ACCESS
  // One access at a time, from the host sequence below.
  task automatic reg_access(input bit write, input logic [AXIL_AW-1:0] addr,
                            input logic [31:0] wdata, output logic [31:0] rdata);
    i_reg <= '{1'b1, write, addr, wdata};
    @(posedge i_core_clk);
    i_reg.vld <= 1'b0;
    do @(posedge i_core_clk); while (!o_reg.vld);
    rdata = o_reg.rdata;
  endtask

  task automatic reg_write(input logic [AXIL_AW-1:0] addr, input logic [31:0] wdata);
    logic [31:0] unused;
    reg_access(1'b1, addr, wdata, unused);
  endtask

  task automatic reg_read(input logic [AXIL_AW-1:0] addr, output logic [31:0] rdata);
    reg_access(1'b0, addr, '0, rdata);
  endtask

  task automatic reg_expect(input logic [AXIL_AW-1:0] addr, input logic [31:0] expected,
                            input string what);
    logic [31:0] value;
    reg_read(addr, value);
    if (value !== expected) begin
      $error("%s: register %h reads %h, expected %h", what, addr, value, expected);
      errors++;
    end
  endtask

  task automatic read_hist();
    hist_t snap;
    logic [31:0] value;
    int run;
    run = runs.size() - 1;
    reg_read(REG_FE_HIST_SEQ, value);
    snap.seq = longint'(value);
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int b = 0; b < 8; b++) begin
        reg_read(REG_FE_HIST0 + AXIL_AW'(32 * s + 4 * b), value);
        snap.count[s][b] = int'(value);
      end
    end
    for (int b = 0; b < 8; b++) begin
      reg_read(REG_FE_HIST2 + AXIL_AW'(4 * b), value);
      snap.wide_count[b] = int'(value);
    end
    runs[run].seen_hist.push_back(snap);
  endtask

  // Waits on the core clock while serving histogram interrupts.
  task automatic host_wait(input longint cycles);
    longint deadline;
    deadline = core_cycle + cycles;
    while (core_cycle < deadline) begin
      if (hist_flag) begin
        hist_flag = 1'b0;
        read_hist();
      end else begin
        @(posedge i_core_clk);
      end
    end
  endtask

  task automatic host_wait_samples(input longint count);
    longint deadline;
    deadline = samples_taken + count;
    while (samples_taken < deadline) host_wait(1);
  endtask

  task automatic wait_status(input int bit_index, input bit value, input int limit);
    logic [31:0] status;
    int tries;
    tries = 0;
    do begin
      reg_read(REG_FE_STATUS, status);
      tries++;
      if (tries > limit) begin
        $error("FE_STATUS bit %0d never became %0b", bit_index, value);
        errors++;
        return;
      end
    end while (status[bit_index] != value);
  endtask

  task automatic start_run(input bit mode, input int unsigned step);
    tb_mode = mode;
    tb_step = step;
    wait_status(1, 1'b1, 200);
    reg_write(REG_FE_IF_STEP, step);
    reg_write(REG_FE_CTRL, {30'd0, mode, 1'b1});
    wait_status(0, 1'b1, 200);
  endtask

  task automatic apply_settings(input int gain0, input int gain1, input int shift0,
                                input int shift1, input int log2, input int wide_gain = 512,
                                input int wide_shift = 8, input bit wide_blank = 1'b0,
                                input int threshold = 0, input int hold = 0);
    settings_t set;
    logic [31:0] value;
    longint written_at;
    longint applied;
    reg_write(REG_FE_GAIN0, gain0);
    reg_write(REG_FE_GAIN1, gain1);
    reg_write(REG_FE_GAIN2, wide_gain);
    reg_write(REG_FE_DC_SHIFT, {wide_shift[3:0], shift1[3:0], shift0[3:0]});
    reg_write(REG_FE_HIST_CFG, log2);
    i_itf_cfg.threshold = 8'(threshold);
    i_itf_cfg.hold = 16'(hold);
    i_itf_wide_en = '{blank: wide_blank, notch0: 1'b0, notch1: 1'b0};
    apply_outstanding = 1'b1;
    written_at = last_index;
    reg_write(REG_FE_APPLY, 32'd1);
    // A second apply while the first is pending must change nothing.
    reg_write(REG_FE_GAIN0, 32'd77);
    reg_write(REG_FE_GAIN2, 32'd99);
    reg_write(REG_FE_APPLY, 32'd1);
    reg_write(REG_FE_GAIN0, gain0);
    reg_write(REG_FE_GAIN2, wide_gain);
    reg_read(REG_FE_STATUS, value);
    if (!value[2]) begin
      $error("apply_pending not set after FE_APPLY");
      errors++;
    end
    wait_status(2, 1'b0, 2000);
    reg_read(REG_FE_APPLIED_IDX_LO, value);
    applied = longint'(value);
    reg_read(REG_FE_APPLIED_IDX_HI, value);
    applied |= longint'(value[15:0]) << 32;
    if (applied % 16 != 0 || applied < written_at + 64 || applied > written_at + 64 + 16 + 8) begin
      $error("settings applied at %0d for a write at sample %0d", applied, written_at);
      errors++;
    end
    set.idx = applied;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      set.gain[s]  = s == 0 ? gain0 : gain1;
      set.shift[s] = s == 0 ? shift0 : shift1;
    end
    set.wide_gain = wide_gain & 12'hFFF;
    set.wide_shift = wide_shift & 4'hF;
    set.wide_blank = wide_blank;
    set.threshold = threshold & 8'hFF;
    set.hold = hold & 16'hFFFF;
    set.log2 = log2 < 10 ? 10 : log2 > 20 ? 20 : log2;
    runs[$].applies.push_back(set);
    applies_done++;
    apply_outstanding = 1'b0;
    $display("%s: run %0d applied gain %0d/%0d/%0d shift %0d/%0d/%0d window 2^%0d at %0d", NAME,
             runs[$].id, gain0, gain1, wide_gain, shift0, shift1, wide_shift, set.log2, applied);
  endtask

  task automatic compare_hist();
    foreach (runs[r]) begin
      int matched;
      matched = 0;
      foreach (runs[r].seen_hist[k]) begin
        hist_t seen;
        seen = runs[r].seen_hist[k];
        if (seen.seq < 1 || seen.seq > runs[r].expect_hist.size()) begin
          // The last window of a run can be reported after its words were dropped.
          if (seen.seq != runs[r].expect_hist.size() + 1) begin
            $error("run %0d: histogram %0d was never completed by the model", r, seen.seq);
            errors++;
          end
          continue;
        end
        for (int s = 0; s < NUM_STREAMS; s++) begin
          for (int b = 0; b < 8; b++) begin
            if (seen.count[s][b] != runs[r].expect_hist[seen.seq-1].count[s][b]) begin
              $error("run %0d histogram %0d stream %0d bin %0d: %0d, expected %0d", r, seen.seq, s,
                     b, seen.count[s][b], runs[r].expect_hist[seen.seq-1].count[s][b]);
              errors++;
            end
          end
        end
        for (int b = 0; b < 8; b++) begin
          int expected;
          expected = HAS_WIDE ? runs[r].expect_hist[seen.seq-1].wide_count[b] : 0;
          if (seen.wide_count[b] != expected) begin
            $error("run %0d histogram %0d wide bin %0d: %0d, expected %0d", r, seen.seq, b,
                   seen.wide_count[b], expected);
            errors++;
          end
        end
        matched++;
      end
      hist_matched += matched;
    end
  endtask

  int hist_matched = 0;

  // HOST SEQUENCE
  // WORD-DROP STAGE
  // The synchronizer model lets the alive flag and the FIFO pointer bits of a sample-side reset
  // resolve in different cycles. A word already read from the FIFO when the alive flag falls
  // must be dropped at the second stage, and the word checks above show that none of them
  // reached the ring.
  int late_drops = 0;
  always @(posedge i_core_clk) begin
    if (i_core_rst_n && dut.u_core.hold_vld_r && !dut.u_core.i_alive) late_drops++;
  end

  initial begin
    logic [31:0] value;
    int breaks_before;
    int runs_before;

    for (int t = 0; t < 16; t++) begin
      table_c[t] = round_away(127.0 * $cos(2.0 * 3.14159265358979 * (t + 0.5) / 16.0));
      table_s[t] = round_away(127.0 * $sin(2.0 * 3.14159265358979 * (t + 0.5) / 16.0));
    end
    $display("%s: seed %h", NAME, SEED);

    // Power-on: both domains in reset, then an access in the first core cycle
    repeat (3) @(posedge i_smp_clk);
    i_smp_rst_n <= 1'b1;
    repeat (4) @(posedge i_core_clk);
    i_core_rst_n <= 1'b1;
    reg_expect(REG_FE_GAIN0, 32'd512, "first access after reset");
    reg_expect(REG_FE_DC_SHIFT, {20'd0, HAS_WIDE ? 4'h8 : 4'h0, NUM_STREAMS > 1 ? 4'h8 : 4'h0, 4'h8
               }, "reset value");
    reg_expect(REG_FE_HIST_CFG, 32'd16, "reset value");
    reg_expect(REG_RING_WR_WORD_LO, 32'h4567_89AB, "ring word");
    reg_expect(REG_RING_WR_WORD_HI, 32'h123, "ring word");
    reg_expect(REG_RING_OVERRUNS, 32'h0BAD_F00D, "ring overruns");
    reg_expect(REG_FE_GAIN2, HAS_WIDE ? 32'd512 : 32'd0, "reset value");
    reg_expect(REG_RING2_WR_WORD_LO, HAS_WIDE ? 32'hCBA9_8765 : 32'h0, "wide ring word");
    reg_expect(REG_RING2_WR_WORD_HI, HAS_WIDE ? 32'hFED : 32'h0, "wide ring word");
    for (int b = 0; b < 8; b++) begin
      reg_expect(REG_FE_HIST2 + AXIL_AW'(4 * b), 32'h0, "wide histogram reset value");
    end
    reg_write(REG_FE_GAIN2, 32'hFFFF_FABC);
    reg_expect(REG_FE_GAIN2, HAS_WIDE ? 32'hABC : 32'h0, "wide gain field");
    reg_write(REG_FE_DC_SHIFT, 32'hFFFF_F5A3);
    reg_expect(REG_FE_DC_SHIFT, {20'd0, HAS_WIDE ? 4'h5 : 4'h0, NUM_STREAMS > 1 ? 4'hA : 4'h0, 4'h3
               }, "shift fields");
    reg_write(REG_FE_DC_SHIFT, 32'h888);
    reg_write(REG_FE_HIST_CFG, 32'd3);
    reg_expect(REG_FE_HIST_CFG, 32'd10, "window clamp");
    reg_write(REG_FE_HIST_CFG, 32'd31);
    reg_expect(REG_FE_HIST_CFG, 32'd20, "window clamp");

    // An apply while stopped is ignored
    wait_status(1, 1'b1, 200);
    reg_write(REG_FE_APPLY, 32'd1);
    reg_expect(REG_FE_STATUS, 32'h2, "apply while stopped");

    // Complex input with on-the-fly settings
    start_run(1'b0, 0);
    reg_write(REG_FE_CTRL, 32'h3);
    reg_expect(REG_FE_CTRL, 32'h1, "mode write while running");
    host_wait_samples(300);
    apply_settings(700, 300, 4, 6, 10, 1100, 3, 1'b1, 170, 9);
    host_wait_samples(1500);
    apply_settings(2000, 4095, 15, 1, 10, 4095, 15);
    host_wait_samples(2200);

    // Enable low for four core cycles
    breaks_before = breaks;
    runs_before   = runs.size();
    i_reg <= '{1'b1, 1'b1, REG_FE_CTRL, 32'h0};
    @(posedge i_core_clk);
    i_reg <= '{1'b1, 1'b1, REG_FE_CTRL, 32'h0};
    repeat (3) @(posedge i_core_clk);
    i_reg <= '{1'b1, 1'b1, REG_FE_CTRL, 32'h1};
    @(posedge i_core_clk);
    i_reg.vld <= 1'b0;
    repeat (3) @(posedge i_core_clk);
    wait_status(0, 1'b1, 200);
    host_wait(20);
    if (breaks != breaks_before + 1 || runs.size() != runs_before + 1) begin
      $error("short enable drop: %0d breaks, %0d new runs", breaks - breaks_before,
             runs.size() - runs_before);
      errors++;
    end
    host_wait_samples(300);
    apply_settings(512, 512, 0, 3, 10, 300, 0);
    host_wait_samples(1500);

    // Real IF
    reg_write(REG_FE_CTRL, 32'h0);
    start_run(1'b1, 32'h1C71_C71C);
    host_wait_samples(400);
    apply_settings(1500, 900, 6, 2, 10, 2600, 1, 1'b1, 140, 0);
    host_wait_samples(1300);
    apply_settings(3000, 600, 0, 10, 11, 700, 11, 1'b0, 140, 0);
    host_wait_samples(2400);
    reg_write(REG_FE_CTRL, 32'h0);
    start_run(1'b1, 32'hE38E_38E4);
    host_wait_samples(1200);

    // One-cycle core reset, then an access in the first cycle after it
    breaks_before = breaks;
    @(posedge i_core_clk);
    i_core_rst_n <= 1'b0;
    @(posedge i_core_clk);
    i_core_rst_n <= 1'b1;
    reg_read(REG_FE_STATUS, value);
    if (value[0]) begin
      $error("running right after a core reset");
      errors++;
    end
    reg_expect(REG_FE_CTRL, 32'h0, "enable after core reset");
    host_wait(100);
    if (breaks == breaks_before) begin
      $error("no break after a core reset");
      errors++;
    end
    if (o_smp_run) begin
      $error("sample side still running after a core reset");
      errors++;
    end
    start_run(1'b1, 32'h0923_4567);
    host_wait_samples(300);
    apply_settings(1234, 2345, 3, 12, 10, 3456, 7, 1'b1, 200, 30);
    host_wait_samples(1400);

    // Sample-domain reset alone, with the enable left set
    runs_before = runs.size();
    @(posedge i_smp_clk);
    i_smp_rst_n <= 1'b0;
    repeat (3) @(posedge i_smp_clk);
    i_smp_rst_n <= 1'b1;
    @(posedge i_core_clk);
    reg_read(REG_FE_STATUS, value);
    if (value[0]) begin
      $error("running right after a sample-domain reset");
      errors++;
    end
    wait_status(0, 1'b1, 400);
    host_wait(20);
    if (runs.size() != runs_before + 1) begin
      $error("no restart after a sample-domain reset");
      errors++;
    end
    host_wait_samples(300);
    apply_settings(800, 1800, 9, 5, 10, 5, 2);
    host_wait_samples(1400);

    // Minimal sample-domain reset of one cycle
    runs_before = runs.size();
    @(posedge i_smp_clk);
    i_smp_rst_n <= 1'b0;
    @(posedge i_smp_clk);
    i_smp_rst_n <= 1'b1;
    wait_status(0, 1'b1, 400);
    host_wait_samples(1100);
    if (runs.size() != runs_before + 1) begin
      $error("no restart after a one-cycle sample-domain reset");
      errors++;
    end

    // Breaks while a start is still being acknowledged
    reg_write(REG_FE_CTRL, {30'd0, tb_mode, 1'b0});
    wait_status(1, 1'b1, 200);
    reg_write(REG_FE_CTRL, {30'd0, tb_mode, 1'b1});
    @(posedge i_smp_clk);
    i_smp_rst_n <= 1'b0;
    @(posedge i_smp_clk);
    i_smp_rst_n <= 1'b1;
    wait_status(0, 1'b1, 400);
    host_wait_samples(200);
    reg_write(REG_FE_CTRL, {30'd0, tb_mode, 1'b0});
    wait_status(1, 1'b1, 200);
    reg_write(REG_FE_CTRL, {30'd0, tb_mode, 1'b1});
    reg_write(REG_FE_CTRL, {30'd0, tb_mode, 1'b0});
    reg_write(REG_FE_CTRL, {30'd0, tb_mode, 1'b1});
    wait_status(0, 1'b1, 400);
    host_wait_samples(200);
    // A core reset at every point of the start handshake
    for (int delay = 0; delay < 24; delay++) begin
      reg_write(REG_FE_CTRL, {30'd0, tb_mode, 1'b0});
      wait_status(1, 1'b1, 200);
      reg_write(REG_FE_CTRL, {30'd0, tb_mode, 1'b1});
      repeat (delay) @(posedge i_core_clk);
      i_core_rst_n <= 1'b0;
      @(posedge i_core_clk);
      i_core_rst_n <= 1'b1;
      start_run(tb_mode, tb_step);
      host_wait_samples(40);
    end
    host_wait_samples(200);

    // Random breaks: short enable drops, resets of either domain of one to a
    // few cycles, mode changes and applies, some of them while a start or a
    // stop is still in progress.
    for (int step = 0; step < STRESS_STEPS; step++) begin
      int action;
      action = int'(next_random() % 6);
      case (action)
        0: begin
          int low;
          low = 1 + int'(next_random() % 8);
          i_reg <= '{1'b1, 1'b1, REG_FE_CTRL, {30'd0, tb_mode, 1'b0}};
          @(posedge i_core_clk);
          i_reg.vld <= 1'b0;
          repeat (low - 1) @(posedge i_core_clk);
          i_reg <= '{1'b1, 1'b1, REG_FE_CTRL, {30'd0, tb_mode, 1'b1}};
          @(posedge i_core_clk);
          i_reg.vld <= 1'b0;
        end
        1: begin
          @(posedge i_smp_clk);
          i_smp_rst_n <= 1'b0;
          repeat (1 + int'(next_random() % 3)) @(posedge i_smp_clk);
          i_smp_rst_n <= 1'b1;
        end
        2: begin
          repeat (int'(next_random() % 7)) @(posedge i_core_clk);
          i_core_rst_n <= 1'b0;
          repeat (1 + int'(next_random() % 3)) @(posedge i_core_clk);
          i_core_rst_n <= 1'b1;
          reg_expect(REG_FE_CTRL, 32'h0, "enable after core reset");
          start_run(1'(next_random() % 2), next_random());
        end
        3: begin
          reg_write(REG_FE_CTRL, {30'd0, tb_mode, 1'b0});
          start_run(!tb_mode, next_random());
        end
        default: begin
          wait_status(0, 1'b1, 400);
          apply_settings(int'(next_random() % 4096), int'(next_random() % 4096),
                         int'(next_random() % 16), int'(next_random() % 16),
                         10 + int'(next_random() % 2), int'(next_random() % 4096),
                         int'(next_random() % 16), 1'(next_random() % 2),
                         120 + int'(next_random() % 136), int'(next_random() % 24));
        end
      endcase
      host_wait(
          int'(next_random() % 4) == 0 ? longint'(next_random() % 40)
                                               : longint'(100 + next_random() % 4000));
    end
    wait_status(0, 1'b1, 400);
    host_wait_samples(600);

    reg_write(REG_FE_CTRL, 32'h0);
    host_wait(400);
    compare_hist();

    // The wide stream's status in each snapshot that the model reached
    foreach (itf_snaps[k]) begin
      itf_seen_t seen;
      seen = itf_snaps[k];
      if (!HAS_ITF || !HAS_WIDE) begin
        $error("interference snapshot without the unit");
        errors++;
      end else if (seen.wide.freq != '0 || seen.wide.lock != '0) begin
        $error("run %0d snapshot %0d: wide notches moved while disabled", seen.run, seen.seq);
        errors++;
      end else if (seen.seq >= 1 && seen.seq <= runs[seen.run].blanked_at.size()) begin
        if (longint'(seen.wide.blanked) != runs[seen.run].blanked_at[seen.seq-1]) begin
          $error("run %0d snapshot %0d: %0d wide samples blanked, expected %0d", seen.run,
                 seen.seq, seen.wide.blanked, runs[seen.run].blanked_at[seen.seq-1]);
          errors++;
        end else begin
          itf_snaps_matched++;
          itf_blanked_matched += longint'(seen.wide.blanked);
        end
      end
    end

    $display("%s: %0d runs, %0d words checked, %0d runs seen from word 0, %0d breaks", NAME,
             runs.size(), words_checked, words_run_start, breaks);
    $display("%s: %0d wide samples checked, %0d wide interference snapshots matched (%0d blanked)",
             NAME, wide_bytes_checked, itf_snaps_matched, itf_blanked_matched);
    $display("%s: %0d histogram windows matched, %0d applied interrupts", NAME, hist_matched,
             applied_irqs);
    $display("%s: longest sample-reset to break %0d core cycles", NAME, break_latency_max);
    $display("%s: %0d words dropped at the second stage after a sample-side reset", NAME,
             late_drops);
    if (late_drops == 0) begin
      $error("the word-drop stage never dropped a word");
      errors++;
    end
    if (words.size() != 0) begin
      $error("%0d words left unchecked", words.size());
      errors++;
    end
    if (applied_irqs != applies_done) begin
      $error("%0d applied interrupts for %0d applies", applied_irqs, applies_done);
      errors++;
    end
    // Every word of a run reaches the ring but those still in flight at its break.
    foreach (runs[r]) begin
      if (runs[r].words_seen < (longint'(runs[r].samples.size()) - 64) / 16) begin
        $error("run %0d: %0d samples but only %0d words", r, runs[r].samples.size(),
               runs[r].words_seen);
        errors++;
      end
    end
    if (words_checked < 600 || words_run_start < 8 || hist_matched < 10
        || (HAS_WIDE && wide_bytes_checked < 32 * words_checked)
        || (HAS_ITF && HAS_WIDE && (itf_snaps_matched < 2 || itf_blanked_matched == 0))) begin
      $error("too little checked");
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "%s: %0d errors", NAME, errors);
    end
    o_passed = 1'b1;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge i_core_clk);
    $fatal(1, "%s: watchdog expired", NAME);
  end

endmodule
