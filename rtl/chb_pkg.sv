// Shared types, widths, record layouts and register offsets of the baseband.
package chb_pkg;

  // SIZES
  localparam int NUM_CHAN = 64;
  localparam int CHAN_W = 6;
  localparam int LANES = 16;
  localparam int LANE_W = 4;
  localparam int SIDX_W = 48;  // sample index
  localparam int WIDX_W = SIDX_W - LANE_W;  // ring word index
  localparam int RING_WORDS = 4096;
  localparam int RING_AW = 12;
  localparam int RING_BANKS = 16;
  localparam int SMP_W = 4;  // ring sample component
  localparam int WORD_W = LANES * 2 * SMP_W;  // one ring word per stream
  localparam int START_MARGIN_WORDS = 8;
  localparam int RING_RUN_W = 2;  // ring run tag, advanced at every stream break
  localparam int WRING_WORDS = 8192;  // wide ring
  localparam int WRING_AW = 13;
  localparam int STREAM_W = 2;
  localparam int START_MARGIN_WIDE = 144;  // wide words inside the ring's depth for a start

  // NCO AND CODE WIDTHS
  localparam int CARR_W = 32;
  localparam int CYC_W = 32;
  localparam int CODE_INT_W = 14;
  localparam int CODE_FRAC_W = 32;
  localparam int CODE_PH_W = CODE_INT_W + CODE_FRAC_W;
  localparam int CODE_RATE_W = 32;
  localparam logic [CODE_RATE_W-1:0] CODE_RATE_MAX = 32'h4000_0000;
  localparam int CODE_LEN_MIN = 64;
  localparam int TAP_FRAC_W = 15;  // tap phase resolution, 2^-15 chip
  localparam int SPACING_W = 16;
  localparam int OFS_W = LANE_W + TAP_FRAC_W;  // lane phase relative to window[0]
  localparam int WIN_CHIPS = 16;
  localparam int WIN_ANCHOR = 3;  // window[3] holds the prompt chip at block start
  localparam int MAX_ADVANCE = 4;
  localparam int LFSR_W = 14;
  localparam int NOISE_W = 15;
  localparam int SEC_W = 10;
  localparam int KCNT_W = 32;
  localparam int INT_LEN_W = 5;
  localparam int INT_LEN_MAX = 20;
  localparam int GEN_W = 4;
  localparam int ACC_W = 32;
  localparam int NUM_TAPS = 6;
  localparam int CRAM_WORDS = 8192;
  localparam int CRAM_AW = 13;
  localparam int SEQ_W = 16;

  // FIXED LATENCIES BETWEEN UNITS
  localparam int BUF_RD_LAT = 3;  // correlator read request to data
  localparam int CODE_LAT = 4;  // code request to taps
  localparam int PF_LEAD = 6;  // prefetch to first block of the run
  localparam int CORR_PIPE_MAX = 24;  // blocks that can be inside the correlator
  localparam int PRIME_QUEUE_DEPTH = 2;  // code primes queued ahead of the one being built

  // AXI
  localparam int AXIL_AW = 17;
  localparam int AXI_AW = 40;
  localparam int AXI_DW = 64;
  localparam int AXI_IDW = 4;

  // REGISTER TARGETS
  // Units behind the host's register decoder, one request valid each
  localparam int TGT_FE = 0;
  localparam int TGT_ITF = 1;
  localparam int TGT_TIME = 2;
  localparam int TGT_SCHED = 3;
  localparam int TGT_CODE = 4;
  localparam int TGT_ACQ = 5;
  localparam int TGT_LOOP = 6;
  localparam int TGT_GLOBAL = 7;
  localparam int TGT_TRK = 8;
  localparam int TGT_MEAS = 9;
  localparam int TGT_NONE = 10;
  localparam int TGT_N = 11;

  typedef logic [CHAN_W-1:0] chan_t;
  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [SIDX_W-1:0] sidx_t;
  typedef logic [WIDX_W-1:0] widx_t;
  typedef logic [CODE_PH_W-1:0] code_ph_t;
  typedef logic [GEN_W-1:0] gen_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic [WORD_W-1:0] ring_word_t;
  typedef logic [RING_RUN_W-1:0] ring_run_t;
  typedef logic [STREAM_W-1:0] stream_t;  // 0 and 1 main streams, 2 wide stream
  typedef logic [1:0] vec_mode_t;  // CH_CFG.vec

  localparam vec_mode_t VEC_OFF_MODE = 2'd0;

  localparam stream_t STREAM_WIDE = 2'd2;

  // TAP ORDER
  typedef enum logic [2:0] {
    TAP_VE = 3'd0,
    TAP_E  = 3'd1,
    TAP_P  = 3'd2,
    TAP_L  = 3'd3,
    TAP_VL = 3'd4,
    TAP_N  = 3'd5
  } tap_e;

  // COMMANDS
  typedef enum logic [2:0] {
    OP_NONE   = 3'd0,
    OP_START  = 3'd1,
    OP_STOP   = 3'd2,
    OP_UPDATE = 3'd3,
    OP_CANCEL = 3'd4
  } cmd_op_e;

  typedef enum logic [3:0] {
    RES_ACCEPTED    = 4'd0,
    RES_LATE        = 4'd1,
    RES_START_OLD   = 4'd2,
    RES_START_EPOCH = 4'd3,
    RES_SLOT_FULL   = 4'd4,
    RES_QUEUE_FULL  = 4'd5,
    RES_OWNER       = 4'd6,
    RES_STATE       = 4'd7,
    RES_ORDER       = 4'd8,
    RES_STREAM      = 4'd9,
    RES_STALE       = 4'd10,
    RES_RANGE       = 4'd11
  } cmd_result_e;

  typedef enum logic [1:0] {
    CH_IDLE   = 2'd0,
    CH_ARMED  = 2'd1,
    CH_ACTIVE = 2'd2
  } ch_state_e;

  typedef struct packed {
    logic [CARR_W-1:0]      carr_phase;
    logic [CARR_W-1:0]      carr_rate;
    code_ph_t               code_phase;
    logic [CODE_RATE_W-1:0] code_rate;
    logic [CODE_INT_W-1:0]  code_len;
    logic [SEC_W-1:0]       sec_len_m1;
    logic [SEC_W-1:0]       sec_idx;
    logic [INT_LEN_W-1:0]   int_len;
    gen_t                   gen;
    stream_t                stream;
  } start_t;

  typedef struct packed {
    logic [CARR_W-1:0]      carr_rate;
    logic [CODE_RATE_W-1:0] code_rate;
    logic                   set_int;
    logic                   restart;
    logic [INT_LEN_W-1:0]   int_len;
  } upd_t;

  // An arm from the acquisition handoff (start) or the loop engine (update)
  typedef struct packed {
    chan_t   chan;
    cmd_op_e op;
    sidx_t   idx;
    start_t  start;
    upd_t    upd;
    gen_t    gen;  // loop engine: generation of the dump the update came from
  } arm_t;

  typedef struct packed {
    logic        vld;
    chan_t       chan;
    cmd_op_e     op;
    cmd_result_e result;
    logic [1:0]  discarded;
  } arm_result_t;

  // SCHEDULER TO CORRELATOR: ONE BLOCK
  // Events are at lanes of this block. Two updates are in sample order, and
  // every event lane is that of its own sample.
  typedef struct packed {
    logic        vld;
    logic        first;       // first block of a run: take the prefetched context
    logic        last;        // last block of a run: write the context back
    chan_t       chan;
    stream_t     stream;
    ring_run_t   ring_run;    // ring run the block was issued in
    widx_t       word;
    logic        start_vld;
    lane_t       start_lane;
    start_t      start;
    logic        stop_vld;
    lane_t       stop_lane;
    logic [1:0]  upd_vld;
    lane_t [1:0] upd_lane;
    upd_t [1:0]  upd;
    logic        latch_vld;
    lane_t       latch_lane;
    logic        latch_slot;
  } blk_t;

  typedef struct packed {
    logic  vld;
    chan_t chan;
  } chan_evt_t;

  // CORRELATOR TO CODE GENERATOR: ONE BLOCK
  typedef struct packed {
    logic vld;
    logic first;
    logic last;
    chan_t chan;
    logic [$clog2(MAX_ADVANCE+1)-1:0] advance;  // chips the window shifts after this block
    logic [LANES-1:0][OFS_W-1:0] ofs;  // prompt phase of each lane from window[0], 2^-15 chip
  } code_req_t;

  typedef logic [LANES-1:0][NUM_TAPS-1:0] code_taps_t;  // bit set: replica -1

  // Start preparation of a channel's code state
  typedef struct packed {
    chan_t                 chan;
    logic [CODE_INT_W-1:0] code_int;
    logic [CODE_INT_W-1:0] code_len;
    logic [SEC_W-1:0]      sec_len_m1;
    logic [SEC_W-1:0]      sec_idx;
  } prime_t;

  // RING READ
  typedef struct packed {
    logic      vld;
    stream_t   stream;
    ring_run_t run;     // only a read of the current run can succeed
    widx_t     word;
  } ring_rd_t;

  typedef struct packed {
    logic       vld;
    logic       ok;    // 0: the word was overwritten before the read
    ring_word_t data;
  } ring_rsp_t;

  // CORRELATOR OUTPUTS
  // Dump record without the sums
  typedef struct packed {
    chan_t                  chan;
    gen_t                   gen;
    logic                   first;
    logic                   restarted;
    stream_t                stream;
    sidx_t                  epoch_idx;
    logic [SEQ_W-1:0]       seq;
    logic [KCNT_W-1:0]      kcnt;
    logic [SEC_W-1:0]       sec_idx;
    logic [INT_LEN_W-1:0]   int_len;
    logic [CARR_W-1:0]      carr_rate;
    logic [CODE_RATE_W-1:0] code_rate;
  } dump_head_t;

  typedef struct packed {
    dump_head_t            head;
    acc_t [2*NUM_TAPS-1:0] acc;   // {noise Q, noise I, ..., VE Q, VE I}: index 2*tap + (Q ? 1 : 0)
  } dump_t;

  typedef struct packed {
    logic              valid;        // 0: the block was lost to a ring overrun
    logic              slot;
    chan_t             chan;
    stream_t           stream;
    gen_t              gen;
    code_ph_t          code_phase;
    logic [KCNT_W-1:0] kcnt;
    logic [SEC_W-1:0]  sec_idx;
    logic [CYC_W-1:0]  carr_cycles;
    logic [CARR_W-1:0] carr_frac;
  } latch_t;

  typedef struct packed {
    logic  vld;
    chan_t chan;
    gen_t  gen;
    sidx_t epoch_idx;
  } dump_evt_t;

  // REGISTER BUS (host to units, one access at a time)
  typedef struct packed {
    logic               vld;
    logic               we;
    logic [AXIL_AW-1:0] addr;
    logic [31:0]        wdata;
  } reg_req_t;

  typedef struct packed {
    logic        vld;
    logic [31:0] rdata;
  } reg_rsp_t;

  // RECORD STREAM (whole records, one 64-bit word a cycle)
  typedef struct packed {
    logic              vld;
    logic              sop;
    logic              eop;
    logic [AXI_DW-1:0] data;
  } rec_word_t;

  // RECORDS
  localparam logic [7:0] REC_DUMP = 8'h01;
  localparam logic [7:0] REC_EPOCH = 8'h02;
  localparam logic [7:0] REC_ACQ = 8'h03;
  localparam logic [7:0] REC_TMARK = 8'h04;
  localparam logic [7:0] REC_LOOP = 8'h05;
  localparam logic [7:0] REC_LOST = 8'hFF;
  localparam int REC_DUMP_WORDS = 10;
  localparam int REC_EPOCH_WORDS = 2 + 3 * NUM_CHAN;
  localparam int REC_TMARK_WORDS = 2;
  localparam int REC_ACQ_WORDS = 6;
  localparam int REC_LOOP_WORDS = 4;
  localparam int REC_LEN_W = 12;

  typedef struct packed {
    logic [15:0]          spec;
    logic [SEQ_W-1:0]     seq;
    logic [11:0]          rsvd;
    logic [REC_LEN_W-1:0] len;
    logic [7:0]           rtype;
  } rec_hdr_t;

  // INTERRUPTS
  localparam int IRQ_W = 20;
  localparam int IRQ_CMD_REFUSED = 0;
  localparam int IRQ_CHAN_OVERRUN = 1;
  localparam int IRQ_TRK_WM = 2;
  localparam int IRQ_MEAS_WM = 3;
  localparam int IRQ_RING_DROP = 4;
  localparam int IRQ_AXI_ERROR = 5;
  localparam int IRQ_RING_FATAL = 6;
  localparam int IRQ_EPOCH_LOST = 7;
  localparam int IRQ_STREAM_BREAK = 8;
  localparam int IRQ_FE_APPLIED = 9;
  localparam int IRQ_HIST = 10;
  localparam int IRQ_TIME_MARK = 11;
  localparam int IRQ_PPS = 12;
  localparam int IRQ_ACQ_DONE = 13;
  localparam int IRQ_ACQ_ERROR = 14;
  localparam int IRQ_LOCK_LOST = 15;
  localparam int IRQ_TMARK_LOST = 16;
  localparam int IRQ_LOOP_REFUSED = 17;
  localparam int IRQ_VEC_REFUSED = 18;
  localparam int IRQ_VEC_STALE = 19;

  // REGISTER OFFSETS
  localparam logic [31:0] CHB_ID = 32'h4348_4247;
  localparam logic [31:0] CHB_VERSION = 32'h0001_0000;

  localparam logic [AXIL_AW-1:0] REG_ID = 17'h0_0000;
  localparam logic [AXIL_AW-1:0] REG_VERSION = 17'h0_0004;
  localparam logic [AXIL_AW-1:0] REG_BUILD = 17'h0_0008;
  localparam logic [AXIL_AW-1:0] REG_CTRL = 17'h0_000C;
  localparam logic [AXIL_AW-1:0] REG_STATUS = 17'h0_0010;
  localparam logic [AXIL_AW-1:0] REG_IRQ_STATUS = 17'h0_0020;
  localparam logic [AXIL_AW-1:0] REG_IRQ_ENABLE = 17'h0_0024;
  localparam logic [AXIL_AW-1:0] REG_REFUSED_LO = 17'h0_0030;
  localparam logic [AXIL_AW-1:0] REG_REFUSED_HI = 17'h0_0034;

  localparam logic [AXIL_AW-1:0] REG_FE_CTRL = 17'h0_0100;
  localparam logic [AXIL_AW-1:0] REG_FE_STATUS = 17'h0_0104;
  localparam logic [AXIL_AW-1:0] REG_FE_IF_STEP = 17'h0_0108;
  localparam logic [AXIL_AW-1:0] REG_FE_APPLY = 17'h0_010C;
  localparam logic [AXIL_AW-1:0] REG_FE_GAIN0 = 17'h0_0110;
  localparam logic [AXIL_AW-1:0] REG_FE_GAIN1 = 17'h0_0114;
  localparam logic [AXIL_AW-1:0] REG_FE_DC_SHIFT = 17'h0_0118;
  localparam logic [AXIL_AW-1:0] REG_FE_HIST_CFG = 17'h0_011C;
  localparam logic [AXIL_AW-1:0] REG_FE_APPLIED_IDX_LO = 17'h0_0120;
  localparam logic [AXIL_AW-1:0] REG_FE_APPLIED_IDX_HI = 17'h0_0124;
  localparam logic [AXIL_AW-1:0] REG_FE_HIST_SEQ = 17'h0_0128;
  localparam logic [AXIL_AW-1:0] REG_RING_WR_WORD_LO = 17'h0_012C;
  localparam logic [AXIL_AW-1:0] REG_RING_WR_WORD_HI = 17'h0_0130;
  localparam logic [AXIL_AW-1:0] REG_RING_OVERRUNS = 17'h0_0134;
  localparam logic [AXIL_AW-1:0] REG_FE_GAIN2 = 17'h0_0138;
  localparam logic [AXIL_AW-1:0] REG_FE_HIST0 = 17'h0_0140;
  localparam logic [AXIL_AW-1:0] REG_FE_HIST1 = 17'h0_0160;
  localparam logic [AXIL_AW-1:0] REG_FE_HIST2 = 17'h0_0180;
  localparam logic [AXIL_AW-1:0] REG_RING2_WR_WORD_LO = 17'h0_01A0;
  localparam logic [AXIL_AW-1:0] REG_RING2_WR_WORD_HI = 17'h0_01A4;

  localparam logic [AXIL_AW-1:0] REG_ITF_BASE = 17'h0_0200;

  localparam logic [AXIL_AW-1:0] REG_TIME_CTRL = 17'h0_0300;
  localparam logic [AXIL_AW-1:0] REG_TIME_STATUS = 17'h0_0304;
  localparam logic [AXIL_AW-1:0] REG_EPOCH_FIRST_LO = 17'h0_0308;
  localparam logic [AXIL_AW-1:0] REG_EPOCH_FIRST_HI = 17'h0_030C;
  localparam logic [AXIL_AW-1:0] REG_EPOCH_PER_INT = 17'h0_0310;
  localparam logic [AXIL_AW-1:0] REG_EPOCH_PER_FRAC = 17'h0_0314;
  localparam logic [AXIL_AW-1:0] REG_EPOCH_DONE_LO = 17'h0_0318;
  localparam logic [AXIL_AW-1:0] REG_EPOCH_DONE_HI = 17'h0_031C;
  localparam logic [AXIL_AW-1:0] REG_TIME_NOW_LO = 17'h0_0320;
  localparam logic [AXIL_AW-1:0] REG_TIME_NOW_HI = 17'h0_0324;
  localparam logic [AXIL_AW-1:0] REG_TIME_FRAC = 17'h0_0328;
  localparam logic [AXIL_AW-1:0] REG_TIME_SUB_STEP = 17'h0_032C;
  localparam logic [AXIL_AW-1:0] REG_PPS_NEXT_LO = 17'h0_0330;
  localparam logic [AXIL_AW-1:0] REG_PPS_NEXT_HI = 17'h0_0334;
  localparam logic [AXIL_AW-1:0] REG_PPS_PERIOD_INT = 17'h0_0338;
  localparam logic [AXIL_AW-1:0] REG_PPS_PERIOD_FRAC = 17'h0_033C;
  localparam logic [AXIL_AW-1:0] REG_PPS_WIDTH = 17'h0_0340;
  localparam logic [AXIL_AW-1:0] REG_TMARK_IDX_LO = 17'h0_0344;
  localparam logic [AXIL_AW-1:0] REG_TMARK_IDX_HI = 17'h0_0348;
  localparam logic [AXIL_AW-1:0] REG_TMARK_STATUS = 17'h0_034C;
  localparam logic [AXIL_AW-1:0] REG_TMARK_LOST = 17'h0_0350;

  localparam logic [AXIL_AW-1:0] REG_TRK_RING = 17'h0_0400;
  localparam logic [AXIL_AW-1:0] REG_MEAS_RING = 17'h0_0440;
  localparam logic [AXIL_AW-1:0] RING_CTRL_OFS = 17'h00;
  localparam logic [AXIL_AW-1:0] RING_BASE_LO_OFS = 17'h04;
  localparam logic [AXIL_AW-1:0] RING_BASE_HI_OFS = 17'h08;
  localparam logic [AXIL_AW-1:0] RING_WR_OFS = 17'h0C;
  localparam logic [AXIL_AW-1:0] RING_RD_OFS = 17'h10;
  localparam logic [AXIL_AW-1:0] RING_WATERMARK_OFS = 17'h14;
  localparam logic [AXIL_AW-1:0] RING_DROPS_OFS = 17'h18;
  localparam logic [AXIL_AW-1:0] RING_STATUS_OFS = 17'h1C;

  localparam logic [AXIL_AW-1:0] REG_SCHED_MIN_RUN = 17'h0_0500;
  localparam logic [AXIL_AW-1:0] REG_STAT_CTRL = 17'h0_0504;
  localparam logic [AXIL_AW-1:0] REG_STAT_CYCLES = 17'h0_0508;
  localparam logic [AXIL_AW-1:0] REG_STAT_BUSY = 17'h0_050C;
  localparam logic [AXIL_AW-1:0] REG_STAT_RUNS = 17'h0_0510;
  localparam logic [AXIL_AW-1:0] REG_STAT_RUN_HIST = 17'h0_0520;
  localparam logic [AXIL_AW-1:0] REG_LOOP_DELAY = 17'h0_0540;

  localparam logic [AXIL_AW-1:0] REG_CMD_IDX_LO = 17'h0_0600;
  localparam logic [AXIL_AW-1:0] REG_CMD_IDX_HI = 17'h0_0604;
  localparam logic [AXIL_AW-1:0] REG_CMD_CARR_PHASE = 17'h0_0608;
  localparam logic [AXIL_AW-1:0] REG_CMD_CARR_RATE = 17'h0_060C;
  localparam logic [AXIL_AW-1:0] REG_CMD_CODE_PHASE_FRAC = 17'h0_0610;
  localparam logic [AXIL_AW-1:0] REG_CMD_CODE_PHASE_INT = 17'h0_0614;
  localparam logic [AXIL_AW-1:0] REG_CMD_CODE_RATE = 17'h0_0618;
  localparam logic [AXIL_AW-1:0] REG_CMD_CODE = 17'h0_061C;
  localparam logic [AXIL_AW-1:0] REG_CMD_INT = 17'h0_0620;
  localparam logic [AXIL_AW-1:0] REG_CMD_ISSUE = 17'h0_0624;
  localparam logic [AXIL_AW-1:0] REG_CMD_RESULT = 17'h0_0628;

  localparam logic [AXIL_AW-1:0] REG_ACQ_BASE = 17'h0_0700;
  localparam logic [AXIL_AW-1:0] REG_LOOP_BASE = 17'h0_0800;

  localparam logic [AXIL_AW-1:0] REG_CH_BASE = 17'h0_2000;
  localparam int CH_STRIDE_LOG2 = 5;
  localparam logic [4:0] CH_CFG_OFS = 5'h00;
  localparam logic [4:0] CH_G1_OFS = 5'h04;
  localparam logic [4:0] CH_G2_OFS = 5'h08;
  localparam logic [4:0] CH_GOUT_OFS = 5'h0C;
  localparam logic [4:0] CH_MEM_OFS = 5'h10;
  localparam logic [4:0] CH_SEC_OFS = 5'h14;
  localparam logic [4:0] CH_SPACING_OFS = 5'h18;
  localparam logic [4:0] CH_STATUS_OFS = 5'h1C;

  localparam logic [AXIL_AW-1:0] REG_CRAM_BASE = 17'h1_0000;

  // INTERFERENCE UNIT BUSES (field layouts in chb_itf_pkg, default build only)
  localparam int ITF_EN_W = 3;  // per stream
  localparam int ITF_CFG_W = 40;
  localparam int ITF_SNAP_W = 98;  // per stream

  // RESET VALUES
  localparam logic [11:0] FE_GAIN_RESET = 12'd512;
  localparam logic [3:0] FE_DC_SHIFT_RESET = 4'd8;
  localparam logic [4:0] FE_HIST_LOG2_RESET = 5'd16;
  localparam logic [31:0] EPOCH_PER_INT_RESET = 32'd65470;
  localparam logic [15:0] EPOCH_PER_NUM_RESET = 16'd2;
  localparam logic [15:0] EPOCH_PER_DEN_RESET = 16'd5;
  localparam logic [31:0] SUB_STEP_RESET = 32'h29E6_A76A;
  localparam logic [31:0] PPS_PERIOD_INT_RESET = 32'd65470400;
  localparam logic [25:0] PPS_WIDTH_RESET = 26'd40000000;
  localparam logic [6:0] MIN_RUN_RESET = 7'd8;
  localparam logic [15:0] LOOP_DELAY_RESET = 16'd1024;
  localparam logic [15:0] SPACING_RESET = 16'd16384;

  // INDEX COMPARES
  // Indices wrap, so they compare by the sign of their difference modulo the width. A difference
  // of exactly half the range counts as earlier.
  function automatic logic sidx_earlier(input sidx_t a, input sidx_t b);
    sidx_t diff;
    diff = a - b;
    return diff[SIDX_W-1];
  endfunction

  function automatic logic sidx_later(input sidx_t a, input sidx_t b);
    sidx_t diff;
    diff = a - b;
    return !diff[SIDX_W-1] && a != b;
  endfunction

  // a is later than b - 1, so that a limit of the form "later than b - 1" needs no decrement.
  // The difference a - b is then at most 2^47 - 2, and it is 2^47 - 1 exactly when b + ~a is 0
  // modulo 2^47, which a zero test of the sum finds without a carry chain.
  function automatic logic sidx_later_prev(input sidx_t a, input sidx_t b);
    sidx_t diff;
    logic [SIDX_W-2:0] low_a;
    logic [SIDX_W-2:0] low_b;
    logic below_half;
    diff = a - b;
    low_a = ~a[SIDX_W-2:0];
    low_b = b[SIDX_W-2:0];
    below_half = (low_b ^ low_a) != ((low_b | low_a) << 1);
    return !diff[SIDX_W-1] && below_half;
  endfunction

  function automatic logic widx_earlier(input widx_t a, input widx_t b);
    widx_t diff;
    diff = a - b;
    return diff[WIDX_W-1];
  endfunction

  function automatic logic widx_later(input widx_t a, input widx_t b);
    widx_t diff;
    diff = a - b;
    return !diff[WIDX_W-1] && a != b;
  endfunction

  // Carrier replica: 3-bit phase sector to cos and sin levels
  function automatic logic signed [2:0] carr_cos(input logic [2:0] sector);
    case (sector)
      3'd0, 3'd7: carr_cos = 3'sd2;
      3'd1, 3'd6: carr_cos = 3'sd1;
      3'd2, 3'd5: carr_cos = -3'sd1;
      default: carr_cos = -3'sd2;
    endcase
  endfunction

  function automatic logic signed [2:0] carr_sin(input logic [2:0] sector);
    case (sector)
      3'd1, 3'd2: carr_sin = 3'sd2;
      3'd0, 3'd3: carr_sin = 3'sd1;
      3'd4, 3'd7: carr_sin = -3'sd1;
      default: carr_sin = -3'sd2;
    endcase
  endfunction

endpackage
