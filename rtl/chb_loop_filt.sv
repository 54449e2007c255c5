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
    end
    term_err[K_C0] = i_e_phase;
    term_err[K_C1] = i_e_phase;
    term_err[K_C2] = i_e_phase;
    term_err[K_D0] = i_e_code;
    term_err[K_D1] = i_e_code;
  end

  token_t tok_r;
  late_t late1_r;
  logic signed [PROD_W-1:0] prod1_r[TERMS];
  logic signed [DISC_W-1:0] e_freq1_r;
  logic pl_pass1_r;
  logic cl_pass1_r;

  // The frequency error comes straight from the CORDIC output flop, so it is registered here and
  // its two products are formed a stage later. They are first needed at stage 3.
  always_ff @(posedge i_clk) begin
    if (i_vld) late1_r <= late_in;
    for (int k = 0; k < TERMS; k++) begin
      if (k != K_F0 && k != K_F1) prod1_r[k] <= PROD_W'(term_err[k]) * PROD_W'(i_coef[k].m);
    end
    e_freq1_r  <= i_e_freq;
    pl_pass1_r <= (i_e_phase < 0 ? 17'(-32'(i_e_phase)) : 17'(i_e_phase)) <= 17'(i_lock[15:0]);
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

  // The aiding multiplier takes its own copy of the gain, off the wide held coefficient register.
  logic signed [COEF_M_W-1:0] aid_m_r;

  always_ff @(posedge i_clk) begin
    aid_m_r <= coef_r[K_A].m;
  end

  // STAGE 1: TERMS, FREQUENCY PRODUCTS, LOCK COUNTERS
  integ_t term2_r[TERMS];
  logic signed [PROD_W-1:0] freq_prod2_r[K_F0:K_F1];
  logic pl2_r;
  logic cl2_r;
  logic [LOCK_W-1:0] pl_cnt2_r;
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

  logic [LOCK_W-1:0] pl_cnt_nxt;
  logic [LOCK_W-1:0] cl_cnt_nxt;
  assign pl_cnt_nxt = count_step(late1_r.pl_cnt, pl_pass1_r, i_lock[23:16]);
  assign cl_cnt_nxt = count_step(late1_r.cl_cnt, cl_pass1_r, i_lock[31:24]);

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < TERMS; k++) begin
      if (k != K_F0 && k != K_F1) term2_r[k] <= integ_t'({prod1_r[k], 32'h0}) >>> coef_r[k].s;
    end
    for (int k = K_F0; k <= K_F1; k++) begin
      freq_prod2_r[k] <= PROD_W'(e_freq1_r) * PROD_W'(coef_r[k].m);
    end
    pl_cnt2_r <= pl_cnt_nxt;
    cl_cnt2_r <= cl_cnt_nxt;
    pl2_r     <= flag_step(late1_r.pl, pl_cnt_nxt, i_lock[23:16]);
    cl2_r     <= flag_step(late1_r.cl, cl_cnt_nxt, i_lock[31:24]);
  end

  // STAGE 2: FIRST SUMS, LOCK LOSS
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
      if (k == K_F0 || k == K_F1) term3_r[k] <= integ_t'({freq_prod2_r[k], 32'h0}) >>> coef_r[k].s;
      else term3_r[k] <= term2_r[k];
    end
    a1_3_r    <= add_split(late1_r.frate, term2_r[K_C2]);
    f1_3_r    <= add_split(late1_r.freq, term2_r[K_C1]);
    h1_3_r    <= tok_r.cfg.code_order2 ? add_split(late1_r.code, term2_r[K_D1]) : late1_r.code;
    pl3_r     <= pl2_r;
    cl3_r     <= cl2_r;
    pl_cnt3_r <= pl_cnt2_r;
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
  logic signed [DR_W-DISC_W+COEF_M_W-1:0] aid_hi9_r;
  logic signed [DISC_W+COEF_M_W:0] aid_lo9_r;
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
    term_c0_r[5] <= term4_c0_r;
    frate_r[5]   <= frate4_r;
    freq_r[5]    <= order3_4 ? add_split(f2_4_r, frate4_r) : f2_4_r;
    hp_r[5]      <= hp4_r;
    hnew_r[5]    <= hnew_4;
    pl_r[5]      <= pl4_r;
    cl_r[5]      <= cl4_r;
    lost_r[5]    <= lost4_r;
    fw_r[5]      <= fw4_r;
    pl_cnt_r[5]  <= pl_cnt4_r;
    cl_cnt_r[5]  <= cl_cnt4_r;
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
    oc6_r <= add_split(freq_r[5], term_c0_r[5]);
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
    // stage 8: aiding products
    aid_lo9_r <= $signed({1'b0, dr8_r[DISC_W-1:0]}) * aid_m_r;
    aid_hi9_r <= $signed(dr8_r[DR_W-1:DISC_W]) * aid_m_r;
    // stage 9: aiding sum
    aid10_r <= (AID_W'(aid_hi9_r) <<< DISC_W) + AID_W'(aid_lo9_r);
    // stage 10: aiding shift
    aid11_r <= INTEG_W'(($signed({aid10_r, 32'h0})) >>> coef_r[K_A].s);
    // stage 11: code output
    op12_r <= add_split(hp_r[11], aid11_r);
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
    if (!fw_r[12]) begin
      late_nxt.freq  = freq_r[12];
      late_nxt.frate = frate_r[12];
      late_nxt.code  = hnew_r[12];
    end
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
    carr_out_r <= fw_r[12] ? tok_r.carr_rate : rc_r[12];
    code_out_r <= fw_r[12] ? tok_r.code_rate : rp_filt;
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
  assign unused_filt = ^{oc6_r[CARR_W-2:0], op12_r[CARR_W-2:0], tok_r};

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
`endif

endmodule
