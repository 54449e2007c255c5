// Single-port RAM with a one-cycle read, held in flops or tiled from the ASAP7 macros.
module chb_ram_sp #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // Arrays of up to 4,096 bits stay in flops.
`ifdef CHB_ASAP7_MACROS
  localparam bit USE_MACROS = DEPTH * WIDTH > 4096;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  // MACRO CHOICE
  // Kinds in the order of the case below. The area is the LEF footprint with the 2 um placement
  // halo on every side, in um^2, and the kind with the least total area wins.
  localparam int NUM_KINDS = 8;
  localparam int KIND_DEPTH[NUM_KINDS] = '{64, 128, 256, 256, 2048, 256, 256, 512};
  localparam int KIND_WIDTH[NUM_KINDS] = '{256, 64, 32, 256, 39, 64, 128, 8};
  localparam int KIND_AREA[NUM_KINDS] = '{1892, 530, 569, 3278, 4151, 953, 1823, 376};

  function automatic int ceil_div(input int numerator, input int denominator);
    return (numerator + denominator - 1) / denominator;
  endfunction

  function automatic int choose_kind();
    int best_kind = 0;
    int best_area = 0;
    for (int kind = 0; kind < NUM_KINDS; kind++) begin
      int area = ceil_div(
          DEPTH, KIND_DEPTH[kind]
      ) * ceil_div(
          WIDTH, KIND_WIDTH[kind]
      ) * KIND_AREA[kind];
      if (kind == 0 || area < best_area) begin
        best_kind = kind;
        best_area = area;
      end
    end
    return best_kind;
  endfunction

  if (USE_MACROS) begin : g_macro
    localparam int KIND = choose_kind();
    localparam int TILE_DEPTH = KIND_DEPTH[KIND];
    localparam int TILE_WIDTH = KIND_WIDTH[KIND];
    localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int ROWS = ceil_div(DEPTH, TILE_DEPTH);
    localparam int COLUMNS = ceil_div(WIDTH, TILE_WIDTH);
    localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int PADDED_WIDTH = COLUMNS * TILE_WIDTH;

    logic [       ROW_W-1:0] row;
    logic [       ROW_W-1:0] read_row_r;
    logic [ TILE_ADDR_W-1:0] tile_addr;
    logic [PADDED_WIDTH-1:0] wdata_padded;
    logic [PADDED_WIDTH-1:0] rdata_row    [1 << ROW_W];

    if (ROWS > 1) begin : g_rows
      assign row = i_addr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign row = '0;
    end

    assign tile_addr    = TILE_ADDR_W'(i_addr);
    assign wdata_padded = PADDED_WIDTH'(i_wdata);

    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      logic select;
      assign select = i_en && row == ROW_W'(row_index);

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [TILE_WIDTH-1:0] wdata;
        logic [TILE_WIDTH-1:0] rdata;

        assign wdata = wdata_padded[column*TILE_WIDTH+:TILE_WIDTH];
        assign rdata_row[row_index][column*TILE_WIDTH+:TILE_WIDTH] = rdata;

        case (KIND)
          0: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (i_clk),
                .ce_in  (select),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          1: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (i_clk),
                .ce_in  (select),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          2: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (i_clk),
                .ce_in  (select),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          3: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (i_clk),
                .ce_in  (select),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          4: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (i_clk),
                .ce_in  (select),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          5: begin : g_256x64
            fakeram_256x64 u_macro (
                .clk    (i_clk),
                .ce_in  (select),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          6: begin : g_256x128
            fakeram_256x128 u_macro (
                .clk    (i_clk),
                .ce_in  (select),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          default:
          begin : g_512x8
            fakeram_512x8 u_macro (
                .clk    (i_clk),
                .ce_in  (select),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
        endcase
      end
    end

    for (genvar row_index = ROWS; row_index < 1 << ROW_W; row_index++) begin : g_no_row
      assign rdata_row[row_index] = '0;
    end

    // The macros hold rd_out through writes and idle cycles, so only the row select is kept.
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        read_row_r <= row;
      end
    end

    assign o_rdata = rdata_row[read_row_r][WIDTH-1:0];
  end else begin : g_array
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
      if (i_en && !i_we) begin
        rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;
  end

  // ASSERTIONS
  if (DEPTH < 1 << ADDR_W) begin : g_range_check
    address_in_range :
    assert property (@(posedge i_clk) i_en |-> i_addr <= ADDR_W'(DEPTH - 1));
  end

  // A read at an unknown address only returns x, so only writes need a known address. This also
  // keeps the check quiet before the callers' reset, where their enables are often x-optimistic.
  write_known :
  assert property (@(posedge i_clk) i_en |-> !$isunknown(i_we) && (!i_we || !$isunknown(i_addr)));

endmodule
