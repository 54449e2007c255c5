// Per-stream sample rings with staged writes, priority correlator reads and overrun checks.
module chb_buf
  import chb_pkg::*;
#(
    parameter int NUM_STREAMS = 2,
    parameter bit HAS_WIDE    = 1'b0,
    parameter int STAGE_DEPTH = 4,
    parameter int DEPTH       = RING_WORDS,  // ring words per main stream
    parameter int BANKS       = RING_BANKS
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_break,
    input  logic                                    i_word_vld,
    input  widx_t                                   i_word_idx,
    input  logic      [NUM_STREAMS-1:0][WORD_W-1:0] i_word,
    input  logic      [            1:0][WORD_W-1:0] i_wide_word,     // wide words 2w and 2w + 1
    output widx_t                                   o_wr_word,
    output widx_t                                   o_wr_word2,
    output ring_run_t                               o_run,           // readers tag their reads
    input  ring_rd_t                                i_corr_rd,
    output ring_rsp_t                               o_corr_rsp,
    input  ring_rd_t                                i_acq_rd,
    output logic                                    o_acq_rd_ready,
    output ring_rsp_t                               o_acq_rsp,
    output logic      [           31:0]             o_overruns
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int BANK_W = $clog2(BANKS);
  localparam int ROW_W = ADDR_W - BANK_W;
  localparam int WIDE_ADDR_W = ADDR_W + 1;  // the wide ring holds the same time, twice the words
  localparam int WIDE_ROW_W = WIDE_ADDR_W - BANK_W;
  localparam int STAGE_WORDS = HAS_WIDE ? NUM_STREAMS + 2 : NUM_STREAMS;
  localparam int STAGE_W = WIDX_W + STAGE_WORDS * WORD_W;
  localparam int COUNT_W = $clog2(STAGE_DEPTH + 1);
  localparam int BLOCK_MAX = HAS_WIDE ? 4 : 2;  // cycles the correlator can hold the writer off
  localparam widx_t RING_SPAN = widx_t'(DEPTH);

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [WIDE_ROW_W-1:0] wide_row_t;
  typedef logic [2:0] pick_t;  // one-hot ring of an answer, clear when the read failed

  function automatic logic stream_present(input stream_t stream);
    case (stream)
      2'd0: return 1'b1;
      2'd1: return NUM_STREAMS > 1;
      STREAM_WIDE: return HAS_WIDE;
      default: return 1'b0;
    endcase
  endfunction

  // Entry w goes to bank w mod BANKS of each main ring and to the bank pair 2w, 2w + 1 of the
  // wide ring, whose first bank is 2w mod BANKS.
  function automatic logic write_meets(input logic wide, input bank_t read_bank,
                                       input bank_t entry_bank);
    if (wide) begin
      return (read_bank & ~bank_t'(1)) == bank_t'({entry_bank, 1'b0});
    end
    return read_bank == entry_bank;
  endfunction

  // WRITE STAGING
  logic                                stage_rst_n;
  logic                                stage_ready;
  logic                                stage_vld;
  logic  [    STAGE_W-1:0]             stage_in;
  logic  [    STAGE_W-1:0]             stage_out;
  logic  [    COUNT_W-1:0]             stage_count;
  widx_t                               stage_idx;
  logic  [STAGE_WORDS-1:0][WORD_W-1:0] stage_word;
  logic                                write_go;

  assign stage_rst_n = i_rst_n && !i_break;

  if (HAS_WIDE) begin : g_stage_wide
    assign stage_in = {i_word_idx, i_wide_word[1], i_wide_word[0], i_word};
  end else begin : g_stage_main
    logic unused_wide_word;
    assign unused_wide_word = ^i_wide_word;
    assign stage_in = {i_word_idx, i_word};
  end

  chb_fifo #(
      .WIDTH(STAGE_W),
      .DEPTH(STAGE_DEPTH)
  ) u_stage (
      .i_clk  (i_clk),
      .i_rst_n(stage_rst_n),
      .i_valid(i_word_vld),
      .o_ready(stage_ready),
      .i_data (stage_in),
      .o_valid(stage_vld),
      .i_ready(write_go),
      .o_data (stage_out),
      .o_count(stage_count)
  );

  assign {stage_idx, stage_word} = stage_out;

  // ARBITRATION
  // Requests are judged one cycle ahead of the RAM access. The correlator
  // always wins its bank, the writer takes its banks when the correlator leaves
  // them free, and the acquisition reader gets any bank that is left. One
  // entry is written to every ring in the same cycle.
  widx_t write_count_r;  // words whose RAM write has been granted
  widx_t oldest_r;  // first word held
  logic  filled_r;  // DEPTH words written in this run
  widx_t wr_word_r;  // words already in the RAM
  logic  write_blocked;
  logic  acq_blocked;
  logic  acq_take;
  bank_t corr_bank;
  bank_t acq_bank;
  bank_t write_bank;

  assign corr_bank = i_corr_rd.word[BANK_W-1:0];
  assign acq_bank = i_acq_rd.word[BANK_W-1:0];
  assign write_bank = stage_idx[BANK_W-1:0];
  assign write_blocked = i_corr_rd.vld && write_meets(i_corr_rd.stream[1], corr_bank, write_bank);
  assign write_go = i_rst_n && !i_break && stage_vld && !write_blocked;

  // The acquisition reader waits for the banks of a staged entry even while the correlator holds
  // the write off, so the correlator's request reaches its ready through one bank compare.
  assign acq_blocked = (i_corr_rd.vld && i_corr_rd.stream == i_acq_rd.stream
                        && corr_bank == acq_bank)
                       || (stage_vld && write_meets(
      i_acq_rd.stream[1], acq_bank, write_bank
  ));
  assign o_acq_rd_ready = i_rst_n && !acq_blocked;
  assign acq_take = i_acq_rd.vld && o_acq_rd_ready;

  // RUN
  // Every break ends a run. A read carries the run it was issued in and fails unless that is
  // the current one, so a read of an ended run never meets a word of the new run.
  ring_run_t run_r;
  logic      break_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r        <= '0;
      break_prev_r <= 1'b1;
    end else begin
      break_prev_r <= i_break;
      if (i_break && !break_prev_r) run_r <= run_r + 1'b1;
    end
  end

  assign o_run = run_r;

  // HELD WINDOW
  // Word w is held while oldest_r <= w < write_count_r, modulo 2^44. The lower
  // bound is the first word of the run until the ring is full and
  // write_count_r - DEPTH after that. It is kept in a register of its own, so
  // the reader's word goes into two compares side by side with no subtract in
  // front. Both bounds start a run equal, so an empty ring holds nothing.
  // Every entry brings two wide words, and the wide ring is twice as deep, so
  // the wide window is the main one doubled: wide word v is held exactly when
  // v / 2 is in the main window, compared modulo 2^43.
  function automatic logic held(input widx_t word, input widx_t count, input widx_t oldest);
    return widx_earlier(word, count) && !widx_earlier(word, oldest);
  endfunction

  function automatic logic held_wide(input logic [WIDX_W-2:0] half_word,
                                     input logic [WIDX_W-2:0] count,
                                     input logic [WIDX_W-2:0] oldest);
    logic [WIDX_W-2:0] below_count;
    logic [WIDX_W-2:0] below_oldest;
    below_count  = half_word - count;
    below_oldest = half_word - oldest;
    return below_count[WIDX_W-2] && !below_oldest[WIDX_W-2];
  endfunction

  function automatic logic in_window(input logic wide, input widx_t word, input widx_t count,
                                     input widx_t oldest);
    if (wide) begin
      return held_wide(word[WIDX_W-1:1], count[WIDX_W-2:0], oldest[WIDX_W-2:0]);
    end
    return held(word, count, oldest);
  endfunction

  // ACCESS STAGE
  // The tag, stream and break are checked with the request and the window in
  // the access cycle, against the counts of that cycle, which keeps the
  // compares off the reader's port. The write granted with the request moves
  // the window only at words of its own banks, and the arbiter keeps every
  // read of that cycle out of them, so both cycles give the same answer.
  logic                                    access_corr_r;
  logic                                    access_corr_ok_r;
  stream_t                                 access_corr_stream_r;
  widx_t                                   access_corr_word_r;
  logic                                    access_acq_r;
  logic                                    access_acq_ok_r;
  stream_t                                 access_acq_stream_r;
  widx_t                                   access_acq_word_r;
  logic                                    access_wr_r;
  bank_t                                   access_wr_bank_r;
  row_t                                    access_wr_row_r;
  logic      [STAGE_WORDS-1:0][WORD_W-1:0] access_wr_data_r;
  bank_t                                   access_corr_bank;
  wide_row_t                               access_corr_row;
  bank_t                                   access_acq_bank;
  wide_row_t                               access_acq_row;
  logic                                    corr_ok;
  logic                                    acq_ok;

  assign access_corr_bank = access_corr_word_r[BANK_W-1:0];
  assign access_corr_row = access_corr_word_r[WIDE_ADDR_W-1:BANK_W];
  assign access_acq_bank = access_acq_word_r[BANK_W-1:0];
  assign access_acq_row = access_acq_word_r[WIDE_ADDR_W-1:BANK_W];

  assign corr_ok = access_corr_ok_r && in_window(
      access_corr_stream_r[1], access_corr_word_r, write_count_r, oldest_r
  );
  assign acq_ok = access_acq_ok_r && in_window(
      access_acq_stream_r[1], access_acq_word_r, write_count_r, oldest_r
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      access_corr_r <= 1'b0;
      access_acq_r  <= 1'b0;
      access_wr_r   <= 1'b0;
      write_count_r <= '0;
      oldest_r      <= '0;
      filled_r      <= 1'b0;
      wr_word_r     <= '0;
    end else begin
      access_corr_r <= i_corr_rd.vld;
      access_acq_r  <= acq_take;
      access_wr_r   <= write_go;
      if (i_break) begin
        write_count_r <= '0;
        oldest_r      <= '0;
        filled_r      <= 1'b0;
        wr_word_r     <= '0;
      end else begin
        if (write_go) begin
          write_count_r <= stage_idx + 1'b1;
          if (filled_r) oldest_r <= stage_idx - (RING_SPAN - 1'b1);
          if (stage_idx[ADDR_W-1:0] - oldest_r[ADDR_W-1:0] == ADDR_W'(DEPTH - 1)) filled_r <= 1'b1;
        end
        wr_word_r <= write_count_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    access_corr_ok_r <= !i_break && stream_present(i_corr_rd.stream) && i_corr_rd.run == run_r;
    access_corr_stream_r <= i_corr_rd.stream;
    access_corr_word_r <= i_corr_rd.word;
    access_acq_ok_r <= !i_break && stream_present(i_acq_rd.stream) && i_acq_rd.run == run_r;
    access_acq_stream_r <= i_acq_rd.stream;
    access_acq_word_r <= i_acq_rd.word;
    access_wr_bank_r <= write_bank;
    access_wr_row_r <= stage_idx[ADDR_W-1:BANK_W];
    access_wr_data_r <= stage_word;
  end

  assign o_wr_word = wr_word_r;

  // RINGS
  ring_word_t corr_data[3];
  ring_word_t acq_data [3];

  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : g_ring
    chb_buf_ring #(
        .BANK_W(BANK_W),
        .ROW_W (ROW_W)
    ) u_ring (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_corr_en  (access_corr_r && access_corr_stream_r == STREAM_W'(stream)),
        .i_corr_bank(access_corr_bank),
        .i_corr_row (access_corr_row[ROW_W-1:0]),
        .i_acq_en   (access_acq_r && access_acq_stream_r == STREAM_W'(stream)),
        .i_acq_bank (access_acq_bank),
        .i_acq_row  (access_acq_row[ROW_W-1:0]),
        .i_wr_en    (access_wr_r),
        .i_wr_bank  (access_wr_bank_r),
        .i_wr_row   (access_wr_row_r),
        .i_wr_data  (access_wr_data_r[stream]),
        .o_corr_data(corr_data[stream]),
        .o_acq_data (acq_data[stream])
    );
  end

  for (genvar stream = NUM_STREAMS; stream < 2; stream++) begin : g_no_ring
    assign corr_data[stream] = '0;
    assign acq_data[stream]  = '0;
  end

  // The wide ring writes the pair of banks that starts at 2w mod BANKS, both
  // at row w mod DEPTH / (BANKS / 2).
  if (HAS_WIDE) begin : g_wide
    chb_buf_ring #(
        .BANK_W  (BANK_W),
        .ROW_W   (WIDE_ROW_W),
        .WR_WORDS(2)
    ) u_ring (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_corr_en  (access_corr_r && access_corr_stream_r == STREAM_WIDE),
        .i_corr_bank(access_corr_bank),
        .i_corr_row (access_corr_row),
        .i_acq_en   (access_acq_r && access_acq_stream_r == STREAM_WIDE),
        .i_acq_bank (access_acq_bank),
        .i_acq_row  (access_acq_row),
        .i_wr_en    (access_wr_r),
        .i_wr_bank  (bank_t'({access_wr_bank_r, 1'b0})),
        .i_wr_row   ({access_wr_row_r, access_wr_bank_r[BANK_W-1]}),
        .i_wr_data  (access_wr_data_r[STAGE_WORDS-1:NUM_STREAMS]),
        .o_corr_data(corr_data[2]),
        .o_acq_data (acq_data[2])
    );

    assign o_wr_word2 = {wr_word_r[WIDX_W-2:0], 1'b0};
  end else begin : g_no_wide
    logic unused_wide_rows;
    assign unused_wide_rows = access_corr_row[WIDE_ROW_W-1] ^ access_acq_row[WIDE_ROW_W-1];
    assign corr_data[2] = '0;
    assign acq_data[2] = '0;
    assign o_wr_word2 = '0;
  end

  // DATA STAGE
  // The answer's ring and its check are kept as one-hot picks, so the read
  // data meets one AND-OR on its way to the response register whichever ring
  // it comes from.
  logic  data_corr_r;
  logic  data_corr_ok_r;
  pick_t data_corr_pick_r;
  logic  data_acq_r;
  logic  data_acq_ok_r;
  pick_t data_acq_pick_r;

  function automatic pick_t pick_of(input logic ok, input stream_t stream);
    pick_t pick;
    for (int ring = 0; ring < 3; ring++) begin
      pick[ring] = ok && stream == STREAM_W'(ring);
    end
    return pick;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_corr_r <= 1'b0;
      data_acq_r  <= 1'b0;
    end else begin
      data_corr_r <= access_corr_r;
      data_acq_r  <= access_acq_r;
    end
  end

  always_ff @(posedge i_clk) begin
    data_corr_ok_r   <= corr_ok;
    data_corr_pick_r <= pick_of(corr_ok, access_corr_stream_r);
    data_acq_ok_r    <= acq_ok;
    data_acq_pick_r  <= pick_of(acq_ok, access_acq_stream_r);
  end

  // RESPONSES
  // A word that failed the check is answered with zeros, never with what the
  // bank holds.
  ring_rsp_t corr_rsp_r;
  ring_rsp_t acq_rsp_r;
  logic [1:0] overrun_add;
  logic [31:0] overruns_r;
  logic [32:0] overruns_sum;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corr_rsp_r.vld <= 1'b0;
      corr_rsp_r.ok  <= 1'b0;
      acq_rsp_r.vld  <= 1'b0;
      acq_rsp_r.ok   <= 1'b0;
    end else begin
      corr_rsp_r.vld <= data_corr_r;
      corr_rsp_r.ok  <= data_corr_r && data_corr_ok_r;
      acq_rsp_r.vld  <= data_acq_r;
      acq_rsp_r.ok   <= data_acq_r && data_acq_ok_r;
    end
  end

  ring_word_t corr_pick;
  ring_word_t acq_pick;

  always_comb begin
    corr_pick = '0;
    acq_pick  = '0;
    for (int ring = 0; ring < 3; ring++) begin
      corr_pick |= {WORD_W{data_corr_pick_r[ring]}} & corr_data[ring];
      acq_pick |= {WORD_W{data_acq_pick_r[ring]}} & acq_data[ring];
    end
  end

  always_ff @(posedge i_clk) begin
    corr_rsp_r.data <= corr_pick;
    acq_rsp_r.data  <= acq_pick;
  end

  assign o_corr_rsp = corr_rsp_r;
  assign o_acq_rsp = acq_rsp_r;

  // OVERRUN COUNT
  assign overrun_add = 2'(data_corr_r && !data_corr_ok_r) + 2'(data_acq_r && !data_acq_ok_r);
  assign overruns_sum = {1'b0, overruns_r} + 33'(overrun_add);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overruns_r <= '0;
    end else if (overruns_sum[32]) begin
      overruns_r <= '1;
    end else begin
      overruns_r <= overruns_sum[31:0];
    end
  end

  assign o_overruns = overruns_r;

  // ASSERTIONS
  // At most one access per bank: the writer never meets the correlator, and
  // the acquisition reader meets neither in its own ring.
  one_access_per_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!access_wr_r || !access_corr_r
       || !write_meets(
      access_corr_stream_r[1], access_corr_bank, access_wr_bank_r
  )) && (!access_wr_r || !access_acq_r || !write_meets(
      access_acq_stream_r[1], access_acq_bank, access_wr_bank_r
  )) && (!access_corr_r || !access_acq_r || access_corr_stream_r != access_acq_stream_r ||
         access_corr_bank != access_acq_bank));

`ifndef SYNTHESIS
  // The window judged in the access cycle is the one of the request cycle.
  logic corr_window_at_request_r;
  logic acq_window_at_request_r;

  always_ff @(posedge i_clk) begin
    corr_window_at_request_r <= in_window(
        i_corr_rd.stream[1], i_corr_rd.word, write_count_r, oldest_r
    );
    acq_window_at_request_r <= in_window(
        i_acq_rd.stream[1], i_acq_rd.word, write_count_r, oldest_r
    );
  end

  window_same_at_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (access_corr_r && access_corr_ok_r |-> corr_ok == corr_window_at_request_r)
      and (access_acq_r && access_acq_ok_r |-> acq_ok == acq_window_at_request_r));
`endif

  stage_never_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_word_vld && !i_break |-> stage_ready);

  stage_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_go |-> stage_idx == write_count_r);

  stage_count_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(stage_count));

  // A bank is read at most twice in a row across a change of run. A wide bank
  // pair takes two reads of a run, so the writer can wait twice as long.
  write_not_blocked_long :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_break)
      (i_rst_n && stage_vld && !write_go) [* BLOCK_MAX] |=> write_go || i_break || !i_rst_n);

  acq_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_break)
      i_rst_n && i_acq_rd.vld && !o_acq_rd_ready |=> i_acq_rd.vld && $stable(
      i_acq_rd.word
  ) && $stable(
      i_acq_rd.stream
  ));

  held_window_tracks_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      filled_r ? oldest_r == write_count_r - RING_SPAN
      : write_count_r - oldest_r < RING_SPAN);

  wr_word_behind_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_break) !widx_later(
      wr_word_r, write_count_r
  ));

  run_changes_at_break :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_r != $past(
      run_r
  ) |-> $past(
      i_break
  ) || !$past(
      i_rst_n
  ));

  response_without_stale_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_corr_rsp.vld && !o_corr_rsp.ok |-> o_corr_rsp.data == '0)
      and (o_acq_rsp.vld && !o_acq_rsp.ok |-> o_acq_rsp.data == '0));

endmodule
