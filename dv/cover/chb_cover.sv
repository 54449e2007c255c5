// Cover points of the test plan, bound into the top level and its units.

// RESETS UNDER TRAFFIC
module chb_cover_top (
    input logic i_core_clk,
    input logic i_core_rst_n,
    input logic i_smp_clk,
    input logic i_smp_rst_n,
    input logic o_smp_run,
    input logic i_axil_awvalid,
    input logic i_axil_arvalid,
    input logic i_axil_wvalid,
    input logic o_axil_bvalid,
    input logic o_axil_rvalid,
    input logic o_axi_awvalid,
    input logic o_axi_wvalid,
    input logic i_axi_bvalid
);
  logic       core_traffic;
  logic       access;
  logic [1:0] core_rst_q = '0;  // core reset at the last two core edges
  logic       core_alone = 1'b0;
  logic       smp_rst_q = 1'b0;
  logic       smp_alone = 1'b0;
  logic [1:0] smp_rst_core = '0;  // sample reset at the last two core edges
  logic       smp_alone_core = 1'b0;
  logic       core_first;
  logic       smp_first;

  assign core_traffic = o_smp_run || i_axil_awvalid || i_axil_arvalid || i_axil_wvalid
      || o_axil_bvalid || o_axil_rvalid || o_axi_awvalid || o_axi_wvalid || i_axi_bvalid;
  assign access = i_axil_awvalid || i_axil_arvalid;

  // Core reset alone
  always_ff @(posedge i_core_clk) begin
    core_rst_q <= {core_rst_q[0], i_core_rst_n};
    if (core_rst_q[0] && !i_core_rst_n) core_alone <= core_traffic && i_smp_rst_n;
    else if (!i_core_rst_n && !i_smp_rst_n) core_alone <= 1'b0;
  end

  // Sample reset alone
  always_ff @(posedge i_smp_clk) begin
    smp_rst_q <= i_smp_rst_n;
    if (smp_rst_q && !i_smp_rst_n) smp_alone <= o_smp_run && i_core_rst_n;
    else if (!i_core_rst_n) smp_alone <= 1'b0;
  end

  always_ff @(posedge i_core_clk) begin
    smp_rst_core   <= {smp_rst_core[0], i_smp_rst_n};
    smp_alone_core <= smp_alone;
  end

  // The first cycle after a reset is the one after the first core edge that sees it high, and
  // an access already offered at that edge counts as well.
  assign core_first = i_core_rst_n && (!core_rst_q[0] || !core_rst_q[1]);
  assign smp_first  = i_smp_rst_n && (!smp_rst_core[0] || !smp_rst_core[1]);

  core_reset_mid_traffic :
  cover property (@(posedge i_core_clk) core_first && core_alone && access);

  smp_reset_mid_traffic :
  cover property (@(posedge i_core_clk) i_core_rst_n && smp_first && smp_alone_core && access);
endmodule

// BLOCK EDGES AND CARRIER WRAP
module chb_cover_nco
  import chb_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_rate_vld,
    input logic  [      1:0] i_rate_upd_vld,
    input lane_t [      1:0] i_rate_upd_lane,
    input logic              o_epoch_vld,
    input lane_t             o_epoch_lane,
    input logic              i_phase_vld,
    input logic              fresh,
    input logic  [CYC_W-1:0] cycles_fresh,
    input logic  [CYC_W-1:0] carr_cycles_r,
    input logic  [CYC_W-1:0] cycles_next,
    input logic  [CYC_W-1:0] ofs_cycles
);
  localparam lane_t LAST_LANE = lane_t'(LANES - 1);

  logic rate_last;
  logic [CYC_W-1:0] cycles_base;

  assign rate_last = i_rate_vld && (i_rate_upd_vld[0] && i_rate_upd_lane[0] == LAST_LANE
      || i_rate_upd_vld[1] && i_rate_upd_lane[1] == LAST_LANE);
  assign cycles_base = fresh ? cycles_fresh : carr_cycles_r;

  rate_update_last_sample :
  cover property (@(posedge i_clk) i_rst_n && rate_last);
  code_epoch_last_sample :
  cover property (@(posedge i_clk) i_rst_n && o_epoch_vld && o_epoch_lane == LAST_LANE);

  // Negative Doppler takes the cycle count from 0 or above to below 0 within one block.
  negative_doppler_wrap :
  cover property (@(posedge i_clk)
    i_rst_n && i_phase_vld && ofs_cycles[CYC_W-1] && !cycles_base[CYC_W-1]
      && cycles_next[CYC_W-1]);
