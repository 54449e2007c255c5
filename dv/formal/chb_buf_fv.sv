// Formal wrapper of the sample rings that checks the answer to every read of both readers.
module chb_buf_fv
  import chb_pkg::*;
#(
    parameter int NUM_STREAMS = 2,
    parameter bit HAS_WIDE    = 1'b0,
    parameter int STAGE_DEPTH = 4,
    parameter int DEPTH       = 8,
    parameter int BANKS       = 4,
    parameter int DATA_BITS   = WORD_W  // free low bits of every word, the others zero
) (
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input logic                                    i_break,
    input logic                                    i_word_vld,
    input logic      [NUM_STREAMS-1:0][WORD_W-1:0] i_word,
    input logic      [            1:0][WORD_W-1:0] i_wide_word,
    input logic                                    i_corr_vld,
    input stream_t                                 i_corr_stream,
    input ring_run_t                               i_corr_run,
    input widx_t                                   i_corr_word,
    input logic                                    i_acq_vld,
    input stream_t                                 i_acq_stream,
    input ring_run_t                               i_acq_run,
    input widx_t                                   i_acq_word,
    input logic                                    i_pick,
    input logic      [            1:0]             i_pick_stream
);

  localparam int BANK_W = $clog2(BANKS);
  localparam int SUM_W = WIDX_W + 1;
  localparam logic [SUM_W-1:0] SPAN = SUM_W'(DEPTH);
  localparam int BLOCK_MAX = HAS_WIDE ? 4 : 2;
  localparam int BLOCK_W = 3;
  localparam int STAGE_COUNT_W = $clog2(STAGE_DEPTH + 1);

  // The wide word index is twice the entry index, so with the wide ring entries stop short of
  // half the index range.
  localparam widx_t LAST_ENTRY = HAS_WIDE ? widx_t'({1'b0, {(WIDX_W - 1) {1'b1}}}) : '1;

  typedef struct packed {
    logic vld;
    logic must_fail;
    logic must_pass;
    logic lost;  // overwritten
    logic wide;
    logic picked;
  } expect_t;

  // DATA
  logic [NUM_STREAMS-1:0][WORD_W-1:0] word;
  logic [            1:0][WORD_W-1:0] wide_word;

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_word
    assign word[stream] = i_word[stream] & WORD_W'({DATA_BITS{1'b1}});
  end

  for (genvar half = 0; half < 2; half++) begin : g_wide_word
    assign wide_word[half] = i_wide_word[half] & WORD_W'({DATA_BITS{1'b1}});
  end

  // RESET
  // The first two cycles are a reset, so the unit never leaves reset from an unknown state.
  // Later resets and breaks are free.
  logic [1:0] reset_edges_r = '0;
  logic       rst_n;

  always_ff @(posedge i_clk) reset_edges_r <= {reset_edges_r[0], 1'b1};

  assign rst_n = reset_edges_r[1] && i_rst_n;

  // WRITER
  // Entries come in order from entry 0 after every reset and break, and the index never wraps.
  // An entry is offered only while fewer than STAGE_DEPTH entries are ahead of the count of
  // entries written, so the writer's stage never overflows whatever the correlator takes.
  widx_t offered_r;  // entries offered in this run
  widx_t wr_word;
  widx_t wr_word2;
  logic  offer;

  assign offer = rst_n && !i_break && i_word_vld && offered_r != LAST_ENTRY
                 && offered_r - wr_word < widx_t'(STAGE_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!rst_n || i_break) offered_r <= '0;
    else if (offer) offered_r <= offered_r + 1'b1;
  end

  // CORRELATOR READS
  // Any word, stream and run in any cycle, except that the entry waiting to be written is never
  // held off more than BLOCK_MAX cycles in a row, as the unit expects. Entry w is in bank
  // w mod BANKS of a main ring and in the bank pair from 2w mod BANKS of the wide ring.
  widx_t                        write_count;
  logic     [STAGE_COUNT_W-1:0] stage_count;
  ring_rd_t                     corr_rd;
  logic                         corr_meets;
  logic     [       BANK_W-1:0] corr_bank;
  logic     [       BANK_W-1:0] head_bank;
  logic     [       BANK_W-1:0] head_pair;
  logic     [      BLOCK_W-1:0] block_streak_r;

  assign corr_bank = i_corr_word[BANK_W-1:0];
  assign head_bank = write_count[BANK_W-1:0];
  assign head_pair = BANK_W'({write_count, 1'b0});
  assign corr_meets = stage_count != '0 && (i_corr_stream[1] ? corr_bank >> 1 == head_pair >> 1
                                            : corr_bank == head_bank);

  assign corr_rd.vld = rst_n && i_corr_vld
                       && !(corr_meets && block_streak_r == BLOCK_W'(BLOCK_MAX));
  assign corr_rd.stream = i_corr_stream;
  assign corr_rd.run = i_corr_run;
  assign corr_rd.word = i_corr_word;

  always_ff @(posedge i_clk) begin
    if (!rst_n || i_break || !(corr_rd.vld && corr_meets)) begin
      block_streak_r <= '0;
    end else begin
      block_streak_r <= block_streak_r + 1'b1;
    end
  end

  // ACQUISITION READS
  // A request that is not taken is held unchanged until it is, as the ring port requires.
  ring_rd_t acq_rd;
  ring_rd_t acq_hold_rd_r;
  logic     acq_hold_r;
  logic     acq_ready;
  logic     acq_take;

  always_comb begin
    if (acq_hold_r) begin
      acq_rd = acq_hold_rd_r;
    end else begin
      acq_rd.vld    = rst_n && i_acq_vld;
      acq_rd.stream = i_acq_stream;
      acq_rd.run    = i_acq_run;
      acq_rd.word   = i_acq_word;
    end
  end

  assign acq_take = acq_rd.vld && acq_ready;

  always_ff @(posedge i_clk) begin
    if (!rst_n || i_break) begin
      acq_hold_r <= 1'b0;
    end else begin
      acq_hold_r <= acq_rd.vld && !acq_ready;
    end
    acq_hold_rd_r <= acq_rd;
  end

  // UNIT
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int ROWS = DEPTH / BANKS;
  localparam int ROW_W = ADDR_W - BANK_W;
  localparam int MAIN_RAM_WORDS = NUM_STREAMS * BANKS * ROWS;
  localparam int RAM_WORDS = MAIN_RAM_WORDS + (HAS_WIDE ? 2 * BANKS * ROWS : 0);
  localparam int STAGE_WORDS = HAS_WIDE ? NUM_STREAMS + 2 : NUM_STREAMS;
  localparam int STAGE_W = WIDX_W + STAGE_WORDS * WORD_W;
  localparam int SLOT_W = STAGE_WORDS > 1 ? $clog2(STAGE_WORDS) : 1;
  localparam int STAGE_PTR_W = $clog2(STAGE_DEPTH);

  ring_run_t                                run;
  ring_rsp_t                                corr_rsp;
  ring_rsp_t                                acq_rsp;
  logic      [           31:0]              overruns;
  widx_t                                    oldest;
  logic                                     filled;
  logic      [STAGE_PTR_W-1:0]              stage_rd_ptr;
  logic      [STAGE_PTR_W-1:0]              stage_wr_ptr;
  logic      [STAGE_DEPTH-1:0][STAGE_W-1:0] stage_words;
  logic      [  RAM_WORDS-1:0][ WORD_W-1:0] ram_words;  // ring, bank, row

`ifdef CHB_FV_EXPOSED
  // The proof script elaborates the unit at this size and brings the write count, the stage
  // and the ring words out as ports.
  chb_buf u_buf (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_break       (i_break),
      .i_word_vld    (offer),
      .i_word_idx    (offered_r),
      .i_word        (word),
      .i_wide_word   (wide_word),
      .o_wr_word     (wr_word),
      .o_wr_word2    (wr_word2),
      .o_run         (run),
      .i_corr_rd     (corr_rd),
      .o_corr_rsp    (corr_rsp),
      .i_acq_rd      (acq_rd),
      .o_acq_rd_ready(acq_ready),
      .o_acq_rsp     (acq_rsp),
      .o_overruns    (overruns),
      .write_count_r (write_count),
      .oldest_r      (oldest),
      .filled_r      (filled),
      .stage_count_r (stage_count),
      .stage_rd_ptr_r(stage_rd_ptr),
      .stage_wr_ptr_r(stage_wr_ptr),
      .stage_words   (stage_words),
      .ram_words     (ram_words)
  );
`else
  chb_buf #(
      .NUM_STREAMS(NUM_STREAMS),
      .HAS_WIDE   (HAS_WIDE),
      .STAGE_DEPTH(STAGE_DEPTH),
      .DEPTH      (DEPTH),
      .BANKS      (BANKS)
  ) u_buf (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_break       (i_break),
      .i_word_vld    (offer),
      .i_word_idx    (offered_r),
      .i_word        (word),
      .i_wide_word   (wide_word),
      .o_wr_word     (wr_word),
      .o_wr_word2    (wr_word2),
      .o_run         (run),
      .i_corr_rd     (corr_rd),
      .o_corr_rsp    (corr_rsp),
      .i_acq_rd      (acq_rd),
      .o_acq_rd_ready(acq_ready),
      .o_acq_rsp     (acq_rsp),
      .o_overruns    (overruns)
  );

  assign write_count  = u_buf.write_count_r;
  assign oldest       = u_buf.oldest_r;
  assign filled       = u_buf.filled_r;
  assign stage_count  = u_buf.u_stage.count_r;
  assign stage_rd_ptr = u_buf.u_stage.rd_ptr_r;
  assign stage_wr_ptr = u_buf.u_stage.wr_ptr_r;

  for (genvar entry = 0; entry < STAGE_DEPTH; entry++) begin : g_stage
    assign stage_words[entry] = u_buf.u_stage.mem_r[entry];
  end

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_stream
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      for (genvar row = 0; row < ROWS; row++) begin : g_row
        assign ram_words[(stream*BANKS+bank)*ROWS+row] =
            u_buf.g_ring[stream].u_ring.g_bank[bank].u_ram.g_array.mem_r[row];
      end
    end
  end

  if (HAS_WIDE) begin : g_wide
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      for (genvar row = 0; row < 2 * ROWS; row++) begin : g_row
        assign ram_words[MAIN_RAM_WORDS+bank*2*ROWS+row] =
            u_buf.g_wide.u_ring.g_bank[bank].u_ram.g_array.mem_r[row];
      end
    end
  end
