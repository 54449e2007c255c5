// Behavioural model shared by the single-port ASAP7 SRAM macros.
module chb_model_fakeram #(
    parameter  int WORDS  = 256,
    parameter  int BITS   = 32,
    localparam int ADDR_W = $clog2(WORDS)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [  BITS-1:0] wd_in,
    output logic [  BITS-1:0] rd_out
);

  // A write or an idle cycle leaves rd_out unchanged. An unknown control spoils the output and,
  // where a write may have happened, the whole array.

  logic [BITS-1:0] mem[WORDS];

  always @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && $isunknown({we_in, addr_in}))) begin
      rd_out <= 'x;
      if (we_in !== 1'b0) begin
        for (int word = 0; word < WORDS; word++) begin
          mem[word] <= 'x;
        end
      end
    end else if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
