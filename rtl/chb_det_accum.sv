// Non-coherent sum of the blocks of one row, in two single-port banks by bin parity.
module chb_det_accum
  import chb_acq_pkg::*;
  import chb_det_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_flush,
    input  cell_pos_t              i_pos,
    input  logic      [ POW_W-1:0] i_power,
    output cell_pos_t              o_pos,    // cells of the last block of a row
    output logic      [CELL_W-1:0] o_cell
);

  // Read at stage 0, write at stage 5: the bins of one cycle differ by five, so the read and the
  // write of a cycle always go to different banks within a frame, and across frames because the
  // power stage keeps the gaps between frames even.
  localparam int HIGH_W = CELL_W - SUM_LO_W;

  // STAGE 0: READ
  logic [1:0] rd_bank;
  logic [1:0] wr_bank;
  logic [1:0] bank_en;
  logic [BANK_AW-1:0] bank_addr[2];
  logic [CELL_W-1:0] bank_rdata[2];

  cell_pos_t pos5_r;
  logic [CELL_W-1:0] cell5_r;

  assign rd_bank = {2{i_pos.vld && !i_pos.tag.blk_first}} & (i_pos.bin[0] ? 2'b10 : 2'b01);
  assign wr_bank = {2{pos5_r.vld && !pos5_r.tag.blk_last}} & (pos5_r.bin[0] ? 2'b10 : 2'b01);
  assign bank_en = rd_bank | wr_bank;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    assign bank_addr[bank] = wr_bank[bank] ? pos5_r.bin[FFT_AW-1:1] : i_pos.bin[FFT_AW-1:1];

    chb_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(CELL_W)
    ) u_row (
        .i_clk  (i_clk),
        .i_en   (bank_en[bank]),
        .i_we   (wr_bank[bank]),
        .i_addr (bank_addr[bank]),
        .i_wdata(cell5_r),
        .o_rdata(bank_rdata[bank])
    );
  end

  // STAGE 1: RAM ACCESS
  cell_pos_t pos1_r;
  logic [POW_W-1:0] power1_r;

  always_ff @(posedge i_clk) begin
    pos1_r   <= i_pos;
    power1_r <= i_power;
    if (!i_rst_n || i_flush) pos1_r.vld <= 1'b0;
  end

  // STAGE 2: STORED SUM
  cell_pos_t pos2_r;
  logic [POW_W-1:0] power2_r;
  logic [CELL_W-1:0] stored2_r;

  always_ff @(posedge i_clk) begin
    pos2_r    <= pos1_r;
    power2_r  <= power1_r;
    stored2_r <= pos1_r.tag.blk_first ? '0 : bank_rdata[pos1_r.bin[0]];
    if (!i_rst_n || i_flush) pos2_r.vld <= 1'b0;
  end

  // STAGE 3 AND 4: SUM, LOWER HALF FIRST
  cell_pos_t pos3_r;
  cell_pos_t pos4_r;
  logic [SUM_LO_W:0] low3_r;
  logic [HIGH_W-1:0] stored_high3_r;
  logic [HIGH_W-1:0] power_high3_r;
  logic [CELL_W-1:0] cell4_r;

  always_ff @(posedge i_clk) begin
    pos3_r <= pos2_r;
    low3_r <= (SUM_LO_W + 1)'(stored2_r[SUM_LO_W-1:0]) + (SUM_LO_W + 1)'(power2_r[SUM_LO_W-1:0]);
    stored_high3_r <= stored2_r[CELL_W-1:SUM_LO_W];
    power_high3_r <= HIGH_W'(power2_r[POW_W-1:SUM_LO_W]);
    pos4_r <= pos3_r;
    cell4_r <= {stored_high3_r + power_high3_r + HIGH_W'(low3_r[SUM_LO_W]), low3_r[SUM_LO_W-1:0]};
    if (!i_rst_n || i_flush) begin
      pos3_r.vld <= 1'b0;
      pos4_r.vld <= 1'b0;
    end
  end

  // STAGE 5: WRITE BACK, OR OUT AT THE LAST BLOCK
  always_ff @(posedge i_clk) begin
    pos5_r  <= pos4_r;
    cell5_r <= cell4_r;
    if (!i_rst_n || i_flush) pos5_r.vld <= 1'b0;
  end

  always_comb begin
    o_pos     = pos5_r;
    o_pos.vld = pos5_r.vld && pos5_r.tag.blk_last;
    o_cell    = cell5_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  read_write_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rd_bank & wr_bank) == 2'b00);

  cell_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pos3_r.vld |-> (HIGH_W + 1)'(stored_high3_r) + (HIGH_W + 1)'(power_high3_r)
      + (HIGH_W + 1)'(low3_r[SUM_LO_W]) < (HIGH_W + 1)'(1) << HIGH_W);
`endif

endmodule
