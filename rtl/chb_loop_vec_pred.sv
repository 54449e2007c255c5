// Vector prediction: set banks and the rates of a dump from the newest set that applies.
module chb_loop_vec_pred
  import chb_pkg::*;
  import chb_loop_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_issue,
    input  vec_req_t                    i_req,
    input  vec_sets_t                   i_sets,
    input  logic        [VEC_AGE_W-1:0] i_age,
    input  vec_row_wr_t                 i_row_wr,
    output logic                        o_vld,
    output vec_rsp_t                    o_rsp
);

  localparam int ROW_W = $bits(vec_row_t);
  localparam int IDX_W = $bits(i_req.upd_idx);
  localparam int T_READ = 2;  // bank read enable
  localparam int T_MUL = PRED_LAT - MUL_LAT - 2;  // first product issued

  logic [PRED_LAT:1] vld_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) vld_r <= '0;
    else vld_r <= {vld_r[PRED_LAT-1:1], i_issue};
  end

  // STAGE 0: DISTANCE TO EVERY SET
  vec_req_t req_r;
  logic [IDX_W-1:0] dist1_r[VEC_SETS];
  logic [VEC_SETS-1:0] held1_r;
  logic [VEC_SETS-1:0] ready1_r;
  vec_set_t rank1_r[VEC_SETS];
  logic [VEC_T_W-1:0] limit1_r;

  always_ff @(posedge i_clk) begin
    if (i_issue) begin
      req_r    <= i_req;
      held1_r  <= i_sets.held;
      ready1_r <= i_sets.ready;
      limit1_r <= i_req.wide ? {i_age, 1'b0} : {1'b0, i_age};
      for (int s = 0; s < VEC_SETS; s++) begin
        logic [IDX_W-1:0] start;
        start = i_req.wide ? {i_sets.start[s][IDX_W-2:0], 1'b0} : i_sets.start[s];
        dist1_r[s] <= i_req.upd_idx - start;
        rank1_r[s] <= vec_set_t'(s) - i_sets.oldest;
      end
    end
  end

  // STAGE 1: NEWEST SET AT OR BEFORE THE UPDATE
  // A distance of exactly half the index range still counts as at or before, as in every index
  // compare.
  logic [VEC_SETS-1:0] applies;
  logic found;
  vec_set_t chosen;
  vec_set_t chosen_rank;

  always_comb begin
    found       = 1'b0;
    chosen      = '0;
    chosen_rank = '0;
    for (int s = 0; s < VEC_SETS; s++) begin
      applies[s] = held1_r[s] && (!dist1_r[s][IDX_W-1] || dist1_r[s][IDX_W-2:0] == '0);
      if (applies[s] && (!found || rank1_r[s] > chosen_rank)) begin
        found       = 1'b1;
        chosen      = vec_set_t'(s);
        chosen_rank = rank1_r[s];
      end
    end
  end

  logic is_vector;
  logic read2_r;
  vec_set_t set2_r;
  logic [IDX_W-1:0] dist2_r;

  assign is_vector = req_r.mode == VEC_CODE || req_r.mode == VEC_BOTH;

  always_ff @(posedge i_clk) begin
    if (vld_r[1]) begin
      read2_r <= found && ready1_r[chosen] && is_vector;
      set2_r  <= chosen;
      dist2_r <= dist1_r[chosen];
    end
  end

  // STAGE 2: AGE, BANK READ
  logic stale;
  logic read3_r;
  logic stale3_r;
  logic [VEC_T_W-1:0] age3_r;

  assign stale = dist2_r[IDX_W-1:VEC_T_W] != '0 || dist2_r[VEC_T_W-1:0] > limit1_r;

  always_ff @(posedge i_clk) begin
    if (vld_r[T_READ]) begin
      read3_r  <= read2_r;
      stale3_r <= stale;
      age3_r   <= stale ? limit1_r : dist2_r[VEC_T_W-1:0];
    end
  end

  // SET BANKS
  // The sweep writes only the bank of the set it forms, and a dump never reads a set that is
  // being swept, so each bank has one port.
  logic [ROW_W-1:0] bank_rdata[VEC_SETS];

  for (genvar s = 0; s < VEC_SETS; s++) begin : g_bank
    logic write;
    logic read;

    assign write = i_row_wr.vld && i_row_wr.set == vec_set_t'(s);
    assign read  = vld_r[T_READ] && read2_r && set2_r == vec_set_t'(s);

    chb_ram_sp #(
        .DEPTH(NUM_CHAN),
        .WIDTH(ROW_W)
    ) u_bank (
        .i_clk  (i_clk),
        .i_en   (write || read),
        .i_we   (write),
        .i_addr (write ? i_row_wr.chan : req_r.chan),
        .i_wdata(i_row_wr.row),
        .o_rdata(bank_rdata[s])
    );

    // ASSERTIONS
`ifndef SYNTHESIS
    one_bank_user :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(write && read));
`endif
  end

  // STAGE 3: ROW
  vec_row_t row4_r;
  logic usable4_r;
  vec_set_t set4_r;
  logic stale4_r;
  logic [VEC_T_W-1:0] age4_r;

  always_ff @(posedge i_clk) begin
    if (vld_r[T_READ+1]) begin
      row4_r    <= vec_row_t'(bank_rdata[set2_r]);
      usable4_r <= read3_r;
      set4_r    <= set2_r;
      stale4_r  <= stale3_r;
      age4_r    <= age3_r;
    end
  end

  // STAGES 4 TO 10: SLOPES TIMES AGE, SUMS
  logic gen_match;
  logic mul_vld;
  logic signed [MUL_W-1:0] mul_a;
  logic signed [MUL_W-1:0] mul_b;
  logic mul_out_vld;
  logic signed [MUL_P_W-1:0] mul_p;
  logic used5_r;

  assign gen_match = row4_r.gen == req_r.gen;
  assign mul_vld   = vld_r[T_MUL] || vld_r[T_MUL+1];
  assign mul_a     = MUL_W'(vld_r[T_MUL] ? row4_r.r1c : row4_r.r1p);
  assign mul_b     = $signed({{(MUL_W - VEC_T_W) {1'b0}}, age4_r});

  always_ff @(posedge i_clk) begin
    if (vld_r[T_MUL]) used5_r <= usable4_r && gen_match;
  end

  chb_loop_vec_mul u_mul (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_vld  (mul_vld),
      .i_a    (mul_a),
      .i_b    (mul_b),
      .o_vld  (mul_out_vld),
      .o_p    (mul_p)
  );

  integ_t pc_r;
  integ_t pp_r;
  integ_t pc_neg_r;

  always_ff @(posedge i_clk) begin
    if (vld_r[T_MUL+MUL_LAT]) pc_r <= add_split(row4_r.r0c, integ_t'(mul_p));
    if (vld_r[T_MUL+MUL_LAT+1]) begin
      pp_r     <= add_split(row4_r.r0p, integ_t'(mul_p));
      pc_neg_r <= add_split(~pc_r, integ_t'(1));
    end
  end

  // RESPONSE
  logic used;
  assign used = used5_r && is_vector;

  always_comb begin
    o_rsp.tag.mode   = req_r.mode;
    o_rsp.tag.used   = used;
    o_rsp.tag.set    = used ? set4_r : '0;
    o_rsp.tag.stale  = used && stale4_r;
    o_rsp.pred.carr  = used && req_r.mode == VEC_BOTH;
    o_rsp.pred.code  = used;
    o_rsp.pred.pc    = pc_r;
    o_rsp.pred.pc_neg = pc_neg_r;
    o_rsp.pred.pp    = pp_r;
  end

  assign o_vld = vld_r[PRED_LAT];

  logic unused_pred;
  assign unused_pred = ^{mul_out_vld, i_sets.sweeping, i_sets.count, mul_p[MUL_P_W-1:INTEG_W],
                         req_r.wide, req_r.upd_idx};

  // ASSERTIONS
`ifndef SYNTHESIS
  one_dump_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> vld_r == '0);

  products_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mul_out_vld == (vld_r[T_MUL+MUL_LAT] || vld_r[T_MUL+MUL_LAT+1]));

  // A dump that uses a set read a bank that was swept to the end and was not being written.
  used_set_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      vld_r[T_READ] && read2_r |-> i_sets.held[set2_r] && i_sets.ready[set2_r]);
`endif

endmodule
