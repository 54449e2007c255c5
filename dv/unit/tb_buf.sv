`timescale 1ns / 1ps

module tb;
  import chb_pkg::*;

  parameter int NUM_STREAMS = 2;
  parameter bit HAS_WIDE = 1'b1;
  localparam longint SEED = 64'h5EED_B0F0_0000_0017;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int WORD_GAP_MIN = 97;  // one word per 16 samples at 65.4704 MHz
  localparam int WORD_GAP_MAX = 98;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  logic i_break = 1'b0;
  logic i_word_vld = 1'b0;
  widx_t i_word_idx = '0;
  logic [NUM_STREAMS-1:0][WORD_W-1:0] i_word = '0;
  logic [1:0][WORD_W-1:0] i_wide_word = '0;
  widx_t o_wr_word;
  widx_t o_wr_word2;
  ring_rd_t i_corr_rd = '0;
  ring_run_t o_run;
  ring_rsp_t o_corr_rsp;
  ring_rd_t i_acq_rd = '0;
  logic o_acq_rd_ready;
  ring_rsp_t o_acq_rsp;
  logic [31:0] o_overruns;

  always #1.25 i_clk = !i_clk;

  chb_buf #(
      .NUM_STREAMS(NUM_STREAMS),
      .HAS_WIDE   (HAS_WIDE)
  ) dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_break       (i_break),
      .i_word_vld    (i_word_vld),
      .i_word_idx    (i_word_idx),
      .i_word        (i_word),
      .i_wide_word   (i_wide_word),
      .o_wr_word     (o_wr_word),
      .o_wr_word2    (o_wr_word2),
      .o_run         (o_run),
      .i_corr_rd     (i_corr_rd),
      .o_corr_rsp    (o_corr_rsp),
      .i_acq_rd      (i_acq_rd),
      .o_acq_rd_ready(o_acq_rd_ready),
      .o_acq_rsp     (o_acq_rsp),
      .o_overruns    (o_overruns)
  );

  // A build with one main stream and no wide stream, on the same writer. Only directed reads of
  // its correlator port are made, and only before the first break.
  ring_rd_t main_corr_rd = '0;
  ring_rsp_t main_corr_rsp;
  ring_rsp_t main_acq_rsp;
  widx_t main_wr_word;
  widx_t main_wr_word2;
  ring_run_t main_run;
  logic main_acq_ready;
  logic [31:0] main_overruns;

  chb_buf #(
      .NUM_STREAMS(1),
      .HAS_WIDE   (1'b0)
  ) dut_main (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_break       (i_break),
      .i_word_vld    (i_word_vld),
      .i_word_idx    (i_word_idx),
      .i_word        (i_word[0]),
      .i_wide_word   (i_wide_word),
      .o_wr_word     (main_wr_word),
      .o_wr_word2    (main_wr_word2),
      .o_run         (main_run),
      .i_corr_rd     (main_corr_rd),
      .o_corr_rsp    (main_corr_rsp),
      .i_acq_rd      ('0),
      .o_acq_rd_ready(main_acq_ready),
      .o_acq_rsp     (main_acq_rsp),
      .o_overruns    (main_overruns)
  );

  // RANDOM SOURCE
  longint unsigned rng_state = SEED;

  function automatic longint unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int unsigned pick(input int unsigned range);
    return int'(next_random() % longint'(range));
  endfunction

  // Word contents depend on the run, the stream and the index, so a word of an
  // earlier lap or run never matches.
  function automatic ring_word_t word_data(input int run, input int stream, input longint word);
    longint unsigned hash;
    ring_word_t data;
    hash = longint'(run) * 64'h9E37_79B9_7F4A_7C15 ^ word * 64'hC2B2_AE3D_27D4_EB4F
           ^ longint'(stream) * 64'h1656_67B1_9E37_79F9;
    for (int part = 0; part < WORD_W / 64; part++) begin
      hash ^= hash >> 29;
      hash *= 64'hBF58_476D_1CE4_E5B9;
      hash ^= hash >> 32;
      data[part*64+:64] = hash;
    end
    return data;
  endfunction

  // TESTBENCH STATE
  longint cycle = 0;
  int run_id = 0;  // bumped at every break and reset
  longint delivered = 0;  // words given to the ring in this run
  longint delivered_at[$];  // cycle of each delivery not yet counted
  longint next_word_cycle = 0;
  bit writer_on = 1'b0;
  longint wr_word_seen = 0;
  longint wr_word_prev = 0;
  longint wide_seen = 0;  // wide words written, from RING2_WR_WORD
  longint wide_prev = 0;
  longint deliver_cycle[longint];  // cycle at which each entry of the run was given
  int errors = 0;
  longint expected_overruns = 0;
  longint checked_ok[2] = '{0, 0};
  longint checked_overrun[2] = '{0, 0};
  int acq_accepts = 0;
  int acq_waits = 0;

  typedef struct {
    longint  issue;     // cycle in which the request was presented or accepted
    int      run;
    stream_t stream;
    longint  word;
    bit      ok_known;
    bit      ok;
    bit      tag_ok;    // tagged with the ring's run in the cycle it was presented
  } read_t;

  read_t corr_q[$];
  read_t acq_q [$];

  // Traffic modes
  typedef enum int {
    READ_NORMAL,
    READ_LAGGING,
    READ_MIXED
  } read_mode_e;
  read_mode_e corr_mode = READ_NORMAL;
  read_mode_e acq_mode = READ_NORMAL;
  bit corr_on = 1'b0;
  bit acq_on = 1'b0;
  bit acq_future = 1'b0;

  int corr_left = 0;
  longint corr_word = 0;
  bit corr_started_last = 1'b0;
  stream_t corr_stream = '0;
  longint acq_word = 0;
  bit first_reads = 1'b0;
  bit break_request = 1'b0;
  ring_run_t ring_run = '0;  // run of the ring, advanced by every break
  longint directed_corr[$];  // words read one per cycle while the random reader is off
  ring_run_t directed_tag[$];  // and the run each of them is tagged with
  stream_t directed_stream[$];  // and its stream, 0 when the queue is empty
  int restart_gap = 2;

  function automatic bit held(input longint count, input longint word);
    return word >= 0 && word < count && word >= count - RING_WORDS;
  endfunction

  // Wide word v is held while it was written in the run, is at or after RING2_WR_WORD - 8192
  // and is earlier than RING2_WR_WORD.
  function automatic bit held_wide(input longint count, input longint word);
    return word >= 0 && word < count && word >= count - WRING_WORDS;
  endfunction

  function automatic bit present(input stream_t stream);
    return stream == 0 || (stream == 1 && NUM_STREAMS > 1) || (stream == 2 && HAS_WIDE);
  endfunction

  function automatic bit read_ok(input stream_t stream, input longint word);
    return present(stream) && (stream == 2 ? held_wide(wide_seen, word) : held(wr_word_seen, word));
  endfunction

  // Streams that can be read, with the absent stream 3 once in 64 draws
  function automatic stream_t pick_stream();
    int choice;
    if (pick(64) == 0) begin
      return 2'd3;
    end
    choice = pick(NUM_STREAMS + (HAS_WIDE ? 1 : 0));
    return choice == NUM_STREAMS ? 2'd2 : stream_t'(choice);
  endfunction

  // WORD INDEX BASE
  // The testbench counts words from the start of each run. The ring sees them from run_base,
  // modulo 2^44, which a run may start close to the wrap. The ring clears its count at a break
  // or reset, so the count is set to the base before the first word of the run.
  widx_t run_base = '0;
  widx_t next_run_base = '0;
  bit base_pending = 1'b0;

  function automatic widx_t ring_word(input longint word);
    return widx_t'(run_base + widx_t'(word));
  endfunction

  function automatic longint run_word(input widx_t word);
    widx_t ahead = word - run_base;
    return ahead[WIDX_W-1] ? longint'(ahead) - (longint'(1) << WIDX_W) : longint'(ahead);
  endfunction

  // Main word w is wide words 2w and 2w + 1, so a run's wide words count from twice its base,
  // modulo 2^44.
  function automatic widx_t wide_base();
    return widx_t'(run_base * 2);
  endfunction

  function automatic widx_t ring_word_of(input stream_t stream, input longint word);
    return stream == 2 ? widx_t'(wide_base() + widx_t'(word)) : ring_word(word);
  endfunction

  function automatic longint run_word_of(input stream_t stream, input widx_t word);
    widx_t ahead = word - (stream == 2 ? wide_base() : run_base);
    return ahead[WIDX_W-1] ? longint'(ahead) - (longint'(1) << WIDX_W) : longint'(ahead);
  endfunction

  always @(negedge i_clk) begin
    if (base_pending && i_rst_n && !i_break) begin
      dut.write_count_r = run_base;
      dut.oldest_r = run_base;
      dut.wr_word_r = run_base;
      dut_main.write_count_r = run_base;
      dut_main.oldest_r = run_base;
      dut_main.wr_word_r = run_base;
      base_pending = 1'b0;
    end
  end

  function automatic longint clamp_low(input longint value);
    return value < 0 ? 0 : value;
  endfunction

  // DRIVER AND CHECKER
  // Every edge the block below sees the outputs of the cycle that just ended
  // and drives the inputs of the next one.
  task automatic check_response(input string name, input int which, ref read_t queue[$],
                                input ring_rsp_t rsp);
    read_t expect_read;
    if (queue.size() != 0 && queue[0].issue + BUF_RD_LAT == cycle - 1) begin
      expect_read = queue.pop_front();
      if (!rsp.vld) begin
        $error("%s: no answer to word %0d issued in cycle %0d", name, expect_read.word,
               expect_read.issue);
        errors++;
      end else if (!expect_read.ok_known) begin
        $error("%s: access count of word %0d was never seen", name, expect_read.word);
        errors++;
      end else if (rsp.ok != expect_read.ok) begin
        $error("%s: word %0d ok %0b, expected %0b (count at access)", name, expect_read.word,
               rsp.ok, expect_read.ok);
        errors++;
      end else if (rsp.ok && rsp.data !== word_data(
              expect_read.run, int'(expect_read.stream), expect_read.word
          )) begin
        $error("%s: word %0d returned wrong data", name, expect_read.word);
        errors++;
      end else if (!rsp.ok && rsp.data !== '0) begin
        $error("%s: overrun on word %0d returned data", name, expect_read.word);
        errors++;
      end else if (rsp.ok) begin
        checked_ok[which]++;
      end else begin
        checked_overrun[which]++;
      end
      if (rsp.vld && !rsp.ok) begin
        expected_overruns++;
      end
    end else if (rsp.vld) begin
      $error("%s: answer without a request in cycle %0d", name, cycle - 1);
      errors++;
    end
  endtask

  task automatic note_access_count(ref read_t queue[$]);
    foreach (queue[index]) begin
      if (queue[index].issue + 1 == cycle - 1) begin
        queue[index].ok = read_ok(queue[index].stream, queue[index].word) && queue[index].tag_ok;
        queue[index].ok_known = 1'b1;
      end
    end
  endtask

  function automatic longint choose_word(input read_mode_e mode, input int length,
                                         input stream_t stream = '0);
    longint low;
    longint high;
    longint count;
    longint depth;
    read_mode_e use_mode;
    count = stream == 2 ? wide_seen : wr_word_seen;
    depth = stream == 2 ? WRING_WORDS : RING_WORDS;
    use_mode = mode == READ_MIXED ? (pick(4) == 0 ? READ_LAGGING : READ_NORMAL) : mode;
    if (use_mode == READ_NORMAL) begin
      low  = clamp_low(count - depth + 16);
      high = count - length;
    end else begin
      low  = clamp_low(count - depth - 200);
      high = clamp_low(count - depth + 8);
    end
    if (high < low) begin
      return -1;
    end
    return low + longint'(pick(int'(high - low + 1)));
  endfunction

  task automatic restart_run();
    run_id++;
    run_base = next_run_base;
    base_pending = 1'b1;
    delivered = 0;
    delivered_at.delete();
    next_word_cycle = cycle + restart_gap;
    corr_left = 0;
    acq_word = 0;
    wr_word_prev = 0;
    wide_prev = 0;
    deliver_cycle.delete();
  endtask

  always @(posedge i_clk) begin
    read_t request;
    longint start;
    int length;

    // OUTPUTS OF THE CYCLE JUST ENDED
    if (i_rst_n) begin
      wr_word_seen = run_word(o_wr_word);
      wide_seen = HAS_WIDE ? run_word_of(2'd2, o_wr_word2) : 0;
      if (!HAS_WIDE && o_wr_word2 != '0) begin
        $error("wide write count %0d without the wide stream", o_wr_word2);
        errors++;
      end
      if (main_wr_word2 != '0) begin
        $error("wide write count %0d in the build without the wide stream", main_wr_word2);
        errors++;
      end
      note_access_count(corr_q);
      note_access_count(acq_q);
      check_response("corr", 0, corr_q, o_corr_rsp);
      check_response("acq", 1, acq_q, o_acq_rsp);

      if (i_acq_rd.vld && o_acq_rd_ready) begin
        request = '{
            cycle - 1,
            run_id,
            i_acq_rd.stream,
            run_word_of(i_acq_rd.stream, i_acq_rd.word),
            1'b0,
            1'b0,
            i_acq_rd.run == ring_run
        };
        acq_q.push_back(request);
        acq_accepts++;
      end else if (i_acq_rd.vld) begin
        acq_waits++;
      end

      if (longint'(o_overruns) != expected_overruns) begin
        $error("overrun count %0d, expected %0d", o_overruns, expected_overruns);
        errors++;
        expected_overruns = longint'(o_overruns);
      end

      // The run advances at the end of a break cycle, and readers take the new one from then.
      if (o_run != ring_run) begin
        $error("ring run %0d, expected %0d", o_run, ring_run);
        errors++;
      end
      if (i_break) begin
        ring_run = ring_run + 1'b1;
      end

      if (!i_break) begin
        if (wr_word_seen != wr_word_prev && wr_word_seen != wr_word_prev + 1) begin
          $error("write count jumped from %0d to %0d", wr_word_prev, wr_word_seen);
          errors++;
        end
        if (wr_word_seen > delivered) begin
          $error("write count %0d ahead of the %0d words delivered", wr_word_seen, delivered);
          errors++;
        end
        while (delivered_at.size() != 0 && wr_word_seen > delivered - delivered_at.size()) begin
          void'(delivered_at.pop_front());
        end
        if (delivered_at.size() != 0 && cycle - delivered_at[0] > 8) begin
          $error("word %0d not in the ring 8 cycles after delivery",
                 delivered - delivered_at.size());
          errors++;
          void'(delivered_at.pop_front());
        end
        wr_word_prev = wr_word_seen;

        // Wide words 2e and 2e + 1 of entry e are written together or one after the other, in
        // order, and within 8 cycles of the entry's delivery.
        if (HAS_WIDE) begin
          if (wide_seen < wide_prev || wide_seen > wide_prev + 2) begin
            $error("wide write count moved from %0d to %0d", wide_prev, wide_seen);
            errors++;
          end
          if (wide_seen > 2 * delivered) begin
            $error("wide write count %0d ahead of the %0d wide words delivered", wide_seen,
                   2 * delivered);
            errors++;
          end
          if (wide_seen / 2 < delivered && deliver_cycle.exists(
                  wide_seen / 2
              ) && cycle - deliver_cycle[wide_seen/2] > 8) begin
            $error("wide words of entry %0d not in the ring 8 cycles after delivery",
                   wide_seen / 2);
            errors++;
            deliver_cycle.delete(wide_seen / 2);
          end
          if (wide_seen >= 2 && deliver_cycle.exists(wide_seen / 2 - 1)) begin
            deliver_cycle.delete(wide_seen / 2 - 1);
          end
          wide_prev = wide_seen;
        end
      end
    end else begin
      corr_q.delete();
      acq_q.delete();
      expected_overruns = 0;
      ring_run = '0;
      restart_run();
    end

    // INPUTS OF THE NEXT CYCLE
    i_word_vld <= 1'b0;
    i_break    <= break_request;
    if (break_request) begin
      // Reads already judged keep their count; the break only resets the count
      // for later accesses.
      restart_run();
      break_request = 1'b0;
    end else if (writer_on && cycle >= next_word_cycle) begin
      i_word_vld <= 1'b1;
      i_word_idx <= ring_word(delivered);
      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        i_word[stream] <= word_data(run_id, stream, delivered);
      end
      for (int half = 0; half < 2; half++) begin
        i_wide_word[half] <= word_data(run_id, 2, 2 * delivered + longint'(half));
      end
      deliver_cycle[delivered] = cycle;
      delivered_at.push_back(cycle);
      delivered++;
      next_word_cycle = cycle + WORD_GAP_MIN + pick(WORD_GAP_MAX - WORD_GAP_MIN + 1);
    end

    // Correlator runs: consecutive words, back to back, at most one start in
    // two cycles.
    i_corr_rd.vld <= 1'b0;
    if (first_reads) begin
      i_corr_rd <= '{1'b1, 1'b0, ring_run, ring_word(0)};
      corr_q.push_back('{cycle, run_id, 1'b0, 0, 1'b0, 1'b0, 1'b1});
      corr_started_last = 1'b1;
    end else if (!corr_on && directed_corr.size() != 0) begin
      ring_run_t tag;
      stream_t   stream;
      start = directed_corr.pop_front();
      tag = directed_tag.size() != 0 ? directed_tag.pop_front() : ring_run;
      stream = directed_stream.size() != 0 ? directed_stream.pop_front() : '0;
      i_corr_rd <= '{1'b1, stream, tag, ring_word_of(stream, start)};
      corr_q.push_back('{cycle, run_id, stream, start, 1'b0, 1'b0, tag == ring_run});
    end else if (corr_on && corr_left > 0) begin
      i_corr_rd <= '{1'b1, corr_stream, ring_run, ring_word_of(corr_stream, corr_word)};
      corr_q.push_back('{cycle, run_id, corr_stream, corr_word, 1'b0, 1'b0, 1'b1});
      corr_word++;
      corr_left--;
      corr_started_last = 1'b0;
    end else if (corr_on && !corr_started_last && pick(8) != 0) begin
      // A wide run reads a bank pair in two cycles, so runs of one or two wide words one after
      // the other could hold the writer off longer than the unit allows, as the scheduler never
      // does.
      corr_stream = pick_stream();
      length = corr_stream == 2 ? 3 + pick(62) : 1 + pick(64);
      start = choose_word(corr_mode, length, corr_stream);
      if (start >= 0) begin
        i_corr_rd <= '{1'b1, corr_stream, ring_run, ring_word_of(corr_stream, start)};
        corr_q.push_back('{cycle, run_id, corr_stream, start, 1'b0, 1'b0, 1'b1});
        corr_word = start + 1;
        corr_left = length - 1;
        corr_started_last = 1'b1;
      end else begin
        corr_started_last = 1'b0;
      end
    end else begin
      corr_started_last = 1'b0;
    end

    // Acquisition reader: holds a request until it is taken.
    if (first_reads) begin
      i_acq_rd <= '{1'b1, 1'b1, ring_run, ring_word(0)};
      first_reads = 1'b0;
    end else if (!(i_acq_rd.vld && !o_acq_rd_ready && i_rst_n)) begin
      i_acq_rd.vld <= 1'b0;
      if (acq_on && pick(4) != 0) begin
        if (acq_mode != READ_NORMAL && pick(8) == 0) begin
          start = choose_word(READ_LAGGING, 1);
          if (start >= 0) begin
            acq_word = start;
          end
        end else if (acq_future && pick(16) == 0) begin
          acq_word = wr_word_seen + 2 + pick(8);
        end else if (acq_word >= wr_word_seen || acq_word < wr_word_seen - RING_WORDS + 64) begin
          acq_word = clamp_low(wr_word_seen - RING_WORDS + 64 + pick(512));
        end
        if (acq_word < wr_word_seen || acq_future) begin
          stream_t stream;
          stream = pick_stream();
          if (stream == 2) begin
            i_acq_rd <= '{1'b1, stream, ring_run, ring_word_of(stream, 2 * acq_word + pick(2))};
          end else begin
            i_acq_rd <= '{1'b1, stream, ring_run, ring_word(acq_word)};
          end
          acq_word++;
        end
      end
    end

    cycle++;
  end

  // PHASES
  task automatic wait_cycles(input longint count);
    repeat (count) @(posedge i_clk);
  endtask

  task automatic core_reset(input int length);
    @(posedge i_clk);
    i_rst_n <= 1'b0;
    repeat (length) @(posedge i_clk);
    i_rst_n <= 1'b1;
  endtask

  // The break waits until every delivered word is in the ring and the next one is some cycles
  // away, so the words of the ending run are known exactly.
  task automatic stream_break();
    do @(posedge i_clk); while (delivered_at.size() != 0 || next_word_cycle < cycle + 8);
    break_request = 1'b1;
    wait_cycles(2);
  endtask

  // Reads of the ending run that reach the ring in the break cycle and the eleven after it fail,
  // and every failed read is counted, like a read outside that run's window and one of a word it
  // never wrote.
  task automatic test_break_in_flight();
    longint count;
    longint count_before;
    corr_on = 1'b0;
    acq_on  = 1'b0;
    wait_cycles(20);
    do @(posedge i_clk); while (delivered_at.size() != 0 || next_word_cycle < cycle + 20);
    count = wr_word_seen;
    for (int i = 0; i < 12; i++) begin
      directed_corr.push_back(count - 1 - longint'(i) * 37);
    end
    directed_corr.push_back(count - RING_WORDS - 5);
    directed_corr.push_back(count + 3);
    count_before  = longint'(o_overruns);
    break_request = 1'b1;
    wait_cycles(40);
    if (directed_corr.size() != 0) begin
      $error("directed reads not all issued");
      errors++;
    end
    if (longint'(o_overruns) - count_before != 14) begin
      $error("break with reads in flight: overrun count rose by %0d, expected 14",
             longint'(o_overruns) - count_before);
      errors++;
    end
    corr_on = 1'b1;
    acq_on  = 1'b1;
  endtask

  // After a break and a restart, reads tagged with the ended run ask for words that the new run
  // has written again. They fail and are counted, and the same words read with the new run's tag
  // return the new run's data.
  task automatic test_old_run_tag();
    ring_run_t old_run;
    longint count_before;
    corr_on = 1'b0;
    acq_on  = 1'b0;
    wait_cycles(20);
    old_run = ring_run;
    stream_break();
    do @(posedge i_clk); while (wr_word_seen < 8);
    count_before = longint'(o_overruns);
    for (int i = 0; i < 4; i++) begin
      directed_corr.push_back(longint'(i));
      directed_tag.push_back(old_run);
    end
    for (int i = 0; i < 4; i++) begin
      directed_corr.push_back(longint'(i));
      directed_tag.push_back(ring_run);
    end
    wait_cycles(20);
    if (longint'(o_overruns) - count_before != 4) begin
      $error("reads tagged with the ended run: overrun count rose by %0d, expected 4",
             longint'(o_overruns) - count_before);
      errors++;
    end
    corr_on = 1'b1;
    acq_on  = 1'b1;
  endtask

  // Wide reads at both ends of the wide window and one word outside each, and a read of the
  // stream that never exists. The checker judges each from the counts, and the overrun count
  // must rise by the four that fail.
  task automatic test_wide_edges(input string where);
    longint count;
    longint count_before;
    longint ok_before;
    longint words[6];
    corr_on = 1'b0;
    acq_on  = 1'b0;
    wait_cycles(20);
    do @(posedge i_clk); while (delivered_at.size() != 0 || next_word_cycle < cycle + 20);
    count = wide_seen;
    if (count != 2 * delivered || count < WRING_WORDS + 1) begin
      $error("%s: wide write count %0d, expected %0d and at least %0d", where, count,
             2 * delivered, WRING_WORDS + 1);
      errors++;
    end
    words = '{
        count - 1,
        count,
        count + 1,
        count - WRING_WORDS,
        count - WRING_WORDS - 1,
        count - WRING_WORDS + 1
    };
    foreach (words[index]) begin
      directed_corr.push_back(words[index]);
      directed_stream.push_back(2'd2);
    end
    directed_corr.push_back(wr_word_seen - 1);
    directed_stream.push_back(2'd3);
    count_before = longint'(o_overruns);
    ok_before = checked_ok[0];
    wait_cycles(20);
    if (longint'(o_overruns) - count_before != 4 || checked_ok[0] - ok_before != 3) begin
      $error("%s: wide window edges gave %0d overruns and %0d good reads, expected 4 and 3", where,
             longint'(o_overruns) - count_before, checked_ok[0] - ok_before);
      errors++;
    end
    corr_on = 1'b1;
    acq_on  = 1'b1;
  endtask

  // The build with one main stream answers a read of stream 0 and fails a read of streams 1, 2
  // and 3, and counts those three.
  task automatic test_absent_streams();
    longint word;
    longint count_before;
    do @(posedge i_clk); while (delivered_at.size() != 0 || next_word_cycle < cycle + 20);
    word = wr_word_seen - 10;
    if (main_wr_word != o_wr_word) begin
      $error("one-stream build: write count %0d, expected %0d", main_wr_word, o_wr_word);
      errors++;
    end
    count_before = longint'(main_overruns);
    for (int stream = 0; stream < 4; stream++) begin
      main_corr_rd <= '{
          1'b1,
          stream_t'(stream),
          main_run,
          stream == 2 ? widx_t'(2 * word) : widx_t'(word)
      };
      @(posedge i_clk);
      main_corr_rd <= '0;
      repeat (BUF_RD_LAT - 1) @(posedge i_clk);
      @(negedge i_clk);
      if (!main_corr_rsp.vld || main_corr_rsp.ok != (stream == 0)) begin
        $error("one-stream build: read of stream %0d answered vld %0b ok %0b", stream,
               main_corr_rsp.vld, main_corr_rsp.ok);
        errors++;
      end else if (stream == 0 && main_corr_rsp.data !== word_data(run_id, 0, word)) begin
        $error("one-stream build: word %0d returned wrong data", word);
        errors++;
      end
      @(posedge i_clk);
    end
    if (longint'(main_overruns) - count_before != 3) begin
      $error("one-stream build: overrun count rose by %0d, expected 3",
             longint'(main_overruns) - count_before);
      errors++;
    end
  endtask

  initial begin
    $display("tb_buf: seed %h", SEED);
    // First cycle after reset: both readers ask for word 0 before anything is
    // written.
    repeat (4) @(posedge i_clk);
    i_rst_n <= 1'b1;
    first_reads = 1'b1;
    wait_cycles(8);
    corr_on = 1'b1;
    acq_on  = 1'b1;
    if (checked_overrun[0] != 1 || checked_overrun[1] != 1) begin
      $error("first reads after reset were not answered as overruns");
      errors++;
    end

    // Fill and steady traffic at the real word rate
    writer_on = 1'b1;
    wait_cycles(longint'(RING_WORDS + 1200) * WORD_GAP_MIN);
    $display("tb_buf: steady traffic done, %0d words", delivered);
    test_absent_streams();
    if (HAS_WIDE) begin
      test_wide_edges("full ring");
    end
    $display("tb_buf: absent streams and wide window edges done");

    // Lagging readers past the ring depth
    corr_mode  = READ_MIXED;
    acq_mode   = READ_MIXED;
    acq_future = 1'b1;
    wait_cycles(600 * WORD_GAP_MIN);
    corr_mode = READ_LAGGING;
    acq_mode  = READ_LAGGING;
    wait_cycles(100 * WORD_GAP_MIN);
    $display("tb_buf: overrun traffic done, %0d overruns", expected_overruns);

    // Breaks with reads in flight, then in mid-traffic. The front end takes far longer to
    // restart than the reads in flight take to drain.
    restart_gap = 200;
    test_break_in_flight();
    wait_cycles(400 * WORD_GAP_MIN);
    $display("tb_buf: break with reads in flight done");
    test_old_run_tag();
    wait_cycles(400 * WORD_GAP_MIN);
    $display("tb_buf: reads of an ended run done");
    corr_mode  = READ_MIXED;
    acq_mode   = READ_MIXED;
    acq_future = 1'b0;
    stream_break();
    wait_cycles(400 * WORD_GAP_MIN);

    // Core reset in mid-traffic, one cycle and longer, and a read in the first
    // cycle after it
    core_reset(1);
    first_reads = 1'b1;
    wait_cycles(300 * WORD_GAP_MIN);
    core_reset(5);
    wait_cycles(300 * WORD_GAP_MIN);

    // A run that starts 3,000 words before the word index wraps, so the ring fills across the
    // wrap and lagging readers meet it. The readers stop over the break, since their words count
    // from the run's base.
    corr_on = 1'b0;
    acq_on  = 1'b0;
    wait_cycles(20);
    next_run_base = widx_t'(-3000);
    stream_break();
    wait_cycles(8);
    corr_on = 1'b1;
    acq_on  = 1'b1;
    wait_cycles(longint'(RING_WORDS + 2000) * WORD_GAP_MIN);
    if (HAS_WIDE) begin
      test_wide_edges("across the wrap");
    end
    if (o_wr_word >= widx_t'(RING_WORDS)) begin
      $error("write count %0d after the run across the wrap", o_wr_word);
      errors++;
    end
    $display("tb_buf: run across the word index wrap done, write count %0d", o_wr_word);
    writer_on = 1'b0;
    corr_on = 1'b0;
    acq_on = 1'b0;
    wait_cycles(16);

    $display("tb_buf: corr %0d ok %0d overrun, acq %0d ok %0d overrun, acq waited %0d of %0d",
             checked_ok[0], checked_overrun[0], checked_ok[1], checked_overrun[1], acq_waits,
             acq_accepts);
    if (checked_ok[0] < 100000 || checked_overrun[0] < 1000 || checked_ok[1] < 10000
        || checked_overrun[1] < 100) begin
      $error("too few checked reads");
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "tb_buf: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge i_clk);
    $fatal(1, "tb_buf: watchdog expired");
  end

endmodule
