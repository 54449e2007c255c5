// Lane rates, lane phases and the per-channel carrier and code phase recurrences of the correlator.
module chb_corr_nco
  import chb_pkg::*;
(
    input  logic                                                  i_clk,
    input  logic                                                  i_rst_n,
    // rate stage
    input  logic                                                  i_rate_vld,
    input  logic                                                  i_rate_first,
    input  logic                                                  i_rate_start_vld,
    input  lane_t                                                 i_rate_start_lane,
    input  logic     [               CARR_W-1:0]                  i_rate_start_carr,
    input  logic     [          CODE_RATE_W-1:0]                  i_rate_start_code,
    input  logic                                                  i_rate_stop_vld,
    input  lane_t                                                 i_rate_stop_lane,
    input  logic     [                      1:0]                  i_rate_upd_vld,
    input  lane_t    [                      1:0]                  i_rate_upd_lane,
    input  logic     [                      1:0][     CARR_W-1:0] i_rate_upd_carr,
    input  logic     [                      1:0][CODE_RATE_W-1:0] i_rate_upd_code,
    input  logic                                                  i_ctx_active,
    input  logic     [               CARR_W-1:0]                  i_ctx_carr_rate,
    input  logic     [          CODE_RATE_W-1:0]                  i_ctx_code_rate,
    output logic                                                  o_wb_active,
    output logic     [               CARR_W-1:0]                  o_wb_carr_rate,
    output logic     [          CODE_RATE_W-1:0]                  o_wb_code_rate,
    // read stage, one before the phase stage
    input  logic                                                  i_read_vld,
    input  logic                                                  i_read_first,
    input  logic                                                  i_read_start_vld,
    input  logic     [           CODE_INT_W-1:0]                  i_read_start_len,
    input  logic     [         CYC_W+CARR_W-1:0]                  i_ctx_carr_phase,
    input  logic                                                  i_ctx_carr_carry,
    input  code_ph_t                                              i_ctx_code_phase,
    input  logic     [           CODE_INT_W-1:0]                  i_ctx_code_len,
    // phase stage
    input  logic                                                  i_phase_vld,
    input  logic                                                  i_phase_first,
    input  logic                                                  i_phase_start_vld,
    input  logic     [               CARR_W-1:0]                  i_phase_start_carr,
    input  code_ph_t                                              i_phase_start_code,
    output logic     [         CYC_W+CARR_W-1:0]                  o_wb_carr_phase,
    output logic                                                  o_wb_carr_carry,
    output code_ph_t                                              o_wb_code_phase,
    output logic     [           CODE_INT_W-1:0]                  o_wb_code_len,
    // base stage
    input  lane_t                                                 i_base_latch_lane,
    // lane results, one stage after the lane stage
    output logic     [                LANES-1:0]                  o_act,
    output logic                                                  o_epoch_vld,
    output lane_t                                                 o_epoch_lane,
    output logic     [               CARR_W-1:0]                  o_rate0_carr,
    output logic     [          CODE_RATE_W-1:0]                  o_rate0_code,
    output logic     [                LANES-1:0][            2:0] o_sector,
    output logic     [                LANES-1:0][      OFS_W-1:0] o_ofs,
    output logic     [$clog2(MAX_ADVANCE+1)-1:0]                  o_advance,
    output code_ph_t                                              o_latch_code_phase,
    output logic     [         CYC_W+CARR_W-1:0]                  o_latch_carr
);

  localparam int CSUM_W = CARR_W + LANE_W;  // signed sum of 16 carrier rates
  localparam int PSUM_W = CODE_FRAC_W + 3;  // sum of 16 code rates, at most 4 chips
  localparam int LEVELS = LANE_W;
  localparam int ADV_W = $clog2(MAX_ADVANCE + 1);
  localparam int PH_W = CYC_W + CARR_W;
  localparam int PINT_W = CODE_INT_W + 1;
  localparam int LESS_W = CODE_PH_W + 2;

  typedef logic [LANES-1:0][CSUM_W-1:0] csum_t;
  typedef logic [LANES-1:0][PSUM_W-1:0] psum_t;

  // Block-level values that ride along the prefix stages
  typedef struct packed {
    logic                   active0;
    logic                   started;
    logic [LANES-1:0]       act;
    logic [CARR_W-1:0]      rate0_carr;
    logic [CODE_RATE_W-1:0] rate0_code;
  } ride_t;

  // RATE STAGE
  logic  [     CARR_W-1:0]                  rate0_carr;
  logic  [CODE_RATE_W-1:0]                  rate0_code;
  logic                                     active0;
  logic  [     CARR_W-1:0]                  rate_carr_r;
  logic  [CODE_RATE_W-1:0]                  rate_code_r;
  logic                                     active_r;
  logic  [      LANES-1:0][     CARR_W-1:0] lane_carr;
  logic  [      LANES-1:0][CODE_RATE_W-1:0] lane_code;
  logic  [      LANES-1:0]                  act;
  logic                                     active_next;
  csum_t                                    csum_r      [LEVELS+1];
  psum_t                                    psum_r      [LEVELS+1];
  ride_t                                    ride_r      [LEVELS+1];

  assign rate0_carr = i_rate_first ? i_ctx_carr_rate : rate_carr_r;
  assign rate0_code = i_rate_first ? i_ctx_code_rate : rate_code_r;
  assign active0    = i_rate_first ? i_ctx_active : active_r;

  // Rate in force at each lane: the latest event at or before it, updates after a start.
  always_comb begin
    for (int n = 0; n < LANES; n++) begin
      lane_carr[n] = rate0_carr;
      lane_code[n] = rate0_code;
      if (i_rate_start_vld && n >= int'(i_rate_start_lane)) begin
        lane_carr[n] = i_rate_start_carr;
        lane_code[n] = i_rate_start_code;
      end
      for (int u = 0; u < 2; u++) begin
        if (i_rate_upd_vld[u] && n >= int'(i_rate_upd_lane[u]) &&
            !(i_rate_start_vld && i_rate_start_lane > i_rate_upd_lane[u])) begin
          lane_carr[n] = i_rate_upd_carr[u];
          lane_code[n] = i_rate_upd_code[u];
        end
      end
    end
  end

  // Lane activity
  always_comb begin
    for (int n = 0; n < LANES; n++) begin
      if (i_rate_start_vld) begin
        act[n] = n >= int'(i_rate_start_lane) &&
            !(i_rate_stop_vld && i_rate_stop_lane >= i_rate_start_lane &&
              n >= int'(i_rate_stop_lane));
      end else begin
        act[n] = active0 && !(i_rate_stop_vld && n >= int'(i_rate_stop_lane));
      end
    end
    if (i_rate_start_vld) begin
      active_next = !(i_rate_stop_vld && i_rate_stop_lane >= i_rate_start_lane);
    end else begin
      active_next = active0 && !i_rate_stop_vld;
    end
  end

  assign o_wb_active    = active_next;
  assign o_wb_carr_rate = lane_carr[LANES-1];
  assign o_wb_code_rate = lane_code[LANES-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rate_carr_r <= '0;
      rate_code_r <= '0;
      active_r    <= 1'b0;
    end else if (i_rate_vld) begin
      rate_carr_r <= lane_carr[LANES-1];
      rate_code_r <= lane_code[LANES-1];
      active_r    <= active_next;
    end
  end

  // Lanes before a start add nothing, so the sums run from the start lane.
  always_ff @(posedge i_clk) begin
    for (int n = 0; n < LANES; n++) begin
      if (i_rate_start_vld && n < int'(i_rate_start_lane)) begin
        csum_r[0][n] <= '0;
        psum_r[0][n] <= '0;
      end else begin
        csum_r[0][n] <= CSUM_W'($signed(lane_carr[n]));
        psum_r[0][n] <= PSUM_W'(lane_code[n]);
      end
    end
    ride_r[0].active0    <= active0;
    ride_r[0].started    <= i_rate_start_vld;
    ride_r[0].act        <= act;
    ride_r[0].rate0_carr <= rate0_carr;
    ride_r[0].rate0_code <= rate0_code;
  end

  // PREFIX SUMS
  // One adder level per stage gives inclusive lane sums after LEVELS stages.
  for (genvar level = 1; level <= LEVELS; level++) begin : g_prefix
    localparam int SPAN = 1 << (level - 1);
    always_ff @(posedge i_clk) begin
      for (int n = 0; n < LANES; n++) begin
        if (n >= SPAN) begin
          csum_r[level][n] <= csum_r[level-1][n] + csum_r[level-1][n-SPAN];
          psum_r[level][n] <= psum_r[level-1][n] + psum_r[level-1][n-SPAN];
        end else begin
          csum_r[level][n] <= csum_r[level-1][n];
          psum_r[level][n] <= psum_r[level-1][n];
        end
      end
      ride_r[level] <= ride_r[level-1];
    end
  end

  // READ STAGE
  // The context phases, the length and the block's code sum less the length are registered one
  // stage ahead, so the phase recurrences select no slot and add two terms.
  logic [CODE_INT_W-1:0] len_read;
  logic [CODE_INT_W-1:0] len_read_r;
  logic [PSUM_W-1:0] code_total;
  logic [CARR_W-1:0] ctx_frac_r;
  logic [CYC_W-1:0] ctx_cycles_r;
  logic ctx_carry_r;
  code_ph_t ctx_code_r;
  logic [CODE_INT_W-1:0] phase_len_r;
  logic [LESS_W-1:0] code_less_r;  // block code sum less the length, two's complement

  assign len_read = i_read_start_vld ? i_read_start_len : i_read_first ? i_ctx_code_len : len_read_r;
  assign code_total = psum_r[LEVELS-1][LANES-1] + psum_r[LEVELS-1][LANES/2-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      len_read_r <= '0;
    end else if (i_read_vld) begin
      len_read_r <= len_read;
    end
  end

  always_ff @(posedge i_clk) begin
    ctx_frac_r   <= i_ctx_carr_phase[CARR_W-1:0];
    ctx_cycles_r <= i_ctx_carr_phase[PH_W-1:CARR_W];
    ctx_carry_r  <= i_ctx_carr_carry;
    ctx_code_r   <= i_ctx_code_phase;
    phase_len_r  <= len_read;
    code_less_r  <= LESS_W'(code_total) - {2'b00, len_read, {CODE_FRAC_W{1'b0}}};
  end

  // PHASE STAGE
  ride_t ride;
  logic [LANES:0][CSUM_W-1:0] carr_ofs;  // rate sum before each lane, lane 16 is the next block
  logic [LANES:0][PSUM_W-1:0] code_ofs;
  logic [CYC_W-1:0] ofs_cycles;
  logic [CARR_W-1:0] carr_frac_r;
  logic [CYC_W-1:0] carr_cycles_r;
  logic carr_carry_r;
  code_ph_t code_phase_r;
  logic fresh;
  logic [CARR_W-1:0] frac_fresh;
  logic [CYC_W-1:0] cycles_fresh;
  logic carry_fresh;
  code_ph_t code_fresh;
  logic [CARR_W:0] frac_next;
  logic [CYC_W-1:0] cycles_next;
  code_ph_t code_next;

  assign ride = ride_r[LEVELS];

  always_comb begin
    carr_ofs[0] = '0;
    code_ofs[0] = '0;
    for (int n = 1; n <= LANES; n++) begin
      carr_ofs[n] = csum_r[LEVELS][n-1];
      code_ofs[n] = psum_r[LEVELS][n-1];
    end
  end

  assign ofs_cycles = CYC_W'($signed(carr_ofs[LANES][CSUM_W-1:CARR_W]));

  // Phase after the block from the given base, with the wrap found by adding the sum less L
  // in parallel and keeping it when it is not negative.
  function automatic code_ph_t code_step(code_ph_t base, logic [PSUM_W-1:0] sum,
                                         logic [LESS_W-1:0] sum_less);
    code_ph_t              plain;
    logic     [LESS_W-1:0] less;
    plain = base + CODE_PH_W'(sum);
    less  = {2'b00, base} + sum_less;
    return less[LESS_W-1] ? plain : less[CODE_PH_W-1:0];
  endfunction

  // The recurrence keeps one add and a final select: the base of a run's first block or of a
  // start is summed beside the loop instead of being muxed in front of its adder.
  // The carrier phase is kept as fraction, cycles and the carry out of the fraction, which is
  // added into the cycles one block later, so neither loop holds more than a 32-bit add.
  assign fresh = i_phase_first || i_phase_start_vld;
  assign frac_fresh = i_phase_start_vld ? i_phase_start_carr : ctx_frac_r;
  assign cycles_fresh = i_phase_start_vld ? '0 : ctx_cycles_r;
  assign carry_fresh = !i_phase_start_vld && ctx_carry_r;
  assign code_fresh = i_phase_start_vld ? i_phase_start_code : ctx_code_r;

  always_comb begin
    if (fresh) begin
      frac_next   = {1'b0, frac_fresh} + {1'b0, carr_ofs[LANES][CARR_W-1:0]};
      cycles_next = cycles_fresh + ofs_cycles + CYC_W'(carry_fresh);
      code_next   = code_step(code_fresh, code_ofs[LANES], code_less_r);
    end else begin
      frac_next   = {1'b0, carr_frac_r} + {1'b0, carr_ofs[LANES][CARR_W-1:0]};
      cycles_next = carr_cycles_r + ofs_cycles + CYC_W'(carr_carry_r);
      code_next   = code_step(code_phase_r, code_ofs[LANES], code_less_r);
    end
  end

  assign o_wb_carr_phase = {cycles_next, frac_next[CARR_W-1:0]};
  assign o_wb_carr_carry = frac_next[CARR_W];
  assign o_wb_code_phase = code_next;
  assign o_wb_code_len   = phase_len_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      carr_frac_r   <= '0;
      carr_cycles_r <= '0;
      carr_carry_r  <= 1'b0;
      code_phase_r  <= '0;
    end else if (i_phase_vld) begin
      carr_frac_r   <= frac_next[CARR_W-1:0];
      carr_cycles_r <= cycles_next;
      carr_carry_r  <= frac_next[CARR_W];
      code_phase_r  <= code_next;
    end
  end

  // BASE STAGE
  // The block base and the phase before it go one stage on, so the lane adds leave the loop.
  logic [LANES:0][CSUM_W-1:0] carr_ofs_r;
  logic [LANES:0][PSUM_W-1:0] code_ofs_r;
  logic [PH_W-1:0] carr_base_r;
  logic carry_base_r;
  code_ph_t code_base_r;
  logic [CODE_INT_W-1:0] len_base_r;
  code_ph_t code0_r;
  ride_t ride_base_r;

  always_ff @(posedge i_clk) begin
    carr_ofs_r   <= carr_ofs;
    code_ofs_r   <= code_ofs;
    carr_base_r  <= fresh ? {cycles_fresh, frac_fresh} : {carr_cycles_r, carr_frac_r};
    carry_base_r <= fresh ? carry_fresh : carr_carry_r;
    code_base_r  <= fresh ? code_fresh : code_phase_r;
    len_base_r   <= phase_len_r;
    code0_r      <= i_phase_first ? ctx_code_r : code_phase_r;
    ride_base_r  <= ride;
  end

  // Lane phases from the block base
  logic [LANES:0][CODE_FRAC_W+2:0] lane_code_frac;  // fraction plus whole chips gained
  logic [LANES-1:0][2:0] sector;
  logic [PINT_W-1:0] gap;
  logic [2:0] gap_small;
  logic epoch_lane0;
  logic [PSUM_W-1:0] latch_code_ofs;
  logic [CSUM_W-1:0] latch_carr_ofs;
  logic [CODE_FRAC_W+2:0] latch_code_frac;
  logic [CARR_W:0] latch_carr_lo;

  always_comb begin
    for (int n = 0; n <= LANES; n++) begin
      lane_code_frac[n] = (CODE_FRAC_W + 3)'(code_base_r[CODE_FRAC_W-1:0]) + code_ofs_r[n];
    end
    for (int n = 0; n < LANES; n++) begin
      sector[n] = 3'((carr_base_r[CARR_W-1:0] + carr_ofs_r[n][CARR_W-1:0]) >> (CARR_W - 3));
    end
  end

  // Whole chips left to the end of the period, at least one
  assign gap = {1'b0, len_base_r} - {1'b0, code_base_r[CODE_PH_W-1:CODE_FRAC_W]};
  assign gap_small = gap > PINT_W'(7) ? 3'd7 : gap[2:0];

  // A wrap between the previous block and lane 0 leaves the phase below the old rate.
  assign epoch_lane0 = ride_base_r.active0 && !ride_base_r.started &&
      code0_r < CODE_PH_W'(ride_base_r.rate0_code);

  assign latch_code_ofs = code_ofs_r[i_base_latch_lane];
  assign latch_carr_ofs = carr_ofs_r[i_base_latch_lane];
  assign latch_code_frac = (CODE_FRAC_W + 3)'(code_base_r[CODE_FRAC_W-1:0]) + latch_code_ofs;
  assign latch_carr_lo = {1'b0, carr_base_r[CARR_W-1:0]} + {1'b0, latch_carr_ofs[CARR_W-1:0]};

  // LANE STAGE
  logic [LANES:0][CODE_FRAC_W+2:0] lane_code_frac_r;
  logic [LANES-1:0][2:0] sector_r;
  logic [2:0] gap_small_r;
  logic epoch_lane0_r;
  ride_t ride_lane_r;
  logic [CODE_INT_W-1:0] code_int_r;
  logic [CODE_INT_W-1:0] len_r;
  logic [CODE_FRAC_W+2:0] latch_code_frac_r;
  logic [CARR_W:0] latch_carr_lo_r;
  logic [CYC_W-1:0] carr_hi_r;
  logic [CSUM_W-CARR_W-1:0] latch_carr_top_r;

  always_ff @(posedge i_clk) begin
    lane_code_frac_r  <= lane_code_frac;
    sector_r          <= sector;
    gap_small_r       <= gap_small;
    epoch_lane0_r     <= epoch_lane0;
    ride_lane_r       <= ride_base_r;
    code_int_r        <= code_base_r[CODE_PH_W-1:CODE_FRAC_W];
    len_r             <= len_base_r;
    latch_code_frac_r <= latch_code_frac;
    latch_carr_lo_r   <= latch_carr_lo;
    carr_hi_r         <= carr_base_r[PH_W-1:CARR_W] + CYC_W'(carry_base_r);
    latch_carr_top_r  <= latch_carr_ofs[CSUM_W-1:CARR_W];
  end

  logic [LANES-1:0] wrapped;
  logic [LANES-1:0][OFS_W-1:0] ofs;
  lane_t epoch_lane;
  logic [PINT_W-1:0] latch_int;
  logic [CODE_INT_W-1:0] latch_int_less;
  code_ph_t latch_code;
  logic [CYC_W-1:0] latch_cycles;

  always_comb begin
    for (int n = 0; n < LANES; n++) begin
      wrapped[n] = lane_code_frac_r[n][CODE_FRAC_W+2:CODE_FRAC_W] >= gap_small_r;
      ofs[n] = OFS_W'(WIN_ANCHOR << TAP_FRAC_W) +
          OFS_W'(lane_code_frac_r[n] >> (CODE_FRAC_W - TAP_FRAC_W));
    end
    epoch_lane = '0;
    for (int n = LANES - 1; n >= 1; n--) begin
      if (wrapped[n]) begin
        epoch_lane = lane_t'(n);
      end
    end
  end

  assign latch_int = PINT_W'(code_int_r) + PINT_W'(latch_code_frac_r[CODE_FRAC_W+2:CODE_FRAC_W]);
  assign latch_int_less = CODE_INT_W'(latch_int - {1'b0, len_r});
  assign latch_code = {
    latch_int >= {1'b0, len_r} ? latch_int_less : latch_int[CODE_INT_W-1:0],
    latch_code_frac_r[CODE_FRAC_W-1:0]
  };
  assign latch_cycles = carr_hi_r + CYC_W'($signed(
      latch_carr_top_r
  )) + CYC_W'(latch_carr_lo_r[CARR_W]);

  // OUTPUT REGISTERS
  logic     [      LANES-1:0]            out_act_r;
  logic                                  out_epoch_vld_r;
  lane_t                                 out_epoch_lane_r;
  logic     [     CARR_W-1:0]            out_rate0_carr_r;
  logic     [CODE_RATE_W-1:0]            out_rate0_code_r;
  logic     [      LANES-1:0][      2:0] out_sector_r;
  logic     [      LANES-1:0][OFS_W-1:0] out_ofs_r;
  logic     [      ADV_W-1:0]            out_advance_r;
  code_ph_t                              out_latch_code_r;
  logic     [       PH_W-1:0]            out_latch_carr_r;

  always_ff @(posedge i_clk) begin
    out_act_r <= ride_lane_r.act;
    out_epoch_vld_r <= epoch_lane0_r || wrapped[LANES-1];
    out_epoch_lane_r <= epoch_lane0_r ? '0 : epoch_lane;
    out_rate0_carr_r <= ride_lane_r.rate0_carr;
    out_rate0_code_r <= ride_lane_r.rate0_code;
    out_sector_r <= sector_r;
    out_ofs_r <= ofs;
    out_advance_r    <= (ride_lane_r.active0 || ride_lane_r.started) ?
        ADV_W'(lane_code_frac_r[LANES][CODE_FRAC_W+2:CODE_FRAC_W]) : '0;
    out_latch_code_r <= latch_code;
    out_latch_carr_r <= {latch_cycles, latch_carr_lo_r[CARR_W-1:0]};
  end

  assign o_act              = out_act_r;
  assign o_epoch_vld        = out_epoch_vld_r;
  assign o_epoch_lane       = out_epoch_lane_r;
  assign o_rate0_carr       = out_rate0_carr_r;
  assign o_rate0_code       = out_rate0_code_r;
  assign o_sector           = out_sector_r;
  assign o_ofs              = out_ofs_r;
  assign o_advance          = out_advance_r;
  assign o_latch_code_phase = out_latch_code_r;
  assign o_latch_carr       = out_latch_carr_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  start_rate_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rate_vld && i_rate_start_vld |-> i_rate_start_code <= CODE_RATE_MAX);

  update_rates_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rate_vld |-> (!i_rate_upd_vld[0] || i_rate_upd_code[0] <= CODE_RATE_MAX) &&
      (!i_rate_upd_vld[1] || i_rate_upd_code[1] <= CODE_RATE_MAX));

  updates_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rate_vld && &i_rate_upd_vld |-> i_rate_upd_lane[0] <= i_rate_upd_lane[1]);

  phase_below_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_phase_vld && (ride.active0 || ride.started) |->
      code_next[CODE_PH_W-1:CODE_FRAC_W] < phase_len_r);

  length_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_phase_vld && (ride.active0 || ride.started) |-> phase_len_r >= CODE_INT_W'(CODE_LEN_MIN));
`endif

endmodule
