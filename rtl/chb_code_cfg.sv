// Per-channel code configuration registers with read ports for prefetch and priming.
module chb_code_cfg
  import chb_pkg::*;
  import chb_code_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  reg_req_t                 i_reg,
    output reg_rsp_t                 o_reg,
    input  logic      [NUM_CHAN-1:0] i_chan_idle,
    input  logic                     i_has_loop,
    output logic      [NUM_CHAN-1:0] o_owner,
    output vec_mode_t [NUM_CHAN-1:0] o_vec_mode,
    output chan_evt_t                o_cfg_ignored,
    input  chan_t                    i_pf_chan,
    output code_cfg_t                o_pf_cfg,
    input  chan_t                    i_prime_chan,
    output code_cfg_t                o_prime_cfg,
    input  chan_t                    i_ss_chan,
    output logic      [ CRAM_AW-1:0] o_ss_sec_base
);

  localparam logic [SPACING_W-1:0] SPACING_MIN = 16'd1638;
  localparam logic [SPACING_W-1:0] SPACING_MAX = 16'd32768;
  localparam logic [AXIL_AW-1:0] CH_END = REG_CH_BASE + AXIL_AW'(NUM_CHAN << CH_STRIDE_LOG2);

  // STORE
  logic  [  NUM_CHAN-1:0] mode_r;
  logic  [  NUM_CHAN-1:0] sec_en_r;
  logic  [  NUM_CHAN-1:0] boc_en_r;
  logic  [  NUM_CHAN-1:0] owner_r;
  logic  [           1:0] vec_r           [NUM_CHAN];
  logic  [    LFSR_W-1:0] fb1_r           [NUM_CHAN];
  logic  [    LFSR_W-1:0] init1_r         [NUM_CHAN];
  logic  [    LFSR_W-1:0] fb2_r           [NUM_CHAN];
  logic  [    LFSR_W-1:0] init2_r         [NUM_CHAN];
  logic  [    LFSR_W-1:0] out1_r          [NUM_CHAN];
  logic  [    LFSR_W-1:0] out2_r          [NUM_CHAN];
  logic  [   CRAM_AW-1:0] mem_base_r      [NUM_CHAN];
  logic  [   CRAM_AW-1:0] sec_base_r      [NUM_CHAN];
  logic  [ SPACING_W-1:0] spacing_r       [NUM_CHAN];
  logic  [CODE_INT_W-1:0] short_r         [NUM_CHAN];

  // DECODE
  logic                   in_range;
  chan_t                  chan;
  logic  [           4:0] offset;
  logic                   is_cfg_reg;
  logic                   write;
  logic                   ignored;
  logic  [ SPACING_W-1:0] spacing_clamped;
  logic  [          31:0] rdata;
  logic  [          29:0] wdata;

  assign in_range = i_reg.addr >= REG_CH_BASE && i_reg.addr < CH_END;
  assign chan = i_reg.addr[CH_STRIDE_LOG2+:CHAN_W];
  assign offset = {i_reg.addr[4:2], 2'b00};
  assign is_cfg_reg = in_range && offset != CH_STATUS_OFS;
  assign write = i_reg.vld && i_reg.we && is_cfg_reg && i_chan_idle[chan];
  assign ignored = i_reg.vld && i_reg.we && is_cfg_reg && !i_chan_idle[chan];
  assign wdata = i_reg.wdata[29:0];

  always_comb begin
    spacing_clamped = wdata[SPACING_W-1:0];
    if (spacing_clamped < SPACING_MIN) begin
      spacing_clamped = SPACING_MIN;
    end else if (spacing_clamped > SPACING_MAX) begin
      spacing_clamped = SPACING_MAX;
    end
  end

  // REGISTER WRITES
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r   <= '0;
      sec_en_r <= '0;
      boc_en_r <= '0;
      owner_r  <= '0;
      for (int ch = 0; ch < NUM_CHAN; ch++) begin
        fb1_r[ch]      <= '0;
        init1_r[ch]    <= '0;
        fb2_r[ch]      <= '0;
        init2_r[ch]    <= '0;
        out1_r[ch]     <= '0;
        out2_r[ch]     <= '0;
        mem_base_r[ch] <= '0;
        sec_base_r[ch] <= '0;
        spacing_r[ch]  <= SPACING_RESET;
        short_r[ch]    <= '0;
        vec_r[ch]      <= VEC_OFF_MODE;
      end
    end else if (write) begin
      case (offset)
        CH_CFG_OFS: begin
          mode_r[chan]   <= wdata[0];
          sec_en_r[chan] <= wdata[1];
          boc_en_r[chan] <= wdata[2];
          owner_r[chan]  <= wdata[3] && i_has_loop;
          vec_r[chan]    <= i_has_loop ? wdata[5:4] : VEC_OFF_MODE;
          short_r[chan]  <= wdata[16+:CODE_INT_W];
        end
        CH_G1_OFS: begin
          fb1_r[chan]   <= wdata[LFSR_W-1:0];
          init1_r[chan] <= wdata[16+:LFSR_W];
        end
        CH_G2_OFS: begin
          fb2_r[chan]   <= wdata[LFSR_W-1:0];
          init2_r[chan] <= wdata[16+:LFSR_W];
        end
        CH_GOUT_OFS: begin
          out1_r[chan] <= wdata[LFSR_W-1:0];
          out2_r[chan] <= wdata[16+:LFSR_W];
        end
        CH_MEM_OFS: mem_base_r[chan] <= wdata[CRAM_AW-1:0];
        CH_SEC_OFS: sec_base_r[chan] <= wdata[CRAM_AW-1:0];
        CH_SPACING_OFS: spacing_r[chan] <= spacing_clamped;
        default: ;
      endcase
    end
  end

  // REGISTER READS
  always_comb begin
    rdata = '0;
    if (is_cfg_reg) begin
      case (offset)
        CH_CFG_OFS: begin
          rdata[3:0] = {owner_r[chan] && i_has_loop, boc_en_r[chan], sec_en_r[chan], mode_r[chan]};
          rdata[5:4] = i_has_loop ? vec_r[chan] : VEC_OFF_MODE;
          rdata[16+:CODE_INT_W] = short_r[chan];
        end
        CH_G1_OFS: rdata = {2'b00, init1_r[chan], 2'b00, fb1_r[chan]};
        CH_G2_OFS: rdata = {2'b00, init2_r[chan], 2'b00, fb2_r[chan]};
        CH_GOUT_OFS: rdata = {2'b00, out2_r[chan], 2'b00, out1_r[chan]};
        CH_MEM_OFS: rdata = 32'(mem_base_r[chan]);
        CH_SEC_OFS: rdata = 32'(sec_base_r[chan]);
        CH_SPACING_OFS: rdata = 32'(spacing_r[chan]);
        default: rdata = '0;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_reg         <= '0;
      o_cfg_ignored <= '0;
    end else begin
      o_reg.vld          <= i_reg.vld;
      o_reg.rdata        <= i_reg.vld && !i_reg.we ? rdata : '0;
      o_cfg_ignored.vld  <= ignored;
      o_cfg_ignored.chan <= chan;
    end
  end

  assign o_owner = owner_r & {NUM_CHAN{i_has_loop}};

  always_comb begin
    for (int ch = 0; ch < NUM_CHAN; ch++) o_vec_mode[ch] = i_has_loop ? vec_r[ch] : VEC_OFF_MODE;
  end

  // READ PORTS
  always_comb begin
    o_pf_cfg.mode           = mode_r[i_pf_chan];
    o_pf_cfg.sec_en         = sec_en_r[i_pf_chan];
    o_pf_cfg.boc_en         = boc_en_r[i_pf_chan];
    o_pf_cfg.fb1            = fb1_r[i_pf_chan];
    o_pf_cfg.init1          = init1_r[i_pf_chan];
    o_pf_cfg.fb2            = fb2_r[i_pf_chan];
    o_pf_cfg.init2          = init2_r[i_pf_chan];
    o_pf_cfg.out1           = out1_r[i_pf_chan];
    o_pf_cfg.out2           = out2_r[i_pf_chan];
    o_pf_cfg.mem_base       = mem_base_r[i_pf_chan];
    o_pf_cfg.sec_base       = sec_base_r[i_pf_chan];
    o_pf_cfg.spacing        = spacing_r[i_pf_chan];
    o_pf_cfg.short_cycle    = short_r[i_pf_chan];

    o_prime_cfg.mode        = mode_r[i_prime_chan];
    o_prime_cfg.sec_en      = sec_en_r[i_prime_chan];
    o_prime_cfg.boc_en      = boc_en_r[i_prime_chan];
    o_prime_cfg.fb1         = fb1_r[i_prime_chan];
    o_prime_cfg.init1       = init1_r[i_prime_chan];
    o_prime_cfg.fb2         = fb2_r[i_prime_chan];
    o_prime_cfg.init2       = init2_r[i_prime_chan];
    o_prime_cfg.out1        = out1_r[i_prime_chan];
    o_prime_cfg.out2        = out2_r[i_prime_chan];
    o_prime_cfg.mem_base    = mem_base_r[i_prime_chan];
    o_prime_cfg.sec_base    = sec_base_r[i_prime_chan];
    o_prime_cfg.spacing     = spacing_r[i_prime_chan];
    o_prime_cfg.short_cycle = short_r[i_prime_chan];
  end

  assign o_ss_sec_base = sec_base_r[i_ss_chan];

  // ASSERTIONS
`ifndef SYNTHESIS
  spacing_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write && offset == CH_SPACING_OFS |=> spacing_r[$past(
      chan
  )] >= SPACING_MIN && spacing_r[$past(
      chan
  )] <= SPACING_MAX);

  one_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reg.vld |=> o_reg.vld);

  owner_only_with_loop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_has_loop |-> o_owner == '0);
`endif

endmodule
