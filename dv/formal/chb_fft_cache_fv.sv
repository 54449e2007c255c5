// Formal wrapper of the spectrum cache against a model of its slots, tags and recency order.
module chb_fft_cache_fv
  import chb_pkg::*;
  import chb_acq_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_req_try,
    input logic [       1:0] i_code_sel,
    input logic              i_clear,
    input logic              i_flush,
    input logic              i_cram_wr_vld,
    input logic [       2:0] i_cram_wr_sel,
    input logic              i_fill_try,
    input logic [SLOT_W-1:0] i_fill_slot
);

  localparam int WORDS_W = CODE_INT_W - 4;
  localparam logic [SLOT_W-1:0] LRU_RANK = SLOT_W'(SLOTS - 1);

  // RESET
  // The first two cycles are a reset, and later resets are free.
  logic [1:0] reset_edges_r = '0;
  logic       rst_n;

  always_ff @(posedge i_clk) reset_edges_r <= {reset_edges_r[0], 1'b1};

  assign rst_n = reset_edges_r[1] && i_rst_n;

  // CODES
  // Two Gold codes that differ in one LFSR field and two memory codes, one of which wraps
  // around the end of the code RAM. Few codes and addresses keep the check small for the solver.
  acq_code_t code;

  always_comb begin
    code          = '0;
    code.mode     = i_code_sel[0];
    code.len      = i_code_sel[1] ? CODE_INT_W'(1023) : CODE_INT_W'(64);
    code.mem_base = i_code_sel[1] ? CRAM_AW'(8180) : CRAM_AW'(40);
    code.fb1      = LFSR_W'(i_code_sel);
  end

  // CODE RAM WRITES
  // Each address is one word inside or outside an edge of a memory code's region. The second
  // region wraps from word 8,191 to word 0.
  localparam logic [7:0][CRAM_AW-1:0] CRAM_ADDRS = {
    CRAM_AW'(20),
    CRAM_AW'(19),
    CRAM_AW'(8180),
    CRAM_AW'(8179),
    CRAM_AW'(42),
    CRAM_AW'(41),
    CRAM_AW'(40),
    CRAM_AW'(39)
  };

  logic [CRAM_AW-1:0] cram_wr_addr;

  assign cram_wr_addr = CRAM_ADDRS[i_cram_wr_sel];

  // MODEL STATE
  acq_code_t               tag_r        [SLOTS];
  logic       [ SLOTS-1:0] valid_r;
  logic       [ SLOTS-1:0] filling_r;
  logic       [SLOT_W-1:0] rank_r       [SLOTS];  // 0 most recently used

  // STIMULUS
  // One search runs at a time and looks its code up at its start, so a lookup waits until no
  // fill is pending. The row's end names the slot it was given, and a late row end after an
  // abort or a flush may name any slot.
  cache_req_t              req;
  logic                    fill_done;
  logic       [SLOT_W-1:0] fill_slot;
  logic       [SLOT_W-1:0] filling_slot;

  always_comb begin
    filling_slot = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (filling_r[slot]) begin
        filling_slot = SLOT_W'(slot);
      end
    end
  end

  assign req.vld   = rst_n && i_req_try && filling_r == '0;
  assign req.code  = code;
  assign fill_done = i_fill_try;
  assign fill_slot = filling_r != '0 ? filling_slot : i_fill_slot;

  // UNIT
  cache_rsp_t                            rsp;
  logic       [   SLOTS-1:0]             valid;
  logic       [2*FFT_DW-1:0]             mem_rdata;

  acq_code_t  [   SLOTS-1:0]             unit_tag;
  logic       [   SLOTS-1:0][SLOT_W-1:0] unit_rank;
  logic       [   SLOTS-1:0]             unit_filling;

`ifdef CHB_FV_EXPOSED
  // The proof script brings the slot state out, for the invariants that make the proof
  // inductive.
  chb_fft_cache u_cache (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_clear       (i_clear),
      .i_req         (req),
      .o_rsp         (rsp),
      .i_flush       (i_flush),
      .o_valid       (valid),
      .i_cram_wr_vld (i_cram_wr_vld),
      .i_cram_wr_addr(cram_wr_addr),
      .i_fill_done   (fill_done),
      .i_fill_slot   (fill_slot),
      .i_mem_en      (1'b0),
      .i_mem_we      (1'b0),
      .i_mem_slot    ('0),
      .i_mem_addr    ('0),
      .i_mem_wdata   ('0),
      .o_mem_rdata   (mem_rdata),
      .tag_r         (unit_tag),
      .rank_r        (unit_rank),
      .filling_r     (unit_filling)
  );
`else
  chb_fft_cache u_cache (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_clear       (i_clear),
      .i_req         (req),
      .o_rsp         (rsp),
      .i_flush       (i_flush),
      .o_valid       (valid),
      .i_cram_wr_vld (i_cram_wr_vld),
      .i_cram_wr_addr(cram_wr_addr),
      .i_fill_done   (fill_done),
      .i_fill_slot   (fill_slot),
      .i_mem_en      (1'b0),
      .i_mem_we      (1'b0),
      .i_mem_slot    ('0),
      .i_mem_addr    ('0),
      .i_mem_wdata   ('0),
      .o_mem_rdata   (mem_rdata)
  );

  assign unit_tag     = u_cache.tag_r;
  assign unit_rank    = u_cache.rank_r;
  assign unit_filling = u_cache.filling_r;
`endif

  // MODEL LOOKUP
  logic [ SLOTS-1:0] written;
  logic [ SLOTS-1:0] match;
  logic              hit;
  logic [SLOT_W-1:0] chosen;

  always_comb begin
    hit    = 1'b0;
    chosen = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      written[slot] = i_cram_wr_vld && tag_r[slot].mode && (valid_r[slot] || filling_r[slot])
          && cram_wr_addr - tag_r[slot].mem_base
          < CRAM_AW'(WORDS_W'((tag_r[slot].len + CODE_INT_W'(31)) >> 5));
      match[slot] = valid_r[slot] && !written[slot] && tag_r[slot] == req.code;
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (rank_r[slot] == LRU_RANK) begin
        chosen = SLOT_W'(slot);
      end
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (match[slot]) begin
        hit    = 1'b1;
        chosen = SLOT_W'(slot);
      end
    end
  end

  // MODEL UPDATE
  logic [SLOTS-1:0] reserve;
  logic [SLOTS-1:0] filled;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      reserve[slot] = req.vld && !hit && chosen == SLOT_W'(slot);
      filled[slot]  = fill_done && fill_slot == SLOT_W'(slot) && filling_r[slot] && !i_clear;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      valid_r   <= '0;
      filling_r <= '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        rank_r[slot] <= SLOT_W'(SLOTS - 1 - slot);
      end
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        valid_r[slot] <= (valid_r[slot] || filled[slot]) && !written[slot] && !i_flush
            && !reserve[slot];
        filling_r[slot] <= filling_r[slot] && !filled[slot] && !written[slot] && !i_flush
            && !i_clear || reserve[slot];
        if (req.vld && SLOT_W'(slot) == chosen) begin
          rank_r[slot] <= '0;
        end else if (req.vld && rank_r[slot] < rank_r[chosen]) begin
          rank_r[slot] <= rank_r[slot] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (reserve[slot]) begin
        tag_r[slot] <= req.code;
      end
    end
  end

  // REACH
  // A slot reserved a second time, a hit and an invalidation by a code write show the depth of
  // the bounded check.
  logic [SLOTS-1:0] reserved_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      reserved_r <= '0;
    end else begin
      reserved_r <= reserved_r | reserve;
    end
  end

  // EXPECTED RESPONSE
  logic              exp_vld_r;
  logic              exp_hit_r;
  logic [SLOT_W-1:0] exp_slot_r;
  logic [ SLOTS-1:0] filling_at_req_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      exp_vld_r <= 1'b0;
    end else begin
      exp_vld_r <= req.vld;
    end
    exp_hit_r        <= hit;
    exp_slot_r       <= chosen;
    filling_at_req_r <= filling_r;
  end

  // ASSERTIONS
  response_exact :
  assert property (@(posedge i_clk) !rst_n || rsp.vld == exp_vld_r
      && (!exp_vld_r || rsp.hit == exp_hit_r && rsp.slot == exp_slot_r));

  valid_exact :
  assert property (@(posedge i_clk) !rst_n || valid == valid_r);

  filling_never_valid :
  assert property (@(posedge i_clk) !rst_n || (valid & filling_r) == '0);

  filling_never_hit :
  assert property (@(posedge i_clk) !(rst_n && rsp.vld && rsp.hit) || !filling_at_req_r[rsp.slot]);

  // INVARIANTS
  // The unit's ranks, fills and the tags of its live slots equal the model's, the model's ranks
  // are a permutation, live slots hold different codes and at most one slot fills.
  logic [SLOTS-1:0] rank_equal;
  logic [SLOTS-1:0] tag_equal;
  logic             ranks_distinct;
  logic             tags_distinct;

  always_comb begin
    ranks_distinct = 1'b1;
    tags_distinct  = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      rank_equal[slot] = unit_rank[slot] == rank_r[slot];
      tag_equal[slot]  = !(valid_r[slot] || filling_r[slot]) || unit_tag[slot] == tag_r[slot];
      for (int other = slot + 1; other < SLOTS; other++) begin
        if (rank_r[slot] == rank_r[other]) begin
          ranks_distinct = 1'b0;
        end
        if ((valid_r[slot] || filling_r[slot]) && (valid_r[other] || filling_r[other])
            && tag_r[slot] == tag_r[other]) begin
          tags_distinct = 1'b0;
        end
      end
    end
  end

  state_exact :
  assert property (@(posedge i_clk) !rst_n
      || rank_equal == '1 && tag_equal == '1 && unit_filling == filling_r);

  ranks_permuted :
  assert property (@(posedge i_clk) !rst_n || ranks_distinct);

  live_tags_distinct :
  assert property (@(posedge i_clk) !rst_n || tags_distinct);

  one_fill :
  assert property (@(posedge i_clk) !rst_n || (filling_r & (filling_r - 1'b1)) == '0);

  // COVER
  slot_reserved_again :
  cover property (@(posedge i_clk) rst_n && (reserved_r & reserve) != '0);

  lookup_hit :
  cover property (@(posedge i_clk) rst_n && rsp.vld && rsp.hit);

  valid_slot_written :
  cover property (@(posedge i_clk) rst_n && (written & valid_r) != '0);

endmodule
