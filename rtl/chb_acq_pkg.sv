// Types passed between the acquisition units: request, row stream, spectrum cache and verdicts.
package chb_acq_pkg;
  import chb_pkg::*;

  // SIZES
  localparam int FFT_MAX = 4096;
  localparam int FFT_AW = 12;  // bin index
  localparam int FFT_SIZE_W = 2;  // 0: 1,024, 1: 2,048, 2: 4,096 bins
  localparam int FFT_DW = 18;  // transform data, each component
  localparam int BIN_W = 10;  // folded bin, each component
  localparam int EXP_W = 4;  // frame exponent s0, 0 to 15
  localparam int GAIN_W = 2;  // product gain g, 0 to 3
  localparam int PROD_SHIFT = 15;  // rounding shift of the spectrum product
  localparam int TWID_W = 16;  // twiddle components, 2^15 is one
  localparam int CELL_W = 48;  // non-coherent cell
  localparam int MEAN_W = 64;  // sum of every cell of a search
  localparam int SLOTS = 8;  // spectrum cache
  localparam int SLOT_W = 3;
  localparam int CAP_SAMPLES = 81920;  // capture, decimated samples
  localparam int CAP_WORDS = CAP_SAMPLES / 4;  // four 2+2-bit samples a word
  localparam int CAP_AW = 15;
  localparam int DOPP_MAX = 64;
  localparam int DOPP_W = 6;
  localparam int PHASE_W = 2;
  localparam int COH_W = 4;  // coherent periods, 1 to 10
  localparam int NCOH_W = 5;  // non-coherent blocks, 1 to 19
  localparam int MN_W = 4;  // M and N of the confirmation
  localparam int DWELL_MAX = 15;
  localparam int PERIOD_W = 16;  // capture period index of a dwell
  localparam int THRESH_W = 16;
  localparam int QUANT_W = 12;
  localparam int DEC_STEP_MIN_W = 12;  // ACQ_DEC_STEP below 2^12 is refused
  localparam int LEAD_W = 16;
  localparam int REC_ACQ_HEAD_WORDS = 10;  // result record without its dwell words

  // Refusal of a start command (ACQ_STATUS.refusal)
  typedef enum logic [3:0] {
    ACQ_REF_NONE   = 4'd0,
    ACQ_REF_BUSY   = 4'd1,
    ACQ_REF_SIZE   = 4'd2,
    ACQ_REF_RANGE  = 4'd3,
    ACQ_REF_OLD    = 4'd4,
    ACQ_REF_AHEAD  = 4'd5,
    ACQ_REF_STREAM = 4'd6,
    ACQ_REF_STEP   = 4'd7,
    ACQ_REF_GRID   = 4'd8
  } acq_refusal_e;

  // End of a search that produced no verdict (ACQ_STATUS.error, record)
  typedef enum logic [3:0] {
    ACQ_ERR_NONE    = 4'd0,
    ACQ_ERR_OVERRUN = 4'd2,
    ACQ_ERR_BREAK   = 4'd3,
    ACQ_ERR_ABORT   = 4'd4,
    ACQ_ERR_PERIOD  = 4'd5
  } acq_error_e;

  // CODE OF A SEARCH
  // Also the spectrum cache tag: every field that changes the code row.
  typedef struct packed {
    logic                  mode;         // 0 Gold, 1 memory
    logic                  boc_en;
    logic [FFT_SIZE_W-1:0] size;
    logic [CODE_INT_W-1:0] len;
    logic [LFSR_W-1:0]     fb1;
    logic [LFSR_W-1:0]     init1;
    logic [LFSR_W-1:0]     fb2;
    logic [LFSR_W-1:0]     init2;
    logic [LFSR_W-1:0]     out1;
    logic [LFSR_W-1:0]     out2;
    logic [CRAM_AW-1:0]    mem_base;
    logic [CODE_INT_W-1:0] short_cycle;  // G1 reload period SC, 0 for none
  } acq_code_t;

  // REQUEST, AS TAKEN AT START
  typedef struct packed {
    acq_code_t                code;
    stream_t                  stream;
    sidx_t                    cap_idx;      // C0
    logic [31:0]              dec_step;     // decimated samples per input sample, 2^-32
    logic [QUANT_W-1:0]       quant;        // requantization threshold T
    logic signed [CARR_W-1:0] dopp_start;   // cycles per decimated sample, 2^-32
    logic signed [CARR_W-1:0] dopp_step;
    logic [DOPP_W:0]          dopp_cnt;     // 1 to 64
    logic [PHASE_W-1:0]       phases_m1;
    logic [COH_W-1:0]         coh;          // C
    logic [NCOH_W-1:0]        ncoh;         // K
    logic [THRESH_W-1:0]      thresh;       // 2^-8
    logic [MN_W-1:0]          conf_m;
    logic [MN_W-1:0]          conf_n;
    logic [FFT_AW-1:0]        excl;         // second-peak exclusion half-width, bins
    logic [CODE_RATE_W-1:0]   chip_rate;
    logic signed [CARR_W-1:0] carr_center;  // carrier rate with no Doppler, per input sample
    logic [31:0]              aid;          // code Doppler per carrier Doppler, 2^-32
    logic                     hand_en;
    chan_t                    hand_chan;
    logic [INT_LEN_W-1:0]     hand_int;
    logic [LEAD_W-1:0]        hand_lead;    // ring words
  } acq_req_t;

  // EXPONENTS OF A FRAME
  typedef struct packed {
    logic [EXP_W-1:0]  s0;    // normalization
    logic [GAIN_W-1:0] gain;  // product gain g
  } frame_exp_t;

  // ROW STREAM, CHB_ACQ TO CHB_FFT
  // A frame is one row of the search, one dwell block or one code row, in bin order.
  typedef struct packed {
    logic               dwell;        // row of a confirmation dwell
    logic [DOPP_W-1:0]  dopp;         // Doppler bin
    logic [PHASE_W-1:0] phase;
    logic               blk_first;    // first non-coherent block of its row
    logic               blk_last;     // last non-coherent block of its row
    logic               search_last;  // last row of the search or of the dwell
  } row_tag_t;

  typedef struct packed {
    logic                     vld;
    logic                     sop;
    logic                     eop;
    logic                     code_row;  // forward output goes into the cache slot
    logic [SLOT_W-1:0]        slot;      // cache slot written, or read for the product
    logic [FFT_SIZE_W-1:0]    size;
    frame_exp_t               exp;
    row_tag_t                 tag;
    logic signed [FFT_DW-1:0] re;
    logic signed [FFT_DW-1:0] im;
  } fft_pt_t;

  // SPECTRUM CACHE LOOKUP, CHB_ACQ TO CHB_FFT
  typedef struct packed {
    logic      vld;
    acq_code_t code;
  } cache_req_t;

  typedef struct packed {
    logic              vld;
    logic              hit;   // 0: slot is reserved and must be filled by a code row
    logic [SLOT_W-1:0] slot;
  } cache_rsp_t;

  // CELL STREAM, CHB_FFT TO CHB_DET
  // Inverse transform output in natural bin order.
  typedef struct packed {
    logic                     vld;
    logic                     sop;
    logic                     eop;
    frame_exp_t               exp;
    row_tag_t                 tag;
    logic signed [FFT_DW-1:0] re;
    logic signed [FFT_DW-1:0] im;
  } fft_cell_t;

  // CHB_ACQ TO CHB_DET
  typedef struct packed {
    logic                vld;
    logic [PERIOD_W-1:0] period;  // P_g of the dwell capture
  } dwell_start_t;

  typedef struct packed {
    logic       vld;
    acq_error_e error;
  } acq_abort_t;

  // CHB_DET TO CHB_ACQ
  // After the search and after every dwell: run another dwell, or finish.
  typedef struct packed {
    logic               vld;
    logic               dwell;  // 1: run a dwell at dopp and phase
    logic [DOPP_W-1:0]  dopp;
    logic [PHASE_W-1:0] phase;
  } verdict_t;

  // Result record word 0 above the common header fields, read by ACQ_STATUS as well
  typedef struct packed {
    logic [3:0] outcome;
    logic [3:0] error;
    logic       detected;
    logic       armed;
    chan_t      chan;
  } acq_spec_t;

  // Code bin distance modulo the transform size
  function automatic logic [FFT_AW-1:0] bin_dist(
      input logic [FFT_AW-1:0] a, input logic [FFT_AW-1:0] b, input logic [FFT_SIZE_W-1:0] size);
    logic [FFT_AW-1:0] mask;
    logic [FFT_AW-1:0] fwd;
    logic [FFT_AW-1:0] back;
    mask = FFT_AW'((1 << (10 + 32'(size))) - 1);
    fwd  = (a - b) & mask;
    back = (b - a) & mask;
    return fwd < back ? fwd : back;
  endfunction

endpackage
