// Capture: ring reader, grid seek, integrate-and-dump decimator, requantizer and capture RAM.
module chb_acq_cap
  import chb_pkg::*;
  import chb_acq_pkg::*;
  import chb_acq_core_pkg::*;
(
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_flush,
    input  logic                                     i_go,
    input  cap_cmd_t                                 i_cmd,
    input  stream_t                                  i_stream,
    input  logic      [       31:0]                  i_dec_step,
    input  logic      [QUANT_W-1:0]                  i_quant,
    // ring
    input  widx_t                                    i_wr_word,
    input  ring_run_t                                i_ring_run,
    output ring_rd_t                                 o_ring_rd,
    input  logic                                     i_ring_rd_ready,
    input  ring_rsp_t                                i_ring_rsp,
    output logic                                     o_fail,
    output logic                                     o_done,
    // capture RAM read port of the row producer, one word of each parity a cycle
    input  logic      [        1:0]                  i_rd_en,
    input  logic      [        1:0][CAP_BANK_AW-1:0] i_rd_addr,
    output logic      [        1:0][           15:0] o_rd_data
);

  localparam int STATE_W = REL_W + 32;
  localparam int DEC_REL_W = 20;  // decimated index in the capture, at least -16 after the seek
  localparam int SUM_W = 24;  // decimated sum, up to 2^20 input samples per decimated sample
  localparam int GROUPS = LANES / 4;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SEEK_ADD,
    ST_SEEK_STEP,
    ST_READ
  } state_e;

  state_e state_r;

  // STEP MULTIPLES
  logic [STATE_W-1:0] ds15_r;
  logic [STATE_W-1:0] ds16_r;
  logic [STATE_W-1:0] ds255_r;
  logic [STATE_W-1:0] ds256_r;
  logic [3:0][33:0] ds_lane_r;  // 1 to 4 times DS
  logic [QUANT_W:0] quant_r;

  always_ff @(posedge i_clk) begin
    if (i_go) begin
      ds15_r       <= (STATE_W'(i_dec_step) << 4) - STATE_W'(i_dec_step);
      ds16_r       <= STATE_W'(i_dec_step) << 4;
      ds255_r      <= (STATE_W'(i_dec_step) << 8) - STATE_W'(i_dec_step);
      ds256_r      <= STATE_W'(i_dec_step) << 8;
      ds_lane_r[0] <= 34'(i_dec_step);
      ds_lane_r[1] <= 34'(i_dec_step) << 1;
      ds_lane_r[2] <= (34'(i_dec_step) << 1) + 34'(i_dec_step);
      ds_lane_r[3] <= 34'(i_dec_step) << 2;
      quant_r      <= {1'b0, i_quant};
    end
  end

  // SEEK
  // Whole words that end before M_cap are skipped without a read, sixteen at a time while the
  // next sixteen all lie before it, then one at a time.
  widx_t               word_r;
  logic  [STATE_W-1:0] grid_r;  // {rel, frac} of the first sample of word_r
  logic  [STATE_W-1:0] end255_r;
  logic  [STATE_W-1:0] end15_r;
  logic  [STATE_W-1:0] skip256_r;
  logic  [STATE_W-1:0] skip16_r;
  logic                capturing_r;
  logic                seek_done;

  // The grid adds are split into halves, the upper one formed for both carries.
  localparam int LOW_W = STATE_W / 2;
  localparam int HIGH_W = STATE_W - LOW_W;

  function automatic logic [STATE_W-1:0] split_add(input logic [STATE_W-1:0] a,
                                                   input logic [STATE_W-1:0] b);
    logic [LOW_W:0] low;
    logic [HIGH_W-1:0] high_0;
    logic [HIGH_W-1:0] high_1;
    low    = (LOW_W + 1)'(a[LOW_W-1:0]) + (LOW_W + 1)'(b[LOW_W-1:0]);
    high_0 = a[STATE_W-1:LOW_W] + b[STATE_W-1:LOW_W];
    high_1 = a[STATE_W-1:LOW_W] + b[STATE_W-1:LOW_W] + HIGH_W'(1);
    return {low[LOW_W] ? high_1 : high_0, low[LOW_W-1:0]};
  endfunction

  always_ff @(posedge i_clk) begin
    end255_r  <= split_add(grid_r, ds255_r);
    end15_r   <= split_add(grid_r, ds15_r);
    skip256_r <= split_add(grid_r, ds256_r);
    skip16_r  <= split_add(grid_r, ds16_r);
  end

  assign seek_done = state_r == ST_SEEK_STEP && !end255_r[STATE_W-1] && !end15_r[STATE_W-1];

  always_ff @(posedge i_clk) begin
    if (i_go) begin
      word_r <= i_cmd.word;
      grid_r <= {i_cmd.rel, i_cmd.frac};
    end else if (state_r == ST_SEEK_STEP) begin
      if (end255_r[STATE_W-1]) begin
        word_r <= word_r + widx_t'(16);
        grid_r <= skip256_r;
      end else if (end15_r[STATE_W-1]) begin
        word_r <= word_r + 1'b1;
        grid_r <= skip16_r;
      end
    end else if (o_ring_rd.vld && i_ring_rd_ready) begin
      word_r <= word_r + 1'b1;
    end
  end

  // READER
  // One word every four cycles at most, only words already written.
  logic [1:0] gap_r;
  logic       rd_vld_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= ST_IDLE;
      rd_vld_r <= 1'b0;
      gap_r    <= '0;
    end else begin
      if (gap_r != '0) begin
        gap_r <= gap_r - 1'b1;
      end
      if (rd_vld_r && i_ring_rd_ready) begin
        rd_vld_r <= 1'b0;
        gap_r    <= 2'd3;
      end
      case (state_r)
        ST_IDLE: begin
          if (i_go) begin
            state_r <= i_cmd.seek ? ST_SEEK_ADD : ST_READ;
          end
        end
        ST_SEEK_ADD: state_r <= ST_SEEK_STEP;
        ST_SEEK_STEP: state_r <= seek_done ? ST_READ : ST_SEEK_ADD;
        ST_READ: begin
          if (!capturing_r) begin
            state_r <= ST_IDLE;
          end else if (!rd_vld_r && gap_r == '0 && widx_earlier(word_r, i_wr_word)) begin
            rd_vld_r <= 1'b1;
          end
        end
        default: state_r <= ST_IDLE;
      endcase
      // A request already raised is held until taken, as the ring port requires.
      if (i_flush) begin
        state_r <= ST_IDLE;
        if (!rd_vld_r || i_ring_rd_ready) begin
          rd_vld_r <= 1'b0;
        end
      end
    end
  end

  // Reads carry the ring run of the capture start, so a break fails them.
  ring_run_t run_r;

  always_ff @(posedge i_clk) begin
    if (i_go) begin
      run_r <= i_ring_run;
    end
  end

  assign o_ring_rd.vld    = rd_vld_r;
  assign o_ring_rd.run    = run_r;
  assign o_ring_rd.stream = i_stream;
  assign o_ring_rd.word   = word_r;

  // CAPTURE STATE
  logic [CAP_CNT_W-1:0] count_r;
  logic                 last_placed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capturing_r <= 1'b0;
    end else if (i_go) begin
      capturing_r <= 1'b1;
    end else if (i_flush || last_placed) begin
      capturing_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_go) begin
      count_r <= i_cmd.count;
    end
  end

  assign o_fail = capturing_r && i_ring_rsp.vld && !i_ring_rsp.ok;

  // WORD IN PROCESS
  logic                            grp_act_r;
  logic       [$clog2(GROUPS)-1:0] grp_r;
  ring_word_t                      word_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grp_act_r <= 1'b0;
      grp_r     <= '0;
    end else if (capturing_r && i_ring_rsp.vld && i_ring_rsp.ok) begin
      grp_act_r <= 1'b1;
      grp_r     <= '0;
    end else if (i_flush || !capturing_r) begin
      grp_act_r <= 1'b0;
    end else if (grp_act_r) begin
      grp_r <= grp_r + 1'b1;
      if (grp_r == $clog2(GROUPS)'(GROUPS - 1)) begin
        grp_act_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ring_rsp.vld) begin
      word_data_r <= i_ring_rsp.data;
    end
  end

  // DECIMATOR STAGE 1: lane offsets
  // Lane j of the group belongs to decimated index base + floor((frac + j * DS) / 2^32).
  logic [31:0] frac_r;
  logic d1_vld_r;
  logic [3:0][2*SMP_W-1:0] d1_smp_r;
  logic [3:0][2:0] d1_ofs_r;  // lane offsets of lanes 1 to 3, then the group count
  logic [3:0][34:0] lane_sum;
  logic [4*2*SMP_W-1:0] group_bits;

  assign group_bits = word_data_r[grp_r*4*2*SMP_W+:4*2*SMP_W];

  always_comb begin
    for (int j = 0; j < 4; j++) begin
      lane_sum[j] = {3'b000, frac_r} + 35'(ds_lane_r[j]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_go) begin
      frac_r <= i_cmd.frac;
    end else if (seek_done) begin
      frac_r <= grid_r[31:0];
    end else if (grp_act_r) begin
      frac_r <= lane_sum[3][31:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d1_vld_r <= 1'b0;
    end else begin
      d1_vld_r <= grp_act_r && capturing_r && !i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < 4; j++) begin
      d1_smp_r[j] <= group_bits[j*2*SMP_W+:2*SMP_W];
      d1_ofs_r[j] <= lane_sum[j][34:32];
    end
  end

  // DECIMATOR STAGE 2: partial sums by offset
  localparam int PART_W = SMP_W + 2;

  logic                        d2_vld_r;
  logic [3:0][1:0][PART_W-1:0] d2_part_r;  // [offset][component]
  logic [2:0]                  d2_cnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d2_vld_r <= 1'b0;
    end else begin
      d2_vld_r <= d1_vld_r && !i_flush;
    end
  end

  logic [3:0][1:0][PART_W-1:0] part;

  always_comb begin
    for (int q = 0; q < 4; q++) begin
      for (int c = 0; c < 2; c++) begin
        part[q][c] = '0;
        for (int j = 0; j < 4; j++) begin
          if ((j == 0 ? 3'd0 : d1_ofs_r[(j+3)%4]) == 3'(q)) begin
            part[q][c] = part[q][c] + PART_W'($signed(d1_smp_r[j][c*SMP_W+:SMP_W]));
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    d2_part_r <= part;
    d2_cnt_r  <= d1_ofs_r[3];
  end

  // DECIMATOR STAGE 3: integrate and dump
  logic                                              d3_vld_r;
  logic signed [          1:0][SUM_W-1:0]            acc_r;  // open decimated sample
  logic        [          3:0][      1:0][SUM_W-1:0] d3_val_r;  // finished samples, offsets 0 to 3
  logic        [          2:0]                       d3_cnt_r;
  logic signed [DEC_REL_W-1:0]                       rel_r;  // index of the first lane of the group
  logic signed [DEC_REL_W-1:0]                       d3_rel_r;
  logic        [          1:0][SUM_W-1:0]            closed0;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      closed0[c] = acc_r[c] + SUM_W'($signed(d2_part_r[0][c]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d3_vld_r <= 1'b0;
    end else begin
      d3_vld_r <= d2_vld_r && !i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_go) begin
      acc_r <= '0;
      rel_r <= DEC_REL_W'(i_cmd.rel);
    end else if (seek_done) begin
      rel_r <= DEC_REL_W'(grid_r[STATE_W-1:32]);
    end else if (d2_vld_r) begin
      rel_r <= rel_r + DEC_REL_W'(d2_cnt_r);
      for (int c = 0; c < 2; c++) begin
        case (d2_cnt_r)
          3'd0:    acc_r[c] <= closed0[c];
          3'd1:    acc_r[c] <= SUM_W'($signed(d2_part_r[1][c]));
          3'd2:    acc_r[c] <= SUM_W'($signed(d2_part_r[2][c]));
          3'd3:    acc_r[c] <= SUM_W'($signed(d2_part_r[3][c]));
          default: acc_r[c] <= '0;
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < 2; c++) begin
      d3_val_r[0][c] <= closed0[c];
      for (int q = 1; q < 4; q++) begin
        d3_val_r[q][c] <= SUM_W'($signed(d2_part_r[q][c]));
      end
    end
    d3_cnt_r <= d2_cnt_r;
    d3_rel_r <= rel_r;
  end

  // DECIMATOR STAGE 4: requantize and mask
  logic                        d4_vld_r;
  cap_smp_t    [          3:0] d4_smp_r;
  logic        [          3:0] d4_keep_r;
  logic        [          3:0] d4_last_r;
  logic signed [DEC_REL_W-1:0] d4_rel_r;
  logic        [          2:0] d4_cnt_r;

  function automatic logic is_big(input logic signed [SUM_W-1:0] value,
                                  input logic [QUANT_W:0] threshold);
    logic signed [SUM_W-1:0] limit;
    limit = SUM_W'(threshold);
    return value >= limit || value <= -limit;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d4_vld_r <= 1'b0;
    end else begin
      d4_vld_r <= d3_vld_r && !i_flush;
    end
  end

  logic signed [        3:0][DEC_REL_W:0] index;
  logic signed [DEC_REL_W:0]              count_s;

  assign count_s = $signed((DEC_REL_W + 1)'(count_r));

  always_comb begin
    for (int q = 0; q < 4; q++) begin
      index[q] = (DEC_REL_W + 1)'(d3_rel_r) + (DEC_REL_W + 1)'(q);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < 4; q++) begin
      d4_smp_r[q].i_neg <= d3_val_r[q][0][SUM_W-1];
      d4_smp_r[q].i_big <= is_big(d3_val_r[q][0], quant_r);
      d4_smp_r[q].q_neg <= d3_val_r[q][1][SUM_W-1];
      d4_smp_r[q].q_big <= is_big(d3_val_r[q][1], quant_r);
      d4_keep_r[q] <= 3'(q) < d3_cnt_r && !index[q][DEC_REL_W] && index[q] < count_s;
      d4_last_r[q] <= 3'(q) < d3_cnt_r && index[q] == count_s - 1'b1;
    end
    d4_rel_r <= d3_rel_r;
    d4_cnt_r <= d3_cnt_r;
  end

  // PACKING
  // Samples go to slot (index mod 4) of word index / 4. A group touches at most two words, which
  // sit in different parity banks, so both can be written in one cycle.
  cap_smp_t    [          3:0] cur_r;
  cap_smp_t    [          7:0] window;
  logic        [          2:0] pos0;
  logic signed [DEC_REL_W-3:0] cur_word;
  logic                        complete_cur;
  logic                        last_in_cur;
  logic                        last_in_next;
  logic                        write_cur;
  logic                        write_next;

  assign pos0     = {1'b0, d4_rel_r[1:0]};
  assign cur_word = d4_rel_r[DEC_REL_W-1:2];

  always_comb begin
    window       = {16'h0, cur_r};
    last_in_cur  = 1'b0;
    last_in_next = 1'b0;
    complete_cur = pos0 + d4_cnt_r >= 3'd4;
    for (int q = 0; q < 4; q++) begin
      logic [2:0] pos;
      pos = pos0 + 3'(q);
      if (d4_keep_r[q]) begin
        window[pos] = d4_smp_r[q];
        if (d4_last_r[q]) begin
          last_in_cur  = pos < 3'd4;
          last_in_next = pos >= 3'd4;
        end
      end
    end
  end

  assign write_cur   = d4_vld_r && capturing_r && ((cur_word >= 0 && complete_cur) || last_in_cur);
  assign write_next  = d4_vld_r && capturing_r && last_in_next;
  assign last_placed = d4_vld_r && (last_in_cur || last_in_next);

  always_ff @(posedge i_clk) begin
    if (i_go) begin
      cur_r <= '0;
    end else if (d4_vld_r) begin
      cur_r <= complete_cur ? window[7:4] : window[3:0];
    end
  end

  // CAPTURE RAM WRITE
  logic [       1:0]                  wr_en_r;
  logic [       1:0][CAP_BANK_AW-1:0] wr_addr_r;
  logic [       1:0][           15:0] wr_data_r;
  logic                               done_r;
  logic [CAP_AW-1:0]                  cur_index;
  logic [CAP_AW-1:0]                  next_index;

  assign cur_index  = CAP_AW'(cur_word);
  assign next_index = cur_index + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_en_r <= '0;
      done_r  <= 1'b0;
    end else begin
      wr_en_r <= '0;
      if (write_cur) begin
        wr_en_r[cur_index[0]] <= 1'b1;
      end
      if (write_next) begin
        wr_en_r[next_index[0]] <= 1'b1;
      end
      done_r <= last_placed && capturing_r && !i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < 2; b++) begin
      if (cur_index[0] == 1'(b)) begin
        wr_addr_r[b] <= cur_index[CAP_AW-1:1];
        wr_data_r[b] <= window[3:0];
      end else begin
        wr_addr_r[b] <= next_index[CAP_AW-1:1];
        wr_data_r[b] <= window[7:4];
      end
    end
  end

  assign o_done = done_r;

  // The enables are gated by the reset, so no access leaves a bank of 10,240 words before the
  // controlling flops have been reset.
  for (genvar b = 0; b < 2; b++) begin : g_bank
    chb_ram_sp #(
        .DEPTH(CAP_BANK_WORDS),
        .WIDTH(16)
    ) u_bank (
        .i_clk  (i_clk),
        .i_en   (i_rst_n && (wr_en_r[b] || i_rd_en[b])),
        .i_we   (wr_en_r[b]),
        .i_addr (wr_en_r[b] ? wr_addr_r[b] : i_rd_addr[b]),
        .i_wdata(wr_data_r[b]),
        .o_rdata(o_rd_data[b])
    );
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ring_rd.vld && !i_ring_rd_ready |=> o_ring_rd.vld && $stable(
      o_ring_rd.word
  ));

  read_only_written_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_ring_rd.vld
  ) |-> widx_earlier(
      o_ring_rd.word, i_wr_word
  ));

  reads_four_cycles_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ring_rd.vld && i_ring_rd_ready |=> !o_ring_rd.vld [* 3]);

  word_done_before_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ring_rsp.vld && capturing_r |-> !grp_act_r || grp_r == $clog2(
      GROUPS
  )'(GROUPS - 1));

  no_read_during_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wr_en_r & i_rd_en) == '0);

  seek_ends_near_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seek_done |-> $signed(
      grid_r[STATE_W-1:32]
  ) >= -(REL_W'(16)));

  capture_within_ram :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_cur || write_next |-> cur_word < (DEC_REL_W - 2)'(CAP_WORDS));
`endif

endmodule
