// Types and stage rules shared by the transform pipelines.
package chb_fft_pkg;
  import chb_acq_pkg::*;

  // SIZES
  localparam int FFT_STAGES = 12;  // stages of the 4,096-point pipeline
  localparam int WIDE_W = FFT_DW + 1;  // unsaturated product of the inverse rotator
  localparam int TWID_AW = 12;  // twiddle index of the 4,096-point circle
  localparam int SAT_IN_W = 24;  // widest value cut to FFT_DW bits
  localparam int FRAME_DEPTH = 8;  // frames in flight through one pipeline

  // POINTS BETWEEN STAGES
  typedef struct packed {
    logic                     vld;
    logic                     sop;
    logic [FFT_SIZE_W-1:0]    size;
    logic signed [FFT_DW-1:0] re;
    logic signed [FFT_DW-1:0] im;
  } fft_beat_t;

  typedef struct packed {
    logic                     vld;
    logic                     sop;
    logic [FFT_SIZE_W-1:0]    size;
    logic signed [WIDE_W-1:0] re;
    logic signed [WIDE_W-1:0] im;
  } fft_wide_t;

  // FRAMES IN FLIGHT
  typedef struct packed {
    logic              code_row;
    logic [SLOT_W-1:0] slot;
    frame_exp_t        exp;
    row_tag_t          tag;
  } fwd_frame_t;

  typedef struct packed {
    frame_exp_t exp;
    row_tag_t   tag;
  } inv_frame_t;

  typedef enum logic [1:0] {
    ROT_PASS  = 2'd0,
    ROT_EXACT = 2'd1,  // quarter turn, t = 1024
    ROT_MULT  = 2'd2
  } rot_kind_e;

  // STAGE RULES
  // Physical stage p of a pipeline has the delay of the 4,096-point transform. A smaller frame
  // skips the first stages of the forward pipeline and the last ones of the inverse.
  function automatic int stage_half(input bit forward, input int stage);
    return forward ? 1 << (FFT_STAGES - 1 - stage) : 1 << stage;
  endfunction

  function automatic int frame_stages(input logic [FFT_SIZE_W-1:0] size);
    return 10 + int'(size);
  endfunction

  function automatic logic stage_active(input bit forward, input int stage,
                                        input logic [FFT_SIZE_W-1:0] size);
    return forward ? stage >= FFT_STAGES - frame_stages(size) : stage < frame_stages(size);
  endfunction

  // Block floating point keeps every value within FFT_DW bits, so a stage output is only
  // truncated to its width. The assertions check that nothing is lost.
  function automatic logic fits_dw(input logic signed [SAT_IN_W-1:0] value);
    return value == SAT_IN_W'($signed(value[FFT_DW-1:0]));
  endfunction

  function automatic fft_wide_t widen(input fft_beat_t beat);
    fft_wide_t wide;
    wide.vld  = beat.vld;
    wide.sop  = beat.sop;
    wide.size = beat.size;
    wide.re   = WIDE_W'(beat.re);
    wide.im   = WIDE_W'(beat.im);
    return wide;
  endfunction

  // Only for values known to fit, such as a saturated forward product.
  function automatic fft_beat_t narrow(input fft_wide_t wide);
    fft_beat_t beat;
    beat.vld  = wide.vld;
    beat.sop  = wide.sop;
    beat.size = wide.size;
    beat.re   = wide.re[FFT_DW-1:0];
    beat.im   = wide.im[FFT_DW-1:0];
    return beat;
  endfunction

endpackage
