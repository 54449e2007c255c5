// Dump queue and the formatter that turns each dump into a ten-word record.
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

  localparam int CNT_W = $clog2(DEPTH) + 1;
  localparam int DUMP_W = $bits(dump_t) + 1;

  logic  [ CNT_W-1:0] free;
  logic               head_vld;
  logic  [DUMP_W-1:0] head_data;
  dump_t              head_dump;
  logic               head_loop;
  logic               pop;
  logic  [       3:0] word_r;

  // QUEUE
  chb_ram_queue #(
      .DEPTH(DEPTH),
      .WIDTH(DUMP_W)
  ) u_queue (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_take    (i_dump_vld),
      .i_data    ({i_dump_loop, i_dump}),
      .o_free    (free),
      .o_head_vld(head_vld),
      .o_head    (head_data),
      .i_issue   (pop)
  );

  assign {head_loop, head_dump} = head_data;

  assign o_dump_free = 7'(free);

  // FORMATTER
  logic     [AXI_DW-1:0] data;
  rec_hdr_t              header;

  assign header = '{
          spec: {
            2'b00,
            head_dump.head.stream,
            head_dump.head.restarted,
            head_dump.head.first,
            head_dump.head.gen,
            head_dump.head.chan
          },
          seq: '0,
          rsvd: '0,
          len: REC_LEN_W'(REC_DUMP_WORDS),
          rtype: REC_DUMP
      };

  always_comb begin
    case (word_r)
      4'd0: data = header;
      4'd1: data = {head_dump.head.seq, head_dump.head.epoch_idx};
      4'd2: data = {17'h0, head_dump.head.int_len, head_dump.head.sec_idx, head_dump.head.kcnt};
      4'd3: data = {head_dump.head.code_rate, head_dump.head.carr_rate};
      4'd4: data = {head_dump.acc[2*TAP_VE+1], head_dump.acc[2*TAP_VE]};
      4'd5: data = {head_dump.acc[2*TAP_E+1], head_dump.acc[2*TAP_E]};
      4'd6: data = {head_dump.acc[2*TAP_P+1], head_dump.acc[2*TAP_P]};
      4'd7: data = {head_dump.acc[2*TAP_L+1], head_dump.acc[2*TAP_L]};
      4'd8: data = {head_dump.acc[2*TAP_VL+1], head_dump.acc[2*TAP_VL]};
      default: data = {head_dump.acc[2*TAP_N+1], head_dump.acc[2*TAP_N]};
    endcase
  end

  always_comb begin
    o_rec      = '0;
    o_rec.vld  = head_vld;
    o_rec.sop  = word_r == 4'd0;
    o_rec.eop  = word_r == 4'(REC_DUMP_WORDS - 1);
    o_rec.data = data;
  end

  assign pop = head_vld && i_ready && o_rec.eop;
  assign o_rec_follow = head_loop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_r <= '0;
    end else if (head_vld && i_ready) begin
      word_r <= o_rec.eop ? 4'd0 : word_r + 1'b1;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  queue_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dump_vld |-> free != '0)
  else $error("dump queue overflow");
`endif

endmodule
