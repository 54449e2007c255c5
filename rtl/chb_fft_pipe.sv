// Streaming radix-2 transform of 1,024 to 4,096 points, forward or inverse, one point a cycle.
module chb_fft_pipe
  import chb_acq_pkg::*;
  import chb_fft_pkg::*;
#(
    parameter bit FORWARD = 1'b1
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_clear,
    input  logic      i_run,
    input  fft_beat_t i_pt,
    output fft_beat_t o_pt
);

  // STAGES
  // Forward: butterfly, then rotation of its output. Inverse: rotation of the input, then
  // butterfly. A stage of one point per half never rotates and has no rotator.
  fft_beat_t stage_in[FFT_STAGES+1];

  assign stage_in[0] = i_pt;

  for (genvar stage = 0; stage < FFT_STAGES; stage++) begin : g_stage
    localparam bit HAS_ROT = stage_half(FORWARD, stage) > 1;

    if (FORWARD) begin : g_forward
      fft_beat_t butterfly_out;
      fft_wide_t rotated;

      chb_fft_bf #(
          .STAGE  (stage),
          .FORWARD(FORWARD)
      ) u_bf (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_clear(i_clear),
          .i_run  (i_run),
          .i_pt   (widen(stage_in[stage])),
          .o_pt   (butterfly_out)
      );

      if (HAS_ROT) begin : g_rot
        chb_fft_rot #(
            .STAGE  (stage),
            .FORWARD(FORWARD)
        ) u_rot (
            .i_clk  (i_clk),
            .i_rst_n(i_rst_n),
            .i_clear(i_clear),
            .i_pt   (butterfly_out),
            .o_pt   (rotated)
        );
      end else begin : g_no_rot
        assign rotated = widen(butterfly_out);
      end

      assign stage_in[stage+1] = narrow(rotated);
    end else begin : g_inverse
      fft_wide_t rotated;

      if (HAS_ROT) begin : g_rot
        chb_fft_rot #(
            .STAGE  (stage),
            .FORWARD(FORWARD)
        ) u_rot (
            .i_clk  (i_clk),
            .i_rst_n(i_rst_n),
            .i_clear(i_clear),
            .i_pt   (stage_in[stage]),
            .o_pt   (rotated)
        );
      end else begin : g_no_rot
        assign rotated = widen(stage_in[stage]);
      end

      chb_fft_bf #(
          .STAGE  (stage),
          .FORWARD(FORWARD)
      ) u_bf (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_clear(i_clear),
          .i_run  (i_run),
          .i_pt   (rotated),
          .o_pt   (stage_in[stage+1])
      );
    end
  end

  assign o_pt = stage_in[FFT_STAGES];

  // ASSERTIONS
  legal_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_pt.vld |-> i_pt.size <= FFT_SIZE_W'(2));

endmodule
