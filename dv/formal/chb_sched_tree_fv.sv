// Formal wrapper of the candidate tree that checks its choice against free channel views.
module chb_sched_tree_fv
  import chb_pkg::*;
  import chb_sched_pkg::*;
#(
    parameter  int CHANNELS = 4,
    localparam int SEL_W    = $clog2(CHANNELS)
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic    [CHANNELS-1:0][1:0] i_st,
    input logic    [CHANNELS-1:0]      i_busy,
    input logic    [CHANNELS-1:0]      i_primed,
    input stream_t [CHANNELS-1:0]      i_stream,
    input widx_t   [CHANNELS-1:0]      i_pos,
    input logic    [CHANNELS-1:0][1:0] i_slot_op,
    input sidx_t   [CHANNELS-1:0]      i_slot_idx,
    input logic    [CHANNELS-1:0]      i_hold_vld,
    input widx_t   [CHANNELS-1:0]      i_hold_word,
    input logic    [CHANNELS-1:0]      i_loop_owned,
    input widx_t                       i_wr_word,
    input widx_t                       i_wr_word2,
    input logic    [   RUN_W-1:0]      i_min_run,
    input logic    [   RUN_W-1:0]      i_loop_cap
);

  localparam int LEVELS = ($clog2(CHANNELS) + 1) / 2;
  localparam int LEAVES = 1 << (2 * LEVELS);
  localparam int CHOICE_LAT = 2 + LEVELS;  // views to candidate
  localparam int KEY_MAX = (1 << LAG_W) - 1;
  localparam int DIST_W = WIDX_W + 2;

  typedef logic [DIST_W-1:0] dist_t;

  // RESET
  logic [1:0] reset_edges_r = '0;
  logic       rst_n;

  always_ff @(posedge i_clk) reset_edges_r <= {reset_edges_r[0], 1'b1};

  assign rst_n = reset_edges_r[1] && i_rst_n;

  // UNIT
  chan_view_t [CHANNELS-1:0] view;
  logic                      cand_vld;
  logic       [   SEL_W-1:0] cand_chan;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      view[c]           = '0;
      view[c].st        = ch_state_e'(i_st[c]);
      view[c].busy      = i_busy[c];
      view[c].primed    = i_primed[c];
      view[c].stream    = i_stream[c];
      view[c].pos       = i_pos[c];
      view[c].slot_op   = slot_op_e'(i_slot_op[c]);
      view[c].slot_idx  = i_slot_idx[c];
      view[c].hold_vld  = i_hold_vld[c];
      view[c].hold_word = i_hold_word[c];
    end
  end

  chb_sched_tree #(
      .CHANNELS(CHANNELS)
  ) u_tree (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_view      (view),
      .i_loop_owned(i_loop_owned),
      .i_wr_word   (i_wr_word),
      .i_wr_word2  (i_wr_word2),
      .i_min_run   (i_min_run),
      .i_loop_cap  (i_loop_cap),
      .o_cand_vld  (cand_vld),
      .o_cand_chan (cand_chan)
  );

  // REFERENCE CHOICE
  // Distances are taken at full width modulo 2^44 and are zero when the target is earlier.
  // The minimum run and the loop cap enter one cycle after the views, as in the tree.
  function automatic dist_t distance(input widx_t to, input widx_t from);
    widx_t diff;
    diff = to - from;
    if (diff[WIDX_W-1]) return '0;
    return dist_t'(diff);
  endfunction

  logic  [CHANNELS-1:0] ok_r;
  dist_t [CHANNELS-1:0] lag_r;
  dist_t [CHANNELS-1:0] stop_r;
  dist_t [CHANNELS-1:0] hold_r;
  logic  [CHANNELS-1:0] stop_p_r;
  logic  [CHANNELS-1:0] hold_p_r;
  logic  [CHANNELS-1:0] loop_r;
  logic  [CHANNELS-1:0] wide_r;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CHANNELS; c++) begin
      automatic logic wide = i_stream[c] == STREAM_WIDE;
      ok_r[c] <= !i_busy[c] && (i_st[c] == CH_ACTIVE || (i_st[c] == CH_ARMED && i_primed[c]));
      lag_r[c] <= distance(wide ? i_wr_word2 : i_wr_word, i_pos[c]);
      stop_r[c] <= distance(i_slot_idx[c][SIDX_W-1:LANE_W], i_pos[c]);
      hold_r[c] <= distance(i_hold_word[c], i_pos[c]);
      stop_p_r[c] <= i_slot_op[c] == SLOT_STOP;
      hold_p_r[c] <= i_hold_vld[c];
      loop_r[c] <= i_loop_owned[c];
      wide_r[c] <= wide;
    end
  end

  // A channel past its overrun limit is always runnable, so that the builder can stop it.
  // Otherwise it needs a nonzero run and either the minimum run or a stop within its lag.
  logic  [CHANNELS-1:0] runnable;
  dist_t [CHANNELS-1:0] time_lag;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      automatic dist_t avail = lag_r[c];
      automatic logic  overrun = lag_r[c] > dist_t'(wide_r[c] ? OVERRUN_LAG_WIDE : OVERRUN_LAG);
      if (avail > dist_t'(RUN_MAX)) avail = dist_t'(RUN_MAX);
      if (loop_r[c] && avail > dist_t'(i_loop_cap)) avail = dist_t'(i_loop_cap);
      if (hold_p_r[c] && avail > hold_r[c]) avail = hold_r[c];
      if (stop_p_r[c] && avail > stop_r[c]) avail = stop_r[c] + 1'b1;
      runnable[c] = ok_r[c] && (overrun || (avail != '0 && (lag_r[c] >= dist_t'(i_min_run)
                                                         || (stop_p_r[c] && stop_r[c] < lag_r[c]))));
      time_lag[c] = wide_r[c] ? lag_r[c] : lag_r[c] << 1;
      if (time_lag[c] > dist_t'(KEY_MAX)) time_lag[c] = dist_t'(KEY_MAX);
    end
  end

  // The most lagging runnable channel in time, the lowest index among equals.
  logic              best_vld;
  logic  [SEL_W-1:0] best_chan;
  dist_t             best_lag;

  always_comb begin
    best_vld  = 1'b0;
    best_chan = '0;
    best_lag  = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      if (runnable[c] && (!best_vld || time_lag[c] > best_lag)) begin
        best_vld  = 1'b1;
        best_chan = SEL_W'(c);
        best_lag  = time_lag[c];
      end
    end
  end

  // A choice across streams, where a wide and a main channel are both runnable.
  logic mixed;

  always_comb begin
    logic any_main;
    logic any_wide;
    any_main = 1'b0;
    any_wide = 1'b0;
    for (int c = 0; c < CHANNELS; c++) begin
      any_main |= runnable[c] && !wide_r[c];
      any_wide |= runnable[c] && wide_r[c];
    end
    mixed = any_main && any_wide;
  end

  logic [CHOICE_LAT-2:0]            best_vld_r;
  logic [CHOICE_LAT-2:0][SEL_W-1:0] best_chan_r;
  logic [CHOICE_LAT-2:0]            mixed_r;
  logic [CHOICE_LAT-1:0]            running_r = '0;

  always_ff @(posedge i_clk) begin
    running_r   <= {running_r[CHOICE_LAT-2:0], rst_n};
    best_vld_r  <= {best_vld_r[CHOICE_LAT-3:0], best_vld};
    best_chan_r <= {best_chan_r[CHOICE_LAT-3:0], best_chan};
    mixed_r     <= {mixed_r[CHOICE_LAT-3:0], mixed};
  end

  // ASSERTIONS
  // The candidate is checked once the tree's pipeline holds only views taken out of reset.
  choice_found :
  assert property (@(posedge i_clk) !(rst_n && &running_r) || cand_vld == best_vld_r[CHOICE_LAT-2]);

  choice_most_lagging_first :
  assert property (@(posedge i_clk)
      !(rst_n && &running_r && cand_vld) || cand_chan == best_chan_r[CHOICE_LAT-2]);


  // HELPER INVARIANT
  // Padding leaves are cleared only by a reset, so induction must be told they stay empty.
  for (genvar leaf = CHANNELS; leaf < LEAVES; leaf++) begin : g_padding
    padding_leaf_empty :
    assert property (@(posedge i_clk) !reset_edges_r[1] || !u_tree.leaf_r[leaf].vld);
  end

endmodule
