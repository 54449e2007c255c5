// Acquisition engine control: registers, search sequence, capture, code row and row producer.
module chb_acq
  import chb_pkg::*;
  import chb_acq_pkg::*;
  import chb_acq_core_pkg::*;
#(
    parameter int NUM_STREAMS = 2,
    parameter bit HAS_WIDE    = 1
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  reg_req_t                                    i_reg,
    output reg_rsp_t                                    o_reg,
    input  logic                                        i_fe_running,
    input  logic                                        i_time_valid,
    input  logic                                        i_break,
    input  widx_t                                       i_wr_word,
    input  widx_t                                       i_wr_word2,
    input  ring_run_t                                   i_ring_run,
    output ring_rd_t                                    o_ring_rd,
    input  logic                                        i_ring_rd_ready,
    input  ring_rsp_t                                   i_ring_rsp,
    output logic                                        o_cram_vld,
    output logic         [           CRAM_AW-1:0]       o_cram_addr,
    input  logic                                        i_cram_ready,
    input  logic                                        i_cram_rvld,
    input  logic         [                  31:0]       i_cram_rdata,
    output acq_req_t                                    o_req,
    output logic                                        o_start,
    output acq_abort_t                                  o_abort,
    output cache_req_t                                  o_cache_req,
    input  cache_rsp_t                                  i_cache_rsp,
    output logic                                        o_cache_flush,
    input  logic         [             SLOTS-1:0]       i_cache_valid,
    output fft_pt_t                                     o_fft_in,
    output dwell_start_t                                o_dwell_start,
    input  verdict_t                                    i_verdict,
    input  logic                                        i_det_done,
    input  logic         [REC_ACQ_HEAD_WORDS-1:0][63:0] i_result_words,
    output logic                                        o_irq_done,
    output logic                                        o_irq_error
);

  // WRITE WORDS
  // Both write counts are registered at the unit's edge, because their compares in the capture
  // and the sequencer leave no room for the wires from the front end. The searched stream's
  // count is chosen in a second register, so the select lengthens no compare. Copies two cycles
  // old are safe, since they only ever lag the ring.
  widx_t wr_word_r;
  widx_t wr_word2_r;

  always_ff @(posedge i_clk) begin
    wr_word_r  <= i_wr_word;
    wr_word2_r <= i_wr_word2;
  end

  // REGISTERS
  acq_req_t                    reg_req;
  logic     [COH_W+NCOH_W-1:0] ck;
  logic                        start;
  logic                        host_abort;
  logic                        busy;
  logic                        done;

  chb_acq_regs #(
      .NUM_STREAMS(NUM_STREAMS),
      .HAS_WIDE   (HAS_WIDE)
  ) u_regs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_reg         (i_reg),
      .o_reg         (o_reg),
      .i_fe_running  (i_fe_running),
      .i_time_valid  (i_time_valid),
      .i_wr_word     (wr_word_r),
      .i_wr_word2    (wr_word2_r),
      .i_busy        (busy),
      .i_done        (done),
      .i_cache_valid (i_cache_valid),
      .i_result_words(i_result_words),
      .o_req         (reg_req),
      .o_ck          (ck),
      .o_start       (start),
      .o_abort       (host_abort),
      .o_flush       (o_cache_flush),
      .o_irq_done    (o_irq_done),
      .o_irq_error   (o_irq_error)
  );

  // WRITE COUNT OF THE SEARCH
  // The sequencer's request changes only at a start, several cycles before the capture or a dwell
  // reads these.
  localparam int OLD_MARGIN = RING_WORDS - 72;
  localparam int OLD_MARGIN_WIDE = WRING_WORDS - START_MARGIN_WIDE;

  logic  wide_search;
  widx_t search_word_r;
  widx_t search_old_r;  // W - 4096 + 72, or W2 - 8192 + 144

  assign wide_search = o_req.stream == STREAM_WIDE;

  always_ff @(posedge i_clk) begin
    search_word_r <= wide_search ? wr_word2_r : wr_word_r;
    search_old_r  <= wide_search ? wr_word2_r - widx_t'(OLD_MARGIN_WIDE)
                                 : wr_word_r - widx_t'(OLD_MARGIN);
  end

  // SEQUENCE
  logic        flush;
  logic        ring_fail;
  logic        code_go;
  frame_info_t code_info;
  logic        code_idle;
  logic        cap_go;
  cap_cmd_t    cap_cmd;
  logic        cap_done;
  logic        row_vld;
  row_cmd_t    row_cmd;
  logic        row_ready;
  logic        rows_idle;
  logic        fold_idle;

  chb_acq_seq u_seq (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (start),
      .i_req        (reg_req),
      .i_ck         (ck),
      .i_abort      (host_abort),
      .i_fe_running (i_fe_running),
      .i_break      (i_break),
      .i_ring_fail  (ring_fail),
      .i_old_word   (search_old_r),
      .o_busy       (busy),
      .o_req        (o_req),
      .o_start      (o_start),
      .o_abort      (o_abort),
      .o_flush      (flush),
      .o_done       (done),
      .o_cache_req  (o_cache_req),
      .i_cache_rsp  (i_cache_rsp),
      .o_code_go    (code_go),
      .o_code_info  (code_info),
      .i_code_idle  (code_idle),
      .o_cap_go     (cap_go),
      .o_cap        (cap_cmd),
      .i_cap_done   (cap_done),
      .o_row_vld    (row_vld),
      .o_row        (row_cmd),
      .i_row_ready  (row_ready),
      .i_rows_idle  (rows_idle && fold_idle),
      .o_dwell_start(o_dwell_start),
      .i_verdict    (i_verdict),
      .i_det_done   (i_det_done)
  );

  // CAPTURE
  logic [1:0]                  cap_rd_en;
  logic [1:0][CAP_BANK_AW-1:0] cap_rd_addr;
  logic [1:0][           15:0] cap_rd_data;

  chb_acq_cap u_cap (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (flush),
      .i_go           (cap_go),
      .i_cmd          (cap_cmd),
      .i_stream       (o_req.stream),
      .i_dec_step     (o_req.dec_step),
      .i_quant        (o_req.quant),
      .i_wr_word      (search_word_r),
      .i_ring_run     (i_ring_run),
      .o_ring_rd      (o_ring_rd),
      .i_ring_rd_ready(i_ring_rd_ready),
      .i_ring_rsp     (i_ring_rsp),
      .o_fail         (ring_fail),
      .o_done         (cap_done),
      .i_rd_en        (cap_rd_en),
      .i_rd_addr      (cap_rd_addr),
      .o_rd_data      (cap_rd_data)
  );

  // CODE ROW
  logic code_start;
  bin_t code_bin;

  chb_acq_code u_code (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (flush),
      .i_go        (code_go),
      .i_code      (o_req.code),
      .i_fold_idle (fold_idle),
      .o_start     (code_start),
      .o_bin       (code_bin),
      .o_idle      (code_idle),
      .o_cram_vld  (o_cram_vld),
      .o_cram_addr (o_cram_addr),
      .i_cram_ready(i_cram_ready),
      .i_cram_rvld (i_cram_rvld),
      .i_cram_rdata(i_cram_rdata)
  );

  // DATA ROWS
  logic        rows_start;
  frame_info_t rows_info;
  bin_t        rows_bin;
  logic        start_ok;

  chb_acq_rows u_rows (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (flush),
      .i_cmd_vld  (row_vld),
      .i_cmd      (row_cmd),
      .o_cmd_ready(row_ready),
      .o_rd_en    (cap_rd_en),
      .o_rd_addr  (cap_rd_addr),
      .i_rd_data  (cap_rd_data),
      .i_start_ok (start_ok),
      .o_start    (rows_start),
      .o_info     (rows_info),
      .o_bin      (rows_bin),
      .o_idle     (rows_idle)
  );

  // FOLD AND READ-OUT
  // The code row and the data rows never overlap: the code row starts only into an idle fold,
  // and data rows wait until it has left.
  logic        fold_start;
  frame_info_t fold_info;
  bin_t        fold_bin;

  assign fold_start = code_start || rows_start;
  assign fold_info  = code_start ? code_info : rows_info;
  assign fold_bin   = code_bin.vld ? code_bin : rows_bin;

  chb_acq_fold u_fold (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (flush),
      .i_start   (fold_start),
      .i_info    (fold_info),
      .o_start_ok(start_ok),
      .o_idle    (fold_idle),
      .i_bin     (fold_bin),
      .o_pt      (o_fft_in)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  one_row_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(code_bin.vld && rows_bin.vld) && !(code_start && rows_start));

  start_pulse_with_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_start |=> !o_start);

  abort_only_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_abort.vld |-> busy);

  frames_only_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fft_in.vld |-> busy);
`endif

endmodule
