// Registers and write, read and drop state of one memory ring.
module chb_host_ring
  import chb_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  reg_req_t              i_reg,
    output reg_rsp_t              o_reg,
    output logic                  o_enable,
    output logic                  o_gen,           // toggles at every enable
    output logic                  o_frozen,
    output logic     [      23:0] o_mask,          // ring size minus one, bytes
    output logic     [      24:0] o_limit,         // largest used space after a record, bytes
    output logic     [AXI_AW-1:0] o_base,
    output logic     [      23:0] o_wr_issue,      // offset after the records already taken
    output logic     [      23:0] o_used_issue,    // space used including records in flight
    output logic     [ SEQ_W-1:0] o_seq,
    input  logic                  i_take,
    input  logic                  i_drop,
    input  logic                  i_lost,          // taken earlier, lost to a freeze
    input  logic                  i_accept,
    input  logic     [      14:0] i_accept_bytes,
    input  logic                  i_publish,
    input  logic                  i_publish_gen,
    input  logic     [      23:0] i_publish_wr,
    input  logic                  i_error,
    input  logic                  i_freeze,
    input  logic                  i_freeze_gen,
    input  logic                  i_busy,          // bursts to send or answer
    output logic                  o_evt_wm,
    output logic                  o_evt_drop,
    output logic                  o_evt_error,
    output logic                  o_evt_fatal
);

  localparam logic [4:0] SIZE_LOG2_MIN = 5'd12;
  localparam logic [4:0] SIZE_LOG2_MAX = 5'd24;

  logic                  enable_r;
  logic                  gen_r;
  logic     [       4:0] size_log2_r;
  logic     [      23:0] mask_r;
  logic     [AXI_AW-1:3] base_r;
  logic     [      23:0] wr_r;
  logic     [      23:0] wr_issue_r;
  logic     [      23:3] rd_r;
  logic     [      31:0] watermark_r;
  logic     [      31:0] drops_r;
  logic                  dropped_r;
  logic                  error_r;
  logic                  frozen_r;
  logic                  idle_r;
  logic     [ SEQ_W-1:0] seq_r;
  logic     [      23:0] used_issue_r;
  logic     [      23:0] used_r;
  logic                  published_r;
  logic                  published_d_r;
  logic                  evt_wm_r;
  logic                  evt_drop_r;
  logic                  evt_error_r;
  logic                  evt_fatal_r;
  logic                  write;
  logic     [       5:0] offset;
  logic                  enabling;
  logic     [       4:0] size_clamped;
  logic     [      24:0] limit;
  logic                  dropping;
  logic     [      32:0] drops_sum;
  logic                  publish_ok;
  logic                  freeze_ok;
  logic     [       1:0] status_clear;
  reg_rsp_t              rsp_r;
  logic     [      31:0] rdata;

  assign write    = i_reg.vld && i_reg.we;
  assign offset   = i_reg.addr[5:0];
  assign enabling = write && offset == RING_CTRL_OFS[5:0] && i_reg.wdata[0] && !enable_r;

  always_comb begin
    size_clamped = i_reg.wdata[12:8];
    if (size_clamped < SIZE_LOG2_MIN) begin
      size_clamped = SIZE_LOG2_MIN;
    end else if (size_clamped > SIZE_LOG2_MAX) begin
      size_clamped = SIZE_LOG2_MAX;
    end
  end

  assign dropping     = i_drop || i_lost;
  assign drops_sum    = {1'b0, drops_r} + 33'(i_drop) + 33'(i_lost);
  assign publish_ok   = i_publish && i_publish_gen == gen_r && enable_r && !frozen_r;
  assign freeze_ok    = i_freeze && i_freeze_gen == gen_r && enable_r;
  assign status_clear = write && offset == RING_STATUS_OFS[5:0] ? i_reg.wdata[1:0] : 2'b00;

  // CONFIGURATION
  // BASE and SIZE_LOG2 take writes only while the ring is disabled, the enabling write included,
  // so they never change under records of the running ring.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r    <= 1'b0;
      gen_r       <= 1'b0;
      size_log2_r <= SIZE_LOG2_MIN;
      mask_r      <= 24'h000FFF;
      base_r      <= '0;
      rd_r        <= '0;
      watermark_r <= '0;
    end else if (write) begin
      case (offset)
        RING_CTRL_OFS[5:0]: begin
          enable_r <= i_reg.wdata[0];
          if (!enable_r) begin
            size_log2_r <= size_clamped;
            mask_r      <= 24'hFFFFFF >> (5'd24 - size_clamped);
          end
          if (enabling) begin
            gen_r <= !gen_r;
          end
        end
        RING_BASE_LO_OFS[5:0]: begin
          if (!enable_r) begin
            base_r[31:3] <= i_reg.wdata[31:3];
          end
        end
        RING_BASE_HI_OFS[5:0]: begin
          if (!enable_r) begin
            base_r[AXI_AW-1:32] <= i_reg.wdata[7:0];
          end
        end
        RING_RD_OFS[5:0]:        rd_r <= i_reg.wdata[23:3];
        RING_WATERMARK_OFS[5:0]: watermark_r <= i_reg.wdata;
        default:                 ;
      endcase
    end
  end

  // The size is at least 4 KiB, so the limit SIZE - 8 is the mask with its low three bits clear.
  assign limit = {1'b0, mask_r[23:3], 3'b000};

  // WRITE STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_r       <= '0;
      wr_issue_r <= '0;
      seq_r      <= '0;
      drops_r    <= '0;
      dropped_r  <= 1'b0;
      error_r    <= 1'b0;
      frozen_r   <= 1'b0;
      idle_r     <= 1'b0;
    end else begin
      idle_r <= !i_busy;
      if (i_take) begin
        seq_r <= seq_r + 1'b1;
      end
      if (i_accept) begin
        wr_issue_r <= (wr_issue_r + 24'(i_accept_bytes)) & mask_r;
      end
      if (publish_ok) begin
        wr_r <= i_publish_wr;
      end
      if (freeze_ok) begin
        frozen_r <= 1'b1;
      end
      if (dropping) begin
        drops_r <= drops_sum[32] ? 32'hFFFF_FFFF : drops_sum[31:0];
      end
      dropped_r <= (dropped_r && !status_clear[0]) || dropping;
      error_r   <= (error_r && !status_clear[1]) || i_error;

      if (enabling) begin
        wr_r       <= '0;
        wr_issue_r <= '0;
        seq_r      <= '0;
        drops_r    <= '0;
        frozen_r   <= 1'b0;
      end
    end
  end

  // SPACE AND WATERMARK
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_issue_r  <= '0;
      used_r        <= '0;
      published_r   <= 1'b0;
      published_d_r <= 1'b0;
      evt_wm_r      <= 1'b0;
      evt_drop_r    <= 1'b0;
      evt_error_r   <= 1'b0;
      evt_fatal_r   <= 1'b0;
    end else begin
      used_issue_r  <= (wr_issue_r - {rd_r, 3'b000}) & mask_r;
      used_r        <= (wr_r - {rd_r, 3'b000}) & mask_r;
      published_r   <= publish_ok;
      published_d_r <= published_r;
      evt_wm_r      <= published_d_r && {8'h00, used_r} >= watermark_r;
      evt_drop_r    <= dropping;
      evt_error_r   <= i_error;
      evt_fatal_r   <= freeze_ok;
    end
  end

  // READ DATA
  always_comb begin
    case (offset)
      RING_CTRL_OFS[5:0]:      rdata = {19'h0, size_log2_r, 7'h0, enable_r};
      RING_BASE_LO_OFS[5:0]:   rdata = {base_r[31:3], 3'b000};
      RING_BASE_HI_OFS[5:0]:   rdata = {24'h0, base_r[AXI_AW-1:32]};
      RING_WR_OFS[5:0]:        rdata = {8'h0, wr_r};
      RING_RD_OFS[5:0]:        rdata = {8'h0, rd_r, 3'b000};
      RING_WATERMARK_OFS[5:0]: rdata = watermark_r;
      RING_DROPS_OFS[5:0]:     rdata = drops_r;
      RING_STATUS_OFS[5:0]:    rdata = {28'h0, idle_r, frozen_r, error_r, dropped_r};
      default:                 rdata = '0;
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

  assign o_reg        = rsp_r;
  assign o_enable     = enable_r;
  assign o_gen        = gen_r;
  assign o_frozen     = frozen_r;
  assign o_mask       = mask_r;
  assign o_limit      = limit;
  assign o_base       = {base_r, 3'b000};
  assign o_wr_issue   = wr_issue_r;
  assign o_used_issue = used_issue_r;
  assign o_seq        = seq_r;
  assign o_evt_wm     = evt_wm_r;
  assign o_evt_drop   = evt_drop_r;
  assign o_evt_error  = evt_error_r;
  assign o_evt_fatal  = evt_fatal_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  offsets_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_r[2:0] == 3'b000 && wr_issue_r[2:0] == 3'b000);

  offsets_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wr_r & ~mask_r) == '0 || !enable_r);

  config_held_while_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) enable_r && $past(
      enable_r
  ) |-> $stable(
      base_r
  ) && $stable(
      mask_r
  ));

  no_publish_when_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frozen_r |-> !publish_ok);
`endif

endmodule