`endif

  // TRACKED WORD
  // Any one word of one stream may be picked as its entry is offered, a main word or one of the
  // two wide words. The upper bit of i_pick_stream picks the wide ring, and the lower one stream 1
  // or word 2w + 1. It stays tracked until the next break, and a read of it in its own run that
  // passes must return it.
  logic                 picked_r;
  logic                 pick_live_r;
  widx_t                pick_entry_r;
  widx_t                pick_index_r;  // word index in its own ring
  stream_t              pick_stream_r;
  logic    [SLOT_W-1:0] pick_slot_r;  // word of the staged entry
  logic    [WORD_W-1:0] pick_data_r;
  logic                 pick_wide;
  logic                 pick_second;
  logic                 pick_main;

  assign pick_wide   = HAS_WIDE && i_pick_stream[1];
  assign pick_second = i_pick_stream[0];
  assign pick_main   = NUM_STREAMS > 1 && pick_second;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      picked_r    <= 1'b0;
      pick_live_r <= 1'b0;
    end else begin
      if (i_break) begin
        pick_live_r <= 1'b0;
      end else if (offer && i_pick && !picked_r) begin
        picked_r     <= 1'b1;
        pick_live_r  <= 1'b1;
        pick_entry_r <= offered_r;
        if (pick_wide) begin
          pick_index_r  <= {offered_r[WIDX_W-2:0], pick_second};
          pick_stream_r <= STREAM_WIDE;
          pick_slot_r   <= SLOT_W'(NUM_STREAMS + 32'(pick_second));
          pick_data_r   <= wide_word[pick_second];
        end else begin
          pick_index_r  <= offered_r;
          pick_stream_r <= stream_t'(pick_main);
          pick_slot_r   <= SLOT_W'(pick_main);
          pick_data_r   <= word[pick_main];
        end
      end
    end
  end

  // EXPECTED ANSWERS
  // A read must fail when it is tagged with an ended run, presented in a break, names an absent
  // stream or a word of an entry not yet offered, or when the entry that overwrites it is
  // already counted in the write count. It must pass when it is in the current run and its
  // entry is counted while the entry that would overwrite it has not been offered. Wide word v
  // belongs to entry v / 2.
  function automatic expect_t expect_read(input ring_rd_t rd);
    logic  wide;
    logic  present;
    widx_t entry;
    logic  current;
    logic  lost;
    logic  held;
    wide = rd.stream == STREAM_WIDE;
    present = rd.stream == 2'd0 || (rd.stream == 2'd1 && NUM_STREAMS > 1) || (wide && HAS_WIDE);
    entry = wide ? {1'b0, rd.word[WIDX_W-1:1]} : rd.word;
    current = rd.run == run && !i_break && present;
    lost = {1'b0, entry} + SPAN < {1'b0, wr_word};
    held = entry < wr_word && {1'b0, entry} + SPAN >= {1'b0, offered_r};
    expect_read.vld = 1'b1;
    expect_read.must_fail = !current || entry >= offered_r || lost;
    expect_read.must_pass = current && held;
    expect_read.lost = lost;
    expect_read.wide = wide;
    expect_read.picked = current && pick_live_r && rd.stream == pick_stream_r
                         && rd.word == pick_index_r;
  endfunction

  expect_t corr_expect_r[BUF_RD_LAT];
  expect_t acq_expect_r [BUF_RD_LAT];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < BUF_RD_LAT; stage++) begin
        corr_expect_r[stage] <= '0;
        acq_expect_r[stage]  <= '0;
      end
    end else begin
      corr_expect_r[0] <= corr_rd.vld ? expect_read(corr_rd) : '0;
      acq_expect_r[0]  <= acq_take ? expect_read(acq_rd) : '0;
      for (int stage = 1; stage < BUF_RD_LAT; stage++) begin
        corr_expect_r[stage] <= corr_expect_r[stage-1];
        acq_expect_r[stage]  <= acq_expect_r[stage-1];
      end
    end
  end

  expect_t corr_due;
  expect_t acq_due;

  assign corr_due = corr_expect_r[BUF_RD_LAT-1];
  assign acq_due  = acq_expect_r[BUF_RD_LAT-1];

  // FAILED READ COUNT
  logic        counting_r;
  logic [31:0] overruns_prev_r;
  logic [32:0] overruns_next;

  assign overruns_next = {1'b0, overruns_prev_r} + 33'(corr_rsp.vld && !corr_rsp.ok)
                         + 33'(acq_rsp.vld && !acq_rsp.ok);

  always_ff @(posedge i_clk) begin
    counting_r      <= rst_n;
    overruns_prev_r <= overruns;
  end

  // ASSERTIONS
  answered_in_time :
  assert property (@(posedge i_clk)
      !rst_n || (corr_rsp.vld == corr_due.vld && acq_rsp.vld == acq_due.vld));

  corr_lost_word_failed :
  assert property (@(posedge i_clk) !(rst_n && corr_rsp.vld && corr_due.must_fail) || !corr_rsp.ok);

  acq_lost_word_failed :
  assert property (@(posedge i_clk) !(rst_n && acq_rsp.vld && acq_due.must_fail) || !acq_rsp.ok);

  corr_held_word_passed :
  assert property (@(posedge i_clk) !(rst_n && corr_rsp.vld && corr_due.must_pass) || corr_rsp.ok);

  acq_held_word_passed :
  assert property (@(posedge i_clk) !(rst_n && acq_rsp.vld && acq_due.must_pass) || acq_rsp.ok);

  corr_failed_read_empty :
  assert property (@(posedge i_clk)
      !(rst_n && corr_rsp.vld && !corr_rsp.ok) || corr_rsp.data == '0);

  acq_failed_read_empty :
  assert property (@(posedge i_clk) !(rst_n && acq_rsp.vld && !acq_rsp.ok) || acq_rsp.data == '0);

  corr_word_exact :
  assert property (@(posedge i_clk)
      !(rst_n && corr_rsp.vld && corr_rsp.ok && corr_due.picked) || corr_rsp.data == pick_data_r);

  acq_word_exact :
  assert property (@(posedge i_clk)
      !(rst_n && acq_rsp.vld && acq_rsp.ok && acq_due.picked) || acq_rsp.data == pick_data_r);

  failed_reads_counted :
  assert property (@(posedge i_clk)
      !(rst_n && counting_r) || overruns == (overruns_next[32] ? '1 : overruns_next[31:0]));

  wide_count_doubled :
  assert property (@(posedge i_clk) !(rst_n && HAS_WIDE) || wr_word2 == {wr_word[WIDX_W-2:0], 1'b0});

  // HELPER INVARIANTS
  // The unit's own bookkeeping, stated so that induction starts only from states a reset can
  // reach: the stage holds the entries between the write count and the offered count in order,
  // the held window follows the write count, and the tracked word sits in the stage or in its
  // ring word until it is overwritten.
  logic [STAGE_DEPTH-1:0] stage_entry_ok;

  for (genvar place = 0; place < STAGE_DEPTH; place++) begin : g_place
    logic  [STAGE_PTR_W-1:0]             slot;
    widx_t                               index;
    logic  [STAGE_WORDS-1:0][WORD_W-1:0] data;

    assign slot = STAGE_PTR_W'((32'(stage_rd_ptr) + place) % STAGE_DEPTH);
    assign {index, data} = stage_words[slot];
    assign stage_entry_ok[place] = STAGE_COUNT_W'(place) >= stage_count
                                   || (index == write_count + widx_t'(place)
                                       && (!pick_live_r || pick_entry_r != index
                                           || data[pick_slot_r] == pick_data_r));
  end

  logic [BANK_W-1:0] pick_bank;
  logic [ ROW_W-1:0] pick_row;
  logic [   ROW_W:0] pick_wide_row;
  logic              pick_in_ring;
  logic [WORD_W-1:0] pick_ring_word;

  assign pick_bank = pick_index_r[BANK_W-1:0];
  assign pick_row = pick_index_r[ADDR_W-1:BANK_W];
  assign pick_wide_row = pick_index_r[ADDR_W:BANK_W];
  assign pick_in_ring = pick_live_r && pick_entry_r < wr_word
                        && {1'b0, pick_entry_r} + SPAN >= {1'b0, wr_word};
  assign pick_ring_word = pick_stream_r == STREAM_WIDE
      ? ram_words[MAIN_RAM_WORDS+32'(pick_bank)*2*ROWS+32'(pick_wide_row)]
      : ram_words[(32'(pick_stream_r)*BANKS+32'(pick_bank))*ROWS+32'(pick_row)];

  stage_holds_offered_words :
  assert property (@(posedge i_clk)
      !reset_edges_r[1] || (write_count <= offered_r
                            && widx_t'(stage_count) == offered_r - write_count
                            && stage_count <= STAGE_COUNT_W'(STAGE_DEPTH)
                            && stage_wr_ptr == STAGE_PTR_W'((32'(stage_rd_ptr)
                                                             + stage_count) % STAGE_DEPTH)
                            && stage_entry_ok == '1));

  write_count_leads_by_one :
  assert property (@(posedge i_clk)
      !reset_edges_r[1] || (wr_word <= write_count && write_count - wr_word <= widx_t'(1)));

  held_window_follows :
  assert property (@(posedge i_clk)
      !reset_edges_r[1] || (filled == (write_count >= widx_t'(DEPTH))
                            && oldest == (filled ? write_count - widx_t'(DEPTH) : '0)));

  offered_in_range :
  assert property (@(posedge i_clk) !reset_edges_r[1] || offered_r <= LAST_ENTRY);

  pick_offered :
  assert property (@(posedge i_clk)
      !(reset_edges_r[1] && pick_live_r)
      || (picked_r && pick_entry_r < offered_r
          && (pick_stream_r == STREAM_WIDE ? HAS_WIDE && pick_index_r[WIDX_W-1:1] == pick_entry_r
                                             && pick_slot_r == SLOT_W'(NUM_STREAMS + 32'(pick_index_r[0]))
              : pick_index_r == pick_entry_r && 32'(pick_stream_r) < NUM_STREAMS
                && pick_slot_r == SLOT_W'(pick_stream_r))));

  pick_kept_in_ring :
  assert property (@(posedge i_clk)
      !(reset_edges_r[1] && pick_in_ring) || pick_ring_word == pick_data_r);

endmodule
