// Pipelined signed multiplier of the vector sweep and prediction.
module chb_loop_vec_mul
  import chb_loop_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_vld,
    input  logic signed [  MUL_W-1:0] i_a,
    input  logic signed [  MUL_W-1:0] i_b,
    output logic                      o_vld,
    output logic signed [MUL_P_W-1:0] o_p
);

  // The operands are cut into digits of at most 17 by 9 bits, because a whole 16x16 product did
  // not fit one cycle elsewhere in the engine. The upper digit of each operand is signed.
  localparam int A_LOW_W = 17;
  localparam int B_DIGITS = 4;
  localparam int B_LSB[B_DIGITS] = '{0, 9, 17, 25};
  localparam int PART_W = A_LOW_W + 9 + 2;
  localparam int PAIR_W = PART_W + 9;
  localparam int ROW_W = MUL_W + A_LOW_W + 2;

  logic [MUL_LAT:1] vld_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) vld_r <= '0;
    else vld_r <= {vld_r[MUL_LAT-1:1], i_vld};
  end

  // STAGE 1: OPERANDS
  logic signed [MUL_W-1:0] a_r;
  logic signed [MUL_W-1:0] b_r;

  always_ff @(posedge i_clk) begin
    a_r <= i_a;
    b_r <= i_b;
  end

  // STAGE 2: DIGIT PRODUCTS
  logic signed [A_LOW_W:0] a_digit[2];
  logic signed [9:0] b_digit[B_DIGITS];
  logic signed [PART_W-1:0] part_r[2][B_DIGITS];

  always_comb begin
    a_digit[0] = $signed({1'b0, a_r[A_LOW_W-1:0]});
    a_digit[1] = (A_LOW_W + 1)'($signed(a_r[MUL_W-1:A_LOW_W]));
    b_digit[0] = $signed({1'b0, b_r[8:0]});
    b_digit[1] = $signed({2'b00, b_r[16:9]});
    b_digit[2] = $signed({2'b00, b_r[24:17]});
    b_digit[3] = 10'($signed(b_r[MUL_W-1:25]));
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < B_DIGITS; j++) part_r[i][j] <= PART_W'(a_digit[i]) * PART_W'(b_digit[j]);
    end
  end

  // STAGE 3: PAIRS OF DIGITS
  logic signed [PAIR_W-1:0] pair_r[2][2];

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < 2; i++) begin
      pair_r[i][0] <= PAIR_W'(part_r[i][0]) + (PAIR_W'(part_r[i][1]) <<< B_LSB[1]);
      pair_r[i][1] <= PAIR_W'(part_r[i][2]) + (PAIR_W'(part_r[i][3]) <<< (B_LSB[3] - B_LSB[2]));
    end
  end

  // STAGE 4: ROWS
  logic signed [ROW_W-1:0] row_r[2];

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < 2; i++) begin
      row_r[i] <= ROW_W'(pair_r[i][0]) + (ROW_W'(pair_r[i][1]) <<< B_LSB[2]);
    end
  end

  // STAGE 5: PRODUCT
  // The upper row starts at bit 17, so the sum below that bit is the lower row alone and the rest
  // is a carry-select add of two halves.
  localparam int SUM_W = MUL_P_W - A_LOW_W;
  localparam int SUM_LOW_W = SUM_W / 2;

  logic signed [MUL_P_W-1:0] p_r;
  logic [SUM_W-1:0] upper_a;
  logic [SUM_W-1:0] upper_b;
  logic [SUM_LOW_W:0] sum_low;
  logic [SUM_W-SUM_LOW_W-1:0] sum_high0;
  logic [SUM_W-SUM_LOW_W-1:0] sum_high1;

  assign upper_a   = SUM_W'(row_r[0] >>> A_LOW_W);
  assign upper_b   = SUM_W'(row_r[1]);
  assign sum_low   = {1'b0, upper_a[SUM_LOW_W-1:0]} + {1'b0, upper_b[SUM_LOW_W-1:0]};
  assign sum_high0 = upper_a[SUM_W-1:SUM_LOW_W] + upper_b[SUM_W-1:SUM_LOW_W];
  assign sum_high1 = upper_a[SUM_W-1:SUM_LOW_W] + upper_b[SUM_W-1:SUM_LOW_W] + 1'b1;

  always_ff @(posedge i_clk) begin
    p_r <= {
      sum_low[SUM_LOW_W] ? sum_high1 : sum_high0, sum_low[SUM_LOW_W-1:0], row_r[0][A_LOW_W-1:0]
    };
  end

  assign o_vld = vld_r[MUL_LAT];
  assign o_p   = p_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The product is checked against the plain operator on the operands of MUL_LAT cycles before.
  logic signed [MUL_P_W-1:0] expect_r[MUL_LAT];

  always_ff @(posedge i_clk) begin
    expect_r[0] <= MUL_P_W'(i_a) * MUL_P_W'(i_b);
    for (int s = 1; s < MUL_LAT; s++) expect_r[s] <= expect_r[s-1];
  end

  product_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vld |-> o_p == expect_r[MUL_LAT-1]);
`endif

endmodule
