// Loop engine registers: per-channel settings and status, engine settings, coefficient RAM.
module chb_loop_regs
  import chb_pkg::*;
  import chb_loop_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  reg_req_t                 i_reg,
    output reg_rsp_t                 o_reg,
    // Settings of the dump being issued
    input  chan_t                    i_cfg_chan,
    output loop_cfg_t                o_cfg,
    input  chan_t                    i_ofs_chan,
    output logic      [        15:0] o_cn0_ofs,
    output logic      [        31:0] o_lock,
    output logic      [   CN0_W-1:0] o_cl_thr,
    output logic      [         3:0] o_cn0_shift,
    output logic      [   BIN_W-1:0] o_bs_thr,
    // Coefficients, read eight words from a fetch
    input  logic                     i_coef_fetch,
    input  chan_t                    i_coef_chan,
    output coef_t     [NUM_COEF-1:0] o_coef,
    // Secondary-code search
    output logic                     o_ss_start,
    output ss_req_t                  o_ss_req,
    input  ss_stat_t                 i_ss_stat,
    // Events
    input  stat_upd_t                i_stat,
    input  chan_evt_t                i_refused,
    // Vector registers and geometry table, and the coefficient A of a sweep row
    output reg_req_t                 o_vec_reg,
    input  reg_rsp_t                 i_vec_reg,
    input  logic                     i_vec_coef_rd,
    input  chan_t                    i_vec_coef_chan,
    output logic                     o_vec_coef_gnt,
    output logic                     o_vec_coef_vld,
    output coef_t                    o_vec_coef,
    output logic                     o_irq_lost,
    output logic                     o_irq_refused
);

  localparam int COEF_W = $bits(coef_t);
  localparam int COEF_AW = CHAN_W + 3;
  localparam int CFG_W = $bits(loop_cfg_t);

  typedef struct packed {
    logic [CN0_W-1:0] cn0;
    logic             refused;
    logic             lock_lost;
    logic [4:0]       bs_offset;
    logic             bs_valid;
    logic             freewheel;
    logic             cl;
    logic             pl;
  } chan_stat_t;

  // DECODE
  logic req_chan;
  logic req_glob;
  logic req_coef;
  logic req_vec;
  chan_t req_ch;
  logic [1:0] req_word;

  assign req_coef = i_reg.addr[12:11] == 2'b10;
  assign req_chan = i_reg.addr[12:10] == 3'b010;
  assign req_glob = i_reg.addr[12:10] == 3'b011;
  assign req_vec  = i_reg.addr[12:11] == 2'b11 || (req_glob && i_reg.addr[9:6] == 4'b0001);
  assign req_ch   = req_coef ? i_reg.addr[10:5] : i_reg.addr[9:4];
  assign req_word = i_reg.addr[3:2];

  // PER-CHANNEL REGISTERS
  loop_cfg_t                 cfg_r     [NUM_CHAN];
  logic       [        15:0] cn0_ofs_r [NUM_CHAN];
  chan_stat_t                stat_r    [NUM_CHAN];
  logic       [NUM_CHAN-1:0] lost_bits;

  logic                      wr_chan;
  assign wr_chan = i_reg.vld && i_reg.we && req_chan;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CHAN; c++) begin
        cfg_r[c]     <= loop_cfg_t'(LOOP_CFG_RESET[CFG_W-1:0]);
        cn0_ofs_r[c] <= CN0_OFS_RESET;
        stat_r[c]    <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CHAN; c++) begin
        logic here;
        here = wr_chan && req_ch == chan_t'(c);
        if (here && req_word == LOOP_CFG_OFS) begin
          cfg_r[c]          <= loop_cfg_t'(i_reg.wdata[CFG_W-1:0]);
          cfg_r[c].reserved <= '0;
        end
        if (here && req_word == LOOP_CN0_OFS_OFS) cn0_ofs_r[c] <= i_reg.wdata[15:0];
        if (here && req_word == LOOP_STATUS_OFS) begin
          if (i_reg.wdata[9]) stat_r[c].lock_lost <= 1'b0;
          if (i_reg.wdata[10]) stat_r[c].refused <= 1'b0;
        end
        if (i_stat.vld && i_stat.chan == chan_t'(c)) begin
          stat_r[c].pl        <= i_stat.pl;
          stat_r[c].cl        <= i_stat.cl;
          stat_r[c].freewheel <= i_stat.freewheel;
          stat_r[c].bs_valid  <= i_stat.bs_valid;
          stat_r[c].bs_offset <= i_stat.bs_offset;
          stat_r[c].cn0       <= i_stat.cn0;
          if (i_stat.lost) stat_r[c].lock_lost <= 1'b1;
        end
        if (i_refused.vld && i_refused.chan == chan_t'(c)) stat_r[c].refused <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CHAN; c++) lost_bits[c] = stat_r[c].lock_lost;
  end

  assign o_cfg     = cfg_r[i_cfg_chan];
  assign o_cn0_ofs = cn0_ofs_r[i_ofs_chan];

  // ENGINE REGISTERS
  logic [31:0] lock_r;
  logic [19:0] cn0_cfg_r;
  logic [BIN_W-1:0] bs_thr_r;
  ss_req_t ss_req_r;
  logic wr_glob;

  assign wr_glob = i_reg.vld && i_reg.we && req_glob;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_r    <= LOOP_LOCK_RESET;
      cn0_cfg_r <= LOOP_CN0_CFG_RESET[19:0];
      bs_thr_r  <= BSYNC_THR_RESET;
      ss_req_r  <= '0;
    end else if (wr_glob) begin
      unique case ({
        i_reg.addr[11:2], 2'b00
      })
        12'(REG_LOOP_LOCK): lock_r <= i_reg.wdata;
        12'(REG_LOOP_CN0_CFG): cn0_cfg_r <= i_reg.wdata[19:0];
        12'(REG_LOOP_BSYNC): bs_thr_r <= i_reg.wdata[BIN_W-1:0];
        12'(REG_LOOP_SS_CTRL): begin
          ss_req_r.chan   <= i_reg.wdata[5:0];
          ss_req_r.len_m1 <= i_reg.wdata[8+:SS_LEN_W];
        end
        default: ;
      endcase
    end
  end

  // The search takes the settings of the starting write itself.
  always_comb begin
    o_ss_req = ss_req_r;
    if (o_ss_start) begin
      o_ss_req.chan   = i_reg.wdata[5:0];
      o_ss_req.len_m1 = i_reg.wdata[8+:SS_LEN_W];
    end
  end

  assign o_ss_start = wr_glob && {i_reg.addr[11:2], 2'b00} == 12'(REG_LOOP_SS_CTRL)
      && i_reg.wdata[31];

  assign o_lock = lock_r;
  assign o_cl_thr = cn0_cfg_r[15:0];
  assign o_cn0_shift = cn0_cfg_r[19:16];
  assign o_bs_thr = bs_thr_r;

  // COEFFICIENT RAM
  // A fetch reads eight words on the read port in eight cycles. A host read waits for the port.
  logic coef_wr_en;
  logic [COEF_AW-1:0] coef_wr_addr;
  logic coef_rd_en;
  logic [COEF_AW-1:0] coef_rd_addr;
  logic [COEF_W-1:0] coef_rd_data;
  logic [3:0] fetch_r;  // words left to read
  chan_t fetch_chan_r;
  logic [2:0] fetch_word;
  logic fetch_rd;
  logic fetch_back_r;
  logic [2:0] fetch_back_word_r;
  logic host_rd_pend_r;
  logic host_rd_back_r;
  logic [COEF_AW-1:0] host_rd_addr_r;
  logic vec_back_r;
  coef_t [NUM_COEF-1:0] coef_r;

  assign coef_wr_en     = i_reg.vld && i_reg.we && req_coef;
  assign coef_wr_addr   = {req_ch, i_reg.addr[4:2]};
  assign fetch_word     = 3'(4'd8 - fetch_r);
  assign fetch_rd       = fetch_r != '0;
  assign coef_rd_en     = fetch_rd || host_rd_pend_r || i_vec_coef_rd;
  assign o_vec_coef_gnt = i_vec_coef_rd && !fetch_rd && !host_rd_pend_r;

  always_comb begin
    if (fetch_rd) coef_rd_addr = {fetch_chan_r, fetch_word};
    else if (host_rd_pend_r) coef_rd_addr = host_rd_addr_r;
    else coef_rd_addr = {i_vec_coef_chan, 3'(K_A)};
  end

  // A host write and a read of the same word in one cycle return the old word, which only
  // happens when firmware changes the coefficients of a running channel.
  chb_ram_1r1w #(
      .DEPTH          (NUM_CHAN * NUM_COEF),
      .WIDTH          (COEF_W),
      .CHECK_COLLISION(1'b0)
  ) u_coef (
      .i_clk    (i_clk),
      .i_wr_en  (coef_wr_en),
      .i_wr_addr(coef_wr_addr),
      .i_wr_data(i_reg.wdata[COEF_W-1:0]),
      .i_rd_en  (coef_rd_en),
      .i_rd_addr(coef_rd_addr),
      .o_rd_data(coef_rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_r        <= '0;
      fetch_back_r   <= 1'b0;
      host_rd_pend_r <= 1'b0;
      host_rd_back_r <= 1'b0;
      vec_back_r     <= 1'b0;
    end else begin
      if (i_coef_fetch) fetch_r <= 4'd8;
      else if (fetch_rd) fetch_r <= fetch_r - 1'b1;
      fetch_back_r <= fetch_rd;
      if (i_reg.vld && !i_reg.we && req_coef) host_rd_pend_r <= 1'b1;
      else if (!fetch_rd) host_rd_pend_r <= 1'b0;
      host_rd_back_r <= host_rd_pend_r && !fetch_rd;
      vec_back_r     <= o_vec_coef_gnt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_coef_fetch) fetch_chan_r <= i_coef_chan;
    if (i_reg.vld) host_rd_addr_r <= {req_ch, i_reg.addr[4:2]};
    fetch_back_word_r <= fetch_word;
    if (fetch_back_r) coef_r[fetch_back_word_r] <= coef_t'(coef_rd_data);
  end

  assign o_coef = coef_r;
  assign o_vec_coef_vld = vec_back_r;
  assign o_vec_coef = coef_t'(coef_rd_data);

  // READ AND RESPONSE
  logic rsp_vld_r;
  logic [31:0] rdata_r;
  logic [31:0] rdata;
  chan_stat_t st;

  assign st = stat_r[req_ch];

  always_comb begin
    rdata = '0;
    if (req_chan) begin
      unique case (req_word)
        LOOP_CFG_OFS: rdata = 32'(cfg_r[req_ch]);
        LOOP_CN0_OFS_OFS: rdata = 32'(cn0_ofs_r[req_ch]);
        LOOP_STATUS_OFS:
        rdata = {
          st.cn0,
          5'h0,
          st.refused,
          st.lock_lost,
          st.bs_offset,
          st.bs_valid,
          st.freewheel,
          st.cl,
          st.pl
        };
        default: rdata = '0;
      endcase
    end else if (req_glob) begin
      unique case ({
        i_reg.addr[11:2], 2'b00
      })
        12'(REG_LOOP_LOCK): rdata = lock_r;
        12'(REG_LOOP_CN0_CFG): rdata = 32'(cn0_cfg_r);
        12'(REG_LOOP_BSYNC): rdata = 32'(bs_thr_r);
        12'(REG_LOOP_LOST_LO): rdata = lost_bits[31:0];
        12'(REG_LOOP_LOST_HI): rdata = lost_bits[63:32];
        12'(REG_LOOP_SS_CTRL): rdata = {14'h0, ss_req_r.len_m1, 2'b00, ss_req_r.chan};
        12'(REG_LOOP_SS_STATUS):
        rdata = {
          i_ss_stat.metric,
          2'b00,
          i_ss_stat.offset,
          4'h0,
          i_ss_stat.tie,
          i_ss_stat.valid,
          i_ss_stat.done,
          i_ss_stat.busy
        };
        12'(REG_LOOP_SS_INFO): rdata = {5'h0, i_ss_stat.hist_cnt, 6'h0, i_ss_stat.sec};
        default: rdata = '0;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_vld_r <= 1'b0;
      rdata_r   <= '0;
    end else begin
      rsp_vld_r <= i_reg.vld && !(req_coef && !i_reg.we) && !req_vec;
      if (i_reg.vld) rdata_r <= rdata;
    end
  end

  always_comb begin
    o_reg.vld = rsp_vld_r || host_rd_back_r || i_vec_reg.vld;
    if (host_rd_back_r) o_reg.rdata = 32'(coef_rd_data);
    else if (i_vec_reg.vld) o_reg.rdata = i_vec_reg.rdata;
    else o_reg.rdata = rdata_r;
  end

  always_comb begin
    o_vec_reg     = i_reg;
    o_vec_reg.vld = i_reg.vld && req_vec;
  end

  // INTERRUPTS
  logic irq_lost_r;
  logic irq_refused_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_lost_r    <= 1'b0;
      irq_refused_r <= 1'b0;
    end else begin
      irq_lost_r    <= i_stat.vld && i_stat.lost;
      irq_refused_r <= i_refused.vld;
    end
  end

  assign o_irq_lost    = irq_lost_r;
  assign o_irq_refused = irq_refused_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  one_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reg.vld |=> !i_reg.vld);

  fetch_not_restarted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_coef_fetch |-> fetch_r == '0);

  host_read_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      host_rd_pend_r |-> ##[1:10] host_rd_back_r);
`endif

endmodule
