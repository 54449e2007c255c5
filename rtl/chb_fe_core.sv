// Core-domain side of the front end: registers, the stop and restart sequence and word delivery.
module chb_fe_core
  import chb_pkg::*;
#(
    parameter  int NUM_STREAMS = 2,
    parameter  bit HAS_WIDE    = 1'b0,
    parameter  int GAIN_W      = 12,
    parameter  int SHIFT_W     = 4,
    parameter  int LOG2_W      = 5,
    parameter  int HIST_W      = 22,
    parameter  int WIDE_HIST_W = 23,
    localparam int BINS        = 8,
    localparam int PAIR        = 2
) (
    input  logic                                                    i_clk,
    input  logic                                                    i_rst_n,
    input  reg_req_t                                                i_reg,
    output reg_rsp_t                                                o_reg,
    // run handshake with the sample side, both inputs synchronized
    output logic                                                    o_run_req,
    input  logic                                                    i_run_ack,
    input  logic                                                    i_alive,
    input  logic                                                    i_beat,
    output logic                                                    o_mode,
    output logic     [           31:0]                              o_if_step,
    // settings
    output logic                                                    o_apply_vld,
    output logic     [NUM_STREAMS-1:0][     GAIN_W-1:0]             o_apply_gain,
    output logic     [NUM_STREAMS-1:0][    SHIFT_W-1:0]             o_apply_shift,
    output logic     [     LOG2_W-1:0]                              o_apply_log2,
    output logic     [     GAIN_W-1:0]                              o_apply_wide_gain,
    output logic     [    SHIFT_W-1:0]                              o_apply_wide_shift,
    input  logic                                                    i_apply_busy,
    input  logic                                                    i_applied_vld,
    input  sidx_t                                                   i_applied_idx,
    input  logic                                                    i_hist_vld,
    input  logic     [NUM_STREAMS-1:0][       BINS-1:0][HIST_W-1:0] i_hist,
    input  logic     [       BINS-1:0][WIDE_HIST_W-1:0]             i_wide_hist,
    // sample FIFO read side
    output logic                                                    o_fifo_rst_n,
    input  logic                                                    i_fifo_vld,
    input  widx_t                                                   i_fifo_idx,
    input  logic     [NUM_STREAMS-1:0][     WORD_W-1:0]             i_fifo_word,
    input  logic     [       PAIR-1:0][     WORD_W-1:0]             i_fifo_wide_word,
    output logic                                                    o_fifo_ready,
    // to the ring and the core
    output logic                                                    o_word_vld,
    output widx_t                                                   o_word_idx,
    output logic     [NUM_STREAMS-1:0][     WORD_W-1:0]             o_word,
    output logic     [       PAIR-1:0][     WORD_W-1:0]             o_wide_word,
    output logic                                                    o_running,
    output logic                                                    o_ready,
    output logic                                                    o_break,
    output logic                                                    o_irq_applied,
    output logic                                                    o_irq_hist,
    input  widx_t                                                   i_wr_word,
    input  widx_t                                                   i_wr_word2,
    input  logic     [           31:0]                              i_ring_overruns
);

  localparam logic [LOG2_W-1:0] LOG2_MIN = 5'd10;
  localparam logic [LOG2_W-1:0] LOG2_MAX = 5'd20;
  localparam logic [GAIN_W-1:0] GAIN_RESET = FE_GAIN_RESET;
  localparam logic [SHIFT_W-1:0] SHIFT_RESET = FE_DC_SHIFT_RESET;
  localparam logic [LOG2_W-1:0] LOG2_RESET = FE_HIST_LOG2_RESET;
  localparam int WIDE_SHIFT_LSB = 8;  // FE_DC_SHIFT bits 11:8
  localparam int SETTLE_BEATS = 8;
  localparam int SETTLE_W = $clog2(SETTLE_BEATS + 1);

  typedef enum logic [1:0] {
    ST_IDLE     = 2'd0,
    ST_STARTING = 2'd1,
    ST_RUNNING  = 2'd2,
    ST_STOPPING = 2'd3
  } fe_state_e;

  // REGISTER ACCESS DECODE
  logic [5:0] reg_word;
  logic       reg_write;

  assign reg_word  = i_reg.addr[7:2];
  assign reg_write = i_reg.vld && i_reg.we;

  function automatic logic is_reg(input logic [5:0] word, input logic [5:0] address_word);
    return word == address_word;
  endfunction

  // RUN SEQUENCE
  // The request changes only once the acknowledge has followed it, so a stop is
  // never lost however briefly the enable drops. A sample-side reset is seen on
  // i_alive and ends the run without waiting for the acknowledge.
  fe_state_e                state_r;
  fe_state_e                state_nxt;
  logic                     req_r;
  logic                     fifo_run_r;
  logic                     alive_prev_r;
  logic                     break_r;
  logic                     enable_r;
  logic                     mode_r;
  logic      [        31:0] if_step_r;
  logic                     run_mode_r;
  logic      [        31:0] run_step_r;
  logic                     ready;
  logic                     go;
  logic                     halt;

  // A core reset can cut a request that the sample side has not yet seen, and
  // it may still start on it. The sequence leaves reset only after several
  // sample clocks, by which time such a start has shown on the acknowledge.
  logic      [SETTLE_W-1:0] settle_r;
  logic                     beat_prev_r;
  logic                     settled;

  assign settled = settle_r == SETTLE_W'(SETTLE_BEATS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r    <= '0;
      beat_prev_r <= 1'b0;
    end else begin
      beat_prev_r <= i_beat;
      if (!settled && i_beat != beat_prev_r) begin
        settle_r <= settle_r + 1'b1;
      end
    end
  end

  assign ready = state_r == ST_IDLE && i_alive && !i_apply_busy;
  assign go    = ready && enable_r;

  always_comb begin
    state_nxt = state_r;
    halt      = 1'b0;
    case (state_r)
      ST_IDLE: begin
        if (go) begin
          state_nxt = ST_STARTING;
        end
      end
      ST_STARTING: begin
        if (!i_alive || (i_run_ack && !enable_r)) begin
          state_nxt = ST_STOPPING;
          halt      = 1'b1;
        end else if (i_run_ack) begin
          state_nxt = ST_RUNNING;
        end
      end
      ST_RUNNING: begin
        if (!i_alive || !enable_r) begin
          state_nxt = ST_STOPPING;
          halt      = 1'b1;
        end
      end
      default: begin
        if (!i_run_ack && settled) begin
          state_nxt = ST_IDLE;
        end
      end
    endcase
  end

  // Reset leaves the sequence stopping, with o_break up, until the sample
  // side has acknowledged that it stands still.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ST_STOPPING;
      req_r        <= 1'b0;
      fifo_run_r   <= 1'b0;
      alive_prev_r <= 1'b0;
      break_r      <= 1'b1;
    end else begin
      state_r      <= state_nxt;
      alive_prev_r <= i_alive;
      break_r      <= halt || (alive_prev_r && !i_alive);
      if (go) begin
        req_r      <= 1'b1;
        fifo_run_r <= 1'b1;
      end else if (halt) begin
        req_r      <= 1'b0;
        fifo_run_r <= 1'b0;
      end
    end
  end

  // Mode and IF step are held for the sample side from the start of a run to
  // the acknowledged stop, so it reads them without a synchronizer. Only a core
  // reset changes them earlier, and the words of that run are dropped anyway.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_mode_r <= 1'b0;
      run_step_r <= '0;
    end else if (go) begin
      run_mode_r <= mode_r;
      run_step_r <= if_step_r;
    end
  end

  assign o_run_req    = req_r;
  assign o_mode       = run_mode_r;
  assign o_if_step    = run_step_r;
  assign o_running    = state_r == ST_RUNNING;
  assign o_ready      = ready;
  assign o_break      = break_r;
  assign o_fifo_rst_n = i_rst_n && fifo_run_r;

  // WORD DELIVERY
  // A sample-side reset clears the FIFO write pointer at the same edge as it
  // drops i_alive, and either can reach this side a cycle before the other.
  // Words wait two stages and are dropped once either shows, so nothing read
  // from a FIFO in that state is ever delivered.
  logic                                keep;
  logic                                hold_vld_r;
  widx_t                               hold_idx_r;
  logic  [NUM_STREAMS-1:0][WORD_W-1:0] hold_word_r;
  logic                                word_vld_r;
  widx_t                               word_idx_r;
  logic  [NUM_STREAMS-1:0][WORD_W-1:0] word_r;

  assign keep         = fifo_run_r && i_alive && !halt;
  assign o_fifo_ready = 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_vld_r <= 1'b0;
      word_vld_r <= 1'b0;
    end else begin
      hold_vld_r <= i_fifo_vld && keep;
      word_vld_r <= hold_vld_r && keep;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fifo_vld) begin
      hold_idx_r  <= i_fifo_idx;
      hold_word_r <= i_fifo_word;
    end
    if (hold_vld_r) begin
      word_idx_r <= hold_idx_r;
      word_r     <= hold_word_r;
    end
  end

  assign o_word_vld = word_vld_r;
  assign o_word_idx = word_idx_r;
  assign o_word     = word_r;

  // The wide words follow the same two stages.
  if (HAS_WIDE) begin : g_wide_words
    logic [PAIR-1:0][WORD_W-1:0] hold_wide_r;
    logic [PAIR-1:0][WORD_W-1:0] wide_word_r;

    always_ff @(posedge i_clk) begin
      if (i_fifo_vld) begin
        hold_wide_r <= i_fifo_wide_word;
      end
      if (hold_vld_r) begin
        wide_word_r <= hold_wide_r;
      end
    end

    assign o_wide_word = wide_word_r;
  end else begin : g_no_wide_words
    logic unused_wide_words;

    assign unused_wide_words = ^i_fifo_wide_word;
    assign o_wide_word = '0;
  end

  // CONTROL REGISTERS
  logic [NUM_STREAMS-1:0][ GAIN_W-1:0] gain_r;
  logic [NUM_STREAMS-1:0][SHIFT_W-1:0] shift_r;
  logic [     LOG2_W-1:0]              log2_r;
  logic [     LOG2_W-1:0]              log2_wdata;

  assign log2_wdata = i_reg.wdata[LOG2_W-1:0] < LOG2_MIN ? LOG2_MIN
                    : i_reg.wdata[LOG2_W-1:0] > LOG2_MAX ? LOG2_MAX : i_reg.wdata[LOG2_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r  <= 1'b0;
      mode_r    <= 1'b0;
      if_step_r <= '0;
      gain_r    <= {NUM_STREAMS{GAIN_RESET}};
      shift_r   <= {NUM_STREAMS{SHIFT_RESET}};
      log2_r    <= LOG2_RESET;
    end else if (reg_write) begin
      if (is_reg(reg_word, REG_FE_CTRL[7:2])) begin
        enable_r <= i_reg.wdata[0];
        if (state_r != ST_RUNNING) begin
          mode_r <= i_reg.wdata[1];
        end
      end
      if (is_reg(reg_word, REG_FE_IF_STEP[7:2])) begin
        if_step_r <= i_reg.wdata;
      end
      if (is_reg(reg_word, REG_FE_GAIN0[7:2])) begin
        gain_r[0] <= i_reg.wdata[GAIN_W-1:0];
      end
      if (NUM_STREAMS > 1 && is_reg(reg_word, REG_FE_GAIN1[7:2])) begin
        gain_r[NUM_STREAMS-1] <= i_reg.wdata[GAIN_W-1:0];
      end
      if (is_reg(reg_word, REG_FE_DC_SHIFT[7:2])) begin
        for (int stream = 0; stream < NUM_STREAMS; stream++) begin
          shift_r[stream] <= i_reg.wdata[stream*SHIFT_W+:SHIFT_W];
        end
      end
      if (is_reg(reg_word, REG_FE_HIST_CFG[7:2])) begin
        log2_r <= log2_wdata;
      end
    end
  end

  // WIDE STREAM CONTROL REGISTERS
  logic [ GAIN_W-1:0] wide_gain;
  logic [SHIFT_W-1:0] wide_shift;

  if (HAS_WIDE) begin : g_wide_regs
    logic [ GAIN_W-1:0] wide_gain_r;
    logic [SHIFT_W-1:0] wide_shift_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wide_gain_r  <= GAIN_RESET;
        wide_shift_r <= SHIFT_RESET;
      end else if (reg_write) begin
        if (is_reg(reg_word, REG_FE_GAIN2[7:2])) begin
          wide_gain_r <= i_reg.wdata[GAIN_W-1:0];
        end
        if (is_reg(reg_word, REG_FE_DC_SHIFT[7:2])) begin
          wide_shift_r <= i_reg.wdata[WIDE_SHIFT_LSB+:SHIFT_W];
        end
      end
    end

    assign wide_gain  = wide_gain_r;
    assign wide_shift = wide_shift_r;
  end else begin : g_no_wide_regs
    assign wide_gain  = '0;
    assign wide_shift = '0;
  end

  // APPLY
  logic  apply_pending_r;
  sidx_t applied_idx_r;
  logic  irq_applied_r;
  logic  applied_seen;

  assign o_apply_vld = reg_write && is_reg(
      reg_word, REG_FE_APPLY[7:2]
  ) && i_reg.wdata[0] && state_r == ST_RUNNING && !apply_pending_r && !i_apply_busy;
  assign o_apply_gain = gain_r;
  assign o_apply_shift = shift_r;
  assign o_apply_log2 = log2_r;
  assign o_apply_wide_gain = wide_gain;
  assign o_apply_wide_shift = wide_shift;
  assign applied_seen = i_applied_vld && state_r == ST_RUNNING && apply_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apply_pending_r <= 1'b0;
      applied_idx_r   <= '0;
      irq_applied_r   <= 1'b0;
    end else begin
      irq_applied_r <= applied_seen;
      if (halt) begin
        apply_pending_r <= 1'b0;
      end else if (o_apply_vld) begin
        apply_pending_r <= 1'b1;
      end else if (applied_seen) begin
        apply_pending_r <= 1'b0;
      end
      if (applied_seen) begin
        applied_idx_r <= i_applied_idx;
      end
    end
  end

  assign o_irq_applied = irq_applied_r;

  // HISTOGRAM
  logic [NUM_STREAMS-1:0][BINS-1:0][HIST_W-1:0] hist_r;
  logic [           31:0]                       hist_seq_r;
  logic                                         irq_hist_r;
  logic                                         hist_seen;

  assign hist_seen = i_hist_vld && state_r == ST_RUNNING;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_r     <= '0;
      hist_seq_r <= '0;
      irq_hist_r <= 1'b0;
    end else begin
      irq_hist_r <= hist_seen;
      if (go) begin
        hist_seq_r <= '0;
      end else if (hist_seen) begin
        hist_seq_r <= hist_seq_r + 1'b1;
      end
      if (hist_seen) begin
        hist_r <= i_hist;
      end
    end
  end

  assign o_irq_hist = irq_hist_r;

  logic [BINS-1:0][WIDE_HIST_W-1:0] wide_hist;

  if (HAS_WIDE) begin : g_wide_hist
    logic [BINS-1:0][WIDE_HIST_W-1:0] wide_hist_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wide_hist_r <= '0;
      end else if (hist_seen) begin
        wide_hist_r <= i_wide_hist;
      end
    end

    assign wide_hist = wide_hist_r;
  end else begin : g_no_wide_hist
    logic unused_wide_hist;

    assign unused_wide_hist = ^{i_wide_hist, i_wr_word2};
    assign wide_hist = '0;
  end

  // READ DATA
  logic [31:0] rdata;
  logic [11:0] shift_field;
  logic [31:0] hist_field;
  logic        hist_stream;
  logic [ 2:0] hist_bin;

  assign hist_stream = reg_word[3];
  assign hist_bin    = reg_word[2:0];

  always_comb begin
    shift_field = '0;
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      shift_field[stream*SHIFT_W+:SHIFT_W] = shift_r[stream];
    end
    shift_field[WIDE_SHIFT_LSB+:SHIFT_W] = wide_shift;
    if (!hist_stream) begin
      hist_field = 32'(hist_r[0][hist_bin]);
    end else if (NUM_STREAMS > 1) begin
      hist_field = 32'(hist_r[NUM_STREAMS-1][hist_bin]);
    end else begin
      hist_field = '0;
    end
  end

  always_comb begin
    rdata = '0;
    case (reg_word)
      REG_FE_CTRL[7:2]:           rdata = {30'd0, mode_r, enable_r};
      REG_FE_STATUS[7:2]:         rdata = {29'd0, apply_pending_r, ready, o_running};
      REG_FE_IF_STEP[7:2]:        rdata = if_step_r;
      REG_FE_GAIN0[7:2]:          rdata = 32'(gain_r[0]);
      REG_FE_GAIN1[7:2]:          rdata = NUM_STREAMS > 1 ? 32'(gain_r[NUM_STREAMS-1]) : '0;
      REG_FE_DC_SHIFT[7:2]:       rdata = 32'(shift_field);
      REG_FE_HIST_CFG[7:2]:       rdata = 32'(log2_r);
      REG_FE_APPLIED_IDX_LO[7:2]: rdata = applied_idx_r[31:0];
      REG_FE_APPLIED_IDX_HI[7:2]: rdata = 32'(applied_idx_r[SIDX_W-1:32]);
      REG_FE_HIST_SEQ[7:2]:       rdata = hist_seq_r;
      REG_RING_WR_WORD_LO[7:2]:   rdata = i_wr_word[31:0];
      REG_RING_WR_WORD_HI[7:2]:   rdata = 32'(i_wr_word[WIDX_W-1:32]);
      REG_RING_OVERRUNS[7:2]:     rdata = i_ring_overruns;
      REG_FE_GAIN2[7:2]:          rdata = 32'(wide_gain);
      REG_RING2_WR_WORD_LO[7:2]:  rdata = HAS_WIDE ? i_wr_word2[31:0] : '0;
      REG_RING2_WR_WORD_HI[7:2]:  rdata = HAS_WIDE ? 32'(i_wr_word2[WIDX_W-1:32]) : '0;
      default: begin
        if (reg_word[5:4] == REG_FE_HIST0[7:6]) begin
          rdata = hist_field;
        end else if (reg_word[5:3] == REG_FE_HIST2[7:5]) begin
          rdata = 32'(wide_hist[hist_bin]);
        end
      end
    endcase
  end

  reg_rsp_t rsp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r <= '0;
    end else begin
      rsp_r.vld   <= i_reg.vld;
      rsp_r.rdata <= i_reg.vld && !i_reg.we ? rdata : '0;
    end
  end

  assign o_reg = rsp_r;

  // ASSERTIONS
  request_rises_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $rose(
      req_r
  ) |-> !$past(
      i_run_ack
  ));

  request_falls_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $fell(
      req_r
  ) |-> $past(
      i_run_ack
  ) || !$past(
      i_alive
  ));

  ready_only_when_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ready |-> !req_r && !i_run_ack && !fifo_run_r);

  words_only_while_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_word_vld |-> $past(fifo_run_r, 2));

  apply_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_apply_vld |-> !i_apply_busy);

  state_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({state_r, req_r}));

`ifndef SYNTHESIS
  widx_t next_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !fifo_run_r) begin
      next_word_r <= '0;
    end else if (o_word_vld) begin
      next_word_r <= o_word_idx + 1'b1;
    end
  end

  words_in_order_from_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_word_vld |-> o_word_idx == next_word_r);
`endif

endmodule
