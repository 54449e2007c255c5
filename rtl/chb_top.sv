// Top level of the dual-antenna GNSS baseband: front end to records in memory.
module chb_top
  import chb_pkg::*;
#(
  parameter int NUM_STREAMS = 2,
  parameter bit HAS_ITF     = 1,
  parameter bit HAS_LOOP    = 1,
  parameter bit HAS_WIDE    = 1
) (
  input  logic                                 i_core_clk,
  input  logic                                 i_core_rst_n,
  input  logic                                 i_smp_clk,
  input  logic                                 i_smp_rst_n,
  input  logic [NUM_STREAMS-1:0][         7:0] i_smp_i,
  input  logic [NUM_STREAMS-1:0][         7:0] i_smp_q,
  input  logic [            1:0][         7:0] i_wide_i,     // wide samples 2n and 2n + 1
  input  logic [            1:0][         7:0] i_wide_q,
  output logic                                 o_smp_run,
  input  logic                                 i_time_mark,
  output logic                                 o_pps,
  output logic                                 o_irq,
  // AXI4-Lite slave
  input  logic                                 i_axil_awvalid,
  output logic                                 o_axil_awready,
  input  logic [                  AXIL_AW-1:0] i_axil_awaddr,
  input  logic [                          2:0] i_axil_awprot,
  input  logic                                 i_axil_wvalid,
  output logic                                 o_axil_wready,
  input  logic [                         31:0] i_axil_wdata,
  input  logic [                          3:0] i_axil_wstrb,
  output logic                                 o_axil_bvalid,
  input  logic                                 i_axil_bready,
  output logic [                          1:0] o_axil_bresp,
  input  logic                                 i_axil_arvalid,
  output logic                                 o_axil_arready,
  input  logic [                  AXIL_AW-1:0] i_axil_araddr,
  input  logic [                          2:0] i_axil_arprot,
  output logic                                 o_axil_rvalid,
  input  logic                                 i_axil_rready,
  output logic [                         31:0] o_axil_rdata,
  output logic [                          1:0] o_axil_rresp,
  // AXI4 write master
  output logic                                 o_axi_awvalid,
  input  logic                                 i_axi_awready,
  output logic [                 AXI_IDW-1:0] o_axi_awid,
  output logic [                   AXI_AW-1:0] o_axi_awaddr,
  output logic [                          7:0] o_axi_awlen,
  output logic [                          2:0] o_axi_awsize,
  output logic [                          1:0] o_axi_awburst,
  output logic [                          3:0] o_axi_awcache,
  output logic [                          2:0] o_axi_awprot,
  output logic                                 o_axi_wvalid,
  input  logic                                 i_axi_wready,
  output logic [                   AXI_DW-1:0] o_axi_wdata,
  output logic [                 AXI_DW/8-1:0] o_axi_wstrb,
  output logic                                 o_axi_wlast,
  input  logic                                 i_axi_bvalid,
  output logic                                 o_axi_bready,
  input  logic [                 AXI_IDW-1:0] i_axi_bid,
  input  logic [                          1:0] i_axi_bresp
);

  // REGISTER BUSES
  reg_req_t reg_fe_req;
  reg_rsp_t reg_fe_rsp;
  reg_req_t reg_itf_req;
  reg_rsp_t reg_itf_rsp;
  reg_req_t reg_time_req;
  reg_rsp_t reg_time_rsp;
  reg_req_t reg_sched_req;
  reg_rsp_t reg_sched_rsp;
  reg_req_t reg_code_req;
  reg_rsp_t reg_code_rsp;
  reg_req_t reg_acq_req;
  reg_rsp_t reg_acq_rsp;
  reg_req_t reg_loop_req;
  reg_rsp_t reg_loop_rsp;

  // FRONT END AND RING
  sidx_t                                 smp_cnt;
  logic                                  word_vld;
  widx_t                                 word_idx;
  logic       [NUM_STREAMS-1:0][WORD_W-1:0] word;
  logic       [            1:0][WORD_W-1:0] wide_word;
  logic                                  fe_running;
  logic                                  fe_ready;
  logic                                  fe_break;
  logic                                  irq_fe_applied;
  logic                                  irq_fe_hist;
  widx_t                                 wr_word;
  widx_t                                 wr_word2;
  ring_run_t                             ring_run;
  logic       [                    31:0] ring_overruns;
  ring_rd_t                              corr_rd;
  ring_rsp_t                             corr_rsp;
  ring_rd_t                              acq_rd;
  logic                                  acq_rd_ready;
  ring_rsp_t                             acq_rsp;

  // SCHEDULER, CODE AND CORRELATOR
  logic       [            NUM_CHAN-1:0] owner;
  vec_mode_t  [            NUM_CHAN-1:0] vec_mode;
  gen_t       [            NUM_CHAN-1:0] chan_gen;
  logic       [            NUM_CHAN-1:0] chan_wide;
  logic       [            NUM_CHAN-1:0] chan_busy;
  sidx_t                                 time_now;
  logic       [            NUM_CHAN-1:0] chan_idle;
  chan_evt_t                             cfg_ignored;
  chan_evt_t                             pf;
  blk_t                                  blk;
  logic                                  prime_vld;
  prime_t                                prime;
  logic                                  prime_ready;
  chan_evt_t                             prime_done;
  chan_evt_t                             corr_retire;
  chan_evt_t                             code_retire;
  chan_evt_t                             corr_overrun;
  dump_evt_t                             dump_evt;
  logic       [                     6:0] dump_free;
  code_req_t                             code_req;
  code_taps_t                            code_taps;
  logic                                  dump_vld;
  dump_t                                 dump;
  logic                                  latch_vld;
  latch_t                                latch;
  logic                                  acq_cram_vld;
  logic       [             CRAM_AW-1:0] acq_cram_addr;
  logic                                  acq_cram_ready;
  logic                                  acq_cram_rvld;
  logic       [                    31:0] acq_cram_rdata;
  logic                                  cram_wr_vld;
  logic       [             CRAM_AW-1:0] cram_wr_addr;
  logic                                  hand_vld;
  arm_t                                  hand;
  logic                                  hand_ready;
  arm_result_t                           hand_result;
  logic                                  loop_vld;
  arm_t                                  loop_arm;
  logic                                  loop_ready;
  arm_result_t                           loop_result;
  logic       [                    15:0] loop_delay;
  logic       [            NUM_CHAN-1:0] overrun_stop;
  chan_t                                 ss_chan;
  logic       [             CRAM_AW-1:0] ss_sec_base;
  logic                                  ss_code_rd;
  logic       [             CRAM_AW-1:0] ss_code_addr;
  logic                                  ss_code_gnt;
  logic                                  ss_code_rvld;
  logic       [                    31:0] ss_code_data;
  logic                                  dump_loop;
  logic       [                     6:0] host_dump_free;
  logic       [                     6:0] loop_dump_free;
  logic                                  irq_lock_lost;
  logic                                  irq_loop_refused;
  logic                                  irq_vec_refused;
  logic                                  irq_vec_stale;
  logic                                  irq_refused;
  logic                                  irq_overrun;

  // TIME BASE
  logic                                  time_valid;
  logic       [                     1:0] epoch_vld;
  sidx_t      [                     1:0] epoch_idx;
  logic       [                     1:0] epoch_open;
  sidx_t                                 epoch_done;
  logic                                  epoch_done_vld;
  sidx_t                                 progress_min;
  logic                                  progress_vld;
  logic       [                1:0][6:0] latch_cnt;
  rec_word_t                             time_rec;
  logic                                  time_rec_ready;
  logic                                  irq_epoch_lost;
  logic                                  irq_tmark_lost;
  logic                                  irq_tmark;
  logic                                  irq_pps;

  // RECORD SOURCES
  rec_word_t                             loop_rec;
  logic                                  loop_rec_ready;
  rec_word_t                             acq_rec;
  logic                                  acq_rec_ready;
  logic       [               IRQ_W-1:0] irq_evt;

  // INTERFERENCE SETTINGS AND SNAPSHOTS
  logic [NUM_STREAMS-1:0][  ITF_EN_W-1:0] itf_en;
  logic [   ITF_CFG_W-1:0]               itf_cfg;
  logic                                  itf_snap_vld;
  logic [NUM_STREAMS-1:0][ITF_SNAP_W-1:0] itf_snap;
  logic [          31:0]                 itf_seq;
  logic [    ITF_EN_W-1:0]               itf_wide_en;
  logic [  ITF_SNAP_W-1:0]               itf_wide_snap;

  // ACQUISITION
  chb_acq_pkg::acq_req_t                 acq_req;
  logic                                  acq_start;
  chb_acq_pkg::acq_abort_t               acq_abort;
  chb_acq_pkg::cache_req_t               cache_req;
  chb_acq_pkg::cache_rsp_t               cache_rsp;
  logic                                  cache_flush;
  logic [chb_acq_pkg::SLOTS-1:0]         cache_valid;
  chb_acq_pkg::fft_pt_t                  fft_in;
  chb_acq_pkg::fft_cell_t                fft_out;
  chb_acq_pkg::dwell_start_t             dwell_start;
  chb_acq_pkg::verdict_t                 verdict;
  logic                                  det_done;
  logic [chb_acq_pkg::REC_ACQ_HEAD_WORDS-1:0][63:0] result_words;
  logic                                  irq_acq_done;
  logic                                  irq_acq_error;

  chb_fe #(
    .NUM_STREAMS(NUM_STREAMS),
    .HAS_ITF    (HAS_ITF),
    .HAS_WIDE   (HAS_WIDE)
  ) u_fe (
    .i_core_clk     (i_core_clk),
    .i_core_rst_n   (i_core_rst_n),
    .i_smp_clk      (i_smp_clk),
    .i_smp_rst_n    (i_smp_rst_n),
    .i_smp_i        (i_smp_i),
    .i_smp_q        (i_smp_q),
    .i_wide_i       (i_wide_i),
    .i_wide_q       (i_wide_q),
    .o_smp_run      (o_smp_run),
    .o_smp_cnt      (smp_cnt),
    .i_reg          (reg_fe_req),
    .o_reg          (reg_fe_rsp),
    .o_word_vld     (word_vld),
    .o_word_idx     (word_idx),
    .o_word         (word),
    .o_wide_word    (wide_word),
    .o_running      (fe_running),
    .o_ready        (fe_ready),
    .o_break        (fe_break),
    .o_irq_applied  (irq_fe_applied),
    .o_irq_hist     (irq_fe_hist),
    .i_wr_word      (wr_word),
    .i_wr_word2     (wr_word2),
    .i_ring_overruns(ring_overruns),
    .i_itf_en       (itf_en),
    .i_itf_cfg      (itf_cfg),
    .i_itf_wide_en  (itf_wide_en),
    .o_itf_snap_vld (itf_snap_vld),
    .o_itf_snap     (itf_snap),
    .o_itf_wide_snap(itf_wide_snap),
    .o_itf_seq      (itf_seq)
  );

  chb_buf #(
    .NUM_STREAMS(NUM_STREAMS),
    .HAS_WIDE   (HAS_WIDE)
  ) u_buf (
    .i_clk         (i_core_clk),
    .i_rst_n       (i_core_rst_n),
    .i_break       (fe_break),
    .i_word_vld    (word_vld),
    .i_word_idx    (word_idx),
    .i_word        (word),
    .i_wide_word   (wide_word),
    .o_wr_word     (wr_word),
    .o_wr_word2    (wr_word2),
    .o_run         (ring_run),
    .i_corr_rd     (corr_rd),
    .o_corr_rsp    (corr_rsp),
    .i_acq_rd      (acq_rd),
    .o_acq_rd_ready(acq_rd_ready),
    .o_acq_rsp     (acq_rsp),
    .o_overruns    (ring_overruns)
  );

  chb_sched u_sched (
    .i_clk           (i_core_clk),
    .i_rst_n         (i_core_rst_n),
    .i_reg           (reg_sched_req),
    .o_reg           (reg_sched_rsp),
    .i_fe_running    (fe_running),
    .i_break         (fe_break),
    .i_time_valid    (time_valid),
    .i_num_streams   (2'(NUM_STREAMS)),
    .i_has_loop      (HAS_LOOP),
    .i_has_wide      (HAS_WIDE),
    .i_wr_word       (wr_word),
    .i_wr_word2      (wr_word2),
    .i_ring_run      (ring_run),
    .i_owner         (owner),
    .i_cfg_ignored   (cfg_ignored),
    .o_chan_idle     (chan_idle),
    .o_chan_gen      (chan_gen),
    .o_chan_wide     (chan_wide),
    .o_chan_busy     (chan_busy),
    .o_pf            (pf),
    .o_blk           (blk),
    .o_prime_vld     (prime_vld),
    .o_prime         (prime),
    .i_prime_ready   (prime_ready),
    .i_prime_done    (prime_done),
    .i_corr_retire   (corr_retire),
    .i_code_retire   (code_retire),
    .i_overrun       (corr_overrun),
    .i_dump_evt      (dump_evt),
    .i_dump_free     (dump_free),
    .i_epoch_vld     (epoch_vld),
    .i_epoch_idx     (epoch_idx),
    .i_epoch_open    (epoch_open),
    .i_epoch_done    (epoch_done),
    .i_epoch_done_vld(epoch_done_vld),
    .o_progress_min  (progress_min),
    .o_progress_vld  (progress_vld),
    .o_latch_cnt     (latch_cnt),
    .i_hand_vld      (hand_vld),
    .i_hand          (hand),
    .o_hand_ready    (hand_ready),
    .o_hand_result   (hand_result),
    .i_loop_vld      (loop_vld),
    .i_loop          (loop_arm),
    .o_loop_ready    (loop_ready),
    .o_loop_result   (loop_result),
    .o_loop_delay    (loop_delay),
    .o_overrun_stop  (overrun_stop),
    .o_irq_refused   (irq_refused),
    .o_irq_overrun   (irq_overrun)
  );

  chb_code u_code (
    .i_clk         (i_core_clk),
    .i_rst_n       (i_core_rst_n),
    .i_reg         (reg_code_req),
    .o_reg         (reg_code_rsp),
    .i_chan_idle   (chan_idle),
    .i_has_loop    (HAS_LOOP),
    .o_owner       (owner),
    .o_vec_mode    (vec_mode),
    .o_cfg_ignored (cfg_ignored),
    .i_pf          (pf),
    .i_prime_vld   (prime_vld),
    .i_prime       (prime),
    .o_prime_ready (prime_ready),
    .o_prime_done  (prime_done),
    .i_req         (code_req),
    .o_taps        (code_taps),
    .o_retire      (code_retire),
    .i_acq_vld     (acq_cram_vld),
    .i_acq_addr    (acq_cram_addr),
    .o_acq_ready   (acq_cram_ready),
    .o_acq_rvld    (acq_cram_rvld),
    .o_acq_rdata   (acq_cram_rdata),
    .o_cram_wr_vld (cram_wr_vld),
    .o_cram_wr_addr(cram_wr_addr),
    .i_ss_chan     (ss_chan),
    .o_ss_sec_base (ss_sec_base),
    .i_ss_vld      (ss_code_rd),
    .i_ss_addr     (ss_code_addr),
    .o_ss_gnt      (ss_code_gnt),
    .o_ss_rvld     (ss_code_rvld),
    .o_ss_rdata    (ss_code_data)
  );

  chb_corr u_corr (
    .i_clk     (i_core_clk),
    .i_rst_n   (i_core_rst_n),
    .i_pf      (pf),
    .i_blk     (blk),
    .o_ring_rd (corr_rd),
    .i_ring_rsp(corr_rsp),
    .o_code_req(code_req),
    .i_taps    (code_taps),
    .o_dump_vld(dump_vld),
    .o_dump    (dump),
    .o_dump_evt(dump_evt),
    .o_latch_vld(latch_vld),
    .o_latch   (latch),
    .o_retire  (corr_retire),
    .o_overrun (corr_overrun)
  );

  chb_time u_time (
    .i_core_clk      (i_core_clk),
    .i_core_rst_n    (i_core_rst_n),
    .i_smp_clk       (i_smp_clk),
    .i_smp_rst_n     (i_smp_rst_n),
    .i_smp_run       (o_smp_run),
    .i_smp_cnt       (smp_cnt),
    .i_time_mark     (i_time_mark),
    .o_pps           (o_pps),
    .i_reg           (reg_time_req),
    .o_reg           (reg_time_rsp),
    .i_fe_running    (fe_running),
    .i_break         (fe_break),
    .i_wr_word       (wr_word),
    .o_time_valid    (time_valid),
    .o_time_now      (time_now),
    .o_epoch_vld     (epoch_vld),
    .o_epoch_idx     (epoch_idx),
    .o_epoch_open    (epoch_open),
    .o_epoch_done    (epoch_done),
    .o_epoch_done_vld(epoch_done_vld),
    .i_progress_min  (progress_min),
    .i_progress_vld  (progress_vld),
    .i_latch_cnt     (latch_cnt),
    .i_latch_vld     (latch_vld),
    .i_latch         (latch),
    .o_rec           (time_rec),
    .i_rec_ready     (time_rec_ready),
    .o_irq_epoch_lost(irq_epoch_lost),
    .o_irq_tmark_lost(irq_tmark_lost),
    .o_irq_tmark     (irq_tmark),
    .o_irq_pps       (irq_pps)
  );

  // ACQUISITION
  chb_acq #(
    .NUM_STREAMS(NUM_STREAMS),
    .HAS_WIDE   (HAS_WIDE)
  ) u_acq (
    .i_clk          (i_core_clk),
    .i_rst_n        (i_core_rst_n),
    .i_reg          (reg_acq_req),
    .o_reg          (reg_acq_rsp),
    .i_fe_running   (fe_running),
    .i_time_valid   (time_valid),
    .i_break        (fe_break),
    .i_wr_word      (wr_word),
    .i_wr_word2     (wr_word2),
    .i_ring_run     (ring_run),
    .o_ring_rd      (acq_rd),
    .i_ring_rd_ready(acq_rd_ready),
    .i_ring_rsp     (acq_rsp),
    .o_cram_vld     (acq_cram_vld),
    .o_cram_addr    (acq_cram_addr),
    .i_cram_ready   (acq_cram_ready),
    .i_cram_rvld    (acq_cram_rvld),
    .i_cram_rdata   (acq_cram_rdata),
    .o_req          (acq_req),
    .o_start        (acq_start),
    .o_abort        (acq_abort),
    .o_cache_req    (cache_req),
    .i_cache_rsp    (cache_rsp),
    .o_cache_flush  (cache_flush),
    .i_cache_valid  (cache_valid),
    .o_fft_in       (fft_in),
    .o_dwell_start  (dwell_start),
    .i_verdict      (verdict),
    .i_det_done     (det_done),
    .i_result_words (result_words),
    .o_irq_done     (irq_acq_done),
    .o_irq_error    (irq_acq_error)
  );

  chb_fft u_fft (
    .i_clk         (i_core_clk),
    .i_rst_n       (i_core_rst_n),
    .i_start       (acq_start),
    .i_abort       (acq_abort),
    .i_cache_req   (cache_req),
    .o_cache_rsp   (cache_rsp),
    .i_cache_flush (cache_flush),
    .o_cache_valid (cache_valid),
    .i_cram_wr_vld (cram_wr_vld),
    .i_cram_wr_addr(cram_wr_addr),
    .i_pt          (fft_in),
    .o_cell        (fft_out)
  );

  chb_det u_det (
    .i_clk         (i_core_clk),
    .i_rst_n       (i_core_rst_n),
    .i_req         (acq_req),
    .i_start       (acq_start),
    .i_abort       (acq_abort),
    .i_wr_word     (wr_word),
    .i_wr_word2    (wr_word2),
    .i_cell        (fft_out),
    .i_dwell_start (dwell_start),
    .o_verdict     (verdict),
    .o_done        (det_done),
    .o_result_words(result_words),
    .o_hand_vld    (hand_vld),
    .o_hand        (hand),
    .i_hand_ready  (hand_ready),
    .i_hand_result (hand_result),
    .o_rec         (acq_rec),
    .i_rec_ready   (acq_rec_ready)
  );

  // INTERRUPT EVENTS
  always_comb begin
    irq_evt                   = '0;
    irq_evt[IRQ_CMD_REFUSED]  = irq_refused;
    irq_evt[IRQ_CHAN_OVERRUN] = irq_overrun;
    irq_evt[IRQ_EPOCH_LOST]   = irq_epoch_lost;
    irq_evt[IRQ_TMARK_LOST]   = irq_tmark_lost;
    irq_evt[IRQ_STREAM_BREAK] = fe_break;
    irq_evt[IRQ_FE_APPLIED]   = irq_fe_applied;
    irq_evt[IRQ_HIST]         = irq_fe_hist;
    irq_evt[IRQ_TIME_MARK]    = irq_tmark;
    irq_evt[IRQ_PPS]          = irq_pps;
    irq_evt[IRQ_ACQ_DONE]     = irq_acq_done;
    irq_evt[IRQ_ACQ_ERROR]    = irq_acq_error;
    irq_evt[IRQ_LOCK_LOST]    = irq_lock_lost;
    irq_evt[IRQ_LOOP_REFUSED] = irq_loop_refused;
    irq_evt[IRQ_VEC_REFUSED]  = irq_vec_refused;
    irq_evt[IRQ_VEC_STALE]    = irq_vec_stale;
  end

  chb_host #(
    .NUM_STREAMS(NUM_STREAMS),
    .HAS_ITF    (HAS_ITF),
    .HAS_LOOP   (HAS_LOOP),
    .HAS_WIDE   (HAS_WIDE)
  ) u_host (
    .i_clk           (i_core_clk),
    .i_rst_n         (i_core_rst_n),
    .i_axil_awvalid  (i_axil_awvalid),
    .o_axil_awready  (o_axil_awready),
    .i_axil_awaddr   (i_axil_awaddr),
    .i_axil_awprot   (i_axil_awprot),
    .i_axil_wvalid   (i_axil_wvalid),
    .o_axil_wready   (o_axil_wready),
    .i_axil_wdata    (i_axil_wdata),
    .i_axil_wstrb    (i_axil_wstrb),
    .o_axil_bvalid   (o_axil_bvalid),
    .i_axil_bready   (i_axil_bready),
    .o_axil_bresp    (o_axil_bresp),
    .i_axil_arvalid  (i_axil_arvalid),
    .o_axil_arready  (o_axil_arready),
    .i_axil_araddr   (i_axil_araddr),
    .i_axil_arprot   (i_axil_arprot),
    .o_axil_rvalid   (o_axil_rvalid),
    .i_axil_rready   (i_axil_rready),
    .o_axil_rdata    (o_axil_rdata),
    .o_axil_rresp    (o_axil_rresp),
    .o_axi_awvalid   (o_axi_awvalid),
    .i_axi_awready   (i_axi_awready),
    .o_axi_awid      (o_axi_awid),
    .o_axi_awaddr    (o_axi_awaddr),
    .o_axi_awlen     (o_axi_awlen),
    .o_axi_awsize    (o_axi_awsize),
    .o_axi_awburst   (o_axi_awburst),
    .o_axi_awcache   (o_axi_awcache),
    .o_axi_awprot    (o_axi_awprot),
    .o_axi_wvalid    (o_axi_wvalid),
    .i_axi_wready    (i_axi_wready),
    .o_axi_wdata     (o_axi_wdata),
    .o_axi_wstrb     (o_axi_wstrb),
    .o_axi_wlast     (o_axi_wlast),
    .i_axi_bvalid    (i_axi_bvalid),
    .o_axi_bready    (o_axi_bready),
    .i_axi_bid       (i_axi_bid),
    .i_axi_bresp     (i_axi_bresp),
    .o_irq           (o_irq),
    .o_reg_fe        (reg_fe_req),
    .i_reg_fe        (reg_fe_rsp),
    .o_reg_itf       (reg_itf_req),
    .i_reg_itf       (reg_itf_rsp),
    .o_reg_time      (reg_time_req),
    .i_reg_time      (reg_time_rsp),
    .o_reg_sched     (reg_sched_req),
    .i_reg_sched     (reg_sched_rsp),
    .o_reg_code      (reg_code_req),
    .i_reg_code      (reg_code_rsp),
    .o_reg_acq       (reg_acq_req),
    .i_reg_acq       (reg_acq_rsp),
    .o_reg_loop      (reg_loop_req),
    .i_reg_loop      (reg_loop_rsp),
    .i_dump_vld      (dump_vld),
    .i_dump          (dump),
    .i_dump_loop     (dump_loop),
    .o_dump_free     (host_dump_free),
    .i_loop_rec      (loop_rec),
    .o_loop_rec_ready(loop_rec_ready),
    .i_time_rec      (time_rec),
    .o_time_rec_ready(time_rec_ready),
    .i_acq_rec       (acq_rec),
    .o_acq_rec_ready (acq_rec_ready),
    .i_irq_evt       (irq_evt),
    .i_time_valid    (time_valid),
    .i_fe_running    (fe_running),
    .i_fe_ready      (fe_ready)
  );

  // INTERFERENCE REGISTERS
  if (HAS_ITF) begin : g_itf
    chb_itf_regs #(
      .NUM_STREAMS(NUM_STREAMS),
      .HAS_WIDE   (HAS_WIDE)
    ) u_itf_regs (
      .i_clk       (i_core_clk),
      .i_rst_n     (i_core_rst_n),
      .i_reg       (reg_itf_req),
      .o_reg       (reg_itf_rsp),
      .o_en        (itf_en),
      .o_wide_en   (itf_wide_en),
      .o_cfg       (itf_cfg),
      .i_fe_running(fe_running),
      .i_snap_vld  (itf_snap_vld),
      .i_snap      (itf_snap),
      .i_wide_snap (itf_wide_snap),
      .i_seq       (itf_seq)
    );
  end else begin : g_no_itf
    logic unused_itf;

    assign itf_en      = '0;
    assign itf_cfg     = '0;
    assign itf_wide_en = '0;
    assign unused_itf  = ^{itf_snap_vld, itf_snap, itf_wide_snap, itf_seq};

    chb_reg_null u_itf_regs (
      .i_clk  (i_core_clk),
      .i_rst_n(i_core_rst_n),
      .i_reg  (reg_itf_req),
      .o_reg  (reg_itf_rsp)
    );
  end


  // LOOP ENGINE
  // A dump belongs to the engine when its channel is loop-owned as it arrives, and the host
  // keeps the same decision to place the loop record right after the dump's record.
  assign dump_loop = HAS_LOOP && owner[dump.head.chan];

  // Runs wait for room in both dump queues.
  assign dump_free = loop_dump_free < host_dump_free ? loop_dump_free : host_dump_free;

  if (HAS_LOOP) begin : g_loop
    chb_loop u_loop (
      .i_clk       (i_core_clk),
      .i_rst_n     (i_core_rst_n),
      .i_reg       (reg_loop_req),
      .o_reg       (reg_loop_rsp),
      .i_owner     (owner),
      .i_vec_mode  (vec_mode),
      .i_gen       (chan_gen),
      .i_wide      (chan_wide),
      .i_chan_busy (chan_busy),
      .i_time_valid(time_valid),
      .i_time_now  (time_now),
      .i_progress_min(progress_min),
      .i_progress_vld(progress_vld),
      .i_dump_vld  (dump_vld),
      .i_dump      (dump),
      .o_dump_free (loop_dump_free),
      .i_loop_delay(loop_delay),
      .i_break     (fe_break),
      .i_overrun_stop(overrun_stop),
      .o_arm_vld   (loop_vld),
      .o_arm       (loop_arm),
      .i_arm_ready (loop_ready),
      .i_arm_result(loop_result),
      .o_rec       (loop_rec),
      .i_rec_ready (loop_rec_ready),
      .o_ss_chan   (ss_chan),
      .i_sec_base  (ss_sec_base),
      .o_code_rd   (ss_code_rd),
      .o_code_addr (ss_code_addr),
      .i_code_gnt  (ss_code_gnt),
      .i_code_rvld (ss_code_rvld),
      .i_code_data (ss_code_data),
      .o_irq_lost   (irq_lock_lost),
      .o_irq_refused(irq_loop_refused),
      .o_irq_vec_refused(irq_vec_refused),
      .o_irq_vec_stale(irq_vec_stale)
    );
  end else begin : g_no_loop
    chb_reg_null u_loop_regs (
      .i_clk  (i_core_clk),
      .i_rst_n(i_core_rst_n),
      .i_reg  (reg_loop_req),
      .o_reg  (reg_loop_rsp)
    );

    assign loop_dump_free = '1;
    assign loop_vld       = 1'b0;
    assign loop_arm       = '0;
    assign loop_rec       = '0;
    assign irq_lock_lost    = 1'b0;
    assign irq_loop_refused = 1'b0;
    assign irq_vec_refused  = 1'b0;
    assign irq_vec_stale    = 1'b0;
    assign ss_chan          = '0;
    assign ss_code_rd       = 1'b0;
    assign ss_code_addr     = '0;

    logic unused_loop;
    assign unused_loop = ^{loop_ready, loop_result, loop_delay, loop_rec_ready, overrun_stop,
                           ss_sec_base, ss_code_gnt, ss_code_rvld, ss_code_data, vec_mode,
                           chan_gen, chan_wide, chan_busy, time_now};
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Record sources hold a word until the host takes it
  time_rec_held :
  assert property (@(posedge i_core_clk) disable iff (!i_core_rst_n)
      time_rec.vld && !time_rec_ready |=> time_rec.vld && $stable(time_rec.data) &&
      $stable(time_rec.sop) && $stable(time_rec.eop));

  loop_rec_held :
  assert property (@(posedge i_core_clk) disable iff (!i_core_rst_n)
      loop_rec.vld && !loop_rec_ready |=> loop_rec.vld && $stable(loop_rec.data) &&
      $stable(loop_rec.sop) && $stable(loop_rec.eop));

  acq_rec_held :
  assert property (@(posedge i_core_clk) disable iff (!i_core_rst_n)
      acq_rec.vld && !acq_rec_ready |=> acq_rec.vld && $stable(acq_rec.data) &&
      $stable(acq_rec.sop) && $stable(acq_rec.eop));

  // AXI4 master
  logic [7:0] axi_open_r;  // bursts with AW taken and no response yet

  always_ff @(posedge i_core_clk) begin
    if (!i_core_rst_n) begin
      axi_open_r <= '0;
    end else begin
      axi_open_r <= axi_open_r + 8'(o_axi_awvalid && i_axi_awready) -
          8'(i_axi_bvalid && o_axi_bready);
    end
  end

  axi_aw_held :
  assert property (@(posedge i_core_clk) disable iff (!i_core_rst_n)
      o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(o_axi_awaddr) &&
      $stable(o_axi_awlen) && $stable(o_axi_awid) && $stable(o_axi_awsize) &&
      $stable(o_axi_awburst) && $stable(o_axi_awcache) && $stable(o_axi_awprot));

  axi_w_held :
  assert property (@(posedge i_core_clk) disable iff (!i_core_rst_n)
      o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(o_axi_wdata) &&
      $stable(o_axi_wstrb) && $stable(o_axi_wlast));

  axi_b_taken_for_burst :
  assert property (@(posedge i_core_clk) disable iff (!i_core_rst_n)
      i_axi_bvalid && o_axi_bready |-> axi_open_r != '0);

  axi_handshakes_known :
  assert property (@(posedge i_core_clk) disable iff (!i_core_rst_n)
      !$isunknown({o_axi_awvalid, o_axi_wvalid, o_axi_bready}));

  // AXI4-Lite slave responses
  logic axil_write_open_r;
  logic axil_data_open_r;
  logic axil_read_open_r;

  always_ff @(posedge i_core_clk) begin
    if (!i_core_rst_n) begin
      axil_write_open_r <= 1'b0;
      axil_data_open_r  <= 1'b0;
      axil_read_open_r  <= 1'b0;
    end else begin
      if (i_axil_awvalid && o_axil_awready) begin
        axil_write_open_r <= 1'b1;
      end
      if (i_axil_wvalid && o_axil_wready) begin
        axil_data_open_r <= 1'b1;
      end
      if (i_axil_arvalid && o_axil_arready) begin
        axil_read_open_r <= 1'b1;
      end
      if (o_axil_bvalid && i_axil_bready) begin
        axil_write_open_r <= 1'b0;
        axil_data_open_r  <= 1'b0;
      end
      if (o_axil_rvalid && i_axil_rready) begin
        axil_read_open_r <= 1'b0;
      end
    end
  end

  axil_b_held :
  assert property (@(posedge i_core_clk) disable iff (!i_core_rst_n)
      o_axil_bvalid && !i_axil_bready |=> o_axil_bvalid && $stable(o_axil_bresp));

  axil_r_held :
  assert property (@(posedge i_core_clk) disable iff (!i_core_rst_n)
      o_axil_rvalid && !i_axil_rready |=> o_axil_rvalid && $stable(o_axil_rdata) &&
      $stable(o_axil_rresp));

  axil_b_after_write :
  assert property (@(posedge i_core_clk) disable iff (!i_core_rst_n)
      o_axil_bvalid |-> axil_write_open_r && axil_data_open_r);

  axil_r_after_read :
  assert property (@(posedge i_core_clk) disable iff (!i_core_rst_n)
      o_axil_rvalid |-> axil_read_open_r);

  axil_responses_okay :
  assert property (@(posedge i_core_clk) disable iff (!i_core_rst_n)
      (o_axil_bvalid |-> o_axil_bresp == 2'b00) and (o_axil_rvalid |-> o_axil_rresp == 2'b00));

  axil_one_request_each :
  assert property (@(posedge i_core_clk) disable iff (!i_core_rst_n)
      !(o_axil_awready && axil_write_open_r) && !(o_axil_wready && axil_data_open_r) &&
      !(o_axil_arready && axil_read_open_r));
`endif

endmodule
