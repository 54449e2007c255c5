// Receiver time base, measurement epochs, PPS output and time-mark input.
module chb_time
  import chb_pkg::*;
(
    input  logic                 i_core_clk,
    input  logic                 i_core_rst_n,
    input  logic                 i_smp_clk,
    input  logic                 i_smp_rst_n,
    input  logic                 i_smp_run,
    input  sidx_t                i_smp_cnt,
    input  logic                 i_time_mark,
    output logic                 o_pps,
    input  reg_req_t             i_reg,
    output reg_rsp_t             o_reg,
    input  logic                 i_fe_running,
    input  logic                 i_break,
    input  widx_t                i_wr_word,
    output logic                 o_time_valid,
    output sidx_t                o_time_now,
    output logic      [1:0]      o_epoch_vld,
    output sidx_t     [1:0]      o_epoch_idx,
    output logic      [1:0]      o_epoch_open,
    output sidx_t                o_epoch_done,
    output logic                 o_epoch_done_vld,
    input  sidx_t                i_progress_min,
    input  logic                 i_progress_vld,
    input  logic      [1:0][6:0] i_latch_cnt,
    input  logic                 i_latch_vld,
    input  latch_t               i_latch,
    output rec_word_t            o_rec,
    input  logic                 i_rec_ready,
    output logic                 o_irq_epoch_lost,
    output logic                 o_irq_tmark_lost,
    output logic                 o_irq_tmark,
    output logic                 o_irq_pps
);

  localparam int TMARK_DEPTH = 8;

  // SAMPLE DOMAIN
  logic [SIDX_W-1:0] count_gray;

  chb_time_gray u_gray (
      .i_smp_clk   (i_smp_clk),
      .i_smp_rst_n (i_smp_rst_n),
      .i_smp_run   (i_smp_run),
      .i_smp_cnt   (i_smp_cnt),
      .o_count_gray(count_gray)
  );

  // REGISTERS
  logic         epoch_en_r;
  logic         pps_en_r;
  logic  [15:0] overruns_r;
  sidx_t        first_r;
  logic  [31:0] per_int_r;
  logic  [15:0] per_num_r;
  logic  [15:0] per_den_r;
  logic  [31:0] sub_step_r;
  logic  [31:0] pps_period_int_r;
  logic  [15:0] pps_period_frac_r;
  logic  [25:0] pps_width_r;
  logic  [15:0] now_hi_r;
  logic  [15:0] now_frac_r;
  logic  [31:0] pps_next_hi_r;
  logic  [31:0] tmark_hi_r;
  logic  [15:0] done_hi_r;
  logic  [15:0] tmark_lost_r;
  logic         tmark_lost_flag_r;
  sidx_t        tmark_idx_r;
  logic  [15:0] tmark_frac_r;
  logic         tmark_valid_r;
  logic         tmark_overflow_r;

  // TIME BASE
  logic         time_valid;
  sidx_t        time_index;
  logic  [31:0] time_frac;
  logic  [32:0] step_x2p5;
  logic  [32:0] step_x1p5;

  chb_time_base u_base (
      .i_clk       (i_core_clk),
      .i_rst_n     (i_core_rst_n),
      .i_count_gray(count_gray),
      .i_break     (i_break),
      .i_sub_step  (sub_step_r),
      .o_valid     (time_valid),
      .o_index     (time_index),
      .o_frac      (time_frac),
      .o_step_x2p5 (step_x2p5),
      .o_step_x1p5 (step_x1p5)
  );

  assign o_time_valid = time_valid;
  assign o_time_now   = time_index;

  // REGISTER ACCESS
  logic            reg_rd;
  logic            reg_wr;
  logic            pps_wr_lo;
  logic            pps_wr_hi;
  sidx_t           pps_next_idx;
  logic     [15:0] pps_next_frac;
  logic            tmark_read;
  logic            tmark_lost;
  logic            tmark_status_clear;
  logic     [31:0] rdata;
  reg_rsp_t        rsp_r;

  assign reg_rd             = i_reg.vld && !i_reg.we;
  assign reg_wr             = i_reg.vld && i_reg.we;
  assign pps_wr_lo          = reg_wr && i_reg.addr == REG_PPS_NEXT_LO;
  assign pps_wr_hi          = reg_wr && i_reg.addr == REG_PPS_NEXT_HI;
  assign tmark_read         = reg_rd && i_reg.addr == REG_TMARK_IDX_LO;
  assign tmark_status_clear = reg_wr && i_reg.addr == REG_TMARK_STATUS && i_reg.wdata[2];

  // EPOCHS
  logic            epoch_overrun;
  sidx_t           completed;
  logic            completed_vld;
  logic      [1:0] open_count;
  rec_word_t       epoch_rec;
  logic            epoch_rec_ready;

  chb_time_epoch u_epoch (
      .i_clk           (i_core_clk),
      .i_rst_n         (i_core_rst_n),
      .i_break         (i_break),
      .i_fe_running    (i_fe_running),
      .i_en            (epoch_en_r),
      .i_first         (first_r),
      .i_per_int       (per_int_r),
      .i_per_num       (per_num_r),
      .i_per_den       (per_den_r),
      .i_wr_word       (i_wr_word),
      .i_progress_min  (i_progress_min),
      .i_progress_vld  (i_progress_vld),
      .i_latch_cnt     (i_latch_cnt),
      .i_latch_vld     (i_latch_vld),
      .i_latch         (i_latch),
      .o_epoch_vld     (o_epoch_vld),
      .o_epoch_idx     (o_epoch_idx),
      .o_epoch_open    (o_epoch_open),
      .o_epoch_done    (o_epoch_done),
      .o_epoch_done_vld(o_epoch_done_vld),
      .o_completed     (completed),
      .o_completed_vld (completed_vld),
      .o_open_count    (open_count),
      .o_overrun       (epoch_overrun),
      .o_rec           (epoch_rec),
      .i_rec_ready     (epoch_rec_ready)
  );

  // PPS
  logic pps_irq;

  chb_time_pps u_pps (
      .i_clk        (i_core_clk),
      .i_rst_n      (i_core_rst_n),
      .i_valid      (time_valid),
      .i_index      (time_index),
      .i_frac       (time_frac),
      .i_step_x2p5  (step_x2p5),
      .i_en         (pps_en_r),
      .i_wr_lo      (pps_wr_lo),
      .i_wr_hi      (pps_wr_hi),
      .i_wdata      (i_reg.wdata),
      .i_period_int (pps_period_int_r),
      .i_period_frac(pps_period_frac_r),
      .i_width      (pps_width_r),
      .o_next_idx   (pps_next_idx),
      .o_next_frac  (pps_next_frac),
      .o_pps        (o_pps),
      .o_irq        (pps_irq)
  );

  // TIME MARK
  logic         stamp_vld;
  sidx_t        stamp_idx;
  logic  [15:0] stamp_frac;

  chb_time_mark u_mark (
      .i_clk       (i_core_clk),
      .i_rst_n     (i_core_rst_n),
      .i_time_mark (i_time_mark),
      .i_valid     (time_valid),
      .i_index     (time_index),
      .i_frac      (time_frac),
      .i_step_x1p5 (step_x1p5),
      .o_stamp_vld (stamp_vld),
      .o_stamp_idx (stamp_idx),
      .o_stamp_frac(stamp_frac)
  );

  // CONTROL REGISTERS
  always_ff @(posedge i_core_clk) begin
    if (!i_core_rst_n) begin
      epoch_en_r        <= 1'b0;
      pps_en_r          <= 1'b0;
      overruns_r        <= '0;
      first_r           <= '0;
      per_int_r         <= EPOCH_PER_INT_RESET;
      per_num_r         <= EPOCH_PER_NUM_RESET;
      per_den_r         <= EPOCH_PER_DEN_RESET;
      sub_step_r        <= SUB_STEP_RESET;
      pps_period_int_r  <= PPS_PERIOD_INT_RESET;
      pps_period_frac_r <= '0;
      pps_width_r       <= PPS_WIDTH_RESET;
    end else begin
      if (reg_wr) begin
        case (i_reg.addr)
          REG_TIME_CTRL: begin
            epoch_en_r <= i_reg.wdata[0];
            pps_en_r   <= i_reg.wdata[1];
          end
          REG_EPOCH_FIRST_LO:  first_r[31:0] <= i_reg.wdata;
          REG_EPOCH_FIRST_HI:  first_r[SIDX_W-1:32] <= i_reg.wdata[15:0];
          REG_EPOCH_PER_INT:   per_int_r <= i_reg.wdata;
          REG_EPOCH_PER_FRAC: begin
            per_num_r <= i_reg.wdata[15:0];
            per_den_r <= i_reg.wdata[31:16];
          end
          REG_TIME_SUB_STEP:   sub_step_r <= i_reg.wdata;
          REG_PPS_PERIOD_INT:  pps_period_int_r <= i_reg.wdata;
          REG_PPS_PERIOD_FRAC: pps_period_frac_r <= i_reg.wdata[15:0];
          REG_PPS_WIDTH:       pps_width_r <= i_reg.wdata[25:0];
          default:             ;
        endcase
      end

      // A break disarms the PPS, and the host arms it again for the new run.
      if (i_break) begin
        pps_en_r <= 1'b0;
      end

      if (epoch_overrun && overruns_r != 16'hFFFF) begin
        overruns_r <= overruns_r + 1'b1;
      end
    end
  end

  // TIME MARK REGISTERS
  // The registers keep the first unread stamp; later ones only set the overflow flag.
  always_ff @(posedge i_core_clk) begin
    if (!i_core_rst_n) begin
      tmark_idx_r      <= '0;
      tmark_frac_r     <= '0;
      tmark_valid_r    <= 1'b0;
      tmark_overflow_r <= 1'b0;
    end else begin
      if (tmark_read) begin
        tmark_valid_r    <= 1'b0;
        tmark_overflow_r <= 1'b0;
      end
      if (stamp_vld) begin
        if (tmark_valid_r && !tmark_read) begin
          tmark_overflow_r <= 1'b1;
        end else begin
          tmark_idx_r   <= stamp_idx;
          tmark_frac_r  <= stamp_frac;
          tmark_valid_r <= 1'b1;
        end
      end
    end
  end

  // READ DATA
  always_comb begin
    rdata = '0;
    case (i_reg.addr)
      REG_TIME_CTRL:       rdata = {30'h0, pps_en_r, epoch_en_r};
      REG_TIME_STATUS:     rdata = {13'h0, !completed_vld, open_count, overruns_r};
      REG_EPOCH_FIRST_LO:  rdata = first_r[31:0];
      REG_EPOCH_FIRST_HI:  rdata = {16'h0, first_r[SIDX_W-1:32]};
      REG_EPOCH_PER_INT:   rdata = per_int_r;
      REG_EPOCH_PER_FRAC:  rdata = {per_den_r, per_num_r};
      REG_EPOCH_DONE_LO:   rdata = completed[31:0];
      REG_EPOCH_DONE_HI:   rdata = {16'h0, done_hi_r};
      REG_TIME_NOW_LO:     rdata = time_valid ? time_index[31:0] : '0;
      REG_TIME_NOW_HI:     rdata = {16'h0, now_hi_r};
      REG_TIME_FRAC:       rdata = {16'h0, now_frac_r};
      REG_TIME_SUB_STEP:   rdata = sub_step_r;
      REG_PPS_NEXT_LO:     rdata = pps_next_idx[31:0];
      REG_PPS_NEXT_HI:     rdata = pps_next_hi_r;
      REG_PPS_PERIOD_INT:  rdata = pps_period_int_r;
      REG_PPS_PERIOD_FRAC: rdata = {16'h0, pps_period_frac_r};
      REG_PPS_WIDTH:       rdata = {6'h0, pps_width_r};
      REG_TMARK_IDX_LO:    rdata = tmark_idx_r[31:0];
      REG_TMARK_IDX_HI:    rdata = tmark_hi_r;
      REG_TMARK_STATUS:    rdata = {29'h0, tmark_lost_flag_r, tmark_overflow_r, tmark_valid_r};
      REG_TMARK_LOST:      rdata = {16'h0, tmark_lost_r};
      default:             rdata = '0;
    endcase
  end

  // Reading the lower word of TIME_NOW, PPS_NEXT, TMARK_IDX or TIME_EPOCH_DONE latches the
  // upper one, so the two reads give one value even if the hardware moves it in between.
  always_ff @(posedge i_core_clk) begin
    if (!i_core_rst_n) begin
      rsp_r         <= '0;
      now_hi_r      <= '0;
      now_frac_r    <= '0;
      pps_next_hi_r <= '0;
      tmark_hi_r    <= '0;
      done_hi_r     <= '0;
    end else begin
      rsp_r.vld   <= i_reg.vld;
      rsp_r.rdata <= reg_rd ? rdata : '0;
      if (reg_rd && i_reg.addr == REG_TIME_NOW_LO) begin
        now_hi_r   <= time_valid ? time_index[SIDX_W-1:32] : '0;
        now_frac_r <= time_valid ? time_frac[31:16] : '0;
      end
      if (reg_rd && i_reg.addr == REG_PPS_NEXT_LO) begin
        pps_next_hi_r <= {pps_next_frac, pps_next_idx[SIDX_W-1:32]};
      end
      if (tmark_read) begin
        tmark_hi_r <= {tmark_frac_r, tmark_idx_r[SIDX_W-1:32]};
      end
      if (reg_rd && i_reg.addr == REG_EPOCH_DONE_LO) begin
        done_hi_r <= completed[SIDX_W-1:32];
      end
    end
  end

  assign o_reg = rsp_r;

  // TIME-MARK RECORDS
  logic                             tmark_push_ready;
  logic                             tmark_head_vld;
  logic                             tmark_pop;
  logic [              SIDX_W+16:0] tmark_head;
  logic [$clog2(TMARK_DEPTH+1)-1:0] tmark_count;

  chb_fifo #(
      .WIDTH(SIDX_W + 17),
      .DEPTH(TMARK_DEPTH)
  ) u_tmark_queue (
      .i_clk  (i_core_clk),
      .i_rst_n(i_core_rst_n),
      .i_valid(stamp_vld),
      .o_ready(tmark_push_ready),
      .i_data ({tmark_valid_r && !tmark_read, stamp_frac, stamp_idx}),
      .o_valid(tmark_head_vld),
      .i_ready(tmark_pop),
      .o_data (tmark_head),
      .o_count(tmark_count)
  );

  // A stamp that finds the queue full has no record. It is counted, sets the sticky flag and
  // raises its own interrupt.
  assign tmark_lost = stamp_vld && !tmark_push_ready;

  always_ff @(posedge i_core_clk) begin
    if (!i_core_rst_n) begin
      tmark_lost_r      <= '0;
      tmark_lost_flag_r <= 1'b0;
    end else begin
      if (tmark_lost && tmark_lost_r != 16'hFFFF) begin
        tmark_lost_r <= tmark_lost_r + 1'b1;
      end
      tmark_lost_flag_r <= (tmark_lost_flag_r && !tmark_status_clear) || tmark_lost;
    end
  end

  // RECORD PORT
  // Records leave whole. An epoch record already started finishes before a time mark.
  typedef enum logic [1:0] {
    OUT_IDLE,
    OUT_EPOCH,
    OUT_TMARK_HEAD,
    OUT_TMARK_STAMP
  } out_state_e;

  out_state_e out_state_r;
  rec_hdr_t   tmark_header;

  assign tmark_header = '{
          spec: {15'h0, tmark_head[SIDX_W+16]},
          seq: '0,
          rsvd: '0,
          len: REC_LEN_W'(REC_TMARK_WORDS),
          rtype: REC_TMARK
      };

  always_ff @(posedge i_core_clk) begin
    if (!i_core_rst_n) begin
      out_state_r <= OUT_IDLE;
    end else begin
      case (out_state_r)
        OUT_IDLE: begin
          if (epoch_rec.vld) begin
            out_state_r <= OUT_EPOCH;
          end else if (tmark_head_vld) begin
            out_state_r <= OUT_TMARK_HEAD;
          end
        end
        OUT_EPOCH: begin
          if (epoch_rec.vld && epoch_rec.eop && i_rec_ready) begin
            out_state_r <= OUT_IDLE;
          end
        end
        OUT_TMARK_HEAD: begin
          if (i_rec_ready) begin
            out_state_r <= OUT_TMARK_STAMP;
          end
        end
        default: begin
          if (i_rec_ready) begin
            out_state_r <= OUT_IDLE;
          end
        end
      endcase
    end
  end

  always_comb begin
    o_rec           = '0;
    epoch_rec_ready = 1'b0;
    tmark_pop       = 1'b0;
    case (out_state_r)
      OUT_EPOCH: begin
        o_rec           = epoch_rec;
        epoch_rec_ready = i_rec_ready;
      end
      OUT_TMARK_HEAD: begin
        o_rec.vld  = 1'b1;
        o_rec.sop  = 1'b1;
        o_rec.data = tmark_header;
      end
      OUT_TMARK_STAMP: begin
        o_rec.vld  = 1'b1;
        o_rec.eop  = 1'b1;
        o_rec.data = {tmark_head[SIDX_W+15:0]};
        tmark_pop  = i_rec_ready;
      end
      default: ;
    endcase
  end

  // INTERRUPTS
  assign o_irq_epoch_lost = epoch_overrun;
  assign o_irq_tmark_lost = tmark_lost;
  assign o_irq_tmark      = stamp_vld;
  assign o_irq_pps        = pps_irq;

  // ASSERTIONS
`ifndef SYNTHESIS
  rec_held :
  assert property (@(posedge i_core_clk) disable iff (!i_core_rst_n)
      o_rec.vld && !i_rec_ready |=> o_rec.vld && $stable(
      o_rec.data
  ) && $stable(
      o_rec.sop
  ));

  epoch_record_starts_whole :
  assert property (@(posedge i_core_clk) disable iff (!i_core_rst_n)
      out_state_r == OUT_IDLE && epoch_rec.vld |-> epoch_rec.sop);

  tmark_count_bounded :
  assert property (@(posedge i_core_clk) disable iff (!i_core_rst_n)
      32'(tmark_count) <= TMARK_DEPTH);
`endif

endmodule
