`timescale 1ns / 1ps

module tb;
  import chb_pkg::*;
  import chb_acq_pkg::*;

  localparam longint SEED = 64'h5EED_DE7E_C700_0003;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int NO_PEAK = 99999;  // dwell plan: a dwell of noise only
  localparam int ABORT_DWELL = 100;  // abort row: abort in dwell (row - 100) instead
  localparam int ABORT_MID = -10;  // abort row: abort within the last frame of row (-10 - row)
  localparam int ABORT_END = -50;  // abort row: abort just after the last frame of row (-50 - row)

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  acq_req_t i_req = '0;
  logic i_start = 1'b0;
  acq_abort_t i_abort = '0;
  widx_t i_wr_word = '0;
  widx_t i_wr_word2 = '0;
  fft_cell_t i_cell = '0;
  dwell_start_t i_dwell_start = '0;
  verdict_t o_verdict;
  logic o_done;
  logic [REC_ACQ_HEAD_WORDS-1:0][63:0] o_result_words;
  logic o_hand_vld;
  arm_t o_hand;
  logic i_hand_ready = 1'b0;
  arm_result_t i_hand_result = '0;
  rec_word_t o_rec;
  logic i_rec_ready = 1'b0;

  always #1.25 i_clk = !i_clk;

  chb_det dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_req         (i_req),
      .i_start       (i_start),
      .i_abort       (i_abort),
      .i_wr_word     (i_wr_word),
      .i_wr_word2    (i_wr_word2),
      .i_cell        (i_cell),
      .i_dwell_start (i_dwell_start),
      .o_verdict     (o_verdict),
      .o_done        (o_done),
      .o_result_words(o_result_words),
      .o_hand_vld    (o_hand_vld),
      .o_hand        (o_hand),
      .i_hand_ready  (i_hand_ready),
      .i_hand_result (i_hand_result),
      .o_rec         (o_rec),
      .i_rec_ready   (i_rec_ready)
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

  // REFERENCE MODEL
  // Written from the specification, in plain wide arithmetic.
  typedef longint unsigned cell_t;

  int errors = 0;
  int num_bins;
  int log_bins;
  cell_t row_sum[4096];
  cell_t peak_value, second_value, total;
  int peak_bin, peak_dopp, peak_phase, second_bin;

  function automatic int distance(input int a, input int b);
    int d = a > b ? a - b : b - a;
    return d < num_bins - d ? d : num_bins - d;
  endfunction

  // q = floor(|z|^2 * 2^(22 - 2 * e)) with e = s0 + g, taken as 7 below the legal range
  function automatic cell_t power(input int re, input int im, input int exp);
    longint unsigned sq = longint'(re) * longint'(re) + longint'(im) * longint'(im);
    int legal = exp < 7 ? 7 : exp;
    return legal <= 11 ? sq << (22 - 2 * legal) : sq >> (2 * legal - 22);
  endfunction

  function automatic longint unsigned dwell_peak_field(input cell_t peak);
    return peak > 64'hFFFF_FFFF ? 64'hFFFF_FFFF : peak;
  endfunction

  function automatic void visit(input int dopp, input int phase, input int excl);
    for (int k = 0; k < num_bins; k++) begin
      cell_t v = row_sum[k];
      total += v;
      if (v > peak_value) begin
        if (distance(k, peak_bin) > excl) begin
          second_value = peak_value;
          second_bin   = peak_bin;
        end
        peak_value = v;
        peak_bin   = k;
        peak_dopp  = dopp;
        peak_phase = phase;
      end else if (v > second_value && distance(k, peak_bin) > excl) begin
        second_value = v;
        second_bin   = k;
      end
    end
  endfunction

  function automatic bit above(input cell_t peak, input int factor, input cell_t sum,
                               input int thresh);
    logic [127:0] left = 128'(peak) * 128'(factor) * 128'd256;
    logic [127:0] right = 128'(thresh) * 128'(sum >> log_bins);
    return left > right;
  endfunction

  // STIMULUS
  // A frame of B cells carries noise, and one bin carries a peak when peak_at >= 0. With
  // abort_cell >= 0 the abort comes with that cell, and the frame ends there. From B on, the
  // abort comes (abort_cell - B) cycles after the cycle that follows the last cell.
  int abort_cell = -1;
  bit aborted = 1'b0;

  // With one_scale, the cells of each frame are one correlation seen at the frame's own
  // exponent, z = r * 2^(s0 + g - 11), so the powers of every frame land on the scale of r.
  bit one_scale = 1'b0;
  int saturated_dwells = 0;

  // With shoulder > 0, the bins up to shoulder away from a peak fall off from it in even steps,
  // so the second peak lands just outside the exclusion.
  int shoulder = 0;

  function automatic int at_exponent(input int value, input int exp);
    return exp >= 11 ? value <<< (exp - 11) : value >>> (11 - exp);
  endfunction

  task automatic send_frame(input int dopp, input int phase, input int block, input int blocks,
                            input bit last, input bit dwell, input int peak_at,
                            input int peak_amp, input int noise);
    int exp = one_scale ? 9 + pick(5) : 7 + pick(9);
    int gain = pick(4);
    int gap = pick(4);
    fft_cell_t point = '0;
    if (gap > 0) begin
      i_cell <= '0;
      repeat (gap) @(posedge i_clk);
    end
    for (int k = 0; k < num_bins; k++) begin
      int re = pick(2 * noise + 1) - noise;
      int im = pick(2 * noise + 1) - noise;
      if (k == peak_at) begin
        re = peak_amp;
        im = -peak_amp / 2;
      end else if (peak_at >= 0 && shoulder > 0 && distance(k, peak_at) <= shoulder) begin
        re = peak_amp / (shoulder + 1) * (shoulder + 1 - distance(k, peak_at));
        im = -re / 2;
      end
      if (one_scale) begin
        re = at_exponent(re, exp + gain);
        im = at_exponent(im, exp + gain);
      end
      point.vld             = 1'b1;
      point.sop             = k == 0;
      point.eop             = k == num_bins - 1;
      point.exp.s0          = EXP_W'(exp);
      point.exp.gain        = GAIN_W'(gain);
      point.tag.dwell       = dwell;
      point.tag.dopp        = DOPP_W'(dopp);
      point.tag.phase       = PHASE_W'(phase);
      point.tag.blk_first   = block == 0;
      point.tag.blk_last    = block == blocks - 1;
      point.tag.search_last = last;
      point.re              = FFT_DW'(re);
      point.im              = FFT_DW'(im);
      i_cell <= point;
      row_sum[k] = (block == 0 ? 0 : row_sum[k]) + power(re, im, exp + gain);
      if (k == abort_cell) i_abort <= '{vld: 1'b1, error: ACQ_ERR_BREAK};
      @(posedge i_clk);
      if (k == abort_cell) begin
        i_abort <= '0;
        i_cell  <= '0;
        aborted = 1'b1;
        break;
      end
    end
    if (abort_cell >= num_bins) begin
      i_cell <= '0;
      repeat (abort_cell - num_bins) @(posedge i_clk);
      i_abort <= '{vld: 1'b1, error: ACQ_ERR_BREAK};
      @(posedge i_clk);
      i_abort <= '0;
      aborted = 1'b1;
    end
  endtask

  task automatic idle_cells();
    i_cell <= '0;
  endtask

  // HANDOFF AND RECORD
  longint unsigned words[$];
  int hand_outcome = 0;
  int hand_seen = 0;
  int wide_hands = 0;  // handoffs of wide searches
  int wrapped_hands = 0;  // of those, S_h past 2^48 and C0 before it
  int stream_records[4];  // records by stream
  int stream_error_records = 0;  // records of an error on stream 1 or 2
  arm_t hand_seen_arm;

  always @(posedge i_clk) begin
    i_rec_ready <= pick(4) != 0;
    if (o_rec.vld && i_rec_ready) begin
      if ((words.size() == 0) != o_rec.sop) begin
        $display("ERROR: sop on word %0d", words.size());
        errors++;
      end
      words.push_back(o_rec.data);
    end
  end

  initial begin
    forever begin
      @(posedge i_clk);
      if (o_hand_vld && !i_hand_ready && pick(3) == 0) begin
        i_hand_ready <= 1'b1;
        hand_seen_arm = o_hand;
        hand_seen++;
        @(posedge i_clk);
        i_hand_ready <= 1'b0;
        repeat (3 + pick(5)) @(posedge i_clk);
        i_hand_result <= '{
            vld: 1'b1,
            chan: hand_seen_arm.chan,
            op: OP_START,
            result: cmd_result_e'(hand_outcome),
            discarded: 2'b00
        };
        @(posedge i_clk);
        i_hand_result <= '0;
      end
    end
  end

  task automatic check(input string what, input longint unsigned seen,
                       input longint unsigned expected);
    if (seen !== expected) begin
      $display("ERROR: %s seen %h expected %h", what, seen, expected);
      errors++;
    end
  endtask

  // ONE SEARCH
  // code_len sets L, or 0 for a random L from B/2 to B - 1.
  int code_len = 0;
  // wide_case: 1 searches the wide stream, 2 the wide stream with S_h past the end of the index
  int wide_case = 0;
  // plan: for each dwell, the offset of its peak from the search peak (or 0 for no peak)
  task automatic run_search(input int size, input int dopp_cnt, input int phases, input int coh,
                            input int blocks, input int conf_m, input int conf_n,
                            input int thresh, input int excl, input bit hand_en,
                            input int outcome, input int peak_amp, input int abort_row,
                            input int dwell_offset[$]);
    int factor;
    int dwells = 0;
    int passed = 0;
    int failed = 0;
    bit search_above;
    bit detected = 1'b0;
    bit done_decided;
    int plan_bin;
    int plan_dopp;
    int plan_phase;
    longint unsigned dwell_words[$];
    longint unsigned expected[$];
    longint unsigned rate, phase0, rc, rp, sh, phih;
    logic signed [127:0] wide;
    logic [127:0] wide_u;
    int error = 0;
    int row = 0;
    bit armed;
    int excl_eff;

    num_bins = 1024 << size;
    log_bins = 10 + size;
    factor = dopp_cnt * phases;
    hand_outcome = outcome;
    words.delete();
    hand_seen = 0;

    i_req = '0;
    i_req.code.size = FFT_SIZE_W'(size);
    i_req.code.len = CODE_INT_W'(num_bins - 1 - pick(num_bins / 2));
    if (code_len != 0) i_req.code.len = CODE_INT_W'(code_len);
    excl_eff = num_bins / int'(i_req.code.len);
    if (excl > excl_eff) excl_eff = excl;
    i_req.stream = wide_case != 0 ? STREAM_WIDE : stream_t'(pick(3));
    i_req.cap_idx = sidx_t'(64'd16 * 64'd1000 + longint'(pick(16)));
    i_wr_word = widx_t'(5000 + pick(1000));
    i_wr_word2 = widx_t'(10000 + pick(2000));
    // A wide search near the end of the index, so that S_h wraps past 2^48 while C0 does not
    if (i_req.stream == STREAM_WIDE && (wide_case == 2 || (wide_case == 0 && pick(2) == 0))) begin
      i_wr_word2 = widx_t'((64'd1 << WIDX_W) - 64'(pick(3000)));
      i_req.cap_idx = sidx_t'(64'd16 * 64'(i_wr_word2 - widx_t'(4000)) + longint'(pick(16)));
    end
    i_req.dec_step = 32'(next_random());
    i_req.dopp_start = 32'(next_random());
    i_req.dopp_step = 32'(next_random()) >>> 8;
    i_req.dopp_cnt = 7'(dopp_cnt);
    i_req.phases_m1 = 2'(phases - 1);
    i_req.coh = 4'(coh);
    i_req.ncoh = 5'(blocks);
    i_req.thresh = 16'(thresh);
    i_req.conf_m = 4'(conf_m);
    i_req.conf_n = 4'(conf_n);
    i_req.excl = 12'(excl);
    i_req.chip_rate = 32'(next_random());
    i_req.carr_center = 32'(next_random());
    i_req.aid = 32'h0002_A8F1;
    i_req.hand_en = hand_en;
    i_req.hand_chan = 6'(pick(64));
    i_req.hand_int = 5'(1 + pick(20));
    i_req.hand_lead = 16'(pick(65536));

    plan_dopp = pick(dopp_cnt);
    plan_phase = pick(phases);
    plan_bin = pick(num_bins);

    @(posedge i_clk);
    i_start <= 1'b1;
    @(posedge i_clk);
    i_start <= 1'b0;

    // SEARCH
    peak_value = 0;
    second_value = 0;
    total = 0;
    peak_bin = 0;
    peak_dopp = 0;
    peak_phase = 0;
    second_bin = 0;
    for (int dopp = 0; dopp < dopp_cnt; dopp++) begin
      for (int phase = 0; phase < phases; phase++) begin
        if (row == abort_row) begin
          idle_cells();
          repeat (1 + pick(num_bins)) @(posedge i_clk);
          i_abort <= '{vld: 1'b1, error: ACQ_ERR_BREAK};
          @(posedge i_clk);
          i_abort <= '0;
          error = 3;
          break;
        end
        for (int block = 0; block < blocks; block++) begin
          bit here = dopp == plan_dopp && phase == plan_phase;
          aborted = 1'b0;
          abort_cell = -1;
          if (block == blocks - 1 && abort_row <= ABORT_MID && abort_row > ABORT_END
              && row == ABORT_MID - abort_row) begin
            abort_cell = 8 + pick(num_bins - 16);
          end
          if (block == blocks - 1 && abort_row <= ABORT_END && row == ABORT_END - abort_row) begin
            abort_cell = num_bins + pick(3);
          end
          send_frame(dopp, phase, block, blocks, dopp == dopp_cnt - 1 && phase == phases - 1,
                     1'b0, here ? plan_bin : -1, peak_amp, one_scale ? 40 : 300);
          abort_cell = -1;
        end
        if (aborted) begin
          error = 3;
          break;
        end
        visit(dopp, phase, excl_eff);
        row++;
      end
      if (error != 0) break;
    end
    idle_cells();

    if (error == 0 && one_scale) begin
      check("peak bin on one scale", longint'(peak_bin), longint'(plan_bin));
      check("peak row on one scale", longint'({peak_dopp, peak_phase}),
            longint'({plan_dopp, plan_phase}));
    end

    if (error == 0) begin
      search_above = above(peak_value, factor, total, thresh);
      wait (o_verdict.vld);
      check("search verdict", {o_verdict.dwell, 6'(o_verdict.dopp), 2'(o_verdict.phase)},
            {conf_n != 0 && search_above, 6'(peak_dopp), 2'(peak_phase)});
      @(posedge i_clk);
      detected = conf_n == 0 && search_above;
      done_decided = !(conf_n != 0 && search_above);

      // DWELLS
      while (!done_decided) begin
        cell_t dwell_peak = 0;
        cell_t dwell_sum = 0;
        int dwell_bin = 0;
        int offset = dwell_offset.size() > dwells ? dwell_offset[dwells] : NO_PEAK;
        int period = pick(65536);
        bit dwell_above, pass;
        repeat (pick(20)) @(posedge i_clk);
        i_dwell_start <= '{vld: 1'b1, period: 16'(period)};
        @(posedge i_clk);
        i_dwell_start <= '0;
        if (abort_row == ABORT_DWELL + dwells) begin
          repeat (pick(3000)) @(posedge i_clk);
          i_abort <= '{vld: 1'b1, error: ACQ_ERR_ABORT};
          @(posedge i_clk);
          i_abort <= '0;
          error = 4;
          break;
        end
        for (int block = 0; block < blocks; block++) begin
          send_frame(peak_dopp, peak_phase, block, blocks, 1'b1, 1'b1,
                     offset == NO_PEAK ? -1 : (peak_bin + offset + num_bins) % num_bins, peak_amp,
                     one_scale ? 40 : 300);
        end
        idle_cells();
        for (int k = 0; k < num_bins; k++) begin
          dwell_sum += row_sum[k];
          if (row_sum[k] > dwell_peak) begin
            dwell_peak = row_sum[k];
            dwell_bin  = k;
          end
        end
        dwell_above = above(dwell_peak, 1, dwell_sum, thresh);
        pass = dwell_above && distance(dwell_bin, peak_bin) <= 1;
        dwell_words.push_back({32'(dwell_peak_field(dwell_peak)), 2'b00, pass, dwell_above,
                               12'(dwell_bin), 16'(period)});
        if (dwell_peak > 64'hFFFF_FFFF) saturated_dwells++;
        dwells++;
        if (pass) passed++;
        else failed++;
        done_decided = passed == conf_m || failed == conf_n - conf_m + 1;
        detected = passed == conf_m;
        wait (o_verdict.vld);
        check("dwell verdict", {o_verdict.dwell, 6'(o_verdict.dopp), 2'(o_verdict.phase)},
              {!done_decided, 6'(peak_dopp), 2'(peak_phase)});
        @(posedge i_clk);
      end
    end

    wait (o_done);
    @(posedge i_clk);

    // EXPECTED RECORD
    rate = 64'(32'(i_req.dopp_start + 32'(peak_dopp) * i_req.dopp_step));
    phase0 = ((64'(4 * num_bins) - 64'(4 * peak_bin + peak_phase)) % 64'(4 * num_bins))
        * 64'(i_req.code.len) * (64'd1 << 32) / 64'(4 * num_bins);
    wide = $signed({{96{rate[31]}}, rate[31:0]}) * $signed({96'd0, i_req.dec_step});
    rc = 64'(32'(wide >>> 32));
    wide = ($signed({{96{rc[31]}}, rc[31:0]}) - $signed({{96{i_req.carr_center[31]}},
                                                           i_req.carr_center}))
        * $signed({96'd0, i_req.aid});
    rp = 64'(32'(i_req.chip_rate + 32'(wide >>> 32)));
    // S_h = 16 * (W + lead) modulo 2^48, with the wide stream's count on the wide stream
    sh = 64'(48'(64'd16 * (64'(i_req.stream == STREAM_WIDE ? i_wr_word2 : i_wr_word)
                           + 64'(i_req.hand_lead))));
    wide_u = (128'(phase0) + 128'(rp) * 128'(48'(sh - 64'(i_req.cap_idx))))
        % (128'(i_req.code.len) << 32);
    phih = 64'(wide_u);
    armed = hand_seen != 0 && outcome == 0;

    expected.delete();
    expected.push_back({4'(hand_seen != 0 ? outcome : 0), 4'(error), detected, armed,
                        6'(hand_seen != 0 ? i_req.hand_chan : 0), 16'd0, 12'd0,
                        12'(10 + dwells), 8'h03});
    expected.push_back({14'd0, 2'(i_req.stream), 48'(i_req.cap_idx)});
    if (error == 0 || abort_row >= ABORT_DWELL) begin
      expected.push_back({4'd0, 12'(peak_bin), 2'(peak_phase), 46'(phase0)});
      expected.push_back({16'd0, 4'(dwells), 4'(passed), 1'b0, search_above, 6'(peak_dopp),
                          32'(rate)});
      expected.push_back(64'(peak_value));
      expected.push_back({4'd0, 12'(second_bin), 48'(second_value)});
      expected.push_back(total >> log_bins);
    end else begin
      repeat (5) expected.push_back(64'd0);
    end
    if (armed) begin
      expected.push_back(sh);
      expected.push_back({32'(rp), 32'(rc)});
      expected.push_back(phih);
    end else begin
      repeat (3) expected.push_back(64'd0);
    end
    foreach (dwell_words[g]) expected.push_back(dwell_words[g]);

    check("record length", longint'(words.size()), longint'(expected.size()));
    foreach (expected[w]) begin
      if (w < words.size()) check($sformatf("record word %0d", w), words[w], expected[w]);
      if (w < REC_ACQ_HEAD_WORDS) check($sformatf("result word %0d", w), o_result_words[w],
                                        expected[w]);
    end
    if (hand_seen != 0) begin
      check("hand sample", longint'(hand_seen_arm.idx), sh);
      check("hand chan", longint'(hand_seen_arm.chan), longint'(i_req.hand_chan));
      check("hand stream", longint'(hand_seen_arm.start.stream), longint'(i_req.stream));
      if (i_req.stream == STREAM_WIDE) wide_hands++;
      if (i_req.stream == STREAM_WIDE && sh < 64'(i_req.cap_idx)) wrapped_hands++;
      check("hand phase", longint'(hand_seen_arm.start.code_phase), phih);
    end
    stream_records[i_req.stream]++;
    if (error != 0 && i_req.stream != 0) stream_error_records++;
    check("exclusion", longint'(dut.excl_r), longint'(excl_eff));
    check("handoff offered", longint'(hand_seen),
          longint'(error == 0 && detected && hand_en ? 1 : 0));
    $display("search: size %0d, L %0d, X %0d, rows %0d, blocks %0d, peak %0d at %0d, second at %0d, above %0d, dwells %0d, detected %0d, error %0d",
             size, i_req.code.len, excl_eff, dopp_cnt * phases, blocks, peak_value, peak_bin,
             second_bin, search_above, dwells, detected, error);
  endtask

  // WATCHDOG
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge i_clk);
    $display("ERROR: watchdog");
    $display("FAIL");
    $finish;
  end

  // TESTS
  initial begin
    int none[$];
    repeat (4) @(posedge i_clk);
    i_rst_n <= 1'b1;
    repeat (4) @(posedge i_clk);

    // Confirmed after a pass, a fail and a pass, with an accepted handoff
    run_search(0, 2, 2, 1, 2, 2, 3, 2000, 3, 1'b1, 0, 6000, -1, '{1, 200, -1});
    // Rejected at the first failed dwell
    run_search(0, 3, 1, 1, 3, 2, 2, 2000, 2, 1'b1, 0, 6000, -1, '{300});
    // No dwells, above threshold, handoff refused
    run_search(1, 1, 4, 1, 1, 1, 0, 1000, 5, 1'b1, 7, 9000, -1, none);
    // No dwells, below threshold
    run_search(0, 2, 1, 1, 2, 1, 0, 60000, 1, 1'b1, 0, 400, -1, none);
    // Stream break in the middle of the search
    run_search(0, 3, 2, 1, 2, 2, 3, 2000, 3, 1'b1, 0, 6000, 3, none);
    // Stream break within the last frame of a row, then searches that must not see its cells
    run_search(0, 2, 2, 1, 1, 1, 0, 1000, 2, 1'b1, 0, 6000, ABORT_MID - 1, none);
    run_search(1, 2, 1, 1, 3, 1, 0, 1000, 2, 1'b1, 0, 6000, ABORT_MID - 1, none);
    run_search(0, 3, 1, 1, 2, 1, 0, 1000, 2, 1'b1, 0, 6000, ABORT_END - 1, none);
    // Largest size, confirmed at once, handoff accepted
    run_search(2, 1, 2, 1, 1, 1, 1, 3000, 4, 1'b1, 0, 20000, -1, '{0});
    // Abort in the second dwell
    run_search(1, 2, 2, 2, 2, 3, 4, 500, 3, 1'b1, 0, 30000, ABORT_DWELL + 1, '{-1, 0, 0});
    // Confirmed with every dwell passing, handoff disabled
    run_search(0, 4, 1, 1, 1, 3, 3, 1500, 0, 1'b0, 0, 7000, -1, '{0, 1, -1});
    // Frames of one search at exponents 9 to 13: the peak and the threshold on one scale, with
    // non-coherent blocks at different exponents, and dwells whose peak cell passes 32 bits
    one_scale = 1'b1;
    run_search(0, 4, 2, 1, 3, 2, 2, 3000, 2, 1'b0, 0, 2000, -1, '{0, 1});
    run_search(2, 2, 2, 1, 2, 1, 1, 3000, 2, 1'b0, 0, 4000, -1, '{-1});
    one_scale = 1'b0;
    run_search(0, 1, 1, 1, 2, 2, 3, 500, 2, 1'b0, 0, 60000, -1, '{0, 0});

    // Exclusion of one chip or one bin, whichever is wider, with shoulders around the peak
    shoulder = 70;
    code_len = 1023;  // floor(B / L) 1, 2 and 4
    run_search(0, 1, 2, 1, 1, 1, 0, 1000, 0, 1'b0, 0, 60000, -1, none);
    run_search(1, 1, 2, 1, 1, 1, 0, 1000, 1, 1'b0, 0, 60000, -1, none);
    run_search(2, 1, 2, 1, 1, 1, 0, 1000, 1, 1'b0, 0, 60000, -1, none);
    run_search(2, 1, 1, 1, 1, 1, 0, 1000, 6, 1'b0, 0, 60000, -1, none);
    code_len = 682;  // floor(B / L) 3 and 2 either side of B / 3
    run_search(1, 2, 1, 1, 1, 1, 0, 1000, 0, 1'b0, 0, 60000, -1, none);
    code_len = 683;
    run_search(1, 2, 1, 1, 1, 1, 0, 1000, 0, 1'b0, 0, 60000, -1, none);
    code_len = 64;  // floor(B / L) 64, the widest
    run_search(2, 1, 1, 1, 1, 1, 0, 1000, 3, 1'b0, 0, 60000, -1, none);
    code_len = 10230;  // L > B: ACQ_EXCL alone, and the handoff modulo L * 2^32
    run_search(2, 1, 2, 1, 1, 1, 0, 1000, 1, 1'b1, 0, 60000, -1, none);
    run_search(2, 2, 1, 1, 2, 1, 1, 1000, 2, 1'b1, 0, 60000, -1, '{0});
    code_len = 8200;  // L shifted by 6 passes 2^19
    run_search(2, 1, 1, 1, 1, 1, 0, 1000, 1, 1'b0, 0, 60000, -1, none);
    code_len = 4096;  // L = 4B at 1,024 bins, X = 0
    run_search(0, 1, 2, 1, 1, 1, 0, 1000, 0, 1'b1, 0, 60000, -1, none);
    code_len = 0;
    shoulder = 0;

    // Handoffs of wide searches, with S_h before and past the end of the index
    wide_case = 1;
    run_search(2, 1, 2, 1, 1, 1, 1, 3000, 4, 1'b1, 0, 20000, -1, '{0});
    run_search(1, 1, 4, 1, 1, 1, 0, 1000, 5, 1'b1, 0, 9000, -1, none);
    wide_case = 2;
    run_search(0, 2, 2, 1, 2, 2, 3, 2000, 3, 1'b1, 0, 6000, -1, '{1, 200, -1});
    run_search(1, 1, 4, 1, 1, 1, 0, 1000, 5, 1'b1, 0, 9000, -1, none);
    wide_case = 0;

    $display("wide handoffs %0d, past the end of the index %0d", wide_hands, wrapped_hands);
    if (wide_hands == 0 || wrapped_hands == 0) begin
      $display("ERROR: %0d wide handoffs, %0d of them past the end of the index", wide_hands,
               wrapped_hands);
      errors++;
    end
    $display("records of streams 0, 1 and 2: %0d, %0d, %0d, errors on stream 1 or 2 %0d",
             stream_records[0], stream_records[1], stream_records[2], stream_error_records);
    if (stream_records[1] == 0 || stream_records[2] == 0 || stream_error_records == 0) begin
      $display("ERROR: the stream field was not seen on stream 1, stream 2 and an error");
      errors++;
    end
    if (saturated_dwells == 0) begin
      $display("ERROR: no dwell peak cell passed 32 bits");
      errors++;
    end

    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("%0d errors", errors);
      $display("FAIL");
    end
    $finish;
  end

endmodule
