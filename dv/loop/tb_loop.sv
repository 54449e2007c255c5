// Loop engine alone, with its packed ports spread into plain vectors for the C++ harness.
module tb_loop
  import chb_pkg::*;
  import chb_loop_pkg::*;
(
  input  logic                       i_clk,
  input  logic                       i_rst_n,
  // register bus
  input  logic                       i_reg_vld,
  input  logic                       i_reg_we,
  input  logic [AXIL_AW-1:0]         i_reg_addr,
  input  logic [31:0]                i_reg_wdata,
  output logic                       o_reg_vld,
  output logic [31:0]                o_reg_rdata,
  // channels and time base
  input  logic [NUM_CHAN-1:0]        i_owner,
  input  vec_mode_t [NUM_CHAN-1:0]   i_vec_mode,
  input  gen_t [NUM_CHAN-1:0]        i_gen,
  input  logic [NUM_CHAN-1:0]        i_wide,
  input  logic [NUM_CHAN-1:0]        i_chan_busy,
  input  logic                       i_time_valid,
  input  sidx_t                      i_time_now,
  input  sidx_t                      i_progress_min,
  input  logic                       i_progress_vld,
  // dumps
  input  logic                       i_dump_vld,
  input  logic [CHAN_W-1:0]          i_dump_chan,
  input  logic [GEN_W-1:0]           i_dump_gen,
  input  logic                       i_dump_first,
  input  logic                       i_dump_restarted,
  input  logic [STREAM_W-1:0]        i_dump_stream,
  input  logic [SIDX_W-1:0]          i_dump_epoch,
  input  logic [SEQ_W-1:0]           i_dump_seq,
  input  logic [KCNT_W-1:0]          i_dump_kcnt,
  input  logic [SEC_W-1:0]           i_dump_sec,
  input  logic [INT_LEN_W-1:0]       i_dump_int_len,
  input  logic [CARR_W-1:0]          i_dump_carr_rate,
  input  logic [CODE_RATE_W-1:0]     i_dump_code_rate,
  input  logic [2*NUM_TAPS*ACC_W-1:0] i_dump_acc,
  output logic [6:0]                 o_dump_free,
  input  logic [15:0]                i_loop_delay,
  input  logic                       i_break,
  input  logic [NUM_CHAN-1:0]        i_overrun_stop,
  // arms
  output logic                       o_arm_vld,
  output logic [CHAN_W-1:0]          o_arm_chan,
  output logic [2:0]                 o_arm_op,
  output logic [SIDX_W-1:0]          o_arm_idx,
  output logic [CARR_W-1:0]          o_arm_carr_rate,
  output logic [CODE_RATE_W-1:0]     o_arm_code_rate,
  output logic                       o_arm_set_int,
  output logic                       o_arm_restart,
  output logic [INT_LEN_W-1:0]       o_arm_int_len,
  output logic [GEN_W-1:0]           o_arm_gen,
  input  logic                       i_arm_ready,
  input  logic                       i_result_vld,
  input  logic [CHAN_W-1:0]          i_result_chan,
  input  logic [2:0]                 i_result_op,
  input  logic [3:0]                 i_result_code,
  // records
  output logic                       o_rec_vld,
  output logic                       o_rec_sop,
  output logic                       o_rec_eop,
  output logic [AXI_DW-1:0]          o_rec_data,
  input  logic                       i_rec_ready,
  // code RAM
  output logic [CHAN_W-1:0]          o_ss_chan,
  input  logic [CRAM_AW-1:0]         i_sec_base,
  output logic                       o_code_rd,
  output logic [CRAM_AW-1:0]         o_code_addr,
  input  logic                       i_code_gnt,
  input  logic                       i_code_rvld,
  input  logic [31:0]                i_code_data,
  output logic                       o_irq_lost,
  output logic                       o_irq_refused,
  output logic                       o_irq_vec_refused,
  output logic                       o_irq_vec_stale
);

  reg_req_t    reg_req;
  reg_rsp_t    reg_rsp;
  dump_t       dump;
  arm_t        arm;
  arm_result_t arm_result;
  rec_word_t   rec;

  assign reg_req.vld   = i_reg_vld;
  assign reg_req.we    = i_reg_we;
  assign reg_req.addr  = i_reg_addr;
  assign reg_req.wdata = i_reg_wdata;
  assign o_reg_vld     = reg_rsp.vld;
  assign o_reg_rdata   = reg_rsp.rdata;

  always_comb begin
    dump                = '0;
    dump.head.chan      = i_dump_chan;
    dump.head.gen       = i_dump_gen;
    dump.head.first     = i_dump_first;
    dump.head.restarted = i_dump_restarted;
    dump.head.stream    = i_dump_stream;
    dump.head.epoch_idx = i_dump_epoch;
    dump.head.seq       = i_dump_seq;
    dump.head.kcnt      = i_dump_kcnt;
    dump.head.sec_idx   = i_dump_sec;
    dump.head.int_len   = i_dump_int_len;
    dump.head.carr_rate = i_dump_carr_rate;
    dump.head.code_rate = i_dump_code_rate;
    dump.acc            = i_dump_acc;
  end

  assign o_arm_chan      = arm.chan;
  assign o_arm_op        = arm.op;
  assign o_arm_idx       = arm.idx;
  assign o_arm_carr_rate = arm.upd.carr_rate;
  assign o_arm_code_rate = arm.upd.code_rate;
  assign o_arm_set_int   = arm.upd.set_int;
  assign o_arm_restart   = arm.upd.restart;
  assign o_arm_int_len   = arm.upd.int_len;
  assign o_arm_gen       = arm.gen;

  always_comb begin
    arm_result           = '0;
    arm_result.vld       = i_result_vld;
    arm_result.chan      = i_result_chan;
    arm_result.op        = cmd_op_e'(i_result_op);
    arm_result.result    = cmd_result_e'(i_result_code);
  end

  assign o_rec_vld  = rec.vld;
  assign o_rec_sop  = rec.sop;
  assign o_rec_eop  = rec.eop;
  assign o_rec_data = rec.data;

  chb_loop u_loop (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_reg       (reg_req),
    .o_reg       (reg_rsp),
    .i_owner     (i_owner),
    .i_vec_mode  (i_vec_mode),
    .i_gen       (i_gen),
    .i_wide      (i_wide),
    .i_chan_busy (i_chan_busy),
    .i_time_valid(i_time_valid),
    .i_time_now  (i_time_now),
    .i_progress_min(i_progress_min),
    .i_progress_vld(i_progress_vld),
    .i_dump_vld  (i_dump_vld),
    .i_dump      (dump),
    .o_dump_free (o_dump_free),
    .i_loop_delay(i_loop_delay),
    .i_break     (i_break),
    .i_overrun_stop(i_overrun_stop),
    .o_arm_vld   (o_arm_vld),
    .o_arm       (arm),
    .i_arm_ready (i_arm_ready),
    .i_arm_result(arm_result),
    .o_rec       (rec),
    .i_rec_ready (i_rec_ready),
    .o_ss_chan   (o_ss_chan),
    .i_sec_base  (i_sec_base),
    .o_code_rd   (o_code_rd),
    .o_code_addr (o_code_addr),
    .i_code_gnt  (i_code_gnt),
    .i_code_rvld (i_code_rvld),
    .i_code_data (i_code_data),
    .o_irq_lost  (o_irq_lost),
    .o_irq_refused(o_irq_refused),
    .o_irq_vec_refused(o_irq_vec_refused),
    .o_irq_vec_stale(o_irq_vec_stale)
  );

endmodule
