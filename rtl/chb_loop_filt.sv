// Carrier and code loop filters, lock detectors and the integrator state of every channel.
module chb_loop_filt
  import chb_pkg::*;
  import chb_loop_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // One cycle ahead of the inputs: state read
    input  logic                          i_pre_vld,
    input  chan_t                         i_pre_chan,
    input  logic                          i_vld,
    input  token_t                        i_tok,
    input  vec_pred_t                     i_pred,
    input  logic signed [     DISC_W-1:0] i_e_phase,
    input  logic signed [     DISC_W-1:0] i_e_freq,
    input  logic signed [     DISC_W-1:0] i_e_code,
    input  coef_t       [   NUM_COEF-1:0] i_coef,
    input  logic        [           31:0] i_lock,       // LOOP_LOCK
    input  logic        [      CN0_W-1:0] i_cl_thr,
    output logic                          o_vld,
    output logic        [     CARR_W-1:0] o_carr_rate,
    output logic        [CODE_RATE_W-1:0] o_code_rate,
    output logic                          o_pl,
    output logic                          o_cl,
    output logic                          o_freewheel,
    output logic                          o_lost
);

  localparam int LATE_W = $bits(late_t);
  localparam int TERMS = 7;  // coefficients with a discriminator
  localparam int PROD_W = 2 * DISC_W;
  localparam int DR_W = CARR_W + 2;
  localparam int AID_W = DR_W + COEF_M_W;
  localparam int M_LOW_W = COEF_M_W / 2;
  localparam int HALF_PROD_W = DISC_W + M_LOW_W + 1;
  localparam int SLICE_W = (DR_W - DISC_W) / 2;  // upper slices of the aiding difference
  localparam int TOP_LSB = DISC_W + SLICE_W;
  localparam int LOW_SLICE_W = DISC_W / 2;
  localparam logic signed [INTEG_W:0] RATE_MAX = (INTEG_W + 1)'(32'h7FFF_FFFF);

  // STATE MEMORY
  logic  [LATE_W-1:0] late_rd_data;
  logic               late_wr_en;
  chan_t              late_wr_addr;
  late_t              late_wr_data;

  chb_ram_1r1w #(
      .DEPTH(NUM_CHAN),
      .WIDTH(LATE_W)
  ) u_late (
      .i_clk    (i_clk),
      .i_wr_en  (late_wr_en),
      .i_wr_addr(late_wr_addr),
      .i_wr_data(late_wr_data),
      .i_rd_en  (i_pre_vld),
      .i_rd_addr(i_pre_chan),
      .o_rd_data(late_rd_data)
  );

  logic [FILT_LAT:1] vld_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) vld_r <= '0;
    else vld_r <= {vld_r[FILT_LAT-1:1], i_vld};
  end

  // STAGE 0: LOAD, PRODUCTS, LOCK TESTS
  late_t late_in;
  logic signed [DISC_W-1:0] term_err[TERMS];

  always_comb begin
    late_in = late_t'(late_rd_data);
    if (i_tok.first) begin
      late_in.freq      = {i_tok.carr_rate, 32'h0};
      late_in.frate     = '0;
      late_in.code      = {i_tok.code_rate, 32'h0};
      late_in.rc0       = i_tok.carr_rate;
      late_in.pl_cnt    = '0;
      late_in.pl        = 1'b0;
      late_in.cl_cnt    = '0;
      late_in.cl        = 1'b0;
      late_in.freewheel = 1'b0;
      late_in.residual  = 1'b0;
    end
    term_err[K_C1] = i_e_phase;
    term_err[K_C2] = i_e_phase;
    term_err[K_D1] = i_e_code;
  end

  token_t tok_r;
  late_t late1_r;
  logic signed [HALF_PROD_W-1:0] prod_high1_r[TERMS];
  logic signed [HALF_PROD_W-1:0] prod_low1_r[TERMS];
  logic signed [DISC_W-1:0] e_freq1_r;
  logic signed [DISC_W-1:0] e_phase1_r;
  logic signed [DISC_W-1:0] e_code1_r;
  logic cl_pass1_r;

  // Each product is formed as two halves split at the low byte of the coefficient, and the
  // halves are joined in front of the shift a stage later, because a whole 16x16 product behind
  // the fan-out of its error did not fit one cycle.
  function automatic logic signed [HALF_PROD_W-1:0] high_part(
      input logic signed [DISC_W-1:0] err, input logic signed [COEF_M_W-M_LOW_W-1:0] m_high);
    return HALF_PROD_W'(err) * HALF_PROD_W'(m_high);
  endfunction

  function automatic logic signed [HALF_PROD_W-1:0] low_part(input logic signed [DISC_W-1:0] err,
                                                             input logic [M_LOW_W-1:0] m_low);
    return HALF_PROD_W'(err) * $signed({1'b0, m_low});
  endfunction

  function automatic integ_t shifted_term(input logic signed [HALF_PROD_W-1:0] high,
                                          input logic signed [HALF_PROD_W-1:0] low,
                                          input logic [COEF_S_W-1:0] shift);
    logic signed [PROD_W-1:0] product;
    product = (PROD_W'(high) <<< M_LOW_W) + PROD_W'(low);
    return integ_t'({product, 32'h0}) >>> shift;
  endfunction

  // The frequency error comes straight from the CORDIC output flop, so it is registered here and
  // its two products are formed a stage later. They are first needed at stage 3. The C0 and D0
  // products and the phase lock test also take registered copies of their errors a stage later,
  // since their terms are first needed at stage 3 too. An error flop then feeds at most two
  // products.
  function automatic logic late_term(input int k);
    return k == K_F0 || k == K_F1 || k == K_C0 || k == K_D0;
  endfunction

  // REBASE
  // The operand of the rebase is chosen in stage 0 and added in stage 1: the negated prediction
  // when the carrier integrator takes the residual, the last prediction when it gives it back.
  vec_pred_t pred_r;
  integ_t rebase1_r;
  integ_t freq_rb2_r;

  always_ff @(posedge i_clk) begin
    if (i_vld) begin
      pred_r <= i_pred;
      if (i_pred.carr && !late_in.residual) rebase1_r <= i_pred.pc_neg;
      else if (!i_pred.carr && late_in.residual) rebase1_r <= late_in.pred_last;
      else rebase1_r <= '0;
    end
    if (vld_r[1]) freq_rb2_r <= add_split(late1_r.freq, rebase1_r);
  end

  always_ff @(posedge i_clk) begin
    if (i_vld) late1_r <= late_in;
    for (int k = 0; k < TERMS; k++) begin
      if (!late_term(k)) begin
        prod_high1_r[k] <= high_part(term_err[k], i_coef[k].m[COEF_M_W-1:M_LOW_W]);
        prod_low1_r[k]  <= low_part(term_err[k], i_coef[k].m[M_LOW_W-1:0]);
      end
    end
    e_freq1_r  <= i_e_freq;
    e_phase1_r <= i_e_phase;
    e_code1_r  <= i_e_code;
    cl_pass1_r <= i_tok.cn0 >= i_cl_thr;
  end

  // The token and its state are held, not shifted: the next token enters at least
  // ISSUE_GAP cycles later, after this one has left.
  always_ff @(posedge i_clk) begin
    if (i_vld) tok_r <= i_tok;
  end

  // Coefficient shifts are taken with the inputs and held to the aiding stage, which no later
  // token reaches before this one has left.
  coef_t [NUM_COEF-1:0] coef_r;

  always_ff @(posedge i_clk) begin
    if (i_vld) coef_r <= i_coef;
  end

  // Each aiding product takes its own copy of the gain, off the wide held coefficient register.
  // The copies are equal and carry keep, or synthesis would join them.
  (* keep *)logic signed [COEF_M_W-1:0] aid_m_lower_r;
  (* keep *)logic signed [COEF_M_W-1:0] aid_m_upper_r;
  (* keep *)logic signed [COEF_M_W-1:0] aid_m_mid_r;
  (* keep *)logic signed [COEF_M_W-1:0] aid_m_top_r;

  always_ff @(posedge i_clk) begin
    aid_m_lower_r <= coef_r[K_A].m;
    aid_m_upper_r <= coef_r[K_A].m;
    aid_m_mid_r   <= coef_r[K_A].m;
    aid_m_top_r   <= coef_r[K_A].m;
  end

  // STAGE 1: TERMS, LATE PRODUCTS, CODE LOCK COUNTER
  integ_t term2_r[TERMS];
  logic signed [DISC_W-1:0] late_err[TERMS];
  logic signed [HALF_PROD_W-1:0] late_high2_r[TERMS];
  logic signed [HALF_PROD_W-1:0] late_low2_r[TERMS];
  logic pl_pass2_r;
  logic cl2_r;
  logic [LOCK_W-1:0] cl_cnt2_r;

  function automatic logic [LOCK_W-1:0] count_step(input logic [LOCK_W-1:0] count, input logic pass,
                                                   input logic [LOCK_W-1:0] top);
    logic [LOCK_W-1:0] limit;
    limit = top == '0 ? LOCK_W'(1) : top;
    if (pass) count_step = count >= limit ? limit : count + 1'b1;
    else count_step = count == '0 ? '0 : count - 1'b1;
  endfunction

  function automatic logic flag_step(input logic flag, input logic [LOCK_W-1:0] count,
                                     input logic [LOCK_W-1:0] top);
    logic [LOCK_W-1:0] limit;
    limit = top == '0 ? LOCK_W'(1) : top;
    if (count == limit) flag_step = 1'b1;
    else if (count == '0) flag_step = 1'b0;
    else flag_step = flag;
  endfunction

  logic [LOCK_W-1:0] cl_cnt_nxt;
  assign cl_cnt_nxt = count_step(late1_r.cl_cnt, cl_pass1_r, i_lock[31:24]);

  always_comb begin
    late_err[K_C0] = e_phase1_r;
    late_err[K_F0] = e_freq1_r;
    late_err[K_F1] = e_freq1_r;
    late_err[K_D0] = e_code1_r;
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < TERMS; k++) begin
      if (late_term(k)) begin
        late_high2_r[k] <= high_part(late_err[k], coef_r[k].m[COEF_M_W-1:M_LOW_W]);
        late_low2_r[k]  <= low_part(late_err[k], coef_r[k].m[M_LOW_W-1:0]);
      end else begin
        term2_r[k] <= shifted_term(prod_high1_r[k], prod_low1_r[k], coef_r[k].s);
      end
    end
    pl_pass2_r <= (e_phase1_r < 0 ? 17'(-32'(e_phase1_r)) : 17'(e_phase1_r)) <= 17'(i_lock[15:0]);
    cl_cnt2_r  <= cl_cnt_nxt;
    cl2_r      <= flag_step(late1_r.cl, cl_cnt_nxt, i_lock[31:24]);
  end

  // STAGE 2: FIRST SUMS, PHASE LOCK COUNTER, LOCK LOSS
  logic [LOCK_W-1:0] pl_cnt_nxt;
  assign pl_cnt_nxt = count_step(late1_r.pl_cnt, pl_pass2_r, i_lock[23:16]);

  integ_t term3_r[TERMS];
  integ_t a1_3_r;
  integ_t f1_3_r;
  integ_t h1_3_r;
  logic pl3_r;
  logic cl3_r;
  logic lost3_r;
  logic fw3_r;
  logic [LOCK_W-1:0] pl_cnt3_r;
  logic [LOCK_W-1:0] cl_cnt3_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < TERMS; k++) begin
      if (late_term(k)) term3_r[k] <= shifted_term(late_high2_r[k], late_low2_r[k], coef_r[k].s);
      else term3_r[k] <= term2_r[k];
    end
    a1_3_r    <= add_split(late1_r.frate, term2_r[K_C2]);
    f1_3_r    <= add_split(freq_rb2_r, term2_r[K_C1]);
    h1_3_r    <= tok_r.cfg.code_order2 ? add_split(late1_r.code, term2_r[K_D1]) : late1_r.code;
    pl3_r     <= flag_step(late1_r.pl, pl_cnt_nxt, i_lock[23:16]);
    cl3_r     <= cl2_r;
    pl_cnt3_r <= pl_cnt_nxt;
    cl_cnt3_r <= cl_cnt2_r;
    lost3_r   <= late1_r.cl && !cl2_r && !late1_r.freewheel;
    fw3_r     <= late1_r.freewheel || (late1_r.cl && !cl2_r);
  end

  // STAGE 3: FLL TERMS
  logic order3;
  assign order3 = tok_r.cfg.carr_order == 2'd3;

  integ_t term4_c0_r;
  integ_t frate4_r;
  integ_t f2_4_r;
  integ_t hp4_r;
  integ_t h1_4_r;
  logic pl4_r;
  logic cl4_r;
  logic lost4_r;
  logic fw4_r;
  logic [LOCK_W-1:0] pl_cnt4_r;
  logic [LOCK_W-1:0] cl_cnt4_r;

  always_ff @(posedge i_clk) begin
    term4_c0_r <= term3_r[K_C0];
    frate4_r   <= order3 ? add_split(a1_3_r, term3_r[K_F1]) : late1_r.frate;
    f2_4_r     <= add_split(f1_3_r, term3_r[K_F0]);
    hp4_r      <= add_split(h1_3_r, term3_r[K_D0]);
    h1_4_r     <= h1_3_r;
    pl4_r      <= pl3_r;
    cl4_r      <= cl3_r;
    lost4_r    <= lost3_r;
    fw4_r      <= fw3_r;
    pl_cnt4_r  <= pl_cnt3_r;
    cl_cnt4_r  <= cl_cnt3_r;
  end

  // STAGES 4 TO 12: CARRIER OUTPUT, AIDING, CODE OUTPUT
  // The two output sums are split in three carry-select parts, because the halves of add_split
  // ended within a few ps of the clock in synthesis of the whole design.
  logic   order3_4;
  integ_t hnew_4;
  assign order3_4 = tok_r.cfg.carr_order == 2'd3;
  assign hnew_4   = h1_4_r;

  integ_t term_c0_r[5:5];
  integ_t frate_r[5:12];
  integ_t freq_r[5:12];
  integ_t hp_r[5:11];
  integ_t hnew_r[5:12];
  integ_t oc6_r;
  logic signed [CARR_W:0] rc_7_r;
  logic signed [CARR_W-1:0] rc_r[8:12];
  logic signed [DR_W-1:0] dr8_r;
  logic signed [DR_W-TOP_LSB+COEF_M_W-1:0] aid_top9_r;
  logic signed [SLICE_W+COEF_M_W:0] aid_mid9_r;
  logic signed [LOW_SLICE_W+COEF_M_W:0] aid_upper9_r;
  logic signed [LOW_SLICE_W+COEF_M_W:0] aid_lower9_r;
  logic signed [AID_W-1:0] aid10_r;
  integ_t aid11_r;
  integ_t op12_r;
  logic pl_r[5:12];
  logic cl_r[5:12];
  logic lost_r[5:12];
  logic fw_r[5:12];
  logic [LOCK_W-1:0] pl_cnt_r[5:12];
  logic [LOCK_W-1:0] cl_cnt_r[5:12];

  always_ff @(posedge i_clk) begin
    // stage 4
    if (!pred_r.carr) term_c0_r[5] <= term4_c0_r;
    else if (fw4_r) term_c0_r[5] <= pred_r.pc;
    else term_c0_r[5] <= add_split(term4_c0_r, pred_r.pc);
    frate_r[5]  <= frate4_r;
    freq_r[5]   <= order3_4 ? add_split(f2_4_r, frate4_r) : f2_4_r;
    hp_r[5]     <= hp4_r;
    hnew_r[5]   <= hnew_4;
    pl_r[5]     <= pl4_r;
    cl_r[5]     <= cl4_r;
    lost_r[5]   <= lost4_r;
    fw_r[5]     <= fw4_r;
    pl_cnt_r[5] <= pl_cnt4_r;
    cl_cnt_r[5] <= cl_cnt4_r;
    for (int s = 6; s <= 12; s++) begin
      frate_r[s]  <= frate_r[s-1];
      freq_r[s]   <= freq_r[s-1];
      hnew_r[s]   <= hnew_r[s-1];
      pl_r[s]     <= pl_r[s-1];
      cl_r[s]     <= cl_r[s-1];
      lost_r[s]   <= lost_r[s-1];
      fw_r[s]     <= fw_r[s-1];
      pl_cnt_r[s] <= pl_cnt_r[s-1];
      cl_cnt_r[s] <= cl_cnt_r[s-1];
    end
    for (int s = 6; s <= 11; s++) begin
      hp_r[s] <= hp_r[s-1];
    end
    // stage 5: carrier output
    oc6_r <= add_thirds(pred_r.carr && fw_r[5] ? freq_rb2_r : freq_r[5], term_c0_r[5]);
    // stage 6: rate, round half up
    rc_7_r <= (CARR_W + 1)'(($signed(oc6_r[INTEG_W-1:CARR_W-1]) + 34'sd1) >>> 1);
    // stage 7: clamp and aiding difference
    rc_r[8] <= rc_7_r > (CARR_W + 1)'(RATE_MAX) ? CARR_W'(32'h7FFF_FFFF) : CARR_W'(rc_7_r);
    dr8_r   <= DR_W'(rc_7_r > (CARR_W + 1)'(RATE_MAX) ? (CARR_W + 1)'(RATE_MAX) : rc_7_r)
        - DR_W'($signed(
        late1_r.rc0
    ));
    for (int s = 9; s <= 12; s++) begin
      rc_r[s] <= rc_r[s-1];
    end
    // stage 8: aiding products of four slices
    aid_lower9_r <= $signed({1'b0, dr8_r[LOW_SLICE_W-1:0]}) * aid_m_lower_r;
    aid_upper9_r <= $signed({1'b0, dr8_r[DISC_W-1:LOW_SLICE_W]}) * aid_m_upper_r;
    aid_mid9_r <= $signed({1'b0, dr8_r[TOP_LSB-1:DISC_W]}) * aid_m_mid_r;
    aid_top9_r <= $signed(dr8_r[DR_W-1:TOP_LSB]) * aid_m_top_r;
    // stage 9: aiding sum
    aid10_r <= (AID_W'(aid_top9_r) <<< TOP_LSB) + (AID_W'(aid_mid9_r) <<< DISC_W)
        + (AID_W'(aid_upper9_r) <<< LOW_SLICE_W) + AID_W'(aid_lower9_r);
    // stage 10: aiding shift
    aid11_r <= INTEG_W'(($signed({aid10_r, 32'h0})) >>> coef_r[K_A].s);
    // stage 11: code output
    op12_r <= pred_r.code ? pred_r.pp : add_thirds(hp_r[11], aid11_r);
  end

  // STAGE 12: CODE RATE, WRITE-BACK
  logic signed [CARR_W:0] rp_round;
  logic [CODE_RATE_W-1:0] rp_filt;
  late_t late_nxt;

  assign rp_round = (CARR_W + 1)'(($signed(op12_r[INTEG_W-1:CARR_W-1]) + 34'sd1) >>> 1);

  always_comb begin
    if (rp_round < 0) rp_filt = '0;
    else if (rp_round > (CARR_W + 1)'(CODE_RATE_MAX)) rp_filt = CODE_RATE_MAX;
    else rp_filt = CODE_RATE_W'(rp_round);

    late_nxt = late1_r;
    late_nxt.freq = freq_rb2_r;
    if (!fw_r[12]) begin
      late_nxt.freq  = freq_r[12];
      late_nxt.frate = frate_r[12];
      late_nxt.code  = pred_r.code ? pred_r.pp : hnew_r[12];
      if (pred_r.code) late_nxt.rc0 = rc_r[12];
    end
    late_nxt.residual = pred_r.carr;
    if (pred_r.carr) late_nxt.pred_last = pred_r.pc;
    late_nxt.pl_cnt    = pl_cnt_r[12];
    late_nxt.pl        = pl_r[12];
    late_nxt.cl_cnt    = cl_cnt_r[12];
    late_nxt.cl        = cl_r[12];
    late_nxt.freewheel = fw_r[12];
  end

  assign late_wr_en   = vld_r[FILT_LAT-1];
  assign late_wr_addr = tok_r.chan;
  assign late_wr_data = late_nxt;

  logic [CARR_W-1:0] carr_out_r;
  logic [CODE_RATE_W-1:0] code_out_r;
  logic pl_out_r;
  logic cl_out_r;
  logic fw_out_r;
  logic lost_out_r;

  always_ff @(posedge i_clk) begin
    carr_out_r <= fw_r[12] && !pred_r.carr ? tok_r.carr_rate : rc_r[12];
    code_out_r <= fw_r[12] && !pred_r.code ? tok_r.code_rate : rp_filt;
    pl_out_r   <= pl_r[12];
    cl_out_r   <= cl_r[12];
    fw_out_r   <= fw_r[12];
    lost_out_r <= lost_r[12];
  end

  assign o_vld       = vld_r[FILT_LAT];
  assign o_carr_rate = carr_out_r;
  assign o_code_rate = code_out_r;
  assign o_pl        = pl_out_r;
  assign o_cl        = cl_out_r;
  assign o_freewheel = fw_out_r;
  assign o_lost      = lost_out_r;

  // Only the rounded upper halves of the outputs are used
  logic unused_filt;
  assign unused_filt = ^{oc6_r[CARR_W-2:0], op12_r[CARR_W-2:0], tok_r, pred_r.pc_neg};

  // ASSERTIONS
`ifndef SYNTHESIS
  state_read_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pre_vld |=> i_vld && i_tok.chan == $past(
      i_pre_chan
  ));

  latency_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vld |-> ##FILT_LAT o_vld);

  // The held token and state need the filter empty when the next one enters.
  one_token :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vld |-> vld_r == '0);

  code_rate_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_vld && !o_freewheel |-> o_code_rate <= CODE_RATE_MAX);

  // The carrier prediction alone needs the code prediction too, and the residual flag written
  // back is the carrier mode of the dump.
  carrier_with_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vld && i_pred.carr |-> i_pred.code);

  residual_follows_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      late_wr_en |-> late_wr_data.residual == pred_r.carr);

  rebase_negation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_vld && i_pred.carr |-> i_pred.pc + i_pred.pc_neg == '0);
`endif

endmodule
