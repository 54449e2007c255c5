// AXI4 write master that puts whole records into the two memory rings.
module chb_host_master
  import chb_pkg::*;
#(
    parameter int TABLE     = 4,  // records in flight
    parameter int TAG_DEPTH = 64  // bursts in flight
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    // AXI4 write master
    output logic                                 o_axi_awvalid,
    input  logic                                 i_axi_awready,
    output logic      [ AXI_IDW-1:0]             o_axi_awid,
    output logic      [  AXI_AW-1:0]             o_axi_awaddr,
    output logic      [         7:0]             o_axi_awlen,
    output logic      [         2:0]             o_axi_awsize,
    output logic      [         1:0]             o_axi_awburst,
    output logic      [         3:0]             o_axi_awcache,
    output logic      [         2:0]             o_axi_awprot,
    output logic                                 o_axi_wvalid,
    input  logic                                 i_axi_wready,
    output logic      [  AXI_DW-1:0]             o_axi_wdata,
    output logic      [AXI_DW/8-1:0]             o_axi_wstrb,
    output logic                                 o_axi_wlast,
    input  logic                                 i_axi_bvalid,
    output logic                                 o_axi_bready,
    input  logic      [ AXI_IDW-1:0]             i_axi_bid,
    input  logic      [         1:0]             i_axi_bresp,
    // Record streams, 0 tracking and 1 measurement
    input  rec_word_t [         1:0]             i_rec,
    output logic      [         1:0]             o_rec_ready,
    // Ring state
    input  logic      [         1:0]             i_enable,
    input  logic      [         1:0]             i_gen,
    input  logic      [         1:0]             i_frozen,
    input  logic      [         1:0][      23:0] i_mask,
    input  logic      [         1:0][      24:0] i_limit,
    input  logic      [         1:0][AXI_AW-1:0] i_base,
    input  logic      [         1:0][      23:0] i_wr_issue,
    input  logic      [         1:0][      23:0] i_used_issue,
    input  logic      [         1:0][ SEQ_W-1:0] i_seq,
    output logic      [         1:0]             o_take,
    output logic      [         1:0]             o_drop,
    output logic      [         1:0]             o_lost,
    output logic      [         1:0]             o_accept,
    output logic      [        14:0]             o_accept_bytes,
    output logic      [         1:0]             o_publish,
    output logic                                 o_publish_gen,
    output logic      [        23:0]             o_publish_wr,
    output logic      [         1:0]             o_error,
    output logic      [         1:0]             o_freeze,
    output logic                                 o_freeze_gen,
    input  logic                                 i_quiesce,
    output logic                                 o_idle,
    output logic      [         1:0]             o_ring_busy      // bursts to send or answer
);

  localparam int IDX_W = $clog2(TABLE);
  localparam int CNT_W = $clog2(TABLE + 1);
  localparam int OUT_W = 6;
  localparam int TAG_CNT_W = $clog2(TAG_DEPTH + 1);
  localparam int LOW_W = 8;  // a burst moves the offset by at most 128 bytes
  localparam logic [1:0] RESP_OKAY = 2'b00;

  typedef enum logic [2:0] {
    M_SELECT,
    M_CHECK,
    M_DROP,
    M_SETUP,
    M_BURST,
    M_MARKER
  } state_e;

  typedef enum logic [1:0] {
    MARK_NONE,
    MARK_SENT
  } mark_e;

  typedef struct packed {
    logic              vld;
    logic              ring;
    logic              gen;
    logic [AXI_AW-1:0] addr;
    logic [23:0]       end_ofs;
    logic [AXI_DW-1:0] header;
    logic              issued;    // every burst of the record has its AW accepted
    logic [OUT_W-1:0]  out;       // bursts without a response
    logic              err;
    mark_e             mark;
    logic              mark_err;
  } entry_t;

  typedef struct packed {
    logic [IDX_W-1:0] idx;
    logic             marker;
  } tag_t;

  state_e                     state_r;
  state_e                     return_r;
  logic                       ring_r;
  logic                       last_ring_r;
  logic      [    AXI_DW-1:0] header_r;
  logic      [ REC_LEN_W-1:0] len_r;
  logic      [ REC_LEN_W-1:0] rem_r;
  logic                       first_r;
  logic      [          23:0] off_r;
  logic      [    AXI_AW-1:0] addr_r;
  logic      [    AXI_AW-1:0] base_r;  // ring of the current record, taken at accept
  logic      [          23:0] mask_r;
  logic      [      23:LOW_W] off_up_r;  // off_r[23:LOW_W] + 1
  logic      [AXI_AW-1:LOW_W] addr_up_r;  // addr_r[AXI_AW-1:LOW_W] + 1
  logic      [           4:0] beats_left_r;
  logic                       awvalid_r;
  logic      [    AXI_AW-1:0] awaddr_r;
  logic      [           7:0] awlen_r;
  logic      [     IDX_W-1:0] cur_r;
  entry_t    [     TABLE-1:0] table_r;
  logic      [     IDX_W-1:0] head_r;
  logic      [     IDX_W-1:0] tail_r;
  logic      [     CNT_W-1:0] count_r;

  // SELECTION
  logic                       cand_0;
  logic                       cand_1;
  logic                       pick;
  rec_word_t                  rec;
  logic      [    AXI_DW-1:0] seq_header;
  logic      [          24:0] need;
  logic                       drop_now;
  logic                       full_r;
  logic                       start_enable_r;
  logic      [    AXI_AW-1:0] start_addr_r;
  logic                       check_ready_r;
  logic                       checking;
  logic                       table_full;

  assign cand_0 = i_rec[0].vld;
  assign cand_1 = i_rec[1].vld;
  assign pick = cand_1 && (!cand_0 || !last_ring_r);
  assign rec = i_rec[ring_r];
  assign table_full = count_r == CNT_W'(TABLE);
  assign seq_header = {i_rec[pick].data[63:48], i_seq[pick], i_rec[pick].data[31:0]};
  assign need = {1'b0, i_used_issue[ring_r]} + {10'h000, len_r, 3'b000};
  assign drop_now = !i_enable[ring_r] || !start_enable_r || i_frozen[ring_r] || i_quiesce || full_r;

  // The space check is registered, so a record spends two cycles in M_CHECK and decides in
  // the second one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r        <= 1'b0;
      check_ready_r <= 1'b0;
    end else begin
      full_r        <= need > i_limit[ring_r];
      check_ready_r <= state_r == M_CHECK;
    end
  end

  // HEAD OF THE TABLE
  entry_t head;
  logic   head_done;
  logic   head_skip_marker;
  logic   head_frozen;
  logic   marker_req;
  logic   retire;

  assign head = table_r[head_r];
  assign head_done = head.vld && head.issued && head.out == '0;
  assign head_skip_marker = i_frozen[head.ring] || i_gen[head.ring] != head.gen ||
                            !i_enable[head.ring];
  assign head_frozen = i_frozen[head.ring] && i_gen[head.ring] == head.gen && i_enable[head.ring];
  assign marker_req = head_done && head.err && head.mark == MARK_NONE && !head_skip_marker;
  assign retire = head_done && (!head.err || head.mark == MARK_SENT || head_skip_marker);

  // BURST SIZE
  // The bursts follow the base and size the record was taken with, so a ring disabled and moved
  // under a record in flight never sends it outside that ring.
  // A burst ends at 16 beats, at the 4 KiB page, at the ring end or at the end of the record.
  logic [20:0] end_words_m1;
  logic [ 4:0] beats;
  logic [ 4:0] to_end;
  logic [ 4:0] to_page;
  logic        end_near;
  logic        page_near;
  logic        wraps;

  assign end_words_m1 = 21'((~off_r & mask_r) >> 3);
  assign end_near     = end_words_m1[20:4] == '0;
  assign to_end       = {1'b0, end_words_m1[3:0]} + 5'd1;
  assign page_near    = addr_r[11:7] == 5'b11111;
  assign to_page      = {1'b0, ~addr_r[6:3]} + 5'd1;

  always_comb begin
    beats = rem_r > REC_LEN_W'(16) ? 5'd16 : 5'(rem_r);
    if (end_near && to_end < beats) begin
      beats = to_end;
    end
    if (page_near && to_page < beats) begin
      beats = to_page;
    end
  end

  assign wraps = end_near && beats == to_end;

  // NEXT BURST ADDRESS
  // Only the low byte takes the burst length. Its carry picks the upper part or
  // the upper part plus one, kept ready in a register, so no wide add follows
  // the burst size.
  logic [       LOW_W:0] off_low_sum;
  logic [       LOW_W:0] addr_low_sum;
  logic [          23:0] off_next;
  logic [    AXI_AW-1:0] addr_next;
  logic [    AXI_AW-1:0] addr_start;
  logic [AXI_AW-1:LOW_W] addr_start_up;

  assign off_low_sum = {1'b0, off_r[LOW_W-1:0]} + {1'b0, beats, 3'b000};
  assign addr_low_sum = {1'b0, addr_r[LOW_W-1:0]} + {1'b0, beats, 3'b000};
  assign off_next = {off_low_sum[LOW_W] ? off_up_r : off_r[23:LOW_W], off_low_sum[LOW_W-1:0]};
  assign addr_next = {
    addr_low_sum[LOW_W] ? addr_up_r : addr_r[AXI_AW-1:LOW_W], addr_low_sum[LOW_W-1:0]
  };
  // The start address is summed in the first cycle of M_CHECK and used in the second, so the
  // wide add does not follow the ring choice in one cycle. A ring that was disabled in the
  // first cycle counts as disabled for the record, because enabling clears the write offset
  // under the sum.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_enable_r <= 1'b0;
      start_addr_r   <= '0;
    end else begin
      start_enable_r <= i_enable[ring_r];
      start_addr_r   <= i_base[ring_r] + AXI_AW'(i_wr_issue[ring_r]);
    end
  end

  assign addr_start    = start_addr_r;
  assign addr_start_up = start_addr_r[AXI_AW-1:LOW_W] + 1'b1;

  // WRITE DATA QUEUE
  logic            wq_push;
  logic            wq_ready;
  logic [AXI_DW:0] wq_data;
  logic            wq_valid;
  logic [AXI_DW:0] wq_head;
  logic [     1:0] wq_count;

  chb_fifo #(
      .WIDTH(AXI_DW + 1),
      .DEPTH(2)
  ) u_wdata (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(wq_push),
      .o_ready(wq_ready),
      .i_data (wq_data),
      .o_valid(wq_valid),
      .i_ready(i_axi_wready),
      .o_data (wq_head),
      .o_count(wq_count)
  );

  // The valid and ready outputs are flops that follow the queue counts, so no input reaches
  // them in the same cycle.
  logic wvalid_r;
  logic bready_r;

  assign o_axi_wvalid = wvalid_r;
  assign o_axi_wdata  = wq_head[AXI_DW-1:0];
  assign o_axi_wlast  = wq_head[AXI_DW];
  assign o_axi_wstrb  = '1;

  // RESPONSE TAGS
  logic                 aw_done;
  logic                 tag_ready;
  tag_t                 tag_in;
  logic                 tag_valid;
  tag_t                 tag_out;
  logic [TAG_CNT_W-1:0] tag_count;
  logic                 b_done;
  logic                 b_error;
  logic                 marker_state;

  assign aw_done      = awvalid_r && i_axi_awready;
  assign marker_state = state_r == M_MARKER;
  assign tag_in       = '{idx: marker_state ? head_r : cur_r, marker: marker_state};

  chb_fifo #(
      .WIDTH($bits(tag_t)),
      .DEPTH(TAG_DEPTH)
  ) u_tags (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(aw_done),
      .o_ready(tag_ready),
      .i_data (tag_in),
      .o_valid(tag_valid),
      .i_ready(i_axi_bvalid),
      .o_data (tag_out),
      .o_count(tag_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wvalid_r <= 1'b0;
      bready_r <= 1'b0;
    end else begin
      wvalid_r <= wq_push || wq_count > 2'd1 || (wq_valid && !i_axi_wready);
      bready_r <= aw_done || tag_count > TAG_CNT_W'(1) || (tag_valid && !i_axi_bvalid);
    end
  end

  assign o_axi_bready = bready_r;
  assign b_done       = i_axi_bvalid && tag_valid;
  assign b_error      = b_done && i_axi_bresp != RESP_OKAY;

  // SEQUENCER
  logic burst_w_beat;
  logic burst_w_last;
  logic burst_end;
  logic marker_w;
  logic take;
  logic accept;
  logic marker_first;

  assign burst_w_beat = state_r == M_BURST && beats_left_r != '0 && rec.vld && wq_ready;
  assign burst_w_last = burst_w_beat && beats_left_r == 5'd1;
  assign burst_end    = state_r == M_BURST && (!awvalid_r || aw_done) &&
                        (beats_left_r == '0 || burst_w_last);
  assign marker_w = state_r == M_MARKER && beats_left_r != '0 && wq_ready;
  // A record waiting for a table entry lets a pending marker go first, because the marker is
  // what frees the oldest entry.
  assign checking = state_r == M_CHECK && check_ready_r;
  assign marker_first = checking && marker_req && !drop_now;
  assign take = checking && !marker_first && (drop_now || !table_full);
  assign accept = take && !drop_now;

  always_comb begin
    wq_push = 1'b0;
    wq_data = '0;
    if (burst_w_beat) begin
      wq_push = 1'b1;
      wq_data = {burst_w_last, first_r ? header_r : rec.data};
    end else if (marker_w) begin
      wq_push = 1'b1;
      wq_data = {1'b1, 8'h00, head.header[7:0], head.header[47:8], REC_LOST};
    end
  end

  always_comb begin
    o_rec_ready = '0;
    if (state_r == M_DROP || (take && drop_now) || burst_w_beat) begin
      o_rec_ready[ring_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= M_SELECT;
      return_r     <= M_SELECT;
      ring_r       <= 1'b0;
      last_ring_r  <= 1'b1;
      header_r     <= '0;
      len_r        <= '0;
      rem_r        <= '0;
      first_r      <= 1'b0;
      off_r        <= '0;
      addr_r       <= '0;
      base_r       <= '0;
      mask_r       <= '0;
      off_up_r     <= '0;
      addr_up_r    <= '0;
      beats_left_r <= '0;
      awvalid_r    <= 1'b0;
      awaddr_r     <= '0;
      awlen_r      <= '0;
      cur_r        <= '0;
    end else begin
      if (aw_done) begin
        awvalid_r <= 1'b0;
      end
      if (burst_w_beat || marker_w) begin
        beats_left_r <= beats_left_r - 1'b1;
      end
      if (burst_w_beat) begin
        first_r <= 1'b0;
      end

      case (state_r)
        M_SELECT: begin
          if (marker_req) begin
            awvalid_r    <= 1'b1;
            awaddr_r     <= head.addr;
            awlen_r      <= '0;
            beats_left_r <= 5'd1;
            return_r     <= M_SELECT;
            state_r      <= M_MARKER;
          end else if (cand_0 || cand_1) begin
            ring_r   <= pick;
            header_r <= seq_header;
            len_r    <= i_rec[pick].data[19:8];
            state_r  <= M_CHECK;
          end
        end
        M_CHECK: begin
          if (take) begin
            last_ring_r <= ring_r;
          end
          if (marker_first) begin
            awvalid_r    <= 1'b1;
            awaddr_r     <= head.addr;
            awlen_r      <= '0;
            beats_left_r <= 5'd1;
            return_r     <= M_CHECK;
            state_r      <= M_MARKER;
          end else if (take && drop_now) begin
            state_r <= rec.eop ? M_SELECT : M_DROP;
          end else if (accept) begin
            cur_r     <= tail_r;
            off_r     <= i_wr_issue[ring_r];
            off_up_r  <= i_wr_issue[ring_r][23:LOW_W] + 1'b1;
            addr_r    <= addr_start;
            addr_up_r <= addr_start_up;
            base_r    <= i_base[ring_r];
            mask_r    <= i_mask[ring_r];
            rem_r     <= len_r;
            first_r   <= 1'b1;
            state_r   <= M_SETUP;
          end
        end
        M_DROP: begin
          if (rec.vld && rec.eop) begin
            state_r <= M_SELECT;
          end
        end
        M_SETUP: begin
          if (marker_req) begin
            awvalid_r    <= 1'b1;
            awaddr_r     <= head.addr;
            awlen_r      <= '0;
            beats_left_r <= 5'd1;
            return_r     <= M_SETUP;
            state_r      <= M_MARKER;
          end else begin
            awvalid_r    <= 1'b1;
            awaddr_r     <= addr_r;
            awlen_r      <= 8'(beats - 1'b1);
            beats_left_r <= beats;
            rem_r        <= rem_r - REC_LEN_W'(beats);
            if (wraps) begin
              off_r     <= '0;
              off_up_r  <= (24 - LOW_W)'(1);
              addr_r    <= base_r;
              addr_up_r <= base_r[AXI_AW-1:LOW_W] + 1'b1;
            end else begin
              off_r     <= off_next & mask_r;
              off_up_r  <= off_low_sum[LOW_W] ? off_up_r + 1'b1 : off_up_r;
              addr_r    <= addr_next;
              addr_up_r <= addr_low_sum[LOW_W] ? addr_up_r + 1'b1 : addr_up_r;
            end
            state_r <= M_BURST;
          end
        end
        M_BURST: begin
          if (burst_end) begin
            state_r <= rem_r == '0 ? M_SELECT : M_SETUP;
          end
        end
        default: begin
          if ((!awvalid_r || aw_done) && (beats_left_r == '0 || marker_w)) begin
            state_r <= return_r;
          end
        end
      endcase
    end
  end

  // RECORD TABLE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_r <= '0;
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      if (accept) begin
        table_r[tail_r] <= '{
            vld: 1'b1,
            ring: ring_r,
            gen: i_gen[ring_r],
            addr: addr_start,
            end_ofs: (i_wr_issue[ring_r] + {9'h000, len_r, 3'b000}) & i_mask[ring_r],
            header: header_r,
            issued: 1'b0,
            out: '0,
            err: 1'b0,
            mark: MARK_NONE,
            mark_err: 1'b0
        };
        tail_r <= tail_r + 1'b1;
      end

      if (burst_end && rem_r == '0) begin
        table_r[cur_r].issued <= 1'b1;
      end
      if (aw_done && marker_state) begin
        table_r[head_r].mark <= MARK_SENT;
      end

      for (int e = 0; e < TABLE; e++) begin
        if (!(accept && tail_r == IDX_W'(e))) begin
          table_r[e].out <= table_r[e].out + OUT_W'(aw_done && tag_in.idx == IDX_W'(e)) -
              OUT_W'(b_done && tag_out.idx == IDX_W'(e));
        end
      end

      if (b_error) begin
        if (tag_out.marker) begin
          table_r[tag_out.idx].mark_err <= 1'b1;
        end else begin
          table_r[tag_out.idx].err <= 1'b1;
        end
      end

      if (retire) begin
        table_r[head_r].vld <= 1'b0;
        head_r              <= head_r + 1'b1;
      end

      count_r <= count_r + CNT_W'(accept) - CNT_W'(retire);
    end
  end

  // RING EVENTS
  always_comb begin
    o_take           = '0;
    o_drop           = '0;
    o_lost           = '0;
    o_accept         = '0;
    o_publish        = '0;
    o_error          = '0;
    o_freeze         = '0;
    o_take[ring_r]   = take;
    o_drop[ring_r]   = take && drop_now;
    o_accept[ring_r] = accept;
    o_accept_bytes   = {len_r, 3'b000};
    o_publish_wr     = head.end_ofs;
    o_publish_gen    = head.gen;
    o_freeze_gen     = head.gen;
    if (retire && !head_skip_marker) begin
      if (!head.err || !head.mark_err) begin
        o_publish[head.ring] = 1'b1;
      end else begin
        o_freeze[head.ring] = 1'b1;
      end
    end
    // Records behind the one that froze the ring retire unpublished and count as drops.
    if (retire && head_frozen) begin
      o_lost[head.ring] = 1'b1;
    end
    if (b_error) begin
      o_error[table_r[tag_out.idx].ring] = 1'b1;
    end
  end

  // AXI CONSTANTS
  assign o_axi_awvalid = awvalid_r;
  assign o_axi_awaddr = awaddr_r;
  assign o_axi_awlen = awlen_r;
  assign o_axi_awid = '0;
  assign o_axi_awsize = 3'd3;
  assign o_axi_awburst = 2'b01;
  assign o_axi_awcache = 4'b0011;
  assign o_axi_awprot = 3'b000;

  assign o_idle = i_quiesce && count_r == '0 && !wq_valid && !awvalid_r &&
                  (state_r == M_SELECT || state_r == M_CHECK || state_r == M_DROP);

  // RING ACTIVITY
  // A record keeps its ring busy until every burst has its response and no marker is due. A
  // marker is due only for a record of the enabled, unfrozen ring generation it was taken for.
  always_comb begin
    o_ring_busy = '0;
    for (int e = 0; e < TABLE; e++) begin
      logic marker_due;
      marker_due = table_r[e].err && table_r[e].mark == MARK_NONE && i_enable[table_r[e].ring] &&
          !i_frozen[table_r[e].ring] && i_gen[table_r[e].ring] == table_r[e].gen;
      if (table_r[e].vld && (!table_r[e].issued || table_r[e].out != '0 || marker_due)) begin
        o_ring_busy[table_r[e].ring] = 1'b1;
      end
    end
    if (state_r == M_MARKER) begin
      o_ring_busy[head.ring] = 1'b1;
    end
  end

  logic unused_master;
  assign unused_master = ^{i_axi_bid, rec.sop};

  // ASSERTIONS
`ifndef SYNTHESIS
  aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      o_axi_awaddr
  ) && $stable(
      o_axi_awlen
  ));

  w_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
      o_axi_wdata
  ) && $stable(
      o_axi_wlast
  ));

  valid_ready_follow_queues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wvalid_r == wq_valid && bready_r == tag_valid);

  aw_no_page_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid |-> 13'(o_axi_awaddr[11:0]) + (13'(o_axi_awlen) + 13'd1) * 13'd8 <= 13'd4096);

  aw_max_16 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_awvalid |-> o_axi_awlen < 8'd16);

  tags_have_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_done |-> tag_ready);

  no_unexpected_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_bvalid |-> tag_valid);

  record_length_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      burst_w_beat |-> rec.eop == (burst_w_last && rem_r == '0));

  record_starts_with_sop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == M_SELECT && !marker_req && (cand_0 || cand_1) |-> i_rec[pick].sop);

  start_address_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> start_addr_r == i_base[ring_r] + AXI_AW'(i_wr_issue[ring_r]));

  upper_parts_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == M_SETUP |-> off_up_r == off_r[23:LOW_W] + 1'b1
      && addr_up_r == addr_r[AXI_AW-1:LOW_W] + 1'b1);

  lost_not_published :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_lost & o_publish) == '0);

  publish_after_responses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |o_publish |-> head.out == '0 && head.issued);

  wlast_on_last_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wq_push && state_r == M_BURST |-> wq_data[AXI_DW] == (beats_left_r == 5'd1));
`endif

endmodule
