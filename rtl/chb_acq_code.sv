// Code row: replica of one code period at 4B samples, four samples summed into each bin.
module chb_acq_code
  import chb_pkg::*;
  import chb_code_pkg::*;
  import chb_acq_pkg::*;
  import chb_acq_core_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_flush,
    input  logic                    i_go,
    input  acq_code_t               i_code,
    input  logic                    i_fold_idle,
    output logic                    o_start,
    output bin_t                    o_bin,
    output logic                    o_idle,
    // code RAM reads of a memory code
    output logic                    o_cram_vld,
    output logic      [CRAM_AW-1:0] o_cram_addr,
    input  logic                    i_cram_ready,
    input  logic                    i_cram_rvld,
    input  logic      [       31:0] i_cram_rdata
);

  localparam int POS_W = CODE_INT_W + 2;  // chip position within a chip, in 1/(4B) steps

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_WAIT,
    ST_RUN
  } state_e;

  state_e                 state_r;
  acq_code_t              code_r;
  logic      [       3:0] shift;  // log2(4B)
  logic      [FFT_AW-1:0] bin_r;
  logic      [FFT_AW-1:0] bin_last_r;

  assign shift = 4'd12 + 4'(code_r.size);

  // CHIP SOURCE
  // Four chips are on hand from the chip of the bin's first sample. Because L <= 4B, four samples
  // span at most four chips and the next bin starts at most four chips on. The LFSR states are
  // kept for the first chip only, and G1's reloads for the next four steps are registered a bin
  // ahead.
  localparam int STEPS = MAX_ADVANCE;

  logic [LFSR_W-1:0] g1_r;
  logic [LFSR_W-1:0] g2_r;
  logic [CODE_INT_W-1:0] g1_left_r;  // chips to G1's next short reload
  logic [STEPS-1:0] g1_reload_r;  // G1 reloads after step i
  logic [LFSR_W-1:0] g1_state[STEPS+1];
  logic [LFSR_W-1:0] g2_state[STEPS+1];
  logic [3:0][CODE_INT_W-1:0] short_less;
  logic [2*STEPS-1:0] g1_ahead;
  logic [31:0] word_cur_r;
  logic [31:0] word_next_r;
  logic cur_vld_r;
  logic next_vld_r;
  logic [4:0] chip_pos_r;  // chip index mod 32 of a memory code
  logic [63:0] words;  // memory-code chips from the current word on
  logic [STEPS-1:0] chips;
  logic chips_ready;

  assign words       = {word_next_r, word_cur_r};
  assign g1_state[0] = g1_r;
  assign g2_state[0] = g2_r;

  for (genvar i = 0; i < STEPS; i++) begin : g_step
    logic gold;

    assign g1_state[i+1] = g1_reload_r[i] ? code_r.init1 : lfsr_step(g1_state[i], code_r.fb1);
    assign g2_state[i+1] = lfsr_step(g2_state[i], code_r.fb2);
    assign gold = parity14(g1_state[i] & code_r.out1) ^ parity14(g2_state[i] & code_r.out2);
    assign chips[i] = code_r.mode ? words[6'(chip_pos_r)+6'(i)] : gold;
  end

  for (genvar d = 0; d < 4; d++) begin : g_short_less
    assign short_less[d] = code_r.short_cycle - CODE_INT_W'(d);
  end

  // The row is one period, so no period end lies within reach of a chip that is used.
  assign g1_ahead    = g1_reloads('1, g1_left_r, code_r.short_cycle);
  assign chips_ready = !code_r.mode || (cur_vld_r && next_vld_r);

  // SAMPLE POSITIONS
  // rem_r is the position of the bin's first sample inside its chip, u * L mod 4B.
  logic [POS_W-1:0]          rem_r;
  logic [POS_W-1:0]          len1;
  logic [  POS_W:0]          pos_mask;
  logic [      3:0][POS_W:0] lane_pos;
  logic [      3:0][    1:0] lane_chip;  // chips on from the bin's first
  logic [      3:0]          lane_boc;  // second half of its chip
  logic [  POS_W:0]          rem_step;
  logic [ADV_W-1:0]          advance;
  logic                      produce;

  assign len1     = POS_W'(code_r.len);
  assign pos_mask = ((POS_W + 1)'(1) << shift) - 1'b1;

  always_comb begin
    for (int j = 0; j < 4; j++) begin
      lane_pos[j]  = (POS_W + 1)'(rem_r) + (POS_W + 1)'(len1) * (POS_W + 1)'(j);
      lane_chip[j] = 2'(lane_pos[j] >> shift);
      lane_boc[j]  = lane_pos[j][5'(shift)-5'd1];
    end
    rem_step = (POS_W + 1)'(rem_r) + ((POS_W + 1)'(len1) << 2);
  end

  assign advance = ADV_W'(rem_step >> shift);
  assign produce = state_r == ST_RUN && chips_ready;

  // The step reads below are clamped to the last chip on hand. Without the clamp an advance past
  // STEPS reads beyond the arrays, which the netlist may fill with any value, and the layout's
  // equivalence check then finds no proof.
  logic [ADV_W-1:0] step_count;
  assign step_count = advance > ADV_W'(STEPS) ? ADV_W'(STEPS) : advance;

  // STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r <= ST_IDLE;
    end else begin
      case (state_r)
        ST_IDLE: state_r <= i_go ? ST_WAIT : ST_IDLE;
        ST_WAIT: state_r <= i_fold_idle ? ST_RUN : ST_WAIT;
        ST_RUN: begin
          if (produce && bin_r == bin_last_r) begin
            state_r <= ST_IDLE;
          end
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  assign o_start = state_r == ST_WAIT && i_fold_idle && !i_flush;
  assign o_idle  = state_r == ST_IDLE;

  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_go) begin
      code_r      <= i_code;
      bin_r       <= '0;
      bin_last_r  <= FFT_AW'((1 << (10 + 32'(i_code.size))) - 1);
      rem_r       <= '0;
      chip_pos_r  <= '0;
      g1_r        <= i_code.init1;
      g2_r        <= i_code.init2;
      g1_left_r   <= i_code.short_cycle;
      g1_reload_r <= STEPS'(g1_reloads('1, i_code.short_cycle, i_code.short_cycle));
    end else if (produce) begin
      bin_r       <= bin_r + 1'b1;
      rem_r       <= POS_W'(rem_step & pos_mask);
      chip_pos_r  <= chip_pos_r + 5'(advance);
      g1_r        <= g1_state[step_count];
      g2_r        <= g2_state[step_count];
      g1_left_r   <= g1_left_next(g1_left_r, advance, 1'b0, 2'd0, code_r.short_cycle, short_less);
      g1_reload_r <= g1_ahead[step_count+:STEPS];
    end
  end

  // MEMORY WORDS
  // Two words are kept, the one holding the current chip and the next; one read is in flight at
  // most, and 32 chips last at least 8 bins. A bin that finds the next word missing waits.
  logic               consume;
  logic               pend_r;
  logic               req_r;
  logic [CRAM_AW-1:0] addr_r;

  assign consume = produce && 6'(chip_pos_r) + 6'(advance) >= 6'd32 && code_r.mode;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || (state_r == ST_IDLE && i_go)) begin
      cur_vld_r  <= 1'b0;
      next_vld_r <= 1'b0;
      pend_r     <= 1'b0;
      req_r      <= 1'b0;
    end else begin
      if (req_r && i_cram_ready) begin
        req_r  <= 1'b0;
        pend_r <= 1'b1;
      end else if (!req_r && !pend_r && code_r.mode && state_r != ST_IDLE
                   && !(cur_vld_r && next_vld_r)) begin
        req_r <= 1'b1;
      end
      if (consume) begin
        cur_vld_r  <= next_vld_r;
        next_vld_r <= 1'b0;
      end
      if (i_cram_rvld && pend_r) begin
        pend_r <= 1'b0;
        if (consume || cur_vld_r) begin
          next_vld_r <= 1'b1;
        end else begin
          cur_vld_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_go) begin
      addr_r <= i_code.mem_base;
    end else if (req_r && i_cram_ready) begin
      addr_r <= addr_r + 1'b1;
    end
    if (consume) begin
      word_cur_r <= word_next_r;
    end
    if (i_cram_rvld && pend_r) begin
      if (consume || cur_vld_r) begin
        word_next_r <= i_cram_rdata;
      end else begin
        word_cur_r <= i_cram_rdata;
      end
    end
  end

  assign o_cram_vld = req_r;

  // Start values are taken from the request directly
  logic unused_code;
  assign unused_code = ^{code_r.init2, code_r.mem_base};
  assign o_cram_addr = addr_r;

  // BIN
  bin_t       bin_out_r;
  logic [3:0] lane_bit;

  always_comb begin
    for (int j = 0; j < 4; j++) begin
      lane_bit[j] = chips[lane_chip[j]] ^ (code_r.boc_en && lane_boc[j]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bin_out_r.vld <= 1'b0;
    end else begin
      bin_out_r.vld <= produce && !i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    bin_out_r.bin     <= bin_r;
    bin_out_r.first   <= 1'b1;
    bin_out_r.last    <= 1'b1;
    bin_out_r.row_end <= bin_r == bin_last_r;
    bin_out_r.re      <= BIN_W'(4) - BIN_W'(2 * $countones(lane_bit));
    bin_out_r.im      <= '0;
  end

  assign o_bin = bin_out_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_cram_vld && !i_cram_ready |=> o_cram_vld && $stable(
      o_cram_addr
  ));

  one_read_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(pend_r && req_r));

  at_most_four_chips_a_bin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      produce |-> (rem_step >> shift) <= (POS_W + 1)'(STEPS) &&
      (lane_pos[3] >> shift) < (POS_W + 1)'(STEPS));

  words_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) consume |-> next_vld_r);
`endif

endmodule