endmodule

// MEASUREMENT EPOCH DURING HANDOFF
// A handoff start is pending from the judge's acceptance until the start is applied at its
// sample, or until a break or a core reset drops it. The point counts an epoch that opens then.
module chb_cover_sched
  import chb_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_break,
    input logic        i_hand_vld,
    input arm_t        i_hand,
    input logic        o_hand_ready,
    input arm_result_t o_hand_result,
    input blk_t        o_blk,
    input logic  [1:0] i_epoch_open
);
  logic  offered = 1'b0;  // a handoff start was taken by the judge
  logic  pending = 1'b0;  // the judge accepted it and it has not started yet
  chan_t channel = '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_break) begin
      offered <= 1'b0;
      pending <= 1'b0;
    end else begin
      if (i_hand_vld && o_hand_ready) begin
        offered <= 1'b1;
        channel <= i_hand.chan;
      end
      if (offered && o_hand_result.vld && o_hand_result.chan == channel) begin
        offered <= 1'b0;
        pending <= o_hand_result.result == RES_ACCEPTED;
      end
      if (pending && o_blk.vld && o_blk.start_vld && o_blk.chan == channel) pending <= 1'b0;
    end
  end

  epoch_during_handoff :
  cover property (@(posedge i_clk) i_rst_n && pending && i_epoch_open != '0);
endmodule

// ACQUISITION READER OVERRUN
module chb_cover_buf
  import chb_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input ring_rsp_t o_corr_rsp,
    input ring_rsp_t o_acq_rsp
);
  logic corr_lost = 1'b0;  // a correlator read was flagged since reset

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) corr_lost <= 1'b0;
    else if (o_corr_rsp.vld && !o_corr_rsp.ok) corr_lost <= 1'b1;
  end

  acq_overrun_tracking_kept_up :
  cover property (@(posedge i_clk)
    i_rst_n && o_acq_rsp.vld && !o_acq_rsp.ok && !corr_lost && !(o_corr_rsp.vld && !o_corr_rsp.ok));
endmodule

