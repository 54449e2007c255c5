// Formal wrapper of the transform's frame queues, with both pipelines replaced by fixed delays.
module chb_fft_fv
  import chb_pkg::*;
  import chb_acq_pkg::*;
  import chb_fft_pkg::*;
#(
    parameter int MIN_FRAME_W = 1,
    parameter int FRAMES      = 4
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_abort,
    input logic                        i_frame_try,
    input logic       [FFT_SIZE_W-1:0] i_size,
    input logic                        i_code_row,
    input logic       [    SLOT_W-1:0] i_slot,
    input frame_exp_t                  i_exp,
    input row_tag_t                    i_tag,
    input logic                        i_pick
);

  // Latencies of the stand-in pipelines (chb_fft_pipe_delay.sv), and the ages in cycles of a
  // point at the cache access and at the cell output, counted from its cycle at the input.
  localparam int FWD_LATENCY = 4;
  localparam int INV_LATENCY = 2;
  localparam int ACCESS_AGE = FWD_LATENCY + 2;
  localparam int INV_OUT_AGE = FWD_LATENCY + INV_LATENCY + 7;
  localparam int CELL_AGE = INV_OUT_AGE + 1;
  localparam int AGE_W = $clog2(CELL_AGE + (1 << (MIN_FRAME_W + 2)) + 1);
  localparam int COUNT_W = $clog2(FRAMES + 2);

  // RESET
  // The first two cycles are a reset, and later resets are free.
  logic [1:0] reset_edges_r = '0;
  logic       rst_n;

  always_ff @(posedge i_clk) reset_edges_r <= {reset_edges_r[0], 1'b1};

  assign rst_n = reset_edges_r[1] && i_rst_n;

  // FRAMES IN
  // Frames of 2^MIN_FRAME_W to 4 * 2^MIN_FRAME_W points, each point in the cycle after the one
  // before, with any gap between frames. Only the first point's frame fields are defined. An
  // abort ends the frame in flight. A data frame takes the slot and size of the last code row,
  // as the frames of a search do, so it never reads a spectrum that was not written.
  logic                     code_seen_r;
  logic    [    SLOT_W-1:0] code_slot_r;
  logic    [FFT_SIZE_W-1:0] code_size_r;
  logic                     gen_act_r;
  logic    [    FFT_AW-1:0] gen_pos_r;
  logic    [FFT_SIZE_W-1:0] gen_size_r;
  logic                     gen_code_row_r;
  logic                     go;
  logic    [FFT_SIZE_W-1:0] start_size;
  logic    [    SLOT_W-1:0] start_slot;
  logic    [FFT_SIZE_W-1:0] size;
  logic    [    FFT_AW-1:0] pos;
  logic    [    FFT_AW-1:0] last;
  logic                     code_row;
  fft_pt_t                  pt;

  assign go = rst_n && !i_abort && (gen_act_r || i_frame_try && (i_code_row || code_seen_r));
  assign start_size = !i_code_row ? code_size_r : i_size > FFT_SIZE_W'(2) ? FFT_SIZE_W'(2) : i_size;
  assign start_slot = i_code_row ? i_slot : code_slot_r;
  assign size = gen_act_r ? gen_size_r : start_size;
  assign pos = gen_act_r ? gen_pos_r : '0;
  assign last = FFT_AW'((1 << (MIN_FRAME_W + 32'(size))) - 1);
  assign code_row = gen_act_r ? gen_code_row_r : i_code_row;

  always_comb begin
    pt          = '0;
    pt.vld      = go;
    pt.sop      = !gen_act_r;
    pt.eop      = pos == last;
    pt.code_row = i_code_row;
    pt.slot     = gen_act_r ? i_slot : start_slot;
    pt.size     = size;
    pt.exp      = i_exp;
    pt.tag      = i_tag;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n || i_abort) begin
      gen_act_r <= 1'b0;
    end else if (go) begin
      gen_act_r <= pos != last;
    end
    gen_pos_r <= pos + 1'b1;
    if (!gen_act_r) begin
      gen_size_r     <= size;
      gen_code_row_r <= i_code_row;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n || i_abort) begin
      code_seen_r <= 1'b0;
    end else if (go && !gen_act_r && i_code_row) begin
      code_seen_r <= 1'b1;
    end
    if (go && !gen_act_r && i_code_row) begin
      code_slot_r <= i_slot;
      code_size_r <= size;
    end
  end

  // UNIT
  typedef struct packed {
    fft_beat_t         point;
    logic              code_row;
    logic [SLOT_W-1:0] slot;
    logic [FFT_AW-1:0] pos;
    inv_frame_t        frame;
  } access_t;

  cache_rsp_t             cache_rsp;
  logic       [SLOTS-1:0] cache_valid;
  fft_cell_t              out_cell;
  acq_abort_t             abort;
  access_t                access;
  logic                   fill_done;

