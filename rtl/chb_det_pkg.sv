// Types and widths inside the detector: the cell stream, the peaks and the record fields.
package chb_det_pkg;
  import chb_acq_pkg::*;

  // WIDTHS
  localparam int MAG_W = FFT_DW;  // magnitude of a transform component
  localparam int HALF_W = MAG_W / 2;  // square split into 9x9 products
  localparam int SQ_W = 2 * MAG_W;  // square of one component
  localparam int SUM_SQ_W = SQ_W + 1;  // |z|^2 of one cell
  localparam int POW_W = 41;  // power on the search scale, below 2^41 within the legal settings
  localparam int FRAME_EXP_W = EXP_W + 1;  // s0 + g, 7 to 18
  localparam int SHIFT_W = 4;  // power shift |22 - 2 * (s0 + g)|, 0 to 14
  localparam int EXP_MIN = 7;  // least s0 within the legal settings
  localparam int EXP_UNIT = 11;  // s0 + g of a power shifted by 0
  localparam int BANK_AW = FFT_AW - 1;  // row bank address
  localparam int BANK_DEPTH = FFT_MAX / 2;
  localparam int SUM_LO_W = 24;  // split of the wide adds
  localparam int FACTOR_W = 9;  // ND * NP, 1 to 256
  localparam int THRESH_SHIFT = 8;
  localparam int MUL_Q_W = 48;  // serial multiplier operands
  localparam int MUL_M_W = 32;
  localparam int MUL_P_W = MUL_Q_W + MUL_M_W;
  localparam int PERIOD_OFS_W = 2 + FFT_AW;  // code phase in quarter bins, 4B at most 2^14
  localparam int DWELL_CNT_W = 4;

  // CELL POSITION, CARRIED BESIDE EACH VALUE
  typedef struct packed {
    logic              vld;
    logic              sop;
    logic              eop;
    logic [FFT_AW-1:0] bin;
    row_tag_t          tag;
  } cell_pos_t;

  // PEAK OF A ROW SET
  typedef struct packed {
    logic [CELL_W-1:0]  value;
    logic [FFT_AW-1:0]  bin;
    logic [DOPP_W-1:0]  dopp;
    logic [PHASE_W-1:0] phase;
  } peak_t;

  // RESULT OF ONE DWELL, AS IN ITS RECORD WORD
  typedef struct packed {
    logic [31:0]         peak;
    logic [1:0]          rsvd;
    logic                passed;
    logic                above;
    logic [FFT_AW-1:0]   bin;
    logic [PERIOD_W-1:0] period;
  } dwell_word_t;

endpackage
