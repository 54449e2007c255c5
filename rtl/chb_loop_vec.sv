// Vector tracking: common state, commit judge, set slots, retirement and the sweep.
module chb_loop_vec
  import chb_pkg::*;
  import chb_loop_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  reg_req_t                    i_reg,           // VEC_* and VEC_GEOM only
    output reg_rsp_t                    o_reg,
    input  logic                        i_break,
    input  logic                        i_time_valid,
    input  sidx_t                       i_time_now,
    input  logic        [         15:0] i_loop_delay,
    input  sidx_t                       i_progress_min,  // wide samples
    input  logic                        i_progress_vld,
    input  logic        [ NUM_CHAN-1:0] i_chan_busy,
    input  gen_t        [ NUM_CHAN-1:0] i_gen,
    input  logic        [ NUM_CHAN-1:0] i_wide,
    input  logic                        i_take,          // a dump enters the queue
    input  logic                        i_done,          // a dump leaves the filters
    // Coefficient A of a sweep row
    output logic                        o_coef_rd,
    output chan_t                       o_coef_chan,
    input  logic                        i_coef_gnt,
    input  logic                        i_coef_vld,
    input  coef_t                       i_coef,
    output vec_sets_t                   o_sets,
    output logic        [VEC_AGE_W-1:0] o_age,
    output vec_row_wr_t                 o_row_wr,
    output logic                        o_irq_refused
);

  vec_status_t status;
  mark_t taken;
  assign status = '{result: COMMIT_ACCEPTED, busy: 1'b0, held: '0};
  assign taken = '0;
  assign o_reg = '{vld: 1'b0, rdata: 32'(status) | 32'(taken)};
  assign o_coef_rd = 1'b0;
  assign o_coef_chan = '0;
  assign o_sets = '0;
  assign o_age = VEC_AGE_RESET;
  assign o_row_wr = '0;
  assign o_irq_refused = 1'b0;

  logic unused_shell;
  assign unused_shell = ^{i_clk, i_rst_n, i_reg, i_break, i_time_valid, i_time_now, i_loop_delay,
                          i_progress_min, i_progress_vld, i_chan_busy, i_gen, i_wide, i_take,
                          i_done, i_coef_gnt, i_coef_vld, i_coef};
endmodule
