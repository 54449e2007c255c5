// Global registers and the interrupt status, enable and output.
module chb_host_regs
  import chb_pkg::*;
#(
    parameter int NUM_STREAMS = 2,
    parameter bit HAS_ITF     = 1,
    parameter bit HAS_LOOP    = 1,
    parameter bit HAS_ACQ     = 1,
    parameter bit HAS_WIDE    = 1
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  reg_req_t             i_reg,
    output reg_rsp_t             o_reg,
    input  logic     [IRQ_W-1:0] i_irq_evt,
    input  logic                 i_idle,
    input  logic                 i_time_valid,
    input  logic                 i_fe_running,
    input  logic                 i_fe_ready,
    output logic                 o_quiesce,
    output logic                 o_irq
);

  localparam logic [31:0] BUILD = {
    16'h0000, 8'(NUM_CHAN), 1'b0, HAS_LOOP, HAS_WIDE, HAS_ACQ, HAS_LOOP, HAS_ITF, 2'(NUM_STREAMS)
  };

  logic                 quiesce_r;
  logic     [IRQ_W-1:0] irq_status_r;
  logic     [IRQ_W-1:0] irq_enable_r;
  logic     [IRQ_W-1:0] irq_clear;
  logic                 irq_r;
  logic     [     31:0] rdata;
  reg_rsp_t             rsp_r;
  logic                 write;

  assign write     = i_reg.vld && i_reg.we;
  assign irq_clear = write && i_reg.addr == REG_IRQ_STATUS ? i_reg.wdata[IRQ_W-1:0] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiesce_r    <= 1'b0;
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      if (write && i_reg.addr == REG_CTRL) begin
        quiesce_r <= i_reg.wdata[0];
      end
      if (write && i_reg.addr == REG_IRQ_ENABLE) begin
        irq_enable_r <= i_reg.wdata[IRQ_W-1:0];
      end

      // An event in the cycle of the clearing write leaves its bit set.
      irq_status_r <= (irq_status_r & ~irq_clear) | i_irq_evt;
      irq_r        <= |(irq_status_r & irq_enable_r);
    end
  end

  always_comb begin
    case (i_reg.addr)
      REG_ID:         rdata = CHB_ID;
      REG_VERSION:    rdata = CHB_VERSION;
      REG_BUILD:      rdata = BUILD;
      REG_CTRL:       rdata = {31'h0, quiesce_r};
      REG_STATUS:     rdata = {28'h0, i_fe_ready, i_fe_running, i_time_valid, i_idle};
      REG_IRQ_STATUS: rdata = 32'(irq_status_r);
      REG_IRQ_ENABLE: rdata = 32'(irq_enable_r);
      default:        rdata = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r <= '0;
    end else begin
      rsp_r.vld   <= i_reg.vld;
      rsp_r.rdata <= i_reg.vld && !i_reg.we ? rdata : '0;
    end
  end

  assign o_reg     = rsp_r;
  assign o_quiesce = quiesce_r;
  assign o_irq     = irq_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  event_sets_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |i_irq_evt |=> (irq_status_r & $past(
      i_irq_evt
  )) == $past(
      i_irq_evt
  ));

  irq_one_cycle_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == $past(
      |(irq_status_r & irq_enable_r)
  ));
`endif

endmodule
