// Random stimulus that runs the formal wrappers and their assertions in the simulator.
module tb;
  import chb_pkg::*;
  import chb_acq_pkg::*;

  localparam int RUN_NS = 200_000;
  localparam int NUM_CLOCKS = 15;

  // CLOCKS
  // Every half period is drawn anew from 1 to 7 ns, so edges of any two clocks meet in every
  // order. Inputs change on the half nanosecond, away from the edges.
  logic [NUM_CLOCKS-1:0] clk = '0;

  for (genvar index = 0; index < NUM_CLOCKS; index++) begin : g_clock
    initial begin
      forever begin
        #($urandom_range(7, 1));
        clk[index] = !clk[index];
      end
    end
  end

  // STIMULUS
  logic [ 1:0] wr_valid;
  logic [11:0] wr_data;
  logic [ 1:0] rd_ready;
  logic [ 1:0] pick;
  logic        fifo_rst_n;
  logic [ 1:0] fifo_valid;
  logic [ 3:0] fifo_data;
  logic [ 1:0] fifo_ready;
  logic [ 1:0] fifo_pick;
  logic        data_valid;
  logic [ 1:0] data;
  logic        data_pick;
  logic        rec_start;
  logic [11:0] rec_len;
  logic [ 2:0] axi_ready;
  logic [ 1:0] axi_bresp;
  logic        cache_rst_n;
  logic        cache_req;
  logic [ 1:0] cache_code;
  logic        cache_clear;
  logic        cache_flush;
  logic        cram_wr;
  logic [ 2:0] cram_sel;
  logic        fill;
  logic [ 2:0] fill_slot;
  logic        ctx_rst_n;
  logic        ctx_break;
  logic [ 8:0] ctx_judge;
  logic [ 5:0] ctx_commit;
  logic [ 7:0] ctx_apply;
  logic [ 5:0] ctx_event;
  logic        ctx_pick;
  logic        sched_rst_n;
  logic        sched_break;
  logic        sched_running;
  logic        sched_step;
  logic        sched_host;
  logic [ 2:0] sched_host_sel;
  logic [ 7:0] sched_host_data;
  logic        sched_hand;
  logic [ 1:0] sched_hand_chan;
  logic [ 7:0] sched_hand_idx;
  logic        sched_loop;
  logic [ 1:0] sched_loop_chan;
  logic [ 7:0] sched_loop_idx;
  logic [ 1:0] sched_loop_tag;
  logic [ 3:0] sched_loop_gen;
  logic [ 4:0] sched_corr;
  logic [ 5:0] sched_chan;
  logic        sched_overrun;
  logic [ 1:0] sched_overrun_chan;
  logic        sched_dump;
  logic [ 6:0] sched_dump_free;
  logic [ 1:0] sched_epoch;
  logic        frames_rst_n;
  logic        frames_abort;
  logic        frames_try;
  logic [ 1:0] frames_size;
  logic        frames_code_row;
  logic [ 2:0] frames_slot;
  logic [ 5:0] frames_exp;
  logic [11:0] frames_tag;
  logic        frames_pick;
  logic        fold_rst_n;
  logic        fold_flush;
  logic        fold_row;
  logic        fold_code;
  logic [ 1:0] fold_size;
  logic        fold_two;
  logic [ 2:0] fold_slot;
  logic [11:0] fold_tag;
  logic        fold_stall;
  logic        fold_pick;
  logic        det_rst_n;
  logic        det_flush;
  logic        det_try;
  logic [ 1:0] det_size;
  logic [11:0] det_tag;
  logic        det_pick;

  initial begin
    #0.5;
    forever begin
      wr_valid    = 2'($urandom);
      wr_data     = 12'($urandom);
      rd_ready    = 2'($urandom);
      pick        = {$urandom_range(199) == 0, $urandom_range(29) == 0};
      fifo_rst_n  = $urandom_range(499) != 0;
      fifo_valid  = 2'($urandom);
      fifo_data   = 4'($urandom);
      fifo_ready  = 2'($urandom);
      fifo_pick   = {$urandom_range(9) == 0, $urandom_range(9) == 0};
      data_valid  = $urandom_range(3) == 0;
      data        = 2'($urandom);
      data_pick   = $urandom_range(19) == 0;
      rec_start   = $urandom_range(3) == 0;
      rec_len     = 12'($urandom_range(5));
      axi_ready   = 3'($urandom);
      axi_bresp   = $urandom_range(7) == 0 ? 2'($urandom_range(3, 2)) : 2'b00;
      cache_rst_n = $urandom_range(999) != 0;
      cache_req   = $urandom_range(3) == 0;
      cache_code  = 2'($urandom);
      cache_clear = $urandom_range(49) == 0;
      cache_flush = $urandom_range(199) == 0;
      cram_wr     = $urandom_range(29) == 0;
      cram_sel    = 3'($urandom);
      fill        = $urandom_range(7) == 0;
      fill_slot   = 3'($urandom);
      ctx_rst_n   = $urandom_range(999) != 0;
      ctx_break   = $urandom_range(499) == 0;
      ctx_judge   = {$urandom_range(1) == 0, 2'($urandom), 6'($urandom)};
      if ($urandom_range(3) != 0) ctx_judge[5:4] = 2'd2;  // mostly rate updates
      ctx_commit = {$urandom_range(2) == 0, 5'($urandom)};
      ctx_apply = {$urandom_range(1) == 0, 7'($urandom)};
      ctx_event = {$urandom_range(2) == 0, 2'($urandom), $urandom_range(99) == 0, 2'($urandom)};
      ctx_pick = $urandom_range(7) == 0;
      // A reset comes sooner once the ring writer stands at its last word, because no run passes
      // that word and a stop armed on it never reaches its sample.
      sched_rst_n = $urandom_range(u_sched.wr_word_r == '1 ? 99 : 799) != 0;
      sched_break = $urandom_range(1999) == 0;
      sched_running = $urandom_range(99) != 0;
      sched_step = $urandom_range(39) == 0;
      sched_host = $urandom_range(3) == 0;
      sched_host_sel = 3'($urandom);
      sched_host_data = 8'($urandom);
      if (sched_host_sel == 3'd0 && $urandom_range(3) != 0) begin
        sched_host_data = {4'(u_sched.wr_word_r + $urandom_range(2)), 4'($urandom)};
      end
      sched_hand = $urandom_range(15) == 0;
      sched_hand_chan = 2'($urandom);
      sched_hand_idx = 8'($urandom);
      sched_loop = $urandom_range(3) == 0;
      sched_loop_chan = 2'($urandom_range(2));
      sched_loop_tag = 2'($urandom);
      // Tag B goes to the channel of tag A while A is taken, queued or applied. Left free, the
      // two seldom meet on one channel between resets, and no two are applied in turn.
      if (sched_loop_tag == 2'b10 && u_sched.upd_st_r[0] inside {u_sched.UPD_TAKEN,
          u_sched.UPD_PENDING, u_sched.UPD_DONE}) begin
        sched_loop_chan = u_sched.upd_chan_r[0];
      end
      // Loop updates mostly carry the channel's generation and fall a few words ahead of its
      // position, so that many are accepted.
      sched_loop_idx = {
        4'(u_sched.u_sched.view[sched_loop_chan].pos + $urandom_range(3)), 4'($urandom)
      };
      sched_loop_gen = u_sched.u_sched.view[sched_loop_chan].gen;
      if ($urandom_range(7) == 0) sched_loop_idx = 8'($urandom);
      if ($urandom_range(7) == 0) sched_loop_gen = 4'($urandom);
      sched_corr = 5'($urandom);
      sched_chan = 6'($urandom);
      sched_overrun = $urandom_range(149) == 0;
      // An overrun report goes to the first channel from the drawn one that has a run in the
      // correlator, because the wrapper drops a report for any other.
      sched_overrun_chan = sched_chan[1:0];
      for (int step = 2; step >= 0; step--) begin
        if (u_sched.corr_run_r[(int'(sched_chan[1:0])+step)%3]) begin
          sched_overrun_chan = 2'((int'(sched_chan[1:0]) + step) % 3);
        end
      end
      sched_dump = $urandom_range(49) == 0;
      sched_dump_free = 7'($urandom_range(127, 20));
      sched_epoch = 2'($urandom);

      #1;
    end
  end

  // FRAME QUEUE STIMULUS
  initial begin
    #0.5;
    forever begin
      frames_rst_n = $urandom_range(1999) != 0;
      frames_abort = $urandom_range(299) == 0;
      frames_try = $urandom_range(1) == 0;
      frames_size = 2'($urandom);
      frames_code_row = $urandom_range(3) == 0;
      frames_slot = 3'($urandom);
      frames_exp = 6'($urandom);
      frames_tag = 12'($urandom);
      frames_pick = $urandom_range(7) == 0;
      fold_rst_n = $urandom_range(1999) != 0;
      fold_flush = $urandom_range(499) == 0;
      fold_row = $urandom_range(7) == 0;
      fold_code = $urandom_range(3) == 0;
      fold_size = 2'($urandom);
      fold_two = $urandom_range(1) == 0;
      fold_slot = 3'($urandom);
      fold_tag = 12'($urandom);
      fold_stall = $urandom_range(2) == 0;
      fold_pick = $urandom_range(7) == 0;
      det_rst_n = $urandom_range(1999) != 0;
      det_flush = $urandom_range(299) == 0;
      det_try = $urandom_range(2) == 0;
      det_size = 2'($urandom);
      det_tag = 12'($urandom);
      det_pick = $urandom_range(7) == 0;
      #1;
    end
  end

  // RING STIMULUS
  // The ring's clock and inputs are drawn in processes of their own, after all others, so the
  // stimulus of the other wrappers stays as it was. Reads are mostly of the current run and of
  // words around the held window.
  logic ring_clk = 1'b0;

  initial begin
    forever begin
      #($urandom_range(7, 1));
      ring_clk = !ring_clk;
    end
  end

  logic                            ring_rst_n;
  logic                            ring_break;
  logic                            ring_word_vld;
  logic      [1:0][    WORD_W-1:0] ring_word;
  logic      [3:0]                 ring_read;
  logic      [1:0][RING_RUN_W-1:0] ring_run;
  logic      [1:0][    WIDX_W-1:0] ring_word_idx;
  logic      [1:0]                 ring_pick;
  widx_t                           ring_wr_word;
  ring_run_t                       ring_run_now;

  initial begin
    #0.5;
    forever begin
      ring_rst_n    = $urandom_range(399) != 0;
      ring_break    = $urandom_range(599) == 0;
      ring_word_vld = $urandom_range(1) == 0;
      for (int part = 0; part < 8; part++) begin
        ring_word[part/4][part%4*32+:32] = $urandom;
      end
      ring_read = 4'($urandom);
      for (int reader = 0; reader < 2; reader++) begin
        ring_run[reader] = $urandom_range(7) == 0 ? RING_RUN_W'($urandom) : ring_run_now;
        ring_word_idx[reader] = ring_wr_word - widx_t'($urandom_range(15)) + widx_t'(3);
      end
      ring_pick = {1'($urandom), $urandom_range(3) == 0};
      #1;
    end
  end

  // WIDE RING AND FIFO ENTRY STIMULUS
  // Drawn last, as the ring's, so the other stimulus stays as it was. Wide reads are mostly of
  // words around the wide held window.
  logic wide_clk = 1'b0;

  initial begin
    forever begin
      #($urandom_range(7, 1));
      wide_clk = !wide_clk;
    end
  end

  localparam int ENTRY_W = WIDX_W + 4 * WORD_W;

  logic                                    wide_rst_n;
  logic                                    wide_break;
  logic                                    wide_word_vld;
  logic      [        1:0][    WORD_W-1:0] wide_main_word;
  logic      [        1:0][    WORD_W-1:0] wide_word;
  logic      [        1:0]                 wide_read;
  stream_t   [        1:0]                 wide_stream;
  logic      [        1:0][RING_RUN_W-1:0] wide_run;
  logic      [        1:0][    WIDX_W-1:0] wide_word_idx;
  logic      [        2:0]                 wide_pick;
  widx_t                                   wide_wr_word;
  widx_t                                   wide_wr_word2;
  ring_run_t                               wide_run_now;
  logic                                    entry_valid;
  logic      [ENTRY_W-1:0]                 entry_data;
  logic                                    entry_ready;
  logic                                    entry_pick;

  // CANDIDATE TREE STIMULUS
  // The two tree wrappers run on the wide ring's clock, and their inputs are drawn in the wide
  // ring's process from a generator of their own, seeded from that process's first draws. A
  // process of their own, or any further draw from the simulator, would change the stimulus of
  // every other wrapper on every seed. Positions fall mostly a few dozen words behind the write
  // count of their ring, so most channels are runnable and their lags tie now and then.
  localparam int CHOICE_CHANNELS = 4;
  localparam int STARVE_CHANNELS = 4;

  logic                               tree_rst_n;
  logic    [CHOICE_CHANNELS-1:0][1:0] tree_st;
  logic    [CHOICE_CHANNELS-1:0]      tree_busy;
  logic    [CHOICE_CHANNELS-1:0]      tree_primed;
  stream_t [CHOICE_CHANNELS-1:0]      tree_stream;
  widx_t   [CHOICE_CHANNELS-1:0]      tree_pos;
  logic    [CHOICE_CHANNELS-1:0][1:0] tree_slot_op;
  sidx_t   [CHOICE_CHANNELS-1:0]      tree_slot_idx;
  logic    [CHOICE_CHANNELS-1:0]      tree_hold_vld;
  widx_t   [CHOICE_CHANNELS-1:0]      tree_hold_word;
  logic    [CHOICE_CHANNELS-1:0]      tree_loop_owned;
  widx_t                              tree_wr_word = '0;
  widx_t                              tree_wr_word2;
  logic    [                6:0]      tree_min_run;
  logic    [                6:0]      tree_loop_cap;
  logic                               starve_rst_n;
  logic    [STARVE_CHANNELS-1:0]      starve_wide;
  logic    [STARVE_CHANNELS-1:0]      starve_second;
  logic    [                6:0]      starve_min_run;
  logic    [                1:0]      starve_track;
  widx_t                              starve_wr_word = '0;
  logic                               starve_advance;
  logic                               starve_take;
  logic    [                6:0]      starve_run;
  logic    [STARVE_CHANNELS-1:0]      starve_retire;

  logic                               tree_seeded = 1'b0;
  logic    [               63:0]      tree_rng;

  function automatic logic [63:0] xorshift(input logic [63:0] state);
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  function automatic logic [31:0] tree_bits();
    tree_rng = xorshift(tree_rng);
    return tree_rng[63:32];
  endfunction

  // A draw from low to high.
  function automatic int unsigned tree_draw(input int unsigned high, input int unsigned low = 0);
    return low + tree_bits() % (high - low + 1);
  endfunction

  task automatic draw_tree_inputs();
    if (!tree_seeded) begin
      tree_rng    = xorshift({wide_word[0][31:0], wide_word[1][31:0]} | 64'd1);
      tree_seeded = 1'b1;
    end
    tree_rst_n = tree_draw(999) != 0;
    if (tree_draw(2) == 0) tree_wr_word += widx_t'(1);
    if (tree_draw(999) == 0) tree_wr_word = {12'(tree_bits()), 32'(tree_bits())};
    tree_wr_word2 = tree_draw(99) == 0 ? {12'(tree_bits()), 32'(tree_bits())} : tree_wr_word << 1;
    for (int c = 0; c < CHOICE_CHANNELS; c++) begin
      tree_st[c] = tree_draw(3) == 0 ? 2'(tree_bits()) : 2'(CH_ACTIVE);
      tree_busy[c] = tree_draw(3) == 0;
      tree_primed[c] = tree_draw(3) != 0;
      tree_stream[c] = 2'(tree_draw(2));
      tree_pos[c] = (tree_stream[c] == STREAM_WIDE ? tree_wr_word2 : tree_wr_word)
          - widx_t'(tree_draw(40));
      if (tree_draw(49) == 0) tree_pos[c] -= widx_t'(tree_draw(20000));
      if (tree_draw(49) == 0) tree_pos[c] += widx_t'(tree_draw(20));
      tree_slot_op[c] = tree_draw(3) == 0 ? 2'(tree_draw(2)) : 2'd0;
      tree_slot_idx[c] = {tree_pos[c] + widx_t'(tree_draw(40)), 4'(tree_bits())};
      tree_hold_vld[c] = tree_draw(4) == 0;
      tree_hold_word[c] = tree_pos[c] + widx_t'(tree_draw(40));
      tree_loop_owned[c] = tree_draw(2) == 0;
    end
    tree_min_run = tree_draw(3) == 0 ? 7'(tree_bits()) : 7'(8);
    tree_loop_cap = 7'(tree_draw(64));
    starve_rst_n = tree_draw(1999) != 0;
    starve_wide = 4'(tree_bits());
    starve_second = 4'(tree_bits());
    starve_min_run = 7'(tree_draw(9));
    starve_track = 2'(tree_bits());
    starve_wr_word = tree_draw(99) == 0 ? {12'(tree_bits()), 32'(tree_bits())} : starve_wr_word;
    starve_advance = tree_draw(1) == 0;
    starve_take = tree_draw(1) == 0;
    starve_run = 7'(tree_draw(70));
    starve_retire = {tree_draw(3) == 0, tree_draw(3) == 0, tree_draw(3) == 0, tree_draw(3) == 0};
  endtask

  // TRACKED WIDE WORD READS
  // The wrapper tracks one word per reset, and a wide word leaves the window once eight more
  // entries are written, so plain draws read the tracked wide word only a few times in a run and
  // on some seeds never. A quarter of the wide reads drawn while it lies in their band are aimed
  // at it. Their choice comes from a generator of its own, as the tree's inputs do, so every
  // other input keeps its draws.
  logic        aim_seeded = 1'b0;
  logic [63:0] aim_rng;
  logic        aim_tracked;

  function automatic int unsigned aim_draw(input int unsigned high);
    aim_rng = xorshift(aim_rng);
    return aim_rng[63:32] % (high + 1);
  endfunction

  initial begin
    #0.5;
    forever begin
      wide_rst_n    = $urandom_range(399) != 0;
      wide_break    = $urandom_range(599) == 0;
      wide_word_vld = $urandom_range(1) == 0;
      for (int part = 0; part < 8; part++) begin
        wide_main_word[part/4][part%4*32+:32] = $urandom;
        wide_word[part/4][part%4*32+:32] = $urandom;
      end
      if (!aim_seeded) begin
        aim_rng    = xorshift({wide_main_word[0][31:0], wide_main_word[1][31:0]} | 64'd1);
        aim_seeded = 1'b1;
      end
      aim_tracked = u_ring_wide.pick_live_r && u_ring_wide.pick_stream_r == STREAM_WIDE
          && widx_t'(wide_wr_word2 + widx_t'(6) - u_ring_wide.pick_index_r) <= widx_t'(31);

      wide_read = 2'($urandom);
      for (int reader = 0; reader < 2; reader++) begin
        wide_stream[reader] = $urandom_range(15) == 0 ? 2'd3 : 2'($urandom_range(2));
        wide_run[reader] = $urandom_range(7) == 0 ? RING_RUN_W'($urandom) : wide_run_now;
        if (wide_stream[reader][1]) begin
          wide_word_idx[reader] = wide_wr_word2 - widx_t'($urandom_range(31)) + widx_t'(6);
          if (wide_stream[reader] == STREAM_WIDE && aim_tracked && aim_draw(3) == 0) begin
            wide_word_idx[reader] = u_ring_wide.pick_index_r;
          end
        end else begin
          wide_word_idx[reader] = wide_wr_word - widx_t'($urandom_range(15)) + widx_t'(3);
        end
      end
      wide_pick   = {2'($urandom), $urandom_range(3) == 0};
      entry_valid = 1'($urandom);
      for (int part = 0; part < ENTRY_W; part += 32) begin
        entry_data[part+:32] = $urandom;
      end
      entry_ready = 1'($urandom);
      entry_pick  = $urandom_range(9) == 0;
      draw_tree_inputs();
      #1;
    end
  end

  // WRAPPERS
  // The two gray-pointer FIFOs cross the same pair of clocks in opposite directions.
  chb_async_fifo_fv u_async_forward (
      .i_wr_clk  (clk[0]),
      .i_rd_clk  (clk[1]),
      .i_wr_valid(wr_valid[0]),
      .i_wr_data (wr_data[5:0]),
      .i_rd_ready(rd_ready[0]),
      .i_pick    (pick[0])
  );

  chb_async_fifo_fv u_async_reverse (
      .i_wr_clk  (clk[1]),
      .i_rd_clk  (clk[0]),
      .i_wr_valid(wr_valid[1]),
      .i_wr_data (wr_data[11:6]),
      .i_rd_ready(rd_ready[1]),
      .i_pick    (pick[1])
  );

  chb_fifo_fv #(
      .DEPTH(3)
  ) u_fifo_depth3 (
      .i_clk  (clk[2]),
      .i_rst_n(fifo_rst_n),
      .i_valid(fifo_valid[0]),
      .i_data (fifo_data[1:0]),
      .i_ready(fifo_ready[0]),
      .i_pick (fifo_pick[0])
  );

  chb_fifo_fv #(
      .DEPTH(4)
  ) u_fifo_depth4 (
      .i_clk  (clk[3]),
      .i_rst_n(fifo_rst_n),
      .i_valid(fifo_valid[1]),
      .i_data (fifo_data[3:2]),
      .i_ready(fifo_ready[1]),
      .i_pick (fifo_pick[1])
  );

  chb_sync_data_fv u_sync_data (
      .i_src_clk(clk[6]),
      .i_dst_clk(clk[7]),
      .i_valid  (data_valid),
      .i_data   (data),
      .i_pick   (data_pick)
  );

  // Ring offset and base are drawn once, so the bursts split at other places on every seed.
  logic [23:3] start_ofs = 21'($urandom);
  logic [11:3] base_low = 9'($urandom);

  chb_host_master_fv #(
      .RING(0)
  ) u_host_master (
      .i_clk        (clk[8]),
      .i_start      (rec_start),
      .i_len        (rec_len),
      .i_start_ofs  (start_ofs),
      .i_base_low   (base_low),
      .i_axi_awready(axi_ready[0]),
      .i_axi_wready (axi_ready[1]),
      .i_axi_bvalid (axi_ready[2]),
      .i_axi_bresp  (axi_bresp)
  );

  chb_host_master_fv #(
      .RING(1)
  ) u_host_master_meas (
      .i_clk        (clk[10]),
      .i_start      (rec_start),
      .i_len        (rec_len),
      .i_start_ofs  (start_ofs),
      .i_base_low   (base_low),
      .i_axi_awready(axi_ready[0]),
      .i_axi_wready (axi_ready[1]),
      .i_axi_bvalid (axi_ready[2]),
      .i_axi_bresp  (axi_bresp)
  );

  chb_fft_cache_fv u_cache (
      .i_clk        (clk[9]),
      .i_rst_n      (cache_rst_n),
      .i_req_try    (cache_req),
      .i_code_sel   (cache_code),
      .i_clear      (cache_clear),
      .i_flush      (cache_flush),
      .i_cram_wr_vld(cram_wr),
      .i_cram_wr_sel(cram_sel),
      .i_fill_try   (fill),
      .i_fill_slot  (fill_slot)
  );

  chb_sched_ctx_fv #(
      .CHANNELS(3)
  ) u_sched_ctx (
      .i_clk           (clk[11]),
      .i_rst_n         (ctx_rst_n),
      .i_break         (ctx_break),
      .i_judge_vld     (ctx_judge[8]),
      .i_judge_chan    (ctx_judge[7:6]),
      .i_judge_op      (ctx_judge[5:4]),
      .i_judge_idx     (ctx_judge[3:1]),
      .i_judge_remove  ({ctx_judge[0], ctx_judge[1]}),
      .i_commit_vld    (ctx_commit[5]),
      .i_commit_chan   (ctx_commit[4:3]),
      .i_commit_take   (ctx_commit[2:1]),
      .i_commit_slot   (ctx_commit[0]),
      .i_commit_overrun(ctx_event[2] && ctx_commit[0]),
      .i_apply_vld     (ctx_apply[7]),
      .i_apply_chan    (ctx_apply[6:5]),
      .i_apply_take    (ctx_apply[4:3]),
      .i_apply_start   (ctx_apply[2]),
      .i_apply_stop    (ctx_apply[1]),
      .i_retire_vld    (ctx_event[5]),
      .i_retire_chan   (ctx_event[4:3]),
      .i_overrun_vld   (ctx_event[2]),
      .i_overrun_chan  (ctx_event[1:0]),
      .i_pick          (ctx_pick)
  );

  // The owners are drawn once, so both kinds of channel are seen on every seed.
  logic [2:0] sched_owner = 3'b010 ^ 3'($urandom_range(1));

  chb_sched_fv #(
      .CHANNELS(3)
  ) u_sched (
      .i_clk             (clk[11]),
      .i_rst_n           (sched_rst_n),
      .i_break           (sched_break),
      .i_fe_running      (sched_running),
      .i_time_valid      (1'b1),
      .i_has_loop        (1'b1),
      .i_has_wide        (1'b1),
      .i_owner           (sched_owner),
      .i_wr_step         (sched_step),
      .i_host_vld        (sched_host),
      .i_host_sel        (sched_host_sel),
      .i_host_data       (sched_host_data),
      .i_hand_vld        (sched_hand),
      .i_hand_chan       (sched_hand_chan),
      .i_hand_idx        (sched_hand_idx),
      .i_hand_stream     (sched_chan[1:0]),
      .i_loop_vld        (sched_loop),
      .i_loop_chan       (sched_loop_chan),
      .i_loop_idx        (sched_loop_idx),
      .i_loop_tag        (sched_loop_tag),
      .i_loop_gen        (sched_loop_gen),
      .i_prime_ready     (sched_corr[0]),
      .i_prime_done_vld  (sched_corr[1]),
      .i_prime_done_chan (sched_chan[1:0]),
      .i_corr_retire_vld (sched_corr[2]),
      .i_corr_retire_chan(sched_chan[3:2]),
      .i_code_retire_vld (sched_corr[3]),
      .i_code_retire_chan(sched_chan[5:4]),
      .i_overrun_vld     (sched_overrun),
      .i_overrun_chan    (sched_overrun_chan),
      .i_dump_vld        (sched_dump),
      .i_dump_chan       (sched_chan[3:2]),
      .i_dump_gen        (sched_loop_gen),
      .i_dump_idx        (sched_loop_idx),
      .i_dump_free       (sched_dump_free),
      .i_epoch_vld       (sched_epoch),
      .i_epoch_idx       (sched_hand_idx),
      .i_epoch_open      (2'(sched_corr[4])),
      .i_epoch_done_vld  (1'b0),
      .i_epoch_done      ('0)
  );

  // The ring is 8 words deep in 4 banks, so words are overwritten within a few dozen cycles.
  chb_buf_fv #(
      .NUM_STREAMS(2),
      .DEPTH      (8),
      .BANKS      (4)
  ) u_ring (
      .i_clk        (ring_clk),
      .i_rst_n      (ring_rst_n),
      .i_break      (ring_break),
      .i_word_vld   (ring_word_vld),
      .i_word       (ring_word),
      .i_wide_word  ('0),
      .i_corr_vld   (ring_read[0]),
      .i_corr_stream({1'b0, ring_read[1]}),
      .i_corr_run   (ring_run[0]),
      .i_corr_word  (ring_word_idx[0]),
      .i_acq_vld    (ring_read[2]),
      .i_acq_stream ({1'b0, ring_read[3]}),
      .i_acq_run    (ring_run[1]),
      .i_acq_word   (ring_word_idx[1]),
      .i_pick       (ring_pick[0]),
      .i_pick_stream({1'b0, ring_pick[1]})
  );

  assign ring_wr_word = u_ring.wr_word;
  assign ring_run_now = u_ring.run;

  // The wide ring has the same main rings and twice their words, 16 in 4 banks.
  chb_buf_fv #(
      .NUM_STREAMS(2),
      .HAS_WIDE   (1'b1),
      .DEPTH      (8),
      .BANKS      (4)
  ) u_ring_wide (
      .i_clk        (wide_clk),
      .i_rst_n      (wide_rst_n),
      .i_break      (wide_break),
      .i_word_vld   (wide_word_vld),
      .i_word       (wide_main_word),
      .i_wide_word  (wide_word),
      .i_corr_vld   (wide_read[0]),
      .i_corr_stream(wide_stream[0]),
      .i_corr_run   (wide_run[0]),
      .i_corr_word  (wide_word_idx[0]),
      .i_acq_vld    (wide_read[1]),
      .i_acq_stream (wide_stream[1]),
      .i_acq_run    (wide_run[1]),
      .i_acq_word   (wide_word_idx[1]),
      .i_pick       (wide_pick[0]),
      .i_pick_stream(wide_pick[2:1])
  );

  assign wide_wr_word  = u_ring_wide.wr_word;
  assign wide_wr_word2 = u_ring_wide.wr_word2;
  assign wide_run_now  = u_ring_wide.run;

  // The front end's FIFO entry at its own widths, an index, two main words and two wide words.
  chb_async_fifo_fv #(
      .IDX_W     (WIDX_W),
      .WORD_W    (WORD_W),
      .MAIN_WORDS(2),
      .WIDE_WORDS(2),
      .ADDR_W    (3)
  ) u_async_entry (
      .i_wr_clk  (clk[0]),
      .i_rd_clk  (clk[1]),
      .i_wr_valid(entry_valid),
      .i_wr_data (entry_data),
      .i_rd_ready(entry_ready),
      .i_pick    (entry_pick)
  );

  // The transform runs with the fixed-delay pipelines of dv/formal at frames of 2 to 8 points,
  // the fold at rows of 4 to 16 bins.
  chb_fft_fv #(
      .MIN_FRAME_W(1),
      .FRAMES     (4)
  ) u_frames (
      .i_clk      (clk[12]),
      .i_rst_n    (frames_rst_n),
      .i_abort    (frames_abort),
      .i_frame_try(frames_try),
      .i_size     (frames_size),
      .i_code_row (frames_code_row),
      .i_slot     (frames_slot),
      .i_exp      (frames_exp),
      .i_tag      (frames_tag),
      .i_pick     (frames_pick)
  );

  chb_acq_fold_fv #(
      .MIN_FRAME_W(2)
  ) u_fold (
      .i_clk       (clk[13]),
      .i_rst_n     (fold_rst_n),
      .i_flush     (fold_flush),
      .i_row_try   (fold_row),
      .i_code_try  (fold_code),
      .i_size      (fold_size),
      .i_two_passes(fold_two),
      .i_slot      (fold_slot),
      .i_tag       (fold_tag),
      .i_stall     (fold_stall),
      .i_pick      (fold_pick)
  );

  chb_det_power_fv #(
      .MIN_FRAME_W(1)
  ) u_det (
      .i_clk      (clk[14]),
      .i_rst_n    (det_rst_n),
      .i_flush    (det_flush),
      .i_frame_try(det_try),
      .i_size     (det_size),
      .i_tag      (det_tag),
      .i_pick     (det_pick)
  );

  chb_sched_tree_fv #(
      .CHANNELS(CHOICE_CHANNELS)
  ) u_tree (
      .i_clk       (wide_clk),
      .i_rst_n     (tree_rst_n),
      .i_st        (tree_st),
      .i_busy      (tree_busy),
      .i_primed    (tree_primed),
      .i_stream    (tree_stream),
      .i_pos       (tree_pos),
      .i_slot_op   (tree_slot_op),
      .i_slot_idx  (tree_slot_idx),
      .i_hold_vld  (tree_hold_vld),
      .i_hold_word (tree_hold_word),
      .i_loop_owned(tree_loop_owned),
      .i_wr_word   (tree_wr_word),
      .i_wr_word2  (tree_wr_word2),
      .i_min_run   (tree_min_run),
      .i_loop_cap  (tree_loop_cap)
  );

  chb_sched_starve_fv #(
      .CHANNELS(STARVE_CHANNELS)
  ) u_starve (
      .i_clk    (wide_clk),
      .i_rst_n  (starve_rst_n),
      .i_wide   (starve_wide),
      .i_second (starve_second),
      .i_min_run(starve_min_run),
      .i_track  (starve_track),
      .i_wr_word(starve_wr_word),
      .i_advance(starve_advance),
      .i_take   (starve_take),
      .i_run    (starve_run),
      .i_retire (starve_retire)
  );

  // END
  // The tracked words of the two-clock wrappers must have been read, pulses must have crossed
  // and a record must have been published over its marker, or the checks never fired.
  int records_published = 0;
  int markers_published = 0;
  int meas_published = 0;
  int cache_hits = 0;
  int cache_fills = 0;
  int queue_applied = 0;
  int queue_behind = 0;
  int updates_applied = 0;
  int updates_in_turn = 0;
  int stops_applied = 0;
  int overrun_stops = 0;
  int ring_passed = 0;
  int ring_lost = 0;
  int ring_picked = 0;
  int wide_passed = 0;
  int wide_lost = 0;
  int wide_picked = 0;
  int rows_out = 0;
  int code_rows_filled = 0;
  int inverse_full = 0;
  int fold_rows_out = 0;
  int fold_two_pass_rows = 0;
  int fold_code_rows = 0;
  int det_frames_out = 0;
  int det_frames_late = 0;
  int tree_choices = 0;
  int tree_mixed = 0;
  int starve_watches = 0;
  int starve_waits = 0;
  int starve_longest = 0;

  always @(posedge clk[8]) begin
    if (u_host_master.rst_n && u_host_master.publish[0]) begin
      records_published++;
      if (u_host_master.err_r[u_host_master.pub_slot]) begin
        markers_published++;
      end
    end
  end

  always @(posedge clk[10]) begin
    if (u_host_master_meas.rst_n && u_host_master_meas.publish[1]) begin
      meas_published++;
    end
  end

  always @(posedge clk[9]) begin
    if (u_cache.rst_n && u_cache.rsp.vld && u_cache.rsp.hit) begin
      cache_hits++;
    end
    if (u_cache.rst_n && u_cache.filled != '0) begin
      cache_fills++;
    end
  end

  always @(posedge clk[11]) begin
    if (u_sched_ctx.rst_n && u_sched_ctx.pick_applied_r) begin
      queue_applied++;
      if (u_sched_ctx.pick_behind_r) begin
        queue_behind++;
      end
    end
    if (u_sched.rst_n && u_sched.upd_hit != '0) begin
      updates_applied++;
      if (u_sched.upd_hit[1] && u_sched.upd_st_r[0] == u_sched.UPD_DONE
          && u_sched.upd_chan_r[0] == u_sched.upd_chan_r[1]) begin
        updates_in_turn++;
      end
    end
    if (u_sched.rst_n && u_sched.blk.vld && u_sched.blk.stop_vld && !u_sched.brk_blk_r) begin
      stops_applied++;
    end
    if (u_sched.rst_n && u_sched.overrun_stop != '0) begin
      overrun_stops++;
    end
  end

  always @(posedge ring_clk) begin
    if (u_ring.rst_n && u_ring.corr_rsp.vld) begin
      ring_passed += int'(u_ring.corr_rsp.ok);
      ring_lost += int'(u_ring.corr_due.lost && !u_ring.corr_rsp.ok);
      ring_picked += int'(u_ring.corr_due.picked && u_ring.corr_rsp.ok);
    end
    if (u_ring.rst_n && u_ring.acq_rsp.vld) begin
      ring_passed += int'(u_ring.acq_rsp.ok);
      ring_lost += int'(u_ring.acq_due.lost && !u_ring.acq_rsp.ok);
      ring_picked += int'(u_ring.acq_due.picked && u_ring.acq_rsp.ok);
    end
  end

  // Only answers to reads of the wide stream are counted. The tree wrappers share the clock.
  always @(posedge wide_clk) begin
    if (u_ring_wide.rst_n && u_ring_wide.corr_rsp.vld && u_ring_wide.corr_due.wide) begin
      wide_passed += int'(u_ring_wide.corr_rsp.ok);
      wide_lost += int'(u_ring_wide.corr_due.lost && !u_ring_wide.corr_rsp.ok);
      wide_picked += int'(u_ring_wide.corr_due.picked && u_ring_wide.corr_rsp.ok);
    end
    if (u_ring_wide.rst_n && u_ring_wide.acq_rsp.vld && u_ring_wide.acq_due.wide) begin
      wide_passed += int'(u_ring_wide.acq_rsp.ok);
      wide_lost += int'(u_ring_wide.acq_due.lost && !u_ring_wide.acq_rsp.ok);
      wide_picked += int'(u_ring_wide.acq_due.picked && u_ring_wide.acq_rsp.ok);
    end
    if (u_tree.rst_n && &u_tree.running_r && u_tree.cand_vld) begin
      tree_choices++;
      if (u_tree.mixed_r[u_tree.CHOICE_LAT-2]) begin
        tree_mixed++;
      end
    end
    if (u_starve.rst_n && u_starve.take && u_starve.cand_chan == u_starve.track_r
        && u_starve.counted) begin
      starve_watches++;
      if (u_starve.others_r != '0) begin
        starve_waits++;
      end
    end
    if (u_starve.rst_n && u_starve.other_taken && int'(u_starve.others_r) + 1 > starve_longest) begin
      starve_longest = int'(u_starve.others_r) + 1;
    end
  end

  always @(posedge clk[12]) begin
    if (u_frames.rst_n && u_frames.pick_end && !u_frames.pick_code_row_r) begin
      rows_out++;
    end
    if (u_frames.rst_n && u_frames.pick_at_access && u_frames.pick_code_row_r
        && u_frames.fill_done) begin
      code_rows_filled++;
    end
    if (u_frames.rst_n && u_frames.inv_frames_r == 4) begin
      inverse_full++;
    end
  end

  always @(posedge clk[13]) begin
    if (u_fold.rst_n && u_fold.pick_end) begin
      fold_rows_out++;
      if (u_fold.pick_two_r) begin
        fold_two_pass_rows++;
      end
      if (u_fold.pick_info_r.code_row) begin
        fold_code_rows++;
      end
    end
  end

  always @(posedge clk[14]) begin
    if (u_det.rst_n && u_det.pick_end) begin
      det_frames_out++;
      if (u_det.pick_late_r) begin
        det_frames_late++;
      end
    end
  end

  initial begin
    #(RUN_NS);
    if (!u_async_forward.pick_read_r || !u_async_reverse.pick_read_r
        || !u_async_entry.pick_read_r || !u_sync_data.pick_read_r) begin
      $error("a tracked word was never read");
    end else if (markers_published == 0) begin
      $error("no record was published over a lost-record marker");
    end else if (meas_published == 0) begin
      $error("no measurement record was published");
    end else if (cache_hits == 0 || cache_fills == 0) begin
      $error("the spectrum cache had no fill or no hit");
    end else if (queue_behind == 0) begin
      $error("no tracked rate update left the channel state behind an older one");
    end else if (updates_in_turn == 0 || stops_applied == 0 || overrun_stops == 0) begin
      $display(
          "%0d tracked rate updates applied, %0d in turn on one channel, %0d stops, %0d overrun stops",
          updates_applied, updates_in_turn, stops_applied, overrun_stops);
      $error("no two tracked rate updates were applied in turn, or no stop or overrun stop");
    end else if (ring_passed == 0 || ring_lost == 0 || ring_picked == 0) begin
      $error("the ring passed no held word, failed no overwritten word or read no tracked word");
    end else if (wide_passed == 0 || wide_lost == 0 || wide_picked == 0) begin
      $error(
          "wide ring: %0d reads passed, %0d of overwritten words failed, %0d of the tracked word",
          wide_passed, wide_lost, wide_picked);
    end else if (rows_out == 0 || code_rows_filled == 0 || inverse_full == 0) begin
      $error(
          "no followed data row left the transform, no code row filled or the queue never filled");
    end else if (fold_two_pass_rows == 0 || fold_code_rows == 0) begin
      $error("fold: %0d followed rows out, %0d of two passes, %0d code rows", fold_rows_out,
             fold_two_pass_rows, fold_code_rows);
    end else if (det_frames_late == 0 || det_frames_late == det_frames_out) begin
      $error("detector: %0d followed frames out, %0d of them late", det_frames_out,
             det_frames_late);
    end else if (tree_mixed == 0 || starve_waits == 0) begin
      $error("tree: %0d choices, %0d across streams, %0d watches ended with %0d after a wait",
             tree_choices, tree_mixed, starve_watches, starve_waits);
    end else begin
      $display("%0d ring reads passed, %0d of overwritten words failed, %0d of the tracked word",
               ring_passed, ring_lost, ring_picked);
      $display(
          "%0d wide ring reads passed, %0d of overwritten words failed, %0d of the tracked word",
          wide_passed, wide_lost, wide_picked);
      $display("%0d records published, %0d over a marker", records_published, markers_published);
      $display("%0d measurement records published", meas_published);
      $display("%0d cache fills, %0d hits", cache_fills, cache_hits);
      $display("%0d tracked updates left the channel state, %0d behind an older one",
               queue_applied, queue_behind);
      $display(
          "%0d tracked rate updates applied, %0d in turn on one channel, %0d stops, %0d overrun stops",
          updates_applied, updates_in_turn, stops_applied, overrun_stops);
      $display("%0d followed rows out of the transform, %0d code rows filled", rows_out,
               code_rows_filled);
      $display("%0d followed rows out of the fold, %0d of two passes, %0d code rows",
               fold_rows_out, fold_two_pass_rows, fold_code_rows);
      $display("%0d followed frames out of the detector's realignment, %0d of them late",
               det_frames_out, det_frames_late);
      $display("%0d candidates, %0d of them across streams", tree_choices, tree_mixed);
      $display("%0d watched channels chosen, %0d after other choices, longest wait %0d choices",
               starve_watches, starve_waits, starve_longest);
      $display("PASS");
    end
    $finish;
  end

endmodule
