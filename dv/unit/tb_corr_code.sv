`timescale 1ns / 1ps

module tb;
  import chb_pkg::*;

  localparam int MAX_CYCLES = 2_000_000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;

  always #1.25 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) begin
      $fatal(1, "watchdog: no end after %0d cycles", MAX_CYCLES);
    end
  end

  // DEVICE UNDER TEST
  chan_evt_t  pf;
  blk_t       blk;
  ring_rd_t   ring_rd;
  ring_rsp_t  ring_rsp;
  code_req_t  code_req;
  code_taps_t taps;
  logic       dump_vld;
  dump_t      dump;
  dump_evt_t  dump_evt;
  logic       latch_vld;
  latch_t     latch;
  chan_evt_t  corr_retire;
  chan_evt_t  overrun;

  chb_corr u_corr (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_pf       (pf),
      .i_blk      (blk),
      .o_ring_rd  (ring_rd),
      .i_ring_rsp (ring_rsp),
      .o_code_req (code_req),
      .i_taps     (taps),
      .o_dump_vld (dump_vld),
      .o_dump     (dump),
      .o_dump_evt (dump_evt),
      .o_latch_vld(latch_vld),
      .o_latch    (latch),
      .o_retire   (corr_retire),
      .o_overrun  (overrun)
  );

  // CHANNEL CODE SETTINGS
  typedef struct {
    bit          mode;
    bit          sec_en;
    bit          boc_en;
    logic [13:0] fb1;
    logic [13:0] init1;
    logic [13:0] fb2;
    logic [13:0] init2;
    logic [13:0] out1;
    logic [13:0] out2;
    int          mem_base;
    int          sec_base;
    int          spacing;
    int          short_cycle;
  } code_cfg_s;

  code_cfg_s   cfg[NUM_CHAN];
  logic [31:0] cram[CRAM_WORDS];

  // Code of a channel's current start
  int          code_len[NUM_CHAN];
  int          sec_len[NUM_CHAN];
  int          sec_start[NUM_CHAN];
  longint      noise_base[NUM_CHAN];  // chip of the first noise bit
  bit          prim[NUM_CHAN][$];
  bit          noise[NUM_CHAN][$];
  logic [14:0] noise_state[NUM_CHAN];

  function automatic void code_prepare(int ch, int len, int sl, int j0, longint start_chip);
    logic [13:0] g1;
    logic [13:0] g2;
    code_len[ch] = len;
    sec_len[ch] = sl;
    sec_start[ch] = j0;
    prim[ch].delete();
    g1 = cfg[ch].init1;
    g2 = cfg[ch].init2;
    for (int x = 0; x < len; x++) begin
      if (cfg[ch].mode) begin
        prim[ch].push_back(cram[(cfg[ch].mem_base+x/32)%CRAM_WORDS][x%32]);
      end else begin
        prim[ch].push_back((^(g1 & cfg[ch].out1)) ^ (^(g2 & cfg[ch].out2)));
        g1 = {g1[12:0], ^(g1 & cfg[ch].fb1)};
        g2 = {g2[12:0], ^(g2 & cfg[ch].fb2)};
        if (cfg[ch].short_cycle != 0 && (x + 1) % cfg[ch].short_cycle == 0) begin
          g1 = cfg[ch].init1;
        end
      end
    end
    noise[ch].delete();
    noise_state[ch] = 15'h7FFF ^ 15'(ch);
    noise_base[ch] = start_chip - 3;
  endfunction

  function automatic bit sec_bit(int ch, int j);
    if (!cfg[ch].sec_en) return 1'b0;
    return cram[(cfg[ch].sec_base+j/32)%CRAM_WORDS][j%32];
  endfunction

  // Composite chip for the chip count since code phase 0 of the start period
  function automatic bit chip_at(int ch, longint i);
    longint q;
    longint x;
    longint sj;
    q = i >= 0 ? i / code_len[ch] : -((-i + code_len[ch] - 1) / code_len[ch]);
    x = i - q * code_len[ch];
    sj = (sec_start[ch] + q) % sec_len[ch];
    if (sj < 0) sj += sec_len[ch];
    return prim[ch][x] ^ sec_bit(ch, int'(sj));
  endfunction

  function automatic bit noise_at(int ch, longint i);
    longint k;
    k = i - noise_base[ch];
    if (k < 0) return 1'b0;
    while (noise[ch].size() <= k) begin
      noise[ch].push_back(noise_state[ch][14]);
      noise_state[ch] = {noise_state[ch][13:0], noise_state[ch][14] ^ noise_state[ch][13]};
    end
    return noise[ch][k];
  endfunction

  // RING
  // Words are drawn once from a seeded generator and kept, so the model and the ring agree.
  logic [63:0] rng_state;
  logic [WORD_W-1:0] ring_words[2][longint];
  bit ring_bad[2][longint];

  typedef struct {
    bit          on;
    int          ch;  // code settings taken from this channel
    longint      start;  // sample where the code phase is code0
    logic [45:0] code0;
    logic [31:0] code_rate;
    logic [31:0] carr0;
    logic [31:0] carr_rate;
    longint      bit_edge;  // data sign flips here
    real         amp;
    real         sigma;
  } signal_s;

  signal_s sig[2];

  function automatic logic [63:0] rng_next();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state;
  endfunction

  function automatic real rng_gauss();
    real u1;
    real u2;
    u1 = (real'(rng_next() >> 11) + 1.0) / 9007199254740993.0;
    u2 = real'(rng_next() >> 11) / 9007199254740992.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  function automatic logic [3:0] quant4(real value);
    int q;
    q = $rtoi(value >= 0.0 ? value + 0.5 : value - 0.5);
    if (q > 7) q = 7;
    if (q < -8) q = -8;
    return 4'(q);
  endfunction

  function automatic logic [WORD_W-1:0] ring_word(int stream, longint w);
    logic [WORD_W-1:0] word;
    if (ring_words[stream].exists(w)) return ring_words[stream][w];
    for (int lane = 0; lane < LANES; lane++) begin
      longint n;
      n = 16 * w + lane;
      if (sig[stream].on && n >= sig[stream].start) begin
        logic [63:0] p;
        logic [31:0] c;
        longint chip;
        real sign;
        real angle;
        int sc;
        sc = sig[stream].ch;
        p = 64'(sig[stream].code0) + 64'(n - sig[stream].start) * 64'(sig[stream].code_rate);
        chip = longint'(p >> 32);
        c = sig[stream].carr0 + 32'(longint'(n - sig[stream].start) * longint'(sig[stream].carr_rate));
        sign = chip_at(sc, chip) ? -1.0 : 1.0;
        if (n >= sig[stream].bit_edge) sign = -sign;
        angle = 6.283185307179586 * real'(c) / 4294967296.0;
        word[8*lane+:4] = quant4(sig[stream].amp * sign * $cos(angle) +
                                 sig[stream].sigma * rng_gauss());
        word[8*lane+4+:4] = quant4(sig[stream].amp * sign * $sin(angle) +
                                   sig[stream].sigma * rng_gauss());
      end else begin
        word[8*lane+:8] = 8'(rng_next());
      end
    end
    ring_words[stream][w] = word;
    return word;
  endfunction

  ring_rsp_t ring_pipe[BUF_RD_LAT];

  always @(posedge clk) begin
    ring_pipe[0].vld  <= ring_rd.vld;
    ring_pipe[0].ok   <= !(ring_rd.vld && ring_bad[ring_rd.stream].exists(longint'(ring_rd.word)));
    ring_pipe[0].data <= ring_rd.vld ? ring_word(int'(ring_rd.stream), longint'(ring_rd.word)) : '0;
    for (int i = 1; i < BUF_RD_LAT; i++) ring_pipe[i] <= ring_pipe[i-1];
  end

  assign ring_rsp = ring_pipe[BUF_RD_LAT-1];

  // CODE GENERATOR
  chan_evt_t code_retire;
  logic      prime_vld;
  prime_t    prime;
  logic      prime_ready;
  chan_evt_t prime_done;
  reg_req_t  reg_req;
  reg_rsp_t  reg_rsp;

  // Behavioural taps from the window anchor. They drive the correlator when it runs alone,
  // and otherwise check the code generator on every active lane.
  longint anchor[NUM_CHAN];
  code_taps_t ref_pipe[CODE_LAT];
  logic [LANES-1:0] act_pipe[CODE_LAT];
  logic [LANES-1:0] act_q[$];
  int tap_errors;

  always @(posedge clk) begin
    code_taps_t t;
    logic [LANES-1:0] a;
    t = '0;
    a = '0;
    if (rst_n && code_req.vld) begin
      int ch;
      ch = int'(code_req.chan);
      a = act_q.pop_front();
      for (int lane = 0; lane < LANES; lane++) begin
        for (int k = -2; k <= 2; k++) begin
          longint pos;
          pos = longint'(code_req.ofs[lane]) + k * cfg[ch].spacing;
          t[lane][k+2] = chip_at(ch, anchor[ch] + (pos >> 15)) ^ (cfg[ch].boc_en & pos[14]);
        end
        t[lane][TAP_N] = noise_at(ch, anchor[ch] + longint'(code_req.ofs[lane] >> 15));
      end
      anchor[ch] += longint'(code_req.advance);
    end
    ref_pipe[0] <= t;
    act_pipe[0] <= a;
    for (int i = 1; i < CODE_LAT; i++) begin
      ref_pipe[i] <= ref_pipe[i-1];
      act_pipe[i] <= rst_n ? act_pipe[i-1] : '0;
    end
    if (rst_n && prime_vld && prime_ready) begin
      anchor[prime.chan] = longint'(prime.code_int) - 3;
    end
  end

`ifdef TB_CODE_STANDIN
  assign taps        = ref_pipe[CODE_LAT-1];
  assign code_retire = corr_retire;
  assign prime_ready = 1'b1;

  always @(posedge clk) reg_rsp <= '{vld: reg_req.vld, rdata: '0};

  always @(posedge clk) begin
    prime_done <= '0;
    if (prime_vld) prime_done <= '{vld: 1'b1, chan: prime.chan};
  end
