// Code generator: per-channel code contexts, the shared code RAM and the replica taps of every block.
module chb_code
  import chb_pkg::*;
  import chb_code_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  reg_req_t                  i_reg,
    output reg_rsp_t                  o_reg,
    input  logic       [NUM_CHAN-1:0] i_chan_idle,
    input  logic                      i_has_loop,
    output logic       [NUM_CHAN-1:0] o_owner,
    output vec_mode_t  [NUM_CHAN-1:0] o_vec_mode,
    output chan_evt_t                 o_cfg_ignored,
    input  chan_evt_t                 i_pf,
    input  logic                      i_prime_vld,
    input  prime_t                    i_prime,
    output logic                      o_prime_ready,
    output chan_evt_t                 o_prime_done,
    input  code_req_t                 i_req,
    output code_taps_t                o_taps,
    output chan_evt_t                 o_retire,
    input  logic                      i_acq_vld,
    input  logic       [ CRAM_AW-1:0] i_acq_addr,
    output logic                      o_acq_ready,
    output logic                      o_acq_rvld,
    output logic       [        31:0] o_acq_rdata,
    output logic                      o_cram_wr_vld,
    output logic       [ CRAM_AW-1:0] o_cram_wr_addr,
    // secondary-code search
    input  chan_t                     i_ss_chan,
    output logic       [ CRAM_AW-1:0] o_ss_sec_base,
    input  logic                      i_ss_vld,
    input  logic       [ CRAM_AW-1:0] i_ss_addr,
    output logic                      o_ss_gnt,
    output logic                      o_ss_rvld,
    output logic       [        31:0] o_ss_rdata
);

  localparam int WB_DEPTH = 2;
  localparam int PF_DEPTH = 2;  // waiting prefetches, enough for a correlator delay of 11 cycles

  // REGISTER BUS SPLIT
  logic            is_cram;
  reg_req_t        cfg_req;
  reg_rsp_t        cfg_rsp;
  logic            host_done;
  logic     [31:0] host_rdata;

  assign is_cram = i_reg.addr[AXIL_AW-1-:2] == 2'b10;

  always_comb begin
    cfg_req     = i_reg;
    cfg_req.vld = i_reg.vld && !is_cram;
  end

  assign o_reg.vld   = cfg_rsp.vld || host_done;
  assign o_reg.rdata = host_done ? host_rdata : cfg_rsp.rdata;

  // CONFIGURATION
  chan_t     pf_cfg_chan;
  code_cfg_t pf_cfg;
  chan_t     prime_cfg_chan;
  code_cfg_t prime_cfg;

  chb_code_cfg u_cfg (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_reg        (cfg_req),
      .o_reg        (cfg_rsp),
      .i_chan_idle  (i_chan_idle),
      .i_has_loop   (i_has_loop),
      .o_owner      (o_owner),
      .o_vec_mode   (o_vec_mode),
      .o_cfg_ignored(o_cfg_ignored),
      .i_pf_chan    (pf_cfg_chan),
      .o_pf_cfg     (pf_cfg),
      .i_prime_chan (prime_cfg_chan),
      .o_prime_cfg  (prime_cfg),
      .i_ss_chan    (i_ss_chan),
      .o_ss_sec_base(o_ss_sec_base)
  );

  // CODE RAM
  logic                    fill_vld;
  logic      [CRAM_AW-1:0] fill_addr;
  fill_tag_t               fill_tag;
  logic                    fill_rvld;
  fill_tag_t               fill_rtag;
  logic                    prime_ram_vld;
  logic      [CRAM_AW-1:0] prime_ram_addr;
  logic                    prime_ram_gnt;
  logic                    prime_ram_rvld;
  logic      [       31:0] cram_rdata;

  chb_code_arb u_arb (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_fill_vld    (fill_vld),
      .i_fill_addr   (fill_addr),
      .i_fill_tag    (fill_tag),
      .o_fill_rvld   (fill_rvld),
      .o_fill_rtag   (fill_rtag),
      .i_ss_vld      (i_ss_vld),
      .i_ss_addr     (i_ss_addr),
      .o_ss_gnt      (o_ss_gnt),
      .o_ss_rvld     (o_ss_rvld),
      .i_prime_vld   (prime_ram_vld),
      .i_prime_addr  (prime_ram_addr),
      .o_prime_gnt   (prime_ram_gnt),
      .o_prime_rvld  (prime_ram_rvld),
      .i_acq_vld     (i_acq_vld),
      .i_acq_addr    (i_acq_addr),
      .o_acq_ready   (o_acq_ready),
      .o_acq_rvld    (o_acq_rvld),
      .i_host_vld    (i_reg.vld && is_cram),
      .i_host_we     (i_reg.we),
      .i_host_addr   (i_reg.addr[2+:CRAM_AW]),
      .i_host_wdata  (i_reg.wdata),
      .o_host_done   (host_done),
      .o_host_rdata  (host_rdata),
      .o_rdata       (cram_rdata),
      .o_cram_wr_vld (o_cram_wr_vld),
      .o_cram_wr_addr(o_cram_wr_addr)
  );

  assign o_acq_rdata = cram_rdata;
  assign o_ss_rdata  = cram_rdata;

  // PRIME ENGINE
  logic      prime_wr_vld;
  chan_t     prime_wr_chan;
  code_ctx_t prime_wr_ctx;
  logic      prime_wr_gnt;

  chb_code_prime u_prime (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_prime_vld  (i_prime_vld),
      .i_prime      (i_prime),
      .o_prime_ready(o_prime_ready),
      .o_cfg_chan   (prime_cfg_chan),
      .i_cfg        (prime_cfg),
      .o_ram_vld    (prime_ram_vld),
      .o_ram_addr   (prime_ram_addr),
      .i_ram_gnt    (prime_ram_gnt),
      .i_ram_rvld   (prime_ram_rvld),
      .i_ram_rdata  (cram_rdata),
      .o_wr_vld     (prime_wr_vld),
      .o_wr_chan    (prime_wr_chan),
      .o_wr_ctx     (prime_wr_ctx),
      .i_wr_gnt     (prime_wr_gnt),
      .o_done       (o_prime_done)
  );

  // BLOCK REQUEST
  code_req_t req_r;
  logic      take;  // the block at the input starts a run: the shadow moves into ctx_r
  logic      ctx_vld_r;  // a run's context is in ctx_r

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r.vld <= 1'b0;
    end else begin
      req_r.vld <= i_req.vld;
    end
    req_r.first   <= i_req.first;
    req_r.last    <= i_req.last;
    req_r.chan    <= i_req.chan;
    req_r.advance <= i_req.advance;
    req_r.ofs     <= i_req.ofs;
  end

  // The shadow is in ctx_r when the first block enters, so the recurrence never chooses between
  // shadow and run. Run control for the code-RAM port is decoded into its own flops.
  logic act_ok_r;  // ctx_r is live and the block in req_r is not the last of its run
  logic run_cont_r;  // the block in req_r is valid and not the last of its run

  assign take = i_req.vld && i_req.first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_ok_r   <= 1'b0;
      run_cont_r <= 1'b0;
    end else begin
      run_cont_r <= i_req.vld && !i_req.last;
      act_ok_r <= (take || (ctx_vld_r && !(req_r.vld && req_r.last))) && !(i_req.vld && i_req.last);
    end
  end

  // CONTEXT RAM PORT
  // Prefetch reads go first because the shadow has a deadline, then write-backs, then primes.
  logic                     pf_pend;
  chan_t                    pf_chan;
  logic                     pf_room;
  logic                     sh_vld_r;
  logic                     sh_load_r;
  chan_t                    sh_chan_r;
  code_ctx_t                sh_ctx_r;
  code_cfg_t                sh_cfg_r;
  logic      [WB_DEPTH-1:0] wb_vld_r;
  chan_t                    wb_chan_r                                 [WB_DEPTH];
  code_ctx_t                wb_ctx_r                                  [WB_DEPTH];
  chan_t                    ctx_chan_r;
  code_ctx_t                ctx_r;
  code_cfg_t                ctx_cfg_r;

  logic                     pf_read;
  logic                     wb_write;
  logic                     prime_hazard;
  logic                     ram_en;
  logic                     ram_we;
  chan_t                    ram_addr;
  code_ctx_t                ram_wdata;
  logic      [   CTX_W-1:0] ram_rdata;

  // The prefetch queue is held in flops so a prime can see every channel waiting in it. It takes
  // the configuration with the prefetch, while the channel is surely busy, because a stop applied
  // meanwhile frees the registers for the host before a delayed context read.
  logic      [PF_DEPTH-1:0] pfq_vld_r;
  chan_t                    pfq_chan_r                                [PF_DEPTH];
  code_cfg_t                pfq_cfg_r                                 [PF_DEPTH];
  logic                     pfq_slot;  // entry a new prefetch goes to

  assign pf_pend  = pfq_vld_r[0];
  assign pf_chan  = pfq_chan_r[0];
  assign pf_room  = !pfq_vld_r[PF_DEPTH-1] || pf_read;
  assign pfq_slot = pf_read ? pfq_vld_r[1] : pfq_vld_r[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pfq_vld_r <= '0;
    end else begin
      if (pf_read) begin
        pfq_vld_r <= {1'b0, pfq_vld_r[PF_DEPTH-1:1]};
      end
      if (i_pf.vld) begin
        pfq_vld_r[pfq_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pf_read) begin
      pfq_chan_r[0] <= pfq_chan_r[1];
      pfq_cfg_r[0]  <= pfq_cfg_r[1];
    end
    if (i_pf.vld) begin
      pfq_chan_r[pfq_slot] <= i_pf.chan;
      pfq_cfg_r[pfq_slot]  <= pf_cfg;
    end
  end

  assign pf_read  = pf_pend && !sh_load_r && !sh_vld_r;
  assign wb_write = !pf_read && wb_vld_r[0];

  always_comb begin
    prime_hazard = ((sh_vld_r || sh_load_r) && sh_chan_r == prime_wr_chan) ||
        (ctx_vld_r && ctx_chan_r == prime_wr_chan) ||
        (req_r.vld && req_r.chan == prime_wr_chan);
    for (int i = 0; i < WB_DEPTH; i++) begin
      if (wb_vld_r[i] && wb_chan_r[i] == prime_wr_chan) begin
        prime_hazard = 1'b1;
      end
    end
    for (int i = 0; i < PF_DEPTH; i++) begin
      if (pfq_vld_r[i] && pfq_chan_r[i] == prime_wr_chan) begin
        prime_hazard = 1'b1;
      end
    end
  end

  assign prime_wr_gnt = prime_wr_vld && !pf_read && !wb_write && !prime_hazard;
  assign ram_en = pf_read || wb_write || prime_wr_gnt;
  assign ram_we = !pf_read;
  assign ram_addr = pf_read ? pf_chan : wb_write ? wb_chan_r[0] : prime_wr_chan;
  assign ram_wdata = wb_write ? wb_ctx_r[0] : prime_wr_ctx;

  chb_ram_sp #(
      .DEPTH(NUM_CHAN),
      .WIDTH(CTX_W)
  ) u_ctx_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_retire <= '0;
    end else begin
      o_retire.vld  <= wb_write;
      o_retire.chan <= wb_chan_r[0];
    end
  end

  // REFILL CHOICE
  // A context asks for a word while it sits in the shadow or runs, never on the block that writes
  // it back, so every answer finds its context in the shadow or the run. An answer for a shadow
  // that has just moved finds it through the channel of the block.
  logic act_ok;
  logic act_mem;
  logic act_sec;
  logic sh_ok;
  logic sh_mem;
  logic sh_sec;

  assign act_ok  = act_ok_r;
  assign act_mem = act_ok && ctx_cfg_r.mode && !ctx_r.mem_pend && ctx_r.fill <= REFILL_LEVEL;
  assign act_sec = act_ok && ctx_cfg_r.sec_en && !ctx_r.sec_nxt_vld && !ctx_r.sec_pend;
  assign sh_ok   = sh_vld_r;
  assign sh_mem  = sh_ok && sh_cfg_r.mode && !sh_ctx_r.mem_pend && sh_ctx_r.fill <= REFILL_LEVEL;
  assign sh_sec  = sh_ok && sh_cfg_r.sec_en && !sh_ctx_r.sec_nxt_vld && !sh_ctx_r.sec_pend;

  // Next memory-code word of a context whose read was granted
  function automatic code_ctx_t mem_granted(input code_ctx_t ctx, input logic [CRAM_AW-1:0] base);
    code_ctx_t next;
    next          = ctx;
    next.mem_pend = 1'b1;
    next.mpos     = word_next(ctx.len, ctx.mpos);
    next.maddr    = word_last(ctx.len, ctx.mpos) ? base : ctx.maddr + 1'b1;
    return next;
  endfunction

  always_comb begin
    fill_vld      = act_mem || act_sec || sh_mem || sh_sec;
    fill_tag.chan = sh_chan_r;
    fill_tag.sec  = 1'b1;
    fill_tag.len  = CHUNK_LEN_W'(32);
    if (act_mem) begin
      fill_addr     = ctx_r.maddr;
      fill_tag.chan = ctx_chan_r;
      fill_tag.sec  = 1'b0;
      fill_tag.len  = chunk_len(ctx_r.len, ctx_r.mpos);
    end else if (act_sec) begin
      fill_addr     = ctx_r.sec_addr;
      fill_tag.chan = ctx_chan_r;
    end else if (sh_mem) begin
      fill_addr    = sh_ctx_r.maddr;
      fill_tag.sec = 1'b0;
      fill_tag.len = chunk_len(sh_ctx_r.len, sh_ctx_r.mpos);
    end else begin
      fill_addr = sh_ctx_r.sec_addr;
    end
  end

  // RECURRENCE
  logic      resp_blk;
  logic      resp_sh;
  code_ctx_t blk_ctx;
  code_ctx_t blk_ctx_nxt;
  logic      blk_mem_underrun;
  logic      blk_sec_underrun;
  code_ctx_t sh_ctx_nxt;

  assign resp_blk = fill_rvld && req_r.vld && fill_rtag.chan == req_r.chan;
  assign resp_sh  = fill_rvld && !resp_blk && sh_vld_r && fill_rtag.chan == sh_chan_r;

  chb_code_gen u_gen (
      .i_ctx         (ctx_r),
      .i_cfg         (ctx_cfg_r),
      .i_advance     (req_r.advance),
      .i_mem_vld     (resp_blk && !fill_rtag.sec),
      .i_mem_data    (cram_rdata),
      .i_mem_len     (fill_rtag.len),
      .i_sec_vld     (resp_blk && fill_rtag.sec),
      .i_sec_data    (cram_rdata),
      .o_ctx         (blk_ctx),
      .o_mem_underrun(blk_mem_underrun),
      .o_sec_underrun(blk_sec_underrun)
  );

  always_comb begin
    blk_ctx_nxt = blk_ctx;
    if (act_mem) begin
      blk_ctx_nxt = mem_granted(blk_ctx, ctx_cfg_r.mem_base);
    end else if (act_sec) begin
      blk_ctx_nxt.sec_pend = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_vld_r <= 1'b0;
    end else if (take) begin
      ctx_vld_r <= 1'b1;
    end else if (req_r.vld && req_r.last) begin
      ctx_vld_r <= 1'b0;
    end
  end

  // Outside a run ctx_r follows the shadow, so the choice rests on a flop and not on the
  // first bit of the request port.
  always_ff @(posedge i_clk) begin
    if (run_cont_r) begin
      ctx_r <= blk_ctx_nxt;
    end else begin
      ctx_r      <= sh_ctx_nxt;
      ctx_chan_r <= sh_chan_r;
      ctx_cfg_r  <= sh_cfg_r;
    end
  end

  // SHADOW
  code_ctx_t sh_merged;
  logic      sh_mem_underrun;
  logic      sh_sec_underrun;

  chb_code_gen u_shadow_gen (
      .i_ctx         (sh_ctx_r),
      .i_cfg         (sh_cfg_r),
      .i_advance     ('0),
      .i_mem_vld     (resp_sh && !fill_rtag.sec),
      .i_mem_data    (cram_rdata),
      .i_mem_len     (fill_rtag.len),
      .i_sec_vld     (resp_sh && fill_rtag.sec),
      .i_sec_data    (cram_rdata),
      .o_ctx         (sh_merged),
      .o_mem_underrun(sh_mem_underrun),
      .o_sec_underrun(sh_sec_underrun)
  );

  always_comb begin
    sh_ctx_nxt = sh_merged;
    if (!act_mem && !act_sec) begin
      if (sh_mem) begin
        sh_ctx_nxt = mem_granted(sh_merged, sh_cfg_r.mem_base);
      end else if (sh_sec) begin
        sh_ctx_nxt.sec_pend = 1'b1;
      end
    end
  end

  assign pf_cfg_chan = i_pf.chan;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sh_load_r <= 1'b0;
      sh_vld_r  <= 1'b0;
    end else begin
      sh_load_r <= pf_read;
      if (sh_load_r) begin
        sh_vld_r <= 1'b1;
      end else if (take) begin
        sh_vld_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pf_read) begin
      sh_chan_r <= pf_chan;
      sh_cfg_r  <= pfq_cfg_r[0];
    end
    if (sh_load_r) begin
      sh_ctx_r <= code_ctx_t'(ram_rdata);
    end else if (sh_vld_r) begin
      sh_ctx_r <= sh_ctx_nxt;
    end
  end

  // WRITE-BACK QUEUE
  // Pending flags are cleared on the way out: no refill is in flight once the last block is seen.
  code_ctx_t wb_entry;
  logic      wb_slot;

  assign wb_slot = wb_write ? wb_vld_r[1] : wb_vld_r[0];

  always_comb begin
    wb_entry          = blk_ctx;
    wb_entry.mem_pend = 1'b0;
    wb_entry.sec_pend = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_vld_r <= '0;
    end else begin
      if (wb_write) begin
        wb_vld_r <= {1'b0, wb_vld_r[WB_DEPTH-1:1]};
      end
      if (req_r.vld && req_r.last) begin
        wb_vld_r[wb_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wb_write) begin
      wb_chan_r[0] <= wb_chan_r[1];
      wb_ctx_r[0]  <= wb_ctx_r[1];
    end
    if (req_r.vld && req_r.last) begin
      wb_chan_r[wb_slot] <= req_r.chan;
      wb_ctx_r[wb_slot]  <= wb_entry;
    end
  end

  // TAPS
  chb_code_taps u_taps (
      .i_clk      (i_clk),
      .i_ofs      (req_r.ofs),
      .i_spacing  (ctx_cfg_r.spacing),
      .i_boc_en   (ctx_cfg_r.boc_en),
      .i_win      (ctx_r.win),
      .i_noise_win(ctx_r.noise_win),
      .o_taps     (o_taps)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  early_run_control :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      act_ok_r == (ctx_vld_r && !(req_r.vld && req_r.last)) &&
      run_cont_r == (req_r.vld && !req_r.last));

  advance_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req.vld |-> i_req.advance <= ADV_W'(MAX_ADVANCE));

  first_takes_shadow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> sh_vld_r && sh_chan_r == i_req.chan);

  first_follows_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_r.vld && req_r.first |-> $past(
      take
  ));

  run_continues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_r.vld |-> ctx_vld_r && ctx_chan_r == req_r.chan);

  run_has_no_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctx_vld_r |-> req_r.vld || take);

  prefetch_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pf.vld |-> pf_room);

  prefetch_after_retire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pf.vld |-> !(wb_vld_r[0] && wb_chan_r[0] == i_pf.chan) &&
      !(wb_vld_r[1] && wb_chan_r[1] == i_pf.chan) && !(ctx_vld_r && ctx_chan_r == i_pf.chan));

  write_back_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_r.vld && req_r.last |-> !wb_vld_r[WB_DEPTH-1] || wb_write);

  refill_finds_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_rvld |-> resp_blk || resp_sh);

  no_memory_underrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_r.vld |-> !blk_mem_underrun);

  shadow_merge_never_underruns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sh_vld_r |-> !sh_mem_underrun && !sh_sec_underrun);

  no_secondary_underrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_r.vld |-> !blk_sec_underrun);

  prime_handshake_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_prime_vld && !o_prime_ready |=> i_prime_vld && $stable(
      i_prime
  ));

  prime_not_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prime_wr_gnt |-> !prime_hazard);

  // Only contexts that a prime has written since reset are checked, because a run may reach a
  // channel that was never started, whose context is whatever the RAM holds.
  logic [NUM_CHAN-1:0] primed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      primed_r <= '0;
    end else if (prime_wr_gnt) begin
      primed_r[prime_wr_chan] <= 1'b1;
    end
  end

  short_reloads_match_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_r.vld && primed_r[req_r.chan] |-> ctx_r.g1_reload == MAX_ADVANCE'(g1_reloads(
      ctx_r.rem, ctx_r.g1_left, ctx_cfg_r.short_cycle
  )));

  short_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_r.vld && primed_r[req_r.chan] && ctx_cfg_r.short_cycle != '0 |-> ctx_r.g1_left != '0
      && ctx_r.g1_left <= ctx_cfg_r.short_cycle);
`endif

endmodule
