// Vector prediction: set banks and the rates of a dump from the newest set that applies.
module chb_loop_vec_pred
  import chb_loop_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_issue,
    input  vec_req_t                    i_req,
    input  vec_sets_t                   i_sets,
    input  logic        [VEC_AGE_W-1:0] i_age,
    input  vec_row_wr_t                 i_row_wr,
    output logic                        o_vld,
    output vec_rsp_t                    o_rsp
);

  assign o_vld = 1'b0;
  assign o_rsp = '0;

  logic unused_shell;
  assign unused_shell = ^{i_clk, i_rst_n, i_issue, i_req, i_sets, i_age, i_row_wr};
endmodule
