// Prime engine: builds a channel's code context at the chip three behind its start phase.
module chb_code_prime
  import chb_pkg::*;
  import chb_code_pkg::*;
#(
    parameter int QUEUE_DEPTH = PRIME_QUEUE_DEPTH
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_prime_vld,
    input  prime_t                  i_prime,
    output logic                    o_prime_ready,
    // configuration read
    output chan_t                   o_cfg_chan,
    input  code_cfg_t               i_cfg,
    // code RAM
    output logic                    o_ram_vld,
    output logic      [CRAM_AW-1:0] o_ram_addr,
    input  logic                    i_ram_gnt,
    input  logic                    i_ram_rvld,
    input  logic      [       31:0] i_ram_rdata,
    // context write
    output logic                    o_wr_vld,
    output chan_t                   o_wr_chan,
    output code_ctx_t               o_wr_ctx,
    input  logic                    i_wr_gnt,
    output chan_evt_t               o_done
);

  typedef enum logic [2:0] {
    P_IDLE,
    P_CFG,
    P_SKIP,
    P_FLAGS,
    P_RUN,
    P_WRITE
  } prime_state_e;

  typedef enum logic [1:0] {
    RD_SEC_CUR,
    RD_SEC_NXT,
    RD_MEM
  } read_kind_e;

  // QUEUE
  localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1);

  prime_t               head;
  logic                 head_vld;
  logic                 pop;
  logic   [COUNT_W-1:0] queued;

  chb_fifo #(
      .WIDTH($bits(prime_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_prime_vld),
      .o_ready(o_prime_ready),
      .i_data (i_prime),
      .o_valid(head_vld),
      .i_ready(pop),
      .o_data (head),
      .o_count(queued)
  );

  // STATE
  prime_state_e                   state_r;
  chan_t                          chan_r;
  code_cfg_t                      cfg_r;
  code_ctx_t                      ctx_r;
  logic         [ CODE_INT_W-1:0] skip_r;  // Gold chips still to step over
  logic         [            4:0] first_bit_r;  // chips of the first memory word before the window
  logic                           first_word_r;
  logic                           sec_cur_vld_r;
  logic         [            2:0] gen_cnt_r;
  logic                           rd_pend_r;  // request waits for the port
  logic                           rd_busy_r;  // granted, data next cycle
  logic         [    CRAM_AW-1:0] rd_addr_r;
  read_kind_e                     rd_kind_r;
  logic         [CHUNK_LEN_W-1:0] rd_len_r;

  // START POINT
  logic                           wraps;
  logic         [ CODE_INT_W-1:0] anchor;
  logic         [      SEC_W-1:0] anchor_sec;
  code_ctx_t                      ctx_init;

  assign pop = state_r == P_IDLE && head_vld;
  assign wraps = head.code_int < CODE_INT_W'(WIN_ANCHOR);
  assign anchor = wraps ? head.code_int + head.code_len - CODE_INT_W'(WIN_ANCHOR) :
      head.code_int - CODE_INT_W'(WIN_ANCHOR);
  assign anchor_sec = !wraps ? head.sec_idx :
      head.sec_idx == '0 ? head.sec_len_m1 : head.sec_idx - 1'b1;

  always_comb begin
    ctx_init = '0;
    ctx_init.noise = NOISE_SEED ^ NOISE_W'(head.chan);
    // chips from the anchor to the period end, without a third add behind the anchor's two
    ctx_init.rem = wraps ? CODE_INT_W'(WIN_ANCHOR) - head.code_int :
        head.code_len - head.code_int + CODE_INT_W'(WIN_ANCHOR);
    ctx_init.len = head.code_len;
    ctx_init.sec_idx_nxt = wraps ? head.sec_idx : sec_next(head.sec_idx, head.sec_len_m1);
    ctx_init.sec_idx = anchor_sec;
    ctx_init.sec_len_m1 = head.sec_len_m1;
    ctx_init.mpos = {anchor[CODE_INT_W-1:5], 5'd0};
  end

  // GOLD FAST-FORWARD
  // No period ends inside the skip, so G1's reload flags are formed there without one. P_FLAGS
  // forms them again at the anchor with its own remainder.
  logic [       LFSR_W-1:0]                 g1_skip    [MAX_ADVANCE+1];
  logic [       LFSR_W-1:0]                 g2_skip    [MAX_ADVANCE+1];
  logic [   CODE_INT_W-1:0]                 skip_step;
  logic [        ADV_W-1:0]                 skip_sel;
  logic [              3:0][CODE_INT_W-1:0] short_less;
  logic [   CODE_INT_W-1:0]                 skip_left;
  logic [2*MAX_ADVANCE-1:0]                 skip_ahead;

  assign skip_step  = skip_r < CODE_INT_W'(MAX_ADVANCE) ? skip_r : CODE_INT_W'(MAX_ADVANCE);
  assign skip_sel   = ADV_W'(skip_step);
  assign g1_skip[0] = ctx_r.g1;
  assign g2_skip[0] = ctx_r.g2;
  for (genvar i = 0; i < MAX_ADVANCE; i++) begin : g_skip
    assign g1_skip[i+1] = ctx_r.g1_reload[i] ? cfg_r.init1 : lfsr_step(g1_skip[i], cfg_r.fb1);
    assign g2_skip[i+1] = lfsr_step(g2_skip[i], cfg_r.fb2);
  end

  for (genvar d = 0; d < 4; d++) begin : g_short_less
    assign short_less[d] = cfg_r.short_cycle - CODE_INT_W'(d);
  end
  assign skip_left = g1_left_next(
      ctx_r.g1_left, skip_sel, 1'b0, 2'd0, cfg_r.short_cycle, short_less
  );
  assign skip_ahead = g1_reloads('1, ctx_r.g1_left, cfg_r.short_cycle);

  // READ CHOICE
  logic                         need_sec_cur;
  logic                         need_sec_nxt;
  logic                         need_mem;
  logic                         need_gen;
  logic       [    CRAM_AW-1:0] rd_addr;
  read_kind_e                   rd_kind;
  logic       [CHUNK_LEN_W-1:0] mem_len;

  assign need_sec_cur = cfg_r.sec_en && !sec_cur_vld_r;
  assign need_sec_nxt = cfg_r.sec_en && !ctx_r.sec_nxt_vld;
  assign need_mem = cfg_r.mode && ctx_r.fill <= REFILL_LEVEL;
  assign need_gen = gen_cnt_r != 3'(WIN_CHIPS / MAX_ADVANCE);
  assign mem_len = chunk_len(
      ctx_r.len, ctx_r.mpos
  ) - (first_word_r ? CHUNK_LEN_W'(first_bit_r) : '0);

  // A read is registered before it asks for the port, to keep the address adder off the RAM pins.
  logic rd_idle;
  logic need_read;

  assign rd_idle   = !rd_pend_r && !rd_busy_r;
  assign need_read = need_sec_cur || need_sec_nxt || need_mem;

  always_comb begin
    rd_kind = RD_MEM;
    rd_addr = ctx_r.maddr;
    if (need_sec_cur) begin
      rd_kind = RD_SEC_CUR;
      rd_addr = cfg_r.sec_base + CRAM_AW'(ctx_r.sec_idx[SEC_W-1:5]);
    end else if (need_sec_nxt) begin
      rd_kind = RD_SEC_NXT;
      rd_addr = ctx_r.sec_addr;
    end
  end

  assign o_ram_vld  = rd_pend_r;
  assign o_ram_addr = rd_addr_r;

  // CHIP STEPS AND MERGES
  logic             gen_step;
  logic             mem_merge;
  logic      [31:0] mem_word;
  code_ctx_t        gen_ctx;
  logic             gen_mem_underrun;
  logic             gen_sec_underrun;

  assign mem_merge = i_ram_rvld && rd_kind_r == RD_MEM;
  assign mem_word  = first_word_r ? i_ram_rdata >> first_bit_r : i_ram_rdata;
  assign gen_step  = state_r == P_RUN && rd_idle && !need_read && need_gen;

  chb_code_gen u_gen (
      .i_ctx         (ctx_r),
      .i_cfg         (cfg_r),
      .i_advance     (gen_step ? ADV_W'(MAX_ADVANCE) : '0),
      .i_mem_vld     (mem_merge),
      .i_mem_data    (mem_word),
      .i_mem_len     (rd_len_r),
      .i_sec_vld     (i_ram_rvld && rd_kind_r == RD_SEC_NXT),
      .i_sec_data    (i_ram_rdata),
      .o_ctx         (gen_ctx),
      .o_mem_underrun(gen_mem_underrun),
      .o_sec_underrun(gen_sec_underrun)
  );

  // SEQUENCE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= P_IDLE;
      rd_pend_r <= 1'b0;
      rd_busy_r <= 1'b0;
      o_done    <= '0;
    end else begin
      o_done.vld <= 1'b0;
      case (state_r)
        P_IDLE: begin
          if (head_vld) begin
            state_r <= P_CFG;
          end
        end
        P_CFG:   state_r <= P_SKIP;
        P_SKIP: begin
          if (!cfg_r.mode && skip_r > CODE_INT_W'(MAX_ADVANCE)) begin
            state_r <= P_SKIP;
          end else begin
            state_r <= P_FLAGS;
          end
        end
        P_FLAGS: state_r <= P_RUN;
        P_RUN: begin
          if (i_ram_rvld) begin
            rd_busy_r <= 1'b0;
          end else if (rd_pend_r && i_ram_gnt) begin
            rd_pend_r <= 1'b0;
            rd_busy_r <= 1'b1;
          end else if (rd_idle && need_read) begin
            rd_pend_r <= 1'b1;
          end else if (rd_idle && !need_gen) begin
            state_r <= P_WRITE;
          end
        end
        P_WRITE: begin
          if (i_wr_gnt) begin
            state_r     <= P_IDLE;
            o_done.vld  <= 1'b1;
            o_done.chan <= chan_r;
          end
        end
        default: state_r <= P_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    case (state_r)
      P_IDLE: begin
        chan_r        <= head.chan;
        ctx_r         <= ctx_init;
        skip_r        <= anchor;
        first_bit_r   <= anchor[4:0];
        first_word_r  <= 1'b1;
        sec_cur_vld_r <= 1'b0;
        gen_cnt_r     <= '0;
      end
      P_CFG: begin
        cfg_r           <= i_cfg;
        ctx_r.g1        <= i_cfg.init1;
        ctx_r.g2        <= i_cfg.init2;
        ctx_r.g1_left   <= i_cfg.short_cycle;
        ctx_r.g1_reload <= MAX_ADVANCE'(g1_reloads('1, i_cfg.short_cycle, i_cfg.short_cycle));
        ctx_r.maddr     <= i_cfg.mem_base + CRAM_AW'(ctx_r.mpos[CODE_INT_W-1:5]);
        ctx_r.sec_addr  <= i_cfg.sec_base + CRAM_AW'(ctx_r.sec_idx_nxt[SEC_W-1:5]);
      end
      P_SKIP: begin
        case (skip_sel)
          3'd0: begin
            ctx_r.g1 <= g1_skip[0];
            ctx_r.g2 <= g2_skip[0];
          end
          3'd1: begin
            ctx_r.g1 <= g1_skip[1];
            ctx_r.g2 <= g2_skip[1];
          end
          3'd2: begin
            ctx_r.g1 <= g1_skip[2];
            ctx_r.g2 <= g2_skip[2];
          end
          3'd3: begin
            ctx_r.g1 <= g1_skip[3];
            ctx_r.g2 <= g2_skip[3];
          end
          default: begin
            ctx_r.g1 <= g1_skip[MAX_ADVANCE];
            ctx_r.g2 <= g2_skip[MAX_ADVANCE];
          end
        endcase
        skip_r <= skip_r - skip_step;
        ctx_r.g1_left <= skip_left;
        ctx_r.g1_reload <= skip_ahead[skip_sel+:MAX_ADVANCE];
      end
      P_FLAGS: begin
        ctx_r.g1_reload <= MAX_ADVANCE'(g1_reloads(ctx_r.rem, ctx_r.g1_left, cfg_r.short_cycle));
      end
      P_RUN: begin
        if (rd_idle && need_read) begin
          rd_addr_r <= rd_addr;
          rd_kind_r <= rd_kind;
          rd_len_r  <= mem_len;
          if (rd_kind == RD_MEM) begin
            ctx_r.mpos  <= word_next(ctx_r.len, ctx_r.mpos);
            ctx_r.maddr <= word_last(ctx_r.len, ctx_r.mpos) ? cfg_r.mem_base : ctx_r.maddr + 1'b1;
          end
        end else if (i_ram_rvld) begin
          ctx_r <= gen_ctx;
          if (rd_kind_r == RD_SEC_CUR) begin
            ctx_r.sec_bit <= i_ram_rdata[ctx_r.sec_idx[4:0]];
            sec_cur_vld_r <= 1'b1;
          end
          if (rd_kind_r == RD_MEM) begin
            first_word_r <= 1'b0;
          end
        end else if (gen_step) begin
          ctx_r     <= gen_ctx;
          gen_cnt_r <= gen_cnt_r + 1'b1;
        end
      end
      default: ;
    endcase
  end

  assign o_cfg_chan = chan_r;
  assign o_wr_vld   = state_r == P_WRITE;
  assign o_wr_chan  = chan_r;
  assign o_wr_ctx   = ctx_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  start_in_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pop |-> head.code_int < head.code_len && head.code_len >= CODE_INT_W'(CODE_LEN_MIN));

  queue_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queued <= COUNT_W'(QUEUE_DEPTH));

  request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ram_vld && !i_ram_gnt |=> o_ram_vld && $stable(
      o_ram_addr
  ));

  grant_only_on_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ram_gnt |-> o_ram_vld);

  one_read_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ram_rvld |-> rd_busy_r);

  window_fill_has_chips :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      gen_step |-> !gen_mem_underrun && !gen_sec_underrun);

  short_reloads_at_anchor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == P_RUN |-> ctx_r.g1_reload == MAX_ADVANCE'(g1_reloads(
      ctx_r.rem, ctx_r.g1_left, cfg_r.short_cycle
  )));

  done_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done.vld |-> $past(i_wr_gnt));
`endif

endmodule
