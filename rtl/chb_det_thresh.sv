// Threshold test of a search or a dwell: peak * factor * 256 > thresh * (sum >> N_B).
module chb_det_thresh
  import chb_acq_pkg::*;
  import chb_det_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_go,
    input  logic [    CELL_W-1:0] i_peak,
    input  logic [  FACTOR_W-1:0] i_factor,  // ND * NP for the search, 1 for a dwell
    input  logic [    MEAN_W-1:0] i_sum,
    input  logic [FFT_SIZE_W-1:0] i_size,
    input  logic [  THRESH_W-1:0] i_thresh,
    output logic                  o_done,
    output logic                  o_above,
    output logic [    MEAN_W-1:0] o_mean
);

  // Both products are formed over the 16 multiplier bits, most significant first, in carry-save
  // form, so a cycle holds one full-adder level. The difference right - left is then reduced to
  // two operands and added over short chunks, and its sign is the test.
  localparam int PROD_W = 80;
  localparam int CHUNK = 20;
  localparam int STEP_W = 5;

  typedef struct packed {
    logic [PROD_W-1:0] sum;
    logic [PROD_W-1:0] carry;
  } csa_t;

  function automatic csa_t compress(input logic [PROD_W-1:0] a, input logic [PROD_W-1:0] b,
                                    input logic [PROD_W-1:0] c);
    compress.sum   = a ^ b ^ c;
    compress.carry = ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_MULTIPLY,
    ST_REDUCE_1,
    ST_REDUCE_2,
    ST_REDUCE_3,
    ST_ADD
  } state_e;

  state_e state_r;
  logic [STEP_W-1:0] step_r;
  logic [MEAN_W-1:0] mean_r;
  logic [CELL_W-1:0] peak_r;
  logic [THRESH_W-1:0] factor_r;  // shifted out with the threshold
  logic [THRESH_W-1:0] thresh_r;
  csa_t left_r;
  csa_t right_r;
  csa_t diff_r;

  // CONTROL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      step_r  <= '0;
    end else begin
      case (state_r)
        ST_IDLE: begin
          step_r <= '0;
          if (i_go) state_r <= ST_MULTIPLY;
        end
        ST_MULTIPLY: begin
          step_r <= step_r + 1'b1;
          if (step_r == STEP_W'(THRESH_W - 1)) state_r <= ST_REDUCE_1;
        end
        ST_ADD:  state_r <= ST_IDLE;
        default: state_r <= state_e'(state_r + 1'b1);
      endcase
    end
  end

  // PRODUCTS
  logic [PROD_W-1:0] left_part;
  logic [PROD_W-1:0] right_part;
  csa_t left_next;
  csa_t right_next;

  assign left_part  = factor_r[THRESH_W-1] ? PROD_W'(peak_r) : '0;
  assign right_part = thresh_r[THRESH_W-1] ? PROD_W'(mean_r) : '0;
  assign left_next  = compress(left_r.sum << 1, left_r.carry << 1, left_part);
  assign right_next = compress(right_r.sum << 1, right_r.carry << 1, right_part);

  always_ff @(posedge i_clk) begin
    case (state_r)
      ST_IDLE: begin
        if (i_go) begin
          mean_r   <= i_sum >> (10 + 32'(i_size));
          peak_r   <= i_peak;
          factor_r <= THRESH_W'(i_factor);
          thresh_r <= i_thresh;
          left_r   <= '0;
          right_r  <= '0;
        end
      end
      ST_MULTIPLY: begin
        left_r   <= left_next;
        right_r  <= right_next;
        factor_r <= factor_r << 1;
        thresh_r <= thresh_r << 1;
      end

      // right + ~(left << 8) + 1 over the four vectors: the two ones go in as the constant 2
      ST_REDUCE_1: diff_r <= compress(right_r.sum, right_r.carry, ~(left_r.sum << THRESH_SHIFT));
      ST_REDUCE_2: diff_r <= compress(diff_r.sum, diff_r.carry, ~(left_r.carry << THRESH_SHIFT));
      ST_REDUCE_3: diff_r <= compress(diff_r.sum, diff_r.carry, PROD_W'(2));
      default: ;
    endcase
  end

  // FINAL ADD
  logic diff_vld;
  logic [PROD_W-1:0] diff;
  logic diff_carry;

  chb_det_add #(
      .W    (PROD_W),
      .CHUNK(CHUNK)
  ) u_add (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_vld  (state_r == ST_ADD),
      .i_a    (diff_r.sum),
      .i_b    (diff_r.carry),
      .i_carry(1'b0),
      .o_vld  (diff_vld),
      .o_sum  (diff),
      .o_carry(diff_carry)
  );

  assign o_done  = diff_vld;
  assign o_above = diff[PROD_W-1];
  assign o_mean  = mean_r;

  logic unused_thresh;
  assign unused_thresh = ^{diff_carry, diff[PROD_W-2:0]};

  // ASSERTIONS
`ifndef SYNTHESIS
  go_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_go |-> state_r == ST_IDLE && !diff_vld);

  factor_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_go |-> i_factor != '0);

  products_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_REDUCE_1 |-> left_r.sum + left_r.carry < PROD_W'(1) << (PROD_W - 1 - THRESH_SHIFT)
      && right_r.sum + right_r.carry < PROD_W'(1) << (PROD_W - 1));
`endif

endmodule
