`timescale 1ns / 1ps

module tb;
  import chb_pkg::*;

  localparam int unsigned SEED = 32'h7135_0E0C;
  localparam longint WATCHDOG = 4_000_000;
  localparam realtime CORE_PERIOD = 2.5;
  localparam realtime SMP_PERIOD = 15.274;

  // CLOCKS, RESETS, RANDOM
  logic clk = 1'b0;
  logic smp_clk = 1'b0;
  logic rst_n;
  logic smp_rst_n;
  always #1.25 clk = ~clk;
  initial begin
    #0.913;
    forever #7.637 smp_clk = ~smp_clk;
  end

  int unsigned rnd_state = SEED;
  function automatic int unsigned rnd();
    rnd_state ^= rnd_state << 13;
    rnd_state ^= rnd_state >> 17;
    rnd_state ^= rnd_state << 5;
    return rnd_state;
  endfunction

  longint cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog expired");
  end

  int errors = 0;
  task automatic fail(input string msg);
    errors++;
    $error("%0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // DUT
  logic smp_run;
  sidx_t smp_cnt;
  logic time_mark;
  logic pps;
  reg_req_t req;
  reg_rsp_t rsp;
  logic fe_running;
  logic brk;
  widx_t wr_word;
  logic time_valid;
  logic [1:0] epoch_vld;
  sidx_t [1:0] epoch_idx;
  logic [1:0] epoch_open;
  sidx_t epoch_done;
  logic epoch_done_vld;
  sidx_t progress_min;
  logic  progress_vld;

  // The testbench writes the largest index for "no channel busy".
  assign progress_vld = progress_min != '1;
  logic [1:0][6:0] latch_cnt;
  logic latch_vld;
  latch_t latch;
  rec_word_t rec;
  logic rec_ready;
  logic irq_overrun;
  logic irq_tmark_lost;
  logic irq_tmark;
  logic irq_pps;

  chb_time dut (
      .i_core_clk(clk),
      .i_core_rst_n(rst_n),
      .i_smp_clk(smp_clk),
      .i_smp_rst_n(smp_rst_n),
      .i_smp_run(smp_run),
      .i_smp_cnt(smp_cnt),
      .i_time_mark(time_mark),
      .o_pps(pps),
      .i_reg(req),
      .o_reg(rsp),
      .i_fe_running(fe_running),
      .i_break(brk),
      .i_wr_word(wr_word),
      .o_time_valid(time_valid),
      .o_epoch_vld(epoch_vld),
      .o_epoch_idx(epoch_idx),
      .o_epoch_open(epoch_open),
      .o_epoch_done(epoch_done),
      .o_epoch_done_vld(epoch_done_vld),
      .i_progress_min(progress_min),
      .i_progress_vld(progress_vld),
      .i_latch_cnt(latch_cnt),
      .i_latch_vld(latch_vld),
      .i_latch(latch),
      .o_rec(rec),
      .i_rec_ready(rec_ready),
      .o_irq_epoch_lost(irq_overrun),
      .o_irq_tmark_lost(irq_tmark_lost),
      .o_irq_tmark(irq_tmark),
      .o_irq_pps(irq_pps)
  );

  // REGISTER BUS
  task automatic reg_write(input logic [AXIL_AW-1:0] addr, input logic [31:0] data);
    req <= '{vld: 1'b1, we: 1'b1, addr: addr, wdata: data};
    @(posedge clk);
    req <= '0;
    do @(posedge clk); while (!rsp.vld);
  endtask

  task automatic reg_read(input logic [AXIL_AW-1:0] addr, output logic [31:0] data);
    req <= '{vld: 1'b1, we: 1'b0, addr: addr, wdata: '0};
    @(posedge clk);
    req <= '0;
    do @(posedge clk); while (!rsp.vld);
    data = rsp.rdata;
  endtask

  // SAMPLE SIDE STAND-IN
  // Counts samples while running; sample n is the n-th sample-clock edge with the run high.
  // A run may start at smp_start instead of 0, as if the count had reached it, so that the
  // index wraps during the run.
  realtime t0;
  sidx_t smp_start = '0;
  logic run_request = 1'b0;
  always @(posedge smp_clk) begin
    if (!smp_rst_n) begin
      smp_run <= 1'b0;
      smp_cnt <= smp_start;
    end else if (!run_request) begin
      smp_run <= 1'b0;
      smp_cnt <= smp_start;
    end else begin
      smp_cnt <= smp_run ? smp_cnt + 1'b1 : smp_start;
      smp_run <= 1'b1;
      if (smp_run && smp_cnt == smp_start) t0 = $realtime;
    end
  end

  // Samples from the start of the run to an index, modulo 2^48
  function automatic real since_start(input logic [SIDX_W-1:0] idx);
    logic [SIDX_W-1:0] ahead = idx - smp_start;
    return real'(longint'(ahead[SIDX_W-1] ? {16'hFFFF, ahead} : {16'h0000, ahead}));
  endfunction

  function automatic real theta(input realtime t);
    return (t - t0) / SMP_PERIOD;
  endfunction

  // RECORD SINK
  logic [AXI_DW-1:0] tmark_records[$][$];
  realtime mark_times[$];
  logic [AXI_DW-1:0] rec_words[$];
  logic [AXI_DW-1:0] rec_done[$][$];
  int rec_ready_pct = 70;
  always @(posedge clk) begin
    if (!rst_n) begin
      rec_ready <= 1'b0;
      rec_words.delete();
    end else begin
      if (rec.vld && rec_ready) begin
        if (rec.sop != (rec_words.size() == 0)) fail("record start flag");
        rec_words.push_back(rec.data);
        if (rec.eop) begin
          rec_done.push_back(rec_words);
          rec_words.delete();
        end
      end
      rec_ready <= int'(rnd() % 100) < rec_ready_pct;
    end
  end

  // SCHEDULER STAND-IN
  // Channels are caught up with the writer, so a block containing an open epoch's sample is
  // issued one cycle after the ring word passes it, with every latch counted at that cycle.
  typedef struct {
    int chan;
    int slot;
    longint due;
    latch_t data;
  } pend_t;

  widx_t wr_sched;
  int word_period = 4;
  int word_timer = 0;
  bit writer_on = 0;
  bit [1:0] issued;
  bit [1:0] hold;
  sidx_t slot_e[2];
  logic [NUM_CHAN-1:0] slot_mask[2];
  latch_t slot_latch[2][NUM_CHAN];
  logic [AXI_DW-1:0] expect_q[$][$];  // records expected, in epoch order
  longint expect_e[$];
  pend_t pend[$];
  int active_pct = 50;
  int latch_delay_max = 40;
  bit directed = 1'b0;  // the directed cases drive the scheduler side themselves

  function automatic latch_t random_latch(input int slot, input int chan);
    latch_t l;
    l.valid = 1'b1;
    l.slot = slot[0];
    l.chan = chan[5:0];
    l.stream = 2'(rnd() % 3);
    l.gen = 4'(rnd());
    l.code_phase = {14'(rnd()), 32'(rnd())};
    l.kcnt = rnd();
    l.sec_idx = 10'(rnd());
    l.carr_cycles = rnd();
    l.carr_frac = rnd();
    return l;
  endfunction

  // Epoch record as laid out in the interface specification, Memory rings and records
  function automatic void expect_record(input int slot, input sidx_t e, input int k);
    logic [AXI_DW-1:0] w[$];
    int valid = 0;
    for (int c = 0; c < NUM_CHAN; c++) valid += slot_mask[slot][c];
    w.push_back({16'(valid), 16'h0000, 12'h000, 12'd194, 8'h02});
    w.push_back({16'(k), e});
    for (int c = 0; c < NUM_CHAN; c++) begin
      latch_t l = slot_latch[slot][c];
      if (slot_mask[slot][c]) begin
        w.push_back({l.sec_idx, 2'b00, l.gen, l.stream[0], 1'b1, l.code_phase});
        w.push_back({l.carr_cycles, l.kcnt});
        w.push_back({31'h0, l.stream[1], l.carr_frac});
      end else begin
        w.push_back('0);
        w.push_back('0);
        w.push_back('0);
      end
    end
    expect_q.push_back(w);
    expect_e.push_back(longint'(e));
  endfunction

  longint last_k = -1;
  longint run_last_e = -1;  // last epoch opened since the break
  longint opened_e[$];  // every epoch opened, in order
  int epoch_gaps = 0;
  int overrun_irqs = 0;
  always @(posedge clk) if (rst_n && irq_overrun) overrun_irqs++;
  int tmark_lost_irqs = 0;
  always @(posedge clk) if (rst_n && irq_tmark_lost) tmark_lost_irqs++;
  int open_pulses = 0;  // epochs opened, in either mode
  always @(posedge clk) if (rst_n) open_pulses += $countones(epoch_open);

  // The scheduler reports progress in time units, the wide index, in which main sample p is
  // 2p modulo 2^48.
  function automatic sidx_t time_of(input sidx_t main_index);
    return sidx_t'(longint'(main_index) * 2);
  endfunction

  // sample of epoch k, and epoch number of sample e (-1 when e is no epoch), under the current
  // settings
  longint cfg_first;
  longint cfg_int;
  longint cfg_num;
  longint cfg_den;
  function automatic longint schedule_epoch(input longint k);
    return cfg_first + k * cfg_int + (k * cfg_num) / cfg_den;
  endfunction

  function automatic longint epoch_number(input longint e);
    longint k;
    k = (e - cfg_first) * cfg_den / (cfg_int * cfg_den + cfg_num);
    for (longint kk = k - 1; kk <= k + 1; kk++) if (kk >= 0 && schedule_epoch(kk) == e) return kk;
    return -1;
  endfunction

  always @(posedge clk) begin
    sidx_t pmin;
    if (!rst_n) begin
      wr_word <= '0;
      wr_sched <= '0;
      latch_cnt <= '0;
      latch_vld <= 1'b0;
      progress_min <= '1;
      issued = '0;
      pend.delete();
    end else if (!directed) begin
      wr_sched <= wr_word;
      // A break drops the latches still in flight, and the new run numbers its epochs from 0.
      if (brk) begin
        pend.delete();
        run_last_e = -1;
        last_k = -1;
      end else if (writer_on) begin
        if (word_timer == 0) begin
          wr_word <= wr_word + 1'b1;
          word_timer = word_period - 1;
        end else begin
          word_timer--;
        end
      end

      for (int j = 0; j < 2; j++) begin
        if (epoch_open[j]) begin
          longint k;
          slot_e[j] = epoch_idx[j];
          issued[j] = 1'b0;
          latch_cnt[j] <= '0;
          k = epoch_number(longint'(epoch_idx[j]));
          if (k < 0) fail($sformatf("epoch opened at sample %0d, not an epoch", epoch_idx[j]));
          if (k <= last_k) fail("epochs opened out of order");
          if (run_last_e >= 0 && longint'(epoch_idx[j]) <= run_last_e)
            fail($sformatf("epoch %0d opened at or before epoch %0d of the same run",
                           epoch_idx[j], run_last_e));
          if (last_k >= 0) epoch_gaps += int'(k - last_k - 1);
          last_k = k;
          run_last_e = longint'(epoch_idx[j]);
          opened_e.push_back(longint'(epoch_idx[j]));
          for (int c = 0; c < NUM_CHAN; c++) begin
            slot_mask[j][c] = int'(rnd() % 100) < active_pct;
            slot_latch[j][c] = random_latch(j, c);
          end
          expect_record(j, epoch_idx[j], int'(k));
        end else if (epoch_vld[j] && !issued[j] && !hold[j] &&
                     {wr_sched, 4'h0} > slot_e[j]) begin
          int n;
          n = 0;
          issued[j] = 1'b1;
          for (int c = 0; c < NUM_CHAN; c++) begin
            if (slot_mask[j][c]) begin
              pend_t p;
              p.chan = c;
              p.slot = j;
              p.due  = cycle + 1 + longint'(rnd() % latch_delay_max);
              p.data = slot_latch[j][c];
              pend.push_back(p);
              n++;
            end
          end
          latch_cnt[j] <= latch_cnt[j] + 7'(n);
        end
      end

      pmin = brk ? '1 : {wr_sched, 4'h0};
      for (int j = 0; j < 2; j++) begin
        if (epoch_vld[j] && !issued[j] && slot_e[j] < pmin) pmin = slot_e[j];
      end
      progress_min <= pmin == '1 ? pmin : time_of(pmin);

      latch_vld <= 1'b0;
      for (int i = 0; i < pend.size(); i++) begin
        if (pend[i].due <= cycle) begin
          latch_vld <= 1'b1;
          latch <= pend[i].data;
          pend.delete(i);
          break;
        end
      end
    end
  end

  // Checks every finished epoch record against the expected list, in epoch order.
  int lost_seen = 0;
  int records_checked = 0;
  longint checked_e[$];  // epoch of every record checked, in order
  task automatic check_records();
    while (rec_done.size() != 0) begin
      logic [AXI_DW-1:0] got[$];
      got = rec_done.pop_front();
      if (got[0][7:0] == REC_TMARK) begin
        tmark_records.push_back(got);
        continue;
      end
      if (got[0][7:0] != REC_EPOCH || got.size() != 194) begin
        fail("unexpected record");
        continue;
      end
      while (expect_e.size() != 0 && expect_e[0] != longint'(got[1][47:0])) begin
        fail($sformatf("epoch %0d has no record", expect_e[0]));
        void'(expect_e.pop_front());
        void'(expect_q.pop_front());
      end
      if (expect_e.size() == 0) begin
        fail($sformatf("record for epoch %0d not expected", got[1][47:0]));
        continue;
      end
      begin
        logic [AXI_DW-1:0] w[$];
        void'(expect_e.pop_front());
        w = expect_q.pop_front();
        for (int i = 0; i < 194; i++)
          if (got[i] !== w[i]) begin
            fail($sformatf("epoch record word %0d: %016h expected %016h", i, got[i], w[i]));
            break;
          end
      end
      records_checked++;
      checked_e.push_back(longint'(got[1][47:0]));
    end
  endtask

  // TIME MARK DRIVER
  task automatic mark_at(input realtime delay_ns);
    #(delay_ns);
    time_mark = 1'b1;
    mark_times.push_back($realtime);
    #(10 + (rnd() % 1000) / 100.0);
    time_mark = 1'b0;
  endtask

  // PPS MONITOR
  realtime pps_rise[$];
  int pps_high = 0;
  int pps_widths[$];
  int pps_irqs = 0;
  logic pps_prev = 1'b0;
  always @(posedge pps) pps_rise.push_back($realtime);
  always @(posedge clk) begin
    pps_prev <= pps;
    if (pps) pps_high++;
    if (!pps && pps_prev) begin
      pps_widths.push_back(pps_high);
      pps_high = 0;
    end
    if (irq_pps) pps_irqs++;
  end

  // TESTS
  task automatic start_stream();
    run_request = 1'b1;
    fe_running <= 1'b1;
    wait (time_valid);
    repeat (5000) @(posedge clk);  // the phase estimate settles over a few hundred samples
  endtask

  task automatic stream_break(input bit by_reset);
    if (by_reset) begin
      smp_rst_n = 1'b0;
      repeat (10) @(posedge clk);
    end else begin
      @(posedge clk);
    end
    brk <= 1'b1;
    fe_running <= 1'b0;
    @(posedge clk);
    brk <= 1'b0;
    run_request = 1'b0;
    repeat (40) @(posedge clk);
    smp_rst_n = 1'b1;
    repeat (40) @(posedge clk);
  endtask

  real worst_now = 0;
  task automatic test_time_now();
    logic [31:0] lo, hi, fr;
    real got, truth, err;
    for (int i = 0; i < 40; i++) begin
      realtime t;
      repeat (rnd() % 300) @(posedge clk);
      req <= '{vld: 1'b1, we: 1'b0, addr: REG_TIME_NOW_LO, wdata: '0};
      t = $realtime;  // the estimate read belongs to the edge that sampled the request
      @(posedge clk);
      req <= '0;
      do @(posedge clk); while (!rsp.vld);
      lo = rsp.rdata;
      reg_read(REG_TIME_NOW_HI, hi);
      reg_read(REG_TIME_FRAC, fr);
      got = since_start({hi[15:0], lo}) + real'(fr[15:0]) / 65536.0;
      truth = theta(t);
      err = (got - truth) * SMP_PERIOD;
      if (err < 0) err = -err;
      if (err > worst_now) worst_now = err;
      if (err > CORE_PERIOD) fail($sformatf("TIME_NOW off by %f ns", err));
    end
  endtask

  real worst_mark = 0;
  task automatic test_time_mark();
    logic [31:0] lo, hi, st;
    real got, err;
    tmark_records.delete();
    mark_times.delete();
    for (int i = 0; i < 30; i++) begin
      mark_at(200 + (rnd() % 100000) / 37.0);
      repeat (20) @(posedge clk);
      reg_read(REG_TMARK_STATUS, st);
      if (st[1:0] != 2'b01) fail($sformatf("TMARK_STATUS %0h after one mark", st));
      reg_read(REG_TMARK_IDX_LO, lo);
      reg_read(REG_TMARK_IDX_HI, hi);
      got = since_start({hi[15:0], lo}) + real'(hi[31:16]) / 65536.0;
      err = (got - theta(mark_times[i])) * SMP_PERIOD;
      if (err < 0) err = -err;
      if (err > worst_mark) worst_mark = err;
      if (err > CORE_PERIOD) fail($sformatf("time mark off by %f ns", err));
      reg_read(REG_TMARK_STATUS, st);
      if (st[1:0] != 2'b00) fail("TMARK_STATUS not cleared by the read");
    end
    // two marks before a read: overflow, both recorded
    mark_at(100);
    mark_at(100);
    repeat (20) @(posedge clk);
    reg_read(REG_TMARK_STATUS, st);
    if (st[1:0] != 2'b11) fail("overflow not flagged");
    reg_read(REG_TMARK_IDX_LO, lo);
    reg_read(REG_TMARK_IDX_HI, hi);
    got = since_start({hi[15:0], lo}) + real'(hi[31:16]) / 65536.0;
    err = (got - theta(mark_times[30])) * SMP_PERIOD;
    if (err > 2 * CORE_PERIOD || err < -2 * CORE_PERIOD) fail("register lost the first stamp");
    repeat (100) @(posedge clk);
    check_records();
    if (tmark_records.size() != 32) fail($sformatf("%0d time-mark records", tmark_records.size()));
    for (int i = 0; i < tmark_records.size() && i < 32; i++) begin
      logic [AXI_DW-1:0] w[$];
      w = tmark_records[i];
      if (w.size() != 2 || w[0] != {15'h0, i == 31, 16'h0, 12'h0, 12'd2, 8'h04})
        fail($sformatf("time-mark record %0d header %016h", i, w[0]));
      got = since_start(w[1][47:0]) + real'(w[1][63:48]) / 65536.0;
      err = (got - theta(mark_times[i])) * SMP_PERIOD;
      if (err > 2 * CORE_PERIOD || err < -2 * CORE_PERIOD) fail("time-mark record stamp");
    end

    // A mark between the two reads leaves TMARK_IDX_HI with the stamp that TMARK_IDX_LO gave.
    // The second mark falls half a sample period away from the phase of the first.
    mark_at(100);
    repeat (20) @(posedge clk);
    reg_read(REG_TMARK_IDX_LO, lo);
    begin
      realtime since = $realtime - mark_times[32];
      mark_at((real'(longint'(since / SMP_PERIOD)) + 100.5) * SMP_PERIOD - since);
    end
    repeat (20) @(posedge clk);
    reg_read(REG_TMARK_IDX_HI, hi);
    got = since_start({hi[15:0], lo}) + real'(hi[31:16]) / 65536.0;
    err = (got - theta(mark_times[32])) * SMP_PERIOD;
    if (err > CORE_PERIOD || err < -CORE_PERIOD)
      fail($sformatf("TMARK_IDX read as LO then HI across a second mark off by %f ns", err));
    reg_read(REG_TMARK_IDX_LO, lo);
    reg_read(REG_TMARK_IDX_HI, hi);
    got = since_start({hi[15:0], lo}) + real'(hi[31:16]) / 65536.0;
    err = (got - theta(mark_times[33])) * SMP_PERIOD;
    if (err > CORE_PERIOD || err < -CORE_PERIOD) fail("second stamp lost after the split read");
    repeat (20) @(posedge clk);
    check_records();
  endtask

  real worst_pps = 0;
  task automatic check_pps_edge(input longint idx, input int frac, input int edge_no);
    realtime instant;
    real err;
    instant = t0 + (since_start(idx[SIDX_W-1:0]) + real'(frac) / 65536.0) * SMP_PERIOD;
    if (pps_rise.size() <= edge_no) begin
      fail($sformatf("PPS edge %0d missing", edge_no));
      return;
    end
    err = pps_rise[edge_no] - instant;
    if (err < 0 ? -err > worst_pps : err > worst_pps) worst_pps = err < 0 ? -err : err;
    if (err > CORE_PERIOD || err < -CORE_PERIOD)
      fail($sformatf("PPS edge %0d %f ns from its instant", edge_no, err));
  endtask

  task automatic test_pps();
    logic [31:0] lo, hi, st;
    longint next;
    int frac;
    longint period;
    int pfrac;
    pps_rise.delete();
    pps_widths.delete();
    pps_irqs = 0;
    reg_read(REG_TIME_NOW_LO, lo);
    reg_read(REG_TIME_NOW_HI, hi);
    next = longint'({hi[15:0], lo}) + 3000;
    frac = 16'hA5C3;
    period = 7001;
    pfrac = 16'h8123;
    reg_write(REG_PPS_NEXT_LO, next[31:0]);
    reg_write(REG_PPS_NEXT_HI, {16'(frac), next[47:32]});
    reg_write(REG_PPS_PERIOD_INT, period[31:0]);
    reg_write(REG_PPS_PERIOD_FRAC, pfrac);
    reg_write(REG_PPS_WIDTH, 37);
    reg_write(REG_TIME_CTRL, 32'h2);
    for (int e = 0; e < 6; e++) begin
      longint total = longint'(frac) + longint'(e) * (period * 65536 + pfrac);
      wait (pps_rise.size() > e);
      check_pps_edge(next + total / 65536, int'(total % 65536), e);
    end
    repeat (100) @(posedge clk);
    if (pps_irqs != 6) fail($sformatf("%0d PPS interrupts for 6 edges", pps_irqs));
    foreach (pps_widths[i]) if (pps_widths[i] != 37) fail("PPS width");
    // PPS_NEXT reads back advanced by six periods
    begin
      longint total = longint'(frac) + 6 * (period * 65536 + pfrac);
      reg_read(REG_PPS_NEXT_LO, lo);
      reg_read(REG_PPS_NEXT_HI, hi);
      if ({hi[15:0], lo} != 48'(next + total / 65536) || hi[31:16] != 16'(total % 65536))
        fail("PPS_NEXT after six edges");
    end
    reg_write(REG_TIME_CTRL, 32'h0);

    // A period above 2^16 samples steps the upper part of the target too.
    pps_rise.delete();
    reg_read(REG_TIME_NOW_LO, lo);
    reg_read(REG_TIME_NOW_HI, hi);
    next = longint'({hi[15:0], lo}) + 3000;
    frac = 16'h1234;
    period = 69857;
    pfrac = 16'h4001;
    reg_write(REG_PPS_NEXT_LO, next[31:0]);
    reg_write(REG_PPS_NEXT_HI, {16'(frac), next[47:32]});
    reg_write(REG_PPS_PERIOD_INT, period[31:0]);
    reg_write(REG_PPS_PERIOD_FRAC, pfrac);
    reg_write(REG_TIME_CTRL, 32'h2);
    for (int e = 0; e < 3; e++) begin
      longint total = longint'(frac) + longint'(e) * (period * 65536 + pfrac);
      wait (pps_rise.size() > e);
      check_pps_edge(next + total / 65536, int'(total % 65536), e);
    end
    reg_write(REG_TIME_CTRL, 32'h0);
    period = 7001;
    reg_write(REG_PPS_PERIOD_INT, period[31:0]);

    // A target already in the past raises no edge until the next period in the future.
    pps_rise.delete();
    reg_read(REG_TIME_NOW_LO, lo);
    reg_read(REG_TIME_NOW_HI, hi);
    next = longint'({hi[15:0], lo}) - 2 * period - 500;
    frac = 16'h0100;
    reg_write(REG_PPS_NEXT_LO, next[31:0]);
    reg_write(REG_PPS_NEXT_HI, {16'(frac), next[47:32]});
    reg_write(REG_PPS_PERIOD_FRAC, 0);
    reg_write(REG_TIME_CTRL, 32'h2);
    wait (pps_rise.size() > 0);
    check_pps_edge(next + 3 * period, frac, 0);

    // A new PPS_NEXT written as LO, then HI nine cycles later, while the PPS runs. The lower
    // word alone with the old upper word is a target in the past, and the full value lies
    // 2^32 samples ahead, so it must read back exactly as written.
    reg_read(REG_TIME_NOW_LO, lo);
    reg_read(REG_TIME_NOW_HI, hi);
    next = longint'({hi[15:0], lo}) - 1000 + 64'h1_0000_0000;
    frac = 16'h0200;
    reg_write(REG_PPS_NEXT_LO, next[31:0]);
    repeat (9) @(posedge clk);
    reg_write(REG_PPS_NEXT_HI, {16'(frac), next[47:32]});
    repeat (100) @(posedge clk);
    reg_read(REG_PPS_NEXT_LO, lo);
    reg_read(REG_PPS_NEXT_HI, hi);
    if ({hi[15:0], lo} != next[47:0] || hi[31:16] != 16'(frac))
      fail($sformatf("PPS_NEXT written in two words reads %h.%h, written %h.%h", {hi[15:0], lo},
                     hi[31:16], next[47:0], 16'(frac)));
    reg_write(REG_TIME_CTRL, 32'h0);
  endtask

  task automatic configure_epochs(input longint first, input longint per_int, input int num,
                                  input int den);
    last_k    = -1;
    cfg_first = first;
    cfg_int   = per_int;
    cfg_num   = num;
    cfg_den   = den;
    reg_write(REG_EPOCH_FIRST_LO, first[31:0]);
    reg_write(REG_EPOCH_FIRST_HI, {16'h0, first[47:32]});
    reg_write(REG_EPOCH_PER_INT, per_int[31:0]);
    reg_write(REG_EPOCH_PER_FRAC, {16'(den), 16'(num)});
  endtask

  // Runs the writer until n more epochs have been expected and their records checked.
  task automatic run_epochs(input int n);
    int target = records_checked + n;
    longint start = cycle;
    while (records_checked < target) begin
      @(posedge clk);
      check_records();
      if (cycle - start > 400_000) begin
        fail($sformatf("epoch records stalled at %0d of %0d", records_checked, target));
        break;
      end
    end
  endtask

  sidx_t held_e;
  task automatic test_epochs();
    logic [31:0] st, lo, hi;
    longint ks[$];
    // default settings: 65,470 2/5 samples
    cfg_first = 0;
    cfg_int = 65470;
    cfg_num = 2;
    cfg_den = 5;
    expect_reg_val(REG_EPOCH_PER_INT, 65470);
    expect_reg_val(REG_EPOCH_PER_FRAC, 32'h0005_0002);
    expect_reg_val(REG_EPOCH_DONE_HI, 32'h0);
    reg_read(REG_TIME_STATUS, st);
    if (!st[18]) fail("TIME_STATUS.no_epoch clear before any epoch");
    configure_epochs(1000, 65470, 2, 5);
    word_period = 2;
    writer_on = 1;
    reg_write(REG_TIME_CTRL, 32'h1);
    run_epochs(12);
    for (int k = 0; k < 12; k++) ks.push_back(1000 + k * 65470 + (2 * k) / 5);
    reg_read(REG_EPOCH_DONE_LO, lo);
    reg_read(REG_EPOCH_DONE_HI, hi);
    reg_read(REG_TIME_STATUS, st);
    if (st[18]) fail("TIME_STATUS.no_epoch set after epochs completed");
    if (longint'({hi[15:0], lo}) < ks[11]) fail("TIME_EPOCH_DONE behind the records");
    if (epoch_done_vld !== 1'b1) fail("epoch done not valid");

    // short periods, random fractions, slow latches
    drain_epochs();
    repeat (300) @(posedge clk);
    check_records();
    expect_q.delete();
    expect_e.delete();
    configure_epochs(longint'({wr_word, 4'h0}) + 500, 37, 5, 7);
    latch_delay_max = 90;
    reg_write(REG_TIME_CTRL, 32'h1);
    run_epochs(60);

    // overrun: hold a block back so both slots stay busy
    begin
      int overruns_before;
      reg_read(REG_TIME_STATUS, st);
      overruns_before = int'(st[15:0]);
      latch_delay_max = 20;
      hold = 2'b11;
      repeat (37 * 2 * 4 * 4) @(posedge clk);
      reg_read(REG_TIME_STATUS, st);
      if (st[17:16] != 2'd2) fail("two epochs should be open");
      if (int'(st[15:0]) <= overruns_before) fail("no measurement overrun");
      hold = 2'b00;
      // the lost epochs have no record, the two held ones do
      repeat (2000) @(posedge clk);
      check_records();
      lost_seen = int'(st[15:0]) - overruns_before;
    end
    while (expect_e.size() > 2) begin
      void'(expect_e.pop_front());
      void'(expect_q.pop_front());
    end
    // real-time pace: every later epoch opens, so each lost one shows as a gap
    word_period = 150;
    rec_ready_pct = 100;
    tmark_records.delete();
    fork
      run_epochs(10);
      for (int i = 0; i < 8; i++) mark_at(1000 + (rnd() % 2000000) / 100.0);
    join
    repeat (200) @(posedge clk);
    check_records();
    if (tmark_records.size() != 8) fail("time marks lost among epoch records");
    // all channels idle: the epoch completes at once with no valid entry
    active_pct = 0;
    run_epochs(3);
    active_pct = 50;
    reg_read(REG_TIME_STATUS, st);
    if (int'(st[15:0]) != epoch_gaps || overrun_irqs != epoch_gaps)
      fail($sformatf("%0d epochs skipped, %0d overruns counted, %0d interrupts", epoch_gaps,
                     st[15:0], overrun_irqs));

    // a break closes open epochs without a record
    hold = 2'b01;
    repeat (2000) @(posedge clk);
    check_records();
    if (!epoch_vld[0]) fail("held epoch not open before the break");
    held_e = slot_e[0];
    writer_on = 0;
    stream_break(0);
    repeat (3000) @(posedge clk);
    foreach (rec_done[i])
      if (rec_done[i][0][7:0] == REC_EPOCH && rec_done[i][1][47:0] == held_e)
        fail("record for an epoch closed by the break");
    reg_read(REG_TIME_STATUS, st);
    if (st[17:16] != 2'd0) fail("epochs open after a break");
    if (epoch_done_vld) fail("epoch done still valid after a break");
    hold = 2'b00;
    expect_q.delete();
    expect_e.delete();
    rec_done.delete();
  endtask

  // SCHEDULER SIDE DRIVEN DIRECTLY
  task automatic send_latch(input latch_t value);
    latch_vld <= 1'b1;
    latch <= value;
    @(posedge clk);
    latch_vld <= 1'b0;
    @(posedge clk);
  endtask

  task automatic wait_record(input string what, output logic [AXI_DW-1:0] words[$]);
    longint start = cycle;
    while (rec_done.size() == 0 && cycle - start < 5000) @(posedge clk);
    if (rec_done.size() == 0) begin
      fail($sformatf("no record for %s", what));
      words.delete();
    end else begin
      words = rec_done.pop_front();
    end
  endtask

  task automatic check_epoch_done(input longint e, input string what);
    logic [31:0] lo, hi, st;
    if (!epoch_done_vld || longint'(epoch_done) != e)
      fail($sformatf("%s: epoch index for the start rule %0d (valid %0b), expected %0d", what,
                     epoch_done, epoch_done_vld, e));
    reg_read(REG_EPOCH_DONE_LO, lo);
    reg_read(REG_EPOCH_DONE_HI, hi);
    reg_read(REG_TIME_STATUS, st);
    if (st[18] || hi[31:16] != '0 || longint'({hi[15:0], lo}) != e)
      fail($sformatf("%s: TIME_EPOCH_DONE %0h_%08h, expected %0d", what, hi, lo, e));
  endtask

  // Channel 3 latches epoch E, is stopped and restarted before E and latches it again, and
  // channel 7's latch comes with the valid bit clear, so the record has one valid entry. The
  // next epoch then looks complete until a start before it lowers the progress: the start
  // rule goes back to E until that epoch really completes.
  task automatic test_epoch_directed();
    logic [AXI_DW-1:0] got[$];
    latch_t first_latch, second_latch, lost_latch;
    sidx_t e0, e1;
    int s0;
    directed = 1'b1;
    rec_ready_pct = 100;
    latch_vld <= 1'b0;
    latch_cnt <= '0;
    progress_min <= '0;
    fe_running <= 1'b1;
    repeat (50) @(posedge clk);
    rec_done.delete();
    reg_write(REG_TIME_CTRL, 32'h0);
    e0 = sidx_t'({wr_word, 4'h0}) + 800;
    e1 = e0 + 65470;
    configure_epochs(longint'(e0), 65470, 2, 5);
    reg_write(REG_TIME_CTRL, 32'h1);
    repeat (50) @(posedge clk);
    if (epoch_vld != 2'b11 || epoch_idx[0] == epoch_idx[1]) fail("directed epochs not open");
    s0 = epoch_idx[0] == e0 ? 0 : 1;
    if (epoch_idx[s0] != e0 || epoch_idx[1-s0] != e1) fail("directed epochs at the wrong samples");

    first_latch = random_latch(s0, 3);
    second_latch = random_latch(s0, 3);
    lost_latch = random_latch(s0, 7);
    lost_latch.valid = 1'b0;
    send_latch(first_latch);
    send_latch(second_latch);
    send_latch(lost_latch);
    latch_cnt[s0] <= 7'd3;
    wr_word <= widx_t'(e0 >> 4) + 2'd2;
    progress_min <= time_of(e0 + 100);
    wait_record("the epoch with a repeated and a lost latch", got);
    if (got.size() == 194) begin
      if (got[0][63:48] != 16'd1)
        fail($sformatf("epoch record header counts %0d entries, 1 valid", got[0][63:48]));
      if (got[1] != {16'd0, e0}) fail("epoch record index word");
      if (got[2+3*3] != {second_latch.sec_idx, 2'b00, second_latch.gen, second_latch.stream[0],
                         1'b1, second_latch.code_phase}
          || got[3+3*3] != {second_latch.carr_cycles, second_latch.kcnt}
          || got[4+3*3] != {31'h0, second_latch.stream[1], second_latch.carr_frac})
        fail("channel 3 entry is not its last latch");
      for (int c = 0; c < NUM_CHAN; c++)
        if (c != 3 && (got[2+3*c] != '0 || got[3+3*c] != '0 || got[4+3*c] != '0))
          fail($sformatf("entry of channel %0d not all zero", c));
    end else if (got.size() != 0) begin
      fail("epoch record length");
    end
    repeat (20) @(posedge clk);
    check_epoch_done(longint'(e0), "first directed epoch");

    // the next epoch looks complete, then a start judged against the older index shows
    latch_cnt <= '0;
    wr_word <= widx_t'(e1 >> 4) + 2'd2;
    progress_min <= time_of(e1 + 100);
    begin
      longint start = cycle;
      while (!(epoch_done_vld && epoch_done == e1) && cycle - start < 200) @(posedge clk);
      if (epoch_done != e1) fail("second directed epoch never looked complete");
    end
    progress_min <= time_of(e1 - 16);
    repeat (40) @(posedge clk);
    if (rec_done.size() != 0) fail("record for an epoch that did not complete");
    check_epoch_done(longint'(e0), "after a failed guard");

    // it completes once the progress passes it for good
    progress_min <= time_of(e1 + 100);
    wait_record("the epoch after a failed guard", got);
    if (got.size() == 194 && (got[1] != {16'd1, e1} || got[0][63:48] != 16'd0))
      fail("record of the epoch after a failed guard");
    repeat (20) @(posedge clk);
    check_epoch_done(longint'(e1), "second directed epoch");

    reg_write(REG_TIME_CTRL, 32'h0);
    end_directed();
  endtask

  // An epoch whose upper word differs completes between the two reads of TIME_EPOCH_DONE. The
  // upper word read second still belongs to the epoch that the lower word gave.
  task automatic test_epoch_done_split();
    logic [31:0] lo, hi;
    sidx_t e0, e1;
    directed = 1'b1;
    rec_ready_pct = 100;
    latch_vld <= 1'b0;
    latch_cnt <= '0;
    progress_min <= '0;
    fe_running <= 1'b1;
    e0 = sidx_t'(64'h1_0000_0000 - 20000);
    e1 = e0 + 65470;
    wr_word <= widx_t'((e0 - 3 * 65470) >> 4);
    repeat (50) @(posedge clk);
    rec_done.delete();
    configure_epochs(longint'(e0) - 2 * 65470, 65470, 0, 1);
    reg_write(REG_TIME_CTRL, 32'h1);
    complete_through(e0);
    check_epoch_done(longint'(e0), "epoch below 2^32");
    reg_read(REG_EPOCH_DONE_LO, lo);
    complete_through(e1);
    reg_read(REG_EPOCH_DONE_HI, hi);
    if ({hi[15:0], lo} != e0[47:0])
      fail($sformatf("TIME_EPOCH_DONE read across a completion gives %0h_%08h, expected %0h",
                     hi[15:0], lo, e0));
    check_epoch_done(longint'(e1), "epoch above 2^32");
    reg_write(REG_TIME_CTRL, 32'h0);
    end_directed();
  endtask

  // Moves the writer and the progress past the oldest open epoch, one epoch at a time, until
  // epoch e has completed.
  task automatic complete_through(input sidx_t e);
    longint start = cycle;
    while (!(epoch_done_vld && epoch_done == e) && cycle - start < 5000) begin
      sidx_t oldest;
      oldest = epoch_vld[0] && (!epoch_vld[1] || epoch_idx[0] < epoch_idx[1]) ? epoch_idx[0] :
          epoch_idx[1];
      if (epoch_vld != '0 && oldest <= e) begin
        wr_word <= widx_t'(oldest >> 4) + 2'd2;
        progress_min <= time_of(oldest + 100);
      end
      @(posedge clk);
    end
    if (!(epoch_done_vld && epoch_done == e)) fail($sformatf("epoch %0d did not complete", e));
    repeat (20) @(posedge clk);
  endtask

  // Completes the epochs left open by an earlier case, with epoch_en clear, before the writer is
  // moved far ahead. Otherwise complete_through moves the writer back to them, and the next
  // case's first epoch then lies 2^45 samples or more ahead of it and waits.
  task automatic close_open_epochs();
    if (epoch_vld != '0)
      complete_through(epoch_vld == 2'b11 ? (epoch_idx[0] < epoch_idx[1] ? epoch_idx[1] :
                       epoch_idx[0]) : epoch_idx[epoch_vld[1]]);
  endtask

  // An epoch E completes when the progress, in time units, is later than 2E modulo 2^48. A wide
  // channel at 2E or one sample before it holds the epoch, and so does a progress equal to E + 1,
  // which is earlier than 2E here. One wide sample past 2E completes it. The second epoch lies
  // above 2^47, so 2E wraps to a small index.
  task automatic test_epoch_wide_progress();
    sidx_t epochs[2];
    sidx_t e;
    sidx_t previous;
    sidx_t held_values[$];
    directed = 1'b1;
    rec_ready_pct = 100;
    epochs = '{sidx_t'(64'h4000_0000_0000 + 1000), sidx_t'(64'h8000_0000_0000 + 5000)};
    foreach (epochs[index]) begin
      e = epochs[index];
      previous = e - 65470;
      latch_vld <= 1'b0;
      latch_cnt <= '0;
      progress_min <= '0;
      fe_running <= 1'b1;
      close_open_epochs();
      wr_word <= widx_t'((e - 3 * 65470) >> 4);
      repeat (50) @(posedge clk);
      rec_done.delete();
      configure_epochs(longint'(e) - 2 * 65470, 65470, 0, 1);
      reg_write(REG_TIME_CTRL, 32'h1);
      complete_through(previous);
      check_epoch_done(longint'(previous), "epoch before the wide progress cases");
      wr_word <= widx_t'(e >> 4) + 2'd2;
      held_values = '{time_of(e), time_of(e) - 1'b1};
      if (index == 0) held_values.push_back(e + 1'b1);
      foreach (held_values[value]) begin
        progress_min <= held_values[value];
        repeat (60) @(posedge clk);
        check_epoch_done(longint'(previous), $sformatf(
                         "epoch %0h held at progress %0h", e, held_values[value]));
      end
      progress_min <= time_of(e) + 1'b1;
      repeat (60) @(posedge clk);
      check_epoch_done(longint'(e), $sformatf("epoch %0h at progress 2E + 1", e));
      reg_write(REG_TIME_CTRL, 32'h0);
      fe_running <= 1'b0;
      progress_min <= '1;
      repeat (50) @(posedge clk);
    end
    rec_done.delete();
    directed = 1'b0;
  endtask

  // Waits until both slots are open, with the ring writer past the older epoch or not yet at it.
  task automatic wait_two_open(input bit writer_past, output sidx_t older, output sidx_t newer);
    longint start = cycle;
    forever begin
      @(posedge clk);
      if (epoch_vld == 2'b11) begin
        older = epoch_idx[0] < epoch_idx[1] ? epoch_idx[0] : epoch_idx[1];
        newer = epoch_idx[0] < epoch_idx[1] ? epoch_idx[1] : epoch_idx[0];
        if (({wr_word, 4'h0} > older) == writer_past) break;
      end
      if (cycle - start > 100_000) begin
        fail("two epochs never open at once");
        break;
      end
    end
  endtask

  // A break with the ring writer starting again at word 0, as in a new run
  task automatic break_and_restart();
    stream_break(0);
    directed = 1'b1;
    wr_word <= '0;
    @(posedge clk);
    directed = 1'b0;
    start_stream();
  endtask

  task automatic drain_epochs();
    logic [31:0] st;
    reg_write(REG_TIME_CTRL, 32'h0);
    do begin
      repeat (100) @(posedge clk);
      check_records();
      reg_read(REG_TIME_STATUS, st);
    end while (st[17:16] != 2'd0 || expect_e.size() != 0);
  endtask

  // epoch_en is cleared and set again while the newer of two epochs is open. The generator starts
  // again from EPOCH_FIRST, and every epoch up to the open one is skipped. First with the same
  // settings, once the older epoch has its record, then with a schedule that has epochs exactly
  // at both open epochs and one between them.
  task automatic test_epoch_reenable();
    logic [31:0] st;
    sidx_t older, newer;
    int opens_before;
    break_and_restart();
    expect_q.delete();
    expect_e.delete();
    rec_done.delete();
    rec_ready_pct = 100;
    latch_delay_max = 40;
    active_pct = 50;
    word_period = 30;
    configure_epochs(555, 400, 0, 1);
    writer_on = 1;
    reg_write(REG_TIME_CTRL, 32'h1);
    run_epochs(2);

    wait_two_open(1'b1, older, newer);
    reg_write(REG_TIME_CTRL, 32'h0);
    do reg_read(REG_TIME_STATUS, st); while (st[17:16] != 2'd1);
    repeat (100 * word_period / 16) @(posedge clk);
    if (epoch_vld == '0) fail("newer epoch closed before epoch_en is set again");
    opens_before = opened_e.size();
    reg_write(REG_TIME_CTRL, 32'h1);
    run_epochs(4);
    if (opened_e.size() <= opens_before || opened_e[opens_before] != longint'(newer) + 400)
      fail($sformatf("after epoch_en is set again with epoch %0d open, epoch %0d opens first",
                     newer, opened_e.size() > opens_before ? opened_e[opens_before] : -1));

    wait_two_open(1'b0, older, newer);
    reg_write(REG_TIME_CTRL, 32'h0);
    configure_epochs(longint'(older) - 200, 200, 0, 1);
    opens_before = opened_e.size();
    reg_write(REG_TIME_CTRL, 32'h1);
    run_epochs(4);
    if (opened_e.size() <= opens_before || opened_e[opens_before] != longint'(newer) + 200)
      fail($sformatf("after new settings with epoch %0d open, epoch %0d opens first", newer,
                     opened_e.size() > opens_before ? opened_e[opens_before] : -1));
    drain_epochs();
  endtask

  // epoch_en is cleared while two epochs E0 and E1 are open, EPOCH_FIRST is written inside E1's
  // block after E1 together with a new period, and epoch_en is set again at once. Every epoch of
  // the new schedule up to E1's block is skipped without an overrun, and the first one in a later
  // block opens in E0's slot once E0's record is written. The random cases vary E0's lane, the
  // offset after E1 and NUM. The last two put the new first epoch on lane 15 of E1's block and on
  // lane 0 of the block after it.
  localparam int BLOCK_RANDOM_CASES = 6;

  task automatic wait_opens(input int count, input string what);
    longint start = cycle;
    while (opened_e.size() < count && cycle - start < 3000) begin
      @(posedge clk);
      check_records();
    end
    if (opened_e.size() < count) fail($sformatf("%s: no epoch opened", what));
    repeat (20) @(posedge clk);
    check_records();
  endtask

  // The two open epochs in TIME_STATUS and towards the scheduler, the number of epochs opened so
  // far with the newer one last, and the overrun count and interrupts
  task automatic expect_open(input longint older, input longint newer, input int opens,
                             input int overruns, input int irqs, input string what);
    logic [31:0] st;
    reg_read(REG_TIME_STATUS, st);
    if (st[17:16] != 2'd2) fail($sformatf("%s: %0d epochs open, expected 2", what, st[17:16]));
    if (int'(st[15:0]) != overruns || overrun_irqs != irqs)
      fail($sformatf("%s: %0d overruns and %0d interrupts, expected %0d and %0d", what, st[15:0],
                     overrun_irqs, overruns, irqs));
    if (epoch_vld != 2'b11
        || !(longint'(epoch_idx[0]) == older && longint'(epoch_idx[1]) == newer
             || longint'(epoch_idx[1]) == older && longint'(epoch_idx[0]) == newer))
      fail($sformatf("%s: epochs %0d and %0d open (valid %02b), expected %0d and %0d", what,
                     epoch_idx[0], epoch_idx[1], epoch_vld, older, newer));
    if (opened_e.size() != opens || opened_e[opens-1] != newer)
      fail($sformatf("%s: %0d epochs opened, the last %0d, expected %0d ending with %0d", what,
                     opened_e.size(), opened_e[opened_e.size()-1], opens, newer));
  endtask

  task automatic reenable_in_block(input int lane0, input int lane1, input int offset,
                                   input int num);
    logic [31:0] st;
    longint e0, e1, next;
    longint expected[$];
    longint k;
    int opens, checked_before, overruns, irqs;
    string what;
    what = $sformatf("E0 lane %0d, E1 lane %0d, first at E1 + %0d, NUM %0d", lane0, lane1, offset,
                     num);
    reg_read(REG_TIME_STATUS, st);
    overruns = int'(st[15:0]);
    irqs = overrun_irqs;
    checked_before = checked_e.size();

    // two epochs open ahead of the writer
    e0 = (longint'(wr_word) + 4) * 16 + lane0;
    e1 = e0 + 16 * longint'(2 + rnd() % 3) + lane1 - lane0;
    configure_epochs(e0, e1 - e0, num, 3);
    opens = opened_e.size() + 2;
    reg_write(REG_TIME_CTRL, 32'h1);
    wait_opens(opens, what);
    reg_write(REG_TIME_CTRL, 32'h0);
    expect_open(e0, e1, opens, overruns, irqs, {what, ", before the new settings"});

    // new schedule, expected epochs from the block rule
    configure_epochs(e1 + offset, 16 + longint'(rnd() % 40), num, 3);
    k = 0;
    while (schedule_epoch(k) >> LANE_W <= e1 >> LANE_W) k++;
    next = schedule_epoch(k);
    expected = '{e0, e1, next, schedule_epoch(k + 1)};
    reg_write(REG_TIME_CTRL, 32'h1);
    repeat (20) @(posedge clk);
    expect_open(e0, e1, opens, overruns, irqs, {what, ", while E0 is open"});

    // E0 completes and frees its slot
    wr_word <= widx_t'(e0 >> LANE_W) + 1'b1;
    wait_opens(opens + 1, what);
    expect_open(e1, next, opens + 1, overruns, irqs, {what, ", after the record of E0"});

    // E1 completes, the schedule goes on
    wr_word <= widx_t'(e1 >> LANE_W) + 1'b1;
    wait_opens(opens + 2, what);
    expect_open(next, expected[3], opens + 2, overruns, irqs, {what, ", after the record of E1"});

    // The enable is cleared before the writer moves on, so that no later epoch is lost.
    reg_write(REG_TIME_CTRL, 32'h0);
    wr_word <= widx_t'(expected[3] >> LANE_W) + 1'b1;
    drain_epochs();
    reg_read(REG_TIME_STATUS, st);
    if (int'(st[15:0]) != overruns || overrun_irqs != irqs)
      fail($sformatf("%s: epochs lost after the drain", what));
    if (checked_e.size() != checked_before + expected.size())
      fail($sformatf("%s: %0d records, expected %0d", what, checked_e.size() - checked_before,
                     expected.size()));
    foreach (expected[i])
      if (checked_before + i < checked_e.size() && checked_e[checked_before+i] != expected[i])
        fail($sformatf("%s: record %0d is for epoch %0d, expected %0d", what, i,
                       checked_e[checked_before+i], expected[i]));
  endtask

  task automatic test_epoch_reenable_block();
    writer_on = 0;
    rec_ready_pct = 100;
    for (int n = 0; n < BLOCK_RANDOM_CASES + 2; n++) begin
      int lane0, lane1, offset;
      lane0 = int'(rnd() % 14);
      if (n < BLOCK_RANDOM_CASES) begin
        offset = 1 + int'(rnd() % 15);
        lane1  = int'(rnd() % (16 - offset));
      end else begin
        lane1  = int'(rnd() % 15);
        offset = (n == BLOCK_RANDOM_CASES ? 15 : 16) - lane1;
      end
      reenable_in_block(lane0, lane1, offset, int'(rnd() % 3));
    end
    writer_on = 1;
  endtask

  // A break while the completed epoch's record waits for the ring. That slot is kept and its
  // record goes first, and the new run opens its epochs from EPOCH_FIRST in the other slot,
  // although they are earlier than the kept one.
  task automatic test_epoch_break_held();
    logic [31:0] st;
    longint waiting;
    longint start;
    int opens_before;
    configure_epochs(555, 400, 0, 1);
    break_and_restart();
    reg_write(REG_TIME_CTRL, 32'h1);
    run_epochs(2);

    rec_ready_pct = 0;
    start = cycle;
    while (!(rec.vld && $countones(epoch_vld) == 1) && cycle - start < 100_000) @(posedge clk);
    repeat (2000) @(posedge clk);
    reg_read(REG_TIME_STATUS, st);
    if (!rec.vld || st[17:16] != 2'd2) fail("no record waiting beside an open epoch");
    waiting = expect_e[0];
    for (int j = 0; j < 2; j++)
      if (epoch_vld[j] && longint'(slot_e[j]) == waiting) fail("waiting epoch still open");
    while (expect_e.size() > 1) begin
      void'(expect_e.pop_back());
      void'(expect_q.pop_back());
    end

    opens_before = opened_e.size();
    break_and_restart();
    if (opened_e.size() <= opens_before || opened_e[opens_before] != 555)
      fail($sformatf("new run opens epoch %0d first beside the kept epoch %0d",
                     opened_e.size() > opens_before ? opened_e[opens_before] : -1, waiting));
    rec_ready_pct = 100;
    run_epochs(3);
    drain_epochs();
    writer_on = 0;
    stream_break(0);
    rec_done.delete();
  endtask

  // With the record port held, eight time-mark records wait and later ones are lost. Each loss
  // is counted, sets the sticky flag and raises the measurement overrun interrupt.
  localparam int TMARK_WAITING = 8;
  localparam int TMARK_MARKS = 12;

  task automatic test_time_mark_lost();
    logic [31:0] st, lo, hi;
    int irqs_before;
    expect_reg_val(REG_TMARK_LOST, 32'h0);
    repeat (50) @(posedge clk);
    rec_done.delete();
    tmark_records.delete();
    mark_times.delete();
    irqs_before = tmark_lost_irqs;
    rec_ready_pct = 0;
    repeat (5) @(posedge clk);
    for (int i = 0; i < TMARK_MARKS; i++) begin
      mark_at(200 + (rnd() % 10000) / 37.0);
      repeat (20) @(posedge clk);
      reg_read(REG_TMARK_IDX_LO, lo);
      reg_read(REG_TMARK_IDX_HI, hi);
    end
    reg_read(REG_TMARK_STATUS, st);
    if (!st[2]) fail("TMARK_STATUS.lost not set");
    expect_reg_val(REG_TMARK_LOST, TMARK_MARKS - TMARK_WAITING);
    if (tmark_lost_irqs - irqs_before != TMARK_MARKS - TMARK_WAITING)
      fail($sformatf("%0d lost-mark interrupts for %0d lost records", tmark_lost_irqs - irqs_before,
                     TMARK_MARKS - TMARK_WAITING));
    rec_ready_pct = 100;
    repeat (200) @(posedge clk);
    foreach (rec_done[i]) if (rec_done[i][0][7:0] == REC_TMARK) tmark_records.push_back(rec_done[i]);
    rec_done.delete();
    if (tmark_records.size() != TMARK_WAITING)
      fail($sformatf("%0d time-mark records kept, %0d expected", tmark_records.size(), TMARK_WAITING));
    for (int i = 0; i < tmark_records.size() && i < TMARK_WAITING; i++) begin
      real got, err;
      got = real'(tmark_records[i][1][47:0]) + real'(tmark_records[i][1][63:48]) / 65536.0;
      err = (got - theta(mark_times[i])) * SMP_PERIOD;
      if (err > 2 * CORE_PERIOD || err < -2 * CORE_PERIOD) fail("kept record is not of an early mark");
    end
    reg_read(REG_TMARK_STATUS, st);
    if (!st[2]) fail("TMARK_STATUS.lost not sticky");
    reg_write(REG_TMARK_STATUS, 32'h4);
    reg_read(REG_TMARK_STATUS, st);
    if (st[2]) fail("TMARK_STATUS.lost not cleared by writing 1");
    expect_reg_val(REG_TMARK_LOST, TMARK_MARKS - TMARK_WAITING);
  endtask

  // FAR EPOCHS
  // An epoch opens only while its word is less than 2^41 words ahead of the ring writer, and one
  // further ahead waits without an overrun. The cases drive the writer and the scheduler side
  // directly.
  localparam longint WINDOW_WORDS = 64'd1 << 41;
  int far_records = 0;

  function automatic widx_t word_of(input sidx_t e);
    return e[SIDX_W-1:LANE_W];
  endfunction

  task automatic far_setup();
    directed = 1'b1;
    rec_ready_pct = 100;
    latch_vld <= 1'b0;
    latch_cnt <= '0;
    fe_running <= 1'b1;
    reg_write(REG_TIME_CTRL, 32'h0);
    close_open_epochs();
    repeat (50) @(posedge clk);
    rec_done.delete();
  endtask

  // The front end stops and the directed part hands the epochs back to the random checks
  task automatic end_directed();
    fe_running <= 1'b0;
    progress_min <= '1;
    repeat (50) @(posedge clk);
    rec_done.delete();
    directed = 1'b0;
  endtask

  // The counts before the enable, then 200 cycles with the epochs enabled
  task automatic far_enable(output int overruns, output int irqs, output int opens);
    logic [31:0] st;
    reg_read(REG_TIME_STATUS, st);
    overruns = int'(st[15:0]);
    irqs = overrun_irqs;
    opens = open_pulses;
    reg_write(REG_TIME_CTRL, 32'h1);
    repeat (200) @(posedge clk);
  endtask

  task automatic far_teardown();
    logic [31:0] st;
    reg_write(REG_TIME_CTRL, 32'h0);
    do reg_read(REG_TIME_STATUS, st); while (st[17:16] != 2'd0);
    end_directed();
  endtask

  // The open epochs must be exactly those listed, with no further open and no overrun since the
  // counts given.
  task automatic expect_far_state(input sidx_t open_e[$], input int opens, input int overruns,
                                  input int irqs, input string what);
    logic [31:0] st;
    reg_read(REG_TIME_STATUS, st);
    if (int'(st[17:16]) != open_e.size())
      fail($sformatf("%s: TIME_STATUS counts %0d open epochs, expected %0d", what, st[17:16],
                     open_e.size()));
    if ($countones(epoch_vld) != open_e.size())
      fail($sformatf("%s: %0d epochs open towards the scheduler, expected %0d", what,
                     $countones(epoch_vld), open_e.size()));
    foreach (open_e[i])
      if (!(epoch_vld[0] && epoch_idx[0] == open_e[i]) && !(epoch_vld[1] && epoch_idx[1] == open_e[i]))
        fail($sformatf("%s: epoch %0h not open", what, open_e[i]));
    if (open_pulses != opens)
      fail($sformatf("%s: %0d epochs opened, expected %0d", what, open_pulses, opens));
    if (int'(st[15:0]) != overruns || overrun_irqs != irqs)
      fail($sformatf("%s: %0d overruns and %0d interrupts, expected %0d and %0d", what, st[15:0],
                     overrun_irqs, overruns, irqs));
  endtask

  // Latches epoch e on a few channels, moves the writer and the progress past it and checks its
  // record and TIME_EPOCH_DONE.
  task automatic latch_and_complete(input sidx_t e, input int k, input string what);
    logic [AXI_DW-1:0] got[$];
    latch_t latches[NUM_CHAN];
    logic [NUM_CHAN-1:0] mask;
    int s, n;
    if (epoch_vld[0] && epoch_idx[0] == e) s = 0;
    else if (epoch_vld[1] && epoch_idx[1] == e) s = 1;
    else begin
      fail($sformatf("%s: epoch %0h is not open to latch", what, e));
      return;
    end
    mask = '0;
    for (int i = 0; i < 4; i++) mask[rnd()%NUM_CHAN] = 1'b1;
    n = 0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      latches[c] = random_latch(s, c);
      if (mask[c]) begin
        send_latch(latches[c]);
        n++;
      end
    end
    latch_cnt[s] <= 7'(n);
    wr_word <= word_of(e) + 2'd2;
    progress_min <= time_of(e + 100);
    wait_record(what, got);
    if (got.size() == 194) begin
      far_records++;
      if (got[0][63:48] != 16'(n))
        fail($sformatf("%s: record header counts %0d entries, %0d valid", what, got[0][63:48], n));
      if (got[1] != {16'(k), e})
        fail($sformatf("%s: record index word %016h, expected epoch %0d at %0h", what, got[1], k, e));
      for (int c = 0; c < NUM_CHAN; c++) begin
        logic [AXI_DW-1:0] w[3];
        latch_t l = latches[c];
        w[0] = {l.sec_idx, 2'b00, l.gen, l.stream[0], 1'b1, l.code_phase};
        w[1] = {l.carr_cycles, l.kcnt};
        w[2] = {31'h0, l.stream[1], l.carr_frac};
        if (!mask[c]) w = '{'0, '0, '0};
        if (got[2+3*c] != w[0] || got[3+3*c] != w[1] || got[4+3*c] != w[2])
          fail($sformatf("%s: entry of channel %0d", what, c));
      end
    end else if (got.size() != 0) begin
      fail($sformatf("%s: record length %0d", what, got.size()));
    end
    repeat (20) @(posedge clk);
    check_epoch_done(longint'(e), what);
    latch_cnt[s] <= '0;
  endtask

  // EPOCH_FIRST lies `ahead` samples past the writer's word `base`. Below 2^45 it opens at once,
  // and the next epoch, beyond the line, waits. Otherwise it waits, also with the writer exactly
  // 2^41 words short of it, and opens once the writer is one word nearer. Either way it then
  // latches and completes as any epoch, and the next two open once the writer has passed it.
  localparam longint FAR_PERIOD = 65470;

  task automatic far_epoch(input widx_t base, input longint ahead, input string what);
    sidx_t e, next, after;
    sidx_t none[$];
    int opens, overruns, irqs;
    far_setup();
    wr_word <= base;
    progress_min <= time_of({base, 4'h0});
    repeat (20) @(posedge clk);
    e = sidx_t'({base, 4'h0} + ahead);
    next = e + sidx_t'(FAR_PERIOD);
    after = next + sidx_t'(FAR_PERIOD);
    configure_epochs(longint'(e), FAR_PERIOD, 0, 1);
    far_enable(overruns, irqs, opens);
    if (ahead < (64'd1 << 45)) begin
      expect_far_state('{e}, opens + 1, overruns, irqs, {what, ", next epoch beyond the line"});
      opens++;
    end else begin
      expect_far_state(none, opens, overruns, irqs, {what, ", writer far behind"});
      wr_word <= word_of(e) - widx_t'(WINDOW_WORDS);
      repeat (200) @(posedge clk);
      expect_far_state(none, opens, overruns, irqs, {what, ", writer 2^41 words short"});
      wr_word <= word_of(e) - widx_t'(WINDOW_WORDS) + 1'b1;
      repeat (200) @(posedge clk);
      expect_far_state('{e}, opens + 1, overruns, irqs, {what, ", writer within 2^41 words"});
      opens++;
    end

    latch_and_complete(e, 0, what);
    repeat (50) @(posedge clk);
    expect_far_state('{next, after}, opens + 2, overruns, irqs, {what, ", after the record"});
    reg_write(REG_TIME_CTRL, 32'h0);
    complete_through(after);
    far_teardown();
  endtask

  task automatic test_epoch_far();
    // the writer at 2^47 + 2^46, so that the epoch 2^47 - 16 ahead lies across the index wrap
    far_epoch(widx_t'(64'hC00_0000_0000), (64'd1 << 45) - 16, "2^45 - 16 ahead");
    far_epoch(widx_t'(64'hC00_0000_0000), 64'd1 << 45, "2^45 ahead");
    far_epoch(widx_t'(64'hC00_0000_0000) + 3'd5, (64'd1 << 45) + 9, "2^45 + 9 ahead");
    far_epoch(widx_t'(64'hC00_0000_0000), (64'd1 << 47) - 16, "2^47 - 16 ahead");
  endtask

  // A schedule at the longest legal period whose first epoch lies inside the line and whose
  // later ones lie beyond it. The second epoch waits with a slot free, opens beside the first
  // once the writer comes within 2^41 words of it, and the rest open as the records free their
  // slots, with no overrun. The first epoch lies just below a multiple of 2^32, so the first step
  // carries into the upper word of the index.
  localparam longint CROSS_PERIOD = 64'd1 << 26;

  task automatic test_epoch_far_schedule();
    widx_t base;
    sidx_t e[4];
    sidx_t none[$];
    int opens, overruns, irqs;
    string what;
    what = "schedule across the line";
    far_setup();
    base = widx_t'(64'h0FF_FFF0_0000);
    wr_word <= base;
    progress_min <= time_of({base, 4'h0});
    repeat (20) @(posedge clk);
    e[0] = sidx_t'({base, 4'h0} + (64'd1 << 45) - 3 * 64'd16 - 64'd7);
    configure_epochs(longint'(e[0]), CROSS_PERIOD, 2, 3);
    for (int k = 1; k < 4; k++) e[k] = sidx_t'(schedule_epoch(k));
    far_enable(overruns, irqs, opens);
    expect_far_state('{e[0]}, opens + 1, overruns, irqs, {what, ", second epoch beyond"});

    wr_word <= word_of(e[1]) - widx_t'(WINDOW_WORDS);
    repeat (200) @(posedge clk);
    expect_far_state('{e[0]}, opens + 1, overruns, irqs, {what, ", second epoch 2^41 words ahead"});
    wr_word <= word_of(e[1]) - widx_t'(WINDOW_WORDS) + 1'b1;
    repeat (200) @(posedge clk);
    expect_far_state('{e[0], e[1]}, opens + 2, overruns, irqs, {what, ", second epoch within"});

    latch_and_complete(e[0], 0, {what, ", epoch 0"});
    repeat (50) @(posedge clk);
    expect_far_state('{e[1], e[2]}, opens + 3, overruns, irqs, {what, ", after epoch 0"});
    latch_and_complete(e[1], 1, {what, ", epoch 1"});
    repeat (50) @(posedge clk);
    expect_far_state('{e[2], e[3]}, opens + 4, overruns, irqs, {what, ", after epoch 1"});
    reg_write(REG_TIME_CTRL, 32'h0);
    latch_and_complete(e[2], 2, {what, ", epoch 2"});
    latch_and_complete(e[3], 3, {what, ", epoch 3"});
    repeat (50) @(posedge clk);
    expect_far_state(none, opens + 4, overruns, irqs, {what, ", at the end"});
    far_teardown();
  endtask

  task automatic expect_reg_val(input logic [AXIL_AW-1:0] addr, input logic [31:0] value);
    logic [31:0] data;
    reg_read(addr, data);
    if (data != value) fail($sformatf("register %05h reads %08h, expected %08h", addr, data, value));
  endtask

  initial begin
    logic [31:0] st;
    longint sub_step;
    rst_n = 1'b0;
    smp_rst_n = 1'b0;
    req = '0;
    brk = 1'b0;
    fe_running = 1'b0;
    time_mark = 1'b0;
    hold = '0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    smp_rst_n = 1'b1;
    repeat (5) @(posedge clk);

    expect_reg_val(REG_TIME_SUB_STEP, 32'h29E6_A76A);
    expect_reg_val(REG_PPS_PERIOD_INT, 65470400);
    expect_reg_val(REG_PPS_WIDTH, 40000000);
    expect_reg_val(REG_PPS_NEXT_LO, 32'h0);
    expect_reg_val(REG_PPS_NEXT_HI, 32'h0);
    expect_reg_val(REG_PPS_PERIOD_FRAC, 32'h0);
    expect_reg_val(REG_TIME_CTRL, 32'h0);
    expect_reg_val(REG_EPOCH_PER_INT, 65470);
    expect_reg_val(REG_EPOCH_PER_FRAC, 32'h0005_0002);
    sub_step = longint'(CORE_PERIOD / SMP_PERIOD * 4294967296.0 + 0.5);
    reg_write(REG_TIME_SUB_STEP, sub_step[31:0]);
    if (time_valid) fail("time valid before the stream");

    start_stream();
    test_time_now();
    $display("TIME_NOW worst error %f ns", worst_now);
    test_time_mark();
    $display("time mark worst error %f ns", worst_mark);
    test_pps();
    $display("PPS worst edge error %f ns", worst_pps);

    // break by a sample-domain reset: time invalid, PPS disarmed
    pps_rise.delete();
    stream_break(1);
    if (time_valid) fail("time valid after a break");
    expect_reg_val(REG_TIME_CTRL, 32'h0);
    repeat (70000) @(posedge clk);
    if (pps_rise.size() != 0) fail("PPS edge while disarmed");

    // restart: sample index from 0 again
    start_stream();
    test_time_now();
    $display("TIME_NOW worst error after restart %f ns", worst_now);

    // a step 100 ppm off the true clock ratio is pulled in by the count
    reg_write(REG_TIME_SUB_STEP, sub_step[31:0] + 32'd70000);
    repeat (5000) @(posedge clk);
    test_time_now();
    $display("TIME_NOW worst error with the step 100 ppm off %f ns", worst_now);
    reg_write(REG_TIME_SUB_STEP, sub_step[31:0]);

    // a run that starts 20,000 samples before the index wraps, so the PPS edges straddle it
    stream_break(0);
    smp_start = SIDX_W'(-20000);
    start_stream();
    test_time_now();
    test_time_mark();
    test_pps();
    $display("worst errors across the index wrap: TIME_NOW %f ns, time mark %f ns, PPS %f ns",
             worst_now, worst_mark, worst_pps);
    stream_break(0);
    smp_start = '0;
    start_stream();

    test_epochs();
    $display("%0d epoch records checked, %0d epochs lost to overrun", records_checked, lost_seen);
    test_epoch_directed();
    test_epoch_done_split();
    test_epoch_wide_progress();
    test_epoch_reenable();
    test_epoch_reenable_block();
    test_epoch_break_held();

    start_stream();
    test_time_mark_lost();
    test_epoch_far();
    test_epoch_far_schedule();
    $display("%0d records of epochs placed near the 2^45 line checked", far_records);

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
