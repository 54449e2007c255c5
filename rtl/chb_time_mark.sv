// Time-mark input synchronized and stamped with the live sample index.
module chb_time_mark
  import chb_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_time_mark,  // asynchronous
    input  logic         i_valid,
    input  sidx_t        i_index,
    input  logic  [31:0] i_frac,
    input  logic  [32:0] i_step_x1p5,
    output logic         o_stamp_vld,
    output sidx_t        o_stamp_idx,
    output logic  [15:0] o_stamp_frac
);

  logic mark_sync;
  logic mark_prev_r;
  logic rise;

  chb_sync_bit #(
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_time_mark),
      .o_q    (mark_sync)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_prev_r <= 1'b0;
    end else begin
      mark_prev_r <= mark_sync;
    end
  end

  assign rise = mark_sync && !mark_prev_r;

  // STAMP
  // The edge reached the first synchronizer flop between one and two core periods before the
  // cycle that sees the rise, so the stamp takes the middle of that period.
  logic         snap_vld_r;
  sidx_t        snap_idx_r;
  logic  [31:0] snap_frac_r;
  logic         back_vld_r;
  sidx_t        back_idx_r;
  logic  [15:0] back_frac_r;
  logic         back_borrow_r;
  // verilator lint_off UNUSEDSIGNAL
  // The low fraction bits only carry into the 2^-16 part that is kept.
  logic  [32:0] back_diff;
  // verilator lint_on UNUSEDSIGNAL
  logic         stamp_vld_r;
  sidx_t        stamp_idx_r;
  logic  [15:0] stamp_frac_r;

  assign back_diff = {1'b0, snap_frac_r} - i_step_x1p5;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_vld_r  <= 1'b0;
      back_vld_r  <= 1'b0;
      stamp_vld_r <= 1'b0;
    end else begin
      snap_vld_r  <= rise && i_valid;
      back_vld_r  <= snap_vld_r;
      stamp_vld_r <= back_vld_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rise) begin
      snap_idx_r  <= i_index;
      snap_frac_r <= i_frac;
    end
    if (snap_vld_r) begin
      back_idx_r    <= snap_idx_r;
      back_frac_r   <= back_diff[31:16];
      back_borrow_r <= back_diff[32];
    end
    if (back_vld_r) begin
      stamp_idx_r  <= back_idx_r - sidx_t'(back_borrow_r);
      stamp_frac_r <= back_frac_r;
    end
  end

  assign o_stamp_vld  = stamp_vld_r;
  assign o_stamp_idx  = stamp_idx_r;
  assign o_stamp_frac = stamp_frac_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Marks are high and low for at least three core cycles each.
  mark_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rise |=> !rise [* 4]);
`endif

endmodule
