// Vectoring CORDIC for the Costas and FLL discriminators, one iteration per stage.
module chb_loop_cordic
  import chb_loop_pkg::*;
  import chb_loop_rom_pkg::*;
#(
    parameter int IN_W = 33
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_vld,
    input  logic                     i_four,   // 1: four-quadrant, 0: two-quadrant
    input  logic signed [  IN_W-1:0] i_x,
    input  logic signed [  IN_W-1:0] i_y,
    output logic                     o_vld,
    output logic signed [DISC_W-1:0] o_angle,  // 2^-16 cycle
    output logic                     o_clip
);

  localparam int STEPS = 16;
  localparam int NORM_W = 17;  // [-2^16, 2^16)
  localparam int XY_W = 20;
  localparam int Z_W = 22;
  localparam int B_W = $clog2(IN_W + 1);
  localparam logic signed [Z_W-1:0] QUARTER = Z_W'(1 << 18);

  // STAGE 0: SIGNIFICANT BITS
  logic signed [IN_W-1:0] x0_r;
  logic signed [IN_W-1:0] y0_r;
  logic [B_W-1:0] b0_r;
  logic vld0_r;
  logic four0_r;
  logic zero0_r;
  logic [IN_W-2:0] magnitude_bits;
  logic [B_W-1:0] b0;

  assign magnitude_bits = (i_x[IN_W-2:0] ^ {(IN_W - 1) {i_x[IN_W-1]}})
      | (i_y[IN_W-2:0] ^ {(IN_W - 1) {i_y[IN_W-1]}});

  always_comb begin
    b0 = '0;
    for (int i = 0; i < IN_W - 1; i++) begin
      if (magnitude_bits[i]) b0 = B_W'(i + 1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vld0_r <= 1'b0;
    end else begin
      vld0_r <= i_vld;
    end
  end

  always_ff @(posedge i_clk) begin
    x0_r    <= i_x;
    y0_r    <= i_y;
    b0_r    <= b0;
    four0_r <= i_four;
    zero0_r <= i_x == '0 && i_y == '0;
  end

  // STAGE 1: NORMALIZE
  logic signed [NORM_W-1:0] x1_r;
  logic signed [NORM_W-1:0] y1_r;
  logic vld1_r;
  logic four1_r;
  logic zero1_r;
  logic signed [NORM_W-1:0] x_up;
  logic signed [NORM_W-1:0] y_up;
  logic signed [NORM_W-1:0] x_down;
  logic signed [NORM_W-1:0] y_down;

  // Only the chosen direction is meaningful, and both fit the normalized width.
  always_comb begin
    x_up   = NORM_W'(x0_r <<< (NORM_W - 1 - 32'(b0_r)));
    y_up   = NORM_W'(y0_r <<< (NORM_W - 1 - 32'(b0_r)));
    x_down = NORM_W'(x0_r >>> (32'(b0_r) - (NORM_W - 1)));
    y_down = NORM_W'(y0_r >>> (32'(b0_r) - (NORM_W - 1)));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vld1_r <= 1'b0;
    end else begin
      vld1_r <= vld0_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (32'(b0_r) <= NORM_W - 1) begin
      x1_r <= x_up;
      y1_r <= y_up;
    end else begin
      x1_r <= x_down;
      y1_r <= y_down;
    end
    four1_r <= four0_r;
    zero1_r <= zero0_r;
  end

  // STAGE 2: PRE-ROTATION
  logic signed [XY_W-1:0] x_r[STEPS+1];
  logic signed [XY_W-1:0] y_r[STEPS+1];
  logic signed [Z_W-1:0] z_r[STEPS+1];
  logic [STEPS:0] vld_r;
  logic [STEPS:0] zero_r;
  logic signed [XY_W-1:0] x1;
  logic signed [XY_W-1:0] y1;

  assign x1 = XY_W'(x1_r);
  assign y1 = XY_W'(y1_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vld_r[0] <= 1'b0;
    end else begin
      vld_r[0] <= vld1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    zero_r[0] <= zero1_r;
    if (x1 < 0 && !four1_r) begin
      x_r[0] <= -x1;
      y_r[0] <= -y1;
      z_r[0] <= '0;
    end else if (x1 < 0 && y1 >= 0) begin
      x_r[0] <= y1;
      y_r[0] <= -x1;
      z_r[0] <= QUARTER;
    end else if (x1 < 0) begin
      x_r[0] <= -y1;
      y_r[0] <= x1;
      z_r[0] <= -QUARTER;
    end else begin
      x_r[0] <= x1;
      y_r[0] <= y1;
      z_r[0] <= '0;
    end
  end

  // ITERATIONS
  for (genvar i = 0; i < STEPS; i++) begin : g_step
    localparam logic signed [Z_W-1:0] ANGLE = Z_W'(CORDIC_ANGLE[i]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        vld_r[i+1] <= 1'b0;
      end else begin
        vld_r[i+1] <= vld_r[i];
      end
    end

    always_ff @(posedge i_clk) begin
      zero_r[i+1] <= zero_r[i];
      if (y_r[i] >= 0) begin
        x_r[i+1] <= x_r[i] + (y_r[i] >>> i);
        y_r[i+1] <= y_r[i] - (x_r[i] >>> i);
        z_r[i+1] <= z_r[i] + ANGLE;
      end else begin
        x_r[i+1] <= x_r[i] - (y_r[i] >>> i);
        y_r[i+1] <= y_r[i] + (x_r[i] >>> i);
        z_r[i+1] <= z_r[i] - ANGLE;
      end
    end
  end

  // OUTPUT
  logic signed [Z_W-1:0] rounded;
  logic vld_out_r;
  logic signed [DISC_W-1:0] angle_r;
  logic clip_r;

  assign rounded = (z_r[STEPS] + Z_W'(8)) >>> 4;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vld_out_r <= 1'b0;
    end else begin
      vld_out_r <= vld_r[STEPS];
    end
  end

  always_ff @(posedge i_clk) begin
    clip_r <= 1'b0;
    if (zero_r[STEPS]) begin
      angle_r <= '0;
    end else if (rounded > Z_W'(32767)) begin
      angle_r <= 16'sh7FFF;
      clip_r  <= 1'b1;
    end else if (rounded < -Z_W'(32768)) begin
      angle_r <= -16'sh8000;
      clip_r  <= 1'b1;
    end else begin
      angle_r <= DISC_W'(rounded);
    end
  end

  assign o_vld   = vld_out_r;
  assign o_angle = angle_r;
  assign o_clip  = clip_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  latency_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vld |-> ##CORDIC_LAT o_vld);

  // The larger magnitude fills the normalized range.
  normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      vld1_r && !zero1_r |-> x1_r[NORM_W-1] != x1_r[NORM_W-2] || y1_r[NORM_W-1] != y1_r[NORM_W-2]);
`endif

endmodule
