// Free-running delay line of a transform stage, in flops or in two single-port RAM banks.
module chb_fft_delay #(
    parameter int DEPTH = 2048,
    parameter int WIDTH = 40
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_run,    // off only once every entry holds an empty point
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_data
);

  localparam int RAM_MIN_DEPTH = 32;

  if (DEPTH < RAM_MIN_DEPTH) begin : g_flops
    logic [WIDTH-1:0] line_r       [DEPTH];
    logic             unused_rst_n;

    assign unused_rst_n = i_rst_n;

    always_ff @(posedge i_clk) begin
      if (i_run) begin
        line_r[0] <= i_data;
        for (int index = 1; index < DEPTH; index++) begin
          line_r[index] <= line_r[index-1];
        end
      end
    end

    assign o_data = line_r[DEPTH-1];
  end else begin : g_banks
    localparam int COUNT_W = $clog2(DEPTH);
    localparam int BANK_DEPTH = DEPTH / 2;
    localparam int BANK_AW = COUNT_W - 1;

    // Entry n sits in bank n[0] at address n >> 1. Each cycle writes entry count_r and reads
    // entry count_r + 1, which is in the other bank and is due one cycle later. The banks rest
    // in reset, where the count is not yet known.
    logic [COUNT_W-1:0] count_r;
    logic [COUNT_W-1:0] next;
    logic               read_bank_r;
    logic [  WIDTH-1:0] rdata       [2];

    assign next = count_r + 1'b1;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        count_r     <= '0;
        read_bank_r <= 1'b0;
      end else begin
        count_r     <= next;
        read_bank_r <= next[0];
      end
    end

    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      logic               write;
      logic [BANK_AW-1:0] addr;

      assign write = count_r[0] == 1'(bank);
      assign addr  = write ? count_r[COUNT_W-1:1] : next[COUNT_W-1:1];

      chb_ram_sp #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(WIDTH)
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   (i_rst_n && i_run),
          .i_we   (write),
          .i_addr (addr),
          .i_wdata(i_data),
          .o_rdata(rdata[bank])
      );
    end

    assign o_data = rdata[read_bank_r];

    // ASSERTIONS
    banks_apart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) g_bank[0].write != g_bank[1].write);
  end

endmodule
