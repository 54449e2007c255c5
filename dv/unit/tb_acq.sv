`timescale 1ns / 1ps

// Acquisition control unit against a spec-level model of capture, code row and rows, with the
// ring in front of it and stand-ins for the transform and the detector.
module tb;
  import chb_pkg::*;
  import chb_acq_pkg::*;

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int WORD_GAP = 98;
  localparam int FILL_WORDS = 6000;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  always #1.25 i_clk = !i_clk;

  // RING
  logic                      word_vld = 1'b0;
  widx_t                     word_idx = '0;
  logic [1:0][WORD_W-1:0]    word_data = '0;
  widx_t                     wr_word;
  widx_t                     wr_word2;
  ring_run_t                 ring_run;
  ring_rd_t                  acq_rd;
  logic                      acq_rd_ready;
  ring_rsp_t                 acq_rsp;
  ring_rd_t                  main_rd;
  logic                      main_rd_ready;
  ring_rsp_t                 main_rsp;
  ring_rsp_t                 corr_rsp;
  logic [31:0]               overruns;

  chb_buf #(
      .NUM_STREAMS(2)
  ) u_buf (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_break       (1'b0),
      .i_word_vld    (word_vld),
      .i_word_idx    (word_idx),
      .i_word        (word_data),
      .o_wr_word     (wr_word),
      .o_run         (ring_run),
      .i_corr_rd     ('0),
      .o_corr_rsp    (corr_rsp),
      .i_acq_rd      (main_rd),
      .o_acq_rd_ready(main_rd_ready),
      .o_acq_rsp     (main_rsp),
      .o_overruns    (overruns)
  );

  // Sample n of a stream, each component -8 to 7
  function automatic logic [7:0] sample_of(input longint n, input int stream);
    longint unsigned h;
    h = longint'(n) * 64'h9E37_79B9_7F4A_7C15 + longint'(stream) * 64'hC2B2_AE3D_27D4_EB4F;
    h ^= h >> 29;
    h *= 64'hBF58_476D_1CE4_E5B9;
    h ^= h >> 32;
    return h[7:0];
  endfunction

  function automatic logic [WORD_W-1:0] word_of(input longint w, input int stream);
    logic [WORD_W-1:0] value;
    for (int lane = 0; lane < LANES; lane++) begin
      value[lane*8+:8] = sample_of(w * 16 + lane, stream);
    end
    return value;
  endfunction

  // WIDE RING
  // Main word w covers wide words 2w and 2w + 1, so the wide writer keeps step with the main one.
  // Reads of stream 2 are answered here, with the ring's latency and hold rule, and the rest go
  // to the ring.
  localparam int RSP_LAT = 3;

  logic                  wide_ready_r = 1'b0;
  ring_rsp_t [RSP_LAT-1:0] wide_pipe_r = '0;
  logic                  wide_held;
  int                    reads_by_stream[4];

  assign wr_word2 = widx_t'(2) * wr_word;
  assign main_rd = acq_rd.stream == STREAM_WIDE ? '0 : acq_rd;
  assign acq_rd_ready = acq_rd.stream == STREAM_WIDE ? wide_ready_r : main_rd_ready;
  assign acq_rsp = main_rsp.vld ? main_rsp : wide_pipe_r[RSP_LAT-1];
  assign wide_held = acq_rd.run == ring_run && widx_earlier(acq_rd.word, wr_word2)
      && !widx_earlier(acq_rd.word, wr_word2 - widx_t'(WRING_WORDS));

  always_ff @(posedge i_clk) begin
    wide_ready_r   <= ($urandom % 4) != 0;
    wide_pipe_r[0] <= '0;
    if (acq_rd.vld && acq_rd.stream == STREAM_WIDE && wide_ready_r) begin
      wide_pipe_r[0].vld  <= 1'b1;
      wide_pipe_r[0].ok   <= wide_held;
      wide_pipe_r[0].data <= wide_held ? word_of(longint'(acq_rd.word), 2) : '0;
    end
    for (int k = 1; k < RSP_LAT; k++) wide_pipe_r[k] <= wide_pipe_r[k-1];
  end

  // Reads taken, by stream, counted from the start of each search
  always @(posedge i_clk) begin
    if (i_rst_n && acq_rd.vld && acq_rd_ready) reads_by_stream[acq_rd.stream]++;
  end

  // CODE RAM
  logic [31:0] cram[CRAM_WORDS];
  logic        cram_vld;
  logic [CRAM_AW-1:0] cram_addr;
  logic        cram_ready = 1'b0;
  logic        cram_rvld = 1'b0;
  logic [31:0] cram_rdata;

  always_ff @(posedge i_clk) cram_ready <= ($urandom % 3) != 0;

  always_ff @(posedge i_clk) begin
    cram_rvld <= cram_vld && cram_ready;
    if (cram_vld && cram_ready) begin
      cram_rdata <= cram[cram_addr];
    end
  end

  // DUT
  reg_req_t     reg_req = '0;
  reg_rsp_t     reg_rsp;
  reg_req_t     reg_req_full;
  reg_rsp_t     reg_rsp_full;
  reg_req_t     reg_req_min;
  reg_rsp_t     reg_rsp_min;
  bit           to_minimal = 1'b0;  // register accesses go to the engine of one main stream
  acq_req_t     req;
  logic         start;
  acq_abort_t   abort_evt;
  cache_req_t   cache_req;
  cache_rsp_t   cache_rsp = '0;
  logic         cache_flush;
  fft_pt_t      pt;
  dwell_start_t dwell_start;
  verdict_t     verdict = '0;
  logic         det_done = 1'b0;
  logic [REC_ACQ_HEAD_WORDS-1:0][63:0] result_words = '0;
  logic         irq_done;
  logic         irq_error;
  logic         fe_running = 1'b1;
  logic         time_valid = 1'b1;

  // The engine sees the writer this many words further on, so that a dwell's period index can
  // pass 16 bits without writing 2^27 words.
  widx_t        wr_offset = '0;
  bit           period_jump = 1'b0;
  int           period_ends = 0;

  chb_acq #(
      .NUM_STREAMS(2),
      .HAS_WIDE   (1'b1)
  ) dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_reg          (reg_req_full),
      .o_reg          (reg_rsp_full),
      .i_fe_running   (fe_running),
      .i_time_valid   (time_valid),
      .i_break        (1'b0),
      .i_wr_word      (wr_word + wr_offset),
      .i_wr_word2     (wr_word2 + wr_offset),
      .i_ring_run     (ring_run),
      .o_ring_rd      (acq_rd),
      .i_ring_rd_ready(acq_rd_ready),
      .i_ring_rsp     (acq_rsp),
      .o_cram_vld     (cram_vld),
      .o_cram_addr    (cram_addr),
      .i_cram_ready   (cram_ready),
      .i_cram_rvld    (cram_rvld),
      .i_cram_rdata   (cram_rdata),
      .o_req          (req),
      .o_start        (start),
      .o_abort        (abort_evt),
      .o_cache_req    (cache_req),
      .i_cache_rsp    (cache_rsp),
      .o_cache_flush  (cache_flush),
      .i_cache_valid  (8'h5A),
      .o_fft_in       (pt),
      .o_dwell_start  (dwell_start),
      .i_verdict      (verdict),
      .i_det_done     (det_done),
      .i_result_words (result_words),
      .o_irq_done     (irq_done),
      .o_irq_error    (irq_error)
  );

  // An engine of one main stream and no wide stream, for the stream refusals alone
  always_comb begin
    reg_req_full     = reg_req;
    reg_req_full.vld = reg_req.vld && !to_minimal;
    reg_req_min      = reg_req;
    reg_req_min.vld  = reg_req.vld && to_minimal;
  end

  assign reg_rsp = to_minimal ? reg_rsp_min : reg_rsp_full;

  chb_acq #(
      .NUM_STREAMS(1),
      .HAS_WIDE   (1'b0)
  ) dut_min (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_reg          (reg_req_min),
      .o_reg          (reg_rsp_min),
      .i_fe_running   (1'b1),
      .i_time_valid   (1'b1),
      .i_break        (1'b0),
      .i_wr_word      (wr_word),
      .i_wr_word2     ('0),
      .i_ring_run     (ring_run),
      .o_ring_rd      (),
      .i_ring_rd_ready(1'b0),
      .i_ring_rsp     ('0),
      .o_cram_vld     (),
      .o_cram_addr    (),
      .i_cram_ready   (1'b0),
      .i_cram_rvld    (1'b0),
      .i_cram_rdata   ('0),
      .o_req          (),
      .o_start        (),
      .o_abort        (),
      .o_cache_req    (),
      .i_cache_rsp    ('0),
      .o_cache_flush  (),
      .i_cache_valid  ('0),
      .o_fft_in       (),
      .o_dwell_start  (),
      .i_verdict      ('0),
      .i_det_done     (1'b0),
      .i_result_words ('0),
      .o_irq_done     (),
      .o_irq_error    ()
  );

  // WRITER
  int fill_gap = 2;
  bit hold_writer = 1'b0;  // holds the write counts still for the checks at the limits

  initial begin
    longint w;
    w = 0;
    @(posedge i_clk iff i_rst_n);
    forever begin
      while (hold_writer) @(posedge i_clk);
      word_vld  <= 1'b1;
      word_idx  <= widx_t'(w);
      word_data <= {word_of(w, 1), word_of(w, 0)};
      @(posedge i_clk);
      word_vld <= 1'b0;
      w++;
      repeat ((w < FILL_WORDS ? fill_gap : WORD_GAP) - 1) @(posedge i_clk);
    end
  end

  // REGISTER ACCESS
  task automatic reg_write(input int ofs, input logic [31:0] data);
    @(posedge i_clk);
    reg_req.vld   <= 1'b1;
    reg_req.we    <= 1'b1;
    reg_req.addr  <= AXIL_AW'(32'h700 + ofs);
    reg_req.wdata <= data;
    @(posedge i_clk);
    reg_req.vld <= 1'b0;
    while (!reg_rsp.vld) @(posedge i_clk);
  endtask

  task automatic reg_read(input int ofs, output logic [31:0] data);
    @(posedge i_clk);
    reg_req.vld  <= 1'b1;
    reg_req.we   <= 1'b0;
    reg_req.addr <= AXIL_AW'(32'h700 + ofs);
    @(posedge i_clk);
    reg_req.vld <= 1'b0;
    while (!reg_rsp.vld) @(posedge i_clk);
    data = reg_rsp.rdata;
  endtask

  // MODEL
  // Decimated samples e[m] for m = m0 .. m0 + count - 1 on the grid of c0, as {neg, big} per
  // component.
  int errors = 0;
  logic [3:0] cap_model[81923];

  task automatic model_capture(input longint c0, input int stream, input longint m0,
                               input int count, input logic [31:0] ds, input int thr);
    longint n;
    longint sum_i;
    longint sum_q;
    longint m;
    longint cur;
    n   = c0;
    cur = -1;
    sum_i = 0;
    sum_q = 0;
    // skip to the first sample of m0
    if (m0 > 0) begin
      n = c0 + (m0 << 32) / longint'(ds) - 2;
      if (n < c0) n = c0;
      while ((((n - c0) * longint'(ds)) >>> 32) >= m0) n--;
    end
    forever begin
      logic [7:0] s;
      m = ((n - c0) * longint'(ds)) >>> 32;
      if (m != cur) begin
        if (cur >= m0) begin
          cap_model[cur-m0] = {sum_q < 0, (sum_q >= thr || sum_q <= -thr), sum_i < 0,
                               (sum_i >= thr || sum_i <= -thr)};
          if (cur - m0 == count - 1) break;
        end
        cur   = m;
        sum_i = 0;
        sum_q = 0;
      end
      s = sample_of(n, stream);
      sum_i += longint'($signed(s[3:0]));
      sum_q += longint'($signed(s[7:4]));
      n++;
    end
  endtask

  function automatic int lvl(input logic neg, input logic big);
    return (big ? 3 : 1) * (neg ? -1 : 1);
  endfunction

  function automatic int cosv(input logic [2:0] f);
    return int'(carr_cos(f));
  endfunction

  function automatic int sinv(input logic [2:0] f);
    return int'(carr_sin(f));
  endfunction

  int gains_seen[4];
  int exp_re[4096];
  int exp_im[4096];
  int exp_s0;
  int exp_gain;

  // Largest s0 with mx * 2^s0 below 2^16 for a data row, or at most 2^15 for the code row
  task automatic normalize(input int nbins, input bit code_row);
    int mx;
    mx = 0;
    for (int k = 0; k < nbins; k++) begin
      if (exp_re[k] > mx) mx = exp_re[k];
      if (-exp_re[k] > mx) mx = -exp_re[k];
      if (exp_im[k] > mx) mx = exp_im[k];
      if (-exp_im[k] > mx) mx = -exp_im[k];
    end
    exp_s0 = 15;
    while (exp_s0 > 0 && (code_row ? mx * (1 << exp_s0) > (1 << 15) : mx * (1 << exp_s0) >= (1 << 16)))
      exp_s0--;
    // Gain: the largest g up to 3 with E * 4^(s0 + g) below 2^(33 + log2 B), none for a code row
    exp_gain = 0;
    if (!code_row) begin
      longint energy;
      energy = 0;
      for (int k = 0; k < nbins; k++) begin
        energy += longint'(exp_re[k]) * longint'(exp_re[k]) + longint'(exp_im[k]) * longint'(exp_im[k]);
      end
      while (exp_gain < 3 && (energy << (2 * (exp_s0 + exp_gain + 1))) < (longint'(nbins) << 33)) begin
        exp_gain++;
      end
    end
    for (int k = 0; k < nbins; k++) begin
      exp_re[k] = exp_re[k] * (1 << exp_s0);
      exp_im[k] = exp_im[k] * (1 << exp_s0);
    end
  endtask

  // Row (i, p, c) of a capture that starts at m_cap
  task automatic model_row(input int nbins, input int coh, input int blk, input int phase,
                           input logic [31:0] rate, input longint m_cap);
    for (int k = 0; k < nbins; k++) begin
      exp_re[k] = 0;
      exp_im[k] = 0;
    end
    for (int r = 0; r < coh; r++) begin
      for (int k = 0; k < nbins; k++) begin
        for (int j = 0; j < 4; j++) begin
          longint local_m;
          longint m;
          logic [31:0] theta;
          logic [3:0] e;
          int ei;
          int eq;
          local_m = longint'((blk * coh + r) * 4 * nbins + 4 * k + phase + j);
          m = m_cap + local_m;
          theta = 32'(m * longint'(rate));
          e = cap_model[local_m];
          ei = lvl(e[1], e[0]);
          eq = lvl(e[3], e[2]);
          exp_re[k] += ei * cosv(theta[31:29]) + eq * sinv(theta[31:29]);
          exp_im[k] += eq * cosv(theta[31:29]) - ei * sinv(theta[31:29]);
        end
      end
    end
    normalize(nbins, 1'b0);
  endtask

  // Code row of a Gold or memory code
  task automatic model_code(input acq_code_t code);
    int nbins;
    logic [13:0] g1;
    logic [13:0] g2;
    logic chips[16384];
    nbins = 1024 << code.size;
    g1 = code.init1;
    g2 = code.init2;
    for (int x = 0; x < int'(code.len) + 1; x++) begin
      if (code.mode) begin
        int word_index;
        logic [31:0] word_value;
        word_index = (int'(code.mem_base) + x / 32) % CRAM_WORDS;
        word_value = cram[word_index];
        chips[x]   = word_value[x%32];
      end else begin
        logic [13:0] tap1;
        logic [13:0] tap2;
        logic [13:0] fb1;
        logic [13:0] fb2;
        tap1     = g1 & code.out1;
        tap2     = g2 & code.out2;
        fb1      = g1 & code.fb1;
        fb2      = g2 & code.fb2;
        chips[x] = (^tap1) ^ (^tap2);
        g1       = {g1[12:0], ^fb1};
        g2       = {g2[12:0], ^fb2};
        if (code.short_cycle != 0 && (x + 1) % int'(code.short_cycle) == 0) begin
          g1 = code.init1;
        end
      end
    end
    for (int k = 0; k < nbins; k++) begin
      exp_re[k] = 0;
      exp_im[k] = 0;
      for (int j = 0; j < 4; j++) begin
        longint u;
        longint half;
        logic b;
        u = 4 * k + j;
        b = chips[int'(u * longint'(code.len) / (4 * nbins))];
        half = u * longint'(code.len) * 2 / (4 * nbins);
        if (code.boc_en) b ^= half[0];
        exp_re[k] += b ? -1 : 1;
      end
    end
    normalize(nbins, 1'b1);
  endtask

  // STAND-INS FOR THE TRANSFORM AND THE DETECTOR
  always_ff @(posedge i_clk) begin
    cache_rsp.vld  <= cache_req.vld;
    cache_rsp.hit  <= 1'b0;
    cache_rsp.slot <= 3'd5;
  end

  // FRAME CHECK
  logic signed [FFT_DW-1:0] pt_re;
  logic signed [FFT_DW-1:0] pt_im;
  longint  search_c0;
  int      search_stream;
  logic [31:0] search_ds;
  int      search_thr;
  int      search_bins;
  int      search_coh;
  int      search_ncoh;
  int      search_nd;
  int      search_np;
  logic [31:0] dopp_start;
  logic [31:0] dopp_step;
  acq_code_t search_code;
  int      row_count;
  int      dwell_rows;
  int      frames;
  longint  dwell_m_cap;
  int      point;
  longint  start_cycle;
  longint  first_data_sop;
  longint  last_data_eop;
  longint  last_data_sop;
  longint  cycle = 0;
  int      dwell_dopp;
  int      dwell_phase;
  widx_t   verdict_w;
  widx_t   verdict_w_lo;  // count a few cycles before the verdict, as the engine may see it
  widx_t   count_hist[8];
  logic    want_dwell;
  int      dwells_done;
  int      dwell_starts;

  always @(posedge i_clk) cycle <= cycle + 1;

  // Write count of the searched stream as the engine is given it
  always @(posedge i_clk) begin
    for (int k = 7; k > 0; k--) count_hist[k] <= count_hist[k-1];
    count_hist[0] <= (search_stream == 2 ? wr_word2 : wr_word) + wr_offset;
  end

  always @(posedge i_clk) begin
    if ($test$plusargs("debug") && cycle % 5000 == 0) begin
      $display("%0d cap st %0d capt %0d rd %0d w %0d rel %0d code %0d fold %0d rows %0d",
               cycle, dut.u_cap.state_r, dut.u_cap.capturing_r, dut.u_cap.word_r, wr_word,
               dut.u_cap.rel_r, dut.u_code.state_r, dut.fold_idle, dut.rows_idle);
    end
  end

  always @(posedge i_clk) begin
    if ($test$plusargs("debug") && dut.u_seq.state_r != $past(dut.u_seq.state_r)) begin
      $display("%0d seq %0d -> %0d cap %0d rd %0d w %0d", cycle, $past(dut.u_seq.state_r),
               dut.u_seq.state_r, dut.u_cap.state_r, dut.u_cap.word_r, wr_word);
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n && pt.vld) begin
      if (pt.sop) begin
        point = 0;
        if (pt.code_row) begin
          model_code(search_code);
        end else if (!pt.tag.dwell) begin
          int i;
          int p;
          int c;
          c = row_count % search_ncoh;
          p = (row_count / search_ncoh) % search_np;
          i = row_count / (search_ncoh * search_np);
          if (row_count == 0) first_data_sop = cycle;
          // Rows issue one bin a cycle and follow each other directly, so frames leave back to
          // back. A row held back by the fold's start guards shows as a longer gap.
          if (row_count != 0 && cycle - last_data_sop != longint'(search_bins * search_coh)) begin
            $display("ERROR row %0d: frame %0d cycles after the last, expected %0d", row_count,
                     cycle - last_data_sop, search_bins * search_coh);
            errors++;
          end
          last_data_sop = cycle;
          if (pt.tag.dopp != 6'(i) || pt.tag.phase != 2'(p) || pt.tag.blk_first != (c == 0)
              || pt.tag.blk_last != (c == search_ncoh - 1)) begin
            $display("ERROR row %0d: tag %p", row_count, pt.tag);
            errors++;
          end
          model_row(search_bins, search_coh, c, p, dopp_start + 32'(i) * dopp_step, 0);
        end else begin
          model_row(search_bins, search_coh, dwell_rows, dwell_phase,
                    dopp_start + 32'(dwell_dopp) * dopp_step, dwell_m_cap);
        end
        if (pt.exp.s0 != 4'(exp_s0) || pt.exp.gain != 2'(exp_gain)) begin
          $display("ERROR frame %0d: exponent %0d gain %0d, expected %0d %0d", frames, pt.exp.s0,
                   pt.exp.gain, exp_s0, exp_gain);
          errors++;
        end
        gains_seen[exp_gain]++;
      end
      pt_re = pt.re;
      pt_im = pt.im;
      if (int'(pt_re) != exp_re[point] || int'(pt_im) != exp_im[point]) begin
        if (errors < 20) begin
          $display("ERROR frame %0d (code %0d dwell %0d) bin %0d: (%0d, %0d), expected (%0d, %0d)",
                   frames, pt.code_row, pt.tag.dwell, point, pt_re, pt_im, exp_re[point],
                   exp_im[point]);
        end
        errors++;
      end
      if (pt.slot != 3'd5 || 32'(pt.size) != 32'(search_bins / 2048)) begin
        $display("ERROR frame %0d: slot %0d size %0d", frames, pt.slot, pt.size);
        errors++;
      end
      point <= point + 1;
      if (pt.eop) begin
        frames <= frames + 1;
        if (point != search_bins - 1) begin
          $display("ERROR frame %0d: %0d points", frames, point + 1);
          errors++;
        end
        if (!pt.code_row && !pt.tag.dwell) begin
          row_count <= row_count + 1;
          last_data_eop = cycle;
        end
        if (pt.tag.dwell) dwell_rows <= dwell_rows + 1;
      end
    end
  end

  always @(posedge i_clk) begin
    if ($test$plusargs("debug2") && dut.fold_bin.vld && dut.fold_bin.bin < 3 && frames < 3) begin
      $display("%0d fold in %h", cycle, dut.fold_bin);
    end
    if ($test$plusargs("debug2") && pt.vld && point < 3 && frames < 3) begin
      $display("%0d pt %h", cycle, pt);
    end
  end

  always @(posedge i_clk) begin
    if ($test$plusargs("debug") && abort_evt.vld) $display("%0d abort %0d", cycle, abort_evt.error);
    if ($test$plusargs("debug") && pt.vld && (pt.sop || pt.eop)) $display("%0d sop %0d eop %0d code %0d tag %h pt %h", cycle, pt.sop, pt.eop, pt.code_row, pt.tag, pt);
  end

  // VERDICTS
  // After the search one dwell at Doppler bin 1, phase 2 if asked for, then the end.
  always @(posedge i_clk) begin
    verdict <= '0;
    if (i_rst_n && pt.vld && pt.eop && pt.tag.search_last && !pt.code_row) begin
      fork
        begin
          // The unit registers the write word, so the jump comes well ahead of the verdict.
          if (period_jump) wr_offset = widx_t'(1) << 27;
          repeat (30) @(posedge i_clk);
          verdict.vld   <= 1'b1;
          verdict.dwell <= want_dwell && dwells_done == 0;
          verdict.dopp  <= 6'(dwell_dopp);
          verdict.phase <= 2'(dwell_phase);
          verdict_w = (search_stream == 2 ? wr_word2 : wr_word) + wr_offset;
          verdict_w_lo = count_hist[5];
          if (want_dwell && dwells_done == 0) begin
            dwells_done = 1;
            dwell_rows  = 0;
          end
        end
      join_none
    end
    if (i_rst_n && abort_evt.vld && abort_evt.error == ACQ_ERR_PERIOD) period_ends++;
  end

  // RESULT RECORD
  // Like the detector, the stand-in takes an abort until it offers its record, a few cycles
  // after the last verdict, and ignores one that comes later. Word 0 holds the error code in
  // bits 59:56, detected in bit 55 and handoff armed in bit 54.
  localparam int OFFER_CYCLES = 4;
  localparam int ABORT_CYCLES = 20;  // from a taken abort to det_done

  int record_wait = 20;  // cycles the ring holds the record after its offer
  bit record_detected = 1'b0;
  bit record_armed = 1'b0;
  bit taking = 1'b0;
  bit offered = 1'b0;
  int offer_in = 0;
  int done_in = 0;
  int ignored_aborts = 0;

  always @(posedge i_clk) begin
    det_done <= 1'b0;
    if (!i_rst_n) begin
      taking   = 1'b0;
      offered  = 1'b0;
      offer_in = 0;
      done_in  = 0;
    end else if (start) begin
      taking   = 1'b1;
      offered  = 1'b0;
      offer_in = 0;
      done_in  = 0;
      result_words <= '0;
    end else begin
      if (abort_evt.vld && !taking) ignored_aborts++;
      if (taking && abort_evt.vld) begin
        taking   = 1'b0;
        offer_in = 0;
        done_in  = ABORT_CYCLES;
        result_words[0] <= 64'(abort_evt.error) << 56;
      end else if (taking && verdict.vld && !verdict.dwell) begin
        offer_in = OFFER_CYCLES;
      end else if (offer_in > 0) begin
        offer_in--;
        if (offer_in == 0) begin
          taking  = 1'b0;
          offered = 1'b1;
          done_in = record_wait;
          result_words[0] <= 64'(record_detected) << 55 | 64'(record_armed) << 54;
        end
      end
      if (done_in > 0) begin
        done_in--;
        if (done_in == 0) det_done <= 1'b1;
      end
    end
  end

  // Interrupts of the running search
  int irq_done_count = 0;
  int irq_error_count = 0;

  always @(posedge i_clk) begin
    if (i_rst_n && irq_done) irq_done_count++;
    if (i_rst_n && irq_error) irq_error_count++;
  end

  // P_g of the first dwell for the write count w: n_s = 16 * (W - 4096 + 72) on a main stream and
  // 16 * (W - 8192 + 144) on the wide stream
  function automatic longint first_period(input widx_t w);
    longint ns;
    longint mns;
    longint period;
    ns = 16 * (longint'(w) - (search_stream == 2 ? 8192 - 144 : 4096 - 72));
    mns = ns < search_c0 ? 0 : ((ns - search_c0) * longint'(search_ds)) >>> 32;
    period = mns / (4 * search_bins) + 1;
    if (period < search_coh * search_ncoh) period = search_coh * search_ncoh;
    return period;
  endfunction

  // Outputs are random until the first clock edge in reset, so look only outside reset.
  always @(posedge i_clk) begin
    if (i_rst_n && dwell_start.vld) begin
      longint low;
      longint high;
      low  = first_period(verdict_w_lo);
      high = first_period(verdict_w);
      if (longint'(dwell_start.period) < low || longint'(dwell_start.period) > high) begin
        $display("ERROR dwell period %0d, expected %0d to %0d", dwell_start.period, low, high);
        errors++;
      end
      dwell_starts++;
      dwell_m_cap = longint'(dwell_start.period) * 4 * search_bins;
      model_capture(search_c0, search_stream, dwell_m_cap,
                    4 * search_bins * search_coh * search_ncoh + 3, search_ds, search_thr);
    end
  end

  // SEARCHES
  typedef enum int {
    LATE_NONE,
    LATE_ABORT,
    LATE_BREAK
  } late_e;

  bit hand_en = 1'b0;
  longint c0_at = -1;  // C0 of the next search, in place of the distance behind the writer
  late_e late_end = LATE_NONE;  // abort or break once the record is offered

  task automatic run_search(input int size, input int coh, input int ncoh, input int nd,
                            input int np, input acq_code_t code, input int stream,
                            input logic dwell, input int behind, input int ratio);
    logic [31:0] status;
    logic [ 3:0] exp_error;
    logic [15:0] exp_status;
    longint c0;
    search_bins   = 1024 << size;
    search_coh    = coh;
    search_ncoh   = ncoh;
    search_nd     = nd;
    search_np     = np;
    search_code   = code;
    search_stream = stream;
    search_ds     = 32'((64'd1 << 32) / longint'(ratio) - 12345);
    search_thr    = 20;
    dopp_start    = -32'sd40_000_000;
    dopp_step     = 32'd1_234_567;
    row_count     = 0;
    frames        = 0;
    want_dwell    = dwell;
    dwells_done   = 0;
    dwell_starts  = 0;
    dwell_dopp    = nd > 1 ? 1 : 0;
    dwell_phase   = np > 2 ? 2 : 0;
    c0            = longint'((stream == 2 ? wr_word2 : wr_word) - widx_t'(behind)) * 16 + 7;
    if (c0_at >= 0) c0 = c0_at;
    c0_at         = -1;
    search_c0     = c0;
    model_capture(c0, stream, 0, 4 * search_bins * coh * ncoh + 3, search_ds, search_thr);
    reg_write(8'h08, c0[31:0]);
    reg_write(8'h0C, 32'(c0 >> 32));
    reg_write(8'h10, {2'b0, code.len, 10'h0, code.size, 2'(stream), code.boc_en, code.mode});
    reg_write(8'h14, {2'b0, code.init1, 2'b0, code.fb1});
    reg_write(8'h18, {2'b0, code.init2, 2'b0, code.fb2});
    reg_write(8'h1C, {2'b0, code.out2, 2'b0, code.out1});
    reg_write(8'h20, 32'(code.mem_base));
    reg_write(8'h58, 32'(code.short_cycle));
    reg_write(8'h24, search_ds);
    reg_write(8'h28, 32'(search_thr));
    reg_write(8'h2C, dopp_start);
    reg_write(8'h30, dopp_step);
    reg_write(8'h34, {11'h0, 5'(ncoh), 4'(coh), 2'b0, 2'(np - 1), 1'b0, 7'(nd)});
    reg_write(8'h38, {8'h0, 4'd5, 4'd3, 16'd100});
    reg_write(8'h48, {23'h0, hand_en, 8'h0});
    start_cycle = cycle;
    for (int k = 0; k < 4; k++) reads_by_stream[k] = 0;
    irq_done_count  = 0;
    irq_error_count = 0;
    ignored_aborts  = 0;
    reg_write(8'h00, 32'h1);
    reg_read(8'h04, status);
    hold_writer = 1'b0;
    if (status[15:12] != 4'd0 || !status[0]) begin
      $display("ERROR start refused: status %08x", status);
      errors++;
      return;
    end
    if (late_end != LATE_NONE) begin
      while (!offered) @(posedge i_clk);
      if (late_end == LATE_ABORT) begin
        reg_write(8'h00, 32'h2);
      end else begin
        fe_running <= 1'b0;
      end
    end
    do begin
      reg_read(8'h04, status);
    end while (status[0]);
    fe_running <= 1'b1;
    $display("search B=%0d L=%0d C=%0d K=%0d ND=%0d NP=%0d stream %0d: %0d frames, rows from %0d to %0d cycles, data rows span %0d cycles",
             search_bins, code.len, coh, ncoh, nd, np, stream, frames, first_data_sop - start_cycle,
             last_data_eop - start_cycle, last_data_eop - first_data_sop + 1);
    for (int k = 0; k < 4; k++) begin
      if ((k == stream) != (reads_by_stream[k] != 0)) begin
        $display("ERROR %0d capture reads of stream %0d in a search of stream %0d",
                 reads_by_stream[k], k, stream);
        errors++;
      end
    end
    if (row_count != nd * np * ncoh) begin
      $display("ERROR %0d search rows, expected %0d", row_count, nd * np * ncoh);
      errors++;
    end
    if (dwell_starts != (dwell && !period_jump ? 1 : 0)) begin
      $display("ERROR %0d dwell starts, expected %0d", dwell_starts, dwell && !period_jump ? 1 : 0);
      errors++;
    end
    // Status and interrupts from word 0 of the record
    exp_error = period_jump ? 4'(ACQ_ERR_PERIOD) : 4'd0;
    exp_status = {7'h0, exp_error == 4'd0 && record_detected, exp_error, 4'h2};
    if (status[15:0] != exp_status) begin
      $display("ERROR end of search: status %08x, expected %04x", status, exp_status);
      errors++;
    end
    if (irq_done_count != (exp_error == 4'd0 ? 1 : 0)
        || irq_error_count != (exp_error == 4'd0 ? 0 : 1)) begin
      $display("ERROR end of search with error %0d: %0d acq_done and %0d acq_error", exp_error,
               irq_done_count, irq_error_count);
      errors++;
    end
    if (late_end != LATE_NONE) begin
      $display("%s after the record's offer: status %08x, %0d aborts ignored",
               late_end == LATE_ABORT ? "abort" : "break", status, ignored_aborts);
    end
    if (period_jump) begin
      if (period_ends != 1) begin
        $display("ERROR %0d period ends, expected one", period_ends);
        errors++;
      end
      wr_offset = '0;
      period_ends = 0;
    end else if (dwell && dwell_rows != ncoh) begin
      $display("ERROR %0d dwell rows, expected %0d", dwell_rows, ncoh);
      errors++;
    end
  endtask

  task automatic check_refusal(input int ofs, input logic [31:0] data, input int code);
    logic [31:0] status;
    logic [31:0] saved;
    reg_read(ofs, saved);
    reg_write(ofs, data);
    reg_write(8'h00, 32'h1);
    reg_read(8'h04, status);
    if (status[15:12] != 4'(code) || status[0]) begin
      $display("ERROR refusal for %02x=%08x: status %08x, expected code %0d", ofs, data, status,
               code);
      errors++;
    end
    reg_write(ofs, saved);
  endtask

  // The stream rule comes before the range rule, so a request that is also out of range must
  // still be refused as stream.
  task automatic check_stream_refusal(input logic running, input logic valid,
                                      input logic [31:0] shape);
    logic [31:0] status;
    logic [31:0] saved;
    reg_read(8'h34, saved);
    reg_write(8'h34, shape);
    fe_running <= running;
    time_valid <= valid;
    reg_write(8'h00, 32'h1);
    reg_read(8'h04, status);
    if (status[15:12] != 4'd6 || status[0]) begin
      $display("ERROR stream refusal, running %0d time valid %0d, 34=%08x: status %08x", running,
               valid, shape, status);
      errors++;
    end
    fe_running <= 1'b1;
    time_valid <= 1'b1;
    reg_write(8'h34, saved);
  endtask

  // A start at C0 = c0: refused with the given code, or (code 0) accepted and then ended by an
  // abort, or by a break with early_break set
  bit early_break = 1'b0;

  task automatic check_start(input longint c0, input int code);
    logic [31:0] status;
    logic [ 3:0] exp_error;
    reg_write(8'h08, c0[31:0]);
    reg_write(8'h0C, 32'(c0 >> 32));
    reg_write(8'h00, 32'h1);
    reg_read(8'h04, status);
    if (status[15:12] != 4'(code) || status[0] != (code == 0)) begin
      $display("ERROR start at C0 %0d: status %08x, expected refusal %0d", c0, status, code);
      errors++;
    end
    if (code == 0 && status[0]) begin
      irq_done_count  = 0;
      irq_error_count = 0;
      exp_error = early_break ? 4'(ACQ_ERR_BREAK) : 4'(ACQ_ERR_ABORT);
      if (early_break) begin
        fe_running <= 1'b0;
      end else begin
        reg_write(8'h00, 32'h2);
      end
      do begin
        reg_read(8'h04, status);
      end while (status[0]);
      fe_running <= 1'b1;
      if (status[15:0] != {8'h0, exp_error, 4'h2} || irq_done_count != 0 || irq_error_count != 1)
      begin
        $display("ERROR end of the start at C0 %0d by %s: status %08x, %0d acq_done, %0d acq_error",
                 c0, early_break ? "break" : "abort", status, irq_done_count, irq_error_count);
        errors++;
      end
    end
  endtask

  // The old and ahead limits of a stream at their edges, from the write count of that stream
  // held still: old takes C0 at or after 16 * (W - 4096 + 72), or 16 * (W - 8192 + 144) on the
  // wide stream, and ahead C0 at or before 16 * W + 2^24.
  task automatic check_start_limits(input int stream);
    longint w;
    longint old_edge;
    longint ahead_edge;
    hold_writer = 1'b1;
    repeat (20) @(posedge i_clk);
    w = longint'(stream == 2 ? wr_word2 : wr_word);
    old_edge = 16 * (w - (stream == 2 ? 8192 - 144 : 4096 - 72));
    ahead_edge = 16 * w + (longint'(1) << 24);
    reg_write(8'h10, {2'b0, 14'd1023, 12'h0, 2'(stream), 2'b00});
    reg_write(8'h24, 32'h4000_0000);
    check_start(old_edge - 1, 4);
    check_start(old_edge - 16 * 72, 4);
    check_start(ahead_edge + 1, 5);
    check_start(ahead_edge, 0);
    hold_writer = 1'b0;
    $display("start limits of stream %0d at W %0d: C0 %0d to %0d", stream, w, old_edge, ahead_edge);
  endtask

  initial begin
    acq_code_t gold;
    acq_code_t mem;
    acq_code_t code;
    acq_code_t short_gold;
    logic [31:0] value;
    for (int a = 0; a < CRAM_WORDS; a++) cram[a] = $urandom;
    gold          = '0;
    gold.len      = 14'd1023;
    gold.fb1      = 14'h204;
    gold.out1     = 14'h200;
    gold.init1    = 14'h3FF;
    gold.fb2      = 14'h3A6;
    gold.out2     = 14'h022;
    gold.init2    = 14'h3FF;
    mem           = '0;
    mem.mode      = 1'b1;
    mem.boc_en    = 1'b1;
    mem.len       = 14'd1000;
    mem.size      = 2'd1;
    mem.mem_base  = 13'h1FF0;
    // L5-style registers, XA cut short twice in the period
    short_gold             = '0;
    short_gold.len         = 14'd4092;
    short_gold.size        = 2'd2;
    short_gold.fb1         = 14'h1B00;
    short_gold.out1        = 14'h1000;
    short_gold.init1       = 14'h1FFF;
    short_gold.fb2         = 14'h18ED;
    short_gold.out2        = 14'h1000;
    short_gold.init2       = 14'h0A5B;
    short_gold.short_cycle = 14'd1500;

    repeat (10) @(posedge i_clk);
    i_rst_n <= 1'b1;
    wait (wr_word >= widx_t'(FILL_WORDS));
    reg_read(8'h28, value);
    if (value != 32'd8) begin
      $display("ERROR ACQ_QUANT reset %0d", value);
      errors++;
    end
    reg_read(8'h58, value);
    if (value != 32'd0) begin
      $display("ERROR ACQ_SHORT reset %0d", value);
      errors++;
    end
    reg_write(8'h58, 32'hFFFF_FFFF);
    reg_read(8'h58, value);
    if (value != 32'h3FFF) begin
      $display("ERROR ACQ_SHORT holds %08x after all ones", value);
      errors++;
    end
    reg_write(8'h58, 32'h0);

    // refusals, in rule order, from a legal request
    reg_write(8'h10, {2'b0, 14'd1023, 16'h0});
    reg_write(8'h24, 32'h1000_0000);
    reg_write(8'h08, 32'(wr_word * 16 - 100000));
    check_refusal(8'h34, 32'h0000_1000, 3);  // ND = 0
    check_refusal(8'h34, 32'h0001_B001, 3);  // C = 11
    check_refusal(8'h34, 32'h0014_1001, 2);  // K = 20 over the capture
    check_refusal(8'h10, 32'h0020_0000, 3);  // L = 32
    check_refusal(8'h10, 32'h03FF_0002, 3);  // BOC with 2L over B
    check_refusal(8'h10, 32'h0201_0002, 3);
    check_refusal(8'h24, 32'h0000_0000, 3);  // DS = 0
    check_refusal(8'h24, 32'h0000_0FFF, 7);  // DS below 2^12
    check_refusal(8'h24, 32'h0000_0001, 7);
    reg_write(8'h34, 32'h0014_1001);  // K = 20 over the capture as well
    check_refusal(8'h24, 32'h0000_0FFF, 7);
    check_refusal(8'h24, 32'h0000_1000, 2);
    reg_write(8'h34, 32'h0001_1001);
    check_refusal(8'h08, 32'h0000_0000, 4);  // C0 far behind
    check_refusal(8'h0C, 32'h0000_0100, 5);  // C0 far ahead

    // Code length up to 4B, and with a handoff up to B * NP. C0 is put far ahead, so a request
    // that passes these rules is refused as ahead.
    reg_write(8'h0C, 32'h0000_0100);
    check_refusal(8'h10, 32'h1000_0000, 5);  // L = 4B
    check_refusal(8'h10, 32'h1001_0000, 3);  // L = 4B + 1
    check_refusal(8'h10, 32'h1000_0002, 3);  // BOC with 2L over B at L = 4B
    check_refusal(8'h10, 32'h0401_0000, 5);  // L = B + 1 without a handoff
    reg_write(8'h48, 32'h0000_0100);
    check_refusal(8'h10, 32'h0400_0000, 5);  // L = B * NP, NP = 1
    check_refusal(8'h10, 32'h0401_0000, 8);  // L = B * NP + 1
    check_refusal(8'h10, 32'h1001_0000, 3);  // range before grid
    check_refusal(8'h10, 32'h0800_0010, 5);  // L = 2,048 at 2,048 bins
    check_refusal(8'h10, 32'h0801_0010, 8);
    reg_write(8'h34, 32'h0001_1201);  // NP = 3
    check_refusal(8'h10, 32'h0C00_0000, 5);  // L = 3B
    check_refusal(8'h10, 32'h0C01_0000, 8);
    check_refusal(8'h10, 32'h27F6_0020, 5);  // L = 10,230 at 4,096 bins
    check_refusal(8'h10, 32'h3001_0020, 8);  // L = 12,289 at 4,096 bins
    reg_write(8'h34, 32'h0001_1001);
    check_refusal(8'h10, 32'h27F6_0020, 8);  // L = 10,230 at 4,096 bins, NP = 1
    reg_write(8'h10, 32'h0401_0000);
    check_refusal(8'h24, 32'h0000_0FFF, 8);  // grid before step
    check_refusal(8'h34, 32'h0014_1001, 8);  // grid before size
    reg_write(8'h48, 32'h0000_0000);
    check_refusal(8'h34, 32'h0014_1001, 2);
    reg_write(8'h10, {2'b0, 14'd1023, 16'h0});
    reg_write(8'h0C, 32'h0000_0000);

    check_stream_refusal(1'b1, 1'b0, 32'h0000_1000);  // time base invalid, ND = 0
    check_stream_refusal(1'b0, 1'b1, 32'h0000_1000);  // front end stopped, ND = 0
    check_stream_refusal(1'b0, 1'b0, 32'h0000_1000);
    check_stream_refusal(1'b1, 1'b0, 32'h0001_1001);  // time base invalid, shape in range
    check_stream_refusal(1'b0, 1'b1, 32'h0001_1001);  // front end stopped, shape in range

    // Stream 3 never exists and stream 2 is the wide stream. An engine with one main stream and
    // no wide stream refuses 1, 2 and 3. With ND = 0 a stream that exists is refused as range.
    reg_write(8'h10, {2'b0, 14'd1023, 12'h0, 2'd3, 2'b00});
    reg_read(8'h10, value);
    if (value != {2'b0, 14'd1023, 12'h0, 2'd3, 2'b00}) begin
      $display("ERROR ACQ_CODE reads %08x after stream 3", value);
      errors++;
    end
    reg_write(8'h10, {2'b0, 14'd1023, 12'h0, 2'd2, 2'b00});
    reg_read(8'h10, value);
    if (value != {2'b0, 14'd1023, 12'h0, 2'd2, 2'b00}) begin
      $display("ERROR ACQ_CODE reads %08x after stream 2", value);
      errors++;
    end
    check_refusal(8'h10, {2'b0, 14'd1023, 12'h0, 2'd3, 2'b00}, 6);
    reg_write(8'h34, 32'h0000_1000);
    check_refusal(8'h10, {2'b0, 14'd1023, 12'h0, 2'd3, 2'b00}, 6);
    check_refusal(8'h10, {2'b0, 14'd1023, 12'h0, 2'd2, 2'b00}, 3);
    check_refusal(8'h10, {2'b0, 14'd1023, 12'h0, 2'd1, 2'b00}, 3);
    check_refusal(8'h10, {2'b0, 14'd1023, 12'h0, 2'd0, 2'b00}, 3);
    reg_write(8'h34, 32'h0001_1001);
    to_minimal = 1'b1;
    reg_write(8'h34, 32'h0000_1000);
    check_refusal(8'h10, {2'b0, 14'd1023, 12'h0, 2'd0, 2'b00}, 3);
    check_refusal(8'h10, {2'b0, 14'd1023, 12'h0, 2'd1, 2'b00}, 6);
    check_refusal(8'h10, {2'b0, 14'd1023, 12'h0, 2'd2, 2'b00}, 6);
    check_refusal(8'h10, {2'b0, 14'd1023, 12'h0, 2'd3, 2'b00}, 6);
    to_minimal = 1'b0;

    // Ring limits at their edges, from the searched stream's own write count
    check_start_limits(0);
    early_break = 1'b1;
    check_start_limits(1);
    early_break = 1'b0;
    check_start_limits(2);

    run_search(0, 2, 2, 2, 3, gold, 1, 1'b1, 4000, 4);
    run_search(1, 1, 1, 2, 2, mem, 0, 1'b0, 2000, 4);

    // Codes longer than the bin count, up to 4B, and the grid rule at its edges
    hand_en = 1'b1;
    code = gold;
    code.len = 14'd1024;  // L = B * NP with NP = 1
    run_search(0, 1, 1, 2, 1, code, 0, 1'b0, 3000, 4);
    code.len = 14'd3072;  // L = B * NP with NP = 3
    run_search(0, 1, 1, 1, 3, code, 1, 1'b0, 3000, 4);
    code.len = 14'd10230;  // 2.5 chips a bin, NP = 4
    code.size = 2'd2;
    run_search(2, 1, 1, 1, 4, code, 0, 1'b0, 3000, 2);
    hand_en = 1'b0;
    code = gold;
    code.len = 14'd1025;  // L = B * NP + 1 without a handoff
    run_search(0, 1, 1, 1, 1, code, 1, 1'b0, 3000, 4);
    code.len = 14'd4096;  // L = 4B, one chip a sample
    run_search(0, 1, 1, 2, 1, code, 0, 1'b0, 3000, 4);
    code = mem;
    code.boc_en = 1'b0;
    code.len = 14'd10230;
    code.size = 2'd2;
    code.mem_base = 13'h1F00;  // wraps the code RAM
    run_search(2, 1, 1, 2, 1, code, 1, 1'b0, 3000, 2);
    code.len = 14'd16383;  // longest code, four chips a bin
    run_search(2, 1, 1, 1, 1, code, 0, 1'b0, 3000, 2);
    run_search(0, 1, 1, 64, 4, gold, 0, 1'b0, 3900, 16);
    run_search(2, 1, 1, 2, 1, short_gold, 0, 1'b0, 4000, 4);
    short_gold.len         = 14'd1000;
    short_gold.size        = 2'd1;
    short_gold.boc_en      = 1'b1;
    short_gold.short_cycle = 14'd3;
    run_search(1, 1, 1, 1, 1, short_gold, 1, 1'b0, 4000, 4);

    // Short cycle and memory codes of more than one chip a bin
    short_gold.len         = 14'd10230;
    short_gold.size        = 2'd2;
    short_gold.boc_en      = 1'b0;
    short_gold.short_cycle = 14'd8190;
    run_search(2, 1, 1, 1, 1, short_gold, 0, 1'b0, 4000, 4);
    mem.len    = 14'd4000;
    mem.size   = 2'd0;
    mem.boc_en = 1'b0;  // BOC needs 2L <= B
    run_search(0, 1, 1, 1, 1, mem, 0, 1'b0, 4000, 4);
    mem.len = 14'd3001;
    run_search(0, 1, 1, 1, 1, mem, 1, 1'b0, 4000, 4);

    // L = 4B, four chips every bin
    mem.len  = 14'd8192;
    mem.size = 2'd1;
    run_search(1, 1, 1, 1, 1, mem, 0, 1'b0, 4000, 4);
    short_gold.len         = 14'd4096;
    short_gold.size        = 2'd0;
    short_gold.short_cycle = 14'd3;  // two reloads in some bins
    run_search(0, 1, 1, 1, 1, short_gold, 1, 1'b0, 4000, 4);

    // Wide searches: captures at the old limit of either kind of stream, a dwell whose n_s follows
    // the wide count, and a 10,230-chip code at 4,096 bins with a handoff grid
    hold_writer = 1'b1;
    repeat (20) @(posedge i_clk);
    c0_at = 16 * (longint'(wr_word2) - 8192 + 144);
    run_search(0, 1, 1, 2, 1, gold, 2, 1'b0, 0, 4);
    hold_writer = 1'b1;
    repeat (20) @(posedge i_clk);
    c0_at = 16 * (longint'(wr_word) - 4096 + 72);
    run_search(0, 1, 1, 1, 1, gold, 1, 1'b0, 0, 4);
    run_search(0, 2, 2, 2, 3, gold, 2, 1'b1, 7900, 4);
    hand_en = 1'b1;
    code = gold;
    code.len = 14'd10230;
    code.size = 2'd2;
    run_search(2, 1, 1, 1, 4, code, 2, 1'b0, 3000, 2);
    hand_en = 1'b0;
    run_search(1, 1, 1, 2, 1, mem, 2, 1'b0, 5000, 3);

    // A dwell whose period index would pass 65,535 ends the search before its capture
    period_jump = 1'b1;
    run_search(0, 1, 1, 2, 1, gold, 0, 1'b1, 4000, 1);
    period_jump = 1'b0;

    // A break or an abort while the ring holds an offered record is ignored, with or without a
    // handoff, and the search ends with the record's code 0 and its detection.
    record_wait     = 3000;
    record_detected = 1'b1;
    late_end        = LATE_BREAK;
    run_search(0, 1, 1, 1, 1, gold, 0, 1'b0, 4000, 4);
    late_end = LATE_ABORT;
    run_search(0, 1, 1, 1, 1, gold, 1, 1'b0, 4000, 4);
    hand_en      = 1'b1;
    record_armed = 1'b1;
    run_search(0, 1, 1, 1, 1, gold, 0, 1'b1, 4000, 4);
    hand_en         = 1'b0;
    record_armed    = 1'b0;
    late_end        = LATE_NONE;
    record_detected = 1'b0;
    record_wait     = 20;

    reg_read(8'h50, value);
    $display("ACQ_CYCLES of the last search: %0d", value);
    $display("frames by gain 0 to 3: %0d %0d %0d %0d", gains_seen[0], gains_seen[1], gains_seen[2],
             gains_seen[3]);

    if (errors != 0) begin
      $fatal(1, "tb_acq: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge i_clk);
    $fatal(1, "tb_acq: watchdog expired");
  end

endmodule
