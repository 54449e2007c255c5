`timescale 1ns / 1ps

module tb;
  import chb_pkg::*;

  // SETTINGS
  localparam logic [63:0] SEED = 64'h00C0_DE5E_ED00_0001;
  localparam longint WATCHDOG = 3_000_000;
  localparam int TEST_CH = 10;  // channels that run; the others only see register traffic
  localparam int HOST_BASE = 8064;  // code-RAM words left to the host test
  localparam int MAX_HOST_LAT = 66;
  localparam int RESTARTS = 60;

  // ICD first ten chips, chip 0 first
  localparam logic [9:0] PRN1_HEAD = 10'b0000010011;
  localparam logic [9:0] PRN2_HEAD = 10'b0000100111;

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n;
  longint cyc = 0;
  int     errors = 0;

  always #1.25 clk = ~clk;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG) begin
      $fatal(1, "watchdog expired at cycle %0d", cyc);
    end
  end

  // DUT
  reg_req_t                reg_req;
  reg_rsp_t                reg_rsp;
  logic      [NUM_CHAN-1:0] chan_idle;
  logic                    has_loop;
  logic      [NUM_CHAN-1:0] owner;
  vec_mode_t [NUM_CHAN-1:0] vec_mode;
  chan_evt_t               cfg_ignored;
  chan_evt_t               pf;
  logic                    prime_vld;
  prime_t                  prime;
  logic                    prime_ready;
  chan_evt_t               prime_done;
  code_req_t               req;
  code_taps_t              taps;
  chan_evt_t               retire;
  logic                    acq_vld;
  logic      [CRAM_AW-1:0] acq_addr;
  logic                    acq_ready;
  logic                    acq_rvld;
  logic      [       31:0] acq_rdata;
  logic                    cram_wr_vld;
  logic      [CRAM_AW-1:0] cram_wr_addr;

  chb_code u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_reg         (reg_req),
      .o_reg         (reg_rsp),
      .i_chan_idle   (chan_idle),
      .i_has_loop    (has_loop),
      .o_owner       (owner),
      .o_vec_mode    (vec_mode),
      .o_cfg_ignored (cfg_ignored),
      .i_pf          (pf),
      .i_prime_vld   (prime_vld),
      .i_prime       (prime),
      .o_prime_ready (prime_ready),
      .o_prime_done  (prime_done),
      .i_req         (req),
      .o_taps        (taps),
      .o_retire      (retire),
      .i_acq_vld     (acq_vld),
      .i_acq_addr    (acq_addr),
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

  // RANDOM NUMBERS
  logic [63:0] rng = SEED;

  function automatic int unsigned rnd();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng[47:16];
  endfunction

  function automatic int unsigned rnd_below(input int unsigned limit);
    return rnd() % limit;
  endfunction

  function automatic void fail(input string what);
    errors++;
    $error("cycle %0d: %s", cyc, what);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  // REFERENCE STATE
  // Code RAM image, channel settings, Gold periods and the register model.
  logic [31:0] img[CRAM_WORDS];
  logic [31:0] regs[NUM_CHAN][7];
  bit          gold[TEST_CH][16384];
  int          code_len[TEST_CH];
  int          sec_len[TEST_CH];
  int          sec_start[TEST_CH];
  bit          mode[TEST_CH];
  bit          sec_en[TEST_CH];
  bit          boc_en[TEST_CH];
  int          mem_base[TEST_CH];
  int          sec_base[TEST_CH];
  int          spacing[TEST_CH];
  int          short_cycle[TEST_CH];  // G1 short cycle SC, 0 for none
  bit          fast[TEST_CH];  // held at the top code rate
  longint      start_phase[TEST_CH];
  int          prn_check[TEST_CH];  // 1 or 2: check the ICD head of that PRN
  int          run_spacing[TEST_CH];  // spacing and BOC as they were when the run was prefetched
  bit          run_boc[TEST_CH];

  // Tracking state per channel (what a correlator would hold)
  longint      phase_u[TEST_CH];  // unwrapped code phase, 2^-32 chip
  int unsigned rate[TEST_CH];
  longint      anchor[TEST_CH];  // unwrapped chip of window[0]
  longint      next_word[TEST_CH];
  longint      start_sample[TEST_CH];
  bit          start_pend[TEST_CH];
  bit          active[TEST_CH];
  bit          busy[TEST_CH];
  bit          stop_req[TEST_CH];
  bit          primed[TEST_CH];
  bit          noise_ring[TEST_CH][256];
  logic [14:0] noise_state[TEST_CH];
  longint      noise_next[TEST_CH];  // chip whose noise bit is next to compute

  // Memory regions
  int          mem_regions[$];  // base word of each memory code
  int          mem_region_len[$];
  int          sec_regions[$];
  int          sec_region_len[$];

  // Statistics
  int          blocks_checked = 0;
  int          host_accesses = 0;
  int          acq_reads = 0;
  int          primes_done = 0;
  int          icd_checked = 0;
  int          max_host_lat = 0;
  int          single_runs = 0;
  int          back_to_back = 0;
  int          cover_spacing_wide = 0;  // blocks at 1-chip spacing
  int          cover_spacing_narrow = 0;  // blocks at 0.05-chip spacing
  int          cover_rate_zero = 0;
  int          cover_rate_top = 0;
  int          cover_mem_sec_boc = 0;  // blocks of a memory code with secondary code and BOC
  int          cover_gold_sec = 0;
  int          cover_long_gold = 0;  // primes of Gold codes longer than 16,000 chips
  int          cover_start_edge = 0;  // primes with the window across the period start
  int          cover_short_start = 0;  // primes of a short-cycle code past its first G1 reload
  int          cover_short_tiny = 0;  // primes of a short cycle of 1 to 7 chips
  int          cover_l5_periods = 0;  // whole L5-style periods run by one channel

  function automatic bit parity(input logic [13:0] value);
    return ^value;
  endfunction

  // Gold period from the LFSR definition, one chip at a time. G1 goes back to INIT at every
  // multiple of the short cycle, so chip x has G1 stepped x mod SC times.
  function automatic void build_gold(input int ch);
    logic [13:0] s1;
    logic [13:0] s2;
    logic [31:0] g1;
    logic [31:0] g2;
    logic [31:0] gout;
    int          cycle;
    g1    = regs[ch][1];
    g2    = regs[ch][2];
    gout  = regs[ch][3];
    s1    = g1[29:16];
    s2    = g2[29:16];
    cycle = short_cycle[ch];
    for (int x = 0; x < code_len[ch]; x++) begin
      gold[ch][x] = parity(s1 & gout[13:0]) ^ parity(s2 & gout[29:16]);
      s1 = {s1[12:0], parity(s1 & g1[13:0])};
      s2 = {s2[12:0], parity(s2 & g2[13:0])};
      if (cycle != 0 && (x + 1) % cycle == 0) begin
        s1 = g1[29:16];
      end
    end
  endfunction

  function automatic longint floor_div(input longint a, input longint b);
    longint q;
    q = a / b;
    if (a % b != 0 && a < 0) begin
      q = q - 1;
    end
    return q;
  endfunction

  // Composite chip b[i] for the unwrapped chip count i of the start period.
  function automatic bit chip_b(input int ch, input longint i);
    longint period;
    longint x;
    longint j;
    bit     primary;
    bit     secondary;
    period = floor_div(i, code_len[ch]);
    x = i - period * code_len[ch];
    if (mode[ch]) begin
      primary = img[mem_base[ch]+int'(x/32)][x%32];
    end else begin
      primary = gold[ch][x];
    end
    j = sec_start[ch] + period;
    j = j - floor_div(j, sec_len[ch]) * sec_len[ch];
    secondary = sec_en[ch] ? img[sec_base[ch]+int'(j/32)][j%32] : 1'b0;
    return primary ^ secondary;
  endfunction

  function automatic bit noise_at(input int ch, input longint i);
    if (i < noise_next[ch] - 200) begin
      fail($sformatf("noise model asked for chip %0d behind %0d", i, noise_next[ch]));
    end
    while (noise_next[ch] <= i) begin
      noise_ring[ch][noise_next[ch]%256] = noise_state[ch][14];
      noise_state[ch] = {noise_state[ch][13:0], noise_state[ch][14] ^ noise_state[ch][13]};
      noise_next[ch]++;
    end
    return noise_ring[ch][i%256];
  endfunction

  // EXPECTED TAPS
  bit         exp_vld [8];
  code_taps_t exp_taps[8];
  logic [LANES-1:0] exp_mask[8];
  int         exp_chan[8];
  logic [LANES-1:0] icd_mask[8];
  logic [LANES-1:0] icd_val[8];

  always @(posedge clk) begin
    int slot;
    slot = int'(cyc % 8);
    if (rst_n && exp_vld[slot]) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (exp_mask[slot][lane] && taps[lane] !== exp_taps[slot][lane]) begin
          fail($sformatf("channel %0d lane %0d taps %b expected %b", exp_chan[slot], lane,
                         taps[lane], exp_taps[slot][lane]));
        end
        if (icd_mask[slot][lane]) begin
          icd_checked++;
          if (taps[lane][TAP_P] !== icd_val[slot][lane]) begin
            fail($sformatf("channel %0d lane %0d prompt %b is not the ICD chip %b",
                           exp_chan[slot], lane, taps[lane][TAP_P], icd_val[slot][lane]));
          end
        end
      end
      blocks_checked++;
    end
    exp_vld[slot] <= 1'b0;
  end

  // One block of a channel: lane phases sample by sample, taps from the phases.
  task automatic issue_block(input int ch, input bit first, input bit last);
    code_req_t r;
    int slot;
    longint word;
    longint chip_next;
    longint advance;
    slot          = int'((cyc + 4) % 8);
    word          = next_word[ch];
    r             = '0;
    r.vld         = 1'b1;
    r.first       = first;
    r.last        = last;
    r.chan        = chan_t'(ch);
    exp_mask[slot] = '0;
    icd_mask[slot] = '0;
    icd_val[slot]  = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      longint sample;
      longint prompt;
      longint ofs;
      sample = 16 * word + lane;
      if (start_pend[ch] && sample < start_sample[ch]) begin
        r.ofs[lane] = OFS_W'(rnd());
        continue;
      end
      if (start_pend[ch] && sample == start_sample[ch]) begin
        phase_u[ch] = start_phase[ch];
        start_pend[ch] = 1'b0;
      end
      if (rnd_below(64) == 0) begin
        rate[ch] = fast[ch] ? CODE_RATE_MAX : new_rate();
      end
      prompt = phase_u[ch] >>> 17;
      ofs = prompt - anchor[ch] * 32768;
      if (ofs < 0 || ofs >= (1 << OFS_W)) begin
        fail($sformatf("testbench offset %0d out of range", ofs));
      end
      r.ofs[lane] = OFS_W'(ofs);
      exp_mask[slot][lane] = 1'b1;
      for (int k = -2; k <= 2; k++) begin
        longint tap;
        longint chip;
        tap  = prompt + k * run_spacing[ch];
        chip = tap >>> 15;
        exp_taps[slot][lane][k+2] = chip_b(ch, chip) ^ (run_boc[ch] && tap[14]);
      end
      exp_taps[slot][lane][TAP_N] = noise_at(ch, prompt >>> 15);
      if (prn_check[ch] != 0 && (prompt >>> 15) < 10 && (prompt >>> 15) >= 0) begin
        icd_mask[slot][lane] = 1'b1;
        icd_val[slot][lane] = prn_check[ch] == 1 ? PRN1_HEAD[prompt>>>15] : PRN2_HEAD[prompt>>>15];
      end
      phase_u[ch] = phase_u[ch] + longint'(rate[ch]);
    end
    if (start_pend[ch]) begin
      fail("start sample not inside the start block");
    end
    chip_next = phase_u[ch] >>> 32;
    advance = chip_next - WIN_ANCHOR - anchor[ch];
    if (advance < 0 || advance > MAX_ADVANCE) begin
      fail($sformatf("testbench advance %0d out of range", advance));
    end
    anchor[ch]     = chip_next - WIN_ANCHOR;
    r.advance      = 3'(advance);
    if (exp_mask[slot] != '0) begin
      cover_spacing_wide += int'(spacing[ch] == 32768);
      cover_spacing_narrow += int'(spacing[ch] == 1638);
      cover_rate_zero += int'(rate[ch] == 0);
      cover_rate_top += int'(rate[ch] == CODE_RATE_MAX);
      cover_mem_sec_boc += int'(mode[ch] && sec_en[ch] && boc_en[ch]);
      cover_gold_sec += int'(!mode[ch] && sec_en[ch]);
    end
    next_word[ch]  = word + 1;
    exp_vld[slot]  = 1'b1;
    exp_chan[slot] = ch;
    req            = r;
  endtask

  // Code rates: zero, the top rate, GPS-like and random.
  function automatic int unsigned new_rate();
    case (rnd_below(6))
      0: return 0;
      1: return CODE_RATE_MAX;
      2: return 32'd67_108_864 + rnd_below(1 << 20);  // about 1/64 chip per sample
      3: return rnd_below(CODE_RATE_MAX + 1);
      4: return CODE_RATE_MAX - rnd_below(1 << 16);
      default: return rnd_below(1 << 26);
    endcase
  endfunction

  // Short cycles of an arbitrary Gold code: none, a few chips, either side of L, or any.
  function automatic int pick_short_cycle(input int len);
    case (rnd_below(8))
      0, 1: return 0;
      2: return 1 + rnd_below(7);
      3: return len - 1 + rnd_below(3);
      4: return 16383;
      default: return 1 + rnd_below(len - 1);
    endcase
  endfunction

  // SCHEDULER AND CORRELATOR STAND-IN
  // A run is prefetched once the previous run's first block has left the scheduler, which is
  // corr_delay cycles before that block reaches the code generator.
  bit     traffic_on = 1'b0;
  bit     run_vld = 1'b0;
  int     run_ch;
  int     run_left;
  longint run_end = 0;
  int     plans = 0;
  int     plan_ch[3];
  int     plan_len[3];
  longint plan_first[3];
  longint last_first = -10;
  int     corr_delay = 0;
  int     run_style = 0;

  function automatic int pick_run_len();
    case (run_style)
      0: return 1 + rnd_below(3);
      1: return 6 + rnd_below(4);
      default: return rnd_below(4) == 0 ? 1 : 1 + rnd_below(64);
    endcase
  endfunction

  always @(negedge clk) begin
    req = '0;
    pf  = '0;
    if (rst_n && traffic_on) begin
      // prefetch the next run
      if (plans == 0 || (plans < 3 && cyc >= plan_first[plans-1] - corr_delay)) begin
        int pick;
        int offset;
        pick   = -1;
        offset = rnd_below(TEST_CH);
        for (int n = 0; n < TEST_CH; n++) begin
          int ch;
          ch = (n + offset) % TEST_CH;
          if (pick < 0 && active[ch] && !busy[ch] && !stop_req[ch]) begin
            pick = ch;
          end
        end
        if (pick >= 0) begin
          longint earliest;
          longint prev_end;
          longint prev_first;
          busy[pick] = 1'b1;
          run_spacing[pick] = spacing[pick];
          run_boc[pick] = boc_en[pick];
          pf.vld     = 1'b1;
          pf.chan    = chan_t'(pick);
          earliest   = cyc + PF_LEAD + corr_delay + (rnd_below(3) == 0 ? rnd_below(4) : 0);
          prev_end   = plans > 0 ? plan_first[plans-1] + plan_len[plans-1] : run_vld ? run_end : 0;
          prev_first = plans > 0 ? plan_first[plans-1] : last_first;
          if (prev_end > earliest) begin
            earliest = prev_end;
          end
          if (prev_first + 2 > earliest) begin
            earliest = prev_first + 2;
          end
          plan_ch[plans]    = pick;
          plan_len[plans]   = pick_run_len();
          plan_first[plans] = earliest;
          plans++;
        end
      end

      // start a run at its planned cycle
      if (!run_vld && plans > 0 && cyc >= plan_first[0]) begin
        if (cyc != plan_first[0]) begin
          fail("testbench run started late");
        end
        if (cyc == run_end) begin
          back_to_back++;
        end
        run_vld    = 1'b1;
        run_ch     = plan_ch[0];
        run_left   = plan_len[0];
        run_end    = cyc + plan_len[0];
        last_first = cyc;
        if (run_left == 1) begin
          single_runs++;
        end
        for (int n = 0; n < 2; n++) begin
          plan_ch[n]    = plan_ch[n+1];
          plan_len[n]   = plan_len[n+1];
          plan_first[n] = plan_first[n+1];
        end
        plans--;
        issue_block(run_ch, 1'b1, run_left == 1);
        run_left--;
        run_vld = run_left != 0;
      end else if (run_vld) begin
        issue_block(run_ch, 1'b0, run_left == 1);
        run_left--;
        run_vld = run_left != 0;
      end
    end
  end

  // DUT EVENTS
  longint cram_wr_cycle = -1;
  int     cram_wr_word;
  longint ignored_cycle = -1;
  int     ignored_chan;

  always @(posedge clk) begin
    if (rst_n) begin
      if (retire.vld) begin
        if (int'(retire.chan) >= TEST_CH || !busy[retire.chan]) begin
          fail($sformatf("retire of channel %0d that has no run", retire.chan));
        end else if (run_vld && run_ch == int'(retire.chan)) begin
          fail($sformatf("retire of channel %0d while its run goes on", retire.chan));
        end else begin
          busy[retire.chan] <= 1'b0;
        end
      end
      if (prime_done.vld) begin
        if (int'(prime_done.chan) < TEST_CH) begin
          primed[prime_done.chan] <= 1'b1;
        end
        primes_done++;
      end
      if (cram_wr_vld) begin
        cram_wr_cycle <= cyc;
        cram_wr_word  <= int'(cram_wr_addr);
      end
      if (cfg_ignored.vld) begin
        ignored_cycle <= cyc;
        ignored_chan  <= int'(cfg_ignored.chan);
      end
    end
  end

  // ACQUISITION READER
  bit          acq_on = 1'b0;
  bit          acq_full = 1'b0;  // a read request every cycle
  bit          acq_pend = 1'b0;
  logic [31:0] acq_pend_data;

  int          code_words = 0;  // words loaded with codes, from word 0
  logic [31:0] acq_rng = 32'h2545_F491;

  always @(negedge clk) begin
    acq_rng  = acq_rng ^ (acq_rng << 13);
    acq_rng  = acq_rng ^ (acq_rng >> 17);
    acq_rng  = acq_rng ^ (acq_rng << 5);
    acq_vld  = acq_on && (acq_full || acq_rng[2:0] != 0);
    acq_addr = CRAM_AW'(code_words == 0 ? 0 : acq_rng[31:8] % code_words);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (acq_rvld !== acq_pend) begin
        fail("acquisition read data not one cycle after acceptance");
      end else if (acq_rvld && acq_rdata !== acq_pend_data) begin
        fail($sformatf("acquisition read %h expected %h", acq_rdata, acq_pend_data));
      end
      acq_pend      = acq_vld && acq_ready;
      acq_pend_data = img[acq_addr];
      if (acq_pend) begin
        acq_reads++;
      end
    end
  end

  // HOST BUS
  bit host_lock = 1'b0;

  task automatic host_access(input bit we, input logic [AXIL_AW-1:0] addr, input logic [31:0] wdata,
                             output logic [31:0] rdata);
    int lat;
    longint request_cycle;
    longint response_cycle;
    @(negedge clk);
    request_cycle = cyc;
    reg_req.vld   = 1'b1;
    reg_req.we    = we;
    reg_req.addr  = addr;
    reg_req.wdata = wdata;
    lat = 0;
    do begin
      @(negedge clk);
      reg_req.vld = 1'b0;
      lat++;
      if (lat > 200) begin
        $fatal(1, "no register response for %h", addr);
      end
    end while (!reg_rsp.vld);
    rdata = reg_rsp.rdata;
    response_cycle = cyc;
    @(negedge clk);
    if (reg_rsp.vld) begin
      fail("register response longer than one cycle");
    end
    if (addr >= REG_CRAM_BASE) begin
      if (lat > MAX_HOST_LAT) begin
        fail($sformatf("code RAM access took %0d cycles", lat));
      end
      if (lat > max_host_lat) begin
        max_host_lat = lat;
      end
      if (we && (cram_wr_cycle <= request_cycle || cram_wr_cycle >= response_cycle ||
                 cram_wr_word != int'(addr[14:2]))) begin
        fail("code RAM write not announced before its response");
      end
    end
    host_accesses++;
  endtask

  task automatic host_lock_take();
    while (host_lock) begin
      @(negedge clk);
    end
    host_lock = 1'b1;
  endtask

  task automatic host_lock_give();
    host_lock = 1'b0;
  endtask

  task automatic host_write(input logic [AXIL_AW-1:0] addr, input logic [31:0] wdata);
    logic [31:0] unused;
    host_access(1'b1, addr, wdata, unused);
  endtask

  task automatic host_read_check(input logic [AXIL_AW-1:0] addr, input logic [31:0] expected);
    logic [31:0] rdata;
    host_access(1'b0, addr, '0, rdata);
    if (rdata !== expected) begin
      fail($sformatf("read %h gave %h expected %h", addr, rdata, expected));
    end
  endtask

  function automatic logic [AXIL_AW-1:0] ch_addr(input int ch, input int index);
    return REG_CH_BASE + AXIL_AW'(ch * 32 + index * 4);
  endfunction

  function automatic logic [AXIL_AW-1:0] cram_addr(input int word);
    return REG_CRAM_BASE + AXIL_AW'(word * 4);
  endfunction

  // Register model: what a write leaves in the register.
  function automatic logic [31:0] reg_value(input int index, input logic [31:0] wdata);
    case (index)
      0: return {2'd0, wdata[29:16], 10'd0, has_loop ? wdata[5:3] : 3'd0, wdata[2:0]};
      1, 2, 3: return wdata & 32'h3FFF_3FFF;
      4, 5: return wdata & 32'h0000_1FFF;
      default: begin
        logic [15:0] s;
        s = wdata[15:0];
        if (s < 16'd1638) s = 16'd1638;
        if (s > 16'd32768) s = 16'd32768;
        return {16'd0, s};
      end
    endcase
  endfunction

  task automatic reg_write_check(input int ch, input int index, input logic [31:0] wdata);
    longint write_cycle;
    write_cycle = cyc;
    host_write(ch_addr(ch, index), wdata);
    if (chan_idle[ch]) begin
      regs[ch][index] = reg_value(index, wdata);
    end else if (ignored_cycle < write_cycle || ignored_chan != ch) begin
      fail($sformatf("write to busy channel %0d not flagged", ch));
    end
    host_read_check(ch_addr(ch, index), index == 0 && !has_loop ? regs[ch][0] & 32'h3FFF_0007 :
                    regs[ch][index]);
  endtask

  // PRIMING
  task automatic send_prime(input int ch);
    prime_t p;
    p.chan       = chan_t'(ch);
    p.code_int   = CODE_INT_W'(start_phase[ch] >>> 32);
    p.code_len   = CODE_INT_W'(code_len[ch]);
    p.sec_len_m1 = SEC_W'(sec_len[ch] - 1);
    p.sec_idx    = SEC_W'(sec_start[ch]);
    cover_long_gold += int'(!mode[ch] && code_len[ch] > 16000);
    cover_start_edge += int'(p.code_int < 3 || p.code_int > p.code_len - 14);
    if (!mode[ch] && short_cycle[ch] != 0 && short_cycle[ch] < code_len[ch]) begin
      cover_short_start += int'(int'(p.code_int) >= short_cycle[ch]);
      cover_short_tiny += int'(short_cycle[ch] < 8);
    end
    @(negedge clk);
    primed[ch] = 1'b0;
    prime_vld  = 1'b1;
    prime      = p;
    do begin
      @(posedge clk);
    end while (!prime_ready);
    @(negedge clk);
    prime_vld = 1'b0;
  endtask

  // Settings of a channel's code and start, and the chosen start phase.
  task automatic choose_channel(input int ch, input int style);
    int region;
    logic [31:0] cfg;
    logic [31:0] g1;
    logic [31:0] g2;
    logic [31:0] gout;
    int chip;
    int phase_pick;
    prn_check[ch] = 0;
    short_cycle[ch] = 0;
    g1 = {2'b0, 14'h3FF, 2'b0, 14'h204};
    g2 = {2'b0, 14'h3FF, 2'b0, 14'h3A6};
    case (style)
      0: begin  // GPS C/A PRN 1
        mode[ch] = 0;
        gout = {2'b0, 14'h022, 2'b0, 14'h200};
        code_len[ch] = 1023;
        prn_check[ch] = 1;
      end
      1: begin  // GPS C/A PRN 2
        mode[ch] = 0;
        gout = {2'b0, 14'h044, 2'b0, 14'h200};
        code_len[ch] = 1023;
        prn_check[ch] = 2;
      end
      2: begin  // GPS C/A PRN 7
        mode[ch] = 0;
        gout = {2'b0, 14'h081, 2'b0, 14'h200};
        code_len[ch] = 1023;
      end
      3: begin  // arbitrary Gold pair
        mode[ch] = 0;
        g1 = {2'b0, 14'(rnd() | 1), 2'b0, 14'(rnd() | 1)};
        g2 = {2'b0, 14'(rnd()), 2'b0, 14'(rnd())};
        gout = {2'b0, 14'(rnd()), 2'b0, 14'(rnd())};
        code_len[ch] = rnd_below(3) == 0 ? 16383 - rnd_below(8) : CODE_LEN_MIN + rnd_below(2000);
        short_cycle[ch] = pick_short_cycle(code_len[ch]);
      end
      6: begin  // GPS L5 style: 13-stage registers, XA short-cycled at 8,190 chips
        mode[ch] = 0;
        g1 = {2'b0, 14'h1FFF, 2'b0, 14'h1B00};
        g2 = {2'b0, 14'((rnd() & 32'h1FFF) | 1), 2'b0, 14'h18ED};
        gout = {2'b0, 14'h1000, 2'b0, 14'h1000};
        code_len[ch] = 10230;
        short_cycle[ch] = 8190;
      end
      default: begin  // memory code, which has no use for a short cycle
        mode[ch] = 1;
        region = rnd_below(mem_regions.size());
        mem_base[ch] = mem_regions[region];
        code_len[ch] = mem_region_len[region];
        gout = rnd();
        short_cycle[ch] = rnd_below(2) == 0 ? 0 : rnd_below(16384);
      end
    endcase
    sec_en[ch] = style >= 3 ? rnd_below(3) != 0 : rnd_below(4) == 0;
    boc_en[ch] = rnd_below(3) == 0;
    region = rnd_below(sec_regions.size());
    sec_base[ch] = sec_regions[region];
    sec_len[ch] = sec_region_len[region];
    if (!mode[ch]) begin
      mem_base[ch] = rnd_below(HOST_BASE);
    end
    if (!sec_en[ch] && rnd_below(2) == 0) begin
      sec_len[ch] = 1 + rnd_below(1024);
    end
    if (prn_check[ch] != 0) begin
      sec_en[ch] = 1'b0;
      boc_en[ch] = 1'b0;
    end
    sec_start[ch] = rnd_below(sec_len[ch]);
    case (rnd_below(5))
      0: spacing[ch] = 32768;
      1: spacing[ch] = 1638;
      2: spacing[ch] = 16384;
      default: spacing[ch] = 1638 + rnd_below(32768 - 1638 + 1);
    endcase

    // start phase, often at a period edge
    phase_pick = rnd_below(10);
    case (phase_pick)
      0, 1, 2: chip = phase_pick;
      3: chip = 3;
      4, 5, 6: chip = code_len[ch] - 1 - (phase_pick - 4);
      default: chip = rnd_below(code_len[ch]);
    endcase
    if (style == 6 && phase_pick < 7) begin
      // around and past the XA reload
      case (phase_pick)
        0: chip = 8189;
        1: chip = 8190;
        2: chip = 8191;
        3: chip = 8187;
        default: chip = 8192 + rnd_below(10230 - 8192);
      endcase
    end
    if (prn_check[ch] != 0) begin
      chip = 0;
    end
    start_phase[ch] = (longint'(chip) << 32) |
        longint'(rnd_below(4) == 0 ? (rnd_below(2) == 0 ? 0 : 32'hFFFF_FFFF) : rnd());

    cfg = {2'd0, 14'(short_cycle[ch]), 12'd0, 1'b0, boc_en[ch], sec_en[ch], mode[ch]};
    regs[ch][0] = cfg;
    regs[ch][1] = g1;
    regs[ch][2] = g2;
    regs[ch][3] = gout & 32'h3FFF_3FFF;
    regs[ch][4] = 32'(mem_base[ch]);
    regs[ch][5] = 32'(sec_base[ch]);
    regs[ch][6] = 32'(spacing[ch]);
    if (!mode[ch]) begin
      build_gold(ch);
    end
  endtask

  task automatic write_channel(input int ch);
    for (int index = 0; index < 7; index++) begin
      logic [31:0] value;
      value = regs[ch][index];
      reg_write_check(ch, index, value);
    end
  endtask

  // Start tracking state at the primed phase, a few words on.
  task automatic arm_tracking(input int ch);
    longint word;
    word              = 1000 + rnd_below(1000);
    next_word[ch]     = word;
    start_sample[ch]  = 16 * word + rnd_below(16);
    start_pend[ch]    = 1'b1;
    rate[ch]          = fast[ch] ? CODE_RATE_MAX : new_rate();
    anchor[ch]        = (start_phase[ch] >>> 32) - WIN_ANCHOR;
    noise_state[ch]   = 15'h7FFF ^ 15'(ch);
    noise_next[ch]    = anchor[ch];
  endtask

  // Stop a channel, give it new settings and a new start, and prime it.
  task automatic restart_channel(input int ch, input int style);
    stop_req[ch] = 1'b1;
    while (busy[ch]) begin
      @(negedge clk);
    end
    active[ch] = 1'b0;
    host_lock_take();
    chan_idle[ch] = 1'b1;
    choose_channel(ch, style);
    write_channel(ch);
    chan_idle[ch] = 1'b0;
    host_lock_give();
    send_prime(ch);
    while (!primed[ch]) begin
      @(negedge clk);
    end
    arm_tracking(ch);
    stop_req[ch] = 1'b0;
    active[ch]   = 1'b1;
  endtask

  // Cases inside the unit, seen through its hierarchy
  int cover_prime_held = 0;  // cycles a prime write waited for a channel still in flight
  int cover_cfg_under_pf = 0;  // register writes to a channel whose context read still waits

  always @(posedge clk) begin
    if (rst_n) begin
      cover_prime_held += int'(u_dut.prime_wr_vld && u_dut.prime_hazard);
      if (u_dut.u_cfg.write) begin
        for (int n = 0; n < 2; n++) begin
          cover_cfg_under_pf += int'(u_dut.pfq_vld_r[n] && u_dut.pfq_chan_r[n] == u_dut.u_cfg.chan);
        end
      end
    end
  end

  // Registers freed by a stop while the last run still waits for its context: the run keeps the
  // settings it was prefetched with.
  int early_writes = 0;
  int early_primes = 0;

  function automatic bit planned(input int ch);
    for (int n = 0; n < plans; n++) begin
      if (plan_ch[n] == ch) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic early_config_write(input int ch);
    logic [31:0] value;
    for (int wait_cycles = 0; wait_cycles < 400 && !planned(ch); wait_cycles++) begin
      @(negedge clk);
    end
    stop_req[ch] = 1'b1;
    if (!planned(ch)) begin
      return;
    end
    host_lock_take();
    chan_idle[ch] = 1'b1;
    spacing[ch] = spacing[ch] == 1638 ? 32768 : 1638;
    boc_en[ch] = !boc_en[ch] && prn_check[ch] == 0;
    value = {2'd0, 14'(short_cycle[ch]), 12'd0, 1'b0, boc_en[ch], sec_en[ch], mode[ch]};
    reg_write_check(ch, 6, 32'(spacing[ch]));
    reg_write_check(ch, 0, value);
    chan_idle[ch] = 1'b0;
    host_lock_give();
    early_writes++;
  endtask

  // A new start primed while the channel's last run is still on its way: the new context must
  // not be written before that run's write-back. The code stays, the start phase moves.
  task automatic early_prime(input int ch);
    int chip;
    for (int wait_cycles = 0; wait_cycles < 400 && !planned(ch); wait_cycles++) begin
      @(negedge clk);
    end
    stop_req[ch] = 1'b1;
    if (!busy[ch] || start_pend[ch]) begin
      return;
    end
    // a short Gold fast-forward, so the prime is ready while the run still goes
    chip = rnd_below(mode[ch] ? code_len[ch] : 16);
    start_phase[ch] = (longint'(chip) << 32) | longint'(rnd());
    send_prime(ch);
    while (busy[ch]) begin
      @(negedge clk);
      if (primed[ch]) begin
        fail($sformatf("channel %0d primed before its last run retired", ch));
      end
    end
    while (!primed[ch]) begin
      @(negedge clk);
    end
    active[ch] = 1'b0;
    arm_tracking(ch);
    stop_req[ch] = 1'b0;
    active[ch] = 1'b1;
    early_primes++;
  endtask

  // CODE RAM CONTENTS
  task automatic load_code_ram();
    int word;
    int lengths[$] = '{64, 65, 66, 95, 4092, 1023, 10230, 127, 2046, 16383};
    int sec_lengths[$] = '{1, 4, 20, 25, 32, 33, 100, 1000, 1024};
    word = 0;
    foreach (lengths[n]) begin
      mem_regions.push_back(word);
      mem_region_len.push_back(lengths[n]);
      word += (lengths[n] + 31) / 32;
    end
    foreach (sec_lengths[n]) begin
      sec_regions.push_back(word);
      sec_region_len.push_back(sec_lengths[n]);
      word += (sec_lengths[n] + 31) / 32;
    end
    if (word > HOST_BASE) begin
      $fatal(1, "code regions overflow");
    end
    // Unwritten words are unknown, so only loaded words are ever read back.
    for (int w = 0; w < word; w++) begin
      img[w] = rnd();
      host_write(cram_addr(w), img[w]);
    end
    for (int w = HOST_BASE; w < CRAM_WORDS; w++) begin
      img[w] = rnd();
      host_write(cram_addr(w), img[w]);
    end
    code_words = word;
    for (int n = 0; n < 64; n++) begin
      int w;
      w = rnd_below(word);
      host_read_check(cram_addr(w), img[w]);
    end
  endtask

  // HOST TRAFFIC UNDER LOAD
  bit host_traffic_on = 1'b0;

  task automatic host_traffic();
    while (host_traffic_on) begin
      int pick;
      host_lock_take();
      pick = rnd_below(10);
      if (pick < 4) begin
        int w;
        w = HOST_BASE + rnd_below(CRAM_WORDS - HOST_BASE);
        img[w] = rnd();
        host_write(cram_addr(w), img[w]);
      end else if (pick < 8) begin
        int w;
        w = HOST_BASE + rnd_below(CRAM_WORDS - HOST_BASE);
        host_read_check(cram_addr(w), img[w]);
      end else if (pick == 8) begin
        int ch;
        ch = rnd_below(TEST_CH);
        if (!chan_idle[ch]) begin
          reg_write_check(ch, rnd_below(7), rnd());
        end
      end else begin
        int ch;
        ch = TEST_CH + rnd_below(NUM_CHAN - TEST_CH);
        reg_write_check(ch, rnd_below(7), rnd());
      end
      host_lock_give();
      repeat (2 + rnd_below(3)) @(negedge clk);
    end
  endtask

  // REGISTER CHECKS
  task automatic register_checks();
    logic [31:0] rdata;
    for (int ch = 0; ch < NUM_CHAN; ch++) begin
      for (int index = 0; index < 7; index++) begin
        regs[ch][index] = index == 6 ? 32'(SPACING_RESET) : 32'h0;
      end
    end
    for (int n = 0; n < 4; n++) begin
      int ch;
      ch = rnd_below(NUM_CHAN);
      for (int index = 0; index < 7; index++) begin
        host_read_check(ch_addr(ch, index), regs[ch][index]);
      end
    end

    // spacing clamp
    reg_write_check(5, 6, 32'd0);
    reg_write_check(5, 6, 32'd1637);
    reg_write_check(5, 6, 32'd1638);
    reg_write_check(5, 6, 32'd32768);
    reg_write_check(5, 6, 32'd32769);
    reg_write_check(5, 6, 32'hFFFF_FFFF);
    reg_write_check(5, 6, 32'd20000);

    // owner with and without the loop engine
    has_loop = 1'b1;
    reg_write_check(9, 0, 32'hF);
    if (owner != 64'(1) << 9) begin
      fail("owner bit not exported");
    end
    has_loop = 1'b0;
    @(negedge clk);
    if (owner != '0) begin
      fail("owner exported without the loop engine");
    end
    host_read_check(ch_addr(9, 0), 32'h7);
    reg_write_check(9, 0, 32'hF);
    has_loop = 1'b1;
    @(negedge clk);
    if (owner != '0) begin
      fail("owner kept from a write without the loop engine");
    end
    reg_write_check(9, 0, 32'h8);
    reg_write_check(9, 0, 32'h0);

    // vector mode with and without the loop engine
    reg_write_check(11, 0, 32'h38);
    if (vec_mode[11] != 2'd3 || vec_mode[10] != 2'd0) begin
      fail("vector mode not exported");
    end
    reg_write_check(11, 0, 32'h18);
    if (vec_mode[11] != 2'd1) begin
      fail("vector mode not rewritten");
    end
    has_loop = 1'b0;
    @(negedge clk);
    if (vec_mode != '0) begin
      fail("vector mode exported without the loop engine");
    end
    host_read_check(ch_addr(11, 0), 32'h0);
    reg_write_check(11, 0, 32'h20);
    has_loop = 1'b1;
    @(negedge clk);
    if (vec_mode != '0) begin
      fail("vector mode kept from a write without the loop engine");
    end
    reg_write_check(11, 0, 32'h0);

    // every field of a few channels
    for (int n = 0; n < 6; n++) begin
      int ch;
      ch = rnd_below(NUM_CHAN);
      for (int index = 0; index < 7; index++) begin
        reg_write_check(ch, index, rnd());
      end
    end

    // write while busy
    chan_idle[33] = 1'b0;
    reg_write_check(33, 1, 32'h1234_5678);
    reg_write_check(33, 6, 32'd3000);
    chan_idle[33] = 1'b1;
    reg_write_check(33, 6, 32'd3000);

    // CH_STATUS and unmapped bytes of the range read as zero here
    host_access(1'b0, ch_addr(3, 7), '0, rdata);
    if (rdata !== '0) begin
      fail("CH_STATUS slot did not read zero");
    end
  endtask

  // MAIN
  initial begin
    reg_req    = '0;
    chan_idle  = '1;
    has_loop   = 1'b1;
    prime_vld  = 1'b0;
    prime      = '0;
    acq_vld    = 1'b0;
    acq_addr   = '0;
    req        = '0;
    pf         = '0;
    for (int ch = 0; ch < TEST_CH; ch++) begin
      active[ch]   = 1'b0;
      busy[ch]     = 1'b0;
      stop_req[ch] = 1'b0;
      primed[ch]   = 1'b0;
      fast[ch]     = 1'b0;
    end
    for (int s = 0; s < 8; s++) begin
      exp_vld[s] = 1'b0;
    end
    if ($value$plusargs("seed=%h", rng)) begin
      $display("seed %h", rng);
      if (rng == 0) begin
        $fatal(1, "seed 0 stalls the generator");
      end
    end
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    register_checks();
    load_code_ram();
    $display("registers and code RAM load done at cycle %0d", cyc);

    // first set: the two ICD checks, then a mix, primed back to back
    for (int ch = 0; ch < TEST_CH; ch++) begin
      chan_idle[ch] = 1'b1;
      choose_channel(ch, ch < 2 ? ch : (ch < 5 ? 2 + ch % 3 : (ch == 9 ? 6 : 4 + ch % 2)));
      if (ch < 2) begin
        start_phase[ch] = 0;
      end
      if (ch == 4) begin
        // a short cycle of a few chips, which reloads G1 more than once in a block
        short_cycle[ch] = 1 + rnd_below(7);
        regs[ch][0][29:16] = 14'(short_cycle[ch]);
        build_gold(ch);
      end
      if (ch == 9) begin
        // an L5-style start past the XA reload
        start_phase[ch] = (longint'(8190 + rnd_below(2040)) << 32) | longint'(rnd());
      end
      if (ch == 3) begin
        // the longest Gold fast-forward
        code_len[ch] = 16383;
        build_gold(ch);
        start_phase[ch] = (longint'(16382) << 32) | longint'(rnd());
      end
      write_channel(ch);
      chan_idle[ch] = 1'b0;
    end
    for (int ch = 0; ch < TEST_CH; ch++) begin
      send_prime(ch);
    end
    for (int ch = 0; ch < TEST_CH; ch++) begin
      while (!primed[ch]) begin
        @(negedge clk);
      end
      arm_tracking(ch);
      if (ch < 2) begin
        rate[ch] = 32'd1 << 27;
      end
      active[ch] = 1'b1;
    end
    $display("first primes done at cycle %0d", cyc);

    // runs of every length with host and acquisition load
    acq_on     = 1'b1;
    traffic_on = 1'b1;
    host_traffic_on = 1'b1;
    fork
      host_traffic();
    join_none
    for (int style = 0; style < 18; style++) begin
      run_style  = style % 3;
      corr_delay = (style / 3) * 11 / 5;
      acq_full   = style % 2 == 1;
      repeat (2000) @(negedge clk);
      $display("run style %0d, correlator delay %0d, full acquisition load %0d: %0d blocks by cycle %0d",
               run_style, corr_delay, acq_full, blocks_checked, cyc);
    end

    // restarts at every kind of phase, one channel at a time
    for (int n = 0; n < RESTARTS; n++) begin
      int ch;
      ch = rnd_below(TEST_CH);
      run_style  = rnd_below(3);
      corr_delay = rnd_below(12);
      acq_full   = rnd_below(2) == 0;
      case (n % 3)
        0: early_config_write(ch);
        1: begin
          run_style = 2;
          early_prime(ch);
        end
        default: ;
      endcase
      restart_channel(ch, rnd_below(7));
      repeat (200 + rnd_below(800)) @(negedge clk);
    end

    // one L5-style channel alone at the top rate, from past the XA reload over several periods
    for (int ch = 0; ch < TEST_CH; ch++) begin
      stop_req[ch] = 1'b1;
    end
    for (int ch = 0; ch < TEST_CH; ch++) begin
      while (busy[ch]) begin
        @(negedge clk);
      end
    end
    begin
      localparam int L5_CH = 9;
      longint first_chip;
      longint deadline;
      run_style = 2;
      corr_delay = rnd_below(12);
      active[L5_CH] = 1'b0;
      host_lock_take();
      chan_idle[L5_CH] = 1'b1;
      choose_channel(L5_CH, 6);
      start_phase[L5_CH] = (longint'(8190 + 500 + rnd_below(1500)) << 32) | longint'(rnd());
      write_channel(L5_CH);
      chan_idle[L5_CH] = 1'b0;
      host_lock_give();
      send_prime(L5_CH);
      while (!primed[L5_CH]) begin
        @(negedge clk);
      end
      fast[L5_CH] = 1'b1;
      arm_tracking(L5_CH);
      first_chip = anchor[L5_CH];
      stop_req[L5_CH] = 1'b0;
      active[L5_CH] = 1'b1;
      deadline = cyc + 200_000;
      while (anchor[L5_CH] - first_chip < 3 * 10230 + 64 && cyc < deadline) begin
        @(negedge clk);
      end
      cover_l5_periods = int'((anchor[L5_CH] - first_chip) / 10230);
      $display("L5-style channel ran from chip %0d over %0d periods by cycle %0d", first_chip,
               cover_l5_periods, cyc);
      fast[L5_CH] = 1'b0;
    end

    // every start chip of the shortest memory code
    for (int chip = 0; chip < 64; chip++) begin
      int ch;
      ch = chip % TEST_CH;
      stop_req[ch] = 1'b1;
      while (busy[ch]) begin
        @(negedge clk);
      end
      active[ch] = 1'b0;
      host_lock_take();
      chan_idle[ch] = 1'b1;
      choose_channel(ch, 4);
      mem_base[ch] = mem_regions[0];
      code_len[ch] = mem_region_len[0];
      regs[ch][4] = 32'(mem_base[ch]);
      start_phase[ch] = (longint'(chip) << 32) | longint'(rnd());
      write_channel(ch);
      chan_idle[ch] = 1'b0;
      host_lock_give();
      send_prime(ch);
      while (!primed[ch]) begin
        @(negedge clk);
      end
      arm_tracking(ch);
      stop_req[ch] = 1'b0;
      active[ch] = 1'b1;
      repeat (100) @(negedge clk);
    end

    // drain
    host_traffic_on = 1'b0;
    while (host_lock) begin
      @(negedge clk);
    end
    for (int ch = 0; ch < TEST_CH; ch++) begin
      stop_req[ch] = 1'b1;
    end
    while (plans != 0 || run_vld) begin
      @(negedge clk);
    end
    repeat (20) @(negedge clk);
    for (int ch = 0; ch < TEST_CH; ch++) begin
      if (busy[ch]) begin
        fail($sformatf("channel %0d never retired", ch));
      end
    end
    traffic_on = 1'b0;
    acq_on = 1'b0;
    repeat (10) @(negedge clk);

    $display("blocks %0d, ICD chips %0d, primes %0d, host accesses %0d (longest %0d cycles)",
             blocks_checked, icd_checked, primes_done, host_accesses, max_host_lat);
    $display("acquisition reads %0d, one-block runs %0d, back-to-back runs %0d", acq_reads,
             single_runs, back_to_back);
    $display("coverage: 1-chip %0d, 0.05-chip %0d, rate 0 %0d, top rate %0d, memory+secondary+BOC %0d",
             cover_spacing_wide, cover_spacing_narrow, cover_rate_zero, cover_rate_top,
             cover_mem_sec_boc);
    $display("coverage: Gold+secondary %0d, long Gold primes %0d, primes at the period edge %0d",
             cover_gold_sec, cover_long_gold, cover_start_edge);
    $display("coverage: settings written under a waiting run %0d, primes under a running channel %0d",
             early_writes, early_primes);
    $display("coverage: prime writes held %0d cycles, register writes under a queued prefetch %0d",
             cover_prime_held, cover_cfg_under_pf);
    $display("coverage: short-cycle primes past SC %0d, short cycles under 8 chips %0d, L5 periods %0d",
             cover_short_start, cover_short_tiny, cover_l5_periods);
    if (icd_checked < 20 || cover_spacing_wide == 0 || cover_spacing_narrow == 0 ||
        cover_rate_zero == 0 || cover_rate_top == 0 || cover_mem_sec_boc == 0 ||
        cover_gold_sec == 0 || cover_long_gold == 0 || cover_start_edge < 10 ||
        single_runs == 0 || back_to_back == 0 || max_host_lat < 32 || early_writes == 0 ||
        early_primes == 0 || cover_prime_held == 0 || cover_cfg_under_pf == 0 ||
        cover_short_start < 2 || cover_short_tiny == 0 || cover_l5_periods < 3) begin
      fail("a case of the plan was not reached");
    end
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
