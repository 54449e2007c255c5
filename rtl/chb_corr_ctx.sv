// Channel context RAM of the correlator with its prefetch into slots and write-back.
module chb_corr_ctx
  import chb_pkg::*;
#(
    parameter  int CTX_SLOTS = 6,                 // prefetched and in-flight run contexts
    parameter  int WIDTH     = 8,                 // context bits
    localparam int SLOT_W    = $clog2(CTX_SLOTS)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  chan_evt_t              i_pf,
    // Block entering the correlator
    input  logic                   i_blk_vld,
    input  logic                   i_blk_first,
    input  chan_t                  i_blk_chan,
    output logic      [SLOT_W-1:0] o_blk_slot,
    // Context of a run's last block leaving the correlator
    input  logic                   i_wb_vld,
    input  chan_t                  i_wb_chan,
    input  logic                   i_wb_active,
    input  logic      [ WIDTH-1:0] i_wb_data,
    // Slot fill from the RAM
    output logic                   o_fill,
    output logic      [SLOT_W-1:0] o_fill_slot,
    output logic                   o_fill_active,
    output logic      [ WIDTH-1:0] o_fill_data,
    output chan_evt_t              o_retire
);

  typedef logic [SLOT_W-1:0] slot_t;

  slot_t                    pf_ptr_r;
  slot_t                    run_ptr_r;
  logic      [    SLOT_W:0] used_r;
  slot_t                    run_slot_r;
  logic                     pf_pend_r;
  chan_t                    pf_chan_r;
  slot_t                    pf_slot_r;
  logic                     fill_r;
  slot_t                    fill_slot_r;
  logic                     fill_active_r;
  logic      [NUM_CHAN-1:0] chan_active_r;
  chan_t                    ent_chan_r    [CTX_SLOTS];
  chan_evt_t                retire_r;
  logic                     ram_read;
  logic                     ram_write;

  assign o_blk_slot = i_blk_first ? run_ptr_r : run_slot_r;

  // PREFETCH AND WRITE-BACK
  function automatic slot_t slot_inc(slot_t slot);
    return slot == slot_t'(CTX_SLOTS - 1) ? '0 : slot + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pf_ptr_r   <= '0;
      run_ptr_r  <= '0;
      used_r     <= '0;
      run_slot_r <= '0;
      pf_pend_r  <= 1'b0;
      fill_r     <= 1'b0;
    end else begin
      if (i_pf.vld) begin
        pf_ptr_r  <= slot_inc(pf_ptr_r);
        pf_pend_r <= 1'b1;
      end else if (ram_read) begin
        pf_pend_r <= 1'b0;
      end
      if (i_blk_vld && i_blk_first) begin
        run_ptr_r  <= slot_inc(run_ptr_r);
        run_slot_r <= run_ptr_r;
      end
      used_r <= used_r + (SLOT_W + 1)'(i_pf.vld) - (SLOT_W + 1)'(ram_write);
      fill_r <= ram_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_pf.vld) begin
      pf_chan_r            <= i_pf.chan;
      pf_slot_r            <= pf_ptr_r;
      ent_chan_r[pf_ptr_r] <= i_pf.chan;
    end
    if (ram_read) begin
      fill_slot_r   <= pf_slot_r;
      fill_active_r <= chan_active_r[pf_chan_r];
    end
  end

  // The write-back wins the port and a waiting prefetch reads in the next cycle, which is still
  // well inside the prefetch lead.
  assign ram_write = i_wb_vld;
  assign ram_read  = pf_pend_r && !ram_write;

  // The active flags sit in flops beside the RAM so that a reset leaves every channel idle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chan_active_r <= '0;
    end else if (ram_write) begin
      chan_active_r[i_wb_chan] <= i_wb_active;
    end
  end

  chb_ram_sp #(
      .DEPTH(NUM_CHAN),
      .WIDTH(WIDTH)
  ) u_ctx_ram (
      .i_clk  (i_clk),
      .i_en   (ram_read || ram_write),
      .i_we   (ram_write),
      .i_addr (ram_write ? i_wb_chan : pf_chan_r),
      .i_wdata(i_wb_data),
      .o_rdata(o_fill_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_r <= '0;
    end else begin
      retire_r.vld  <= ram_write;
      retire_r.chan <= i_wb_chan;
    end
  end

  assign o_fill        = fill_r;
  assign o_fill_slot   = fill_slot_r;
  assign o_fill_active = fill_active_r;
  assign o_retire      = retire_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  prefetch_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pf.vld |-> !pf_pend_r && used_r < (SLOT_W + 1)'(CTX_SLOTS));

  context_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_blk_vld && i_blk_first |-> run_ptr_r != pf_ptr_r && !pf_pend_r && !fill_r &&
      ent_chan_r[run_ptr_r] == i_blk_chan);
`endif

endmodule
