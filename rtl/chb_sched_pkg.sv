// Types shared by the scheduler's sub-modules.
package chb_sched_pkg;
  import chb_pkg::*;

  // SIZES
  localparam int RUN_MAX = 64;  // blocks in one run
  localparam int RUN_W = 7;  // 0 to RUN_MAX
  localparam int OFS_W6 = 6;  // block offset inside a run
  localparam int LAG_W = 14;  // saturated lag in words
  localparam int OVERRUN_LAG = RING_WORDS - START_MARGIN_WORDS;
  localparam int OVERRUN_LAG_WIDE = WRING_WORDS - 2 * START_MARGIN_WORDS;
  // A start must leave room for one code prime before its first run is chosen. The longest Gold
  // prime (16,383 chips at 4 chips a cycle) takes about 4,100 cycles, 42 words at the top rate.
  localparam int START_PRIME_WORDS = 64;
  localparam int START_OLD_LAG = OVERRUN_LAG - START_PRIME_WORDS;
  localparam int START_OLD_LAG_WIDE = WRING_WORDS - START_MARGIN_WIDE;
  localparam int START_AHEAD_LOG2 = 41;  // a start this many words ahead of its writer is old
  localparam int EPOCH_AGE_LOG2 = 41;  // an epoch this many words behind the writer sets no limit
  localparam int RUN_DUMPS_MAX = 4;  // dumps one run of 64 blocks can close
  // A cancel or a new start leaves the primes already taken running, so one channel can have a
  // prime in the hold register, the code generator's queue full and one more being built.
  localparam int PRIME_OUT_MAX = PRIME_QUEUE_DEPTH + 2;
  localparam int PRIME_OUT_W = $clog2(PRIME_OUT_MAX + 1);
  localparam int DISC_W = 3;
  localparam int NUM_REASONS = 11;
  localparam int NUM_BINS = 7;  // run-length histogram

  // arm sources
  localparam logic [1:0] SRC_HOST = 2'd0;
  localparam logic [1:0] SRC_HAND = 2'd1;
  localparam logic [1:0] SRC_LOOP = 2'd2;

  typedef enum logic [1:0] {
    SLOT_NONE  = 2'd0,
    SLOT_START = 2'd1,
    SLOT_STOP  = 2'd2
  } slot_op_e;

  // Channel state as the judge and the run builder see it
  typedef struct packed {
    ch_state_e             st;
    widx_t                 pos;         // next word not yet in a chosen run
    logic                  any_chosen;  // a block was chosen since the start was armed
    slot_op_e              slot_op;     // a start or stop not yet in a chosen run
    sidx_t                 slot_idx;
    logic                  stopping;    // the stop is in a chosen run and not yet applied
    logic [1:0]            q_vld;
    sidx_t [1:0]           q_idx;
    logic [1:0]            q_chosen;
    logic                  q_head;      // entry holding the oldest update
    gen_t                  gen;
    stream_t               stream;
    logic [CODE_INT_W-1:0] code_len;
    logic [INT_LEN_W-1:0]  int_len;
    logic                  hold_vld;
    widx_t                 hold_word;   // first word the hold forbids
    logic                  primed;      // no prime pending or outstanding
    logic                  busy;        // chosen and not retired by both units
  } chan_view_t;

  // Judge write-back of one accepted command, its channel beside it
  typedef struct packed {
    logic                  vld;
    logic                  start;
    logic                  stop;
    logic                  update;
    logic                  upd_entry;
    logic                  cancel;
    logic                  cancel_start;
    logic [1:0]            q_remove;
    logic                  hold_release;
    sidx_t                 idx;
    stream_t               stream;
    logic [CODE_INT_W-1:0] code_len;
    logic                  set_int;
    logic [INT_LEN_W-1:0]  int_len;
  } judge_wr_t;

  // Run builder commit, its channel beside it
  typedef struct packed {
    logic       vld;
    logic       overrun;       // stop the channel instead of running it
    widx_t      pos;           // new position
    logic       start_chosen;
    logic       stop_chosen;
    logic [1:0] q_chosen;
  } commit_t;

  // Events applied when a block issues, their channel beside them
  typedef struct packed {
    logic       vld;
    logic       start;
    logic       stop;
    logic [1:0] q_clear;
    logic       q_toggle;
    sidx_t      prog;
  } apply_t;

  // A chosen run, its channel beside it
  typedef struct packed {
    stream_t                stream;
    widx_t                  word;
    logic [RUN_W-1:0]       len;
    logic                   active;      // channel active before the first block
    logic                   start_vld;
    lane_t                  start_lane;
    logic                   stop_vld;
    logic [OFS_W6-1:0]      stop_ofs;
    lane_t                  stop_lane;
    logic [1:0]             upd_vld;     // in sample order
    logic [1:0][OFS_W6-1:0] upd_ofs;
    lane_t [1:0]            upd_lane;
    logic [1:0]             upd_entry;
  } run_t;

  // Saturating word distance in two stages: the low difference and two flags of the upper part
  // are registered, then joined into the saturated value. The distance is taken modulo 2^44, and
  // the sign of the whole difference is its top bit (widx_earlier).
  typedef struct packed {
    logic             neg;   // to is earlier than from
    logic             fits;  // the difference fits the low part
    logic [LAG_W-1:0] low;
  } dist_part_t;

  localparam int DIST_HI_W = WIDX_W - LAG_W;

  function automatic dist_part_t dist_part(input widx_t to, input widx_t from);
    logic [LAG_W:0] low;
    logic [DIST_HI_W-1:0] hi_to, hi_from, hi_diff;
    logic borrow, hi_eq, hi_half, hi_next;
    low = {1'b0, to[LAG_W-1:0]} - {1'b0, from[LAG_W-1:0]};
    borrow = low[LAG_W];
    hi_to = to[WIDX_W-1:LAG_W];
    hi_from = from[WIDX_W-1:LAG_W];
    hi_eq = hi_to == hi_from;
    hi_half = (hi_to ^ hi_from) == {1'b1, (DIST_HI_W - 1)'(0)};
    // The upper difference runs beside the low one, and the borrow only flips its sign where
    // the upper difference is 0 or half the range, both found without a carry chain.
    hi_diff = hi_to - hi_from;
    // hi_to + ~hi_from is zero exactly when hi_to is hi_from + 1 modulo 2^30, and the zero test
    // of a sum needs no carry chain
    hi_next = (hi_to ^ ~hi_from) == ((hi_to | ~hi_from) << 1);
    dist_part.neg = borrow ? hi_eq || (hi_diff[DIST_HI_W-1] && !hi_half) : hi_diff[DIST_HI_W-1];
    dist_part.fits = borrow ? hi_next : hi_eq;
    dist_part.low = low[LAG_W-1:0];
  endfunction

  function automatic logic [LAG_W-1:0] dist_join(input dist_part_t part);
    if (part.neg) return '0;
    if (part.fits) return part.low;
    return '1;
  endfunction

  // STREAM TIME
  // Main sample n is taken with wide samples 2n and 2n + 1, so a main index or lag counts double
  // against a wide one.
  function automatic sidx_t wide_idx(input sidx_t main_idx);
    return main_idx << 1;
  endfunction

  // Lag key of the candidate tree in wide words. A main lag of 8,192 words or more saturates, which
  // keeps the key at the width of the lag, and every channel that far behind is stopped anyway.
  function automatic logic [LAG_W-1:0] lag_key(input logic [LAG_W-1:0] lag, input logic wide);
    if (wide) return lag;
    if (lag[LAG_W-1]) return '1;
    return {lag[LAG_W-2:0], 1'b0};
  endfunction

endpackage
