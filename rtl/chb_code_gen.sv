// One step of a channel's chip generator: shift the window, append new chips and take a refill.
module chb_code_gen
  import chb_pkg::*;
  import chb_code_pkg::*;
(
    input  code_ctx_t                   i_ctx,
    // verilator lint_off UNUSEDSIGNAL
    // The memory-code base, spacing and BOC are used outside the generator.
    input  code_cfg_t                   i_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      [      ADV_W-1:0] i_advance,
    input  logic                        i_mem_vld,
    input  logic      [           31:0] i_mem_data,
    input  logic      [CHUNK_LEN_W-1:0] i_mem_len,
    input  logic                        i_sec_vld,
    input  logic      [           31:0] i_sec_data,
    output code_ctx_t                   o_ctx,
    output logic                        o_mem_underrun,
    output logic                        o_sec_underrun
);

  localparam int STEPS = MAX_ADVANCE;

  logic [LFSR_W-1:0] g1_state[STEPS+1];
  logic [LFSR_W-1:0] g2_state[STEPS+1];
  logic [NOISE_W-1:0] noise_state[STEPS+1];
  logic [STEPS-1:0] primary;
  logic [STEPS-1:0] crossed;
  logic [STEPS-1:0] chips;
  logic [STEPS-1:0] noise_bits;
  logic [SEC_W-1:0] sec_idx_next;
  logic sec_bit_cur;
  logic sec_bit_nxt;
  logic wrapped;
  logic [CODE_INT_W-1:0] rem_left;
  logic [CODE_INT_W-1:0] rem_wrapped;
  logic [CODE_INT_W-1:0] len_less[MAX_ADVANCE];  // the period length less 0 to 3 chips
  logic [1:0] past_end;  // chips taken beyond the period end
  logic [3:0][CODE_INT_W-1:0] short_less;  // SC less 0 to 3 chips
  logic [CODE_INT_W-1:0] g1_left;
  logic [2*STEPS-1:0] g1_ahead;  // G1 reloads after each of the next eight chips
  logic [FILL_W-1:0] fill_left;
  logic [31:0] chunk;
  logic [MBUF_W-1:0] chunk_placed;
  logic [WIN_CHIPS+STEPS-1:0] win_ext;
  logic [WIN_CHIPS+STEPS-1:0] noise_ext;

  // SECONDARY BITS
  assign sec_idx_next = i_ctx.sec_idx_nxt;
  assign sec_bit_cur  = i_cfg.sec_en && i_ctx.sec_bit;
  assign sec_bit_nxt  = i_cfg.sec_en && i_ctx.sec_bit_nxt;

  // FOUR CHIPS
  // The LFSRs reload after the chip at the period end, so rem == i + 1 loads INIT for chip i + 1.
  // G1 takes its reloads from flags that the previous block registered, which keeps the short
  // cycle's compares out of the four-step chain.
  assign g1_state[0]    = i_ctx.g1;
  assign g2_state[0]    = i_ctx.g2;
  assign noise_state[0] = i_ctx.noise;

  for (genvar i = 0; i < STEPS; i++) begin : g_step
    logic reload;
    logic gold;

    assign reload = i_ctx.rem == CODE_INT_W'(i + 1);
    assign g1_state[i+1] = i_ctx.g1_reload[i] ? i_cfg.init1 : lfsr_step(g1_state[i], i_cfg.fb1);
    assign g2_state[i+1] = reload ? i_cfg.init2 : lfsr_step(g2_state[i], i_cfg.fb2);
    assign noise_state[i+1] = noise_step(noise_state[i]);

    assign gold = parity14(g1_state[i] & i_cfg.out1) ^ parity14(g2_state[i] & i_cfg.out2);
    assign primary[i] = i_cfg.mode ? i_ctx.mbuf[i] : gold;
    assign crossed[i] = i_ctx.rem <= CODE_INT_W'(i);
    assign chips[i] = primary[i] ^ (crossed[i] ? sec_bit_nxt : sec_bit_cur);
    assign noise_bits[i] = noise_state[i][NOISE_W-1];
  end

  // WINDOW SHIFT
  assign win_ext   = {chips, i_ctx.win};
  assign noise_ext = {noise_bits, i_ctx.noise_win};

  // PERIOD COUNT
  assign wrapped   = CODE_INT_W'(i_advance) >= i_ctx.rem;
  assign rem_left  = i_ctx.rem - CODE_INT_W'(i_advance);

  // Across the period end the remainder is the length less the few chips past it, so the wide
  // add hangs on the registered length alone and the advance only steers a choice.
  for (genvar d = 0; d < MAX_ADVANCE; d++) begin : g_len_less
    assign len_less[d] = i_ctx.len - CODE_INT_W'(d);
  end
  assign past_end = 2'(i_advance - ADV_W'(i_ctx.rem));
  assign rem_wrapped = len_less[past_end[1:0]];

  // G1 SHORT CYCLE
  for (genvar d = 0; d < 4; d++) begin : g_short_less
    assign short_less[d] = i_cfg.short_cycle - CODE_INT_W'(d);
  end
  assign g1_left = g1_left_next(
      i_ctx.g1_left, i_advance, wrapped, past_end, i_cfg.short_cycle, short_less
  );
  assign g1_ahead = g1_reloads(i_ctx.rem, i_ctx.g1_left, i_cfg.short_cycle);

  // The reload read is clamped to STEPS, as the LFSR choice below is. An advance past STEPS would
  // read beyond g1_ahead, which the netlist may fill with any value, and the equivalence check of
  // the layout then finds no proof.
  logic [ADV_W-1:0] step_count;
  assign step_count = i_advance > ADV_W'(STEPS) ? ADV_W'(STEPS) : i_advance;

  // MEMORY-CODE BUFFER
  assign fill_left = i_ctx.fill - FILL_W'(i_advance);
  assign chunk = i_mem_len >= CHUNK_LEN_W'(32) ? i_mem_data :
      i_mem_data & ((32'd1 << i_mem_len) - 32'd1);
  assign chunk_placed = MBUF_W'(chunk) << fill_left;

  always_comb begin
    o_ctx = i_ctx;

    o_ctx.win = WIN_CHIPS'(win_ext >> i_advance);
    o_ctx.noise_win = WIN_CHIPS'(noise_ext >> i_advance);
    case (i_advance)
      3'd0: begin
        o_ctx.g1    = g1_state[0];
        o_ctx.g2    = g2_state[0];
        o_ctx.noise = noise_state[0];
      end
      3'd1: begin
        o_ctx.g1    = g1_state[1];
        o_ctx.g2    = g2_state[1];
        o_ctx.noise = noise_state[1];
      end
      3'd2: begin
        o_ctx.g1    = g1_state[2];
        o_ctx.g2    = g2_state[2];
        o_ctx.noise = noise_state[2];
      end
      3'd3: begin
        o_ctx.g1    = g1_state[3];
        o_ctx.g2    = g2_state[3];
        o_ctx.noise = noise_state[3];
      end
      default: begin
        o_ctx.g1    = g1_state[STEPS];
        o_ctx.g2    = g2_state[STEPS];
        o_ctx.noise = noise_state[STEPS];
      end
    endcase

    // period boundary
    // A secondary word that arrives takes the bit of the next period; it never serves a
    // boundary in its own cycle, which the underrun check covers.
    if (i_sec_vld) begin
      o_ctx.sec_bit_nxt = i_sec_data[sec_idx_next[4:0]];
    end
    o_ctx.sec_nxt_vld = i_ctx.sec_nxt_vld || i_sec_vld;
    o_ctx.sec_pend = i_ctx.sec_pend && !i_sec_vld;
    if (wrapped) begin
      o_ctx.rem = rem_wrapped;
      o_ctx.sec_idx = sec_idx_next;
      o_ctx.sec_idx_nxt = sec_next(sec_idx_next, i_ctx.sec_len_m1);
      if (sec_idx_next >= i_ctx.sec_len_m1) begin
        o_ctx.sec_addr = i_cfg.sec_base;
      end else if (sec_idx_next[4:0] == 5'd31) begin
        o_ctx.sec_addr = i_ctx.sec_addr + 1'b1;
      end
      o_ctx.sec_bit = o_ctx.sec_bit_nxt;
      o_ctx.sec_nxt_vld = 1'b0;
    end else begin
      o_ctx.rem = rem_left;
    end
    o_ctx.g1_left = g1_left;
    o_ctx.g1_reload = g1_ahead[step_count+:STEPS];

    // memory-code chips
    // The buffer moves in Gold mode too, where nothing reads it, to spare the mode bit a fan-out.
    o_ctx.mem_pend = i_ctx.mem_pend && !i_mem_vld;
    o_ctx.mbuf = (i_ctx.mbuf >> i_advance) | (i_mem_vld ? chunk_placed : '0);
    o_ctx.fill = fill_left + (i_mem_vld ? FILL_W'(i_mem_len) : '0);
  end

  assign o_mem_underrun = i_cfg.mode && i_ctx.fill < FILL_W'(i_advance);
  assign o_sec_underrun = i_cfg.sec_en && wrapped && !i_ctx.sec_nxt_vld;

endmodule