// DATA-BIT EDGE INSIDE AN INTEGRATION
// The data bit belongs to the stimulus and is not seen by the RTL, so the point counts the dumps
// of integrations over several periods that such an edge can fall inside.
module chb_cover_corr
  import chb_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  o_dump_vld,
    input dump_t o_dump
);
  multi_period_dump :
  cover property (@(posedge i_clk) i_rst_n && o_dump_vld && o_dump.head.int_len > INT_LEN_W'(1));
endmodule

// WIDE CHANNELS
// A run that begins with a start block is the channel's first run, and its blocks follow one
// another until the last. The main streams keep up while no main-stream channel has been stopped
// for overrun since reset. A failed read of the wide ring stops its channel the same way. The
// scheduler's view type comes in as a parameter, since not every unit testbench has its package.
module chb_cover_wide
  import chb_pkg::*;
#(
    parameter int  CHANNELS = NUM_CHAN,
    parameter type VIEW_T   = logic
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input blk_t                 o_blk,
    input logic  [CHANNELS-1:0] overrun_set,
    input VIEW_T [CHANNELS-1:0] view,
    input widx_t                wr_word_r,
    input widx_t                wr_word2_r
);
  localparam lane_t LAST_LANE = lane_t'(LANES - 1);

  logic                 wide_blk;
  logic                 last_lane;
  logic                 start_run;
  logic                 start_run_r = 1'b0;
  logic  [CHANNELS-1:0] wide_stop;
  logic  [CHANNELS-1:0] main_stop;
  logic                 main_lost = 1'b0;  // a main-stream channel overran since reset
  widx_t                word_q = '0;
  widx_t                word2_q = '0;

  assign wide_blk = o_blk.vld && o_blk.stream == STREAM_WIDE;
  assign last_lane = o_blk.start_vld && o_blk.start_lane == LAST_LANE
      || o_blk.stop_vld && o_blk.stop_lane == LAST_LANE
      || o_blk.upd_vld[0] && o_blk.upd_lane[0] == LAST_LANE
      || o_blk.upd_vld[1] && o_blk.upd_lane[1] == LAST_LANE;
  assign start_run = o_blk.first ? o_blk.start_vld : start_run_r;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      wide_stop[c] = overrun_set[c] && view[c].stream == STREAM_WIDE;
      main_stop[c] = overrun_set[c] && view[c].stream != STREAM_WIDE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_run_r <= 1'b0;
      main_lost   <= 1'b0;
    end else begin
      if (o_blk.vld) start_run_r <= start_run && !o_blk.last;
      if (main_stop != '0) main_lost <= 1'b1;
    end
    word_q  <= wr_word_r;
    word2_q <= wr_word2_r;
  end

  wide_command_last_lane :
  cover property (@(posedge i_clk) i_rst_n && wide_blk && last_lane);

  wide_epoch_first_run :
  cover property (@(posedge i_clk) i_rst_n && wide_blk && start_run && o_blk.latch_vld);

  wide_overrun_main_kept_up :
  cover property (@(posedge i_clk) i_rst_n && wide_stop != '0 && main_stop == '0 && !main_lost);

  // The word counts step by one main word, so a wrap goes from all ones straight to zero.
  sched_main_word_wrap :
  cover property (@(posedge i_clk) i_rst_n && word_q == '1 && wr_word_r == '0);

  sched_wide_word_wrap :
  cover property (@(posedge i_clk) i_rst_n && word2_q == {{(WIDX_W - 1) {1'b1}}, 1'b0} && wr_word2_r == '0);
endmodule

// TIME BASE INDEX WRAP
// A restart may set the index back, but only while it is not valid.
module chb_cover_time_base
  import chb_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  o_valid,
    input sidx_t o_index
);
  logic valid_q = 1'b0;
  logic top_q = 1'b0;

  always_ff @(posedge i_clk) begin
    valid_q <= i_rst_n && o_valid;
    top_q   <= o_index[SIDX_W-1];
  end

  time_index_wrap :
  cover property (@(posedge i_clk) i_rst_n && valid_q && o_valid && top_q && !o_index[SIDX_W-1]);
endmodule

// ACQUISITION GRID REFUSAL
// The refusal is taken as its code, since not every unit testbench has the acquisition package.
module chb_cover_acq_regs (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       decide,
    input logic [3:0] refusal
);
  localparam logic [3:0] REFUSED_GRID = 4'd8;

  acq_refused_grid :
  cover property (@(posedge i_clk) i_rst_n && decide && refusal == REFUSED_GRID);
endmodule

bind chb_top chb_cover_top u_cover_top (.*);
bind chb_corr_nco chb_cover_nco u_cover_nco (.*);
bind chb_sched chb_cover_sched u_cover_sched (.*);
bind chb_buf chb_cover_buf u_cover_buf (.*);
bind chb_corr chb_cover_corr u_cover_corr (.*);
bind chb_sched chb_cover_wide #(
    .CHANNELS(CHANNELS),
    .VIEW_T  (chan_view_t)
) u_cover_wide (.*);
bind chb_time_base chb_cover_time_base u_cover_time_base (.*);
bind chb_acq_regs chb_cover_acq_regs u_cover_acq_regs (.*);
