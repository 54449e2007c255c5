// Sequence of a search: lookup, capture, rows, dwells and the ends of a search.
module chb_acq_seq
  import chb_pkg::*;
  import chb_acq_pkg::*;
  import chb_acq_core_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // from the registers
    input logic i_start,
    input acq_req_t i_req,
    input logic [COH_W+NCOH_W-1:0] i_ck,
    input logic i_abort,
    // ends of a search
    input logic i_fe_running,
    input logic i_break,
    input logic i_ring_fail,
    input widx_t i_old_word,  // W - 4096 + 72, or W2 - 8192 + 144 on the wide stream
    output logic o_busy,
    output acq_req_t o_req,
    output logic o_start,
    output acq_abort_t o_abort,
    output logic o_flush,
    output logic o_done,
    // spectrum cache
    output cache_req_t o_cache_req,
    input cache_rsp_t i_cache_rsp,
    // code row
    output logic o_code_go,
    output frame_info_t o_code_info,
    input logic i_code_idle,
    // capture
    output logic o_cap_go,
    output cap_cmd_t o_cap,
    input logic i_cap_done,
    // data rows
    output logic o_row_vld,
    output row_cmd_t o_row,
    input logic i_row_ready,
    input logic i_rows_idle,
    // detection
    output dwell_start_t o_dwell_start,
    input verdict_t i_verdict,
    input logic i_det_done
);

  localparam int CK_W = COH_W + NCOH_W;
  localparam int MUL_A_W = 48;
  localparam int MUL_P_W = 80;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_LOOKUP,
    ST_INIT_MUL,
    ST_CAPTURE,
    ST_ROW_RATE,
    ST_ROW_PHASE,
    ST_ROW_ISSUE,
    ST_VERDICT,
    ST_DWELL_MUL,
    ST_DWELL_PERIOD,
    ST_DWELL_GO,
    ST_FINISH,
    ST_ABORTED
  } state_e;

  state_e                     state_r;
  acq_req_t                   req_r;
  logic        [    CK_W-1:0] ck_r;
  logic                       start_r;
  logic                       miss_r;
  logic        [  SLOT_W-1:0] slot_r;
  logic                       cap_done_r;
  logic                       dwell_r;  // rows of a dwell
  logic        [  DOPP_W-1:0] dopp_r;
  logic        [ PHASE_W-1:0] phase_r;
  logic        [  NCOH_W-1:0] blk_r;
  logic        [    CK_W-1:0] blk_per_r;  // c * C
  logic        [PERIOD_W-1:0] period_r;  // P_g of the capture in use
  logic        [        31:0] rate_r;
  logic                       mul_wait_r;
  // search capture start, kept for dwells that start before C0
  logic signed [   REL_W-1:0] rel0_r;
  logic        [        31:0] frac0_r;
  // dwell
  widx_t                      ns_word_r;
  logic                       ns_before_r;  // n_s lies before C0
  logic        [        47:0] m_ns_r;
  logic        [        31:0] frac_ns_r;
  logic        [PERIOD_W-1:0] period_next_r;
  logic                       period_over_r;  // the dwell's P_g would pass the record field

  // SIZES OF THE REQUEST
  logic        [         3:0] shift;  // log2(4B)
  logic                       last_blk;
  logic                       last_phase;
  logic                       last_dopp;

  assign shift      = 4'd12 + 4'(req_r.code.size);
  assign last_blk   = blk_r == req_r.ncoh - 1'b1;
  assign last_phase = phase_r == req_r.phases_m1;
  assign last_dopp  = 7'(dopp_r) == req_r.dopp_cnt - 1'b1;

  // MULTIPLIER
  logic               mul_go;
  logic [MUL_A_W-1:0] mul_a;
  logic [       31:0] mul_b;
  logic               mul_busy;
  logic               mul_done;
  logic [MUL_P_W-1:0] mul_prod;

  chb_acq_mul #(
      .A_W(MUL_A_W),
      .B_W(32)
  ) u_mul (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_go   (mul_go),
      .i_a    (mul_a),
      .i_b    (mul_b),
      .o_busy (mul_busy),
      .o_done (mul_done),
      .o_prod (mul_prod)
  );

  // Operands of each state that multiplies
  logic [31:0] row_sample;  // m_start mod 2^32
  logic [47:0] ns_diff_r;  // n_s - C0, a cycle after ns_word_r
  logic        dwell_mul_armed_r;  // ns_diff_r holds the dwell's n_s

  assign row_sample = (32'(period_r) + 32'(blk_per_r)) << shift | 32'(phase_r);

  always_ff @(posedge i_clk) begin
    ns_diff_r <= {ns_word_r, 4'h0} - req_r.cap_idx;
    if (!i_rst_n) begin
      dwell_mul_armed_r <= 1'b0;
    end else begin
      dwell_mul_armed_r <= state_r == ST_DWELL_MUL;
    end
  end

  always_comb begin
    mul_a = '0;
    mul_b = '0;
    case (state_r)
      ST_INIT_MUL: begin
        mul_a = MUL_A_W'(req_r.cap_idx[3:0]);
        mul_b = req_r.dec_step;
      end
      ST_ROW_RATE: begin
        mul_a = MUL_A_W'(dopp_r);
        mul_b = req_r.dopp_step;
      end
      ST_ROW_PHASE: begin
        mul_a = MUL_A_W'(row_sample);
        mul_b = rate_r;
      end
      default: begin
        mul_a = ns_diff_r;
        mul_b = req_r.dec_step;
      end
    endcase
  end

  assign mul_go = !mul_busy && !mul_wait_r && !mul_done
                  && (state_r == ST_INIT_MUL || state_r == ST_ROW_RATE
                      || state_r == ST_ROW_PHASE
                      || (state_r == ST_DWELL_MUL && dwell_mul_armed_r && !ns_before_r));

  // ENDS OF A SEARCH
  logic       running;
  logic       end_now;
  acq_error_e end_code;

  assign running = state_r != ST_IDLE && state_r != ST_ABORTED;

  always_comb begin
    end_code = ACQ_ERR_NONE;
    if (i_break || !i_fe_running) begin
      end_code = ACQ_ERR_BREAK;
    end else if (i_ring_fail) begin
      end_code = ACQ_ERR_OVERRUN;
    end else if (i_abort) begin
      end_code = ACQ_ERR_ABORT;
    end else if (state_r == ST_DWELL_GO && period_over_r) begin
      end_code = ACQ_ERR_PERIOD;
    end
  end

  assign end_now = running && !start_r && !i_det_done && end_code != ACQ_ERR_NONE;

  // DWELL PERIOD
  // P_g = max(P_(g-1) + C * K, floor(m(n_s) / 4B) + 1). A value past the record field ends the
  // search before the dwell starts.
  logic        [        47:0] grid_period;
  logic        [  PERIOD_W:0] cand_period;
  logic        [  PERIOD_W:0] cont_period;
  logic        [PERIOD_W-1:0] dwell_period;
  logic        [        31:0] dwell_start_m;  // M_cap of the dwell
  logic signed [   REL_W-1:0] dwell_rel;

  assign grid_period = m_ns_r >> shift;
  assign cand_period  = grid_period >= 48'(1 << PERIOD_W) - 1 ? (PERIOD_W + 1)'(1 << PERIOD_W)
                                                                 : (PERIOD_W + 1)'(grid_period) + 1'b1;
  assign cont_period = (PERIOD_W + 1)'(period_r) + (PERIOD_W + 1)'(ck_r);
  assign dwell_period = period_next_r;
  assign dwell_start_m = 32'(period_next_r) << shift;
  assign dwell_rel = ns_before_r ? rel0_r - REL_W'(dwell_start_m)
                                 : REL_W'(m_ns_r) - REL_W'(dwell_start_m);

  // STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r           <= ST_IDLE;
      start_r           <= 1'b0;
      o_abort           <= '0;
      o_flush           <= 1'b0;
      o_done            <= 1'b0;
      o_cache_req.vld   <= 1'b0;
      o_code_go         <= 1'b0;
      o_cap_go          <= 1'b0;
      o_row_vld         <= 1'b0;
      o_dwell_start.vld <= 1'b0;
      cap_done_r        <= 1'b0;
      mul_wait_r        <= 1'b0;
      miss_r            <= 1'b0;
    end else begin
      start_r           <= 1'b0;
      o_abort           <= '0;
      o_flush           <= 1'b0;
      o_done            <= 1'b0;
      o_cache_req.vld   <= 1'b0;
      o_code_go         <= 1'b0;
      o_cap_go          <= 1'b0;
      o_dwell_start.vld <= 1'b0;
      if (i_cap_done) begin
        cap_done_r <= 1'b1;
      end
      if (mul_go) begin
        mul_wait_r <= 1'b1;
      end else if (mul_done) begin
        mul_wait_r <= 1'b0;
      end

      case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            start_r         <= 1'b1;
            o_cache_req.vld <= 1'b1;
            state_r         <= ST_LOOKUP;
          end
        end
        ST_LOOKUP: begin
          if (i_cache_rsp.vld) begin
            miss_r    <= !i_cache_rsp.hit;
            o_code_go <= !i_cache_rsp.hit;
            state_r   <= ST_INIT_MUL;
          end
        end
        ST_INIT_MUL: begin
          if (mul_done) begin
            o_cap_go   <= 1'b1;
            cap_done_r <= 1'b0;
            state_r    <= ST_CAPTURE;
          end
        end
        ST_CAPTURE: begin
          if (cap_done_r && i_code_idle && i_rows_idle) begin
            state_r <= ST_ROW_RATE;
          end
        end
        ST_ROW_RATE: begin
          if (mul_done) begin
            state_r <= ST_ROW_PHASE;
          end
        end
        ST_ROW_PHASE: begin
          if (mul_done) begin
            o_row_vld <= 1'b1;
            state_r   <= ST_ROW_ISSUE;
          end
        end
        ST_ROW_ISSUE: begin
          if (i_row_ready) begin
            o_row_vld <= 1'b0;
            if (!last_blk) begin
              state_r <= ST_ROW_PHASE;
            end else if (dwell_r || (last_phase && last_dopp)) begin
              state_r <= ST_VERDICT;
            end else if (!last_phase) begin
              state_r <= ST_ROW_PHASE;
            end else begin
              state_r <= ST_ROW_RATE;
            end
          end
        end
        ST_VERDICT: begin
          if (i_verdict.vld) begin
            state_r <= i_verdict.dwell ? ST_DWELL_MUL : ST_FINISH;
          end
        end
        ST_DWELL_MUL: begin
          if (ns_before_r || mul_done) begin
            state_r <= ST_DWELL_PERIOD;
          end
        end
        ST_DWELL_PERIOD: begin
          state_r <= ST_DWELL_GO;
        end
        ST_DWELL_GO: begin
          if (!period_over_r) begin
            o_cap_go          <= 1'b1;
            cap_done_r        <= 1'b0;
            o_dwell_start.vld <= 1'b1;
            state_r           <= ST_CAPTURE;
          end
        end
        ST_FINISH: ;
        ST_ABORTED: ;
        default: state_r <= ST_IDLE;
      endcase

      if (end_now) begin
        o_abort.vld   <= 1'b1;
        o_abort.error <= end_code;
        o_flush       <= 1'b1;
        o_row_vld     <= 1'b0;
        state_r       <= ST_ABORTED;
      end
      if (i_det_done && state_r != ST_IDLE) begin
        o_done    <= 1'b1;
        o_row_vld <= 1'b0;
        state_r   <= ST_IDLE;
      end
    end
  end

  // REQUEST AND SEARCH POSITION
  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_start) begin
      req_r     <= i_req;
      ck_r      <= i_ck;
      dwell_r   <= 1'b0;
      period_r  <= '0;
      dopp_r    <= '0;
      phase_r   <= '0;
      blk_r     <= '0;
      blk_per_r <= '0;
    end
    if (state_r == ST_LOOKUP && i_cache_rsp.vld) begin
      slot_r <= i_cache_rsp.slot;
    end
    if (state_r == ST_INIT_MUL && mul_done) begin
      // Phase of the first sample of the word holding C0: -(C0 mod 16) * DS
      {rel0_r, frac0_r} <= -(REL_W + 32)'(mul_prod[35:0]);
    end
    if (state_r == ST_ROW_RATE && mul_done) begin
      rate_r <= req_r.dopp_start + mul_prod[31:0];
    end
    if (state_r == ST_ROW_ISSUE && i_row_ready) begin
      if (!last_blk) begin
        blk_r     <= blk_r + 1'b1;
        blk_per_r <= blk_per_r + CK_W'(req_r.coh);
      end else if (!dwell_r) begin
        blk_r     <= '0;
        blk_per_r <= '0;
        if (!last_phase) begin
          phase_r <= phase_r + 1'b1;
        end else begin
          phase_r <= '0;
          dopp_r  <= dopp_r + 1'b1;
        end
      end
    end
    if (state_r == ST_VERDICT && i_verdict.vld) begin
      dwell_r <= 1'b1;
      dopp_r <= i_verdict.dopp;
      phase_r <= i_verdict.phase;
      blk_r <= '0;
      blk_per_r <= '0;
      ns_word_r <= i_old_word;
      ns_before_r <= sidx_earlier({i_old_word, 4'h0}, req_r.cap_idx);
    end
    if (state_r == ST_DWELL_MUL) begin
      if (ns_before_r) begin
        m_ns_r <= '0;
      end else if (mul_done) begin
        m_ns_r    <= mul_prod[79:32];
        frac_ns_r <= mul_prod[31:0];
      end
    end
    if (state_r == ST_DWELL_PERIOD) begin
      period_next_r <= cand_period > cont_period ? PERIOD_W'(cand_period) : PERIOD_W'(cont_period);
      period_over_r <= cand_period[PERIOD_W] || cont_period[PERIOD_W];
    end
    if (state_r == ST_DWELL_GO) begin
      period_r <= period_next_r;
    end
  end

  // OUTPUTS
  always_ff @(posedge i_clk) begin
    if (state_r == ST_ROW_PHASE && mul_done) begin
      o_row.word                 <= CAP_AW'(32'(blk_per_r) << (shift - 4'd2));
      o_row.phase                <= phase_r;
      o_row.passes               <= req_r.coh;
      o_row.rate                 <= rate_r;
      o_row.theta                <= mul_prod[31:0];
      o_row.info.code_row        <= 1'b0;
      o_row.info.slot            <= slot_r;
      o_row.info.size            <= req_r.code.size;
      o_row.info.tag.dwell       <= dwell_r;
      o_row.info.tag.dopp        <= dopp_r;
      o_row.info.tag.phase       <= phase_r;
      o_row.info.tag.blk_first   <= blk_r == '0;
      o_row.info.tag.blk_last    <= last_blk;
      o_row.info.tag.search_last <= last_blk && (dwell_r || (last_phase && last_dopp));
    end
    if (state_r == ST_DWELL_GO) begin
      o_dwell_start.period <= dwell_period;
    end
  end

  always_comb begin
    o_cap.word  = ns_before_r ? req_r.cap_idx[SIDX_W-1:LANE_W] : ns_word_r;
    o_cap.rel   = dwell_rel;
    o_cap.frac  = ns_before_r ? frac0_r : frac_ns_r;
    o_cap.seek  = 1'b1;
    o_cap.count = CAP_CNT_W'((32'(ck_r) << shift) + 32'd3);
    if (!dwell_r) begin
      o_cap.word = req_r.cap_idx[SIDX_W-1:LANE_W];
      o_cap.rel  = rel0_r;
      o_cap.frac = frac0_r;
      o_cap.seek = 1'b0;
    end
  end

  assign o_cache_req.code     = req_r.code;
  assign o_code_info.code_row = 1'b1;
  assign o_code_info.slot     = slot_r;
  assign o_code_info.size     = req_r.code.size;
  assign o_code_info.tag      = '0;

  assign o_busy               = state_r != ST_IDLE;
  assign o_req                = req_r;
  assign o_start              = start_r;

  logic unused_seq;
  assign unused_seq = ^{miss_r, mul_prod[79:48]};

  // ASSERTIONS
`ifndef SYNTHESIS
  row_held_until_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_row_vld && !i_row_ready && !end_now && !i_det_done |=> o_row_vld && $stable(
      o_row
  ));

  one_abort_per_search :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_abort.vld |=> !o_abort.vld);

  verdict_only_when_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_verdict.vld |-> state_r == ST_VERDICT || state_r == ST_ABORTED);

  lookup_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cache_rsp.vld |-> state_r == ST_LOOKUP || state_r == ST_ABORTED);

  dwell_after_search_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dwell_start.vld |-> dwell_r);
`endif

endmodule
