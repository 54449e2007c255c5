// Core-domain registers of the interference unit: shadow settings and the last snapshot.
module chb_itf_regs
  import chb_pkg::*;
  import chb_itf_pkg::*;
#(
    parameter int NUM_STREAMS = 2,
    parameter bit HAS_WIDE    = 1'b0
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  reg_req_t                    i_reg,
    output reg_rsp_t                    o_reg,
    output itf_en_t   [NUM_STREAMS-1:0] o_en,
    output itf_en_t                     o_wide_en,
    output itf_cfg_t                    o_cfg,
    input  logic                        i_fe_running,
    input  logic                        i_snap_vld,
    input  itf_snap_t [NUM_STREAMS-1:0] i_snap,
    input  itf_snap_t                   i_wide_snap,
    input  logic      [           31:0] i_seq
);

  localparam int EN_W = $bits(itf_en_t);
  localparam int CTRL_STRIDE = 4;
  localparam int WIDE_CTRL_LSB = 8;  // ITF_CTRL bits 10:8

  // REGISTER ACCESS DECODE
  logic [7:0] offset;
  logic       reg_write;

  assign offset    = {i_reg.addr[7:2], 2'b00};
  assign reg_write = i_reg.vld && i_reg.we;

  // SHADOW SETTINGS
  itf_en_t  [NUM_STREAMS-1:0] en_r;
  itf_cfg_t                   cfg_r;

  function automatic logic [ITF_SHIFT_W-1:0] clamp_pole(input logic [ITF_SHIFT_W-1:0] pole);
    if (pole < ITF_POLE_MIN) begin
      return ITF_POLE_MIN;
    end else if (pole > ITF_POLE_MAX) begin
      return ITF_POLE_MAX;
    end else begin
      return pole;
    end
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      en_r  <= '0;
      cfg_r <= ITF_CFG_RESET;
    end else if (reg_write) begin
      if (offset == REG_ITF_CTRL) begin
        for (int stream = 0; stream < NUM_STREAMS; stream++) begin
          en_r[stream] <= i_reg.wdata[stream*CTRL_STRIDE+:EN_W];
        end
      end
      if (offset == REG_ITF_BLANK) begin
        cfg_r.threshold <= i_reg.wdata[ITF_THRESHOLD_W-1:0];
        cfg_r.hold      <= i_reg.wdata[ITF_THRESHOLD_W+:ITF_HOLD_W];
      end
      if (offset == REG_ITF_NOTCH_MU) begin
        cfg_r.step[0] <= i_reg.wdata[3:0];
        cfg_r.step[1] <= i_reg.wdata[7:4];
        cfg_r.pole[0] <= clamp_pole(i_reg.wdata[11:8]);
        cfg_r.pole[1] <= clamp_pole(i_reg.wdata[15:12]);
      end
    end
  end

  assign o_en  = en_r;
  assign o_cfg = cfg_r;

  // WIDE STREAM
  // Its enables share the shadow write and its status the snapshot of the
  // main streams.
  itf_snap_t wide_snap;

  if (HAS_WIDE) begin : g_wide
    itf_en_t   wide_en_r;
    itf_snap_t wide_snap_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wide_en_r <= '0;
      end else if (reg_write && offset == REG_ITF_CTRL) begin
        wide_en_r <= i_reg.wdata[WIDE_CTRL_LSB+:EN_W];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wide_snap_r <= '0;
      end else if (i_snap_vld && i_fe_running) begin
        wide_snap_r <= i_wide_snap;
      end
    end

    assign o_wide_en = wide_en_r;
    assign wide_snap = wide_snap_r;
  end else begin : g_no_wide
    logic unused_wide_snap;

    assign unused_wide_snap = ^i_wide_snap;
    assign o_wide_en = '0;
    assign wide_snap = '0;
  end

  // SNAPSHOT
  // A snapshot that arrives after the front end has stopped is dropped, so a
  // transfer repeated after a core reset never shows.
  itf_snap_t [NUM_STREAMS-1:0] snap_r;
  logic      [           31:0] seq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_r <= '0;
      seq_r  <= '0;
    end else if (i_snap_vld && i_fe_running) begin
      snap_r <= i_snap;
      seq_r  <= i_seq;
    end
  end

  // READ DATA
  logic [31:0] rdata;
  logic [31:0] ctrl_field;
  logic [ 1:0] stream_sel;
  logic [ 7:0] stream_offset;

  assign stream_sel    = 2'(offset[5:4] - 2'd1);
  assign stream_offset = {4'h1, offset[3:0]};

  always_comb begin
    ctrl_field = '0;
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      ctrl_field[stream*CTRL_STRIDE+:EN_W] = en_r[stream];
    end
    ctrl_field[WIDE_CTRL_LSB+:EN_W] = o_wide_en;
  end

  always_comb begin
    rdata = '0;
    case (offset)
      REG_ITF_CTRL:     rdata = ctrl_field;
      REG_ITF_BLANK:    rdata = 32'({cfg_r.hold, cfg_r.threshold});
      REG_ITF_NOTCH_MU: rdata = 32'({cfg_r.pole[1], cfg_r.pole[0], cfg_r.step[1], cfg_r.step[0]});
      REG_ITF_SEQ:      rdata = seq_r;
      default: begin
        if (offset[7:4] == REG_ITF_WIDE_STATUS[7:4]) begin
          case (stream_offset)
            REG_ITF_NOTCH_FREQ0: rdata = wide_snap.freq[0];
            REG_ITF_NOTCH_FREQ1: rdata = wide_snap.freq[1];
            REG_ITF_BLANKED:     rdata = wide_snap.blanked;
            REG_ITF_LOCK:        rdata = 32'(wide_snap.lock);
            default:             rdata = '0;
          endcase
        end
        for (int stream = 0; stream < NUM_STREAMS; stream++) begin
          if (offset[7:6] == 2'b00 && 32'(stream_sel) == stream && offset[5:4] != 2'b00) begin
            case (stream_offset)
              REG_ITF_NOTCH_FREQ0: rdata = snap_r[stream].freq[0];
              REG_ITF_NOTCH_FREQ1: rdata = snap_r[stream].freq[1];
              REG_ITF_BLANKED:     rdata = snap_r[stream].blanked;
              REG_ITF_LOCK:        rdata = 32'(snap_r[stream].lock);
              default:             rdata = '0;
            endcase
          end
        end
      end
    endcase
  end

  reg_rsp_t rsp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r <= '0;
    end else begin
      rsp_r.vld   <= i_reg.vld;
      rsp_r.rdata <= i_reg.vld && !i_reg.we ? rdata : '0;
    end
  end

  assign o_reg = rsp_r;

  // ASSERTIONS
  one_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reg.vld |=> !i_reg.vld);

  poles_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cfg_r.pole[0] >= ITF_POLE_MIN && cfg_r.pole[0] <= ITF_POLE_MAX
      && cfg_r.pole[1] >= ITF_POLE_MIN && cfg_r.pole[1] <= ITF_POLE_MAX);

endmodule
