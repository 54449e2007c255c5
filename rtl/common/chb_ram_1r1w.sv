// Two-port RAM with one write and one read port on one clock, in flops or ASAP7 register files.
module chb_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64,
    parameter bit CHECK_COLLISION = 1'b1,
    localparam int ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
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
  localparam int NUM_KINDS = 3;
  localparam int KIND_DEPTH[NUM_KINDS] = '{32, 64, 128};
  localparam int KIND_WIDTH[NUM_KINDS] = '{46, 64, 64};
  localparam int KIND_AREA[NUM_KINDS] = '{210, 396, 465};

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

    logic [       ROW_W-1:0] wr_row;
    logic [       ROW_W-1:0] rd_row;
    logic [       ROW_W-1:0] read_row_r;
    logic [ TILE_ADDR_W-1:0] wr_tile_addr;
    logic [ TILE_ADDR_W-1:0] rd_tile_addr;
    logic [PADDED_WIDTH-1:0] wr_data_padded;
    logic [PADDED_WIDTH-1:0] rd_data_row    [1 << ROW_W];

    if (ROWS > 1) begin : g_rows
      assign wr_row = i_wr_addr[ADDR_W-1:TILE_ADDR_W];
      assign rd_row = i_rd_addr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
    end

    assign wr_tile_addr   = TILE_ADDR_W'(i_wr_addr);
    assign rd_tile_addr   = TILE_ADDR_W'(i_rd_addr);
    assign wr_data_padded = PADDED_WIDTH'(i_wr_data);

    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      logic wr_select;
      logic rd_select;
      assign wr_select = i_wr_en && wr_row == ROW_W'(row_index);
      assign rd_select = i_rd_en && rd_row == ROW_W'(row_index);

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [TILE_WIDTH-1:0] wr_data;
        logic [TILE_WIDTH-1:0] rd_data;

        assign wr_data = wr_data_padded[column*TILE_WIDTH+:TILE_WIDTH];
        assign rd_data_row[row_index][column*TILE_WIDTH+:TILE_WIDTH] = rd_data;

        case (KIND)
          0: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (i_clk),
                .wen_in   (wr_select),
                .waddr_in (wr_tile_addr),
                .wdata_in (wr_data),
                .wmask_in ({TILE_WIDTH{1'b1}}),
                .rclk     (i_clk),
                .ren_in   (rd_select),
                .raddr_in (rd_tile_addr),
                .rdata_out(rd_data)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (i_clk),
                .wen_in   (wr_select),
                .waddr_in (wr_tile_addr),
                .wdata_in (wr_data),
                .wmask_in ({TILE_WIDTH{1'b1}}),
                .rclk     (i_clk),
                .ren_in   (rd_select),
                .raddr_in (rd_tile_addr),
                .rdata_out(rd_data)
            );
          end
          default:
          begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (i_clk),
                .wen_in   (wr_select),
                .waddr_in (wr_tile_addr),
                .wdata_in (wr_data),
                .wmask_in ({TILE_WIDTH{1'b1}}),
                .rclk     (i_clk),
                .ren_in   (rd_select),
                .raddr_in (rd_tile_addr),
                .rdata_out(rd_data)
            );
          end
        endcase
      end
    end

    for (genvar row_index = ROWS; row_index < 1 << ROW_W; row_index++) begin : g_no_row
      assign rd_data_row[row_index] = '0;
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        read_row_r <= rd_row;
      end
    end

    assign o_rd_data = rd_data_row[read_row_r][WIDTH-1:0];
  end else begin : g_array
    logic [WIDTH-1:0] mem_r     [DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem_r[i_wr_addr] <= i_wr_data;
      end
      if (i_rd_en) begin
        rd_data_r <= mem_r[i_rd_addr];
      end
    end

    assign o_rd_data = rd_data_r;
  end

  // ASSERTIONS
  if (DEPTH < 1 << ADDR_W) begin : g_range_check
    // The checks sit under an if, so an unknown enable before reset passes as it would in an
    // implication, which the formal reader does not take.
    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        write_address_in_range : assert (i_wr_addr <= ADDR_W'(DEPTH - 1));
      end
      if (i_rd_en) begin
        read_address_in_range : assert (i_rd_addr <= ADDR_W'(DEPTH - 1));
      end
    end
  end

  // A read of the address written in the same cycle returns the old word. Callers that see this
  // warning must not use that word.
  if (CHECK_COLLISION) begin : g_collision_check
    read_write_collision :
    assert property (@(posedge i_clk) !(i_wr_en && i_rd_en && i_wr_addr == i_rd_addr))
    else $warning("read and write of address %0d in one cycle return the old word", i_rd_addr);
  end

endmodule
