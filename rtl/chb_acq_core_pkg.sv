// Types passed between the sub-modules of the acquisition sequencer and row producer.
package chb_acq_core_pkg;
  import chb_pkg::*;
  import chb_acq_pkg::*;

  localparam int REL_W = 34;  // decimated index relative to the capture start, signed
  localparam int CAP_CNT_W = 17;  // decimated samples of a capture, up to 81,923
  localparam int CAP_BANK_WORDS = CAP_WORDS / 2;  // capture words per parity bank
  localparam int CAP_BANK_AW = CAP_AW - 1;
  localparam int BUF_WORDS = FFT_MAX / 2;  // bins per parity bank of a bin buffer
  localparam int BUF_AW = FFT_AW - 1;

  // Frame fields that ride with a row from its start to its read-out
  typedef struct packed {
    logic                  code_row;
    logic [SLOT_W-1:0]     slot;
    logic [FFT_SIZE_W-1:0] size;
    row_tag_t              tag;
  } frame_info_t;

  // One row for the data row producer
  typedef struct packed {
    logic [CAP_AW-1:0]  word;    // capture word of bin 0 of the first period
    logic [PHASE_W-1:0] phase;
    logic [COH_W-1:0]   passes;  // coherent periods C
    logic [31:0]        rate;    // carrier rate f of the Doppler bin
    logic [31:0]        theta;   // carrier phase of the first sample
    frame_info_t        info;
  } row_cmd_t;

  // Where a capture starts on the decimation grid of C0
  typedef struct packed {
    widx_t                   word;   // first ring word to read or skip
    logic signed [REL_W-1:0] rel;    // decimated index of its first sample, minus M_cap
    logic [31:0]             frac;   // phase of its first sample
    logic                    seek;   // skip whole words that lie before M_cap first
    logic [CAP_CNT_W-1:0]    count;
  } cap_cmd_t;

  // One bin of a row into the fold
  typedef struct packed {
    logic                    vld;
    logic [FFT_AW-1:0]       bin;
    logic                    first;    // first coherent period: write, do not add
    logic                    last;     // last coherent period: track the maximum
    logic                    row_end;
    logic signed [BIN_W-1:0] re;
    logic signed [BIN_W-1:0] im;
  } bin_t;

  // Requantized decimated sample, sign and large flag per component
  typedef struct packed {
    logic q_neg;
    logic q_big;
    logic i_neg;
    logic i_big;
  } cap_smp_t;

  function automatic logic signed [2:0] level(input logic neg, input logic big);
    logic signed [2:0] mag;
    mag = big ? 3'sd3 : 3'sd1;
    return neg ? -mag : mag;
  endfunction

endpackage
