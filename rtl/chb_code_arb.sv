// Shared code RAM with its one port arbitrated between refills, priming, acquisition and host.
module chb_code_arb
  import chb_pkg::*;
  import chb_code_pkg::*;
#(
    parameter int HOST_GUARD = 32  // cycles a host access waits before it beats acquisition
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // correlator refill, always granted
    input  logic                    i_fill_vld,
    input  logic      [CRAM_AW-1:0] i_fill_addr,
    input  fill_tag_t               i_fill_tag,
    output logic                    o_fill_rvld,
    output fill_tag_t               o_fill_rtag,
    // secondary-code search of the loop engine
    input  logic                    i_ss_vld,
    input  logic      [CRAM_AW-1:0] i_ss_addr,
    output logic                    o_ss_gnt,
    output logic                    o_ss_rvld,
    // prime engine
    input  logic                    i_prime_vld,
    input  logic      [CRAM_AW-1:0] i_prime_addr,
    output logic                    o_prime_gnt,
    output logic                    o_prime_rvld,
    // acquisition replica
    input  logic                    i_acq_vld,
    input  logic      [CRAM_AW-1:0] i_acq_addr,
    output logic                    o_acq_ready,
    output logic                    o_acq_rvld,
    // host window, one access at a time
    input  logic                    i_host_vld,
    input  logic                    i_host_we,
    input  logic      [CRAM_AW-1:0] i_host_addr,
    input  logic      [       31:0] i_host_wdata,
    output logic                    o_host_done,
    output logic      [       31:0] o_host_rdata,
    // read data of every reader, one cycle after its grant
    output logic      [       31:0] o_rdata,
    output logic                    o_cram_wr_vld,
    output logic      [CRAM_AW-1:0] o_cram_wr_addr
);

  localparam int WAIT_W = 7;

  // HOST REQUEST
  logic               host_pend_r;
  logic               host_we_r;
  logic [CRAM_AW-1:0] host_addr_r;
  logic [       31:0] host_wdata_r;
  logic [ WAIT_W-1:0] host_wait_r;
  logic               host_urgent;

  // GRANTS
  logic               ss_gnt;
  logic               prime_gnt;
  logic               acq_gnt;
  logic               host_gnt;
  logic               ram_en;
  logic               ram_we;
  logic [CRAM_AW-1:0] ram_addr;

  // Past the guard the host goes ahead of priming and acquisition, never of a refill.
  assign host_urgent = host_pend_r && host_wait_r >= WAIT_W'(HOST_GUARD);

  // The search reads at most 32 words, so it goes ahead of priming and acquisition.
  always_comb begin
    ss_gnt    = 1'b0;
    prime_gnt = 1'b0;
    acq_gnt   = 1'b0;
    host_gnt  = 1'b0;
    if (i_fill_vld) begin
      // refill takes the port
    end else if (host_urgent) begin
      host_gnt = 1'b1;
    end else if (i_ss_vld) begin
      ss_gnt = 1'b1;
    end else if (i_prime_vld) begin
      prime_gnt = 1'b1;
    end else if (i_acq_vld) begin
      acq_gnt = 1'b1;
    end else if (host_pend_r) begin
      host_gnt = 1'b1;
    end
  end

  assign o_ss_gnt    = ss_gnt;
  assign o_prime_gnt = prime_gnt;
  assign o_acq_ready = !i_fill_vld && !host_urgent && !i_ss_vld && !i_prime_vld;

  always_comb begin
    ram_en   = 1'b1;
    ram_we   = 1'b0;
    ram_addr = i_fill_addr;
    if (ss_gnt) begin
      ram_addr = i_ss_addr;
    end else if (prime_gnt) begin
      ram_addr = i_prime_addr;
    end else if (acq_gnt) begin
      ram_addr = i_acq_addr;
    end else if (host_gnt) begin
      ram_addr = host_addr_r;
      ram_we   = host_we_r;
    end else if (!i_fill_vld) begin
      ram_en = 1'b0;
    end
  end

  chb_ram_sp #(
      .DEPTH(CRAM_WORDS),
      .WIDTH(32)
  ) u_cram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(host_wdata_r),
      .o_rdata(o_rdata)
  );

  // HOST STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_pend_r <= 1'b0;
      host_wait_r <= '0;
    end else begin
      if (i_host_vld) begin
        host_pend_r <= 1'b1;
        host_wait_r <= '0;
      end else if (host_gnt) begin
        host_pend_r <= 1'b0;
      end else if (host_pend_r && host_wait_r != '1) begin
        host_wait_r <= host_wait_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_host_vld) begin
      host_we_r    <= i_host_we;
      host_addr_r  <= i_host_addr;
      host_wdata_r <= i_host_wdata;
    end
  end

  // READ RETURNS
  // A host write is announced to the spectrum cache a cycle before it is acknowledged.
  logic host_gnt_r;
  logic host_read_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_fill_rvld   <= 1'b0;
      o_ss_rvld     <= 1'b0;
      o_prime_rvld  <= 1'b0;
      o_acq_rvld    <= 1'b0;
      host_gnt_r    <= 1'b0;
      host_read_r   <= 1'b0;
      o_host_done   <= 1'b0;
      o_cram_wr_vld <= 1'b0;
    end else begin
      o_fill_rvld   <= i_fill_vld;
      o_ss_rvld     <= ss_gnt;
      o_prime_rvld  <= prime_gnt;
      o_acq_rvld    <= acq_gnt;
      host_gnt_r    <= host_gnt;
      host_read_r   <= host_gnt && !host_we_r;
      o_host_done   <= host_gnt_r;
      o_cram_wr_vld <= host_gnt && host_we_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fill_vld) begin
      o_fill_rtag <= i_fill_tag;
    end
    if (host_gnt) begin
      o_cram_wr_addr <= host_addr_r;
    end
    if (host_gnt_r) begin
      o_host_rdata <= host_read_r ? o_rdata : '0;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_fill_vld, ss_gnt, prime_gnt, acq_gnt, host_gnt}
  ));

  host_one_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_host_vld |-> !host_pend_r);

  host_wait_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) host_pend_r |-> host_wait_r < 7'd64);

  acq_only_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acq_gnt |-> o_acq_ready && i_acq_vld);

  write_announced_before_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cram_wr_vld |=> o_host_done);

  refill_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_fill_vld));
`endif

endmodule
