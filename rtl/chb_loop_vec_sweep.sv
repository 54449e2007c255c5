// Vector sweep: forms the 64 rows of a set from the geometry table and the shadow state.
module chb_loop_vec_sweep
  import chb_pkg::*;
  import chb_loop_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_start,
    input  vec_set_t                   i_set,
    input  vec_state_t                 i_state,       // shadow
    input  gen_t        [NUM_CHAN-1:0] i_gen,         // latched at the commit
    input  logic        [NUM_CHAN-1:0] i_wide,
    input  logic                       i_abort,
    output logic                       o_busy,
    // Host access to the geometry table, writes held while a sweep runs
    input  logic                       i_geom_vld,
    input  logic                       i_geom_we,
    input  logic        [ GEOM_AW-1:0] i_geom_addr,
    input  logic        [        31:0] i_geom_wdata,
    output logic                       o_geom_done,
    output logic        [        31:0] o_geom_rdata,
    // Coefficient A of a row
    output logic                       o_coef_rd,
    output chan_t                      o_coef_chan,
    input  logic                       i_coef_gnt,
    input  logic                       i_coef_vld,
    input  coef_t                      i_coef,
    output vec_row_wr_t                o_row_wr
);

  assign o_busy = 1'b0;
  assign o_geom_done = 1'b0;
  assign o_geom_rdata = '0;
  assign o_coef_rd = 1'b0;
  assign o_coef_chan = '0;
  assign o_row_wr = '{
          vld: 1'b0,
          set: '0,
          chan: '0,
          row: '{gen: '0, r1p: clamp32('0, 33), r0p: '0, r1c: '0, r0c: '0}
      };

  logic unused_shell;
  assign unused_shell = ^{i_clk, i_rst_n, i_start, i_set, i_state, i_gen, i_wide, i_abort,
                          i_geom_vld, i_geom_we, i_geom_addr, i_geom_wdata, i_coef_gnt,
                          i_coef_vld, i_coef};
endmodule
