// Detector of the acquisition engine: cell power, row sums, peaks, verdicts, handoff and record.
module chb_det
  import chb_pkg::*;
  import chb_acq_pkg::*;
  import chb_det_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  acq_req_t                                    i_req,
    input  logic                                        i_start,
    input  acq_abort_t                                  i_abort,
    input  widx_t                                       i_wr_word,
    input  widx_t                                       i_wr_word2,
    input  fft_cell_t                                   i_cell,
    input  dwell_start_t                                i_dwell_start,
    output verdict_t                                    o_verdict,
    output logic                                        o_done,
    output logic         [REC_ACQ_HEAD_WORDS-1:0][63:0] o_result_words,
    output logic                                        o_hand_vld,
    output arm_t                                        o_hand,
    input  logic                                        i_hand_ready,
    input  arm_result_t                                 i_hand_result,
    output rec_word_t                                   o_rec,
    input  logic                                        i_rec_ready
);

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_SEARCH,
    ST_SEARCH_DRAIN,
    ST_SEARCH_GO,
    ST_SEARCH_TEST,
    ST_DWELL,
    ST_DWELL_DRAIN,
    ST_DWELL_GO,
    ST_DWELL_TEST,
    ST_DWELL_JUDGE,
    ST_DWELL_NEXT,
    ST_FINISH,
    ST_HAND_CALC,
    ST_HAND_ARM,
    ST_HAND_WAIT,
    ST_RECORD_FORM,
    ST_RECORD_LOAD,
    ST_RECORD
  } state_e;

  localparam int REC_IDX_W = 5;

  state_e state_r;
  logic abort_take;
  logic flush;

  // CELL PATH
  cell_pos_t power_pos;
  logic [POW_W-1:0] power;
  cell_pos_t row_pos;
  logic [CELL_W-1:0] row_cell;
  cell_pos_t peak_pos;
  logic peak_clear;
  peak_t peak;
  peak_t second;
  logic [MEAN_W-1:0] sum;
  logic peak_busy;

  chb_det_power u_power (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(flush),
      .i_cell (i_cell),
      .o_pos  (power_pos),
      .o_power(power)
  );

  chb_det_accum u_accum (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(flush),
      .i_pos  (power_pos),
      .i_power(power),
      .o_pos  (row_pos),
      .o_cell (row_cell)
  );

  always_comb begin
    peak_pos = row_pos;
    peak_pos.vld = row_pos.vld && (state_r == ST_SEARCH || state_r == ST_DWELL);
  end

  // SECOND-PEAK EXCLUSION
  // X = max(ACQ_EXCL, floor(B / L)). The quotient is found by shift and subtract in the cycles
  // after the start, long before the first cell, and X stays in a register for the search.
  localparam int QUO_W = 7;  // floor(B / L) is 64 at most
  localparam int DIV_W = CODE_INT_W + QUO_W;
  logic [           3:0] excl_count_r;  // quotient bit plus 2, then 1 for the maximum, 0 when ready
  logic [      FFT_AW:0] excl_rem_r;
  logic [CODE_INT_W-1:0] excl_len_r;
  logic [     QUO_W-1:0] excl_quo_r;
  logic [    FFT_AW-1:0] excl_r;
  logic [           2:0] excl_bit;
  logic [     DIV_W-1:0] excl_part;
  logic                  excl_fits;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      excl_count_r <= '0;
    end else if (i_start) begin
      excl_count_r <= 4'(QUO_W + 1);
    end else if (excl_count_r != '0) begin
      excl_count_r <= excl_count_r - 1'b1;
    end
  end

  assign excl_bit  = 3'(excl_count_r - 4'd2);
  assign excl_part = DIV_W'(excl_len_r) << excl_bit;
  assign excl_fits = excl_part <= DIV_W'(excl_rem_r);

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      excl_rem_r <= (FFT_AW + 1)'(1) << (10 + 32'(i_req.code.size));
      excl_len_r <= i_req.code.len;
      excl_quo_r <= '0;
    end else if (excl_count_r >= 4'd2 && excl_fits) begin
      excl_rem_r           <= excl_rem_r - (FFT_AW + 1)'(excl_part);
      excl_quo_r[excl_bit] <= 1'b1;
    end
    if (excl_count_r == 4'd1) begin
      excl_r <= FFT_AW'(excl_quo_r) > i_req.excl ? FFT_AW'(excl_quo_r) : i_req.excl;
    end
  end

  chb_det_peak u_peak (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (peak_clear),
      .i_size  (i_req.code.size),
      .i_excl  (excl_r),
      .i_pos   (peak_pos),
      .i_cell  (row_cell),
      .o_peak  (peak),
      .o_second(second),
      .o_sum   (sum),
      .o_busy  (peak_busy)
  );

  logic row_set_end;
  assign row_set_end = peak_pos.vld && peak_pos.eop && peak_pos.tag.search_last;

  // THRESHOLD TEST
  logic test_go;
  peak_t test_peak_r;
  logic [MEAN_W-1:0] test_sum_r;
  logic [FACTOR_W-1:0] factor_r;
  logic test_done;
  logic test_above;
  logic [MEAN_W-1:0] test_mean;

  chb_det_thresh u_thresh (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_go    (test_go),
      .i_peak  (test_peak_r.value),
      .i_factor(state_r == ST_SEARCH_GO ? factor_r : FACTOR_W'(1)),
      .i_sum   (test_sum_r),
      .i_size  (i_req.code.size),
      .i_thresh(i_req.thresh),
      .o_done  (test_done),
      .o_above (test_above),
      .o_mean  (test_mean)
  );

  // WRITE COUNT OF THE SEARCH
  // Both counts are registered at the edge and the searched stream's is chosen behind them, so
  // the select adds nothing to the wires from the ring.
  widx_t wr_word_r;
  widx_t wr_word2_r;
  widx_t search_word_r;

  always_ff @(posedge i_clk) begin
    wr_word_r     <= i_wr_word;
    wr_word2_r    <= i_wr_word2;
    search_word_r <= i_req.stream == STREAM_WIDE ? wr_word2_r : wr_word_r;
  end

  // PEAK RATE, CODE PHASE AND HANDOFF
  logic hand_kill;
  logic peak_go;
  logic hand_go;
  logic peak_done;
  logic hand_done;
  logic [CARR_W-1:0] dopp_rate;
  code_ph_t phase0;
  sidx_t hand_idx;
  logic [CARR_W-1:0] carr_rate;
  logic [CODE_RATE_W-1:0] code_rate;
  code_ph_t hand_phase;
  peak_t search_peak_r;

  chb_det_hand u_hand (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_kill      (hand_kill),
      .i_req       (i_req),
      .i_wr_word   (search_word_r),
      .i_peak      (search_peak_r),
      .i_peak_go   (peak_go),
      .o_peak_done (peak_done),
      .o_dopp_rate (dopp_rate),
      .o_phase0    (phase0),
      .i_hand_go   (hand_go),
      .o_hand_done (hand_done),
      .o_hand_idx  (hand_idx),
      .o_carr_rate (carr_rate),
      .o_code_rate (code_rate),
      .o_hand_phase(hand_phase)
  );

  // CONTROL
  logic test_done_r;
  logic peak_done_r;
  logic test_above_r;
  logic [MEAN_W-1:0] search_mean_r;
  peak_t search_second_r;
  logic search_done_r;
  logic search_above_r;
  logic [CARR_W-1:0] dopp_rate_r;
  code_ph_t phase0_r;
  logic detected_r;
  logic [DWELL_CNT_W-1:0] dwells_r;
  logic [DWELL_CNT_W-1:0] passed_r;
  logic [DWELL_CNT_W-1:0] failed_r;
  logic [PERIOD_W-1:0] period_r;
  logic near_r;
  dwell_word_t [DWELL_MAX:0] dwell_words_r;  // one spare, so any 4-bit index is in range
  logic hand_offered_r;
  logic armed_r;
  logic [3:0] outcome_r;
  acq_error_e error_r;
  verdict_t verdict_r;
  logic done_r;
  logic hand_vld_r;
  arm_t hand_r;

  logic search_decide;
  logic dwell_pass;
  logic [MN_W:0] fail_limit;  // N - M + 1

  assign search_decide = state_r == ST_SEARCH_TEST && test_done_r && peak_done_r;
  assign dwell_pass = test_above_r && near_r;
  assign fail_limit = (MN_W + 1)'(i_req.conf_n) - (MN_W + 1)'(i_req.conf_m) + 1'b1;

  always_comb begin
    case (state_r)
      ST_SEARCH, ST_SEARCH_DRAIN, ST_SEARCH_GO, ST_SEARCH_TEST, ST_DWELL, ST_DWELL_DRAIN,
      ST_DWELL_GO, ST_DWELL_TEST, ST_DWELL_JUDGE, ST_DWELL_NEXT, ST_FINISH, ST_HAND_CALC:
      abort_take = i_abort.vld;
      ST_HAND_ARM: abort_take = i_abort.vld && !i_hand_ready;
      default: abort_take = 1'b0;
    endcase
  end

  assign flush = i_start || abort_take;
  assign hand_kill = flush;
  assign peak_clear = flush || (verdict_r.vld && verdict_r.dwell);
  assign test_go = state_r == ST_SEARCH_GO || state_r == ST_DWELL_GO;
  assign peak_go = state_r == ST_SEARCH_GO;
  assign hand_go = state_r == ST_FINISH && !abort_take && detected_r && i_req.hand_en;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else if (i_start) begin
      state_r <= ST_SEARCH;
    end else if (abort_take) begin
      state_r <= ST_RECORD_FORM;
    end else begin
      case (state_r)
        ST_SEARCH: if (row_set_end) state_r <= ST_SEARCH_DRAIN;
        ST_SEARCH_DRAIN: if (!peak_busy) state_r <= ST_SEARCH_GO;
        ST_SEARCH_GO: state_r <= ST_SEARCH_TEST;
        ST_SEARCH_TEST: begin
          if (search_decide) begin
            state_r <= i_req.conf_n != '0 && test_above_r ? ST_DWELL : ST_FINISH;
          end
        end
        ST_DWELL: if (row_set_end) state_r <= ST_DWELL_DRAIN;
        ST_DWELL_DRAIN: if (!peak_busy) state_r <= ST_DWELL_GO;
        ST_DWELL_GO: state_r <= ST_DWELL_TEST;
        ST_DWELL_TEST: if (test_done) state_r <= ST_DWELL_JUDGE;
        ST_DWELL_JUDGE: state_r <= ST_DWELL_NEXT;
        ST_DWELL_NEXT: begin
          if ((MN_W + 1)'(passed_r) == (MN_W + 1)'(i_req.conf_m)
              || (MN_W + 1)'(failed_r) == fail_limit) begin
            state_r <= ST_FINISH;
          end else begin
            state_r <= ST_DWELL;
          end
        end
        ST_FINISH: state_r <= hand_go ? ST_HAND_CALC : ST_RECORD_FORM;
        ST_HAND_CALC: if (hand_done) state_r <= ST_HAND_ARM;
        ST_HAND_ARM: if (i_hand_ready) state_r <= ST_HAND_WAIT;
        ST_HAND_WAIT: if (i_hand_result.vld) state_r <= ST_RECORD_FORM;
        ST_RECORD_FORM: state_r <= ST_RECORD_LOAD;
        ST_RECORD_LOAD: state_r <= ST_RECORD;
        ST_RECORD: if (i_rec_ready && o_rec.eop) state_r <= ST_IDLE;
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  // TEST OPERANDS
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      factor_r <= FACTOR_W'(i_req.dopp_cnt) * FACTOR_W'({1'b0, i_req.phases_m1} + 3'd1);
    end
    if ((state_r == ST_SEARCH_DRAIN || state_r == ST_DWELL_DRAIN) && !peak_busy) begin
      test_peak_r <= peak;
      test_sum_r  <= sum;
    end
    if (state_r == ST_SEARCH_DRAIN && !peak_busy) begin
      search_peak_r   <= peak;
      search_second_r <= second;
    end
    if (state_r == ST_SEARCH_GO) begin
      search_mean_r <= '0;
    end else if (state_r == ST_SEARCH_TEST && test_done) begin
      search_mean_r <= test_mean;
    end
    if (state_r == ST_DWELL_GO) begin
      near_r <= bin_dist(test_peak_r.bin, search_peak_r.bin, i_req.code.size) <= FFT_AW'(1);
    end
    if (i_dwell_start.vld) begin
      period_r <= i_dwell_start.period;
    end
  end

  // RESULTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      test_done_r    <= 1'b0;
      peak_done_r    <= 1'b0;
      test_above_r   <= 1'b0;
      search_done_r  <= 1'b0;
      search_above_r <= 1'b0;
      dopp_rate_r    <= '0;
      phase0_r       <= '0;
      detected_r     <= 1'b0;
      dwells_r       <= '0;
      passed_r       <= '0;
      failed_r       <= '0;
      hand_offered_r <= 1'b0;
      armed_r        <= 1'b0;
      outcome_r      <= '0;
      error_r        <= ACQ_ERR_NONE;
    end else begin
      if (test_go) begin
        test_done_r <= 1'b0;
        peak_done_r <= 1'b0;
      end else begin
        if (test_done) begin
          test_done_r  <= 1'b1;
          test_above_r <= test_above;
        end
        if (peak_done) peak_done_r <= 1'b1;
      end

      if (search_decide && !abort_take) begin
        search_done_r  <= 1'b1;
        search_above_r <= test_above_r;
        dopp_rate_r    <= dopp_rate;
        phase0_r       <= phase0;
        detected_r     <= i_req.conf_n == '0 && test_above_r;
      end

      if (state_r == ST_DWELL_JUDGE && !abort_take) begin
        dwells_r <= dwells_r + 1'b1;
        if (dwell_pass) passed_r <= passed_r + 1'b1;
        else failed_r <= failed_r + 1'b1;
      end
      if (state_r == ST_DWELL_NEXT && !abort_take
          && (MN_W + 1)'(passed_r) == (MN_W + 1)'(i_req.conf_m)) begin
        detected_r <= 1'b1;
      end

      if (state_r == ST_HAND_ARM && i_hand_ready) hand_offered_r <= 1'b1;
      if (state_r == ST_HAND_WAIT && i_hand_result.vld) begin
        outcome_r <= i_hand_result.result;
        armed_r   <= i_hand_result.result == RES_ACCEPTED;
      end

      if (abort_take) error_r <= i_abort.error;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_DWELL_JUDGE) begin
      dwell_words_r[dwells_r] <= '{
          peak: test_peak_r.value[CELL_W-1:32] != '0 ? '1 : test_peak_r.value[31:0],
          rsvd: '0,
          passed: dwell_pass,
          above: test_above_r,
          bin: test_peak_r.bin,
          period: period_r
      };
    end
  end

  // VERDICTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      verdict_r <= '0;
    end else begin
      verdict_r <= '0;
      if (search_decide) begin
        verdict_r <= '{
            vld: 1'b1,
            dwell: i_req.conf_n != '0 && test_above_r,
            dopp: search_peak_r.dopp,
            phase: search_peak_r.phase
        };
      end else if (state_r == ST_DWELL_NEXT) begin
        verdict_r <= '{
            vld: 1'b1,
            dwell:
            (
            MN_W + 1
            )'(
            passed_r
            ) != (
            MN_W + 1
            )'(
            i_req.conf_m
            ) && (
            MN_W + 1
            )'(
            failed_r
            ) !=
            fail_limit,
            dopp: search_peak_r.dopp,
            phase: search_peak_r.phase
        };
      end
    end
  end

  assign o_verdict = verdict_r;

  // HANDOFF ARM
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      hand_vld_r <= 1'b0;
    end else if (state_r == ST_HAND_CALC && hand_done) begin
      hand_vld_r <= 1'b1;
    end else if (i_hand_ready) begin
      hand_vld_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_HAND_CALC && hand_done) begin
      hand_r <= '0;
      hand_r.chan <= i_req.hand_chan;
      hand_r.op <= OP_START;
      hand_r.idx <= hand_idx;
      hand_r.start.carr_rate <= carr_rate;
      hand_r.start.code_phase <= hand_phase;
      hand_r.start.code_rate <= code_rate;
      hand_r.start.code_len <= i_req.code.len;
      hand_r.start.int_len <= i_req.hand_int;
      hand_r.start.stream <= i_req.stream;
    end
  end

  assign o_hand_vld = hand_vld_r;
  assign o_hand = hand_r;

  // RECORD WORDS
  logic [REC_ACQ_HEAD_WORDS-1:0][63:0] head_r;
  logic [REC_ACQ_HEAD_WORDS-1:0][63:0] head;
  rec_hdr_t header;
  acq_spec_t spec;

  always_comb begin
    spec = '{
        outcome: outcome_r,
        error: error_r,
        detected: detected_r,
        armed: armed_r,
        chan: hand_offered_r ? i_req.hand_chan : '0
    };
    header = '{
        spec: 16'(spec),
        seq: '0,
        rsvd: '0,
        len: REC_LEN_W'(REC_ACQ_HEAD_WORDS) + REC_LEN_W'(dwells_r),
        rtype: REC_ACQ
    };
    head = '0;
    head[0] = header;
    head[1] = 64'({i_req.stream, i_req.cap_idx});
    if (search_done_r) begin
      head[2] = 64'({search_peak_r.bin, search_peak_r.phase, phase0_r});
      head[3] = 64'({dwells_r, passed_r, 1'b0, search_above_r, search_peak_r.dopp, dopp_rate_r});
      head[4] = 64'(search_peak_r.value);
      head[5] = 64'({search_second_r.bin, search_second_r.value});
      head[6] = search_mean_r;
    end else begin
      head[3] = 64'({dwells_r, passed_r, 34'd0});
    end
    if (armed_r) begin
      head[7] = 64'(hand_r.idx);
      head[8] = {hand_r.start.code_rate, hand_r.start.carr_rate};
      head[9] = 64'(hand_r.start.code_phase);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
    end else if (state_r == ST_RECORD_FORM) begin
      head_r <= head;
    end
  end

  assign o_result_words = head_r;

  // RECORD STREAM
  logic [REC_IDX_W-1:0] rec_idx_r;
  rec_word_t rec_r;
  logic [REC_IDX_W-1:0] rec_last;
  logic [63:0] rec_word;

  assign rec_last = REC_IDX_W'(REC_ACQ_HEAD_WORDS - 1) + REC_IDX_W'(dwells_r);
  assign rec_word = rec_idx_r < REC_IDX_W'(REC_ACQ_HEAD_WORDS) ? head_r[4'(rec_idx_r)]
      : 64'(dwell_words_r[4'(rec_idx_r - REC_IDX_W'(REC_ACQ_HEAD_WORDS))]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_r     <= '0;
      rec_idx_r <= '0;
      done_r    <= 1'b0;
    end else begin
      done_r <= 1'b0;
      case (state_r)
        ST_RECORD_FORM: rec_idx_r <= '0;
        ST_RECORD_LOAD: begin
          rec_r     <= '{vld: 1'b1, sop: 1'b1, eop: 1'b0, data: rec_word};
          rec_idx_r <= rec_idx_r + 1'b1;
        end
        ST_RECORD: begin
          if (i_rec_ready) begin
            if (rec_r.eop) begin
              rec_r  <= '0;
              done_r <= 1'b1;
            end else begin
              rec_r     <= '{vld: 1'b1, sop: 1'b0, eop: rec_idx_r == rec_last, data: rec_word};
              rec_idx_r <= rec_idx_r + 1'b1;
            end
          end
        end
        default:        rec_r <= '0;
      endcase
    end
  end

  assign o_rec  = rec_r;
  assign o_done = done_r;

  logic unused_det;
  assign unused_det = ^{i_hand_result, test_peak_r.dopp, test_peak_r.phase, search_second_r.dopp,
                        search_second_r.phase};

  // ASSERTIONS
`ifndef SYNTHESIS
  exclusion_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) peak_pos.vld |-> excl_count_r == '0);

  record_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec.vld && !i_rec_ready |=> o_rec.vld && $stable(
      o_rec
  ));

  record_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec.vld && o_rec.eop |-> rec_idx_r == rec_last + 1'b1);

  hand_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hand_vld && !i_hand_ready && !flush |=> o_hand_vld && $stable(
      o_hand
  ));

  dwells_within_n :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != ST_IDLE && !i_start |-> dwells_r <= i_req.conf_n);

  start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE);

  // Word 1 and the handoff read the request at the end of the search, aborted or not.
  request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != ST_IDLE |=> $stable(i_req));

  verdict_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_verdict.vld |=> !o_verdict.vld);

  cells_in_search :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      row_pos.vld |-> (state_r == ST_SEARCH && !row_pos.tag.dwell)
      || (state_r == ST_DWELL && row_pos.tag.dwell));
`endif

endmodule
