// Carrier wipe-off, tap replicas, split lane sums and the accumulator recurrence of the correlator.
module chb_corr_acc
  import chb_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // mix stage
    input  logic       [     LANES-1:0][2:0] i_mix_sector,
    input  ring_word_t                       i_mix_data,
    // tap stage
    input  logic                             i_tap_vld,
    input  code_taps_t                       i_tap_taps,
    input  logic       [     LANES-1:0]      i_tap_mask_dump,   // lanes of the closing integration
    input  logic       [     LANES-1:0]      i_tap_mask_next,   // lanes of the open integration
    // read stage, one before the accumulate stage
    input  logic                             i_read_first,
    input  logic                             i_read_dump_keep,  // dump adds to the stored sums
    input  logic                             i_read_next_keep,  // open sums add to the stored sums
    // accumulate stage
    input  logic                             i_acc_vld,
    input  acc_t       [2*NUM_TAPS-1:0]      i_ctx_acc,
    // one stage after the accumulate stage
    output acc_t       [2*NUM_TAPS-1:0]      o_wb_acc,
    // two stages after the accumulate stage
    output acc_t       [2*NUM_TAPS-1:0]      o_dump_acc
);

  localparam int MIX_W = 7;  // wiped-off sample, at most 32 in magnitude
  localparam int SUM1_W = MIX_W + 1;
  localparam int SUM3_W = MIX_W + 3;
  localparam int SUM4_W = MIX_W + 4;
  localparam int NUM_SUMS = 2 * NUM_TAPS;  // tap and component
  localparam int SIDES = 2;  // closing and open integration
  localparam int HALF_W = ACC_W / 2;

  typedef logic [HALF_W-1:0] acc_half_t;

  // MIX STAGE
  logic signed [LANES-1:0][MIX_W-1:0] wipe_i_r;
  logic signed [LANES-1:0][MIX_W-1:0] wipe_q_r;

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < LANES; n++) begin
      logic signed [MIX_W-1:0] smp_i;
      logic signed [MIX_W-1:0] smp_q;
      logic signed [MIX_W-1:0] cos_level;
      logic signed [MIX_W-1:0] sin_level;
      smp_i = MIX_W'($signed(i_mix_data[2*SMP_W*n+:SMP_W]));
      smp_q = MIX_W'($signed(i_mix_data[2*SMP_W*n+SMP_W+:SMP_W]));
      cos_level = MIX_W'(carr_cos(i_mix_sector[n]));
      sin_level = MIX_W'(carr_sin(i_mix_sector[n]));
      wipe_i_r[n] <= smp_i * cos_level + smp_q * sin_level;
      wipe_q_r[n] <= smp_q * cos_level - smp_i * sin_level;
    end
  end

  // TAP STAGE
  // Sum index 2*tap + component, as in the dump record.
  logic signed [SUM1_W-1:0] sum1_r[SIDES][NUM_SUMS][LANES/2];

  always_ff @(posedge i_clk) begin
    for (int side = 0; side < SIDES; side++) begin
      for (int tap = 0; tap < NUM_TAPS; tap++) begin
        for (int comp = 0; comp < 2; comp++) begin
          for (int pair = 0; pair < LANES / 2; pair++) begin
            logic signed [MIX_W-1:0] term[2];
            for (int half = 0; half < 2; half++) begin
              int   n;
              logic in_side;
              n = 2 * pair + half;
              term[half] = comp == 1 ? wipe_q_r[n] : wipe_i_r[n];
              if (i_tap_taps[n][tap]) begin
                term[half] = -term[half];
              end
              in_side = side == 0 ? i_tap_mask_dump[n] : i_tap_mask_next[n];
              if (!in_side) begin
                term[half] = '0;
              end
            end
            sum1_r[side][2*tap+comp][pair] <= SUM1_W'(term[0]) + SUM1_W'(term[1]);
          end
        end
      end
    end
  end

  // ADDER TREE
  logic signed [SUM3_W-1:0] sum3_r[SIDES][NUM_SUMS] [2];
  logic signed [SUM4_W-1:0] sum4_r[SIDES][NUM_SUMS];

  always_ff @(posedge i_clk) begin
    for (int side = 0; side < SIDES; side++) begin
      for (int sum = 0; sum < NUM_SUMS; sum++) begin
        for (int half = 0; half < 2; half++) begin
          sum3_r[side][sum][half] <=
              (SUM3_W'(sum1_r[side][sum][4*half]) + SUM3_W'(sum1_r[side][sum][4*half+1])) +
              (SUM3_W'(sum1_r[side][sum][4*half+2]) + SUM3_W'(sum1_r[side][sum][4*half+3]));
        end
        sum4_r[side][sum] <= SUM4_W'(sum3_r[side][sum][0]) + SUM4_W'(sum3_r[side][sum][1]);
      end
    end
  end

  // READ STAGE
  // The choice between the running sums, the stored sums and zero is decoded a stage early, so
  // the accumulate stage sees one AND-OR in front of its adders. Each sum has its own copy of
  // the choice flags to keep their fan-out small.
  logic [NUM_SUMS-1:0] dump_run_r;
  logic [NUM_SUMS-1:0] dump_ctx_r;
  logic [NUM_SUMS-1:0] next_run_r;
  logic [NUM_SUMS-1:0] next_ctx_r;

  always_ff @(posedge i_clk) begin
    dump_run_r <= {NUM_SUMS{!i_read_first && i_read_dump_keep}};
    dump_ctx_r <= {NUM_SUMS{i_read_first && i_read_dump_keep}};
    next_run_r <= {NUM_SUMS{!i_read_first && i_read_next_keep}};
    next_ctx_r <= {NUM_SUMS{i_read_first && i_read_next_keep}};
  end

  // ACCUMULATE STAGE
  // The 32-bit recurrence is split into halves a cycle apart, so no full-width add with its
  // choice in front sits in one cycle. The low half adds the block sum here, and the upper half
  // takes the carry and the sign of the block sum in the next stage, where the upper half of
  // the previous block has just been written.
  acc_half_t [NUM_SUMS-1:0] acc_low_r;
  acc_half_t [NUM_SUMS-1:0] dump_low_r;
  logic      [NUM_SUMS-1:0] dump_carry_r;
  logic      [NUM_SUMS-1:0] next_carry_r;
  logic      [NUM_SUMS-1:0] dump_neg_r;
  logic      [NUM_SUMS-1:0] next_neg_r;
  acc_half_t [NUM_SUMS-1:0] ctx_high_r;
  logic      [NUM_SUMS-1:0] dump_run_high_r;
  logic      [NUM_SUMS-1:0] dump_ctx_high_r;
  logic      [NUM_SUMS-1:0] next_run_high_r;
  logic      [NUM_SUMS-1:0] next_ctx_high_r;
  logic                     high_vld_r;

  always_ff @(posedge i_clk) begin
    for (int sum = 0; sum < NUM_SUMS; sum++) begin
      acc_half_t            dump_base;
      acc_half_t            next_base;
      acc_half_t            dump_term;
      acc_half_t            next_term;
      logic      [HALF_W:0] dump_low;
      logic      [HALF_W:0] next_low;
      dump_base = (acc_half_t'({HALF_W{dump_run_r[sum]}}) & acc_low_r[sum]) |
          (acc_half_t'({HALF_W{dump_ctx_r[sum]}}) & acc_half_t'(i_ctx_acc[sum][HALF_W-1:0]));
      next_base = (acc_half_t'({HALF_W{next_run_r[sum]}}) & acc_low_r[sum]) |
          (acc_half_t'({HALF_W{next_ctx_r[sum]}}) & acc_half_t'(i_ctx_acc[sum][HALF_W-1:0]));
      dump_term = {{(HALF_W - SUM4_W) {sum4_r[0][sum][SUM4_W-1]}}, sum4_r[0][sum]};
      next_term = {{(HALF_W - SUM4_W) {sum4_r[1][sum][SUM4_W-1]}}, sum4_r[1][sum]};
      dump_low = {1'b0, dump_base} + {1'b0, dump_term};
      next_low = {1'b0, next_base} + {1'b0, next_term};
      dump_low_r[sum]   <= dump_low[HALF_W-1:0];
      dump_carry_r[sum] <= dump_low[HALF_W];
      next_carry_r[sum] <= next_low[HALF_W];
      dump_neg_r[sum]   <= sum4_r[0][sum][SUM4_W-1];
      next_neg_r[sum]   <= sum4_r[1][sum][SUM4_W-1];
      ctx_high_r[sum]   <= acc_half_t'(i_ctx_acc[sum][ACC_W-1:HALF_W]);
      if (!i_rst_n) begin
        acc_low_r[sum] <= '0;
      end else if (i_acc_vld) begin
        acc_low_r[sum] <= next_low[HALF_W-1:0];
      end
    end
    dump_run_high_r <= dump_run_r;
    dump_ctx_high_r <= dump_ctx_r;
    next_run_high_r <= next_run_r;
    next_ctx_high_r <= next_ctx_r;
  end

  // UPPER HALF STAGE
  acc_half_t [NUM_SUMS-1:0] acc_high_r;
  acc_half_t [NUM_SUMS-1:0] dump_high;
  acc_half_t [NUM_SUMS-1:0] next_high;

  always_comb begin
    for (int sum = 0; sum < NUM_SUMS; sum++) begin
      acc_half_t dump_base;
      acc_half_t next_base;
      dump_base = (acc_half_t'({HALF_W{dump_run_high_r[sum]}}) & acc_high_r[sum]) |
          (acc_half_t'({HALF_W{dump_ctx_high_r[sum]}}) & ctx_high_r[sum]);
      next_base = (acc_half_t'({HALF_W{next_run_high_r[sum]}}) & acc_high_r[sum]) |
          (acc_half_t'({HALF_W{next_ctx_high_r[sum]}}) & ctx_high_r[sum]);
      dump_high[sum] = dump_base + {HALF_W{dump_neg_r[sum]}} + acc_half_t'(dump_carry_r[sum]);
      next_high[sum] = next_base + {HALF_W{next_neg_r[sum]}} + acc_half_t'(next_carry_r[sum]);
      o_wb_acc[sum] = {next_high[sum], acc_low_r[sum]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      high_vld_r <= 1'b0;
      acc_high_r <= '0;
    end else begin
      high_vld_r <= i_acc_vld;
      if (high_vld_r) begin
        acc_high_r <= next_high;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int sum = 0; sum < NUM_SUMS; sum++) begin
      o_dump_acc[sum] <= {dump_high[sum], dump_low_r[sum]};
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // A lane belongs to one integration only.
  sides_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tap_vld |-> (i_tap_mask_dump & i_tap_mask_next) == '0);

  // Full-width reference of the split recurrence
  acc_t [NUM_SUMS-1:0] ref_acc_r;
  acc_t [NUM_SUMS-1:0] ref_wb_r;
  acc_t [NUM_SUMS-1:0] ref_dump_r;
  acc_t [NUM_SUMS-1:0] ref_dump_out_r;
  logic                dump_vld_r;

  always_ff @(posedge i_clk) begin
    for (int sum = 0; sum < NUM_SUMS; sum++) begin
      acc_t dump_base;
      acc_t next_base;
      dump_base = (acc_t'({ACC_W{dump_run_r[sum]}}) & ref_acc_r[sum]) |
          (acc_t'({ACC_W{dump_ctx_r[sum]}}) & i_ctx_acc[sum]);
      next_base = (acc_t'({ACC_W{next_run_r[sum]}}) & ref_acc_r[sum]) |
          (acc_t'({ACC_W{next_ctx_r[sum]}}) & i_ctx_acc[sum]);
      ref_wb_r[sum]   <= next_base + ACC_W'(sum4_r[1][sum]);
      ref_dump_r[sum] <= dump_base + ACC_W'(sum4_r[0][sum]);
      if (!i_rst_n) begin
        ref_acc_r[sum] <= '0;
      end else if (i_acc_vld) begin
        ref_acc_r[sum] <= next_base + ACC_W'(sum4_r[1][sum]);
      end
    end
    ref_dump_out_r <= ref_dump_r;
    dump_vld_r     <= !i_rst_n ? 1'b0 : high_vld_r;
  end

  // A four-state simulator can carry unknown sums through blocks whose results are never used,
  // so only known reference values are compared.
  split_write_back_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) high_vld_r && !$isunknown(
      ref_wb_r
  ) |-> o_wb_acc == ref_wb_r);

  split_dump_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dump_vld_r && !$isunknown(
      ref_dump_out_r
  ) |-> o_dump_acc == ref_dump_out_r);
`endif

endmodule
