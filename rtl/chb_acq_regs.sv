// Acquisition registers at 0x0700: request, control, status, start checks and result view.
module chb_acq_regs
  import chb_pkg::*;
  import chb_acq_pkg::*;
#(
    parameter int NUM_STREAMS = 2,
    parameter bit HAS_WIDE    = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input reg_req_t i_reg,
    output reg_rsp_t o_reg,
    input logic i_fe_running,
    input logic i_time_valid,
    input widx_t i_wr_word,
    input widx_t i_wr_word2,
    input logic i_busy,
    input logic i_done,  // search over, record offered
    input logic [SLOTS-1:0] i_cache_valid,
    input logic [REC_ACQ_HEAD_WORDS-1:0][63:0] i_result_words,
    output acq_req_t o_req,  // request registers now
    output logic [COH_W+NCOH_W-1:0] o_ck,  // C * K of that request
    output logic o_start,
    output logic o_abort,
    output logic o_flush,
    output logic o_irq_done,
    output logic o_irq_error
);

  localparam logic [7:0] OFS_CTRL = 8'h00;
  localparam logic [7:0] OFS_STATUS = 8'h04;
  localparam logic [7:0] OFS_CAP_LO = 8'h08;
  localparam logic [7:0] OFS_CAP_HI = 8'h0C;
  localparam logic [7:0] OFS_CODE = 8'h10;
  localparam logic [7:0] OFS_G1 = 8'h14;
  localparam logic [7:0] OFS_G2 = 8'h18;
  localparam logic [7:0] OFS_GOUT = 8'h1C;
  localparam logic [7:0] OFS_MEM = 8'h20;
  localparam logic [7:0] OFS_DEC_STEP = 8'h24;
  localparam logic [7:0] OFS_QUANT = 8'h28;
  localparam logic [7:0] OFS_DOPP_START = 8'h2C;
  localparam logic [7:0] OFS_DOPP_STEP = 8'h30;
  localparam logic [7:0] OFS_SEARCH = 8'h34;
  localparam logic [7:0] OFS_THRESH = 8'h38;
  localparam logic [7:0] OFS_CHIP_RATE = 8'h3C;
  localparam logic [7:0] OFS_CARR_CENTER = 8'h40;
  localparam logic [7:0] OFS_AID = 8'h44;
  localparam logic [7:0] OFS_HANDOFF = 8'h48;
  localparam logic [7:0] OFS_EXCL = 8'h4C;
  localparam logic [7:0] OFS_CYCLES = 8'h50;
  localparam logic [7:0] OFS_CACHE = 8'h54;
  localparam logic [7:0] OFS_SHORT = 8'h58;
  localparam logic [7:0] OFS_RESULT = 8'h80;
  localparam int RESULT_REGS = 2 * REC_ACQ_HEAD_WORDS;
  localparam int CK_W = COH_W + NCOH_W;
  localparam int OLD_MARGIN = RING_WORDS - 72;  // words behind the writer, 4,024
  localparam int OLD_MARGIN_WIDE = WRING_WORDS - START_MARGIN_WIDE;  // wide words, 8,048
  localparam logic [31:0] SIZE_LIMIT = 32'd20479;  // 4 * B * C * K + 3 <= 81,920

  // REQUEST REGISTERS
  acq_req_t       req_r;
  logic           reg_wr;
  logic           reg_rd;
  logic     [7:0] ofs;

  assign reg_wr = i_reg.vld && i_reg.we;
  assign reg_rd = i_reg.vld && !i_reg.we;
  assign ofs    = i_reg.addr[7:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r          <= '0;
      req_r.quant    <= QUANT_W'(8);
      req_r.dopp_cnt <= 7'd1;
      req_r.coh      <= COH_W'(1);
      req_r.ncoh     <= NCOH_W'(1);
      req_r.conf_m   <= MN_W'(3);
      req_r.conf_n   <= MN_W'(5);
      req_r.excl     <= FFT_AW'(1);
    end else if (reg_wr) begin
      case (ofs)
        OFS_CAP_LO:      req_r.cap_idx[31:0] <= i_reg.wdata;
        OFS_CAP_HI:      req_r.cap_idx[SIDX_W-1:32] <= i_reg.wdata[15:0];
        OFS_CODE: begin
          req_r.code.mode   <= i_reg.wdata[0];
          req_r.code.boc_en <= i_reg.wdata[1];
          req_r.stream      <= i_reg.wdata[3:2];
          req_r.code.size   <= i_reg.wdata[5:4];
          req_r.code.len    <= i_reg.wdata[29:16];
        end
        OFS_G1: begin
          req_r.code.fb1   <= i_reg.wdata[13:0];
          req_r.code.init1 <= i_reg.wdata[29:16];
        end
        OFS_G2: begin
          req_r.code.fb2   <= i_reg.wdata[13:0];
          req_r.code.init2 <= i_reg.wdata[29:16];
        end
        OFS_GOUT: begin
          req_r.code.out1 <= i_reg.wdata[13:0];
          req_r.code.out2 <= i_reg.wdata[29:16];
        end
        OFS_MEM:         req_r.code.mem_base <= i_reg.wdata[CRAM_AW-1:0];
        OFS_DEC_STEP:    req_r.dec_step <= i_reg.wdata;
        OFS_QUANT:       req_r.quant <= i_reg.wdata[QUANT_W-1:0];
        OFS_DOPP_START:  req_r.dopp_start <= i_reg.wdata;
        OFS_DOPP_STEP:   req_r.dopp_step <= i_reg.wdata;
        OFS_SEARCH: begin
          req_r.dopp_cnt  <= i_reg.wdata[6:0];
          req_r.phases_m1 <= i_reg.wdata[9:8];
          req_r.coh       <= i_reg.wdata[15:12];
          req_r.ncoh      <= i_reg.wdata[20:16];
        end
        OFS_THRESH: begin
          req_r.thresh <= i_reg.wdata[15:0];
          req_r.conf_m <= i_reg.wdata[19:16];
          req_r.conf_n <= i_reg.wdata[23:20];
        end
        OFS_CHIP_RATE:   req_r.chip_rate <= i_reg.wdata;
        OFS_CARR_CENTER: req_r.carr_center <= i_reg.wdata;
        OFS_AID:         req_r.aid <= i_reg.wdata;
        OFS_HANDOFF: begin
          req_r.hand_chan <= i_reg.wdata[5:0];
          req_r.hand_en   <= i_reg.wdata[8];
          req_r.hand_int  <= i_reg.wdata[13:9];
          req_r.hand_lead <= i_reg.wdata[31:16];
        end
        OFS_EXCL:        req_r.excl <= i_reg.wdata[FFT_AW-1:0];
        OFS_SHORT:       req_r.code.short_cycle <= i_reg.wdata[CODE_INT_W-1:0];
        default:         ;
      endcase
    end
  end

  assign o_req = req_r;

  // START CHECKS
  // A start runs three stages. The host sees the write answered only after the decision, so
  // the request registers hold still meanwhile and the status read after it is final.
  logic                ctrl_wr;
  logic                check_go;
  logic                check1_r;
  logic                check2_r;
  logic                busy1_r;
  logic                stream_ok1_r;
  logic                range_ok1_r;
  logic [    CK_W-1:0] ck1_r;
  logic [  SIDX_W-1:0] old_limit1_r;
  logic [  SIDX_W-1:0] ahead_limit1_r;
  logic                busy2_r;
  logic                stream_ok2_r;
  logic                range_ok2_r;
  logic                step_ok1_r;
  logic                step_ok2_r;
  logic                size_ok2_r;
  logic                old_ok2_r;
  logic                ahead_ok2_r;
  logic [    CK_W-1:0] ck_r;
  logic [CODE_INT_W:0] bin_count;
  logic                size_legal;
  logic                range_ok;
  logic                conf_ok;
  logic [        31:0] ck_bins;
  logic [CODE_INT_W:0] len_limit;  // 4B
  logic [CODE_INT_W:0] grid_limit;  // B * NP
  logic                grid_ok1_r;
  logic                grid_ok2_r;

  assign ctrl_wr  = reg_wr && ofs == OFS_CTRL;
  assign check_go = ctrl_wr && i_reg.wdata[0];

  function automatic logic stream_present(input stream_t stream);
    case (stream)
      2'd0:        return 1'b1;
      2'd1:        return NUM_STREAMS > 1;
      STREAM_WIDE: return HAS_WIDE;
      default:     return 1'b0;
    endcase
  endfunction

  // WRITE COUNT OF THE REQUESTED STREAM
  // The count is chosen a cycle before the checks, so the select sits in no compare. The request
  // holds still from its last write to the start, two cycles at least.
  logic  wide_req;
  widx_t req_word_r;
  widx_t req_old_r;  // W - 4096 + 72, or W2 - 8192 + 144

  assign wide_req = req_r.stream == STREAM_WIDE;

  always_ff @(posedge i_clk) begin
    req_word_r <= wide_req ? i_wr_word2 : i_wr_word;
    req_old_r <= wide_req ? i_wr_word2 - widx_t'(OLD_MARGIN_WIDE) : i_wr_word - widx_t'(OLD_MARGIN);
  end

  assign size_legal = req_r.code.size != 2'd3;
  assign bin_count = (CODE_INT_W + 1)'(1024) << req_r.code.size;
  assign len_limit = bin_count << 2;
  assign grid_limit = (CODE_INT_W + 1)'({1'b0, req_r.phases_m1} + 3'd1) << (10 + 32'(req_r.code.size));
  assign conf_ok = req_r.conf_n == '0 || (req_r.conf_m != '0 && req_r.conf_m <= req_r.conf_n);
  assign range_ok   = req_r.dopp_cnt != '0 && req_r.dopp_cnt <= 7'd64 && req_r.coh != '0
                      && req_r.coh <= COH_W'(10) && req_r.ncoh != '0 && size_legal
                      && req_r.code.len >= CODE_INT_W'(CODE_LEN_MIN)
                      && (CODE_INT_W + 1)'(req_r.code.len) <= len_limit
                      && (!req_r.code.boc_en || (CODE_INT_W + 1)'({req_r.code.len, 1'b0}) <= bin_count)
                      && req_r.dec_step != '0
                      && req_r.quant != '0 && conf_ok;

  always_ff @(posedge i_clk) begin
    busy1_r        <= i_busy;
    stream_ok1_r   <= i_fe_running && i_time_valid && stream_present(req_r.stream);
    range_ok1_r    <= range_ok;
    grid_ok1_r     <= !req_r.hand_en || (CODE_INT_W + 1)'(req_r.code.len) <= grid_limit;
    step_ok1_r     <= req_r.dec_step[31:DEC_STEP_MIN_W] != '0;
    ck1_r          <= CK_W'(req_r.coh) * CK_W'(req_r.ncoh);
    old_limit1_r   <= {req_old_r, 4'h0};
    ahead_limit1_r <= {req_word_r, 4'h0} + SIDX_W'(1 << 24);
  end

  assign ck_bins = 32'(ck1_r) << (10 + 32'(req_r.code.size));

  always_ff @(posedge i_clk) begin
    busy2_r      <= busy1_r;
    stream_ok2_r <= stream_ok1_r;
    range_ok2_r  <= range_ok1_r;
    grid_ok2_r   <= grid_ok1_r;
    step_ok2_r   <= step_ok1_r;
    size_ok2_r   <= ck_bins <= SIZE_LIMIT;
    old_ok2_r    <= !sidx_earlier(req_r.cap_idx, old_limit1_r);
    ahead_ok2_r  <= !sidx_later(req_r.cap_idx, ahead_limit1_r);
    ck_r         <= ck1_r;
  end

  assign o_ck = ck_r;

  // DECISION
  acq_refusal_e refusal;
  logic         decide;

  always_comb begin
    refusal = ACQ_REF_NONE;
    if (busy2_r) begin
      refusal = ACQ_REF_BUSY;
    end else if (!stream_ok2_r) begin
      refusal = ACQ_REF_STREAM;
    end else if (!range_ok2_r) begin
      refusal = ACQ_REF_RANGE;
    end else if (!grid_ok2_r) begin
      refusal = ACQ_REF_GRID;
    end else if (!step_ok2_r) begin
      refusal = ACQ_REF_STEP;
    end else if (!size_ok2_r) begin
      refusal = ACQ_REF_SIZE;
    end else if (!old_ok2_r) begin
      refusal = ACQ_REF_OLD;
    end else if (!ahead_ok2_r) begin
      refusal = ACQ_REF_AHEAD;
    end
  end

  assign decide = check2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check1_r <= 1'b0;
      check2_r <= 1'b0;
    end else begin
      check1_r <= check_go;
      check2_r <= check1_r;
    end
  end

  // STATUS
  // The end of a search is read from the record's header alone. The sequencer also passes on an
  // abort or a break that comes too late for the detector, which then records error 0.
  logic                done_r;
  acq_error_e          error_r;
  logic                detected_r;
  acq_refusal_e        refusal_r;
  logic         [31:0] cycles_r;
  logic                counting_r;
  rec_hdr_t            end_header;
  acq_spec_t           end_spec;
  acq_error_e          end_error;

  assign end_header = rec_hdr_t'(i_result_words[0]);
  assign end_spec   = acq_spec_t'(end_header.spec);
  assign end_error  = acq_error_e'(end_spec.error);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r      <= 1'b0;
      error_r     <= ACQ_ERR_NONE;
      detected_r  <= 1'b0;
      refusal_r   <= ACQ_REF_NONE;
      cycles_r    <= '0;
      counting_r  <= 1'b0;
      o_start     <= 1'b0;
      o_irq_done  <= 1'b0;
      o_irq_error <= 1'b0;
    end else begin
      o_start     <= 1'b0;
      o_irq_done  <= 1'b0;
      o_irq_error <= 1'b0;
      if (counting_r && cycles_r != '1) begin
        cycles_r <= cycles_r + 1'b1;
      end
      if (i_done) begin
        done_r      <= 1'b1;
        error_r     <= end_error;
        detected_r  <= end_spec.detected;
        counting_r  <= 1'b0;
        o_irq_done  <= end_error == ACQ_ERR_NONE;
        o_irq_error <= end_error != ACQ_ERR_NONE;
      end
      if (decide) begin
        refusal_r <= refusal;
        if (refusal == ACQ_REF_NONE) begin
          o_start    <= 1'b1;
          done_r     <= 1'b0;
          error_r    <= ACQ_ERR_NONE;
          detected_r <= 1'b0;
          cycles_r   <= '0;
          counting_r <= 1'b1;
        end else begin
          o_irq_error <= 1'b1;
        end
      end
    end
  end

  // CONTROL STROBES
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_abort <= 1'b0;
      o_flush <= 1'b0;
    end else begin
      o_abort <= ctrl_wr && i_reg.wdata[1];
      o_flush <= ctrl_wr && i_reg.wdata[2];
    end
  end

  // READ DATA
  logic [31:0] rdata;
  logic [$clog2(RESULT_REGS)-1:0] result_index;

  assign result_index = ofs[6:2] < 5'(RESULT_REGS) ? $clog2(RESULT_REGS)'(ofs[6:2]) : '0;

  always_comb begin
    rdata = '0;
    case (ofs)
      // The search is idle a cycle before done is set, so busy covers that cycle. Otherwise a
      // read there would find neither busy nor done.
      OFS_STATUS: begin
        rdata[0]     = i_busy || i_done;
        rdata[1]     = done_r;
        rdata[7:4]   = error_r;
        rdata[8]     = detected_r;
        rdata[15:12] = refusal_r;
      end
      OFS_CAP_LO:      rdata = req_r.cap_idx[31:0];
      OFS_CAP_HI:      rdata = {16'h0, req_r.cap_idx[SIDX_W-1:32]};
      OFS_CODE: begin
        rdata[0]     = req_r.code.mode;
        rdata[1]     = req_r.code.boc_en;
        rdata[3:2]   = req_r.stream;
        rdata[5:4]   = req_r.code.size;
        rdata[29:16] = req_r.code.len;
      end
      OFS_G1:          rdata = {2'b00, req_r.code.init1, 2'b00, req_r.code.fb1};
      OFS_G2:          rdata = {2'b00, req_r.code.init2, 2'b00, req_r.code.fb2};
      OFS_GOUT:        rdata = {2'b00, req_r.code.out2, 2'b00, req_r.code.out1};
      OFS_MEM:         rdata = 32'(req_r.code.mem_base);
      OFS_DEC_STEP:    rdata = req_r.dec_step;
      OFS_QUANT:       rdata = 32'(req_r.quant);
      OFS_DOPP_START:  rdata = req_r.dopp_start;
      OFS_DOPP_STEP:   rdata = req_r.dopp_step;
      OFS_SEARCH: begin
        rdata[6:0]   = req_r.dopp_cnt;
        rdata[9:8]   = req_r.phases_m1;
        rdata[15:12] = req_r.coh;
        rdata[20:16] = req_r.ncoh;
      end
      OFS_THRESH:      rdata = {8'h00, req_r.conf_n, req_r.conf_m, req_r.thresh};
      OFS_CHIP_RATE:   rdata = req_r.chip_rate;
      OFS_CARR_CENTER: rdata = req_r.carr_center;
      OFS_AID:         rdata = req_r.aid;
      OFS_HANDOFF: begin
        rdata[5:0]   = req_r.hand_chan;
        rdata[8]     = req_r.hand_en;
        rdata[13:9]  = req_r.hand_int;
        rdata[31:16] = req_r.hand_lead;
      end
      OFS_EXCL:        rdata = 32'(req_r.excl);
      OFS_CYCLES:      rdata = cycles_r;
      OFS_CACHE:       rdata = 32'(i_cache_valid);
      OFS_SHORT:       rdata = 32'(req_r.code.short_cycle);
      default: begin
        if (ofs >= OFS_RESULT && ofs[7:2] < 6'(32 + RESULT_REGS)) begin
          rdata = i_result_words[result_index[$clog2(RESULT_REGS)-1:1]][32*result_index[0]+:32];
        end
      end
    endcase
  end

  // RESPONSE
  // Every access is answered in the next cycle, except a start, which waits for its checks.
  reg_rsp_t rsp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r <= '0;
    end else begin
      rsp_r.vld   <= (i_reg.vld && !check_go) || decide;
      rsp_r.rdata <= reg_rd ? rdata : '0;
    end
  end

  assign o_reg = rsp_r;

  logic unused_regs;
  assign unused_regs = ^{end_header.seq, end_header.rsvd, end_header.len, end_header.rtype,
                         end_spec.outcome, end_spec.armed, end_spec.chan};

  // ASSERTIONS
`ifndef SYNTHESIS
  one_access_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reg.vld |=> !i_reg.vld);

  no_access_during_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (check1_r || check2_r) |-> !i_reg.vld);

  start_only_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_start |-> !$past(i_busy));

  start_on_present_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_start |-> stream_present(
      req_r.stream
  ));
`endif

endmodule
