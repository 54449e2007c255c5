// Formal wrapper of the record master on one of its rings, with a record source and a memory slave.
module chb_host_master_fv
  import chb_pkg::*;
#(
    parameter int RING      = 0,  // 0 tracking, 1 measurement
    parameter int TABLE     = 2,
    parameter int TAG_DEPTH = 8,
    parameter int MAX_LEN   = 4
) (
    input logic                 i_clk,
    input logic                 i_start,        // offer a new record
    input logic [REC_LEN_W-1:0] i_len,
    input logic [         23:3] i_start_ofs,    // ring offset after reset
    input logic [         11:3] i_base_low,
    input logic                 i_axi_awready,
    input logic                 i_axi_wready,
    input logic                 i_axi_bvalid,
    input logic [          1:0] i_axi_bresp
);

  localparam logic [23:0] MASK = 24'hFFF;  // 4 KiB ring
  localparam int SERIAL_W = 3;
  localparam int SLOTS = 4;
  localparam int SLOT_W = 2;
  localparam int COUNT_W = 4;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  // RESET
  logic [1:0] reset_edges_r = '0;
  logic       rst_n;

  always_ff @(posedge i_clk) reset_edges_r <= {reset_edges_r[0], 1'b1};

  assign rst_n = reset_edges_r[1];

  // CONFIGURATION
  // The start offset and the base stay as chosen at reset, and the base is not page aligned, so
  // bursts split at the page and at the ring end in different places.
  logic [23:0] start_ofs_r;
  logic [11:3] base_low_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      start_ofs_r <= {i_start_ofs & MASK[23:3], 3'b000};
      base_low_r  <= i_base_low;
    end
  end

  // RECORD SOURCE
  // Every word of a record carries its serial number in the sequence field, which the marker
  // keeps, so each write beat tells which record it belongs to.
  rec_word_t [          1:0] rec;
  logic      [          1:0] rec_ready;
  logic                      src_busy_r;
  logic      [REC_LEN_W-1:0] src_len_r;
  logic      [REC_LEN_W-1:0] src_word_r;
  logic      [ SERIAL_W-1:0] src_serial_r;
  logic      [REC_LEN_W-1:0] len_pick;
  logic                      src_take;
  logic                      src_last;

  assign len_pick = i_len >= REC_LEN_W'(1) && i_len <= REC_LEN_W'(MAX_LEN) ? i_len : REC_LEN_W'(1);
  assign src_take = rec[RING].vld && rec_ready[RING];
  assign src_last = src_word_r == src_len_r - 1'b1;

  always_comb begin
    rec                          = '0;
    rec[RING].vld                = src_busy_r;
    rec[RING].sop                = src_word_r == '0;
    rec[RING].eop                = src_last;
    rec[RING].data               = '0;
    rec[RING].data[7:0]          = RING == 0 ? REC_DUMP : REC_EPOCH;
    rec[RING].data[19:8]         = src_len_r;
    rec[RING].data[32+:SERIAL_W] = src_serial_r;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      src_busy_r   <= 1'b0;
      src_len_r    <= REC_LEN_W'(1);
      src_word_r   <= '0;
      src_serial_r <= '0;
    end else if (!src_busy_r) begin
      if (i_start) begin
        src_busy_r <= 1'b1;
        src_len_r  <= len_pick;
        src_word_r <= '0;
      end
    end else if (src_take) begin
      src_word_r <= src_word_r + 1'b1;
      if (src_last) begin
        src_busy_r   <= 1'b0;
        src_serial_r <= src_serial_r + 1'b1;
      end
    end
  end

  // UNIT
  // One enabled 4 KiB ring that has room for every record and is not frozen after a failed
  // marker, so every record is accepted. The other ring is disabled and offers nothing, and its
  // settings equal those of the enabled one.
  logic                awvalid;
  logic [ AXI_IDW-1:0] awid;
  logic [  AXI_AW-1:0] awaddr;
  logic [         7:0] awlen;
  logic [         2:0] awsize;
  logic [         1:0] awburst;
  logic [         3:0] awcache;
  logic [         2:0] awprot;
  logic                wvalid;
  logic [  AXI_DW-1:0] wdata;
  logic [AXI_DW/8-1:0] wstrb;
  logic                wlast;
  logic                bready;
  logic [         1:0] take;
  logic [         1:0] drop;
  logic [         1:0] accept;
  logic [        14:0] accept_bytes;
  logic [         1:0] publish;
  logic                publish_gen;
  logic [        23:0] publish_wr;
  logic [         1:0] error;
  logic [         1:0] freeze;
  logic                freeze_gen;
  logic                idle;
  logic [        23:0] wr_issue_r;
  logic                b_allowed;
  logic                bvalid;

  // The proof script elaborates the unit at this size, where parameters cannot be passed.
`ifdef CHB_FV_ELABORATED
  chb_host_master u_master (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .o_axi_awvalid (awvalid),
      .i_axi_awready (i_axi_awready),
      .o_axi_awid    (awid),
      .o_axi_awaddr  (awaddr),
      .o_axi_awlen   (awlen),
      .o_axi_awsize  (awsize),
      .o_axi_awburst (awburst),
      .o_axi_awcache (awcache),
      .o_axi_awprot  (awprot),
      .o_axi_wvalid  (wvalid),
      .i_axi_wready  (i_axi_wready),
      .o_axi_wdata   (wdata),
      .o_axi_wstrb   (wstrb),
      .o_axi_wlast   (wlast),
      .i_axi_bvalid  (bvalid),
      .o_axi_bready  (bready),
      .i_axi_bid     ('0),
      .i_axi_bresp   (i_axi_bresp),
      .i_rec         (rec),
      .o_rec_ready   (rec_ready),
      .i_enable      (2'(1 << RING)),
      .i_gen         (2'b00),
      .i_frozen      (2'b00),
      .i_mask        ({2{MASK}}),
      .i_limit       ({2{25'(MASK) - 25'd7}}),
      .i_base        ({2{28'h1, base_low_r, 3'b000}}),
      .i_wr_issue    ({2{wr_issue_r}}),
      .i_used_issue  ('0),
      .i_seq         ({2{16'(src_serial_r)}}),
      .o_take        (take),
      .o_drop        (drop),
      .o_accept      (accept),
      .o_accept_bytes(accept_bytes),
      .o_publish     (publish),
      .o_publish_gen (publish_gen),
      .o_publish_wr  (publish_wr),
      .o_error       (error),
      .o_freeze      (freeze),
      .o_freeze_gen  (freeze_gen),
      .i_quiesce     (1'b0),
      .o_idle        (idle)
  );
`else
  chb_host_master #(
      .TABLE    (TABLE),
      .TAG_DEPTH(TAG_DEPTH)
  ) u_master (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .o_axi_awvalid (awvalid),
      .i_axi_awready (i_axi_awready),
      .o_axi_awid    (awid),
      .o_axi_awaddr  (awaddr),
      .o_axi_awlen   (awlen),
      .o_axi_awsize  (awsize),
      .o_axi_awburst (awburst),
      .o_axi_awcache (awcache),
      .o_axi_awprot  (awprot),
      .o_axi_wvalid  (wvalid),
      .i_axi_wready  (i_axi_wready),
      .o_axi_wdata   (wdata),
      .o_axi_wstrb   (wstrb),
      .o_axi_wlast   (wlast),
      .i_axi_bvalid  (bvalid),
      .o_axi_bready  (bready),
      .i_axi_bid     ('0),
      .i_axi_bresp   (i_axi_bresp),
      .i_rec         (rec),
      .o_rec_ready   (rec_ready),
      .i_enable      (2'(1 << RING)),
      .i_gen         (2'b00),
      .i_frozen      (2'b00),
      .i_mask        ({2{MASK}}),
      .i_limit       ({2{25'(MASK) - 25'd7}}),
      .i_base        ({2{28'h1, base_low_r, 3'b000}}),
      .i_wr_issue    ({2{wr_issue_r}}),
      .i_used_issue  ('0),
      .i_seq         ({2{16'(src_serial_r)}}),
      .o_take        (take),
      .o_drop        (drop),
      .o_accept      (accept),
      .o_accept_bytes(accept_bytes),
      .o_publish     (publish),
      .o_publish_gen (publish_gen),
      .o_publish_wr  (publish_wr),
      .o_error       (error),
      .o_freeze      (freeze),
      .o_freeze_gen  (freeze_gen),
      .i_quiesce     (1'b0),
      .o_idle        (idle)
  );
`endif

  // RING OFFSET
  // Advanced by each accepted record, as the ring does.
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      wr_issue_r <= start_ofs_r;
    end else if (accept[RING]) begin
      wr_issue_r <= (wr_issue_r + 24'(accept_bytes)) & MASK;
    end
  end

  // MEMORY SLAVE
  // A response is given only for a burst whose address and last beat have both arrived, and
  // responses come in the order of the bursts.
  logic               aw_done;
  logic               w_done;
  logic               b_done;
  logic [COUNT_W-1:0] aw_count_r;
  logic [COUNT_W-1:0] wlast_count_r;
  logic [COUNT_W-1:0] b_count_r;

  assign aw_done   = awvalid && i_axi_awready;
  assign w_done    = wvalid && i_axi_wready;
  assign b_allowed = aw_count_r != b_count_r && wlast_count_r != b_count_r;
  assign bvalid    = i_axi_bvalid && b_allowed;
  assign b_done    = bvalid && bready;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      aw_count_r    <= '0;
      wlast_count_r <= '0;
      b_count_r     <= '0;
    end else begin
      aw_count_r    <= aw_count_r + COUNT_W'(aw_done);
      wlast_count_r <= wlast_count_r + COUNT_W'(w_done && wlast);
      b_count_r     <= b_count_r + COUNT_W'(b_done);
    end
  end

  // BURST OWNERS
  // The record and kind of every burst whose last beat has gone, oldest first.
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              marker;
  } owner_t;

  owner_t [TAG_DEPTH-1:0] owner_r;
  logic [$clog2(TAG_DEPTH)-1:0] owner_wr_r;
  logic [$clog2(TAG_DEPTH)-1:0] owner_rd_r;
  owner_t w_owner;
  owner_t b_owner;

  assign w_owner = '{slot: wdata[32+:SLOT_W], marker: wdata[7:0] == REC_LOST};
  assign b_owner = owner_r[owner_rd_r];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      owner_wr_r <= '0;
      owner_rd_r <= '0;
    end else begin
      if (w_done && wlast) begin
        owner_r[owner_wr_r] <= w_owner;
        owner_wr_r          <= owner_wr_r + 1'b1;
      end
      if (b_done) begin
        owner_rd_r <= owner_rd_r + 1'b1;
      end
    end
  end

  // RECORDS IN FLIGHT
  // Per record: its length, start offset, data beats written, bursts ended and answered, any
  // error answer, and the answer to its marker.
  logic [   SLOTS-1:0][REC_LEN_W-1:0] len_r;
  logic [   SLOTS-1:0][         23:0] ofs_r;
  logic [   SLOTS-1:0][REC_LEN_W-1:0] beats_r;
  logic [   SLOTS-1:0][  COUNT_W-1:0] bursts_r;
  logic [   SLOTS-1:0][  COUNT_W-1:0] answers_r;
  logic [   SLOTS-1:0]                err_r;
  logic [   SLOTS-1:0]                mark_ok_r;
  logic [   SLOTS-1:0]                mark_err_r;
  logic [SERIAL_W-1:0]                acc_serial_r;
  logic [SERIAL_W-1:0]                pub_serial_r;
  logic [  SLOT_W-1:0]                src_slot;
  logic [  SLOT_W-1:0]                acc_slot;
  logic [  SLOT_W-1:0]                pub_slot;

  assign src_slot = src_serial_r[SLOT_W-1:0];
  assign acc_slot = acc_serial_r[SLOT_W-1:0];
  assign pub_slot = pub_serial_r[SLOT_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      acc_serial_r <= '0;
      pub_serial_r <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (!src_busy_r && i_start && src_slot == SLOT_W'(slot)) begin
          len_r[slot]      <= len_pick;
          beats_r[slot]    <= '0;
          bursts_r[slot]   <= '0;
          answers_r[slot]  <= '0;
          err_r[slot]      <= 1'b0;
          mark_ok_r[slot]  <= 1'b0;
          mark_err_r[slot] <= 1'b0;
        end
        if (accept[RING] && acc_slot == SLOT_W'(slot)) begin
          ofs_r[slot] <= wr_issue_r;
        end
        if (w_done && !w_owner.marker && w_owner.slot == SLOT_W'(slot)) begin
          beats_r[slot] <= beats_r[slot] + 1'b1;
          if (wlast) begin
            bursts_r[slot] <= bursts_r[slot] + 1'b1;
          end
        end
        if (b_done && b_owner.slot == SLOT_W'(slot)) begin
          if (!b_owner.marker) begin
            answers_r[slot] <= answers_r[slot] + 1'b1;
            if (i_axi_bresp != RESP_OKAY) begin
              err_r[slot] <= 1'b1;
            end
          end else if (i_axi_bresp == RESP_OKAY) begin
            mark_ok_r[slot] <= 1'b1;
          end else begin
            mark_err_r[slot] <= 1'b1;
          end
        end
      end
      acc_serial_r <= acc_serial_r + SERIAL_W'(accept[RING]);
      pub_serial_r <= pub_serial_r + SERIAL_W'(publish[RING] || freeze[RING]);
    end
  end

  // ASSERTIONS
  logic        record_answered;
  logic [23:0] record_end;

  assign record_answered = beats_r[pub_slot] == len_r[pub_slot]
      && answers_r[pub_slot] == bursts_r[pub_slot];
  assign record_end = (ofs_r[pub_slot] + {9'h0, len_r[pub_slot], 3'b000}) & MASK;

  publish_after_accept :
  assert property (@(posedge i_clk) !(rst_n && (publish[RING] || freeze[RING]))
      || pub_serial_r != acc_serial_r);

  publish_whole_record :
  assert property (@(posedge i_clk) !(rst_n && publish[RING]) || record_answered);

  publish_okay :
  assert property (@(posedge i_clk)
      !(rst_n && publish[RING]) || !err_r[pub_slot] || mark_ok_r[pub_slot]);

  publish_offset :
  assert property (@(posedge i_clk) !(rst_n && publish[RING]) || publish_wr == record_end);

  freeze_after_failed_marker :
  assert property (@(posedge i_clk) !(rst_n && freeze[RING])
      || record_answered && err_r[pub_slot] && mark_err_r[pub_slot]);

  other_ring_quiet :
  assert property (@(posedge i_clk) !rst_n || (publish[1-RING] == 1'b0 && freeze[1-RING] == 1'b0));

  // COVER
  // The bounded check means something only if these are reached within its depth.
  marker_published :
  cover property (@(posedge i_clk) rst_n && publish[RING] && err_r[pub_slot]);

  ring_frozen :
  cover property (@(posedge i_clk) rst_n && freeze[RING]);

  second_record_published :
  cover property (@(posedge i_clk) rst_n && publish[RING] && pub_serial_r == SERIAL_W'(1));

endmodule
