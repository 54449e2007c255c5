// Secondary-code search: the sign history of one channel against every offset of its code.
module chb_loop_ss
  import chb_pkg::*;
  import chb_loop_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_start,
    input  ss_req_t                  i_req,
    // History snapshot through the early state port, data the cycle after the grant
    output logic                     o_snap_rd,
    output chan_t                    o_chan,
    input  logic                     i_snap_grant,
    input  hist_snap_t               i_snap,
    // History RAM, data the cycle after the read
    output logic                     o_hist_rd,
    output logic       [ CHAN_W+4:0] o_hist_addr,
    input  logic       [       31:0] i_hist_data,
    // Dumps of the searched channel wait while this is high
    output logic                     o_hold,
    // Code RAM, data the cycle after the grant
    input  logic       [CRAM_AW-1:0] i_sec_base,
    output logic                     o_code_rd,
    output logic       [CRAM_AW-1:0] o_code_addr,
    input  logic                     i_code_gnt,
    input  logic                     i_code_rvld,
    input  logic       [       31:0] i_code_data,
    output ss_stat_t                 o_stat
);

  typedef enum logic [2:0] {
    SS_IDLE,
    SS_SNAP,
    SS_READ,
    SS_ALIGN,
    SS_RUN,
    SS_DRAIN
  } ss_state_e;

  localparam int DRAIN = 5;
  localparam int WORD_CNT_W = 6;
  localparam int GROUPS = HIST_LEN / 8;
  localparam int PARTS = GROUPS / 8;

  ss_state_e state_r;
  ss_req_t req_r;
  logic [SS_LEN_W:0] len;

  assign len = (SS_LEN_W + 1)'(req_r.len_m1) + 1'b1;

  // SNAPSHOT
  logic snap_vld_r;
  hist_snap_t snap_r;
  logic [CRAM_AW-1:0] base_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) snap_vld_r <= 1'b0;
    else snap_vld_r <= i_snap_grant;
  end

  always_ff @(posedge i_clk) begin
    if (snap_vld_r) snap_r <= i_snap;
    if (state_r == SS_SNAP) base_r <= i_sec_base;
  end

  assign o_snap_rd = state_r == SS_SNAP && !snap_vld_r;
  assign o_chan    = req_r.chan;

  // HISTORY WORDS
  logic hist_back_r;
  logic partial_load_r;

  // The 32 ring slots are read oldest first, starting at the slot of the partial word, whose
  // upper bits are the oldest signs kept, and the partial word follows as a 33rd word. The
  // alignment shift then drops the signs that are not in the window.
  logic [WORD_CNT_W-1:0] hist_req_r;
  logic [WORD_CNT_W-1:0] hist_rsp_r;
  logic [4:0] bit_pos;
  logic hist_rd_last_r;
  logic hist_load;
  logic [31:0] hist_word;

  assign bit_pos = snap_r.pos[4:0];
  assign o_hist_rd = state_r == SS_READ && hist_req_r != WORD_CNT_W'(HIST_WORDS);
  assign o_hist_addr = {req_r.chan, snap_r.pos[HIST_POS_W-1:5] + hist_req_r[4:0]};
  assign hist_load = hist_back_r || partial_load_r;
  assign hist_word = partial_load_r ? snap_r.word : i_hist_data;

  // Dumps of the channel wait from the snapshot request until every history word is read.
  assign o_hold = state_r == SS_SNAP
      || (state_r == SS_READ && hist_req_r != WORD_CNT_W'(HIST_WORDS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_back_r    <= 1'b0;
      hist_rd_last_r <= 1'b0;
      partial_load_r <= 1'b0;
    end else begin
      hist_back_r    <= o_hist_rd;
      hist_rd_last_r <= o_hist_rd && hist_req_r == WORD_CNT_W'(HIST_WORDS - 1);
      partial_load_r <= hist_rd_last_r;
    end
  end

  // CODE WORDS
  logic [WORD_CNT_W-1:0] code_req_r;
  logic [WORD_CNT_W-1:0] code_rsp_r;
  logic [WORD_CNT_W-1:0] code_words;

  assign code_words  = WORD_CNT_W'(req_r.len_m1[SS_LEN_W-1:5]) + 1'b1;
  assign o_code_rd   = state_r == SS_READ && code_req_r != code_words;
  assign o_code_addr = base_r + CRAM_AW'(code_req_r);

  // SEQUENCE
  logic read_done;
  logic [5:0] hist_shift_r;
  logic [4:0] code_shift_r;
  logic [SS_LEN_W-1:0] offset_r;
  logic [2:0] drain_r;

  assign read_done = hist_rsp_r == WORD_CNT_W'(HIST_WORDS + 1) && code_rsp_r == code_words;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= SS_IDLE;
      hist_req_r <= '0;
      hist_rsp_r <= '0;
      code_req_r <= '0;
      code_rsp_r <= '0;
      offset_r   <= '0;
      drain_r    <= '0;
    end else begin
      unique case (state_r)
        SS_IDLE: begin
          hist_req_r <= '0;
          hist_rsp_r <= '0;
          code_req_r <= '0;
          code_rsp_r <= '0;
          if (i_start) state_r <= SS_SNAP;
        end
        SS_SNAP: if (snap_vld_r) state_r <= SS_READ;
        SS_READ: begin
          if (o_hist_rd) hist_req_r <= hist_req_r + 1'b1;
          if (hist_load) hist_rsp_r <= hist_rsp_r + 1'b1;
          if (o_code_rd && i_code_gnt) code_req_r <= code_req_r + 1'b1;
          if (i_code_rvld) code_rsp_r <= code_rsp_r + 1'b1;
          if (read_done) state_r <= SS_ALIGN;
        end
        SS_ALIGN: begin
          offset_r <= '0;
          if (hist_shift_r == '0 && code_shift_r == '0) state_r <= SS_RUN;
        end
        SS_RUN: begin
          offset_r <= offset_r + 1'b1;
          if (offset_r == req_r.len_m1) begin
            state_r <= SS_DRAIN;
            drain_r <= '0;
          end
        end
        SS_DRAIN: begin
          drain_r <= drain_r + 1'b1;
          if (drain_r == 3'(DRAIN - 1)) state_r <= SS_IDLE;
        end
        default: state_r <= SS_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == SS_IDLE && i_start) req_r <= i_req;
  end

  // PATTERN REGISTERS
  // hist_r[i] ends as the sign of the i-th dump before the newest. code_r[i] ends as chip
  // SL - 1 - i, the pattern of offset SL - 1, and every run step rotates the low SL bits up by
  // one, which gives the pattern of the next offset.
  logic [HIST_LEN+31:0] hist_r;
  logic [HIST_LEN-1:0] code_r;
  logic [HIST_LEN-1:0] mask_r;
  logic [HIST_LEN-1:0] wrap_sel_r;
  logic [HIST_LEN-1:0] pattern;
  logic [SS_LEN_W:0] window;
  logic wrap;

  assign window = snap_r.cnt < HIST_CNT_W'(len) ? (SS_LEN_W + 1)'(snap_r.cnt) : len;
  assign wrap = |(code_r & wrap_sel_r);
  assign pattern = {code_r[HIST_LEN-2:0], wrap};

  function automatic logic [31:0] reversed(logic [31:0] word);
    for (int b = 0; b < 32; b++) reversed[b] = word[31-b];
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_shift_r <= '0;
      code_shift_r <= '0;
    end else if (state_r == SS_READ && read_done) begin
      hist_shift_r <= 6'd32 - 6'(bit_pos);
      code_shift_r <= 5'd31 - req_r.len_m1[4:0];
    end else if (state_r == SS_ALIGN) begin
      if (hist_shift_r != '0) hist_shift_r <= hist_shift_r - 1'b1;
      if (code_shift_r != '0) code_shift_r <= code_shift_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (hist_load) hist_r <= {hist_r[HIST_LEN-1:0], reversed(hist_word)};
    else if (state_r == SS_ALIGN && hist_shift_r != '0) hist_r <= hist_r >> 1;

    if (i_code_rvld) code_r <= {code_r[HIST_LEN-33:0], reversed(i_code_data)};
    else if (state_r == SS_ALIGN && code_shift_r != '0) code_r <= code_r >> 1;
    else if (state_r == SS_RUN) code_r <= pattern;

    if (state_r == SS_ALIGN) begin
      for (int i = 0; i < HIST_LEN; i++) begin
        mask_r[i]     <= (SS_LEN_W + 1)'(i) < window;
        wrap_sel_r[i] <= i == int'(req_r.len_m1);
      end
    end
  end

  // COMPARE PIPELINE
  logic agree_vld_r;
  logic group_vld_r;
  logic part_vld_r;
  logic sum_vld_r;
  logic [HIST_LEN-1:0] agree_r;
  logic [GROUPS-1:0][3:0] group_r;
  logic [PARTS-1:0][6:0] part_r;
  logic signed [SS_METRIC_W-1:0] metric_r;
  logic [SS_LEN_W-1:0] agree_ofs_r;
  logic [SS_LEN_W-1:0] group_ofs_r;
  logic [SS_LEN_W-1:0] part_ofs_r;
  logic [SS_LEN_W-1:0] sum_ofs_r;
  logic [SS_LEN_W:0] agree_sum;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      agree_vld_r <= 1'b0;
      group_vld_r <= 1'b0;
      part_vld_r  <= 1'b0;
      sum_vld_r   <= 1'b0;
    end else begin
      agree_vld_r <= state_r == SS_RUN;
      group_vld_r <= agree_vld_r;
      part_vld_r  <= group_vld_r;
      sum_vld_r   <= part_vld_r;
    end
  end

  always_comb begin
    agree_sum = '0;
    for (int p = 0; p < PARTS; p++) agree_sum = agree_sum + (SS_LEN_W + 1)'(part_r[p]);
  end

  always_ff @(posedge i_clk) begin
    agree_r     <= ~(hist_r[HIST_LEN-1:0] ^ pattern) & mask_r;
    agree_ofs_r <= offset_r;

    for (int g = 0; g < GROUPS; g++) begin
      logic [3:0] count;
      count = '0;
      for (int b = 0; b < 8; b++) count = count + 4'(agree_r[8*g+b]);
      group_r[g] <= count;
    end
    group_ofs_r <= agree_ofs_r;

    for (int p = 0; p < PARTS; p++) begin
      logic [6:0] count;
      count = '0;
      for (int g = 0; g < 8; g++) count = count + 7'(group_r[8*p+g]);
      part_r[p] <= count;
    end
    part_ofs_r <= group_ofs_r;

    metric_r   <= SS_METRIC_W'($signed({1'b0, agree_sum, 1'b0}) - $signed({2'b00, window}));
    sum_ofs_r  <= part_ofs_r;
  end

  // BEST OFFSET
  logic search_end;
  assign search_end = state_r == SS_DRAIN && drain_r == 3'(DRAIN - 1);

  logic [SS_METRIC_W-1:0] magnitude;
  logic [SS_METRIC_W-1:0] best_mag_r;
  ss_stat_t stat_r;

  assign magnitude = metric_r < 0 ? SS_METRIC_W'(-metric_r) : SS_METRIC_W'(metric_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_r     <= '0;
      best_mag_r <= '0;
    end else begin
      if (state_r == SS_IDLE && i_start) begin
        stat_r.busy  <= 1'b1;
        stat_r.done  <= 1'b0;
        stat_r.valid <= 1'b0;
        stat_r.tie   <= 1'b0;
      end
      if (state_r == SS_READ) begin
        stat_r.sec      <= snap_r.sec;
        stat_r.hist_cnt <= snap_r.cnt;
      end
      if (sum_vld_r) begin
        if (sum_ofs_r == '0 || magnitude > best_mag_r) begin
          best_mag_r    <= magnitude;
          stat_r.offset <= sum_ofs_r;
          stat_r.metric <= metric_r;
          stat_r.tie    <= 1'b0;
        end else if (magnitude == best_mag_r) begin
          stat_r.tie <= 1'b1;
        end
      end
      if (search_end) stat_r.valid <= snap_r.cnt >= HIST_CNT_W'(len) && !stat_r.tie;
      if (search_end) begin
        stat_r.busy <= 1'b0;
        stat_r.done <= 1'b1;
      end
    end
  end

  assign o_stat = stat_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  drained_before_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == SS_DRAIN && drain_r == 3'(DRAIN - 1) |-> !sum_vld_r && !part_vld_r);

  grant_only_on_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snap_grant |-> o_snap_rd);

  code_grant_only_on_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_code_gnt |-> o_code_rd);

  code_returns_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) code_rsp_r <= code_req_r);

  history_words_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hist_req_r <= WORD_CNT_W'(HIST_WORDS) && hist_rsp_r <= hist_req_r + 1'b1);
`endif

endmodule
