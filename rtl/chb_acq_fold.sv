// Coherent fold into two bin buffers, row maximum, normalization and frame read-out.
module chb_acq_fold
  import chb_acq_pkg::*;
  import chb_acq_core_pkg::*;
#(
    // Cycles from a row start to the write of its bin 0, which the data row source keeps
    parameter int START_TO_WRITE = 7,
    parameter int MIN_FRAME_W    = 10  // bins of the smallest frame, log2
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_flush,
    input  logic        i_start,
    input  frame_info_t i_info,
    output logic        o_start_ok,  // a data row may start in this cycle
    output logic        o_idle,
    input  bin_t        i_bin,
    output fft_pt_t     o_pt
);

  localparam int PAIR_W = 2 * BIN_W;

  // BUFFER STATE
  // A buffer is busy from its row start to its last write, then full until its read-out starts.
  logic        [       1:0] busy_r;
  logic        [       1:0] full_r;
  logic                     fill_ptr_r;  // buffer of the next row start
  logic                     in_buf_r;  // buffer of the bins arriving now
  logic                     rd_ptr_r;  // buffer of the next read-out
  frame_info_t [       1:0] info_r;

  // READ-OUT STATE
  logic                     rd_act_r;
  logic                     rd_buf_r;
  logic        [FFT_AW-1:0] rd_bin_r;
  logic        [FFT_AW-1:0] rd_last_r;
  logic                     rd_go;
  frame_info_t              rd_info_r;  // the next row may already own the buffer's info slot
  logic                     rd_end;

  // The read-out reads bin rd_bin_r now and bin rd_bin_r + START_TO_WRITE when the new row
  // writes its bin 0. The two must sit in different parity banks.
  logic                     rd_same;
  logic                     rd_clear;

  assign rd_same = rd_act_r && rd_buf_r == fill_ptr_r;
  assign rd_clear   = 32'(rd_bin_r) + START_TO_WRITE > 32'(rd_last_r)
                      || rd_bin_r[0] != START_TO_WRITE[0];
  assign o_start_ok = !busy_r[fill_ptr_r] && !full_r[fill_ptr_r] && (!rd_same || rd_clear);

  // FOLD STAGE 0: read of the earlier periods
  logic        [      1:0][       1:0]             ram_en;
  logic        [      1:0][       1:0]             ram_we;
  logic        [      1:0][       1:0][BUF_AW-1:0] ram_addr;
  logic        [      1:0][PAIR_W-1:0]             ram_wdata;
  logic        [      1:0][       1:0][PAIR_W-1:0] ram_rdata;

  bin_t                                            f1_r;
  logic                                            f1_buf_r;
  bin_t                                            f2_r;
  logic                                            f2_buf_r;
  logic signed [BIN_W-1:0]                         f2_old_re_r;
  logic signed [BIN_W-1:0]                         f2_old_im_r;
  bin_t                                            f3_r;
  logic                                            f3_buf_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f1_r.vld <= 1'b0;
      f2_r.vld <= 1'b0;
      f3_r.vld <= 1'b0;
    end else begin
      f1_r.vld <= i_bin.vld && !i_flush;
      f2_r.vld <= f1_r.vld && !i_flush;
      f3_r.vld <= f2_r.vld && !i_flush;
    end
  end

  // FOLD STAGE 1: old value back
  always_ff @(posedge i_clk) begin
    {f1_r.bin, f1_r.first, f1_r.last, f1_r.row_end, f1_r.re, f1_r.im} <= {
      i_bin.bin, i_bin.first, i_bin.last, i_bin.row_end, i_bin.re, i_bin.im
    };
    f1_buf_r <= in_buf_r;
  end

  // FOLD STAGE 2: sum
  always_ff @(posedge i_clk) begin
    {f2_r.bin, f2_r.first, f2_r.last, f2_r.row_end, f2_r.re, f2_r.im} <= {
      f1_r.bin, f1_r.first, f1_r.last, f1_r.row_end, f1_r.re, f1_r.im
    };
    f2_buf_r <= f1_buf_r;
    if (f1_r.first) begin
      f2_old_re_r <= '0;
      f2_old_im_r <= '0;
    end else begin
      {f2_old_im_r, f2_old_re_r} <= ram_rdata[f1_buf_r][f1_r.bin[0]];
    end
  end

  // FOLD STAGE 3: write
  always_ff @(posedge i_clk) begin
    {f3_r.bin, f3_r.first, f3_r.last, f3_r.row_end} <= {
      f2_r.bin, f2_r.first, f2_r.last, f2_r.row_end
    };
    f3_r.re <= f2_r.re + f2_old_re_r;
    f3_r.im <= f2_r.im + f2_old_im_r;
    f3_buf_r <= f2_buf_r;
  end

  // RAM PORTS
  // Per bank one access a cycle: the fold read at stage 0, the fold write at stage 3 (three
  // bins later, so the other parity) and the read-out, which never shares a bank with either.
  always_comb begin
    ram_en    = '0;
    ram_we    = '0;
    ram_addr  = '0;
    ram_wdata = '0;
    for (int b = 0; b < 2; b++) begin
      ram_wdata[b] = {f3_r.im, f3_r.re};
    end
    if (i_bin.vld && !i_bin.first) begin
      ram_en[in_buf_r][i_bin.bin[0]]   = 1'b1;
      ram_addr[in_buf_r][i_bin.bin[0]] = i_bin.bin[FFT_AW-1:1];
    end
    if (f3_r.vld) begin
      ram_en[f3_buf_r][f3_r.bin[0]]   = 1'b1;
      ram_we[f3_buf_r][f3_r.bin[0]]   = 1'b1;
      ram_addr[f3_buf_r][f3_r.bin[0]] = f3_r.bin[FFT_AW-1:1];
    end
    if (rd_act_r) begin
      ram_en[rd_buf_r][rd_bin_r[0]]   = 1'b1;
      ram_addr[rd_buf_r][rd_bin_r[0]] = rd_bin_r[FFT_AW-1:1];
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_buf
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      chb_ram_sp #(
          .DEPTH(BUF_WORDS),
          .WIDTH(PAIR_W)
      ) u_bank (
          .i_clk  (i_clk),
          .i_en   (ram_en[b][bank]),
          .i_we   (ram_we[b][bank]),
          .i_addr (ram_addr[b][bank]),
          .i_wdata(ram_wdata[b]),
          .o_rdata(ram_rdata[b][bank])
      );
    end
  end

  // ROW MAXIMUM AND EXPONENT
  // The exponent is taken with the last bin's maximum, before the row's buffer can start again.
  logic [BIN_W-1:0]            abs_re;
  logic [BIN_W-1:0]            abs_im;
  logic                        mx_vld_r;
  logic                        mx_buf_r;
  logic [BIN_W-1:0]            mx_val_r;
  logic                        mx_end_r;
  logic [      1:0][BIN_W-1:0] row_max_r;
  logic [BIN_W-1:0]            final_max;
  logic [      1:0][EXP_W-1:0] exp_r;

  assign abs_re    = f3_r.re[BIN_W-1] ? BIN_W'(-f3_r.re) : BIN_W'(f3_r.re);
  assign abs_im    = f3_r.im[BIN_W-1] ? BIN_W'(-f3_r.im) : BIN_W'(f3_r.im);
  assign final_max = mx_val_r > row_max_r[mx_buf_r] ? mx_val_r : row_max_r[mx_buf_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mx_vld_r <= 1'b0;
    end else begin
      mx_vld_r <= f3_r.vld && f3_r.last && !i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    mx_buf_r <= f3_buf_r;
    mx_val_r <= abs_re > abs_im ? abs_re : abs_im;
    mx_end_r <= f3_r.row_end;
    for (int b = 0; b < 2; b++) begin
      if (i_start && fill_ptr_r == 1'(b)) begin
        row_max_r[b] <= '0;
      end else if (mx_vld_r && mx_buf_r == 1'(b) && mx_val_r > row_max_r[b]) begin
        row_max_r[b] <= mx_val_r;
      end
    end
    if (mx_vld_r && mx_end_r) begin
      exp_r[mx_buf_r] <= frame_exp(final_max, info_r[mx_buf_r].code_row);
    end
  end

  // ROW ENERGY AND GAIN
  // The gain is taken a cycle after the exponent, once the last square is in the energy.
  localparam int SQ_W = 2 * BIN_W - 1;  // b_I^2 + b_Q^2 of a bin, at most 2 * 360^2
  localparam int ENERGY_W = SQ_W + FFT_AW;

  logic [SQ_W-1:0]               sq_r;
  logic [     1:0][ENERGY_W-1:0] energy_r;
  logic                          gain_vld_r;
  logic                          gain_buf_r;
  logic [     1:0][  GAIN_W-1:0] gain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gain_vld_r <= 1'b0;
    end else begin
      gain_vld_r <= mx_vld_r && mx_end_r && !i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    sq_r       <= SQ_W'(SQ_W'(f3_r.re) * SQ_W'(f3_r.re) + SQ_W'(f3_r.im) * SQ_W'(f3_r.im));
    gain_buf_r <= mx_buf_r;
    for (int b = 0; b < 2; b++) begin
      if (i_start && fill_ptr_r == 1'(b)) begin
        energy_r[b] <= '0;
      end else if (mx_vld_r && mx_buf_r == 1'(b)) begin
        energy_r[b] <= energy_r[b] + ENERGY_W'(sq_r);
      end
    end
    if (gain_vld_r) begin
      gain_r[gain_buf_r] <= info_r[gain_buf_r].code_row ? '0 :
          frame_gain(energy_r[gain_buf_r], exp_r[gain_buf_r], info_r[gain_buf_r].size);
    end
  end

  // Largest g up to 3 with E * 4^(s0 + g) below 2^(33 + log2 B), from the bit length of E
  function automatic logic [GAIN_W-1:0] frame_gain(input logic [ENERGY_W-1:0] energy,
                                                   input logic [EXP_W-1:0] exp,
                                                   input logic [FFT_SIZE_W-1:0] size);
    int length;
    int room;
    length = 0;
    for (int bit_index = 0; bit_index < ENERGY_W; bit_index++) begin
      if (energy[bit_index]) begin
        length = bit_index + 1;
      end
    end
    room = ((33 + 10 + 32'(size) - length) >> 1) - 32'(exp);
    return room >= 3 ? GAIN_W'(3) : room <= 0 ? '0 : GAIN_W'(room);
  endfunction

  // Largest s up to 15 with max * 2^s below 2^16, or at most 2^15 for a code row
  function automatic logic [EXP_W-1:0] frame_exp(input logic [BIN_W-1:0] value,
                                                 input logic code_row);
    logic [EXP_W-1:0] width;
    logic             power_of_two;
    width        = '0;
    power_of_two = (value & (value - 1'b1)) == '0;
    for (int bit_index = 0; bit_index < BIN_W; bit_index++) begin
      if (value[bit_index]) begin
        width = EXP_W'(bit_index + 1);
      end
    end
    if (value == '0) begin
      return EXP_W'(15);
    end
    return code_row && !power_of_two ? EXP_W'(15 - 32'(width)) : EXP_W'(16 - 32'(width));
  endfunction

  // BUFFER CONTROL
  assign rd_go  = full_r[rd_ptr_r] && (!rd_act_r || rd_end);
  assign rd_end = rd_act_r && rd_bin_r == rd_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      busy_r     <= '0;
      full_r     <= '0;
      fill_ptr_r <= 1'b0;
      in_buf_r   <= 1'b0;
      rd_ptr_r   <= 1'b0;
      rd_act_r   <= 1'b0;
    end else begin
      if (i_start) begin
        busy_r[fill_ptr_r] <= 1'b1;
        fill_ptr_r         <= !fill_ptr_r;
      end
      if (i_bin.vld && i_bin.row_end) begin
        in_buf_r <= !in_buf_r;
      end
      // The last write of a row marks it full, so the read-out starts two cycles later and the
      // exponent is ready for its second stage.
      if (f3_r.vld && f3_r.row_end) begin
        busy_r[f3_buf_r] <= 1'b0;
        full_r[f3_buf_r] <= 1'b1;
      end
      if (rd_go) begin
        full_r[rd_ptr_r] <= 1'b0;
        rd_ptr_r         <= !rd_ptr_r;
        rd_act_r         <= 1'b1;
      end else if (rd_end) begin
        rd_act_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      info_r[fill_ptr_r] <= i_info;
    end
    if (rd_go) begin
      rd_info_r <= info_r[rd_ptr_r];
      rd_buf_r  <= rd_ptr_r;
      rd_bin_r  <= '0;
      rd_last_r <= FFT_AW'((1 << (MIN_FRAME_W + 32'(info_r[rd_ptr_r].size))) - 1);
    end else if (rd_act_r) begin
      rd_bin_r <= rd_bin_r + 1'b1;
    end
  end

  // READ-OUT
  logic                     o1_vld_r;
  logic                     o1_buf_r;
  logic        [FFT_AW-1:0] o1_bin_r;
  logic                     o1_last_r;
  frame_info_t              o1_info_r;
  fft_pt_t                  pt_r;
  logic signed [ BIN_W-1:0] o1_re;
  logic signed [ BIN_W-1:0] o1_im;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o1_vld_r <= 1'b0;
      pt_r.vld <= 1'b0;
    end else begin
      o1_vld_r <= rd_act_r && !i_flush;
      pt_r.vld <= o1_vld_r && !i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    o1_buf_r  <= rd_buf_r;
    o1_info_r <= rd_info_r;
    o1_bin_r  <= rd_bin_r;
    o1_last_r <= rd_end;
  end

  assign {o1_im, o1_re} = ram_rdata[o1_buf_r][o1_bin_r[0]];

  always_ff @(posedge i_clk) begin
    pt_r.sop      <= o1_bin_r == '0;
    pt_r.eop      <= o1_last_r;
    pt_r.code_row <= o1_info_r.code_row;
    pt_r.slot     <= o1_info_r.slot;
    pt_r.size     <= o1_info_r.size;
    pt_r.tag      <= o1_info_r.tag;
    pt_r.exp      <= '{s0: exp_r[o1_buf_r], gain: gain_r[o1_buf_r]};
    pt_r.re       <= FFT_DW'(o1_re) <<< exp_r[o1_buf_r];
    pt_r.im       <= FFT_DW'(o1_im) <<< exp_r[o1_buf_r];
  end

  assign o_pt   = pt_r;
  assign o_idle = busy_r == '0 && full_r == '0 && !rd_act_r && !o1_vld_r && !pt_r.vld;

  logic unused_fold;
  assign unused_fold = ^{f2_r.first, f3_r.first};

  // ASSERTIONS
`ifndef SYNTHESIS
  one_access_per_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_bin.vld && !i_bin.first && f3_r.vld && in_buf_r == f3_buf_r
        && i_bin.bin[0] == f3_r.bin[0])
      && !(rd_act_r && f3_r.vld && rd_buf_r == f3_buf_r && rd_bin_r[0] == f3_r.bin[0])
      && !(rd_act_r && i_bin.vld && !i_bin.first && rd_buf_r == in_buf_r
           && rd_bin_r[0] == i_bin.bin[0]));

  frame_continuous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_pt.vld && !o_pt.eop |=> o_pt.vld && !o_pt.sop);

  frame_starts_with_sop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) o_pt.vld && !$past(
      o_pt.vld
  ) |-> o_pt.sop);

  start_only_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> !busy_r[fill_ptr_r] && !full_r[fill_ptr_r]);

  readout_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      f3_r.vld && f3_r.row_end |=> rd_go);

  point_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pt.vld |-> o_pt.re < 18'sd65536 && o_pt.re >= -18'sd65536
                   && o_pt.im < 18'sd65536 && o_pt.im >= -18'sd65536);
`endif

endmodule
