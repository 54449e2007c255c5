// Four-phase request and acknowledge handshake that carries a bus to another clock domain.
module chb_sync_data #(
    parameter int WIDTH  = 32,
    parameter int STAGES = 2
) (
    input  logic             i_src_clk,
    input  logic             i_src_rst_n,
    input  logic             i_valid,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_busy,
    input  logic             i_dst_clk,
    input  logic             i_dst_rst_n,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data
);

  // Recovery from a reset of one side alone:
  // - Source reset. The request drops and the returned acknowledge restarts at one, so o_busy
  //   stays high until the destination has seen the request low and dropped its acknowledge.
  //   A transfer in flight is delivered or lost.
  // - Destination reset. A request still high is seen as new when the reset ends, so the last
  //   transfer is delivered once more and then acknowledged. Nothing is lost.
  // Either way the handshake is back at idle a few cycles after both sides are out of reset.

  logic             request_r;
  logic [WIDTH-1:0] data_r;
  logic             request_sync;
  logic             acknowledge_r;
  logic             acknowledge_sync;
  logic             accept;
  logic             valid_r;
  logic [WIDTH-1:0] data_out_r;

  // SOURCE
  assign o_busy = request_r || acknowledge_sync;
  assign accept = i_valid && !o_busy;

  always_ff @(posedge i_src_clk) begin
    if (!i_src_rst_n) begin
      request_r <= 1'b0;
    end else if (accept) begin
      request_r <= 1'b1;
    end else if (acknowledge_sync) begin
      request_r <= 1'b0;
    end
  end

  // The bus is held from accept to the acknowledge, so the destination samples it stable.
  always_ff @(posedge i_src_clk) begin
    if (accept) begin
      data_r <= i_data;
    end
  end

  chb_sync_bit #(
      .STAGES     (STAGES),
      .RESET_VALUE(1'b1)
  ) u_sync_acknowledge (
      .i_clk  (i_src_clk),
      .i_rst_n(i_src_rst_n),
      .i_d    (acknowledge_r),
      .o_q    (acknowledge_sync)
  );

  // DESTINATION
  chb_sync_bit #(
      .STAGES     (STAGES),
      .RESET_VALUE(1'b0)
  ) u_sync_request (
      .i_clk  (i_dst_clk),
      .i_rst_n(i_dst_rst_n),
      .i_d    (request_r),
      .o_q    (request_sync)
  );

  always_ff @(posedge i_dst_clk) begin
    if (!i_dst_rst_n) begin
      acknowledge_r <= 1'b0;
      valid_r       <= 1'b0;
    end else begin
      acknowledge_r <= request_sync;
      valid_r       <= request_sync && !acknowledge_r;
    end
  end

  always_ff @(posedge i_dst_clk) begin
    if (request_sync && !acknowledge_r) begin
      data_out_r <= data_r;
    end
  end

  assign o_valid = valid_r;
  assign o_data  = data_out_r;

  // ASSERTIONS
  src_data_held :
  assert property (@(posedge i_src_clk) disable iff (!i_src_rst_n) request_r |=> $stable(data_r));

  src_request_until_acknowledge :
  assert property (@(posedge i_src_clk) disable iff (!i_src_rst_n)
      request_r && !acknowledge_sync |=> request_r);

  dst_valid_single :
  assert property (@(posedge i_dst_clk) disable iff (!i_dst_rst_n) o_valid |=> !o_valid);

endmodule
