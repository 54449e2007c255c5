// Toggle synchronizer that carries single-cycle pulses to another clock domain.
module chb_sync_pulse #(
    parameter int STAGES = 2
) (
    input  logic i_src_clk,
    input  logic i_src_rst_n,
    input  logic i_pulse,
    output logic o_busy,
    input  logic i_dst_clk,
    input  logic i_dst_rst_n,
    output logic o_pulse
);

  // A reset of one side alone can leave the source toggle and the destination level unequal,
  // and the difference is delivered as one extra pulse once both sides run. Users that cannot
  // take that pulse reset both sides together.

  logic toggle_r;
  logic toggle_sync;
  logic level_r;
  logic level_sync;
  logic pulse_r;

  // SOURCE
  always_ff @(posedge i_src_clk) begin
    if (!i_src_rst_n) begin
      toggle_r <= 1'b0;
    end else if (i_pulse && !o_busy) begin
      toggle_r <= !toggle_r;
    end
  end

  // The returned level starts at one so that o_busy stays high through a source reset.
  chb_sync_bit #(
      .STAGES     (STAGES),
      .RESET_VALUE(1'b1)
  ) u_sync_level (
      .i_clk  (i_src_clk),
      .i_rst_n(i_src_rst_n),
      .i_d    (level_r),
      .o_q    (level_sync)
  );

  assign o_busy = toggle_r != level_sync;

  // DESTINATION
  chb_sync_bit #(
      .STAGES     (STAGES),
      .RESET_VALUE(1'b0)
  ) u_sync_toggle (
      .i_clk  (i_dst_clk),
      .i_rst_n(i_dst_rst_n),
      .i_d    (toggle_r),
      .o_q    (toggle_sync)
  );

  always_ff @(posedge i_dst_clk) begin
    if (!i_dst_rst_n) begin
      level_r <= 1'b0;
      pulse_r <= 1'b0;
    end else begin
      level_r <= toggle_sync;
      pulse_r <= toggle_sync != level_r;
    end
  end

  assign o_pulse = pulse_r;

  // ASSERTIONS
  src_pulse_while_busy :
  assert property (@(posedge i_src_clk) disable iff (!i_src_rst_n) i_pulse |-> !o_busy)
  else $error("pulse while the previous one is still in flight");

  dst_pulse_single :
  assert property (@(posedge i_dst_clk) disable iff (!i_dst_rst_n) o_pulse |=> !o_pulse);

endmodule
