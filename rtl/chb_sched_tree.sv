// Pipelined choice of the most-lagging runnable channel.
module chb_sched_tree
  import chb_pkg::*;
  import chb_sched_pkg::*;
#(
    parameter int CHANNELS = NUM_CHAN
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  chan_view_t [CHANNELS-1:0] i_view,
    input  logic       [CHANNELS-1:0] i_loop_owned,
    input  widx_t                     i_wr_word,
    input  logic       [   RUN_W-1:0] i_min_run,
    input  logic       [   RUN_W-1:0] i_loop_cap,    // LOOP_DELAY / 16, at most RUN_MAX
    output logic                      o_cand_vld,
    output chan_t                     o_cand_chan
);

  typedef struct packed {
    logic             vld;
    logic [LAG_W-1:0] key;
    chan_t            chan;
  } node_t;

  function automatic node_t pick(input node_t a, input node_t b);
    if (!b.vld || (a.vld && a.key >= b.key)) return a;
    return b;
  endfunction

  // STAGE A: DISTANCES, LOW PART AND FLAGS
  dist_part_t [CHANNELS-1:0] lag_r, stop_r, hold_r;
  logic [CHANNELS-1:0] ok_r, stop_p_r, hold_p_r, loop_r;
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
      lag_r[c]    <= dist_part(i_wr_word, i_view[c].pos);
      stop_r[c]   <= dist_part(i_view[c].slot_idx[SIDX_W-1:LANE_W], i_view[c].pos);
      hold_r[c]   <= dist_part(i_view[c].hold_word, i_view[c].pos);
      stop_p_r[c] <= i_view[c].slot_op == SLOT_STOP;
      hold_p_r[c] <= i_view[c].hold_vld;
      loop_r[c]   <= i_loop_owned[c];
    end
  end

  // STAGE B: SATURATION AND ELIGIBILITY
  node_t [CHANNELS-1:0] leaf_r;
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
        overrun = lag > LAG_W'(OVERRUN_LAG);
        leaf_r[c].vld <= ok_r[c]
            && (overrun || (avail != '0 && (lag >= LAG_W'(i_min_run) || stop_in_lag)));
        leaf_r[c].key <= lag;
        leaf_r[c].chan <= chan_t'(c);
      end
    end
  end

  // MAXIMUM TREE, two levels per stage
  node_t [15:0] t1_r;
  node_t [ 3:0] t2_r;
  node_t        t3_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t1_r <= '0;
      t2_r <= '0;
      t3_r <= '0;
    end else begin
      for (int g = 0; g < 16; g++) begin
        t1_r[g] <= pick(pick(leaf_r[4*g], leaf_r[4*g+1]), pick(leaf_r[4*g+2], leaf_r[4*g+3]));
      end
      for (int g = 0; g < 4; g++) begin
        t2_r[g] <= pick(pick(t1_r[4*g], t1_r[4*g+1]), pick(t1_r[4*g+2], t1_r[4*g+3]));
      end
      t3_r <= pick(pick(t2_r[0], t2_r[1]), pick(t2_r[2], t2_r[3]));
    end
  end

  assign o_cand_vld  = t3_r.vld;
  assign o_cand_chan = t3_r.chan;

  // ASSERTIONS
`ifndef SYNTHESIS
  cand_runnable_when_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) t3_r.vld |-> t3_r.key != '0);
`endif

endmodule