`ifdef CHB_FV_EXPOSED
  // The proof script elaborates the unit at this size and brings the cache access out.
  chb_fft u_fft (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_start       (1'b0),
      .i_abort       (abort),
      .i_cache_req   ('0),
      .o_cache_rsp   (cache_rsp),
      .i_cache_flush (1'b0),
      .o_cache_valid (cache_valid),
      .i_cram_wr_vld (1'b0),
      .i_cram_wr_addr('0),
      .i_pt          (pt),
      .o_cell        (out_cell),
      .access_r      (access),
      .fill_done     (fill_done)
  );
`else
  chb_fft #(
      .MIN_FRAME_W(MIN_FRAME_W),
      .FRAMES     (FRAMES)
  ) u_fft (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_start       (1'b0),
      .i_abort       (abort),
      .i_cache_req   ('0),
      .o_cache_rsp   (cache_rsp),
      .i_cache_flush (1'b0),
      .o_cache_valid (cache_valid),
      .i_cram_wr_vld (1'b0),
      .i_cram_wr_addr('0),
      .i_pt          (pt),
      .o_cell        (out_cell)
  );

  assign access    = u_fft.access_r;
  assign fill_done = u_fft.fill_done;
`endif

  assign abort = '{vld: i_abort, error: ACQ_ERR_ABORT};

  logic unused_cache;
  assign unused_cache = ^{cache_rsp, cache_valid};

  // POINTS IN FLIGHT
  // Every point that entered, by age, cleared with the unit by a reset or an abort.
  typedef struct packed {
    logic vld;
    logic sop;
    logic eop;
    logic code_row;
  } shadow_t;

  shadow_t shadow_r[1:CELL_AGE];
  shadow_t at_access;
  shadow_t at_inv_out;
  shadow_t at_cell;

  always_ff @(posedge i_clk) begin
    shadow_r[1] <= '{vld: go, sop: pt.sop, eop: pt.eop, code_row: code_row};
    for (int age = 2; age <= CELL_AGE; age++) begin
      shadow_r[age] <= shadow_r[age-1];
    end
    if (!rst_n || i_abort) begin
      for (int age = 1; age <= CELL_AGE; age++) begin
        shadow_r[age].vld <= 1'b0;
      end
    end
  end

  assign at_access  = shadow_r[ACCESS_AGE];
  assign at_inv_out = shadow_r[INV_OUT_AGE];
  assign at_cell    = shadow_r[CELL_AGE];

  // FRAMES IN THE INVERSE QUEUE
  logic [COUNT_W-1:0] inv_frames_r;
  logic               inv_push;
  logic               inv_pop;

  assign inv_push = at_access.vld && at_access.sop && !at_access.code_row;
  assign inv_pop  = at_inv_out.vld && at_inv_out.sop && !at_inv_out.code_row;

  always_ff @(posedge i_clk) begin
    if (!rst_n || i_abort) begin
      inv_frames_r <= '0;
    end else begin
      inv_frames_r <= inv_frames_r + COUNT_W'(inv_push) - COUNT_W'(inv_pop);
    end
  end

  // PICKED FRAME
  // One freely chosen frame is followed by its age, so its access and its cells are known.
  logic                        pick_r;
  logic       [     AGE_W-1:0] pick_age_r;
  logic                        pick_code_row_r;
  logic       [    SLOT_W-1:0] pick_slot_r;
  logic       [FFT_SIZE_W-1:0] pick_size_r;
  frame_exp_t                  pick_exp_r;
  row_tag_t                    pick_tag_r;
  logic       [    FFT_AW-1:0] pick_last;
  logic       [     AGE_W-1:0] access_index;
  logic       [     AGE_W-1:0] cell_index;
  logic                        pick_at_access;
  logic                        pick_at_cell;
  logic                        pick_end;

  assign pick_last = FFT_AW'((1 << (MIN_FRAME_W + 32'(pick_size_r))) - 1);
  assign access_index = pick_age_r - AGE_W'(ACCESS_AGE);
  assign cell_index = pick_age_r - AGE_W'(CELL_AGE);
  assign pick_at_access = pick_r && pick_age_r >= AGE_W'(ACCESS_AGE)
      && 32'(access_index) <= 32'(pick_last);
  assign pick_at_cell   = pick_r && pick_age_r >= AGE_W'(CELL_AGE)
      && 32'(cell_index) <= 32'(pick_last);
  assign pick_end = pick_r && 32'(cell_index) == 32'(pick_last);

  always_ff @(posedge i_clk) begin
    if (!rst_n || i_abort || pick_end) begin
      pick_r <= 1'b0;
    end else if (go && pt.sop && i_pick && !pick_r) begin
      pick_r <= 1'b1;
    end
    if (!pick_r) begin
      pick_age_r      <= AGE_W'(1);
      pick_code_row_r <= pt.code_row;
      pick_slot_r     <= pt.slot;
      pick_size_r     <= pt.size;
      pick_exp_r      <= pt.exp;
      pick_tag_r      <= pt.tag;
    end else begin
      pick_age_r <= pick_age_r + 1'b1;
    end
  end

  // ASSERTIONS
  // Points and cells keep the fixed latency of the stand-in pipelines, a code row ends in a fill
  // of its slot and leaves no cell, and every data row leaves as one frame of cells.
  access_exact :
  assert property (@(posedge i_clk) !rst_n || access.point.vld == at_access.vld
      && (!at_access.vld || access.point.sop == at_access.sop
          && access.code_row == at_access.code_row));

  fill_exact :
  assert property (@(posedge i_clk) !rst_n
      || fill_done == (at_access.vld && at_access.code_row && at_access.eop));

  cells_exact :
  assert property (@(posedge i_clk) !rst_n
      || out_cell.vld == (at_cell.vld && !at_cell.code_row)
      && (!out_cell.vld || out_cell.sop == at_cell.sop && out_cell.eop == at_cell.eop));

  picked_access :
  assert property (@(posedge i_clk) !(rst_n && pick_at_access)
      || access.slot == pick_slot_r && access.code_row == pick_code_row_r
      && 32'(access.pos) == 32'(access_index) && access.frame.exp == pick_exp_r
      && access.frame.tag == pick_tag_r);

  picked_cells :
  assert property (@(posedge i_clk) !(rst_n && pick_at_cell && !pick_code_row_r)
      || out_cell.exp == pick_exp_r && out_cell.tag == pick_tag_r);

  // COVER
  picked_row_out :
  cover property (@(posedge i_clk) rst_n && pick_end && !pick_code_row_r && out_cell.eop);

  picked_code_row_filled :
  cover property (@(posedge i_clk) rst_n && pick_at_access && pick_code_row_r && fill_done);

  inverse_queue_full :
  cover property (@(posedge i_clk) rst_n && inv_frames_r == COUNT_W'(FRAMES));

endmodule
