// Formal wrapper of the candidate tree under a model of run choices that bounds a channel's wait.
module chb_sched_starve_fv
  import chb_pkg::*;
  import chb_sched_pkg::*;
#(
    parameter  int CHANNELS = 4,
    parameter  int LAG_BITS = 6,                // model lag in the channel's own words
    localparam int SEL_W    = $clog2(CHANNELS)
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic  [CHANNELS-1:0] i_wide,
    input logic  [CHANNELS-1:0] i_second,   // main stream 1
    input logic  [   RUN_W-1:0] i_min_run,
    input logic  [   SEL_W-1:0] i_track,
    input widx_t                i_wr_word,
    input logic                 i_advance,
    input logic                 i_take,
    input logic  [   RUN_W-1:0] i_run,
    input logic  [CHANNELS-1:0] i_retire
);

  localparam int LEVELS = ($clog2(CHANNELS) + 1) / 2;
  localparam int LEAVES = 1 << (2 * LEVELS);
  localparam int CHOICE_LAT = 2 + LEVELS;
  localparam int GAP = 3;  // builder stages after a take
  localparam int TIME_W = LAG_BITS + 1;
  localparam logic [LAG_BITS-1:0] LAG_TOP = '1;

  typedef logic [LAG_BITS-1:0] lag_t;
  typedef logic [TIME_W-1:0] time_t;

  // RESET
  logic [1:0] reset_edges_r = '0;
  logic       rst_n;

  always_ff @(posedge i_clk) reset_edges_r <= {reset_edges_r[0], 1'b1};

  assign rst_n = reset_edges_r[1] && i_rst_n;

  // SETTINGS
  // Streams, the minimum run and the tracked channel are chosen in reset and held.
  stream_t [CHANNELS-1:0] stream_r;
  logic    [CHANNELS-1:0] wide;
  logic    [   RUN_W-1:0] min_run_r;
  logic    [   SEL_W-1:0] track_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      min_run_r <= i_min_run;
      track_r   <= SEL_W'(32'(i_track) % CHANNELS);
      for (int c = 0; c < CHANNELS; c++) begin
        stream_r[c] <= i_wide[c] ? STREAM_WIDE : stream_t'(i_second[c]);
      end
    end
  end

  logic streams_known;

  always_comb begin
    streams_known = 1'b1;
    for (int c = 0; c < CHANNELS; c++) begin
      wide[c] = stream_r[c] == STREAM_WIDE;
      if (stream_r[c] == 2'd3) streams_known = 1'b0;
    end
  end

  // CHANNEL MODEL
  // Every channel is active and primed, with no control slot, hold or loop owner. Its lag in its
  // own words is kept here, and its position is placed that far behind the write count of its
  // ring, which may jump anywhere between cycles. A writer step adds one main word and two wide
  // words, and is held while any lag is near the top of the model's range, so no channel
  // reaches its overrun limit.
  lag_t  [CHANNELS-1:0] lag_r;
  logic  [CHANNELS-1:0] busy_r;
  widx_t                wr_word2;
  logic                 advance;

  assign wr_word2 = {i_wr_word[WIDX_W-2:0], 1'b0};

  always_comb begin
    advance = i_advance;
    for (int c = 0; c < CHANNELS; c++) begin
      if (lag_r[c] >= LAG_TOP - 1'b1) advance = 1'b0;
    end
  end

  chan_view_t [CHANNELS-1:0] view;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      view[c]        = '0;
      view[c].st     = CH_ACTIVE;
      view[c].primed = 1'b1;
      view[c].busy   = busy_r[c];
      view[c].stream = stream_r[c];
      view[c].pos    = (wide[c] ? wr_word2 : i_wr_word) - widx_t'(lag_r[c]);
    end
  end

  // UNIT
  logic             cand_vld;
  logic [SEL_W-1:0] cand_chan;

  chb_sched_tree #(
      .CHANNELS(CHANNELS)
  ) u_tree (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_view      (view),
      .i_loop_owned('0),
      .i_wr_word   (i_wr_word),
      .i_wr_word2  (wr_word2),
      .i_min_run   (min_run_r),
      .i_loop_cap  ('0),
      .o_cand_vld  (cand_vld),
      .o_cand_chan (cand_chan)
  );

  // RUN BUILDER MODEL
  // As the builder, a take needs a candidate that is not busy and three free cycles after the
  // take before. The chosen channel moves on by a run of 1 to 64 words within its lag and is
  // busy until a free retire.
  // A retire comes no sooner than the tree's latency after the take, or a candidate formed
  // before the take could choose the channel again on its old lag. The unit retires a run at
  // least 18 cycles after its last block.
  logic [$clog2(GAP+1)-1:0]                           gap_r;
  logic                                               take;
  lag_t                                               run;
  logic [     CHANNELS-1:0][$clog2(CHOICE_LAT+1)-1:0] retire_wait_r;

  assign take = rst_n && i_take && cand_vld && !busy_r[cand_chan] && gap_r == '0;

  always_comb begin
    run = lag_t'(i_run);
    if (i_run > RUN_W'(RUN_MAX) || 32'(i_run) > 32'(lag_r[cand_chan])) begin
      run = lag_r[cand_chan] > lag_t'(RUN_MAX) ? lag_t'(RUN_MAX) : lag_r[cand_chan];
    end
    if (run == '0 && lag_r[cand_chan] != '0) run = lag_t'(1);
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      gap_r         <= '0;
      busy_r        <= '0;
      retire_wait_r <= '0;
      for (int c = 0; c < CHANNELS; c++) lag_r[c] <= lag_t'(0);
    end else begin
      gap_r <= take ? ($clog2(GAP + 1))'(GAP) : gap_r - (gap_r != '0);
      for (int c = 0; c < CHANNELS; c++) begin
        automatic logic chosen = take && cand_chan == SEL_W'(c);
        lag_r[c] <= lag_r[c] + (advance ? lag_t'(wide[c] ? 2 : 1) : lag_t'(0))
            - (chosen ? run : lag_t'(0));
        if (chosen) begin
          busy_r[c]        <= 1'b1;
          retire_wait_r[c] <= ($clog2(CHOICE_LAT + 1))'(CHOICE_LAT);
        end else if (retire_wait_r[c] != '0) begin
          retire_wait_r[c] <= retire_wait_r[c] - 1'b1;
        end else if (i_retire[c]) begin
          busy_r[c] <= 1'b0;
        end
      end
    end
  end

  // WAIT OF THE TRACKED CHANNEL
  // The watch opens when the tracked channel is runnable and no channel lags more in time, busy
  // ones included, and closes when it is chosen. A choice is counted once its candidate was
  // formed from views taken inside the watch.
  time_t [            CHANNELS-1:0] time_lag;
  logic                             track_runnable;
  logic                             leads;
  logic                             watch_r;
  logic  [$clog2(CHOICE_LAT+1)-1:0] watch_age_r;
  logic  [                 SEL_W:0] others_r;
  logic  [                 SEL_W:0] equal_below;
  logic                             counted;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      time_lag[c] = wide[c] ? time_t'(lag_r[c]) : {lag_r[c], 1'b0};
    end
    track_runnable = !busy_r[track_r] && lag_r[track_r] != '0
                     && 32'(lag_r[track_r]) >= 32'(min_run_r);
    leads = track_runnable;
    equal_below = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      if (time_lag[c] > time_lag[track_r]) leads = 1'b0;
      if (SEL_W'(c) < track_r && time_lag[c] == time_lag[track_r]) equal_below += 1'b1;
    end
  end

  assign counted = watch_r && watch_age_r == ($clog2(CHOICE_LAT + 1))'(CHOICE_LAT);

  always_ff @(posedge i_clk) begin
    if (!rst_n || (take && cand_chan == track_r)) begin
      watch_r     <= 1'b0;
      watch_age_r <= '0;
      others_r    <= '0;
    end else begin
      if (leads) watch_r <= 1'b1;
      if (watch_r && !counted) watch_age_r <= watch_age_r + 1'b1;
      if (take && counted) others_r <= others_r + 1'b1;
    end
  end

  // ASSERTIONS
  // A choice of another channel inside the watch goes to a lower channel that lags exactly as
  // much, so the tracked channel waits for at most as many choices as its own number.
  logic other_taken;

  assign other_taken = take && counted && cand_chan != track_r;

  other_choice_lower :
  assert property (@(posedge i_clk) !(rst_n && other_taken) || cand_chan < track_r);

  wait_bounded :
  assert property (@(posedge i_clk) !(rst_n && other_taken) || others_r < {1'b0, track_r});

  // HELPER INVARIANTS
  // Inside the watch the tracked channel stays runnable and lags most, and every counted choice
  // took one of the lower channels out of the tie.
  watch_keeps_lead :
  assert property (@(posedge i_clk) !(reset_edges_r[1] && watch_r) || leads);

  watch_counts_ties :
  assert property (@(posedge i_clk)
      !(reset_edges_r[1] && watch_r) || 32'(others_r) + 32'(equal_below) <= 32'(track_r));

  watch_idle_count :
  assert property (@(posedge i_clk)
      !reset_edges_r[1] || ((watch_r || watch_age_r == '0) && (counted || others_r == '0)
                            && 32'(watch_age_r) <= CHOICE_LAT));

  for (genvar leaf = CHANNELS; leaf < LEAVES; leaf++) begin : g_padding
    padding_leaf_empty :
    assert property (@(posedge i_clk) !reset_edges_r[1] || !u_tree.leaf_r[leaf].vld);
  end

  settings_in_range :
  assert property (@(posedge i_clk) !reset_edges_r[1] || (32'(track_r) < CHANNELS && streams_known));

endmodule
