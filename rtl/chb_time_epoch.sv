// Measurement epoch generator, two epoch slots and the epoch record stream.
module chb_time_epoch
  import chb_pkg::*;
#(
    parameter int GUARD = 6  // cycles the completion must hold after TIME_EPOCH_DONE moves
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_break,
    input  logic                  i_fe_running,
    input  logic                  i_en,
    input  sidx_t                 i_first,
    input  logic      [31:0]      i_per_int,
    input  logic      [15:0]      i_per_num,
    input  logic      [15:0]      i_per_den,
    input  widx_t                 i_wr_word,
    input  sidx_t                 i_progress_min,
    input  logic                  i_progress_vld,    // 0: no channel busy
    input  logic      [ 1:0][6:0] i_latch_cnt,
    input  logic                  i_latch_vld,
    input  latch_t                i_latch,
    output logic      [ 1:0]      o_epoch_vld,
    output sidx_t     [ 1:0]      o_epoch_idx,
    output logic      [ 1:0]      o_epoch_open,
    output sidx_t                 o_epoch_done,
    output logic                  o_epoch_done_vld,
    output sidx_t                 o_completed,
    output logic                  o_completed_vld,
    output logic      [ 1:0]      o_open_count,
    output logic                  o_overrun,
    output rec_word_t             o_rec,
    input  logic                  i_rec_ready
);

  localparam int ENTRY_W = CODE_PH_W + STREAM_W + GEN_W + SEC_W + KCNT_W + CYC_W + CARR_W;
  localparam int NEAR_W = 41;  // an epoch opens less than 2^41 words ahead of the writer
  localparam int GUARD_W = $clog2(GUARD + 1);

  typedef struct packed {
    code_ph_t          code_phase;
    stream_t           stream;
    gen_t              gen;
    logic [SEC_W-1:0]  sec_idx;
    logic [KCNT_W-1:0] kcnt;
    logic [CYC_W-1:0]  carr_cycles;
    logic [CARR_W-1:0] carr_frac;
  } entry_t;

  // GENERATOR
  // E_k steps by INT plus one whenever the remainder passes DEN. Each step takes three
  // cycles, far shorter than the 16 samples between two epochs at the shortest legal period.
  typedef enum logic [1:0] {
    GEN_READY,
    GEN_REM,
    GEN_LOW,
    GEN_HIGH
  } gen_state_e;

  gen_state_e                      gen_state_r;
  sidx_t                           gen_idx_r;
  logic       [15:0]               gen_k_r;
  logic       [15:0]               gen_rem_r;
  logic                            gen_caught_r;
  logic       [32:0]               gen_step_r;
  logic                            gen_carry_r;
  logic       [16:0]               rem_sum;
  logic       [15:0]               rem_wrap;
  logic       [32:0]               low_sum;
  logic                            gen_active;
  widx_t                           gen_gap;
  logic                            gen_ahead;
  logic       [15:0]               high_sum;
  widx_t                           gen_next_word;
  widx_t                           next_gap;
  logic                            gen_far_r;
  logic       [ 1:0]               gen_held;
  logic                            gen_behind;
  logic                            gen_open;
  logic                            gen_lost;
  logic                            gen_skip;

  // SLOTS
  logic       [ 1:0]               slot_vld_r;
  sidx_t      [ 1:0]               slot_idx_r;
  logic       [ 1:0][        15:0] slot_k_r;
  logic       [ 1:0][         6:0] slot_cnt_r;  // latches taken
  logic       [ 1:0][         6:0] slot_valid_cnt_r;  // entries with the valid bit set
  logic       [ 1:0][NUM_CHAN-1:0] slot_valid_bits_r;
  logic       [ 1:0]               slot_carried_r;  // record of a run before the last break
  logic                            oldest_r;
  logic                            free_slot;
  logic                            any_free;

  assign any_free  = !(slot_vld_r[0] && slot_vld_r[1]);
  assign free_slot = slot_vld_r[0];

  assign rem_sum    = {1'b0, gen_rem_r} + {1'b0, i_per_num};
  assign rem_wrap   = rem_sum[15:0] - i_per_den;
  assign low_sum    = {1'b0, gen_idx_r[31:0]} + gen_step_r;
  assign gen_active = gen_state_r == GEN_READY && i_en && i_fe_running && !i_break;
  assign gen_gap    = gen_idx_r[SIDX_W-1:LANE_W] - i_wr_word;
  assign gen_ahead  = !gen_gap[WIDX_W-1];
  assign high_sum   = gen_idx_r[SIDX_W-1:32] + 16'(gen_carry_r) + 16'(gen_step_r[32]);

  // FAR EPOCH
  // An epoch 2^41 words or more ahead of the writer waits. The compare is made a cycle early on
  // the word that gen_idx_r takes next, to keep it off the path from i_wr_word into the open
  // decision. The writer only moves on, so a gap found short in one cycle is short in the next.
  // GEN_LOW leaves a half-updated index that only GEN_HIGH follows, so its result is not used.
  always_comb begin
    if (!i_en || i_break) gen_next_word = i_first[SIDX_W-1:LANE_W];
    else if (gen_state_r == GEN_HIGH) gen_next_word = {high_sum, gen_idx_r[31:LANE_W]};
    else gen_next_word = gen_idx_r[SIDX_W-1:LANE_W];
  end

  assign next_gap = gen_next_word - i_wr_word;

  logic unused_gap;
  assign unused_gap = ^next_gap[NEAR_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) gen_far_r <= 1'b1;
    else gen_far_r <= next_gap[WIDX_W-1:NEAR_W] != '0;
  end

  // Setting the enable again starts the generator from EPOCH_FIRST while epochs of this run may
  // still be open, so every epoch up to the block of the latest open one is skipped without an
  // overrun. A block takes one latch a channel, which rules out two open epochs in one block. A
  // slot carried over a break holds an index of the old run and is left out.
  for (genvar s = 0; s < 2; s++) begin : g_gen_held
    assign gen_held[s] = slot_vld_r[s] && !slot_carried_r[s] && !widx_later(
        gen_idx_r[SIDX_W-1:LANE_W], slot_idx_r[s][SIDX_W-1:LANE_W]
    );
  end

  assign gen_behind = |gen_held;
  assign gen_open   = gen_active && gen_ahead && !gen_far_r && !gen_behind && any_free;
  assign gen_lost   = gen_active && !gen_ahead && !gen_behind && gen_caught_r;
  assign gen_skip   = gen_active && (gen_behind || (!gen_ahead && !gen_caught_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_state_r  <= GEN_READY;
      gen_idx_r    <= '0;
      gen_k_r      <= '0;
      gen_rem_r    <= '0;
      gen_caught_r <= 1'b0;
      gen_step_r   <= '0;
      gen_carry_r  <= 1'b0;
    end else if (!i_en || i_break) begin
      gen_state_r  <= GEN_READY;
      gen_idx_r    <= i_first;
      gen_k_r      <= '0;
      gen_rem_r    <= '0;
      gen_caught_r <= 1'b0;
    end else begin
      case (gen_state_r)
        GEN_READY: begin
          if (gen_open || gen_lost || gen_skip) begin
            gen_state_r <= GEN_REM;
          end
          if (gen_open) begin
            gen_caught_r <= 1'b1;
          end
        end
        GEN_REM: begin
          if (rem_sum >= {1'b0, i_per_den}) begin
            gen_rem_r  <= rem_wrap;
            gen_step_r <= {1'b0, i_per_int} + 33'd1;
          end else begin
            gen_rem_r  <= rem_sum[15:0];
            gen_step_r <= {1'b0, i_per_int};
          end
          gen_state_r <= GEN_LOW;
        end
        GEN_LOW: begin
          gen_idx_r[31:0] <= low_sum[31:0];
          gen_carry_r     <= low_sum[32];
          gen_state_r     <= GEN_HIGH;
        end
        default: begin
          gen_idx_r[SIDX_W-1:32] <= high_sum;
          gen_k_r <= gen_k_r + 1'b1;
          gen_state_r <= GEN_READY;
        end
      endcase
    end
  end

  // COMPLETION
  // TIME_EPOCH_DONE towards the scheduler moves as soon as the epoch looks complete, and the
  // epoch is taken as complete only if that still holds GUARD cycles later. A start judged
  // against the old value in those cycles then shows in the progress before the final check.
  typedef enum logic [1:0] {
    DONE_WAIT,
    DONE_GUARD,
    DONE_STREAM
  } done_state_e;

  done_state_e               done_state_r;
  logic        [GUARD_W-1:0] guard_r;
  logic        [        1:0] past_r;
  logic                      complete;
  sidx_t                     epoch_done_r;
  logic                      epoch_done_vld_r;
  sidx_t                     completed_r;
  logic                      completed_vld_r;
  logic                      stream_done;
  logic                      latch_take;
  sidx_t       [        1:0] slot_time;

  for (genvar s = 0; s < 2; s++) begin : g_slot_time
    assign slot_time[s] = {slot_idx_r[s][SIDX_W-2:0], 1'b0};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      past_r <= '0;
    end else begin
      // A slot opened this cycle gets its compare from the next cycle on, which the valid bit of
      // this cycle gives without the open decision on the path from i_wr_word. Until the ring
      // writer has passed the epoch a start before it can still be armed, even with every
      // channel idle. The progress comes in time units, the wide index, so it is compared with 2E.
      for (int s = 0; s < 2; s++) begin
        past_r[s] <= (!i_progress_vld || sidx_later(i_progress_min, slot_time[s])) &&
            widx_later(i_wr_word, slot_idx_r[s][SIDX_W-1:LANE_W]) && slot_vld_r[s];
      end
    end
  end

  assign complete = slot_vld_r[oldest_r] && past_r[oldest_r] &&
                    slot_cnt_r[oldest_r] == i_latch_cnt[oldest_r] &&
                    !(latch_take && i_latch.slot == oldest_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_state_r     <= DONE_WAIT;
      guard_r          <= '0;
      epoch_done_r     <= '0;
      epoch_done_vld_r <= 1'b0;
      completed_r      <= '0;
      completed_vld_r  <= 1'b0;
    end else begin
      if (i_break) begin
        epoch_done_vld_r <= 1'b0;
        completed_vld_r  <= 1'b0;
      end
      case (done_state_r)
        DONE_WAIT: begin
          if (complete && !i_break) begin
            epoch_done_r     <= slot_idx_r[oldest_r];
            epoch_done_vld_r <= 1'b1;
            guard_r          <= GUARD_W'(GUARD);
            done_state_r     <= DONE_GUARD;
          end
        end
        DONE_GUARD: begin
          // A failed guard hands the judge the last epoch that did complete, so starts up to the
          // epoch that only looked complete are accepted again.
          if (i_break || !complete) begin
            epoch_done_r     <= completed_r;
            epoch_done_vld_r <= completed_vld_r && !i_break;
            done_state_r     <= DONE_WAIT;
          end else if (guard_r == '0) begin
            completed_r     <= slot_idx_r[oldest_r];
            completed_vld_r <= 1'b1;
            done_state_r    <= DONE_STREAM;
          end else begin
            guard_r <= guard_r - 1'b1;
          end
        end
        default: begin
          if (stream_done) begin
            done_state_r <= DONE_WAIT;
          end
        end
      endcase
    end
  end

  // SLOT STATE
  logic streaming;
  logic latch_was_valid;
  assign streaming = done_state_r == DONE_STREAM;
  assign latch_was_valid = slot_valid_bits_r[i_latch.slot][i_latch.chan];
  assign latch_take = i_latch_vld && slot_vld_r[i_latch.slot] &&
                      !(streaming && i_latch.slot == oldest_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_vld_r        <= '0;
      slot_idx_r        <= '0;
      slot_k_r          <= '0;
      slot_cnt_r        <= '0;
      slot_valid_cnt_r  <= '0;
      slot_valid_bits_r <= '0;
      slot_carried_r    <= '0;
      oldest_r          <= 1'b0;
    end else begin
      // A second latch of a channel replaces its entry, so the valid count follows the change
      // of that channel's valid bit rather than the number of latches.
      if (latch_take) begin
        slot_cnt_r[i_latch.slot]                      <= slot_cnt_r[i_latch.slot] + 1'b1;
        slot_valid_bits_r[i_latch.slot][i_latch.chan] <= i_latch.valid;
        if (i_latch.valid && !latch_was_valid) begin
          slot_valid_cnt_r[i_latch.slot] <= slot_valid_cnt_r[i_latch.slot] + 1'b1;
        end else if (!i_latch.valid && latch_was_valid) begin
          slot_valid_cnt_r[i_latch.slot] <= slot_valid_cnt_r[i_latch.slot] - 1'b1;
        end
      end

      if (stream_done) begin
        slot_vld_r[oldest_r] <= 1'b0;
        oldest_r             <= !oldest_r;
      end

      // A break drops every open epoch except one whose record is already on its way.
      if (i_break) begin
        for (int s = 0; s < 2; s++) begin
          if (streaming && oldest_r == s[0]) begin
            slot_carried_r[s] <= 1'b1;
          end else begin
            slot_vld_r[s] <= 1'b0;
          end
        end
      end else if (gen_open) begin
        slot_vld_r[free_slot]        <= 1'b1;
        slot_carried_r[free_slot]    <= 1'b0;
        slot_idx_r[free_slot]        <= gen_idx_r;
        slot_k_r[free_slot]          <= gen_k_r;
        slot_cnt_r[free_slot]        <= '0;
        slot_valid_cnt_r[free_slot]  <= '0;
        slot_valid_bits_r[free_slot] <= '0;
        if (slot_vld_r == 2'b00) begin
          oldest_r <= free_slot;
        end
      end
    end
  end

  logic [1:0] open_r;
  logic       overrun_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r    <= '0;
      overrun_r <= 1'b0;
    end else begin
      open_r    <= gen_open ? (free_slot ? 2'b10 : 2'b01) : 2'b00;
      overrun_r <= gen_lost;
    end
  end

  // ENTRY RAM
  entry_t latch_entry;
  entry_t read_entry;
  logic read_en;
  logic [CHAN_W-1:0] read_chan;
  logic [ENTRY_W-1:0] read_data;

  assign latch_entry = '{
          code_phase: i_latch.code_phase,
          stream: i_latch.stream,
          gen: i_latch.gen,
          sec_idx: i_latch.sec_idx,
          kcnt: i_latch.kcnt,
          carr_cycles: i_latch.carr_cycles,
          carr_frac: i_latch.carr_frac
      };

  chb_ram_1r1w #(
      .DEPTH(2 * NUM_CHAN),
      .WIDTH(ENTRY_W)
  ) u_entries (
      .i_clk    (i_clk),
      .i_wr_en  (latch_take),
      .i_wr_addr({i_latch.slot, i_latch.chan}),
      .i_wr_data(latch_entry),
      .i_rd_en  (read_en),
      .i_rd_addr({oldest_r, read_chan}),
      .o_rd_data(read_data)
  );

  assign read_entry = entry_t'(read_data);

  // RECORD STREAM
  // Entry c is read while word 2 of entry c - 1 is loaded, and the RAM output holds it for
  // the three words of the entry.
  typedef enum logic [1:0] {
    REC_HEADER,
    REC_INDEX,
    REC_ENTRY
  } rec_part_e;

  rec_part_e              part_r;
  logic      [CHAN_W-1:0] chan_r;
  logic      [       1:0] word_r;
  logic                   stream_start_r;
  rec_word_t              out_r;
  logic                   advance;
  logic                   load;
  logic      [AXI_DW-1:0] next_data;
  logic                   next_sop;
  logic                   next_eop;
  logic                   entry_valid;
  rec_hdr_t               header;

  assign advance = !out_r.vld || i_rec_ready;
  assign load = streaming && stream_start_r && advance;
  assign entry_valid = slot_valid_bits_r[oldest_r][chan_r];

  assign header = '{
          spec: 16'(slot_valid_cnt_r[oldest_r]),
          seq: '0,
          rsvd: '0,
          len: REC_LEN_W'(REC_EPOCH_WORDS),
          rtype: REC_EPOCH
      };

  always_comb begin
    next_sop  = 1'b0;
    next_eop  = 1'b0;
    next_data = '0;
    read_en   = 1'b0;
    read_chan = chan_r;
    case (part_r)
      REC_HEADER: begin
        next_sop  = 1'b1;
        next_data = header;
      end
      REC_INDEX: begin
        next_data = {slot_k_r[oldest_r], slot_idx_r[oldest_r]};
        read_en   = load;
        read_chan = '0;
      end
      default: begin
        if (entry_valid) begin
          case (word_r)
            2'd0:
            next_data = {
              read_entry.sec_idx,
              2'b00,
              read_entry.gen,
              read_entry.stream[0],
              1'b1,
              read_entry.code_phase
            };
            2'd1: next_data = {read_entry.carr_cycles, read_entry.kcnt};
            default: next_data = {31'h0000_0000, read_entry.stream[1], read_entry.carr_frac};
          endcase
        end
        next_eop  = word_r == 2'd2 && chan_r == CHAN_W'(NUM_CHAN - 1);
        read_en   = load && word_r == 2'd2 && !next_eop;
        read_chan = chan_r + 1'b1;
      end
    endcase
  end

  assign stream_done = load && next_eop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_r         <= REC_HEADER;
      chan_r         <= '0;
      word_r         <= '0;
      stream_start_r <= 1'b0;
      out_r          <= '0;
    end else begin
      stream_start_r <= streaming && !stream_done;
      if (advance) begin
        out_r.vld <= load;
      end
      if (load) begin
        out_r.sop  <= next_sop;
        out_r.eop  <= next_eop;
        out_r.data <= next_data;
        case (part_r)
          REC_HEADER: part_r <= REC_INDEX;
          REC_INDEX: begin
            part_r <= REC_ENTRY;
            chan_r <= '0;
            word_r <= '0;
          end
          default: begin
            if (word_r == 2'd2) begin
              word_r <= '0;
              chan_r <= chan_r + 1'b1;
              if (next_eop) begin
                part_r <= REC_HEADER;
              end
            end else begin
              word_r <= word_r + 1'b1;
            end
          end
        endcase
      end
    end
  end

  // OUTPUTS
  assign o_epoch_vld      = slot_vld_r & ~(streaming ? (oldest_r ? 2'b10 : 2'b01) : 2'b00);
  assign o_epoch_idx      = slot_idx_r;
  assign o_epoch_open     = open_r;
  assign o_epoch_done     = epoch_done_r;
  assign o_epoch_done_vld = epoch_done_vld_r;
  assign o_completed      = completed_r;
  assign o_completed_vld  = completed_vld_r;
  assign o_open_count     = 2'(slot_vld_r[0]) + 2'(slot_vld_r[1]);
  assign o_overrun        = overrun_r;
  assign o_rec            = out_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  rec_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec.vld && !i_rec_ready |=> o_rec.vld && $stable(
      o_rec.data
  ) && $stable(
      o_rec.sop
  ) && $stable(
      o_rec.eop
  ));

  latch_count_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_cnt_r[0] <= 7'(NUM_CHAN) && slot_cnt_r[1] <= 7'(NUM_CHAN));

  valid_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_valid_cnt_r[0] == 7'($countones(
      slot_valid_bits_r[0]
  )) && slot_valid_cnt_r[1] == 7'($countones(
      slot_valid_bits_r[1]
  )));

  done_not_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_state_r == DONE_WAIT && epoch_done_vld_r |->
      completed_vld_r && epoch_done_r == completed_r);

  // A slot carried over a break is the earlier whatever its index.
  slots_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_vld_r == 2'b11 && !slot_carried_r[oldest_r] |-> widx_earlier(
      slot_idx_r[oldest_r][SIDX_W-1:LANE_W], slot_idx_r[!oldest_r][SIDX_W-1:LANE_W]
  ));

  carried_is_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |(slot_vld_r & slot_carried_r) |->
      streaming && (slot_vld_r & slot_carried_r) == (oldest_r ? 2'b10 : 2'b01));

  open_only_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gen_open |-> !slot_vld_r[free_slot]);

  open_near_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      gen_open |-> gen_gap[WIDX_W-1:NEAR_W] == '0);
`endif

endmodule
