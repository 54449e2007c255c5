// Types, widths and pipeline timing of the loop engine.
package chb_loop_pkg;

  import chb_pkg::*;

  // SIZES
  localparam int VAL_W = 16;  // prescaled correlator sum
  localparam int POW_W = 32;  // I^2 + Q^2 of prescaled sums
  localparam int DISC_W = 16;  // discriminator outputs
  localparam int MEAN_LEN_MAX = 15;
  localparam int MEAN_SLOTS = 16;
  localparam int MEAN_SUM_W = 36;
  localparam int AVG_W = 40;  // C/N0 averages in 2^-8
  localparam int CN0_W = 16;
  localparam int BINS = 32;
  localparam int BIN_W = 8;
  localparam int HIST_LEN = 1024;  // signs kept per channel
  localparam int HIST_WORDS = HIST_LEN / 32;
  localparam int HIST_POS_W = $clog2(HIST_LEN);
  localparam int HIST_CNT_W = HIST_POS_W + 1;
  localparam int SS_LEN_W = 10;  // secondary length minus 1
  localparam int SS_METRIC_W = 12;
  localparam int INTEG_W = 64;  // filter integrators, binary point at bit 32
  localparam int COEF_M_W = 16;
  localparam int COEF_S_W = 6;
  localparam int NUM_COEF = 8;
  localparam int LOCK_W = 8;
  localparam int QUEUE_DEPTH = 64;
  localparam int OUT_DEPTH = 4;
  localparam int SLOTS = 4;
  localparam int ISSUE_GAP = 16;
  localparam int VEC_SETS = 4;
  localparam int VEC_SET_W = $clog2(VEC_SETS);
  localparam int VEC_TERMS = 4;  // i = 0 to 3 of the common state
  localparam int GEOM_WORDS = 8;
  localparam int GEOM_AW = CHAN_W + 3;
  localparam int VEC_AGE_W = 24;
  localparam int VEC_T_W = VEC_AGE_W + 1;  // age limit of a wide channel
  localparam int MARK_W = 8;  // take and finish counts, modulo 2^8
  localparam int MUL_W = 33;  // vector multiplier operands
  localparam int MUL_P_W = 2 * MUL_W;

  // COEFFICIENT INDICES
  localparam int K_C0 = 0;
  localparam int K_C1 = 1;
  localparam int K_C2 = 2;
  localparam int K_F0 = 3;
  localparam int K_F1 = 4;
  localparam int K_D0 = 5;
  localparam int K_D1 = 6;
  localparam int K_A = 7;

  // PIPELINE TIMING, cycles after the issue of a dump
  localparam int FRONT_LAT = 7;  // vectors, divider and C/N0 inputs
  localparam int CORDIC_LAT = 20;
  localparam int DIV_LAT = 19;
  localparam int CN0_LAT = 8;
  localparam int T_COSTAS = FRONT_LAT + CORDIC_LAT;
  localparam int T_FLL = T_COSTAS + 1;
  localparam int T_DIV = FRONT_LAT + DIV_LAT;
  localparam int T_CN0 = FRONT_LAT + CN0_LAT;
  localparam int T_FILT = T_FLL;  // filter inputs complete
  localparam int T_COEF = T_FILT - 10;  // coefficient burst start
  localparam int FILT_LAT = 13;
  localparam int LOOP_LAT = T_FILT + FILT_LAT;  // output entry written
  localparam int PIPE_LEN = LOOP_LAT + 1;
  localparam int MUL_LAT = 5;
  localparam int PRED_LAT = 6 + MUL_LAT;  // prediction written to its token slot
  localparam int VEC_FRAME = 16;  // sweep cycles per row

  // REGISTER MAP
  localparam logic [AXIL_AW-1:0] REG_LOOP_LOCK = 17'h0_0C00;
  localparam logic [AXIL_AW-1:0] REG_LOOP_CN0_CFG = 17'h0_0C04;
  localparam logic [AXIL_AW-1:0] REG_LOOP_BSYNC = 17'h0_0C08;
  localparam logic [AXIL_AW-1:0] REG_LOOP_LOST_LO = 17'h0_0C10;
  localparam logic [AXIL_AW-1:0] REG_LOOP_LOST_HI = 17'h0_0C14;
  localparam logic [AXIL_AW-1:0] REG_LOOP_SS_CTRL = 17'h0_0C20;
  localparam logic [AXIL_AW-1:0] REG_LOOP_SS_STATUS = 17'h0_0C2C;
  localparam logic [AXIL_AW-1:0] REG_LOOP_SS_INFO = 17'h0_0C30;
  localparam logic [AXIL_AW-1:0] REG_VEC_STATUS = 17'h0_0C40;
  localparam logic [AXIL_AW-1:0] REG_VEC_AGE = 17'h0_0C44;
  localparam logic [AXIL_AW-1:0] REG_VEC_COMMIT_LO = 17'h0_0C48;
  localparam logic [AXIL_AW-1:0] REG_VEC_COMMIT_HI = 17'h0_0C4C;
  localparam logic [AXIL_AW-1:0] REG_VEC_RATE = 17'h0_0C50;
  localparam logic [AXIL_AW-1:0] REG_VEC_SLOPE = 17'h0_0C60;
  localparam logic [AXIL_AW-1:0] REG_VEC_CODE = 17'h0_0C70;
  localparam logic [AXIL_AW-1:0] REG_VEC_GEOM = 17'h0_1800;
  localparam logic [1:0] LOOP_CFG_OFS = 2'd0;
  localparam logic [1:0] LOOP_CN0_OFS_OFS = 2'd1;
  localparam logic [1:0] LOOP_STATUS_OFS = 2'd2;

  // RESET VALUES
  localparam logic [31:0] LOOP_CFG_RESET = 32'h0013_0A02;
  localparam logic [15:0] CN0_OFS_RESET = 16'd7680;
  localparam logic [31:0] LOOP_LOCK_RESET = 32'h1010_1000;
  localparam logic [31:0] LOOP_CN0_CFG_RESET = 32'h0005_1A00;
  localparam logic [7:0] BSYNC_THR_RESET = 8'd16;
  localparam logic [VEC_AGE_W-1:0] VEC_AGE_RESET = 24'd2618816;

  // GEOMETRY ROW WORDS
  localparam int GEOM_BC = 0;
  localparam int GEOM_BP = 1;
  localparam int GEOM_SC = 2;
  localparam int GEOM_SP = 3;
  localparam int GEOM_G0 = 4;

  // VECTOR MODES AND COMMIT OUTCOMES
  localparam vec_mode_t VEC_CODE = 2'd1;
  localparam vec_mode_t VEC_BOTH = 2'd2;

  typedef enum logic [3:0] {
    COMMIT_ACCEPTED = 4'd0,
    COMMIT_LATE     = 4'd1,
    COMMIT_STREAM   = 4'd2,
    COMMIT_FULL     = 4'd3,
    COMMIT_BUSY     = 4'd4
  } commit_result_e;

  // Correlator sums the engine uses, index 2 * tap + (Q ? 1 : 0)
  localparam int S_IE = 0;
  localparam int S_QE = 1;
  localparam int S_IP = 2;
  localparam int S_QP = 3;
  localparam int S_IL = 4;
  localparam int S_QL = 5;
  localparam int S_IN = 6;
  localparam int S_QN = 7;
  localparam int NUM_SUMS = 8;

  typedef logic signed [VAL_W-1:0] val_t;
  typedef logic signed [INTEG_W-1:0] integ_t;
  typedef logic [VEC_SET_W-1:0] vec_set_t;
  typedef logic signed [31:0] geom_word_t;
  typedef logic [MARK_W-1:0] mark_t;

  // 64-bit sum with the upper half formed for both carries beside the lower half, because
  // synthesis builds one long carry chain for a plain sum and that misses the cycle.
  // INTEGER HELPERS
  function automatic integ_t add_split(input integ_t a, input integ_t b);
    logic [  INTEG_W/2:0] low;
    logic [INTEG_W/2-1:0] high0;
    logic [INTEG_W/2-1:0] high1;
    low   = {1'b0, a[INTEG_W/2-1:0]} + {1'b0, b[INTEG_W/2-1:0]};
    high0 = a[INTEG_W-1:INTEG_W/2] + b[INTEG_W-1:INTEG_W/2];
    high1 = (INTEG_W / 2)'(({a[INTEG_W-1:INTEG_W/2], 1'b1} + {b[INTEG_W-1:INTEG_W/2], 1'b1}) >> 1);
    return {low[INTEG_W/2] ? high1 : high0, low[INTEG_W/2-1:0]};
  endfunction

  // Three carry-select parts, for a sum that feeds more logic in its own cycle
  function automatic integ_t add_thirds(input integ_t a, input integ_t b);
    localparam int PART_W = INTEG_W / 3;
    localparam int TOP_PART_W = INTEG_W - 2 * PART_W;
    logic [PART_W:0] low;
    logic [PART_W:0] mid0;
    logic [PART_W:0] mid1;
    logic [PART_W:0] mid;
    logic [TOP_PART_W-1:0] top0;
    logic [TOP_PART_W-1:0] top1;
    low  = {1'b0, a[PART_W-1:0]} + {1'b0, b[PART_W-1:0]};
    mid0 = {1'b0, a[2*PART_W-1:PART_W]} + {1'b0, b[2*PART_W-1:PART_W]};
    mid1 = {1'b0, a[2*PART_W-1:PART_W]} + {1'b0, b[2*PART_W-1:PART_W]} + 1'b1;
    top0 = a[INTEG_W-1:2*PART_W] + b[INTEG_W-1:2*PART_W];
    top1 = a[INTEG_W-1:2*PART_W] + b[INTEG_W-1:2*PART_W] + 1'b1;
    mid  = low[PART_W] ? mid1 : mid0;
    return {mid[PART_W] ? top1 : top0, mid[PART_W-1:0], low[PART_W-1:0]};
  endfunction

  // A clamp to 32 bits, by a sign-extension test of the upper bits
  function automatic logic signed [31:0] clamp32(input logic signed [63:0] value, input int width);
    logic upper_same;
    upper_same = 1'b1;
    for (int b = 31; b < 64; b++) begin
      if (b < width && value[b] != value[31]) upper_same = 1'b0;
    end
    if (upper_same) return value[31:0];
    return value[width-1] ? 32'sh8000_0000 : 32'sh7FFF_FFFF;
  endfunction

  // Laid out as the LOOP_CFG register
  typedef struct packed {
    logic [4:0] bit_period;   // minus 1
    logic [3:0] prescale;
    logic [3:0] mean_len;
    logic [2:0] reserved;
    logic       code_order2;
    logic       coherent;
    logic       fll;
    logic [1:0] carr_order;
  } loop_cfg_t;

  typedef struct packed {
    logic [COEF_S_W-1:0]        s;
    logic signed [COEF_M_W-1:0] m;
  } coef_t;

  // Dump as the engine keeps it
  typedef struct packed {
    chan_t                  chan;
    gen_t                   gen;
    logic                   first;
    stream_t                stream;
    sidx_t                  epoch_idx;
    logic [INT_LEN_W-1:0]   int_len;
    logic [SEC_W-1:0]       sec_idx;
    logic [CARR_W-1:0]      carr_rate;
    logic [CODE_RATE_W-1:0] code_rate;
    acc_t [NUM_SUMS-1:0]    corr;
  } loop_dump_t;

  // State read at issue and written back by the front
  typedef struct packed {
    val_t                       prev_i;
    val_t                       prev_q;
    logic [3:0]                 mean_k;
    logic [3:0]                 mean_cnt;
    logic [3:0]                 mean_slot;
    logic [MEAN_SUM_W-1:0]      mean_sum;
    logic [AVG_W-1:0]           avg_p;
    logic [AVG_W-1:0]           avg_n;
    logic [4:0]                 bs_phase;
    logic                       bs_sign;
    logic [4:0]                 bs_best;
    logic [BIN_W-1:0]           bs_bcnt;
    logic [BIN_W-1:0]           bs_second;
    logic                       bs_valid;
    logic [BINS-1:0][BIN_W-1:0] bs_bin;
    logic [31:0]                hist_word;  // signs not yet in the history RAM
    logic [HIST_POS_W-1:0]      hist_pos;   // dumps since the first, modulo HIST_LEN
    logic [HIST_CNT_W-1:0]      hist_cnt;
    logic [SEC_W-1:0]           hist_sec;
  } early_t;

  // State read and written around the filters
  typedef struct packed {
    integ_t            freq;
    integ_t            frate;
    integ_t            code;
    logic [CARR_W-1:0] rc0;
    logic [LOCK_W-1:0] pl_cnt;
    logic              pl;
    logic [LOCK_W-1:0] cl_cnt;
    logic              cl;
    logic              freewheel;
    logic              residual;   // r: F holds the residual of the carrier rate
    integ_t            pred_last;  // Pl
  } late_t;

  // Vector fields of the loop record, zero where no set was used
  typedef struct packed {
    vec_mode_t mode;
    logic      used;
    vec_set_t  set;
    logic      stale;
  } vec_tag_t;

  // Prediction towards the filters
  typedef struct packed {
    logic   carr;    // cv
    logic   code;    // pv
    integ_t pc;
    integ_t pc_neg;
    integ_t pp;
  } vec_pred_t;

  // Prediction request, taken at the issue of a dump
  typedef struct packed {
    chan_t     chan;
    gen_t      gen;
    logic      wide;
    vec_mode_t mode;
    sidx_t     upd_idx;  // Y
  } vec_req_t;

  // Prediction result, PRED_LAT cycles after the issue
  typedef struct packed {
    vec_tag_t  tag;
    vec_pred_t pred;
  } vec_rsp_t;

  // Row of a set
  typedef struct packed {
    gen_t               gen;
    logic signed [31:0] r1p;
    integ_t             r0p;
    logic signed [31:0] r1c;
    integ_t             r0c;
  } vec_row_t;

  typedef struct packed {
    logic     vld;
    vec_set_t set;
    chan_t    chan;
    vec_row_t row;
  } vec_row_wr_t;

  // Held sets as the issue and the prediction see them
  typedef struct packed {
    logic [VEC_SETS-1:0]  held;
    logic [VEC_SETS-1:0]  ready;     // swept, not aborted
    vec_set_t             oldest;
    logic [VEC_SET_W:0]   count;     // VEC_STATUS.held
    logic                 sweeping;  // the newest set is being swept
    sidx_t [VEC_SETS-1:0] start;     // S
  } vec_sets_t;

  // Common state, VEC_RATE, VEC_SLOPE and VEC_CODE
  typedef struct packed {
    geom_word_t [VEC_TERMS-1:0] code;
    geom_word_t [VEC_TERMS-1:0] slope;
    geom_word_t [VEC_TERMS-1:0] rate;
  } vec_state_t;

  // Laid out as VEC_STATUS
  typedef struct packed {
    commit_result_e     result;
    logic               busy;
    logic [VEC_SET_W:0] held;
  } vec_status_t;

  // Token data kept from issue to the output entry
  typedef struct packed {
    chan_t                  chan;
    gen_t                   gen;
    logic                   first;
    sidx_t                  epoch_idx;
    logic [CARR_W-1:0]      carr_rate;
    logic [CODE_RATE_W-1:0] code_rate;
    loop_cfg_t              cfg;
    vec_tag_t               vec;
    logic                   clipped;
    logic                   bs_valid;
    logic [4:0]             bs_offset;
    logic [CN0_W-1:0]       cn0;
  } token_t;

  // Finished update with its record fields
  typedef struct packed {
    chan_t                    chan;
    gen_t                     gen;
    logic                     first;
    sidx_t                    epoch_idx;
    sidx_t                    upd_idx;
    logic [CARR_W-1:0]        carr_rate;
    logic [CODE_RATE_W-1:0]   code_rate;
    logic                     pl;
    logic                     cl;
    logic                     freewheel;
    vec_tag_t                 vec;
    logic                     clipped;
    logic                     bs_valid;
    logic [4:0]               bs_offset;
    logic [CN0_W-1:0]         cn0;
    logic signed [DISC_W-1:0] e_phase;
    logic signed [DISC_W-1:0] e_freq;
    logic signed [DISC_W-1:0] e_code;
  } result_t;

  // Per-dump status towards the registers
  typedef struct packed {
    logic             vld;
    chan_t            chan;
    logic             pl;
    logic             cl;
    logic             freewheel;
    logic             bs_valid;
    logic [4:0]       bs_offset;
    logic [CN0_W-1:0] cn0;
    logic             lost;
  } stat_upd_t;

  // Secondary-code search settings and result
  typedef struct packed {
    chan_t               chan;
    logic [SS_LEN_W-1:0] len_m1;
  } ss_req_t;

  typedef struct packed {
    logic                          busy;
    logic                          done;
    logic                          valid;
    logic                          tie;
    logic [SS_LEN_W-1:0]           offset;
    logic signed [SS_METRIC_W-1:0] metric;
    logic [SEC_W-1:0]              sec;
    logic [HIST_CNT_W-1:0]         hist_cnt;
  } ss_stat_t;

  // Sign history as the search reads it
  typedef struct packed {
    logic [31:0]           word;
    logic [HIST_POS_W-1:0] pos;
    logic [HIST_CNT_W-1:0] cnt;
    logic [SEC_W-1:0]      sec;
  } hist_snap_t;

endpackage
