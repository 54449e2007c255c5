// Tap stage: picks the five replica chips and the noise chip of every lane from a block's window.
module chb_code_taps
  import chb_pkg::*;
(
    input  logic                                  i_clk,
    input  logic       [    LANES-1:0][OFS_W-1:0] i_ofs,
    input  logic       [SPACING_W-1:0]            i_spacing,
    input  logic                                  i_boc_en,
    input  logic       [WIN_CHIPS-1:0]            i_win,
    input  logic       [WIN_CHIPS-1:0]            i_noise_win,
    output code_taps_t                            o_taps
);

  localparam int PHASE_W = OFS_W + 2;  // signed tap phase
  localparam int INDEX_W = $clog2(WIN_CHIPS);
  localparam int SEL_W = INDEX_W + 1;  // chip index and half-chip bit
  localparam int CODE_TAPS = NUM_TAPS - 1;

  // TAP PHASES
  logic [LANES-1:0][CODE_TAPS-1:0][SEL_W-1:0] sel;
  logic [LANES-1:0][CODE_TAPS-1:0][SEL_W-1:0] sel_r;
  logic [LANES-1:0][INDEX_W-1:0] noise_sel_r;
  logic [WIN_CHIPS-1:0] win_r;
  logic [WIN_CHIPS-1:0] noise_win_r;
  logic boc_en_r;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int tap = 0; tap < CODE_TAPS; tap++) begin
        // verilator lint_off UNUSEDSIGNAL
        // Only the chip index and the half-chip bit of a tap phase reach the replica.
        logic signed [PHASE_W-1:0] phase;
        // verilator lint_on UNUSEDSIGNAL
        phase = $signed({2'b00, i_ofs[lane]}) +
            PHASE_W'($signed(tap - 2) * $signed({1'b0, i_spacing}));
        sel[lane][tap] = phase[TAP_FRAC_W-1+:SEL_W];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    sel_r    <= sel;
    win_r    <= i_win;
    noise_win_r <= i_noise_win;
    boc_en_r <= i_boc_en;
    for (int lane = 0; lane < LANES; lane++) begin
      noise_sel_r[lane] <= i_ofs[lane][TAP_FRAC_W+:INDEX_W];
    end
  end

  // CHIP SELECT
  code_taps_t taps_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int tap = 0; tap < CODE_TAPS; tap++) begin
        taps_r[lane][tap] <= win_r[sel_r[lane][tap][SEL_W-1:1]] ^ (boc_en_r && sel_r[lane][tap][0]);
      end
      taps_r[lane][TAP_N] <= noise_win_r[noise_sel_r[lane]];
    end
  end

  always_ff @(posedge i_clk) begin
    o_taps <= taps_r;
  end

endmodule
