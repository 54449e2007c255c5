// Sample ring of one stream in single-port banks interleaved by word address.
module chb_buf_ring
  import chb_pkg::*;
#(
    parameter  int BANK_W   = $clog2(RING_BANKS),
    parameter  int ROW_W    = RING_AW - BANK_W,
    parameter  int WR_WORDS = 1,                   // words a write puts in adjacent banks
    localparam int BANKS    = 1 << BANK_W
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,      // assertions only
    input  logic                      i_corr_en,
    input  logic       [  BANK_W-1:0] i_corr_bank,
    input  logic       [   ROW_W-1:0] i_corr_row,
    input  logic                      i_acq_en,
    input  logic       [  BANK_W-1:0] i_acq_bank,
    input  logic       [   ROW_W-1:0] i_acq_row,
    input  logic                      i_wr_en,
    input  logic       [  BANK_W-1:0] i_wr_bank,    // bank of the first word
    input  logic       [   ROW_W-1:0] i_wr_row,
    input  ring_word_t [WR_WORDS-1:0] i_wr_data,
    output ring_word_t                o_corr_data,
    output ring_word_t                o_acq_data
);

  localparam logic [BANK_W-1:0] WR_ALIGN = BANK_W'(WR_WORDS - 1);  // bank bits a write leaves 0

  ring_word_t              bank_rdata  [BANKS];
  logic       [ BANKS-1:0] corr_hit;
  logic       [ BANKS-1:0] acq_hit;
  logic       [ BANKS-1:0] wr_hit;
  logic       [BANK_W-1:0] corr_bank_r;
  logic       [BANK_W-1:0] acq_bank_r;

  // BANKS
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic [ROW_W-1:0] addr;

    assign corr_hit[bank] = i_corr_en && i_corr_bank == BANK_W'(bank);
    assign acq_hit[bank]  = i_acq_en && i_acq_bank == BANK_W'(bank);
    assign wr_hit[bank]   = i_wr_en && i_wr_bank == BANK_W'(bank - bank % WR_WORDS);

    always_comb begin
      if (wr_hit[bank]) begin
        addr = i_wr_row;
      end else if (corr_hit[bank]) begin
        addr = i_corr_row;
      end else begin
        addr = i_acq_row;
      end
    end

    chb_ram_sp #(
        .DEPTH(1 << ROW_W),
        .WIDTH(WORD_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (corr_hit[bank] || acq_hit[bank] || wr_hit[bank]),
        .i_we   (wr_hit[bank]),
        .i_addr (addr),
        .i_wdata(i_wr_data[bank%WR_WORDS]),
        .o_rdata(bank_rdata[bank])
    );
  end

  // READ SELECT
  // The bank numbers are kept only to pick the answer, so they need no reset.
  always_ff @(posedge i_clk) begin
    if (i_corr_en) begin
      corr_bank_r <= i_corr_bank;
    end
    if (i_acq_en) begin
      acq_bank_r <= i_acq_bank;
    end
  end

  assign o_corr_data = bank_rdata[corr_bank_r];
  assign o_acq_data  = bank_rdata[acq_bank_r];

  // ASSERTIONS
  // The arbiter in front gives every bank at most one access per cycle, so the write never
  // displaces a read and the two readers never share an address.
`ifndef SYNTHESIS
  one_access_per_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (corr_hit & wr_hit) == '0 && (acq_hit & wr_hit) == '0 && (corr_hit & acq_hit) == '0);

  corr_answer_from_its_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_corr_en |=> corr_bank_r == $past(i_corr_bank));

  acq_answer_from_its_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acq_en |=> acq_bank_r == $past(i_acq_bank));

  request_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !$isunknown({i_corr_en, i_acq_en, i_wr_en})
      && (!i_corr_en || !$isunknown({i_corr_bank, i_corr_row}))
      && (!i_acq_en || !$isunknown({i_acq_bank, i_acq_row}))
      && (!i_wr_en || !$isunknown({i_wr_bank, i_wr_row})));

  write_bank_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_en |-> (i_wr_bank & WR_ALIGN) == '0);
`endif

endmodule
