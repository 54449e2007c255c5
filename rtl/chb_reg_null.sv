// Register responder for an address range whose unit is not in the build.
module chb_reg_null
  import chb_pkg::*;
(
  input  logic     i_clk,
  input  logic     i_rst_n,
  input  reg_req_t i_reg,
  output reg_rsp_t o_reg
);

  logic rsp_vld_r;
  logic unused_req;

  // Only the strobe matters here
  assign unused_req = ^{i_reg.we, i_reg.addr, i_reg.wdata};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_vld_r <= 1'b0;
    end else begin
      rsp_vld_r <= i_reg.vld;
    end
  end

  assign o_reg.vld   = rsp_vld_r;
  assign o_reg.rdata = '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reg.vld |=> !i_reg.vld);
`endif

endmodule
