// Dump queue in RAM and the formatter that turns each dump into a ten-word record.
module chb_host_dumpq
  import chb_pkg::*;
#(
    parameter int DEPTH = 64
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_dump_vld,
    input  dump_t           i_dump,
    input  logic            i_dump_loop,   // the channel was loop-owned when the dump arrived
    output logic      [6:0] o_dump_free,
    output rec_word_t       o_rec,
    output logic            o_rec_follow,  // a loop record must follow this record
    input  logic            i_ready
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int CNT_W = PTR_W + 1;
  localparam int DUMP_W = $bits(dump_t) + 1;

  logic  [ PTR_W-1:0] wr_ptr_r;
  logic  [ PTR_W-1:0] rd_ptr_r;
  logic  [ CNT_W-1:0] stored_r;  // entries in the RAM not yet read
  logic  [ CNT_W-1:0] free_r;
  logic               read_pending_r;
  logic               head_vld_r;
  dump_t              head_r;
  logic               head_loop_r;
  logic  [DUMP_W-1:0] read_data;
  logic               read_en;
  logic               pop;
  logic  [       3:0] word_r;

  // QUEUE
  assign read_en = stored_r != '0 && !read_pending_r && (!head_vld_r || pop);

  chb_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(DUMP_W)
  ) u_queue (
      .i_clk    (i_clk),
      .i_wr_en  (i_dump_vld),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data({i_dump_loop, i_dump}),
      .i_rd_en  (read_en),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(read_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r       <= '0;
      rd_ptr_r       <= '0;
      stored_r       <= '0;
      free_r         <= CNT_W'(DEPTH);
      read_pending_r <= 1'b0;
      head_vld_r     <= 1'b0;
    end else begin
      if (i_dump_vld) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (read_en) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      stored_r       <= stored_r + CNT_W'(i_dump_vld) - CNT_W'(read_en);
      free_r         <= free_r - CNT_W'(i_dump_vld) + CNT_W'(pop);
      read_pending_r <= read_en;
      if (read_pending_r) begin
        head_vld_r <= 1'b1;
      end else if (pop) begin
        head_vld_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_pending_r) begin
      {head_loop_r, head_r} <= read_data;
    end
  end

  assign o_dump_free = 7'(free_r);

  // FORMATTER
  logic     [AXI_DW-1:0] data;
  rec_hdr_t              header;

  assign header = '{
          spec: {
            3'b000,
            head_r.head.stream,
            head_r.head.restarted,
            head_r.head.first,
            head_r.head.gen,
            head_r.head.chan
          },
          seq: '0,
          rsvd: '0,
          len: REC_LEN_W'(REC_DUMP_WORDS),
          rtype: REC_DUMP
      };

  always_comb begin
    case (word_r)
      4'd0: data = header;
      4'd1: data = {head_r.head.seq, head_r.head.epoch_idx};
      4'd2: data = {17'h0, head_r.head.int_len, head_r.head.sec_idx, head_r.head.kcnt};
      4'd3: data = {head_r.head.code_rate, head_r.head.carr_rate};
      4'd4: data = {head_r.acc[2*TAP_VE+1], head_r.acc[2*TAP_VE]};
      4'd5: data = {head_r.acc[2*TAP_E+1], head_r.acc[2*TAP_E]};
      4'd6: data = {head_r.acc[2*TAP_P+1], head_r.acc[2*TAP_P]};
      4'd7: data = {head_r.acc[2*TAP_L+1], head_r.acc[2*TAP_L]};
      4'd8: data = {head_r.acc[2*TAP_VL+1], head_r.acc[2*TAP_VL]};
      default: data = {head_r.acc[2*TAP_N+1], head_r.acc[2*TAP_N]};
    endcase
  end

  always_comb begin
    o_rec      = '0;
    o_rec.vld  = head_vld_r;
    o_rec.sop  = word_r == 4'd0;
    o_rec.eop  = word_r == 4'(REC_DUMP_WORDS - 1);
    o_rec.data = data;
  end

  assign pop = head_vld_r && i_ready && o_rec.eop;
  assign o_rec_follow = head_loop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_r <= '0;
    end else if (head_vld_r && i_ready) begin
      word_r <= o_rec.eop ? 4'd0 : word_r + 1'b1;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  queue_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dump_vld |-> free_r != '0)
  else $error("dump queue overflow");

  free_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(free_r) + 32'(stored_r) + 32'(read_pending_r) + 32'(head_vld_r) == DEPTH);
`endif

endmodule
