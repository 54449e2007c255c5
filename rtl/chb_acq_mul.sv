// Serial multiplier of the acquisition sequencer, one 16x16 partial product a cycle.
module chb_acq_mul #(
    parameter  int A_W    = 48,
    parameter  int B_W    = 32,
    localparam int P_W    = A_W + B_W,
    localparam int DIGIT  = 16,
    localparam int A_DIG  = (A_W + DIGIT - 1) / DIGIT,
    localparam int B_DIG  = (B_W + DIGIT - 1) / DIGIT,
    localparam int COLS   = A_DIG + B_DIG,
    localparam int COL_W  = DIGIT + 3,
    localparam int STEPS  = A_DIG * B_DIG,
    localparam int STEP_W = $clog2(STEPS + COLS + 2)
) (
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_go,
    input  logic [A_W-1:0] i_a,
    input  logic [B_W-1:0] i_b,
    output logic           o_busy,
    output logic           o_done,
    output logic [P_W-1:0] o_prod
);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_MULT,
    ST_CARRY
  } state_e;

  state_e                              state_r;
  logic   [     STEP_W-1:0]            step_r;
  logic   [A_DIG*DIGIT-1:0]            a_r;
  logic   [B_DIG*DIGIT-1:0]            b_r;
  logic   [       COLS-1:0][COL_W-1:0] col_r;

  // PARTIAL PRODUCT
  // The product of step s lands in the columns two cycles later. The operands rotate by a digit
  // so that the multiplier always takes their lowest digits, with no select in front of it. The
  // product is formed as two halves split at the low byte of b and joined a cycle later,
  // because the whole 16x16 product did not fit one cycle.
  localparam int HALF_W = DIGIT / 2;

  logic                     half_vld_r;
  logic [ DIGIT+HALF_W-1:0] half_low_r;
  logic [ DIGIT+HALF_W-1:0] half_high_r;
  logic [ $clog2(COLS)-1:0] half_col_r;
  logic                     pp_vld_r;
  logic [      2*DIGIT-1:0] pp_r;
  logic [ $clog2(COLS)-1:0] pp_col_r;
  logic [$clog2(A_DIG)-1:0] a_pos_r;  // digit of a at the bottom of a_r
  logic [ $clog2(COLS)-1:0] digit_col_r;  // a_pos_r plus the digit of b

  always_ff @(posedge i_clk) begin
    half_low_r  <= a_r[DIGIT-1:0] * b_r[HALF_W-1:0];
    half_high_r <= a_r[DIGIT-1:0] * b_r[DIGIT-1:HALF_W];
    half_col_r  <= digit_col_r;
    pp_r        <= ((2 * DIGIT)'(half_high_r) << HALF_W) + (2 * DIGIT)'(half_low_r);
    pp_col_r    <= half_col_r;
  end

  // CONTROL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= ST_IDLE;
      step_r     <= '0;
      half_vld_r <= 1'b0;
      pp_vld_r   <= 1'b0;
      o_done     <= 1'b0;
    end else begin
      o_done     <= 1'b0;
      half_vld_r <= state_r == ST_MULT;
      pp_vld_r   <= half_vld_r;
      case (state_r)
        ST_IDLE: begin
          if (i_go) begin
            state_r <= ST_MULT;
            step_r  <= '0;
          end
        end
        ST_MULT: begin
          step_r <= step_r + 1'b1;
          if (step_r == STEP_W'(STEPS - 1)) begin
            state_r <= ST_CARRY;
            step_r  <= '0;
          end
        end
        ST_CARRY: begin
          // The first two cycles here still add the last partial products.
          step_r <= step_r + 1'b1;
          if (step_r == STEP_W'(COLS + 1)) begin
            state_r <= ST_IDLE;
            o_done  <= 1'b1;
          end
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_go) begin
      a_r         <= (A_DIG * DIGIT)'(i_a);
      b_r         <= (B_DIG * DIGIT)'(i_b);
      a_pos_r     <= '0;
      digit_col_r <= '0;
    end else if (state_r == ST_MULT) begin
      a_r <= {a_r[DIGIT-1:0], a_r[A_DIG*DIGIT-1:DIGIT]};
      if (a_pos_r == $clog2(A_DIG)'(A_DIG - 1)) begin
        b_r         <= {b_r[DIGIT-1:0], b_r[B_DIG*DIGIT-1:DIGIT]};
        a_pos_r     <= '0;
        digit_col_r <= digit_col_r - $clog2(COLS)'(A_DIG - 2);
      end else begin
        a_pos_r     <= a_pos_r + 1'b1;
        digit_col_r <= digit_col_r + 1'b1;
      end
    end
  end

  // COLUMNS
  // A multiply step adds the low and high halves into two columns. A carry step moves the carry
  // of one column into the next, lowest first.
  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_go) begin
      col_r <= '0;
    end else if (pp_vld_r) begin
      for (int c = 0; c < COLS; c++) begin
        if (pp_col_r == $clog2(COLS)'(c)) begin
          col_r[c] <= col_r[c] + COL_W'(pp_r[DIGIT-1:0]);
        end else if (c > 0 && pp_col_r == $clog2(COLS)'(c - 1)) begin
          col_r[c] <= col_r[c] + COL_W'(pp_r[2*DIGIT-1:DIGIT]);
        end
      end
    end else if (state_r == ST_CARRY) begin
      for (int c = 0; c < COLS - 1; c++) begin
        if (step_r == STEP_W'(c + 2)) begin
          col_r[c]   <= {3'b000, col_r[c][DIGIT-1:0]};
          col_r[c+1] <= col_r[c+1] + COL_W'(col_r[c][COL_W-1:DIGIT]);
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < COLS; c++) begin
      o_prod[c*DIGIT+:DIGIT] = col_r[c][DIGIT-1:0];
    end
  end

  assign o_busy = state_r != ST_IDLE;

  // ASSERTIONS
`ifndef SYNTHESIS
  go_only_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_go |-> state_r == ST_IDLE);

  top_column_without_carry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> col_r[COLS-1][COL_W-1:DIGIT] == '0);
`endif

endmodule
