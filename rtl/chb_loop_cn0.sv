// C/N0 estimate in 2^-8 dB-Hz from the prompt and noise power averages.
module chb_loop_cn0
  import chb_pkg::*;
  import chb_loop_pkg::*;
  import chb_loop_rom_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_vld,
    input  logic [    AVG_W-1:0] i_avg_p,
    input  logic [    AVG_W-1:0] i_avg_n,
    input  logic [INT_LEN_W-1:0] i_int_len,
    input  logic [         15:0] i_ofs,
    output logic                 o_vld,
    output logic [    CN0_W-1:0] o_cn0
);

  localparam int E_W = $clog2(AVG_W);
  localparam int LG_W = E_W + 8;
  localparam int L_W = LG_W + 2;
  localparam int DB_PER_LOG2 = 771;  // round(2560 log10 2)
  localparam int PROD_W = L_W + 11;

  function automatic logic [E_W-1:0] leading_one(input logic [AVG_W-1:0] value);
    leading_one = '0;
    for (int i = 0; i < AVG_W; i++) begin
      if (value[i]) leading_one = E_W'(i);
    end
  endfunction

  logic [CN0_LAT-1:0] vld_r;
  logic [CN0_LAT-1:0] pos_r;
  logic [15:0] ofs_r[CN0_LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) vld_r <= '0;
    else vld_r <= {vld_r[CN0_LAT-2:0], i_vld};
  end

  always_ff @(posedge i_clk) begin
    pos_r[0] <= i_avg_p > i_avg_n && i_avg_n != '0;
    ofs_r[0] <= i_ofs;
    for (int s = 1; s < CN0_LAT; s++) begin
      pos_r[s] <= pos_r[s-1];
      ofs_r[s] <= ofs_r[s-1];
    end
  end

  // STAGE 0: SIGNAL POWER
  logic [AVG_W-1:0] value0_r[3];

  always_ff @(posedge i_clk) begin
    value0_r[0] <= i_avg_p - i_avg_n;
    value0_r[1] <= i_avg_n;
    value0_r[2] <= i_int_len == '0 ? AVG_W'(1) : AVG_W'(i_int_len);
  end

  // STAGE 1: LEADING ONES
  logic [AVG_W-1:0] value1_r[3];
  logic [  E_W-1:0] exp1_r  [3];

  always_ff @(posedge i_clk) begin
    for (int v = 0; v < 3; v++) begin
      value1_r[v] <= value0_r[v];
      exp1_r[v]   <= leading_one(value0_r[v]);
    end
  end

  // STAGE 2: MANTISSAS
  logic [7:0] frac2_r[3];
  logic [E_W-1:0] exp2_r[3];

  always_ff @(posedge i_clk) begin
    for (int v = 0; v < 3; v++) begin
      frac2_r[v] <= 8'((value1_r[v] << (AVG_W - 1 - 32'(exp1_r[v]))) >> (AVG_W - 9));
      exp2_r[v]  <= exp1_r[v];
    end
  end

  // STAGE 3: LOG2 IN 2^-8
  logic [LG_W-1:0] lg3_r[3];

  always_ff @(posedge i_clk) begin
    for (int v = 0; v < 3; v++) begin
      lg3_r[v] <= {exp2_r[v], 8'h00} + LG_W'(LOG2_FRAC[frac2_r[v]]);
    end
  end

  // STAGE 4: RATIO OVER THE INTEGRATION
  logic signed [L_W-1:0] ratio4_r;

  always_ff @(posedge i_clk) begin
    ratio4_r <= $signed(L_W'(lg3_r[0])) - $signed(L_W'(lg3_r[1])) - $signed(L_W'(lg3_r[2]));
  end

  // STAGE 5: DECIBELS
  logic signed [PROD_W-1:0] db5_r;

  always_ff @(posedge i_clk) begin
    db5_r <= PROD_W'(ratio4_r) * PROD_W'(DB_PER_LOG2);
  end

  // STAGE 6: OFFSET
  logic signed [PROD_W-1:0] cn0_6_r;

  always_ff @(posedge i_clk) begin
    cn0_6_r <= (db5_r >>> 8) + $signed(PROD_W'({1'b0, ofs_r[5]}));
  end

  // STAGE 7: CLAMP
  logic [CN0_W-1:0] cn0_r;

  always_ff @(posedge i_clk) begin
    if (!pos_r[6] || cn0_6_r < 0) begin
      cn0_r <= '0;
    end else if (cn0_6_r > PROD_W'(65535)) begin
      cn0_r <= '1;
    end else begin
      cn0_r <= CN0_W'(cn0_6_r);
    end
  end

  assign o_vld = vld_r[CN0_LAT-1];
  assign o_cn0 = cn0_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  latency_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vld |-> ##CN0_LAT o_vld);
`endif

endmodule
