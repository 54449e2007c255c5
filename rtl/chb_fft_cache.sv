// Spectrum cache: eight code spectra with their tags, least recently used replacement.
module chb_fft_cache
  import chb_pkg::*;
  import chb_acq_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_clear,         // abort: a filling slot stays invalid
    input  cache_req_t                i_req,
    output cache_rsp_t                o_rsp,
    input  logic                      i_flush,
    output logic       [   SLOTS-1:0] o_valid,
    input  logic                      i_cram_wr_vld,
    input  logic       [ CRAM_AW-1:0] i_cram_wr_addr,
    input  logic                      i_fill_done,     // last bin of a code row written
    input  logic       [  SLOT_W-1:0] i_fill_slot,
    input  logic                      i_mem_en,
    input  logic                      i_mem_we,
    input  logic       [  SLOT_W-1:0] i_mem_slot,
    input  logic       [  FFT_AW-1:0] i_mem_addr,
    input  logic       [2*FFT_DW-1:0] i_mem_wdata,
    output logic       [2*FFT_DW-1:0] o_mem_rdata
);

  localparam int WORDS_W = CODE_INT_W - 4;  // ceil(L / 32) up to 4,096 chips
  localparam logic [SLOT_W-1:0] LRU_RANK = SLOT_W'(SLOTS - 1);

  acq_code_t [SLOTS-1:0]             tag_r;
  logic      [SLOTS-1:0]             valid_r;
  logic      [SLOTS-1:0]             filling_r;
  logic      [SLOTS-1:0][SLOT_W-1:0] rank_r;  // 0 most recently used

  // HOST WRITES INTO A MEMORY CODE
  logic      [SLOTS-1:0]             written;

  // The region's end comes from the tag alone, so the write address only meets two compares.
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_region
    logic [WORDS_W-1:0] words;
    logic [  CRAM_AW:0] region_end;
    logic               wraps;
    logic               from_base;
    logic               before_end;

    assign words = WORDS_W'((tag_r[slot].len + CODE_INT_W'(31)) >> 5);
    assign region_end = (CRAM_AW + 1)'(tag_r[slot].mem_base) + (CRAM_AW + 1)'(words);
    assign wraps = region_end[CRAM_AW];
    assign from_base = i_cram_wr_addr >= tag_r[slot].mem_base;
    assign before_end = i_cram_wr_addr < region_end[CRAM_AW-1:0];
    assign written[slot] = i_cram_wr_vld && tag_r[slot].mode && (valid_r[slot] || filling_r[slot])
        && (wraps ? from_base || before_end : from_base && before_end);
  end

  // LOOKUP
  logic [ SLOTS-1:0] match;
  logic              hit;
  logic [SLOT_W-1:0] hit_slot;
  logic [SLOT_W-1:0] lru_slot;
  logic [SLOT_W-1:0] chosen;
  logic              miss;

  always_comb begin
    hit_slot = '0;
    lru_slot = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      match[slot] = valid_r[slot] && !written[slot] && tag_r[slot] == i_req.code;
      if (match[slot]) begin
        hit_slot = SLOT_W'(slot);
      end
      if (rank_r[slot] == LRU_RANK) begin
        lru_slot = SLOT_W'(slot);
      end
    end
  end

  logic [SLOTS-1:0] at_lru;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      at_lru[slot] = rank_r[slot] == LRU_RANK;
    end
  end

  assign hit    = |match;
  assign chosen = hit ? hit_slot : lru_slot;
  assign miss   = i_req.vld && !hit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rsp <= '0;
    end else begin
      o_rsp.vld  <= i_req.vld;
      o_rsp.hit  <= hit;
      o_rsp.slot <= chosen;
    end
  end

  // RECENCY
  // The chosen slot and its rank are formed one-hot from the matches, which keeps the write
  // address compare off an encoder and decoder.
  logic [ SLOTS-1:0] chosen_hot;
  logic [SLOT_W-1:0] chosen_rank;

  always_comb begin
    chosen_rank = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      chosen_hot[slot] = hit ? match[slot] : at_lru[slot];
      chosen_rank = chosen_rank | (match[slot] ? rank_r[slot] : '0);
    end
    if (!hit) begin
      chosen_rank = LRU_RANK;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        rank_r[slot] <= SLOT_W'(SLOTS - 1 - slot);
      end
    end else if (i_req.vld) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (chosen_hot[slot]) begin
          rank_r[slot] <= '0;
        end else if (rank_r[slot] < chosen_rank) begin
          rank_r[slot] <= rank_r[slot] + 1'b1;
        end
      end
    end
  end

  // SLOT STATE
  // A flush, an abort or a write into the region cancels a fill, so the row's end validates
  // only a slot still filling. A miss in the same cycle as a flush reserves its slot afresh.
  logic [SLOTS-1:0] reserve;
  logic [SLOTS-1:0] filled;
  logic [SLOTS-1:0] valid_nxt;
  logic [SLOTS-1:0] filling_nxt;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      reserve[slot] = miss && at_lru[slot];
      filled[slot] = i_fill_done && i_fill_slot == SLOT_W'(slot) && filling_r[slot] && !i_clear;
      valid_nxt[slot] = (valid_r[slot] || filled[slot]) && !written[slot] && !i_flush
          && !reserve[slot];
      filling_nxt[slot] = (filling_r[slot] && !filled[slot] && !written[slot] && !i_flush
          && !i_clear) || reserve[slot];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r   <= '0;
      filling_r <= '0;
    end else begin
      valid_r   <= valid_nxt;
      filling_r <= filling_nxt;
    end
  end

  // A tag is meaningful only once its slot has been reserved, so tags need no reset.
  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (reserve[slot]) begin
        tag_r[slot] <= i_req.code;
      end
    end
  end

  assign o_valid = valid_r;

  // SPECTRUM MEMORY
  chb_ram_sp #(
      .DEPTH(SLOTS * FFT_MAX),
      .WIDTH(2 * FFT_DW)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (i_mem_en),
      .i_we   (i_mem_we),
      .i_addr ({i_mem_slot, i_mem_addr}),
      .i_wdata(i_mem_wdata),
      .o_rdata(o_mem_rdata)
  );

  // ASSERTIONS
  one_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req.vld |-> $onehot0(match));

  one_least_recent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(at_lru));

  valid_not_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (valid_r & filling_r) == '0);

  response_follows_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req.vld |=> o_rsp.vld);

endmodule
