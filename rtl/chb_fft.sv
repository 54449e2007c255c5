// Acquisition transform: forward pipeline, product with the cached code spectrum, inverse pipeline.
module chb_fft
  import chb_pkg::*;
  import chb_acq_pkg::*;
  import chb_fft_pkg::*;
#(
    parameter int MIN_FRAME_W = 10,          // points of the smallest frame, log2
    parameter int FRAMES      = FRAME_DEPTH  // frames in flight through one pipeline
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_start,
    input  acq_abort_t               i_abort,
    input  cache_req_t               i_cache_req,
    output cache_rsp_t               o_cache_rsp,
    input  logic                     i_cache_flush,
    output logic       [  SLOTS-1:0] o_cache_valid,
    input  logic                     i_cram_wr_vld,
    input  logic       [CRAM_AW-1:0] i_cram_wr_addr,
    input  fft_pt_t                  i_pt,
    output fft_cell_t                o_cell
);

  localparam int FWD_FRAME_W = $bits(fwd_frame_t);
  localparam int INV_FRAME_W = $bits(inv_frame_t);
  localparam int FRAME_COUNT_W = $clog2(FRAMES + 1);

  logic clear;
  logic queue_rst_n;
  logic unused_start;
  logic unused_error;

  assign clear        = i_abort.vld;
  assign queue_rst_n  = i_rst_n && !clear;
  assign unused_start = i_start;
  assign unused_error = ^i_abort.error;

  // LAST POINT OF A FRAME
  function automatic logic [FFT_AW-1:0] frame_last(input logic [FFT_SIZE_W-1:0] size);
    return FFT_AW'((1 << (MIN_FRAME_W + 32'(size))) - 1);
  endfunction

  // DELAY LINES AT REST
  // The delay lines stop once every entry of every line has been rewritten with an empty point
  // since the last input point. After a reset or an abort they first run that long to empty
  // themselves.
  localparam int DRAIN_W = 14;  // 16,383 cycles, over the 8,310 of latency plus 2,048

  logic [DRAIN_W-1:0] drain_r;
  logic               run;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear || i_pt.vld) begin
      drain_r <= '1;
    end else if (run) begin
      drain_r <= drain_r - 1'b1;
    end
  end

  assign run = drain_r != '0;

  // INPUT
  fft_pt_t   in_r;
  fft_beat_t fwd_in;

  always_ff @(posedge i_clk) begin
    in_r <= i_pt;
    if (!i_rst_n || clear) begin
      in_r.vld <= 1'b0;
    end
  end

  assign fwd_in.vld  = in_r.vld;
  assign fwd_in.sop  = in_r.sop;
  assign fwd_in.size = in_r.size;
  assign fwd_in.re   = in_r.re;
  assign fwd_in.im   = in_r.im;

  logic [FFT_AW-1:0] in_count_r;
  logic [FFT_AW-1:0] in_pos;

  assign in_pos = in_r.sop ? '0 : in_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      in_count_r <= '0;
    end else if (in_r.vld) begin
      in_count_r <= in_pos + 1'b1;
    end
  end

  // FRAMES IN THE FORWARD PIPELINE
  fwd_frame_t                     fwd_push_frame;
  fwd_frame_t                     fwd_head;
  logic                           fwd_push;
  logic                           fwd_pop;
  logic                           fwd_ready;
  logic                           fwd_any;
  logic       [FRAME_COUNT_W-1:0] fwd_count;

  assign fwd_push                = in_r.vld && in_r.sop;
  assign fwd_push_frame.code_row = in_r.code_row;
  assign fwd_push_frame.slot     = in_r.slot;
  assign fwd_push_frame.exp      = in_r.exp;
  assign fwd_push_frame.tag      = in_r.tag;

  chb_fifo #(
      .WIDTH(FWD_FRAME_W),
      .DEPTH(FRAMES)
  ) u_fwd_frames (
      .i_clk  (i_clk),
      .i_rst_n(queue_rst_n),
      .i_valid(fwd_push),
      .o_ready(fwd_ready),
      .i_data (fwd_push_frame),
      .o_valid(fwd_any),
      .i_ready(fwd_pop),
      .o_data (fwd_head),
      .o_count(fwd_count)
  );

  // FORWARD TRANSFORM
  fft_beat_t fwd_out;

  chb_fft_pipe #(
      .FORWARD(1'b1)
  ) u_forward (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(clear),
      .i_run  (run),
      .i_pt   (fwd_in),
      .o_pt   (fwd_out)
  );

  // CACHE ACCESS
  // The code row is written in its output order, so a data frame reads the spectrum bin of
  // each point at the point's own position.
  fwd_frame_t              fwd_frame_r;
  fwd_frame_t              fwd_frame;
  logic       [FFT_AW-1:0] fwd_count_r;
  logic       [FFT_AW-1:0] fwd_pos;

  assign fwd_pop   = fwd_out.vld && fwd_out.sop;
  assign fwd_frame = fwd_pop ? fwd_head : fwd_frame_r;
  assign fwd_pos   = fwd_out.sop ? '0 : fwd_count_r;

  always_ff @(posedge i_clk) begin
    if (fwd_pop) begin
      fwd_frame_r <= fwd_head;
    end
    if (!i_rst_n || clear) begin
      fwd_count_r <= '0;
    end else if (fwd_out.vld) begin
      fwd_count_r <= fwd_pos + 1'b1;
    end
  end

  typedef struct packed {
    fft_beat_t         point;
    logic              code_row;
    logic [SLOT_W-1:0] slot;
    logic [FFT_AW-1:0] pos;
    inv_frame_t        frame;
  } access_t;

  access_t access_r;

  always_ff @(posedge i_clk) begin
    access_r.point     <= fwd_out;
    access_r.code_row  <= fwd_frame.code_row;
    access_r.slot      <= fwd_frame.slot;
    access_r.pos       <= fwd_pos;
    access_r.frame.exp <= fwd_frame.exp;
    access_r.frame.tag <= fwd_frame.tag;
    if (!i_rst_n || clear) begin
      access_r.point.vld <= 1'b0;
    end
  end

  logic                       fill_done;
  logic        [2*FFT_DW-1:0] code_bin;
  fft_beat_t                  product_in_r;
  fft_beat_t                  product_out;
  logic signed [  FFT_DW-1:0] code_re;
  logic signed [  FFT_DW-1:0] code_im;

  assign fill_done = access_r.point.vld && access_r.code_row && access_r.pos == frame_last(
      access_r.point.size
  );

  // The lookup is registered at the unit's edge, because the tag compare and the recency update
  // behind it leave no room for the wires from the sequencer. The answer comes a cycle later.
  cache_req_t cache_req_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cache_req_r.vld <= 1'b0;
    end else begin
      cache_req_r.vld <= i_cache_req.vld;
    end
    cache_req_r.code <= i_cache_req.code;
  end

  chb_fft_cache u_cache (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (clear),
      .i_req         (cache_req_r),
      .o_rsp         (o_cache_rsp),
      .i_flush       (i_cache_flush),
      .o_valid       (o_cache_valid),
      .i_cram_wr_vld (i_cram_wr_vld),
      .i_cram_wr_addr(i_cram_wr_addr),
      .i_fill_done   (fill_done),
      .i_fill_slot   (access_r.slot),
      .i_mem_en      (access_r.point.vld),
      .i_mem_we      (access_r.code_row),
      .i_mem_slot    (access_r.slot),
      .i_mem_addr    (access_r.pos),
      .i_mem_wdata   ({access_r.point.re, access_r.point.im}),
      .o_mem_rdata   (code_bin)
  );

  // PRODUCT
  // The spectrum word comes through the row select of the macros, so it is registered before
  // it meets the multipliers.
  fft_beat_t                read_point_r;
  logic        [GAIN_W-1:0] read_gain_r;
  logic        [GAIN_W-1:0] product_gain_r;
  logic signed [FFT_DW-1:0] code_re_r;
  logic signed [FFT_DW-1:0] code_im_r;

  always_ff @(posedge i_clk) begin
    read_point_r     <= access_r.point;
    read_point_r.vld <= access_r.point.vld && !access_r.code_row;
    product_in_r     <= read_point_r;
    read_gain_r      <= access_r.frame.exp.gain;
    product_gain_r   <= read_gain_r;
    code_re_r        <= code_bin[2*FFT_DW-1:FFT_DW];
    code_im_r        <= code_bin[FFT_DW-1:0];
    if (!i_rst_n || clear) begin
      read_point_r.vld <= 1'b0;
      product_in_r.vld <= 1'b0;
    end
  end

  assign code_re = code_re_r;
  assign code_im = code_im_r;

  chb_fft_prod u_prod (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_clear  (clear),
      .i_pt     (product_in_r),
      .i_gain   (product_gain_r),
      .i_code_re(code_re),
      .i_code_im(code_im),
      .o_pt     (product_out)
  );

  // FRAMES IN THE INVERSE PIPELINE
  inv_frame_t                     inv_head;
  logic                           inv_push;
  logic                           inv_pop;
  logic                           inv_ready;
  logic                           inv_any;
  logic       [FRAME_COUNT_W-1:0] inv_count;

  assign inv_push = access_r.point.vld && access_r.point.sop && !access_r.code_row;

  chb_fifo #(
      .WIDTH(INV_FRAME_W),
      .DEPTH(FRAMES)
  ) u_inv_frames (
      .i_clk  (i_clk),
      .i_rst_n(queue_rst_n),
      .i_valid(inv_push),
      .o_ready(inv_ready),
      .i_data (access_r.frame),
      .o_valid(inv_any),
      .i_ready(inv_pop),
      .o_data (inv_head),
      .o_count(inv_count)
  );

  // INVERSE TRANSFORM
  fft_beat_t inv_out;

  chb_fft_pipe #(
      .FORWARD(1'b0)
  ) u_inverse (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(clear),
      .i_run  (run),
      .i_pt   (product_out),
      .o_pt   (inv_out)
  );

  // CELLS
  inv_frame_t              inv_frame_r;
  inv_frame_t              inv_frame;
  logic       [FFT_AW-1:0] cell_count_r;
  logic       [FFT_AW-1:0] cell_pos;
  fft_cell_t               cell_r;

  assign inv_pop   = inv_out.vld && inv_out.sop;
  assign inv_frame = inv_pop ? inv_head : inv_frame_r;
  assign cell_pos  = inv_out.sop ? '0 : cell_count_r;

  always_ff @(posedge i_clk) begin
    if (inv_pop) begin
      inv_frame_r <= inv_head;
    end
    if (!i_rst_n || clear) begin
      cell_count_r <= '0;
    end else if (inv_out.vld) begin
      cell_count_r <= cell_pos + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    cell_r.vld <= inv_out.vld;
    cell_r.sop <= inv_out.sop;
    cell_r.eop <= inv_out.vld && cell_pos == frame_last(inv_out.size);
    cell_r.exp <= inv_frame.exp;
    cell_r.tag <= inv_frame.tag;
    cell_r.re  <= inv_out.re;
    cell_r.im  <= inv_out.im;
    if (!i_rst_n || clear) begin
      cell_r.vld <= 1'b0;
    end
  end

  assign o_cell = cell_r;

  // ASSERTIONS
  logic unused_counts;

  assign unused_counts = ^{fwd_count, inv_count};

  forward_frame_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear) fwd_push |-> fwd_ready);

  forward_frame_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear) fwd_pop |-> fwd_any);

  inverse_frame_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear) inv_push |-> inv_ready);

  inverse_frame_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear) inv_pop |-> inv_any);

  input_legal_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
      i_pt.vld |-> i_pt.size <= FFT_SIZE_W'(2));

  input_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
      i_pt.vld && !i_pt.eop |=> i_pt.vld && !i_pt.sop);

  input_frame_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
      in_r.vld |-> in_r.eop == (in_pos == frame_last(
      in_r.size
  )));

  cell_frame_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear) o_cell.vld |-> !$isunknown(
      {o_cell.sop, o_cell.eop, o_cell.re, o_cell.im}
  ));

endmodule