`else
  logic [NUM_CHAN-1:0] owner;
  chan_evt_t cfg_ignored;
  logic acq_ready;
  logic acq_rvld;
  logic [31:0] acq_rdata;
  logic cram_wr_vld;
  logic [CRAM_AW-1:0] cram_wr_addr;

  chb_code u_code (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_reg         (reg_req),
      .o_reg         (reg_rsp),
      .i_chan_idle   ('1),
      .i_has_loop    (1'b0),
      .o_owner       (owner),
      .o_cfg_ignored (cfg_ignored),
      .i_pf          (pf),
      .i_prime_vld   (prime_vld),
      .i_prime       (prime),
      .o_prime_ready (prime_ready),
      .o_prime_done  (prime_done),
      .i_req         (code_req),
      .o_taps        (taps),
      .o_retire      (code_retire),
      .i_acq_vld     (1'b0),
      .i_acq_addr    ('0),
      .o_acq_ready   (acq_ready),
      .o_acq_rvld    (acq_rvld),
      .o_acq_rdata   (acq_rdata),
      .o_cram_wr_vld (cram_wr_vld),
      .o_cram_wr_addr(cram_wr_addr),
      .i_ss_chan     ('0),
      .o_ss_sec_base (),
      .i_ss_vld      (1'b0),
      .i_ss_addr     ('0),
      .o_ss_gnt      (),
      .o_ss_rvld     (),
      .o_ss_rdata    ()
  );

  always @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (rst_n && act_pipe[CODE_LAT-1][lane] && taps[lane] != ref_pipe[CODE_LAT-1][lane]) begin
        tap_errors++;
        if (tap_errors <= 10) begin
          $display("ERROR: taps of lane %0d at cycle %0d: got %b, expected %b", lane, cycle,
                   taps[lane], ref_pipe[CODE_LAT-1][lane]);
        end
      end
    end
  end
`endif

  task automatic reg_write(logic [AXIL_AW-1:0] addr, logic [31:0] data);
    reg_req <= '{vld: 1'b1, we: 1'b1, addr: addr, wdata: data};
    @(posedge clk);
    reg_req <= '0;
    while (!reg_rsp.vld) @(posedge clk);
  endtask

  task automatic code_configure(int ch);
    logic [AXIL_AW-1:0] base;
    base = REG_CH_BASE + AXIL_AW'(ch << CH_STRIDE_LOG2);
    reg_write(base + CH_CFG_OFS, {2'b0, 14'(cfg[ch].short_cycle), 13'b0, cfg[ch].boc_en,
                                  cfg[ch].sec_en, cfg[ch].mode});
    reg_write(base + CH_G1_OFS, {2'b0, cfg[ch].init1, 2'b0, cfg[ch].fb1});
    reg_write(base + CH_G2_OFS, {2'b0, cfg[ch].init2, 2'b0, cfg[ch].fb2});
    reg_write(base + CH_GOUT_OFS, {2'b0, cfg[ch].out2, 2'b0, cfg[ch].out1});
    reg_write(base + CH_MEM_OFS, 32'(cfg[ch].mem_base));
    reg_write(base + CH_SEC_OFS, 32'(cfg[ch].sec_base));
    reg_write(base + CH_SPACING_OFS, 32'(cfg[ch].spacing));
  endtask

  task automatic cram_write(int addr, logic [31:0] data);
    cram[addr] = data;
    reg_write(REG_CRAM_BASE + AXIL_AW'(addr << 2), data);
  endtask

  // REFERENCE MODEL
  // One sample at a time from the channel rules of the specification.
  typedef struct {
    bit          active;
    logic [63:0] carr;
    logic [45:0] code;
    logic [31:0] carr_rate;
    logic [31:0] code_rate;
    logic [31:0] kcnt;
    int          sec_idx;
    int          int_len;
    int          epoch_cnt;
    bit          epoch_pend;
    bit          first;
    bit          restarted;
    int          seq;
    gen_t        gen;
    stream_t     stream;
    int          acc[2*NUM_TAPS];
  } model_s;

  model_s m[NUM_CHAN];
  dump_t exp_dump[$];
  latch_t exp_latch[$];
  int exp_overrun[$];
  int dumps_seen;
  int overruns_seen;
  bit saw_negative;
  int latches_seen;
  int invalid_latches_seen;
  bit run_lost[NUM_CHAN];  // an overrun has ended the channel's current run
  int errors;

  // Lane coverage of the directed cases
  bit cov_start[LANES];
  bit cov_stop[LANES];
  bit cov_upd[LANES];
  bit cov_latch[LANES];
  bit cov_epoch[LANES];
  bit cov_all_one;

  function automatic void model_block(blk_t b, bit ok);
    int ch;
    bit any_act;
    bit a;
    int events;
    logic [LANES-1:0] act_mask;
    ch = int'(b.chan);

    // Overwritten word: a stop at lane 0 if the channel would process any lane
    a = m[ch].active;
    any_act = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (b.start_vld && b.start_lane == lane) a = 1'b1;
      if (b.stop_vld && b.stop_lane == lane) a = 1'b0;
      any_act |= a;
    end
    // A latch in a lost block or after it in the same run comes back marked invalid.
    if (b.first) run_lost[ch] = 1'b0;
    if (!ok && any_act) run_lost[ch] = 1'b1;
    if (b.latch_vld && run_lost[ch]) begin
      latch_t l;
      l = '0;
      l.slot = b.latch_slot;
      l.chan = chan_t'(ch);
      exp_latch.push_back(l);
    end
    if (!ok) begin
      if (any_act) exp_overrun.push_back(ch);
      m[ch].active = 1'b0;
      act_q.push_back('0);
      return;
    end
    act_mask = '0;

    events = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      longint n;
      logic [WORD_W-1:0] word;
      logic signed [3:0] qi;
      logic signed [3:0] qq;
      int cosv;
      int sinv;
      int wi;
      int wq;
      longint p_chips;
      n = 16 * longint'(b.word) + lane;

      if (b.start_vld && b.start_lane == lane) begin
        m[ch].active = 1'b1;
        m[ch].carr = {32'b0, b.start.carr_phase};
        m[ch].code = b.start.code_phase;
        m[ch].carr_rate = b.start.carr_rate;
        m[ch].code_rate = b.start.code_rate;
        m[ch].kcnt = 0;
        m[ch].sec_idx = int'(b.start.sec_idx);
        m[ch].int_len = int'(b.start.int_len);
        m[ch].epoch_cnt = 0;
        m[ch].epoch_pend = 1'b0;
        m[ch].first = 1'b1;
        m[ch].restarted = 1'b0;
        m[ch].seq = 0;
        m[ch].gen = b.start.gen;
        m[ch].stream = b.start.stream;
        for (int s = 0; s < 2 * NUM_TAPS; s++) m[ch].acc[s] = 0;
        code_prepare(ch, int'(b.start.code_len), int'(b.start.sec_len_m1) + 1,
                     int'(b.start.sec_idx), longint'(b.start.code_phase >> 32));
        cov_start[lane] = 1'b1;
        events++;
      end
      if (b.stop_vld && b.stop_lane == lane) begin
        if (m[ch].active) begin
          cov_stop[lane] = 1'b1;
          events++;
        end
        m[ch].active = 1'b0;
      end
      if (!m[ch].active) continue;
      act_mask[lane] = 1'b1;

      for (int u = 0; u < 2; u++) begin
        if (b.upd_vld[u] && b.upd_lane[u] == lane) begin
          m[ch].carr_rate = b.upd[u].carr_rate;
          m[ch].code_rate = b.upd[u].code_rate;
          cov_upd[lane] = 1'b1;
          events++;
        end
      end

      if (m[ch].epoch_pend) begin
        m[ch].epoch_pend = 1'b0;
        m[ch].kcnt++;
        m[ch].sec_idx = (m[ch].sec_idx + 1) % sec_len[ch];
        m[ch].epoch_cnt++;
        cov_epoch[lane] = 1'b1;
        events++;
        if (m[ch].epoch_cnt >= m[ch].int_len) begin
          dump_t d;
          d.head.chan = chan_t'(ch);
          d.head.gen = m[ch].gen;
          d.head.first = m[ch].first;
          d.head.restarted = m[ch].restarted;
          d.head.stream = m[ch].stream;
          d.head.epoch_idx = sidx_t'(n);
          d.head.seq = SEQ_W'(m[ch].seq);
          d.head.kcnt = m[ch].kcnt;
          d.head.sec_idx = SEC_W'(m[ch].sec_idx);
          d.head.int_len = INT_LEN_W'(m[ch].int_len);
          d.head.carr_rate = m[ch].carr_rate;
          d.head.code_rate = m[ch].code_rate;
          for (int s = 0; s < 2 * NUM_TAPS; s++) d.acc[s] = ACC_W'(m[ch].acc[s]);
          exp_dump.push_back(d);
          for (int s = 0; s < 2 * NUM_TAPS; s++) m[ch].acc[s] = 0;
          m[ch].epoch_cnt = 0;
          m[ch].first = 1'b0;
          m[ch].restarted = 1'b0;
          m[ch].seq++;
        end
      end

      for (int u = 0; u < 2; u++) begin
        if (b.upd_vld[u] && b.upd_lane[u] == lane) begin
          if (b.upd[u].set_int) m[ch].int_len = int'(b.upd[u].int_len);
          if (b.upd[u].restart) begin
            for (int s = 0; s < 2 * NUM_TAPS; s++) m[ch].acc[s] = 0;
            m[ch].epoch_cnt = 0;
            m[ch].restarted = 1'b1;
          end
        end
      end

      if (b.latch_vld && b.latch_lane == lane) begin
        latch_t l;
        l.valid = 1'b1;
        l.slot = b.latch_slot;
        l.chan = chan_t'(ch);
        l.stream = m[ch].stream;
        l.gen = m[ch].gen;
        l.code_phase = m[ch].code;
        l.kcnt = m[ch].kcnt;
        l.sec_idx = SEC_W'(m[ch].sec_idx);
        l.carr_cycles = m[ch].carr[63:32];
        l.carr_frac = m[ch].carr[31:0];
        exp_latch.push_back(l);
        cov_latch[lane] = 1'b1;
        events++;
      end

      // Wipe-off and taps
      word = ring_word(int'(b.stream), longint'(b.word));
      qi = word[8*lane+:4];
      qq = word[8*lane+4+:4];
      cosv = int'(carr_cos(m[ch].carr[31:29]));
      sinv = int'(carr_sin(m[ch].carr[31:29]));
      wi = int'(qi) * cosv + int'(qq) * sinv;
      wq = int'(qq) * cosv - int'(qi) * sinv;
      p_chips = longint'(m[ch].kcnt) * code_len[ch] * 32768 + longint'(m[ch].code >> 17);
      for (int k = -2; k <= 2; k++) begin
        longint t;
        bit r;
        t = p_chips + k * cfg[ch].spacing;
        r = chip_at(ch, t >>> 15) ^ (cfg[ch].boc_en & t[14]);
        m[ch].acc[2*(k+2)] += r ? -wi : wi;
        m[ch].acc[2*(k+2)+1] += r ? -wq : wq;
      end
      begin
        bit r;
        r = noise_at(ch, p_chips >>> 15);
        m[ch].acc[2*TAP_N] += r ? -wi : wi;
        m[ch].acc[2*TAP_N+1] += r ? -wq : wq;
      end

      // Next sample
      m[ch].carr = m[ch].carr + {{32{m[ch].carr_rate[31]}}, m[ch].carr_rate};
      begin
        logic [47:0] next;
        next = 48'(m[ch].code) + 48'(m[ch].code_rate);
        if (next >= {2'b0, 14'(code_len[ch]), 32'b0}) begin
          next -= {2'b0, 14'(code_len[ch]), 32'b0};
          m[ch].epoch_pend = 1'b1;
        end
        m[ch].code = next[45:0];
      end
    end
    if (events >= 6) cov_all_one = 1'b1;
    act_q.push_back(act_mask);
  endfunction

  // CHECKERS
  function automatic void show_dump(string tag, dump_t d);
    $display("  %s ch %0d gen %0d first %0d restarted %0d stream %0d epoch %0d seq %0d K %0d j %0d N %0d rc %h rp %h",
             tag, d.head.chan, d.head.gen, d.head.first, d.head.restarted, d.head.stream, d.head.epoch_idx, d.head.seq, d.head.kcnt,
             d.head.sec_idx, d.head.int_len, d.head.carr_rate, d.head.code_rate);
    $display("    acc %0d %0d | %0d %0d | %0d %0d | %0d %0d | %0d %0d | %0d %0d",
             $signed(d.acc[0]), $signed(d.acc[1]), $signed(d.acc[2]), $signed(d.acc[3]),
             $signed(d.acc[4]), $signed(d.acc[5]), $signed(d.acc[6]), $signed(d.acc[7]),
             $signed(d.acc[8]), $signed(d.acc[9]), $signed(d.acc[10]), $signed(d.acc[11]));
  endfunction

  dump_t got_dumps[$];

  always @(posedge clk) begin
    if (rst_n && dump_vld) begin
      dumps_seen++;
      got_dumps.push_back(dump);
      if (exp_dump.size() == 0) begin
        $display("ERROR: unexpected dump");
        show_dump("got", dump);
        errors++;
      end else begin
        dump_t e;
        e = exp_dump.pop_front();
        if (dump !== e) begin
          $display("ERROR: dump mismatch at cycle %0d", cycle);
          show_dump("got", dump);
          show_dump("exp", e);
          errors++;
        end
      end
      if (!dump_evt.vld || dump_evt.chan != dump.head.chan || dump_evt.gen != dump.head.gen ||
          dump_evt.epoch_idx != dump.head.epoch_idx) begin
        $display("ERROR: dump event does not match the dump");
        errors++;
      end
    end else if (rst_n && dump_evt.vld) begin
      $display("ERROR: dump event without a dump");
      errors++;
    end
    if (rst_n && latch_vld) begin
      latches_seen++;
      if (latch.carr_cycles[31]) saw_negative = 1'b1;
      if (exp_latch.size() == 0) begin
        $display("ERROR: unexpected latch for channel %0d", latch.chan);
        errors++;
      end else begin
        latch_t e;
        e = exp_latch.pop_front();
        if (!latch.valid) invalid_latches_seen++;
        if (!e.valid && latch.valid === 1'b0 && latch.slot === e.slot && latch.chan === e.chan) begin
          // the fields of an invalid latch are not defined
        end else if (latch !== e) begin
          $display("ERROR: latch mismatch: got v %0d ch %0d p %h K %0d j %0d c %h.%h, exp v %0d ch %0d p %h K %0d j %0d c %h.%h",
                 latch.valid, latch.chan, latch.code_phase, latch.kcnt, latch.sec_idx, latch.carr_cycles,
                 latch.carr_frac, e.valid, e.chan, e.code_phase, e.kcnt, e.sec_idx, e.carr_cycles,
                 e.carr_frac);
          errors++;
        end
      end
    end
    if (rst_n && overrun.vld) begin
      if (exp_overrun.size() == 0 || exp_overrun[0] != int'(overrun.chan)) begin
        $display("ERROR: unexpected overrun for channel %0d", overrun.chan);
        errors++;
      end else begin
        void'(exp_overrun.pop_front());
        overruns_seen++;
      end
    end
  end

  // SCHEDULER STAND-IN
  // Runs are prefetched one at a time, after the previous run's first block and once the
  // channel has retired in both units.
  typedef struct {
    int     ch;
    longint word;
    int     blocks;
    int     gap;  // idle cycles before the first block
  } run_s;

  typedef struct {
    bit     start_vld;
    start_t start;
    bit     stop_vld;
    upd_t   upd[$];
    bit     latch_vld;
    bit     latch_slot;
  } lane_ev_s;

  lane_ev_s ev[NUM_CHAN][longint];  // by sample index
  run_s runs[$];
  int inflight[NUM_CHAN];
  int retire_corr[NUM_CHAN];
  int retire_code[NUM_CHAN];
  longint pf_cycle;
  bit pf_waiting;
  run_s pf_run;
  bit busy;
  run_s cur_run;
  int cur_left;
  longint cur_word;
  int idle_left;
  bit primed[NUM_CHAN];
  bit prime_wait;

  always @(posedge clk) begin
    if (rst_n && corr_retire.vld) retire_corr[corr_retire.chan]++;
    if (rst_n && code_retire.vld) retire_code[code_retire.chan]++;
    if (rst_n && prime_done.vld) primed[prime_done.chan] = 1'b1;
  end

  function automatic bit run_has_start(run_s r, output start_t st);
    for (longint n = 16 * r.word; n < 16 * (r.word + r.blocks); n++) begin
      if (ev[r.ch].exists(n) && ev[r.ch][n].start_vld) begin
        st = ev[r.ch][n].start;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic blk_t make_block(int ch, longint w, bit first, bit last);
    blk_t b;
    int nu;
    b = '0;
    b.vld = 1'b1;
    b.first = first;
    b.last = last;
    b.chan = chan_t'(ch);
    b.word = widx_t'(w);
    nu = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      longint n;
      n = 16 * w + lane;
      if (!ev[ch].exists(n)) continue;
      if (ev[ch][n].start_vld) begin
        b.start_vld = 1'b1;
        b.start_lane = lane_t'(lane);
        b.start = ev[ch][n].start;
      end
      if (ev[ch][n].stop_vld) begin
        b.stop_vld = 1'b1;
        b.stop_lane = lane_t'(lane);
      end
      foreach (ev[ch][n].upd[u]) begin
        if (nu > 1) $fatal(1, "more than two updates in a block");
        b.upd_vld[nu] = 1'b1;
        b.upd_lane[nu] = lane_t'(lane);
        b.upd[nu] = ev[ch][n].upd[u];
        nu++;
      end
      if (ev[ch][n].latch_vld) begin
        b.latch_vld = 1'b1;
        b.latch_lane = lane_t'(lane);
        b.latch_slot = ev[ch][n].latch_slot;
      end
    end
    return b;
  endfunction

  int stream_of[NUM_CHAN];

  always @(posedge clk) begin
    blk_t b;
    start_t st;
    b = '0;
    pf <= '0;
    if (!(prime_vld && !prime_ready)) prime_vld <= 1'b0;
    if (!rst_n) begin
      busy = 1'b0;
      pf_waiting = 1'b0;
      idle_left = 0;
      prime_wait = 1'b0;
    end else begin
      // Block issue
      if (busy) begin
        if (idle_left > 0) begin
          idle_left--;
        end else begin
          b = make_block(cur_run.ch, cur_word, cur_left == cur_run.blocks, cur_left == 1);
          cur_word++;
          cur_left--;
          if (cur_left == 0) busy = 1'b0;
        end
      end else if (pf_waiting && cycle >= pf_cycle + PF_LEAD) begin
        cur_run = pf_run;
        cur_word = pf_run.word;
        cur_left = pf_run.blocks;
        busy = 1'b1;
        pf_waiting = 1'b0;
        idle_left = pf_run.gap;
        if (idle_left == 0) begin
          b = make_block(cur_run.ch, cur_word, 1'b1, cur_left == 1);
          cur_word++;
          cur_left--;
          if (cur_left == 0) busy = 1'b0;
        end
      end
      if (b.vld) begin
        b.stream = stream_t'(stream_of[int'(b.chan)]);
        if (b.start_vld) begin
          stream_of[int'(b.chan)] = int'(b.start.stream);
          b.stream = b.start.stream;
        end
        model_block(b, !ring_bad[b.stream].exists(longint'(b.word)));
      end else begin
        // An idle cycle carries junk in every field but vld
        logic [(($bits(blk_t) + 31) / 32) * 32 - 1:0] junk;
        for (int i = 0; i < $bits(junk); i += 32) junk[i+:32] = $urandom();
        b = blk_t'(junk[$bits(blk_t)-1:0]);
        b.vld = 1'b0;
      end
      blk <= b;

      // Prime and prefetch of the next run, once the previous one has issued its first block
      if (!pf_waiting && !(busy && cur_left == cur_run.blocks) && runs.size() != 0 &&
          inflight[runs[0].ch] == retire_corr[runs[0].ch] &&
          inflight[runs[0].ch] == retire_code[runs[0].ch]) begin
        if (run_has_start(runs[0], st) && !primed[runs[0].ch]) begin
          if (!prime_wait) begin
            prime_vld <= 1'b1;
            prime <= '{chan: chan_t'(runs[0].ch), code_int: st.code_phase[45:32],
                       code_len: st.code_len, sec_len_m1: st.sec_len_m1, sec_idx: st.sec_idx};
            prime_wait = 1'b1;
          end
        end else begin
          pf <= '{vld: 1'b1, chan: chan_t'(runs[0].ch)};
          pf_run = runs.pop_front();
          pf_waiting = 1'b1;
          pf_cycle = cycle;
          inflight[pf_run.ch]++;
          primed[pf_run.ch] = 1'b0;
          prime_wait = 1'b0;
        end
      end
    end
  end

  // SCENARIO HELPERS
  function automatic lane_ev_s ev_get(int ch, longint n);
    lane_ev_s e;
    if (ev[ch].exists(n)) return ev[ch][n];
    e.start_vld = 0;
    e.stop_vld = 0;
    e.latch_vld = 0;
    e.upd.delete();
    return e;
  endfunction

  function automatic void cmd_start(int ch, longint n, logic [31:0] carr_phase, logic [31:0] carr_rate,
                                    logic [45:0] code_phase, logic [31:0] code_rate, int len,
                                    int sl, int j0, int int_len, int gen, int stream);
    lane_ev_s e;
    e = ev_get(ch, n);
    e.start_vld = 1'b1;
    e.start = '{carr_phase: carr_phase, carr_rate: carr_rate, code_phase: code_phase,
                code_rate: code_rate, code_len: 14'(len), sec_len_m1: 10'(sl - 1),
                sec_idx: 10'(j0), int_len: 5'(int_len), gen: 4'(gen), stream: stream_t'(stream)};
    ev[ch][n] = e;
  endfunction

  function automatic void cmd_stop(int ch, longint n);
    lane_ev_s e;
    e = ev_get(ch, n);
    e.stop_vld = 1'b1;
    ev[ch][n] = e;
  endfunction

  function automatic void cmd_update(int ch, longint n, logic [31:0] carr_rate,
                                     logic [31:0] code_rate, bit set_int, bit restart,
                                     int int_len);
    lane_ev_s e;
    e = ev_get(ch, n);
    e.upd.push_back('{carr_rate: carr_rate, code_rate: code_rate, set_int: set_int,
                      restart: restart, int_len: 5'(int_len)});
    ev[ch][n] = e;
  endfunction

  function automatic void cmd_latch(int ch, longint n, bit slot);
    lane_ev_s e;
    e = ev_get(ch, n);
    e.latch_vld = 1'b1;
    e.latch_slot = slot;
    ev[ch][n] = e;
  endfunction

  function automatic void add_run(int ch, longint word, int blocks, int gap);
    runs.push_back('{ch: ch, word: word, blocks: blocks, gap: gap});
  endfunction

  // Runs of random length covering words [w0, w1) of a channel
  function automatic void add_runs(int ch, longint w0, longint w1, int max_len);
    longint w;
    w = w0;
    while (w < w1) begin
      int len;
      len = 1 + int'(rng_next() % 64'(max_len));
      if (w + len > w1) len = int'(w1 - w);
      add_run(ch, w, len, 0);
      w += len;
    end
  endfunction

  // Runs of several channels interleaved, each channel in word order
  function automatic void add_mixed_runs(int chans[$], longint w0, longint w1, int max_len);
    longint next[int];
    int left;
    foreach (chans[i]) next[chans[i]] = w0;
    left = chans.size();
    while (left > 0) begin
      int ch;
      int len;
      int pick;
      pick = int'(rng_next() % 64'(chans.size()));
      ch = chans[pick];
      if (next[ch] >= w1) continue;
      len = 1 + int'(rng_next() % 64'(max_len));
      if (next[ch] + len > w1) len = int'(w1 - next[ch]);
      add_run(ch, next[ch], len, int'(rng_next() % 4) == 0 ? int'(rng_next() % 3) : 0);
      next[ch] += len;
      if (next[ch] >= w1) left--;
    end
  endfunction

  // Code phase that reaches the end of the period exactly at sample start + ahead
  function automatic logic [45:0] phase_for_epoch(int len, logic [31:0] rate, int ahead);
    return 46'({14'(len), 32'b0}) - 46'(longint'(ahead) * longint'(rate)) + 46'(rate / 3);
  endfunction

  function automatic void gold_prn(int ch, int prn_a, int prn_b, int spacing, bit boc);
    cfg[ch].mode = 1'b0;
    cfg[ch].sec_en = 1'b0;
    cfg[ch].boc_en = boc;
    cfg[ch].fb1 = 14'h204;
    cfg[ch].init1 = 14'h3FF;
    cfg[ch].out1 = 14'h200;
    cfg[ch].fb2 = 14'h3A6;
    cfg[ch].init2 = 14'h3FF;
    cfg[ch].out2 = (14'd1 << (prn_a - 1)) | (14'd1 << (prn_b - 1));
    cfg[ch].mem_base = 0;
    cfg[ch].sec_base = 0;
    cfg[ch].spacing = spacing;
    cfg[ch].short_cycle = 0;
  endfunction

  function automatic void mem_code(int ch, int base, int sec_base, bit sec_en, bit boc, int spacing);
    cfg[ch].mode = 1'b1;
    cfg[ch].sec_en = sec_en;
    cfg[ch].boc_en = boc;
    cfg[ch].fb1 = 14'h204;
    cfg[ch].init1 = 14'h3FF;
    cfg[ch].out1 = 14'h200;
    cfg[ch].fb2 = 14'h3A6;
    cfg[ch].init2 = 14'h3FF;
    cfg[ch].out2 = 14'h22;
    cfg[ch].mem_base = base;
    cfg[ch].sec_base = sec_base;
    cfg[ch].spacing = spacing;
    cfg[ch].short_cycle = 0;
  endfunction

  // CASES
  string case_name;

  // +seed=N moves every case off its named seed.
  longint seed_shift = 0;

  task automatic reset_all(logic [63:0] seed);
    rst_n <= 1'b0;
    rng_state = seed ^ (64'(seed_shift) * 64'h9E37_79B9_7F4A_7C15);
    for (int ch = 0; ch < NUM_CHAN; ch++) begin
      ev[ch].delete();
      m[ch].active = 1'b0;
      inflight[ch] = 0;
      retire_corr[ch] = 0;
      retire_code[ch] = 0;
      primed[ch] = 1'b0;
      stream_of[ch] = 0;
      gold_prn(ch, 2, 6, 16384, 1'b0);
    end
    for (int s = 0; s < 2; s++) begin
      ring_words[s].delete();
      ring_bad[s].delete();
      sig[s].on = 1'b0;
    end
    runs.delete();
    act_q.delete();
    exp_dump.delete();
    exp_latch.delete();
    exp_overrun.delete();
    got_dumps.delete();
    dumps_seen = 0;
    latches_seen = 0;
    invalid_latches_seen = 0;
    overruns_seen = 0;
    for (int ch = 0; ch < NUM_CHAN; ch++) run_lost[ch] = 1'b0;
    reg_req <= '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic configure(int chans[$]);
    foreach (chans[i]) code_configure(chans[i]);
  endtask

  task automatic fill_cram();
    for (int a = 0; a < 512; a++) cram_write(a, 32'(rng_next()));
  endtask

  task automatic finish_case(int min_dumps);
    while (runs.size() != 0 || busy || pf_waiting) @(posedge clk);
    repeat (CORR_PIPE_MAX + 40) @(posedge clk);
    if (exp_dump.size() != 0 || exp_latch.size() != 0 || exp_overrun.size() != 0) begin
      $display("ERROR: %s: %0d dumps, %0d latches and %0d overruns expected but not seen", case_name,
             exp_dump.size(), exp_latch.size(), exp_overrun.size());
      if (exp_dump.size() != 0) show_dump("missing", exp_dump[0]);
      errors++;
    end
    if (dumps_seen < min_dumps) begin
      $display("ERROR: %s: only %0d dumps", case_name, dumps_seen);
      errors++;
    end
    $display("%s: %0d dumps, %0d latches, %0d overruns, %0d errors and %0d tap errors so far",
             case_name, dumps_seen, latches_seen, overruns_seen, errors, tap_errors);
  endtask

  // Every event type on every lane
  task automatic case_lanes();
    int chans[$];
    case_name = "lanes";
    reset_all(64'h1a2e5_0001);
    for (int lane = 0; lane < LANES; lane++) begin
      int ch;
      longint s;
      logic [31:0] rate;
      ch = lane;
      chans.push_back(ch);
      rate = 32'h0800_0000 + 32'(lane) * 32'h0011_0000;  // about 1/32 chip per sample
      gold_prn(ch, 2 + lane % 8, 6 + lane % 4, 16384, 1'b0);
      s = 16 * 40 + lane;
      cmd_start(ch, s, 32'(rng_next()), 32'h0100_0000 + 32'(lane << 20),
                phase_for_epoch(1023, rate, 16 * 3 + 2 * lane - lane), rate, 1023, 1, 0, 1,
                lane, 0);
      cmd_update(ch, 16 * 60 + (lane + 5) % 16, 32'hFF00_0000, rate + 32'h100, 1'b0, 1'b0, 1);
      cmd_latch(ch, 16 * 70 + lane, lane[0]);
      cmd_update(ch, 16 * 90 + lane, 32'h0000_1000, rate, 1'b1, 1'b1, 2);
      cmd_latch(ch, 16 * 200 + (lane * 7) % 16, 1'b1);
      cmd_stop(ch, 16 * 1200 + lane);
    end
    configure(chans);
    add_mixed_runs(chans, 40, 1201, 24);
    finish_case(16);
    for (int lane = 0; lane < LANES; lane++) begin
      if (!(cov_start[lane] && cov_stop[lane] && cov_upd[lane] && cov_latch[lane])) begin
        $display("ERROR: lanes: lane %0d missed an event (start %0d stop %0d update %0d latch %0d)",
               lane, cov_start[lane], cov_stop[lane], cov_upd[lane], cov_latch[lane]);
        errors++;
      end
    end
  endtask

  // Epoch on every lane, with a one-millisecond integration
  task automatic case_epochs();
    int chans[$];
    case_name = "epoch_lanes";
    reset_all(64'h1a2e5_0002);
    for (int lane = 0; lane < LANES; lane++) begin
      int ch;
      logic [31:0] rate;
      ch = 20 + lane;
      chans.push_back(ch);
      rate = 32'h0400_0000;
      mem_code(ch, 16 * lane, 0, 1'b0, 1'b0, 16384);
      // Period of 64 chips at 1/64 chip per sample is 4096 samples, so epochs keep their lane.
      cmd_start(ch, 16 * 8, 32'(rng_next()), 32'(rng_next()), phase_for_epoch(64, rate, 16 * 4 + lane), rate,
                64, 3, 1, 1, lane, lane % 2);
      cmd_latch(ch, 16 * 8 + 16 * 4 + lane, 1'b0);
      cmd_stop(ch, 16 * 8 + 16 * 900);
    end
    fill_cram();
    configure(chans);
    add_mixed_runs(chans, 8, 8 + 901, 40);
    finish_case(16);
    for (int lane = 0; lane < LANES; lane++) begin
      if (!cov_epoch[lane]) begin
        $display("ERROR: epoch_lanes: no epoch on lane %0d", lane);
        errors++;
      end
    end
  endtask

  // Start, two updates, an epoch, a latch and a stop in one block
  task automatic case_all_in_one();
    int chans[$];
    run_s pending[$];
    case_name = "all_in_one";
    reset_all(64'h1a2e5_0003);
    for (int v = 0; v < 8; v++) begin
      int ch;
      longint base;
      int s;
      int u0;
      int e;
      int u1;
      int l;
      int t;
      logic [31:0] rate;
      ch = 40 + v;
      chans.push_back(ch);
      rate = 32'h1000_0000 + 32'(v) * 32'h0100_0000;
      base = 16 * 30;
      case (v)
        0: begin s = 0; u0 = 2; e = 4; u1 = 6; l = 9; t = 13; end
        1: begin s = 1; u0 = 1; e = 5; u1 = 5; l = 5; t = 15; end
        2: begin s = 0; u0 = 3; e = 3; u1 = 14; l = 14; t = 15; end
        3: begin s = 2; u0 = 7; e = 8; u1 = 8; l = 12; t = 14; end
        4: begin s = 0; u0 = 1; e = 15; u1 = 15; l = 15; t = 15; end
        5: begin s = 3; u0 = 4; e = 10; u1 = 11; l = 10; t = 12; end
        6: begin s = 5; u0 = 6; e = 7; u1 = 9; l = 8; t = 11; end
        default: begin s = 0; u0 = 15; e = 14; u1 = 15; l = 15; t = 15; end
      endcase
      gold_prn(ch, 3, 7, 8192, v[0]);
      // A first block for the start, then the busy block one word later
      cmd_start(ch, base + s, 32'(rng_next()), 32'(rng_next()),
                phase_for_epoch(1023, rate, 16 + e - s), rate, 1023, 4, 2, 1, v, 0);
      cmd_update(ch, base + 16 + u0, 32'(rng_next()), rate - 32'h0010_0000, 1'b1, v[1], 1);
      cmd_update(ch, base + 16 + u1, 32'(rng_next()), rate + 32'h0020_0000, v[2], 1'b1, 2);
      cmd_latch(ch, base + 16 + l, v[0]);
      if (v < 4) begin
        cmd_stop(ch, base + 16 * 400 + t);
      end else begin
        cmd_stop(ch, base + 16 + t + (t == 15 ? 1 : 0));
      end
      pending.push_back('{ch: ch, word: 30, blocks: v < 4 ? 401 : 3, gap: 0});
    end
    // The same again with the start in the busy block itself
    for (int v = 0; v < 4; v++) begin
      int ch;
      logic [31:0] rate;
      ch = 50 + v;
      chans.push_back(ch);
      rate = 32'h2000_0000;
      mem_code(ch, 64, 96, 1'b1, v[0], 1638);
      cmd_start(ch, 16 * 30 + v, 32'h7FFF_FFFF, 32'hF000_0000, phase_for_epoch(64, rate, 6), rate, 64,
                20, 19, 1, 15, 1);
      cmd_update(ch, 16 * 30 + v + 2, 32'h1000_0000, rate, 1'b1, 1'b1, 1);
      cmd_update(ch, 16 * 30 + v + 9, 32'h0100_0000, rate - 1, 1'b0, 1'b0, 1);
      cmd_latch(ch, 16 * 30 + v + 11, 1'b1);
      cmd_stop(ch, 16 * 30 + v + 12);
      pending.push_back('{ch: ch, word: 30, blocks: 1, gap: 0});
    end
    // Runs go in only after the code settings are written.
    fill_cram();
    configure(chans);
    foreach (pending[i]) runs.push_back(pending[i]);
    finish_case(10);
    if (!cov_all_one) begin
      $display("ERROR: all_in_one: no block carried every event");
      errors++;
    end
  endtask

  // Negative Doppler through a wrap of the carrier cycle count, updates on lane 15
  task automatic case_negative();
    int chans[$];
    case_name = "negative";
    reset_all(64'h1a2e5_0004);
    for (int v = 0; v < 4; v++) begin
      int ch;
      logic [31:0] rate;
      ch = 60 + v;
      chans.push_back(ch);
      rate = 32'h3FFF_0000;
      gold_prn(ch, 4 + v, 8 + v, 16384, 1'b0);
      cmd_start(ch, 16 * 10 + v, 32'h0000_1000 * v, -32'sd12_345_678 * (v + 1),
                phase_for_epoch(1023, rate, 16 * 5 + 15 - v), rate, 1023, 1, 0, 1 + v % 2, v, 0);
      for (int k = 1; k <= 40; k++) begin
        cmd_latch(ch, 16 * (10 + 20 * k) + (k * 5 + v) % 16, k[0]);
      end
      // Epoch and update together on lane 15, and a rate change through zero
      cmd_update(ch, 16 * 300 + 15, 32'h0010_0000, rate - 32'h100, 1'b0, 1'b0, 1);
      cmd_update(ch, 16 * 400 + 15, -32'sd300_000_000, rate, 1'b1, 1'b0, 1);
      cmd_stop(ch, 16 * 1000);
    end
    configure(chans);
    add_mixed_runs(chans, 10, 1001, 32);
    finish_case(8);
    if (!saw_negative) begin
      $display("ERROR: negative: no latch with a negative cycle count");
      errors++;
    end
  endtask

  // Code epoch and update both on lane 15, and a wrap landing on lane 0 of the next block
  task automatic case_lane15();
    int chans[$];
    case_name = "lane15";
    reset_all(64'h1a2e5_0005);
    for (int v = 0; v < 6; v++) begin
      int ch;
      logic [31:0] rate;
      ch = v;
      chans.push_back(ch);
      rate = 32'h4000_0000;  // 1/4 chip per sample, 256 samples per 64-chip period
      mem_code(ch, 32 * v, 0, 1'b0, 1'b0, 32768);
      cmd_start(ch, 16 * 4 + v, 32'(rng_next()), 32'(rng_next()),
                phase_for_epoch(64, rate, 16 * 2 + (v < 3 ? 15 : 16) - v), rate, 64, 1, 0, 1, v, 0);
      cmd_update(ch, 16 * 6 + 15, 32'(rng_next()), rate, 1'b1, v[0], 2);
      cmd_update(ch, 16 * 22 + 15, 32'(rng_next()), rate, 1'b0, 1'b1, 2);
      cmd_latch(ch, 16 * 6 + 15, 1'b0);
      cmd_latch(ch, 16 * 7, 1'b1);
      // Channels 0 and 3 stop on an epoch sample, which closes nothing.
      if (v == 0) begin
        cmd_stop(ch, 16 * (6 + 16 * 18) + 15);
      end else if (v == 3) begin
        cmd_stop(ch, 16 * (7 + 16 * 18));
      end else begin
        cmd_stop(ch, 16 * 300 + 15);
      end
    end
    fill_cram();
    configure(chans);
    add_mixed_runs(chans, 4, 301, 8);
    finish_case(20);
  endtask

  // A data-bit edge inside an integration of four periods
  task automatic case_data_bit();
    int chans[$];
    longint edge_n;
    logic [31:0] rate;
    int prompt[$];
    case_name = "data_bit";
    reset_all(64'h1a2e5_0006);
    rate = 32'h1000_0000;  // 1/16 chip per sample, 16,368 samples per period
    gold_prn(0, 2, 6, 16384, 1'b0);
    gold_prn(1, 3, 7, 16384, 1'b0);
    chans.push_back(0);
    chans.push_back(1);
    edge_n = 16 * 12 + 16368 * 9 + 1234;
    sig[0] = '{on: 1'b1, ch: 0, start: 0, code0: 46'h0_1234_5678, code_rate: rate,
               carr0: 32'h1000_0000, carr_rate: 32'h0012_3456, bit_edge: edge_n, amp: 2.5,
               sigma: 1.5};
    cmd_start(0, 16 * 12, 32'h1000_0000 + 32'h0012_3456 * 192, 32'h0012_3456,
              46'h0_1234_5678 + 46'(192) * 46'(rate), rate, 1023, 1, 0, 4, 1, 0);
    cmd_start(1, 16 * 12 + 5, 32'h0, 32'h0012_3456, 46'h0_1234_5678, rate, 1023, 1, 0, 4, 2, 0);
    for (int k = 0; k < 40; k++) cmd_latch(0, 16 * 12 + 7_000 * k + 17, 1'b0);
    cmd_stop(0, 16 * (12 + 21_000));
    cmd_stop(1, 16 * (12 + 21_000) + 3);
    configure(chans);
    code_prepare(0, 1023, 1, 0, 0);
    add_mixed_runs(chans, 12, 12 + 21_001, 64);
    finish_case(8);
    // Prompt I keeps its sign before the edge, is weaker across it and flips after it.
    foreach (got_dumps[i]) begin
      if (got_dumps[i].head.chan == 0) begin
        prompt.push_back(int'($signed(got_dumps[i].acc[2*TAP_P])));
        $display("  data_bit epoch %0d prompt I %0d Q %0d", got_dumps[i].head.epoch_idx,
                 $signed(got_dumps[i].acc[2*TAP_P]), $signed(got_dumps[i].acc[2*TAP_P+1]));
      end
    end
    if (prompt.size() < 5 || (prompt[0] > 0) != (prompt[1] > 0) ||
        (prompt[0] > 0) == (prompt[3] > 0) || (prompt[1] > 0) == (prompt[4] > 0) ||
        (prompt[2] > 0 ? prompt[2] : -prompt[2]) >= (prompt[0] > 0 ? prompt[0] : -prompt[0])) begin
      $display("ERROR: data_bit: prompt signs do not follow the data bit");
      errors++;
    end
  endtask

  // 1-chip and 0.05-chip spacing, every tap across epochs
  task automatic case_spacing();
    int chans[$];
    case_name = "spacing";
    reset_all(64'h1a2e5_0007);
    for (int v = 0; v < 4; v++) begin
      int ch;
      logic [31:0] rate;
      ch = 10 + v;
      chans.push_back(ch);
      rate = v < 2 ? 32'h3FFF_FFFF : 32'h0123_4567;
      if (v[0]) begin
        gold_prn(ch, 5, 9, v < 2 ? 32768 : 1638, 1'b0);
      end else begin
        mem_code(ch, 128, 0, 1'b0, 1'b0, v < 2 ? 1638 : 32768);
      end
      cmd_start(ch, 16 * 3 + v, 32'(rng_next()), 32'(rng_next()), 46'(rng_next() % (64'd64 << 32)),
                rate, v[0] ? 1023 : 100, 1, 0, 1, 3, 0);
      cmd_stop(ch, 16 * 3000 + v);
      for (int k = 0; k < 20; k++) cmd_latch(ch, 16 * (5 + 140 * k) + k % 16, k[1]);
    end
    fill_cram();
    configure(chans);
    add_mixed_runs(chans, 3, 3001, 64);
    finish_case(100);
  endtask

  // Gold and memory codes with secondary codes and BOC
  task automatic case_codes();
    int chans[$];
    case_name = "codes";
    reset_all(64'h1a2e5_0008);
    for (int v = 0; v < 8; v++) begin
      int ch;
      int len;
      int sl;
      logic [31:0] rate;
      ch = 30 + v;
      chans.push_back(ch);
      rate = 32'h0800_0000 + 32'(v) * 32'h0300_0000;
      if (v < 3) begin
        gold_prn(ch, 2 + v, 6 + v, 16384, v[0]);
        cfg[ch].sec_en = v != 0;
        cfg[ch].sec_base = 200;
        len = 1023;
      end else begin
        mem_code(ch, 32 * v, 300 + v, 1'b1, v[0], v[1] ? 4096 : 12000);
        len = v == 3 ? 64 : (v == 4 ? 4092 : 100 + 7 * v);
      end
      sl = v == 0 ? 1 : (v == 1 ? 20 : (v == 2 ? 1024 : 3 + 5 * v));
      cmd_start(ch, 16 * 2 + v, 32'(rng_next()), 32'(rng_next()),
                46'(rng_next() % (64'(len) << 32)), rate, len, sl, int'(rng_next() % 64'(sl)),
                1 + v % 3, v, 0);
      for (int k = 0; k < 10; k++) cmd_latch(ch, 16 * (4 + 300 * k) + k, 1'b0);
      cmd_stop(ch, 16 * 3200 + 2 * v);
    end
    fill_cram();
    configure(chans);
    // Runs begin two words ahead of the starts, on channels that were never started.
    add_mixed_runs(chans, 0, 3201, 64);
    finish_case(100);
  endtask

  // Short cycles of G1: GPS L5 style from past the XA reload over two period ends, a cycle of a
  // few chips, one just inside and one just outside the period, and one on a memory code
  task automatic case_short_cycle();
    int chans[$];
    case_name = "short_cycle";
    reset_all(64'h1a2e5_000C);
    for (int v = 0; v < 5; v++) begin
      int ch;
      int len;
      int chip;
      logic [31:0] rate;
      ch = 40 + v;
      chans.push_back(ch);
      rate = v == 0 ? 32'h3FF0_0000 : 32'h0C00_0000 + 32'(v) * 32'h0200_0000;
      gold_prn(ch, 3 + v, 7 + v, 8192, v[0]);
      cfg[ch].sec_en = v == 2;
      cfg[ch].sec_base = 200;
      case (v)
        0: begin
          cfg[ch].fb1 = 14'h1B00;
          cfg[ch].init1 = 14'h1FFF;
          cfg[ch].out1 = 14'h1000;
          cfg[ch].fb2 = 14'h18ED;
          cfg[ch].init2 = 14'(rng_next() % 8191 + 1);
          cfg[ch].out2 = 14'h1000;
          cfg[ch].short_cycle = 8190;
          len = 10230;
          chip = 8190 + 1000 + int'(rng_next() % 64'd1000);
        end
        1: begin
          cfg[ch].short_cycle = 3;
          len = 100;
          chip = int'(rng_next() % 64'd100);
        end
        2: begin
          cfg[ch].short_cycle = 1022;
          len = 1023;
          chip = 1021;
        end
        3: begin
          cfg[ch].short_cycle = 1024;
          len = 1023;
          chip = int'(rng_next() % 64'd1023);
        end
        default: begin
          mem_code(ch, 64, 300, 1'b0, 1'b0, 12000);
          cfg[ch].short_cycle = 5;
          len = 200;
          chip = int'(rng_next() % 64'd200);
        end
      endcase
      cmd_start(ch, 16 * 2 + v, 32'(rng_next()), 32'(rng_next()),
                {14'(chip), 32'(rng_next())}, rate, len, 4, 1, 1, v, 0);
      for (int k = 0; k < 6; k++) cmd_latch(ch, 16 * (4 + 500 * k) + k, 1'b0);
      cmd_stop(ch, 16 * 3200 + 2 * v);
    end
    fill_cram();
    configure(chans);
    add_mixed_runs(chans, 0, 3201, 64);
    finish_case(20);
  endtask

  // Random runs of many channels, one-block runs, restarts, a second start and an overrun
  task automatic case_runs();
    int chans[$];
    case_name = "runs";
    reset_all(64'h1a2e5_0009);
    for (int v = 0; v < 24; v++) begin
      int ch;
      int len;
      logic [31:0] rate;
      ch = 2 * v + 1;
      chans.push_back(ch);
      len = 64 + 37 * v;
      rate = 32'(rng_next() % 64'h4000_0001);
      if (v % 3 == 0) begin
        gold_prn(ch, 1 + v % 9, 5 + v % 5, 1638 + 1000 * v, v[1]);
        len = 1023;
      end else begin
        mem_code(ch, 64 * (v % 8), 400 + v, v[0], v[1], 1638 + 1300 * v);
      end
      cmd_start(ch, 16 * 5 + v % 16, 32'(rng_next()), 32'(rng_next()),
                46'(rng_next() % (64'(len) << 32)), rate, len, 1 + v, v % (1 + v), 1 + v % 4,
                v, v % 2);
      for (int k = 0; k < 12; k++) begin
        longint n;
        n = 16 * 6 + longint'(rng_next() % 64'(16 * 1400));
        if (!ev[ch].exists(n)) begin
          cmd_update(ch, n, 32'(rng_next()), 32'(rng_next() % 64'h4000_0001), rng_next() % 2 == 0,
                     rng_next() % 3 == 0, 1 + int'(rng_next() % 20));
        end
        n = 16 * 6 + longint'(rng_next() % 64'(16 * 1400));
        // Stream 1 loses word 900, and latches after it would come from a stopped channel.
        if (!ev[ch].exists(n) && !(v % 2 == 1 && n >= 16 * 880)) cmd_latch(ch, n, k[0]);
      end
      cmd_stop(ch, 16 * 1410 + v);
      // A second start after the stop
      cmd_start(ch, 16 * 1420 + 15 - v % 16, 32'(rng_next()), 32'(rng_next()),
                46'(rng_next() % (64'(len) << 32)), rate ^ 32'h0100_0000, len, 1, 0, 1,
                v + 1, v % 2);
      cmd_stop(ch, 16 * 2000);
    end
    // An overwritten word stops channel 1 in the middle of a run.
    ring_bad[1][longint'(900)] = 1'b1;
    fill_cram();
    configure(chans);
    add_mixed_runs(chans, 5, 1411, 40);
    foreach (chans[i]) add_run(chans[i], 1411, 1, 0);
    add_mixed_runs(chans, 1420, 2001, 12);
    finish_case(40);
    if (overruns_seen != 12) begin
      $display("ERROR: runs: %0d overruns, expected one for each channel on stream 1",
               overruns_seen);
      errors++;
    end
  endtask

  // Latches before, in and after a word lost in the middle of a run, beside other channels
  task automatic case_lost_latch();
    int chans[$];
    case_name = "lost_latch";
    reset_all(64'h1a2e5_000b);
    for (int v = 0; v < 3; v++) begin
      int ch;
      ch = 4 + v;
      chans.push_back(ch);
      mem_code(ch, 32 * v, 0, 1'b0, 1'b0, 16384);
      cmd_start(ch, 16 * 3 + v, 32'(rng_next()), 32'(rng_next()), 46'(rng_next() % (64'd100 << 32)),
                32'h2000_0000 + 32'(v), 100, 1, 0, 1, v, v == 0 ? 1 : 0);
      cmd_stop(ch, 16 * 200);
    end
    // Channel 4 reads stream 1, which loses word 60 inside its run over words 40 to 79.
    cmd_latch(4, 16 * 50 + 9, 1'b0);
    cmd_latch(4, 16 * 60 + 3, 1'b1);
    cmd_latch(4, 16 * 70 + 12, 1'b0);
    cmd_latch(4, 16 * 79 + 15, 1'b1);
    cmd_latch(5, 16 * 60 + 3, 1'b1);
    cmd_latch(6, 16 * 61, 1'b0);
    ring_bad[1][longint'(60)] = 1'b1;
    fill_cram();
    configure(chans);
    add_run(4, 3, 37, 0);
    add_run(5, 3, 57, 0);
    add_run(6, 3, 58, 0);
    add_run(4, 40, 40, 0);
    add_run(5, 60, 1, 0);
    add_run(6, 61, 20, 0);
    finish_case(3);
    if (invalid_latches_seen != 3 || latches_seen != 6 || overruns_seen != 1) begin
      $display(
          "ERROR: lost_latch: %0d latches, %0d of them invalid, %0d overruns, expected 6, 3 and 1",
          latches_seen, invalid_latches_seen, overruns_seen);
      errors++;
    end
  endtask

  // One-block runs back to back
  task automatic case_short_runs();
    int chans[$];
    case_name = "short_runs";
    reset_all(64'h1a2e5_000A);
    for (int v = 0; v < 12; v++) begin
      int ch;
      logic [31:0] rate;
      ch = 63 - v;
      chans.push_back(ch);
      rate = 32'h2000_0000 + 32'(v) * 32'h0100_0000;
      mem_code(ch, 16 * v, 0, 1'b0, v[0], 16384);
      cmd_start(ch, 16 * 1 + v, 32'(rng_next()), 32'(rng_next()),
                46'(rng_next() % (64'd64 << 32)), rate, 64, 1, 0, 1, v, 0);
      for (int k = 0; k < 8; k++) cmd_latch(ch, 16 * (2 + 9 * k) + (v + k) % 16, 1'b0);
      cmd_stop(ch, 16 * 100 + v);
    end
    fill_cram();
    configure(chans);
    add_mixed_runs(chans, 1, 101, 1);
    finish_case(20);
  endtask

  // Check of the Gold model against the first chips of GPS PRN 1
  task automatic case_gold_model();
    logic [9:0] head;
    case_name = "gold_model";
    gold_prn(0, 2, 6, 16384, 1'b0);
    code_prepare(0, 1023, 1, 0, 0);
    for (int x = 0; x < 10; x++) head[9-x] = prim[0][x];
    if (head != 10'o1440) begin
      $display("ERROR: PRN 1 starts with %o, not 1440", head);
      errors++;
    end
  endtask

  initial begin
    errors = 0;
    tap_errors = 0;
    if ($value$plusargs("seed=%d", seed_shift)) $display("seed shift %0d", seed_shift);
    pf = '0;
    blk = '0;
    prime_vld = 1'b0;
    prime = '0;
    reg_req = '0;
    case_gold_model();
    case_lanes();
    case_epochs();
    case_all_in_one();
    case_negative();
    case_lane15();
    case_spacing();
    case_codes();
    case_short_cycle();
    case_short_runs();
    case_runs();
    case_lost_latch();
    case_data_bit();
    errors += tap_errors;
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
