// Secondary-code search: the sign history of one channel against every offset of the code.
module chb_loop_ss
  import chb_pkg::*;
  import chb_loop_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_start,
    input  ss_req_t               i_req,
    output logic                  o_rd,
    output chan_t                 o_rd_chan,
    input  logic                  i_rd_grant,
    input  logic     [HIST_W-1:0] i_hist,
    input  logic     [       6:0] i_hist_cnt,
    input  logic     [ SEC_W-1:0] i_sec,
    output ss_stat_t              o_stat
);

  typedef enum logic [2:0] {
    SS_IDLE,
    SS_READ,
    SS_LOAD,
    SS_RUN,
    SS_DRAIN
  } ss_state_e;

  localparam int DRAIN = 4;
  localparam int CNT_W = 7;

  ss_state_e state_r;
  ss_req_t req_r;
  logic [HIST_W-1:0] ref_r;  // history reversed, newest sign at bit 63
  logic [HIST_W-1:0] mask_r;  // top SL bits
  logic [HIST_W-1:0] code_r;
  logic [5:0] offset_r;
  logic [2:0] drain_r;
  ss_stat_t stat_r;
  logic [CNT_W-1:0] len;

  assign len = CNT_W'(req_r.len_m1) + 1'b1;

  // SEQUENCE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= SS_IDLE;
      offset_r <= '0;
      drain_r  <= '0;
    end else begin
      unique case (state_r)
        SS_IDLE: if (i_start) state_r <= SS_READ;
        SS_READ: if (i_rd_grant) state_r <= SS_LOAD;
        SS_LOAD: begin
          state_r  <= SS_RUN;
          offset_r <= '0;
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

  assign o_rd      = state_r == SS_READ;
  assign o_rd_chan = req_r.chan;

  // PATTERN
  // code_r holds code[(k - i) mod SL] at bit 63 - i for the offset k in flight, so each step is
  // a shift right that wraps bit 64 - SL to the top.
  logic [HIST_W-1:0] ref_bits;

  always_comb begin
    for (int i = 0; i < HIST_W; i++) begin
      ref_bits[HIST_W-1-i] = i_hist[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == SS_LOAD) begin
      ref_r  <= ref_bits;
      mask_r <= ~(HIST_W'({HIST_W{1'b1}}) >> len);
      code_r <= req_r.code << (HIST_W - 32'(len));
    end else if (state_r == SS_RUN) begin
      code_r <= {code_r[HIST_W-32'(len)], code_r[HIST_W-1:1]};
    end
  end

  // Hold the history the cycle after the grant
  logic [6:0] hist_cnt_r;
  logic [SEC_W-1:0] sec_r;
  logic loaded_r;

  always_ff @(posedge i_clk) begin
    if (state_r == SS_LOAD) begin
      hist_cnt_r <= i_hist_cnt;
      sec_r      <= i_sec;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) loaded_r <= 1'b0;
    else loaded_r <= state_r == SS_LOAD;
  end

  // COMPARE PIPELINE
  logic step_vld;
  logic [HIST_W-1:0] pattern;
  assign step_vld = state_r == SS_RUN;
  assign pattern  = {code_r[HIST_W-32'(len)], code_r[HIST_W-1:1]};

  logic agree_vld_r;
  logic [HIST_W-1:0] agree_r;
  logic [5:0] agree_ofs_r;
  logic group_vld_r;
  logic [7:0][3:0] group_r;
  logic [5:0] group_ofs_r;
  logic sum_vld_r;
  logic signed [7:0] metric_r;
  logic [5:0] sum_ofs_r;
  logic [6:0] agree_sum;

  always_comb begin
    agree_sum = '0;
    for (int g = 0; g < 8; g++) agree_sum = agree_sum + 7'(group_r[g]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      agree_vld_r <= 1'b0;
      group_vld_r <= 1'b0;
      sum_vld_r   <= 1'b0;
    end else begin
      agree_vld_r <= step_vld;
      group_vld_r <= agree_vld_r;
      sum_vld_r   <= group_vld_r;
    end
  end

  always_ff @(posedge i_clk) begin
    agree_r     <= ~(ref_r ^ pattern) & mask_r;
    agree_ofs_r <= offset_r;
    for (int g = 0; g < 8; g++) begin
      logic [3:0] count;
      count = '0;
      for (int b = 0; b < 8; b++) count = count + 4'(agree_r[8*g+b]);
      group_r[g] <= count;
    end
    group_ofs_r <= agree_ofs_r;
    metric_r <= 8'($signed({2'b00, agree_sum, 1'b0}) - $signed({2'b00, len}));
    sum_ofs_r <= group_ofs_r;
  end

  // BEST OFFSET
  logic [7:0] magnitude;
  logic [7:0] best_mag_r;
  assign magnitude = metric_r < 0 ? 8'(-metric_r) : 8'(metric_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_r     <= '0;
      best_mag_r <= '0;
    end else begin
      if (state_r == SS_IDLE && i_start) begin
        stat_r.busy <= 1'b1;
        stat_r.done <= 1'b0;
      end
      if (loaded_r) begin
        stat_r.valid    <= hist_cnt_r >= len;
        stat_r.sec      <= sec_r;
        stat_r.hist_cnt <= hist_cnt_r;
      end
      if (sum_vld_r && (sum_ofs_r == '0 || magnitude > best_mag_r)) begin
        best_mag_r    <= magnitude;
        stat_r.offset <= sum_ofs_r;
        stat_r.metric <= metric_r;
      end
      if (state_r == SS_DRAIN && drain_r == 3'(DRAIN - 1)) begin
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
      state_r == SS_DRAIN && drain_r == 3'(DRAIN - 1) |-> !sum_vld_r && !group_vld_r);

  grant_only_on_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_grant |-> o_rd);
`endif

endmodule
