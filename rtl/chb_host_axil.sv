// AXI4-Lite slave that passes one register access at a time to the unit owning the address.
module chb_host_axil
  import chb_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // AXI4-Lite slave
    input  logic                   i_axil_awvalid,
    output logic                   o_axil_awready,
    input  logic     [AXIL_AW-1:0] i_axil_awaddr,
    input  logic     [        2:0] i_axil_awprot,
    input  logic                   i_axil_wvalid,
    output logic                   o_axil_wready,
    input  logic     [       31:0] i_axil_wdata,
    input  logic     [        3:0] i_axil_wstrb,
    output logic                   o_axil_bvalid,
    input  logic                   i_axil_bready,
    output logic     [        1:0] o_axil_bresp,
    input  logic                   i_axil_arvalid,
    output logic                   o_axil_arready,
    input  logic     [AXIL_AW-1:0] i_axil_araddr,
    input  logic     [        2:0] i_axil_arprot,
    output logic                   o_axil_rvalid,
    input  logic                   i_axil_rready,
    output logic     [       31:0] o_axil_rdata,
    output logic     [        1:0] o_axil_rresp,
    // Register buses, in the order of the targets in the package
    output reg_req_t               o_req,
    output logic     [  TGT_N-1:0] o_req_vld,
    input  reg_rsp_t [  TGT_N-1:0] i_rsp
);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_WAIT,
    ST_WRITE_RESP,
    ST_READ_RESP
  } state_e;

  state_e                 state_r;
  logic                   live_r;
  logic                   aw_got_r;
  logic                   w_got_r;
  logic                   ar_got_r;
  logic     [AXIL_AW-1:0] awaddr_r;
  logic     [       31:0] wdata_r;
  logic     [AXIL_AW-1:0] araddr_r;
  logic                   read_first_r;  // read wins the next tie
  logic                   write_go;
  logic                   read_go;
  logic     [AXIL_AW-1:0] go_addr;
  logic     [  TGT_N-1:0] target;
  logic     [  TGT_N-1:0] target_r;
  reg_req_t               req_r;
  logic     [  TGT_N-1:0] req_vld_r;
  logic     [       31:0] rdata_r;
  logic                   rsp_vld;
  logic     [       31:0] rsp_data;

  logic                   unused_axil;
  assign unused_axil = ^{i_axil_awprot, i_axil_arprot, i_axil_wstrb, i_axil_awaddr[1:0], i_axil_araddr[1:0]};

  // ACCEPT
  // Each channel is ready as soon as the slave is out of reset and that channel holds nothing,
  // so the first request is taken in the first cycle after reset. The reset input also gates
  // the handshakes directly, because the flops hold any value until the first reset edge.
  assign o_axil_awready = i_rst_n && live_r && !aw_got_r;
  assign o_axil_wready = i_rst_n && live_r && !w_got_r;
  assign o_axil_arready = i_rst_n && live_r && !ar_got_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else begin
      live_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axil_awvalid && o_axil_awready) begin
      awaddr_r <= {i_axil_awaddr[AXIL_AW-1:2], 2'b00};
    end
    if (i_axil_wvalid && o_axil_wready) begin
      wdata_r <= i_axil_wdata;
    end
    if (i_axil_arvalid && o_axil_arready) begin
      araddr_r <= {i_axil_araddr[AXIL_AW-1:2], 2'b00};
    end
  end

  // DECODE
  function automatic logic [TGT_N-1:0] decode(input logic [AXIL_AW-1:0] addr);
    logic [TGT_N-1:0] hit;
    hit = '0;
    if (addr[16]) begin
      hit[addr[15]?TGT_NONE : TGT_CODE] = 1'b1;
    end else if (addr[15:11] == 5'b00100) begin
      // channel registers 0x2000 to 0x27FF, CH_STATUS belongs to the scheduler
      hit[addr[4:0]==CH_STATUS_OFS?TGT_SCHED : TGT_CODE] = 1'b1;
    end else if (addr[15:13] != 3'h0) begin
      hit[TGT_NONE] = 1'b1;
    end else if (addr[12] || addr[11]) begin
      hit[TGT_LOOP] = 1'b1;
    end else begin
      case (addr[10:8])
        3'h0:    hit[(addr[7:0] == 8'h30 || addr[7:0] == 8'h34) ? TGT_SCHED : TGT_GLOBAL] = 1'b1;
        3'h1:    hit[TGT_FE] = 1'b1;
        3'h2:    hit[TGT_ITF] = 1'b1;
        3'h3:    hit[TGT_TIME] = 1'b1;
        3'h4:    hit[addr[7:6] == 2'b00 ? TGT_TRK : (addr[7:6] == 2'b01 ? TGT_MEAS : TGT_NONE)] = 1'b1;
        3'h7:    hit[TGT_ACQ] = 1'b1;
        default: hit[TGT_SCHED] = 1'b1;
      endcase
    end
    return hit;
  endfunction

  assign write_go = state_r == ST_IDLE && aw_got_r && w_got_r && (!ar_got_r || !read_first_r);
  assign read_go  = state_r == ST_IDLE && ar_got_r && !write_go;
  assign go_addr  = write_go ? awaddr_r : araddr_r;
  assign target   = decode(go_addr);

  // RESPONSE
  always_comb begin
    rsp_vld  = 1'b0;
    rsp_data = '0;
    for (int t = 0; t < TGT_N; t++) begin
      if (target_r[t] && i_rsp[t].vld) begin
        rsp_vld  = 1'b1;
        rsp_data = i_rsp[t].rdata;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ST_IDLE;
      aw_got_r     <= 1'b0;
      w_got_r      <= 1'b0;
      ar_got_r     <= 1'b0;
      read_first_r <= 1'b0;
      target_r     <= '0;
      req_r        <= '0;
      req_vld_r    <= '0;
      rdata_r      <= '0;
    end else begin
      req_vld_r <= '0;
      req_r.vld <= 1'b0;
      if (i_axil_awvalid && o_axil_awready) begin
        aw_got_r <= 1'b1;
      end
      if (i_axil_wvalid && o_axil_wready) begin
        w_got_r <= 1'b1;
      end
      if (i_axil_arvalid && o_axil_arready) begin
        ar_got_r <= 1'b1;
      end

      case (state_r)
        ST_IDLE: begin
          if (write_go || read_go) begin
            req_r.vld    <= 1'b1;
            req_r.we     <= write_go;
            req_r.addr   <= go_addr;
            req_r.wdata  <= write_go ? wdata_r : '0;
            req_vld_r    <= target;
            target_r     <= target;
            read_first_r <= write_go;
            state_r      <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (rsp_vld) begin
            rdata_r <= rsp_data;
            state_r <= req_r.we ? ST_WRITE_RESP : ST_READ_RESP;
          end
        end
        ST_WRITE_RESP: begin
          if (i_axil_bready) begin
            aw_got_r <= 1'b0;
            w_got_r  <= 1'b0;
            state_r  <= ST_IDLE;
          end
        end
        default: begin
          if (i_axil_rready) begin
            ar_got_r <= 1'b0;
            state_r  <= ST_IDLE;
          end
        end
      endcase
    end
  end

  assign o_req         = req_r;
  assign o_req_vld     = req_vld_r;
  assign o_axil_bvalid = i_rst_n && state_r == ST_WRITE_RESP;
  assign o_axil_bresp  = 2'b00;
  assign o_axil_rvalid = i_rst_n && state_r == ST_READ_RESP;
  assign o_axil_rdata  = rdata_r;
  assign o_axil_rresp  = 2'b00;

  // ASSERTIONS
`ifndef SYNTHESIS
  one_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_WAIT |-> $onehot(
      target_r
  ));

  single_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_r.vld |=> !req_r.vld);

  no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !live_r);

  bvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_bvalid && !i_axil_bready |=> o_axil_bvalid);

  rvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_rvalid && !i_axil_rready |=> o_axil_rvalid && $stable(
      o_axil_rdata
  ));
`endif

endmodule
