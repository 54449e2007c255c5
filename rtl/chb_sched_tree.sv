// Pipelined choice of the most-lagging runnable channel.
module chb_sched_tree
  import chb_pkg::*;
  import chb_sched_pkg::*;
#(
    parameter  int CHANNELS   = NUM_CHAN,
    localparam int CHAN_IDX_W = $clog2(CHANNELS)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  chan_view_t [  CHANNELS-1:0] i_view,
    input  logic       [  CHANNELS-1:0] i_loop_owned,
    input  widx_t                       i_wr_word,
    input  widx_t                       i_wr_word2,    // wide ring
    input  logic       [     RUN_W-1:0] i_min_run,
    input  logic       [     RUN_W-1:0] i_loop_cap,    // LOOP_DELAY / 16, at most RUN_MAX
    output logic                        o_cand_vld,
    output logic       [CHAN_IDX_W-1:0] o_cand_chan
);

  // Every stage takes the maximum of four, over leaves padded to a power of four.
  localparam int LEVELS = (CHAN_IDX_W + 1) / 2;
  localparam int LEAVES = 1 << (2 * LEVELS);

  typedef struct packed {
    logic                  vld;
    logic [LAG_W-1:0]      key;
    logic [CHAN_IDX_W-1:0] chan;
  } node_t;

  function automatic node_t pick(input node_t a, input node_t b);
    if (!b.vld || (a.vld && a.key >= b.key)) return a;
    return b;
  endfunction

  // STAGE A: DISTANCES, LOW PART AND FLAGS
  dist_part_t [CHANNELS-1:0] lag_r, stop_r, hold_r;
  logic [CHANNELS-1:0] ok_r, stop_p_r, hold_p_r, loop_r, wide_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ok_r <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        ok_r[c] <= !i_view[c].busy
            && (i_view[c].st == CH_ACTIVE || (i_view[c].st == CH_ARMED && i_view[c].primed));
      end
    end
  end
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CHANNELS; c++) begin
      automatic logic wide = i_view[c].stream == STREAM_WIDE;
      lag_r[c]    <= dist_part(wide ? i_wr_word2 : i_wr_word, i_view[c].pos);
      stop_r[c]   <= dist_part(i_view[c].slot_idx[SIDX_W-1:LANE_W], i_view[c].pos);
      hold_r[c]   <= dist_part(i_view[c].hold_word, i_view[c].pos);
      stop_p_r[c] <= i_view[c].slot_op == SLOT_STOP;
      hold_p_r[c] <= i_view[c].hold_vld;
      loop_r[c]   <= i_loop_owned[c];
      wide_r[c]   <= wide;
    end
  end

  // STAGE B: SATURATION, ELIGIBILITY AND TIME KEY
  node_t [LEAVES-1:0] leaf_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      leaf_r <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        logic [LAG_W-1:0] lag, stop, hold, avail;
        logic stop_in_lag;
        logic overrun;
        lag   = dist_join(lag_r[c]);
        stop  = dist_join(stop_r[c]);
        hold  = dist_join(hold_r[c]);
        avail = lag;
        if (avail > LAG_W'(RUN_MAX)) avail = LAG_W'(RUN_MAX);
        if (loop_r[c] && avail > LAG_W'(i_loop_cap)) avail = LAG_W'(i_loop_cap);
        if (hold_p_r[c] && avail > hold) avail = hold;
        if (stop_p_r[c] && avail > stop) avail = stop + 1'b1;
        stop_in_lag = stop_p_r[c] && stop < lag;
        overrun = lag > (wide_r[c] ? LAG_W'(OVERRUN_LAG_WIDE) : LAG_W'(OVERRUN_LAG));
        leaf_r[c].vld <= ok_r[c]
            && (overrun || (avail != '0 && (lag >= LAG_W'(i_min_run) || stop_in_lag)));
        leaf_r[c].key <= lag_key(lag, wide_r[c]);
        leaf_r[c].chan <= CHAN_IDX_W'(c);
      end
    end
  end

  // MAXIMUM TREE, two levels per stage
  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int NODES = LEAVES >> (2 * (l + 1));
    node_t [  NODES-1:0] node_r;
    node_t [4*NODES-1:0] below;
    if (l == 0) begin : g_leaves
      assign below = leaf_r;
    end else begin : g_nodes
      assign below = g_level[l-1].node_r;
    end
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        node_r <= '0;
      end else begin
        for (int g = 0; g < NODES; g++) begin
          node_r[g] <= pick(pick(below[4*g], below[4*g+1]), pick(below[4*g+2], below[4*g+3]));
        end
      end
    end
  end

  node_t top;
  assign top = g_level[LEVELS-1].node_r[0];
  assign o_cand_vld = top.vld;
  assign o_cand_chan = top.chan;

  // ASSERTIONS
`ifndef SYNTHESIS
  cand_runnable_when_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) top.vld |-> top.key != '0);
`endif

endmodule
