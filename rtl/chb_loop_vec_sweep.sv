// Vector sweep: forms the 64 rows of a set from the geometry table and the shadow state.
module chb_loop_vec_sweep
  import chb_pkg::*;
  import chb_loop_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_start,
    input  vec_set_t                  i_set,
    input  vec_state_t                i_state,  // shadow
    input  gen_t       [NUM_CHAN-1:0] i_gen,    // latched at the commit
    input  logic       [NUM_CHAN-1:0] i_wide,
    input  logic                      i_abort,
    output logic                      o_busy,
    output logic                      o_done,   // last row written

    // Host access to the geometry table, writes held while a sweep runs
    input  logic                      i_geom_vld,
    input  logic                      i_geom_we,
    input  logic        [GEOM_AW-1:0] i_geom_addr,
    input  logic        [       31:0] i_geom_wdata,
    output logic                      o_geom_done,
    output logic        [       31:0] o_geom_rdata,
    // Coefficient A of a row
    output logic                      o_coef_rd,
    output chan_t                     o_coef_chan,
    input  logic                      i_coef_gnt,
    input  logic                      i_coef_vld,
    input  coef_t                     i_coef,
    output vec_row_wr_t               o_row_wr
);

  // Row r is read and multiplied in frame r and finished in frame r + 1, so the sweep runs
  // NUM_CHAN + 1 frames. Phases of a frame:
  //   0 to 3    gains read, A requested
  //   2 to 13   the twelve products of this row issued
  //   12 to 15  base rates and slopes read
  //   1 to 13   the previous row's sums, code products, shifts and clamps, row written at 13
  localparam int FRAMES = NUM_CHAN + 1;
  localparam int FRAME_W = $clog2(FRAMES + 1);
  localparam int PH_W = $clog2(VEC_FRAME);
  localparam int PH_PROD = 2;  // first product of a row
  localparam int PH_BASE = 12;  // first base word read
  localparam int PH_WRITE = 13;
  localparam int SUM_W = MUL_P_W;  // exact sum of the four slope products
  localparam int WIDE_W = 80;  // x * mA
  localparam logic [PH_W-1:0] PH_BC = PH_W'(PH_BASE);
  localparam logic [PH_W-1:0] PH_SC = PH_W'(PH_BASE + 1);
  localparam logic [PH_W-1:0] PH_BP = PH_W'(PH_BASE + 2);
  localparam logic [PH_W-1:0] PH_SP = PH_W'(PH_BASE + 3);

  // SEQUENCE
  logic running_r;
  logic [FRAME_W-1:0] frame_r;
  logic [PH_W-1:0] ph_r;
  vec_set_t set_r;
  logic front;  // frame_r is a row
  logic back;  // frame_r - 1 is a row
  chan_t front_row;
  chan_t back_row;
  logic last_write;

  assign front      = running_r && frame_r < FRAME_W'(NUM_CHAN);
  assign back       = running_r && frame_r != '0;
  assign front_row  = chan_t'(frame_r);
  assign back_row   = chan_t'(frame_r - 1'b1);
  assign last_write = back && frame_r == FRAME_W'(NUM_CHAN) && ph_r == PH_W'(PH_WRITE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      frame_r   <= '0;
      ph_r      <= '0;
      set_r     <= '0;
    end else if (i_abort) begin
      running_r <= 1'b0;
    end else if (i_start) begin
      running_r <= 1'b1;
      frame_r   <= '0;
      ph_r      <= '0;
      set_r     <= i_set;
    end else if (running_r) begin
      ph_r <= ph_r + 1'b1;
      if (ph_r == PH_W'(VEC_FRAME - 1)) frame_r <= frame_r + 1'b1;
      if (last_write) running_r <= 1'b0;
    end
  end

  assign o_busy = running_r;
  assign o_done = last_write && !i_abort;

  // GEOMETRY TABLE
  // The sweep reads eight words of a frame and the host is served in the other eight. A host
  // write waits for the end of the sweep, so a set is exactly the table at its commit.
  logic sweep_rd;
  logic [2:0] sweep_word;
  logic host_pend_r;
  logic host_we_r;
  logic [GEOM_AW-1:0] host_addr_r;
  logic [31:0] host_wdata_r;
  logic host_go;
  logic host_done_r;
  logic geom_en;
  logic [GEOM_AW-1:0] geom_addr;
  logic [31:0] geom_rdata;

  always_comb begin
    sweep_rd   = front && (ph_r < PH_W'(GEOM_WORDS - GEOM_G0) || ph_r >= PH_W'(PH_BASE));
    sweep_word = '0;
    unique case (ph_r)
      PH_BC:   sweep_word = 3'(GEOM_BC);
      PH_SC:   sweep_word = 3'(GEOM_SC);
      PH_BP:   sweep_word = 3'(GEOM_BP);
      PH_SP:   sweep_word = 3'(GEOM_SP);
      default: sweep_word = 3'(GEOM_G0) + ph_r[2:0];
    endcase
  end

  assign host_go   = host_pend_r && !sweep_rd && !(host_we_r && running_r);
  assign geom_en   = sweep_rd || host_go;
  assign geom_addr = sweep_rd ? {front_row, sweep_word} : host_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_pend_r <= 1'b0;
      host_done_r <= 1'b0;
    end else begin
      if (i_geom_vld) host_pend_r <= 1'b1;
      else if (host_go) host_pend_r <= 1'b0;
      host_done_r <= host_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_geom_vld) begin
      host_we_r    <= i_geom_we;
      host_addr_r  <= i_geom_addr;
      host_wdata_r <= i_geom_wdata;
    end
  end

  chb_ram_sp #(
      .DEPTH(NUM_CHAN * GEOM_WORDS),
      .WIDTH(32)
  ) u_geom (
      .i_clk  (i_clk),
      .i_en   (geom_en),
      .i_we   (!sweep_rd && host_we_r),
      .i_addr (geom_addr),
      .i_wdata(host_wdata_r),
      .o_rdata(geom_rdata)
  );

  assign o_geom_done  = host_done_r;
  assign o_geom_rdata = geom_rdata;

  // GEOMETRY WORDS
  // Each word lives less than a frame before the next row's word replaces it.
  geom_word_t gain_r[VEC_TERMS];
  geom_word_t bc_r;
  geom_word_t sc_r;
  geom_word_t bp_r;
  geom_word_t sp_r;
  logic [PH_W-1:0] ph1_r;
  logic rd1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rd1_r <= 1'b0;
    else rd1_r <= sweep_rd;
  end

  always_ff @(posedge i_clk) begin
    ph1_r <= ph_r;
    if (rd1_r) begin
      unique case (ph1_r)
        PH_BC:   bc_r <= geom_rdata;
        PH_SC:   sc_r <= geom_rdata;
        PH_BP:   bp_r <= geom_rdata;
        PH_SP:   sp_r <= geom_rdata;
        default: gain_r[ph1_r[1:0]] <= geom_rdata;
      endcase
    end
  end

  // COEFFICIENT A
  // Requested at the start of the row's frame and moved at its end to the register that the
  // code products and shifts of the next frame use.
  logic  coef_pend_r;
  coef_t coef_next_r;
  coef_t coef_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coef_pend_r <= 1'b0;
    end else begin
      if (front && ph_r == '0) coef_pend_r <= 1'b1;
      else if (i_coef_gnt || !running_r) coef_pend_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_coef_vld) coef_next_r <= i_coef;
    if (running_r && ph_r == PH_W'(VEC_FRAME - 1)) coef_r <= coef_next_r;
  end

  assign o_coef_rd   = coef_pend_r;
  assign o_coef_chan = front_row;

  // GAIN PRODUCTS
  // Phase PH_PROD + 3i + k issues G_i times V_i, Q_i or W_i for k = 0, 1, 2, so each of the three
  // sums takes a product every third cycle.
  logic [3:0] prod_index;
  logic [1:0] prod_term;
  logic [1:0] prod_kind;
  logic prod_vld;
  geom_word_t prod_b;
  logic gain_out_vld;
  logic signed [MUL_P_W-1:0] gain_p;

  // Term and kind of each product, a constant table in place of a division by three
  function automatic logic [3:0] product_of(input logic [3:0] index);
    logic [1:0] term;
    logic [1:0] kind;
    term = '0;
    kind = '0;
    for (int j = 0; j < 3 * VEC_TERMS; j++) begin
      if (index == 4'(j)) begin
        term = 2'(j / 3);
        kind = 2'(j % 3);
      end
    end
    return {term, kind};
  endfunction

  assign prod_index = 4'(ph_r - PH_W'(PH_PROD));
  assign prod_vld = front && ph_r >= PH_W'(PH_PROD) && prod_index < 4'(3 * VEC_TERMS);
  assign {prod_term, prod_kind} = product_of(prod_index);

  always_comb begin
    unique case (prod_kind)
      2'd0: prod_b = i_state.rate[prod_term];
      2'd1: prod_b = i_state.code[prod_term];
      default: prod_b = i_state.slope[prod_term];
    endcase
  end

  chb_loop_vec_mul u_gain_mul (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_vld  (prod_vld),
      .i_a    (MUL_W'(gain_r[prod_term])),
      .i_b    (MUL_W'(prod_b)),
      .o_vld  (gain_out_vld),
      .o_p    (gain_p)
  );

  // SUMS
  // The product of phase p arrives at p + MUL_LAT. Its kind and term travel beside it.
  logic [1:0] kind_r[MUL_LAT];
  logic first_r[MUL_LAT];
  integ_t rate_sum_r;  // dC
  integ_t code_sum_r;  // dQ
  logic signed [SUM_W-1:0] slope_sum_r;  // sum of G_i W_i, exact

  function automatic logic [SUM_W-1:0] add_wide(input logic [SUM_W-1:0] a,
                                                input logic [SUM_W-1:0] b);
    localparam int LOW_W = SUM_W / 2;
    logic [LOW_W:0] low;
    logic [SUM_W-LOW_W-1:0] high0;
    logic [SUM_W-LOW_W-1:0] high1;
    low   = {1'b0, a[LOW_W-1:0]} + {1'b0, b[LOW_W-1:0]};
    high0 = a[SUM_W-1:LOW_W] + b[SUM_W-1:LOW_W];
    high1 = a[SUM_W-1:LOW_W] + b[SUM_W-1:LOW_W] + 1'b1;
    return {low[LOW_W] ? high1 : high0, low[LOW_W-1:0]};
  endfunction

  always_ff @(posedge i_clk) begin
    kind_r[0]  <= prod_kind;
    first_r[0] <= prod_term == '0;
    for (int s = 1; s < MUL_LAT; s++) begin
      kind_r[s]  <= kind_r[s-1];
      first_r[s] <= first_r[s-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (gain_out_vld) begin
      unique case (kind_r[MUL_LAT-1])
        2'd0:
        rate_sum_r <= first_r[MUL_LAT-1] ? integ_t'(gain_p) : add_thirds(
            rate_sum_r, integ_t'(gain_p)
        );
        2'd1:
        code_sum_r <= first_r[MUL_LAT-1] ? integ_t'(gain_p) : add_thirds(
            code_sum_r, integ_t'(gain_p)
        );
        default: slope_sum_r <= first_r[MUL_LAT-1] ? gain_p : add_wide(slope_sum_r, gain_p);
      endcase
    end
  end

  // ROW OF THE PREVIOUS FRAME
  // Phases of frame r + 1 for row r, with the register written at the end of each phase.
  localparam int PH_R0C = 1;
  localparam int PH_X = 2;
  localparam int PH_DA = 3;
  localparam int PH_R1C = 4;
  localparam int PH_CODE = 3;  // x low, x high, dA times mA
  localparam int PH_WIDE = PH_CODE + MUL_LAT + 1;
  localparam int PH_K = PH_WIDE + 1;
  localparam int PH_R0P = PH_K + 1;
  localparam int PH_R1P = PH_R0P + 1;

  logic wide;
  integ_t r0c_r;
  integ_t x_r;
  logic signed [31:0] da_r;
  logic signed [31:0] r1c_r;

  assign wide = i_wide[back_row];

  function automatic logic signed [63:0] grow32(input logic signed [31:0] value);
    return 64'(value);
  endfunction

  always_ff @(posedge i_clk) begin
    if (back && ph_r == PH_W'(PH_R0C)) r0c_r <= {bc_r + rate_sum_r[63:32], rate_sum_r[31:0]};
    if (back && ph_r == PH_W'(PH_X)) x_r <= add_split(rate_sum_r, code_sum_r);
    if (back && ph_r == PH_W'(PH_DA)) begin
      da_r <= clamp32(64'(wide ? slope_sum_r >>> 33 : slope_sum_r >>> 32), SUM_W - 32);
    end
    if (back && ph_r == PH_W'(PH_R1C)) r1c_r <= clamp32(grow32(sc_r) + grow32(da_r), 33);
  end

  // Code products: x times mA in two halves of x, then dA times mA
  logic code_vld;
  logic [1:0] code_step;
  logic signed [MUL_W-1:0] code_a;
  logic code_out_vld;
  logic signed [MUL_P_W-1:0] code_p;

  assign code_step = 2'(ph_r - PH_W'(PH_CODE));
  assign code_vld  = back && ph_r >= PH_W'(PH_CODE) && ph_r < PH_W'(PH_CODE + 3);

  always_comb begin
    unique case (code_step)
      2'd0: code_a = $signed({1'b0, x_r[31:0]});
      2'd1: code_a = MUL_W'($signed(x_r[63:32]));
      default: code_a = MUL_W'(da_r);
    endcase
  end

  chb_loop_vec_mul u_code_mul (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_vld  (code_vld),
      .i_a    (code_a),
      .i_b    (MUL_W'(coef_r.m)),
      .o_vld  (code_out_vld),
      .o_p    (code_p)
  );

  // The high half of x is worth 2^32, so its product is added above the low 32 bits of the
  // low half's product.
  logic signed [MUL_P_W-1:0] x_low_p_r;
  logic signed [WIDE_W-1:0] xm_r;
  logic signed [63:0] k_r;
  logic signed [47:0] dam_r;
  integ_t r0p_r;
  logic signed [48:0] r1p_sum_r;
  logic signed [31:0] r1p_r;
  logic [47:0] xm_high;

  assign xm_high = 48'(code_p) + 48'(x_low_p_r >>> 32);

  always_ff @(posedge i_clk) begin
    if (back && ph_r == PH_W'(PH_WIDE - 1)) x_low_p_r <= code_p;
    if (back && ph_r == PH_W'(PH_WIDE)) xm_r <= {xm_high, x_low_p_r[31:0]};
    if (back && ph_r == PH_W'(PH_K)) begin
      k_r   <= 64'(xm_r >>> coef_r.s);
      dam_r <= 48'(code_p) >>> coef_r.s;
    end
    if (back && ph_r == PH_W'(PH_R0P)) begin
      r0p_r     <= {bp_r + k_r[63:32], k_r[31:0]};
      r1p_sum_r <= 49'(sp_r) + 49'(dam_r);
    end
    if (back && ph_r == PH_W'(PH_R1P)) r1p_r <= clamp32(64'(r1p_sum_r), 49);
  end

  // ROW WRITE
  always_comb begin
    o_row_wr.vld     = back && ph_r == PH_W'(PH_WRITE) && !i_abort;
    o_row_wr.set     = set_r;
    o_row_wr.chan    = back_row;
    o_row_wr.row.gen = i_gen[back_row];
    o_row_wr.row.r1p = r1p_r;
    o_row_wr.row.r0p = r0p_r;
    o_row_wr.row.r1c = r1c_r;
    o_row_wr.row.r0c = r0c_r;
  end

  logic unused_sweep;
  assign unused_sweep = code_out_vld;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The sweep writes the shadow state of its commit: nothing changes the shadow, the latched
  // generations or the set while it runs, and the rows go out in channel order, once each.
  logic [FRAME_W-1:0] rows_written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) rows_written_r <= '0;
    else if (o_row_wr.vld) rows_written_r <= rows_written_r + 1'b1;
  end

  shadow_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) running_r && $past(
      running_r
  ) |-> $stable(
      i_state
  ) && $stable(
      i_gen
  ) && $stable(
      i_wide
  ) && $stable(
      set_r
  ));

  rows_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_row_wr.vld |-> FRAME_W'(o_row_wr.chan) == rows_written_r);

  every_row_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      last_write && !i_abort |-> rows_written_r == FRAME_W'(NUM_CHAN - 1));

  no_start_while_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !running_r);

  // A cannot be late: the fetch holds the port for at most eight cycles and a host read for one.
  coef_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      running_r && ph_r == PH_W'(VEC_FRAME - 1) |-> !coef_pend_r);

  products_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gain_out_vld == $past(
      prod_vld, MUL_LAT
  ));

  host_write_after_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      geom_en && !sweep_rd && host_we_r |-> !running_r);
`endif

endmodule
