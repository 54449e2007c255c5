// Types, widths and register offsets of the interference unit.
package chb_itf_pkg;

  localparam int ITF_V_W = 17;  // DC-free sample component
  localparam int ITF_S_W = 28;  // notch state component
  localparam int ITF_FREQ_W = 32;
  localparam int ITF_COUNT_W = 32;
  localparam int ITF_THRESHOLD_W = 8;
  localparam int ITF_HOLD_W = 16;
  localparam int ITF_SHIFT_W = 4;
  localparam int ITF_NOTCHES = 2;
  localparam int ITF_WINDOW_W = 12;  // 4,096-sample snapshot and lock window
  localparam logic [ITF_SHIFT_W-1:0] ITF_POLE_MIN = 4'd2;
  localparam logic [ITF_SHIFT_W-1:0] ITF_POLE_MAX = 4'd10;

  localparam int ITF_MAG_W = ITF_V_W + 1;  // L1 magnitude of a sample

  typedef logic signed [ITF_V_W-1:0] itf_v_t;

  // REGISTER OFFSETS
  localparam logic [7:0] REG_ITF_CTRL = 8'h00;
  localparam logic [7:0] REG_ITF_BLANK = 8'h04;
  localparam logic [7:0] REG_ITF_NOTCH_MU = 8'h08;
  localparam logic [7:0] REG_ITF_NOTCH_FREQ0 = 8'h10;
  localparam logic [7:0] REG_ITF_NOTCH_FREQ1 = 8'h14;
  localparam logic [7:0] REG_ITF_BLANKED = 8'h18;
  localparam logic [7:0] REG_ITF_LOCK = 8'h1C;
  localparam logic [7:0] REG_ITF_SEQ = 8'h30;
  localparam logic [7:0] REG_ITF_WIDE_STATUS = 8'h40;  // the wide stream's four status registers
  localparam int ITF_STREAM_STRIDE = 16;

  // Per-stream enables
  typedef struct packed {
    logic notch1;
    logic notch0;
    logic blank;
  } itf_en_t;

  // Settings shared by both streams
  typedef struct packed {
    logic [ITF_THRESHOLD_W-1:0]              threshold;
    logic [ITF_HOLD_W-1:0]                   hold;
    logic [ITF_NOTCHES-1:0][ITF_SHIFT_W-1:0] pole;
    logic [ITF_NOTCHES-1:0][ITF_SHIFT_W-1:0] step;
  } itf_cfg_t;

  localparam itf_cfg_t ITF_CFG_RESET = '{
      threshold: '0,
      hold: '0,
      pole: {4'd6, 4'd6},
      step: {4'd10, 4'd10}
  };

  // One stream's part of a snapshot
  typedef struct packed {
    logic [ITF_NOTCHES-1:0][ITF_FREQ_W-1:0] freq;
    logic [ITF_COUNT_W-1:0]                 blanked;
    logic [ITF_NOTCHES-1:0]                 lock;
  } itf_snap_t;

  // MAGNITUDE
  function automatic logic [ITF_MAG_W-1:0] itf_magnitude(input itf_v_t re, input itf_v_t im);
    logic [ITF_V_W-1:0] abs_re;
    logic [ITF_V_W-1:0] abs_im;
    abs_re = re < 0 ? ITF_V_W'(-re) : ITF_V_W'(re);
    abs_im = im < 0 ? ITF_V_W'(-im) : ITF_V_W'(im);
    return ITF_MAG_W'(abs_re) + ITF_MAG_W'(abs_im);
  endfunction

endpackage
