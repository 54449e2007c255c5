// Peak, second peak and sum of the final cells of a search or of one dwell.
module chb_det_peak
  import chb_acq_pkg::*;
  import chb_det_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,  // start of a search or a dwell, or an abort: drops the cells inside
    input logic [FFT_SIZE_W-1:0] i_size,
    input logic [FFT_AW-1:0] i_excl,
    input cell_pos_t i_pos,
    input logic [CELL_W-1:0] i_cell,
    output peak_t o_peak,
    output peak_t o_second,
    output logic [MEAN_W-1:0] o_sum,  // settled two cycles after the last cell
    output logic o_busy
);

  // The rule of a cell depends on the outcome of the cell before it. Stage A compares each cell
  // with the peaks as they stood two cells earlier and with the cell before it, and stage B picks
  // the comparison that holds after the previous decision, so no wide compare follows a decision.
  localparam int HIGH_W = CELL_W - SUM_LO_W;

  typedef struct packed {
    logic high_gt;
    logic high_eq;
    logic low_gt;
  } cmp_t;

  typedef enum logic [1:0] {
    KIND_NONE      = 2'd0,
    KIND_PEAK_FAR  = 2'd1,  // became the peak, the old peak became the second
    KIND_PEAK_NEAR = 2'd2,  // became the peak within the exclusion
    KIND_SECOND    = 2'd3
  } kind_e;

  function automatic cmp_t compare(input logic [CELL_W-1:0] a, input logic [CELL_W-1:0] b);
    compare.high_gt = a[CELL_W-1:SUM_LO_W] > b[CELL_W-1:SUM_LO_W];
    compare.high_eq = a[CELL_W-1:SUM_LO_W] == b[CELL_W-1:SUM_LO_W];
    compare.low_gt  = a[SUM_LO_W-1:0] > b[SUM_LO_W-1:0];
  endfunction

  function automatic logic greater(input cmp_t c);
    return c.high_gt || (c.high_eq && c.low_gt);
  endfunction

  // Both ways round must exceed X.
  function automatic logic far(input logic [FFT_AW-1:0] a, input logic [FFT_AW-1:0] b,
                               input logic [FFT_AW-1:0] size_mask, input logic [FFT_AW-1:0] excl);
    return ((a - b) & size_mask) > excl && ((b - a) & size_mask) > excl;
  endfunction

  logic [FFT_AW-1:0] mask;
  assign mask = FFT_AW'((1 << (10 + 32'(i_size))) - 1);

  // STAGE A
  cell_pos_t a_r;
  logic [CELL_W-1:0] a_cell_r;
  peak_t peak_r;
  peak_t second_r;

  always_ff @(posedge i_clk) begin
    a_r      <= i_pos;
    a_cell_r <= i_cell;
    if (!i_rst_n || i_clear) a_r.vld <= 1'b0;
  end

  // STAGE B
  cell_pos_t b_r;
  logic [CELL_W-1:0] b_cell_r;
  cmp_t b_old_r;
  cmp_t b_second_r;
  cmp_t b_prev_r;
  logic b_far_old_r;
  logic b_far_prev_r;

  always_ff @(posedge i_clk) begin
    b_r          <= a_r;
    b_cell_r     <= a_cell_r;
    b_old_r      <= compare(a_cell_r, peak_r.value);
    b_second_r   <= compare(a_cell_r, second_r.value);
    b_prev_r     <= compare(a_cell_r, b_cell_r);
    b_far_old_r  <= far(a_r.bin, peak_r.bin, mask, i_excl);
    b_far_prev_r <= far(a_r.bin, b_r.bin, mask, i_excl);
    if (!i_rst_n || i_clear) b_r.vld <= 1'b0;
  end

  // DECISION
  kind_e kind_r;
  logic  over_peak;
  logic  is_far;
  logic  over_second;
  kind_e kind;

  always_comb begin
    if (kind_r == KIND_PEAK_FAR || kind_r == KIND_PEAK_NEAR) begin
      over_peak = greater(b_prev_r);
      is_far    = b_far_prev_r;
    end else begin
      over_peak = greater(b_old_r);
      is_far    = b_far_old_r;
    end
    case (kind_r)
      KIND_PEAK_FAR: over_second = greater(b_old_r);
      KIND_SECOND:   over_second = greater(b_prev_r);
      default:       over_second = greater(b_second_r);
    endcase
    if (!b_r.vld) kind = KIND_NONE;
    else if (over_peak) kind = is_far ? KIND_PEAK_FAR : KIND_PEAK_NEAR;
    else if (over_second && is_far) kind = KIND_SECOND;
    else kind = KIND_NONE;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      kind_r   <= KIND_NONE;
      peak_r   <= '0;
      second_r <= '0;
    end else begin
      kind_r <= kind;
      if (kind == KIND_PEAK_FAR || kind == KIND_PEAK_NEAR) begin
        peak_r <= '{value: b_cell_r, bin: b_r.bin, dopp: b_r.tag.dopp, phase: b_r.tag.phase};
      end
      if (kind == KIND_PEAK_FAR) begin
        second_r <= peak_r;
      end else if (kind == KIND_SECOND) begin
        second_r <= '{value: b_cell_r, bin: b_r.bin, dopp: b_r.tag.dopp, phase: b_r.tag.phase};
      end
    end
  end

  // SUM OF EVERY CELL
  // Three short accumulators, each taking the carry of the one below a cycle later.
  localparam int TOP_W = MEAN_W - CELL_W;
  logic [SUM_LO_W-1:0] sum_low_r;
  logic [HIGH_W-1:0] sum_high_r;
  logic [TOP_W-1:0] sum_top_r;
  logic carry_low_r;
  logic carry_high_r;
  logic [SUM_LO_W:0] low_next;
  logic [HIGH_W:0] high_next;

  assign low_next = (SUM_LO_W + 1)'(sum_low_r) + (a_r.vld ? (SUM_LO_W + 1)'(a_cell_r[SUM_LO_W-1:0]) : '0);
  assign high_next = (HIGH_W + 1)'(sum_high_r) + (HIGH_W + 1)'(carry_low_r)
      + (a_r.vld ? (HIGH_W + 1)'(a_cell_r[CELL_W-1:SUM_LO_W]) : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      sum_low_r    <= '0;
      sum_high_r   <= '0;
      sum_top_r    <= '0;
      carry_low_r  <= 1'b0;
      carry_high_r <= 1'b0;
    end else begin
      {carry_low_r, sum_low_r}   <= low_next;
      {carry_high_r, sum_high_r} <= high_next;
      sum_top_r                  <= sum_top_r + TOP_W'(carry_high_r);
    end
  end

  assign o_peak   = peak_r;
  assign o_second = second_r;
  assign o_sum    = {sum_top_r, sum_high_r, sum_low_r};
  assign o_busy   = a_r.vld || b_r.vld || carry_low_r || carry_high_r;

  logic unused_peak;
  assign unused_peak = ^{b_r.sop, b_r.eop, b_r.tag.dwell, b_r.tag.blk_first, b_r.tag.blk_last,
                         b_r.tag.search_last};

  // ASSERTIONS
`ifndef SYNTHESIS
  peak_above_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) peak_r.value >= second_r.value);

  sum_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) carry_high_r |-> !(&sum_top_r));
`endif

endmodule
