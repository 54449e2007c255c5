`timescale 1ns / 1ps

module tb;
  import chb_pkg::*;

  localparam int NUM_STREAMS = 2;
  localparam int RESET_CYCLES = 20;
  localparam int SETTLE_CYCLES = 200;
  localparam int WAIT_LIMIT = 2000;
  localparam logic [1:0] OKAY = 2'b00;

  // Expected register values
  localparam logic [31:0] ID_VALUE = 32'h4348_4247;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [31:0] BUILD_VALUE = 32'h0000_407E;  // 64 channels, vector, wide, acquisition, loop, notch, 2 streams
  localparam logic [31:0] FE_GAIN_RESET = 32'd512;
  localparam logic [31:0] FE_DC_SHIFT_RESET = 32'h888;
  localparam logic [31:0] IRQ_PATTERN = 32'h0000_A5A5;

  localparam logic [AXIL_AW-1:0] ADDR_ID = 'h0000;
  localparam logic [AXIL_AW-1:0] ADDR_VERSION = 'h0004;
  localparam logic [AXIL_AW-1:0] ADDR_BUILD = 'h0008;
  localparam logic [AXIL_AW-1:0] ADDR_IRQ_ENABLE = 'h0024;
  localparam logic [AXIL_AW-1:0] ADDR_FE_GAIN0 = 'h0110;
  localparam logic [AXIL_AW-1:0] ADDR_FE_DC_SHIFT = 'h0118;

  // CLOCKS
  logic core_clk = 1'b0;
  logic smp_clk = 1'b0;
  always #1.25 core_clk = ~core_clk;
  always #7.637 smp_clk = ~smp_clk;

  // DUT
  logic                        core_rst_n;
  logic                        smp_rst_n;
  logic [NUM_STREAMS-1:0][7:0] smp_i;
  logic [NUM_STREAMS-1:0][7:0] smp_q;
  logic                        smp_run;
  logic                        time_mark;
  logic                        pps;
  logic                        irq;
  logic                        axil_awvalid;
  logic                        axil_awready;
  logic [    AXIL_AW-1:0]      axil_awaddr;
  logic                        axil_wvalid;
  logic                        axil_wready;
  logic [           31:0]      axil_wdata;
  logic                        axil_bvalid;
  logic                        axil_bready;
  logic [            1:0]      axil_bresp;
  logic                        axil_arvalid;
  logic                        axil_arready;
  logic [    AXIL_AW-1:0]      axil_araddr;
  logic                        axil_rvalid;
  logic                        axil_rready;
  logic [           31:0]      axil_rdata;
  logic [            1:0]      axil_rresp;
  logic                        axi_awvalid;
  logic [    AXI_IDW-1:0]      axi_awid;
  logic [     AXI_AW-1:0]      axi_awaddr;
  logic [            7:0]      axi_awlen;
  logic [            2:0]      axi_awsize;
  logic [            1:0]      axi_awburst;
  logic [            3:0]      axi_awcache;
  logic [            2:0]      axi_awprot;
  logic                        axi_wvalid;
  logic [     AXI_DW-1:0]      axi_wdata;
  logic [   AXI_DW/8-1:0]      axi_wstrb;
  logic                        axi_wlast;
  logic                        axi_bready;

  chb_top u_dut (
      .i_core_clk    (core_clk),
      .i_core_rst_n  (core_rst_n),
      .i_smp_clk     (smp_clk),
      .i_smp_rst_n   (smp_rst_n),
      .i_smp_i       (smp_i),
      .i_smp_q       (smp_q),
      .i_wide_i      ('0),
      .i_wide_q      ('0),
      .o_smp_run     (smp_run),
      .i_time_mark   (time_mark),
      .o_pps         (pps),
      .o_irq         (irq),
      .i_axil_awvalid(axil_awvalid),
      .o_axil_awready(axil_awready),
      .i_axil_awaddr (axil_awaddr),
      .i_axil_awprot (3'b000),
      .i_axil_wvalid (axil_wvalid),
      .o_axil_wready (axil_wready),
      .i_axil_wdata  (axil_wdata),
      .i_axil_wstrb  (4'hF),
      .o_axil_bvalid (axil_bvalid),
      .i_axil_bready (axil_bready),
      .o_axil_bresp  (axil_bresp),
      .i_axil_arvalid(axil_arvalid),
      .o_axil_arready(axil_arready),
      .i_axil_araddr (axil_araddr),
      .i_axil_arprot (3'b000),
      .o_axil_rvalid (axil_rvalid),
      .i_axil_rready (axil_rready),
      .o_axil_rdata  (axil_rdata),
      .o_axil_rresp  (axil_rresp),
      .o_axi_awvalid (axi_awvalid),
      .i_axi_awready (1'b1),
      .o_axi_awid    (axi_awid),
      .o_axi_awaddr  (axi_awaddr),
      .o_axi_awlen   (axi_awlen),
      .o_axi_awsize  (axi_awsize),
      .o_axi_awburst (axi_awburst),
      .o_axi_awcache (axi_awcache),
      .o_axi_awprot  (axi_awprot),
      .o_axi_wvalid  (axi_wvalid),
      .i_axi_wready  (1'b1),
      .o_axi_wdata   (axi_wdata),
      .o_axi_wstrb   (axi_wstrb),
      .o_axi_wlast   (axi_wlast),
      .i_axi_bvalid  (1'b0),
      .o_axi_bready  (axi_bready),
      .i_axi_bid     ('0),
      .i_axi_bresp   (2'b00)
  );

  // CONTROL OUTPUTS KNOWN AFTER RESET
  logic [10:0] controls;
  logic        checking = 1'b0;
  int          errors = 0;

  assign controls = {
    smp_run,
    pps,
    irq,
    axil_awready,
    axil_wready,
    axil_bvalid,
    axil_arready,
    axil_rvalid,
    axi_awvalid,
    axi_wvalid,
    axi_bready
  };

  always @(posedge core_clk) begin
    if (checking && $isunknown(controls)) begin
      $error("control outputs unknown after reset: %b", controls);
      errors++;
    end
    if (checking && axil_bvalid === 1'b1 && $isunknown(axil_bresp)) begin
      $error("write response unknown");
      errors++;
    end
    if (checking && axil_rvalid === 1'b1 && $isunknown({axil_rresp, axil_rdata})) begin
      $error("read data unknown: %h", axil_rdata);
      errors++;
    end
  end

  // REGISTER ACCESS
  task automatic write_reg(input logic [AXIL_AW-1:0] addr, input logic [31:0] data);
    bit address_taken = 0;
    bit data_taken = 0;
    int waited = 0;
    axil_awaddr  <= addr;
    axil_wdata   <= data;
    axil_awvalid <= 1'b1;
    axil_wvalid  <= 1'b1;
    while (!(address_taken && data_taken)) begin
      @(posedge core_clk);
      if (axil_awvalid && axil_awready === 1'b1) begin
        address_taken = 1;
        axil_awvalid <= 1'b0;
      end
      if (axil_wvalid && axil_wready === 1'b1) begin
        data_taken = 1;
        axil_wvalid <= 1'b0;
      end
      if (++waited > WAIT_LIMIT) $fatal(1, "write to %h not accepted", addr);
    end
    axil_bready <= 1'b1;
    do begin
      @(posedge core_clk);
      if (++waited > WAIT_LIMIT) $fatal(1, "no write response from %h", addr);
    end while (axil_bvalid !== 1'b1);
    axil_bready <= 1'b0;
    if (axil_bresp !== OKAY) begin
      $error("write to %h: response %b", addr, axil_bresp);
      errors++;
    end
  endtask

  task automatic read_reg(input logic [AXIL_AW-1:0] addr, output logic [31:0] data);
    int waited = 0;
    axil_araddr  <= addr;
    axil_arvalid <= 1'b1;
    do begin
      @(posedge core_clk);
      if (++waited > WAIT_LIMIT) $fatal(1, "read of %h not accepted", addr);
    end while (axil_arready !== 1'b1);
    axil_arvalid <= 1'b0;
    axil_rready  <= 1'b1;
    while (axil_rvalid !== 1'b1) begin
      @(posedge core_clk);
      if (++waited > WAIT_LIMIT) $fatal(1, "no read data from %h", addr);
    end
    data = axil_rdata;
    if (axil_rresp !== OKAY) begin
      $error("read of %h: response %b", addr, axil_rresp);
      errors++;
    end
    @(posedge core_clk);
    axil_rready <= 1'b0;
  endtask

  task automatic expect_reg(input logic [AXIL_AW-1:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    read_reg(addr, data);
    if (data !== expected) begin
      $error("register %h reads %h, expected %h", addr, data, expected);
      errors++;
    end
  endtask

  // SEQUENCE
  initial begin
    core_rst_n = 1'b0;
    smp_rst_n = 1'b0;
    smp_i = '0;
    smp_q = '0;
    time_mark = 1'b0;
    axil_awvalid = 1'b0;
    axil_awaddr = '0;
    axil_wvalid = 1'b0;
    axil_wdata = '0;
    axil_bready = 1'b0;
    axil_arvalid = 1'b0;
    axil_araddr = '0;
    axil_rready = 1'b0;

    // Both resets span several edges of both clocks.
    repeat (RESET_CYCLES) @(posedge smp_clk);
    @(negedge smp_clk);
    smp_rst_n = 1'b1;
    @(negedge core_clk);
    core_rst_n = 1'b1;
    checking   = 1'b1;

    repeat (SETTLE_CYCLES) @(posedge core_clk);
    expect_reg(ADDR_ID, ID_VALUE);
    expect_reg(ADDR_VERSION, VERSION_VALUE);
    expect_reg(ADDR_BUILD, BUILD_VALUE);
    expect_reg(ADDR_FE_GAIN0, FE_GAIN_RESET);
    expect_reg(ADDR_FE_DC_SHIFT, FE_DC_SHIFT_RESET);
    expect_reg(ADDR_IRQ_ENABLE, '0);
    write_reg(ADDR_IRQ_ENABLE, IRQ_PATTERN);
    expect_reg(ADDR_IRQ_ENABLE, IRQ_PATTERN);
    write_reg(ADDR_IRQ_ENABLE, '0);
    expect_reg(ADDR_IRQ_ENABLE, '0);
    repeat (SETTLE_CYCLES) @(posedge core_clk);

    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
