// Interference unit against a model written from its formulas, sample by sample, and its registers.
module tb;
  import chb_pkg::*;
  import chb_itf_pkg::*;

  localparam int SAMPLES = 30000;  // first run
  localparam int CUT = SAMPLES;  // second run, cut short one sample after its first window
  localparam int RESTART = CUT + (1 << ITF_WINDOW_W) + 1;  // third run
  localparam int TOTAL = RESTART + 58000;
  localparam real TONE = -0.396484375;  // cycles per sample, coarse angle 154
  localparam int WINDOW = 1 << ITF_WINDOW_W;
  localparam real FS = 65.4704e6;
  localparam real PI = 3.14159265358979323846;
  localparam real FS_WIDE = 2.0 * FS;
  localparam int PAIR = 2;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      start = 1'b0;
  logic                      valid = 1'b0;
  logic                      apply = 1'b0;
  itf_en_t                   new_en = '0;
  itf_cfg_t                  new_cfg = ITF_CFG_RESET;
  logic signed [ITF_V_W-1:0] d_re = '0;
  logic signed [ITF_V_W-1:0] d_im = '0;
  logic                      out_valid;
  logic                      out_apply;
  logic signed [ITF_V_W-1:0] e_re;
  logic signed [ITF_V_W-1:0] e_im;
  logic                      snap_vld;
  itf_snap_t                 snap;
  itf_v_t      [   PAIR-1:0] wide_d_re = '0;
  itf_v_t      [   PAIR-1:0] wide_d_im = '0;
  itf_en_t                   wide_new_en = '0;
  logic                      wide_out_valid;
  logic                      wide_out_apply;
  itf_v_t      [   PAIR-1:0] wide_e_re;
  itf_v_t      [   PAIR-1:0] wide_e_im;
  logic                      wide_snap_vld;
  itf_snap_t                 wide_snap;

  always #5 clk = !clk;

  chb_itf dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_start   (start),
      .i_valid   (valid),
      .i_apply   (apply),
      .i_new_en  (new_en),
      .i_new_cfg (new_cfg),
      .i_d_re    (d_re),
      .i_d_im    (d_im),
      .o_valid   (out_valid),
      .o_apply   (out_apply),
      .o_e_re    (e_re),
      .o_e_im    (e_im),
      .o_snap_vld(snap_vld),
      .o_snap    (snap)
  );

  // The wide stream's unit takes a pair a clock, with its own enables and the shared settings.
  chb_itf #(
      .SAMPLES(PAIR)
  ) dut_wide (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_start   (start),
      .i_valid   (valid),
      .i_apply   (apply),
      .i_new_en  (wide_new_en),
      .i_new_cfg (new_cfg),
      .i_d_re    (wide_d_re),
      .i_d_im    (wide_d_im),
      .o_valid   (wide_out_valid),
      .o_apply   (wide_out_apply),
      .o_e_re    (wide_e_re),
      .o_e_im    (wide_e_im),
      .o_snap_vld(wide_snap_vld),
      .o_snap    (wide_snap)
  );

  logic             core_rst_n = 1'b0;
  reg_req_t         reg_req = '0;
  reg_rsp_t         reg_rsp;
  itf_en_t   [ 1:0] reg_en;
  itf_cfg_t         reg_cfg;
  logic             fe_running = 1'b0;
  logic             reg_snap_vld = 1'b0;
  itf_snap_t [ 1:0] reg_snap = '0;
  itf_snap_t        reg_wide_snap = '0;
  logic      [31:0] reg_seq = '0;
  itf_en_t          reg_wide_en;
  reg_rsp_t         plain_rsp;
  itf_en_t   [ 1:0] plain_en;
  itf_en_t          plain_wide_en;
  itf_cfg_t         plain_cfg;

  chb_itf_regs #(
      .NUM_STREAMS(2),
      .HAS_WIDE   (1'b1)
  ) u_regs (
      .i_clk       (clk),
      .i_rst_n     (core_rst_n),
      .i_reg       (reg_req),
      .o_reg       (reg_rsp),
      .o_en        (reg_en),
      .o_wide_en   (reg_wide_en),
      .o_cfg       (reg_cfg),
      .i_fe_running(fe_running),
      .i_snap_vld  (reg_snap_vld),
      .i_snap      (reg_snap),
      .i_wide_snap (reg_wide_snap),
      .i_seq       (reg_seq)
  );

  // The same registers without the wide stream, on the same bus
  chb_itf_regs #(
      .NUM_STREAMS(2),
      .HAS_WIDE   (1'b0)
  ) u_regs_plain (
      .i_clk       (clk),
      .i_rst_n     (core_rst_n),
      .i_reg       (reg_req),
      .o_reg       (plain_rsp),
      .o_en        (plain_en),
      .o_wide_en   (plain_wide_en),
      .o_cfg       (plain_cfg),
      .i_fe_running(fe_running),
      .i_snap_vld  (reg_snap_vld),
      .i_snap      (reg_snap),
      .i_wide_snap (reg_wide_snap),
      .i_seq       (reg_seq)
  );

  // MODEL
  function automatic longint round_away(real value);
    return value >= 0 ? longint'($floor(value + 0.5)) : -longint'($floor(-value + 0.5));
  endfunction

  function automatic longint clamp(longint value, int width);
    longint top;
    top = (longint'(1) <<< (width - 1)) - 1;
    return value > top ? top : value < -top - 1 ? -top - 1 : value;
  endfunction

  function automatic longint asr(longint value, int shift);
    return value >>> shift;
  endfunction

  typedef struct {
    longint freq;
    longint s_re;
    longint s_im;
    longint steps[3];
    longint sum_v;
    longint sum_y;
    bit     lock;
  } notch_t;

  function automatic void notch_step(
      ref notch_t n, input bit enable, input int pole, input int step, input longint v_re,
      input longint v_im, input bit window_end, output longint y_re, output longint y_im);
    longint a;
    longint c;
    longint a_re, a_im, b_re, b_im, z_re, z_im, w_re, w_im, q_re, q_im, g, u;
    a    = (n.freq >> 24) & 255;
    c    = (n.freq >> 16) & 255;
    a_re = round_away(16384.0 * $cos(2.0 * PI * a / 256.0));
    a_im = round_away(16384.0 * $sin(2.0 * PI * a / 256.0));
    b_re = round_away(16384.0 * $cos(2.0 * PI * c / 65536.0));
    b_im = round_away(16384.0 * $sin(2.0 * PI * c / 65536.0));
    z_re = asr(a_re * b_re - a_im * b_im + 8192, 14);
    z_im = asr(a_re * b_im + a_im * b_re + 8192, 14);
    u    = 0;
    if (enable) begin
      w_re = asr(z_re * n.s_re - z_im * n.s_im + 8192, 14);
      w_im = asr(z_re * n.s_im + z_im * n.s_re + 8192, 14);
      q_re = asr(w_re + (longint'(1) <<< (pole - 1)), pole);
      q_im = asr(w_im + (longint'(1) <<< (pole - 1)), pole);
      n.s_re = clamp(v_re + w_re - q_re, ITF_S_W);
      n.s_im = clamp(v_im + w_im - q_im, ITF_S_W);
      y_re = clamp(v_re - q_re, ITF_V_W);
      y_im = clamp(v_im - q_im, ITF_V_W);
      g = y_re * q_im - y_im * q_re;
      u = g > 0 ? longint'(1) <<< step : g < 0 ? -(longint'(1) <<< step) : 0;
    end else begin
      n.s_re = 0;
      n.s_im = 0;
      y_re   = v_re;
      y_im   = v_im;
    end
    n.freq     = (n.freq - n.steps[0]) & 64'hFFFF_FFFF;
    n.steps[0] = n.steps[1];
    n.steps[1] = n.steps[2];
    n.steps[2] = u;
    n.sum_v += (v_re < 0 ? -v_re : v_re) + (v_im < 0 ? -v_im : v_im);
    n.sum_y += (y_re < 0 ? -y_re : y_re) + (y_im < 0 ? -y_im : y_im);
    if (window_end) begin
      n.lock  = 4 * n.sum_y < 3 * n.sum_v;
      n.sum_v = 0;
      n.sum_y = 0;
    end
  endfunction

  // Both samples of a pair use the estimate of the pair, and the estimate moves by the sign of
  // the summed errors of the pair three pairs back.
  function automatic void wide_notch_pair(ref notch_t n, input bit enable, input int pole,
                                          input int step, input longint v_re[PAIR],
                                          input longint v_im[PAIR], input bit window_end,
                                          output longint y_re[PAIR], output longint y_im[PAIR]);
    longint a;
    longint c;
    longint a_re, a_im, b_re, b_im, z_re, z_im, w_re, w_im, q_re, q_im, g_sum, u;
    a     = (n.freq >> 24) & 255;
    c     = (n.freq >> 16) & 255;
    a_re  = round_away(16384.0 * $cos(2.0 * PI * a / 256.0));
    a_im  = round_away(16384.0 * $sin(2.0 * PI * a / 256.0));
    b_re  = round_away(16384.0 * $cos(2.0 * PI * c / 65536.0));
    b_im  = round_away(16384.0 * $sin(2.0 * PI * c / 65536.0));
    z_re  = asr(a_re * b_re - a_im * b_im + 8192, 14);
    z_im  = asr(a_re * b_im + a_im * b_re + 8192, 14);
    g_sum = 0;
    for (int e = 0; e < PAIR; e++) begin
      if (enable) begin
        w_re = asr(z_re * n.s_re - z_im * n.s_im + 8192, 14);
        w_im = asr(z_re * n.s_im + z_im * n.s_re + 8192, 14);
        q_re = asr(w_re + (longint'(1) <<< (pole - 1)), pole);
        q_im = asr(w_im + (longint'(1) <<< (pole - 1)), pole);
        n.s_re = clamp(v_re[e] + w_re - q_re, ITF_S_W);
        n.s_im = clamp(v_im[e] + w_im - q_im, ITF_S_W);
        y_re[e] = clamp(v_re[e] - q_re, ITF_V_W);
        y_im[e] = clamp(v_im[e] - q_im, ITF_V_W);
        g_sum += y_re[e] * q_im - y_im[e] * q_re;
      end else begin
        n.s_re  = 0;
        n.s_im  = 0;
        y_re[e] = v_re[e];
        y_im[e] = v_im[e];
      end
      n.sum_v += (v_re[e] < 0 ? -v_re[e] : v_re[e]) + (v_im[e] < 0 ? -v_im[e] : v_im[e]);
      n.sum_y += (y_re[e] < 0 ? -y_re[e] : y_re[e]) + (y_im[e] < 0 ? -y_im[e] : y_im[e]);
    end
    u          = g_sum > 0 ? longint'(1) <<< step : g_sum < 0 ? -(longint'(1) <<< step) : 0;
    n.freq     = (n.freq - n.steps[0]) & 64'hFFFF_FFFF;
    n.steps[0] = n.steps[1];
    n.steps[1] = n.steps[2];
    n.steps[2] = u;
    if (window_end) begin
      n.lock  = 4 * n.sum_y < 3 * n.sum_v;
      n.sum_v = 0;
      n.sum_y = 0;
    end
  endfunction

  // STIMULUS
  // Two tones, noise, a pulse train with a hold, full-scale corners and
  // applies that switch every function on and off.
  longint   in_re           [TOTAL];
  longint   in_im           [TOTAL];
  longint   wide_re         [TOTAL] [PAIR];
  longint   wide_im         [TOTAL] [PAIR];
  itf_en_t  wide_en_at      [TOTAL];
  longint   wide_expect_re  [    $] [PAIR];
  longint   wide_expect_im  [    $] [PAIR];
  longint   wide_expect_snap[    $] [   4];
  int       wide_snap_end   [    $];
  bit       apply_at        [TOTAL];
  itf_en_t  en_at           [TOTAL];
  itf_cfg_t cfg_at          [TOTAL];
  longint   expect_re       [    $];
  longint   expect_im       [    $];
  longint   expect_snap     [    $] [   4];
  // last sample of each snapshot's window
  int       snap_end        [    $];

  task automatic build_stimulus();
    for (int n = 0; n < RESTART; n++) begin
      real re;
      real im;
      re = 40.0 * $cos(2.0 * PI * 2.3e6 / FS * n) + 15.0 * $cos(-2.0 * PI * 7.7e6 / FS * n + 1.0);
      im = 40.0 * $sin(2.0 * PI * 2.3e6 / FS * n) + 15.0 * $sin(-2.0 * PI * 7.7e6 / FS * n + 1.0);
      re += real'($signed($urandom_range(0, 32)) - 16);
      im += real'($signed($urandom_range(0, 32)) - 16);
      if (n > 1000 && n % 3000 < 40) begin
        re += 120.0;
        im -= 90.0;
      end
      in_re[n] = clamp(round_away(re) * 128 + longint'($urandom_range(0, 127)) - 64, ITF_V_W);
      in_im[n] = clamp(round_away(im) * 128 + longint'($urandom_range(0, 127)) - 64, ITF_V_W);
      apply_at[n] = 1'b0;
    end
    in_re[500] = -65536;
    in_im[500] = -65536;
    in_re[501] = 65535;
    in_im[501] = -65536;
    apply_at[300] = 1'b1;
    en_at[300] = '{blank: 1'b1, notch0: 1'b1, notch1: 1'b1};
    cfg_at[300] = '{threshold: 8'd100, hold: 16'd20, pole: {4'd5, 4'd6}, step: {4'd14, 4'd15}};
    apply_at[9000] = 1'b1;
    en_at[9000] = '{blank: 1'b1, notch0: 1'b0, notch1: 1'b1};
    cfg_at[9000] = '{threshold: 8'd60, hold: 16'd3, pole: {4'd2, 4'd10}, step: {4'd0, 4'd15}};
    apply_at[12000] = 1'b1;
    en_at[12000] = '{blank: 1'b1, notch0: 1'b1, notch1: 1'b1};
    cfg_at[12000] = '{
        threshold: 8'd255,
        hold: 16'hFFFF,
        pole: {4'd8, 4'd3},
        step: {4'd13, 4'd8}
    };
    apply_at[15000] = 1'b1;
    en_at[15000] = '{blank: 1'b0, notch0: 1'b1, notch1: 1'b0};
    cfg_at[15000] = '{threshold: 8'd0, hold: 16'd0, pole: {4'd6, 4'd6}, step: {4'd12, 4'd12}};
    apply_at[20000] = 1'b1;
    en_at[20000] = '{blank: 1'b1, notch0: 1'b1, notch1: 1'b1};
    cfg_at[20000] = '{threshold: 8'd0, hold: 16'd5, pole: {4'd6, 4'd6}, step: {4'd12, 4'd12}};
    apply_at[20100] = 1'b1;
    en_at[20100] = '{blank: 1'b0, notch0: 1'b1, notch1: 1'b1};
    cfg_at[20100] = '{threshold: 8'd0, hold: 16'd5, pole: {4'd6, 4'd6}, step: {4'd12, 4'd12}};

    // Second run: restarted while its first window's last sample, which also
    // carries an apply, is still inside the unit. Neither that window's
    // snapshot nor the apply may come out after the start.
    apply_at[CUT+100] = 1'b1;
    en_at[CUT+100] = '{blank: 1'b1, notch0: 1'b1, notch1: 1'b1};
    cfg_at[CUT+100] = '{
        threshold: 8'd70,
        hold: 16'd7,
        pole: {4'd5, 4'd7},
        step: {4'd13, 4'd14}
    };
    apply_at[RESTART-2] = 1'b1;
    en_at[RESTART-2] = '{blank: 1'b0, notch0: 1'b1, notch1: 1'b0};
    cfg_at[RESTART-2] = cfg_at[CUT+100];

    // Third run: a strong tone that notch 0 follows from 0 down to the coarse
    // angle 154 at its largest step, with a few pulses over the blanker's top
    // threshold. The first run left every function enabled, so a start that
    // kept its settings, state or window would show in the output.
    for (int n = RESTART; n < TOTAL; n++) begin
      real phase;
      phase = 2.0 * PI * TONE * real'(n - RESTART);
      in_re[n] = clamp(round_away(20000.0 * $cos(phase)) + longint'($urandom_range(0, 255)) - 128,
                       ITF_V_W);
      in_im[n] = clamp(round_away(20000.0 * $sin(phase)) + longint'($urandom_range(0, 255)) - 128,
                       ITF_V_W);
      if ((n - RESTART) % 7000 == 3000) begin
        in_re[n] = 60000;
        in_im[n] = -20000;
      end
      apply_at[n] = 1'b0;
    end
    apply_at[RESTART+10] = 1'b1;
    en_at[RESTART+10] = '{blank: 1'b1, notch0: 1'b1, notch1: 1'b1};
    cfg_at[RESTART+10] = '{
        threshold: 8'd255,
        hold: 16'd2,
        pole: {4'd6, 4'd4},
        step: {4'd10, 4'd15}
    };

    // The wide stream: its own tones at twice the rate, pulses that begin and end on either
    // sample of a pair, and in the third run a strong tone for notch 0. Its enables differ
    // from the main stream's at two of the applies.
    for (int n = 0; n < TOTAL; n++) begin
      wide_en_at[n] = en_at[n];
      for (int e = 0; e < PAIR; e++) begin
        longint k;
        real re;
        real im;
        k = 2 * n + e;
        if (n < RESTART) begin
          re = 55.0 * $cos(2.0 * PI * 5.1e6 / FS_WIDE * k) +
              20.0 * $cos(-2.0 * PI * 21.7e6 / FS_WIDE * k + 0.4);
          im = 55.0 * $sin(2.0 * PI * 5.1e6 / FS_WIDE * k) +
              20.0 * $sin(-2.0 * PI * 21.7e6 / FS_WIDE * k + 0.4);
          re += real'($signed($urandom_range(0, 32)) - 16);
          im += real'($signed($urandom_range(0, 32)) - 16);
          if (n > 700 && (k + 3) % 5800 < 57) begin
            re -= 110.0;
            im += 100.0;
          end
          wide_re[n][e] =
              clamp(round_away(re) * 128 + longint'($urandom_range(0, 127)) - 64, ITF_V_W);
          wide_im[n][e] =
              clamp(round_away(im) * 128 + longint'($urandom_range(0, 127)) - 64, ITF_V_W);
        end else begin
          real phase;
          phase = 2.0 * PI * TONE * real'(k - 2 * RESTART);
          wide_re[n][e] = clamp(
              round_away(18000.0 * $cos(phase)) + longint'($urandom_range(0, 255)) - 128, ITF_V_W);
          wide_im[n][e] = clamp(
              round_away(18000.0 * $sin(phase)) + longint'($urandom_range(0, 255)) - 128, ITF_V_W);
          if ((k - 2 * RESTART) % 9001 == 4001) begin
            wide_re[n][e] = -50000;
            wide_im[n][e] = 30000;
          end
        end
      end
    end
    wide_re[600][0]   = -65536;
    wide_im[600][0]   = -65536;
    wide_re[600][1]   = 65535;
    wide_im[600][1]   = -65536;
    wide_re[601][1]   = -65536;
    wide_im[601][1]   = 65535;
    wide_en_at[9000]  = '{blank: 1'b1, notch0: 1'b1, notch1: 1'b0};
    wide_en_at[15000] = '{blank: 1'b1, notch0: 1'b0, notch1: 1'b1};

    // Exactly at the threshold
    // The blanker takes only a sample whose magnitude is above 128 * T, so with T = 60 a sample
    // of magnitude 7,680 passes. Quiet samples before it let the hold of 3 run out first.
    for (int n = 10500; n < 10508; n++) begin
      in_re[n] = 128;
      in_im[n] = -256;
      for (int e = 0; e < PAIR; e++) begin
        wide_re[n][e] = -256;
        wide_im[n][e] = 128;
      end
    end
    in_re[10504]      = 3840;
    in_im[10504]      = -3840;
    wide_re[10504][0] = -5000;
    wide_im[10504][0] = 2680;
    wide_re[10505][1] = 7680;
    wide_im[10505][1] = 0;
  endtask

  int wide_angle_hits = 0;  // pairs through notch 0 of the wide stream at the coarse angle 154
  int wide_snap_first[3];

  task automatic run_wide_model();
    itf_en_t  en;
    itf_cfg_t cfg;
    notch_t   notch [2];
    longint   hold;
    longint   count;
    int       first;
    for (int n = 0; n < TOTAL; n++) begin
      longint b_re[PAIR], b_im[PAIR], y0_re[PAIR], y0_im[PAIR], y1_re[PAIR], y1_im[PAIR];
      bit window_end;
      if (n == 0 || n == CUT || n == RESTART) begin
        first = n;
        wide_snap_first[n == 0 ? 0 : n == CUT ? 1 : 2] = wide_expect_snap.size();
        en    = '0;
        cfg   = ITF_CFG_RESET;
        hold  = 0;
        count = 0;
        foreach (notch[j]) begin
          notch[j] = '{
              freq: 0,
              s_re: 0,
              s_im: 0,
              steps: '{0, 0, 0},
              sum_v: 0,
              sum_y: 0,
              lock: 0
          };
        end
      end
      if (apply_at[n]) begin
        en  = wide_en_at[n];
        cfg = cfg_at[n];
      end
      // Blanker, one wide sample after the other
      for (int e = 0; e < PAIR; e++) begin
        bit blank;
        blank = 1'b0;
        if (!en.blank) begin
          hold = 0;
        end else if ((wide_re[n][e] < 0 ? -wide_re[n][e] : wide_re[n][e])
                     + (wide_im[n][e] < 0 ? -wide_im[n][e] : wide_im[n][e])
                     > 128 * longint'(cfg.threshold)) begin
          blank = 1'b1;
          hold  = cfg.hold;
        end else if (hold > 0) begin
          blank = 1'b1;
          hold--;
        end
        b_re[e] = blank ? 0 : wide_re[n][e];
        b_im[e] = blank ? 0 : wide_im[n][e];
        if (blank && count < 64'hFFFF_FFFF) count++;
      end
      window_end = (n - first + 1) % WINDOW == 0;
      if (en.notch0 && ((notch[0].freq >> 24) & 255) == 154) wide_angle_hits++;
      wide_notch_pair(notch[0], en.notch0, int'(cfg.pole[0]), int'(cfg.step[0]), b_re, b_im,
                      window_end, y0_re, y0_im);
      wide_notch_pair(notch[1], en.notch1, int'(cfg.pole[1]), int'(cfg.step[1]), y0_re, y0_im,
                      window_end, y1_re, y1_im);
      wide_expect_re.push_back(y1_re);
      wide_expect_im.push_back(y1_im);
      if (window_end) begin
        wide_expect_snap.push_back('{notch[0].freq, notch[1].freq, count,
                                   {notch[1].lock, notch[0].lock}});
        wide_snap_end.push_back(n);
      end
    end
  endtask

  int angle_hits = 0;  // samples through notch 0 at the coarse angle 154
  int run_first[3] = '{0, CUT, RESTART};
  int snap_first[3];

  task automatic run_model();
    itf_en_t  en;
    itf_cfg_t cfg;
    notch_t   notch [2];
    longint   hold;
    longint   count;
    int       first;
    for (int n = 0; n < TOTAL; n++) begin
      longint b_re, b_im, y0_re, y0_im, y1_re, y1_im;
      bit blank, window_end;
      if (n == 0 || n == CUT || n == RESTART) begin
        first = n;
        snap_first[n == 0 ? 0 : n == CUT ? 1 : 2] = expect_snap.size();
        en    = '0;
        cfg   = ITF_CFG_RESET;
        hold  = 0;
        count = 0;
        foreach (notch[j]) begin
          notch[j] = '{
              freq: 0,
              s_re: 0,
              s_im: 0,
              steps: '{0, 0, 0},
              sum_v: 0,
              sum_y: 0,
              lock: 0
          };
        end
      end
      if (apply_at[n]) begin
        en  = en_at[n];
        cfg = cfg_at[n];
      end
      blank = 1'b0;
      if (!en.blank) begin
        hold = 0;
      end else if ((in_re[n] < 0 ? -in_re[n] : in_re[n]) + (in_im[n] < 0 ? -in_im[n] : in_im[n])
                   > 128 * longint'(cfg.threshold)) begin
        blank = 1'b1;
        hold  = cfg.hold;
      end else if (hold > 0) begin
        blank = 1'b1;
        hold--;
      end
      b_re = blank ? 0 : in_re[n];
      b_im = blank ? 0 : in_im[n];
      if (blank && count < 64'hFFFF_FFFF) count++;
      window_end = (n - first + 1) % WINDOW == 0;
      if (en.notch0 && ((notch[0].freq >> 24) & 255) == 154) angle_hits++;
      notch_step(notch[0], en.notch0, int'(cfg.pole[0]), int'(cfg.step[0]), b_re, b_im, window_end,
                 y0_re, y0_im);
      notch_step(notch[1], en.notch1, int'(cfg.pole[1]), int'(cfg.step[1]), y0_re, y0_im,
                 window_end, y1_re, y1_im);
      expect_re.push_back(y1_re);
      expect_im.push_back(y1_im);
      if (window_end) begin
        expect_snap.push_back('{notch[0].freq, notch[1].freq, count, {notch[1].lock, notch[0].lock}
                              });
        snap_end.push_back(n);
      end
    end
  endtask

  // CHECK
  int errors = 0;
  int outputs = 0;
  int snaps = 0;
  int locks = 0;
  int blanks = 0;
  int runs = 0;

  // The wide unit has the main unit's latency, so its pairs and snapshots come out with the
  // main unit's samples and snapshots.
  int wide_outputs = 0;
  int wide_snaps = 0;
  int wide_locks = 0;
  int wide_blanks = 0;
  int wide_runs = 0;

  always @(posedge clk) begin
    if (rst_n && (wide_out_valid != out_valid || wide_snap_vld != snap_vld)) begin
      $error("wide unit out of step: valid %b/%b, snapshot %b/%b", wide_out_valid, out_valid,
             wide_snap_vld, snap_vld);
      errors++;
    end
    if (rst_n && wide_out_apply && !wide_out_valid) begin
      $error("wide apply flag without a pair");
      errors++;
    end
    if (rst_n && wide_out_valid) begin
      if (wide_outputs >= TOTAL) begin
        $error("wide output beyond the input");
        errors++;
      end else if (wide_out_apply != apply_at[wide_outputs]) begin
        $error("pair %0d: apply flag %b, expected %b", wide_outputs, wide_out_apply,
               apply_at[wide_outputs]);
        errors++;
      end else begin
        for (int e = 0; e < PAIR; e++) begin
          if (longint'(wide_e_re[e]) != wide_expect_re[wide_outputs][e]
              || longint'(wide_e_im[e]) != wide_expect_im[wide_outputs][e]) begin
            if (errors < 10) begin
              $error("wide sample %0d: (%0d, %0d) expected (%0d, %0d)", 2 * wide_outputs + e,
                     wide_e_re[e], wide_e_im[e], wide_expect_re[wide_outputs][e],
                     wide_expect_im[wide_outputs][e]);
            end
            errors++;
          end
        end
      end
      wide_outputs++;
    end
    if (rst_n && wide_snap_vld) begin
      if (wide_snaps >= wide_expect_snap.size()
          || longint'(wide_snap.freq[0]) != wide_expect_snap[wide_snaps][0]
          || longint'(wide_snap.freq[1]) != wide_expect_snap[wide_snaps][1]
          || longint'(wide_snap.blanked) != wide_expect_snap[wide_snaps][2]
          || longint'(wide_snap.lock) != wide_expect_snap[wide_snaps][3]) begin
        $error("wide snapshot %0d: %h %h %0d %b", wide_snaps, wide_snap.freq[0], wide_snap.freq[1],
               wide_snap.blanked, wide_snap.lock);
        if (wide_snaps < wide_expect_snap.size()) begin
          $display("  expected %h %h %0d %b", wide_expect_snap[wide_snaps][0],
                   wide_expect_snap[wide_snaps][1], wide_expect_snap[wide_snaps][2],
                   wide_expect_snap[wide_snaps][3]);
        end
        errors++;
      end else if (wide_outputs - 1 < wide_snap_end[wide_snaps]
                   || wide_outputs - 1 > wide_snap_end[wide_snaps] + 16) begin
        $error("wide snapshot %0d after pair %0d, its window ends at %0d", wide_snaps,
               wide_outputs - 1, wide_snap_end[wide_snaps]);
        errors++;
      end
      wide_locks += $countones(wide_snap.lock);
      wide_blanks = int'(wide_snap.blanked);
      wide_snaps++;
    end
    if (rst_n && start) begin
      wide_outputs = run_first[wide_runs];
      wide_snaps   = wide_snap_first[wide_runs];
      wide_runs++;
    end
  end

  // A start drops whatever of the previous run is still inside the unit: at
  // most the three samples of its latency, and their snapshot and apply.
  always @(posedge clk) begin
    if (rst_n && out_apply && !out_valid) begin
      $error("apply flag without a sample");
      errors++;
    end
    if (rst_n && out_valid) begin
      if (outputs >= TOTAL) begin
        $error("output beyond the input");
        errors++;
      end else if (out_apply != apply_at[outputs]) begin
        $error("sample %0d: apply flag %b, expected %b", outputs, out_apply, apply_at[outputs]);
        errors++;
      end else if (longint'(e_re) != expect_re[outputs] || longint'(e_im) != expect_im[outputs]) begin
        if (errors < 10) begin
          $error("sample %0d: (%0d, %0d) expected (%0d, %0d)", outputs, e_re, e_im,
                 expect_re[outputs], expect_im[outputs]);
        end
        errors++;
      end
      outputs++;
    end
    if (rst_n && snap_vld) begin
      if (snaps >= expect_snap.size()
          || longint'(snap.freq[0]) != expect_snap[snaps][0]
          || longint'(snap.freq[1]) != expect_snap[snaps][1]
          || longint'(snap.blanked) != expect_snap[snaps][2]
          || longint'(snap.lock) != expect_snap[snaps][3]) begin
        $error("snapshot %0d: %h %h %0d %b", snaps, snap.freq[0], snap.freq[1], snap.blanked,
               snap.lock);
        errors++;
      end else if (outputs - 1 < snap_end[snaps] || outputs - 1 > snap_end[snaps] + 16) begin
        $error("snapshot %0d after output %0d, its window ends at %0d", snaps, outputs - 1,
               snap_end[snaps]);
        errors++;
      end
      locks += $countones(snap.lock);
      blanks = int'(snap.blanked);
      snaps++;
    end
    if (rst_n && start) begin
      if (runs > 0 && outputs < run_first[runs] - 3) begin
        $error("start after output %0d, the run ended at %0d", outputs - 1, run_first[runs] - 1);
        errors++;
      end
      outputs = run_first[runs];
      snaps   = snap_first[runs];
      runs++;
    end
  end

  // WIDE BLANK COUNT AT ITS TOP
  // A third wide unit blanks every sample. Its count is placed 6 below 2^32, so three pairs
  // later two blanked samples carry it past the top in one clock, and it must stop at 2^32 - 1.
  localparam logic [ITF_COUNT_W-1:0] SAT_PLACED = 32'hFFFF_FFFA;
  localparam int SAT_PLACED_AT = 10;  // pairs into the run

  logic            sat_start = 1'b0;
  logic            sat_valid = 1'b0;
  logic            sat_apply = 1'b0;
  itf_v_t    [1:0] sat_re = '{itf_v_t'(1000), itf_v_t'(-3)};
  itf_v_t    [1:0] sat_im = '{itf_v_t'(-1000), itf_v_t'(0)};
  logic            sat_snap_vld;
  itf_snap_t       sat_snap;
  bit              sat_checked = 1'b0;

  chb_itf #(
      .SAMPLES(PAIR)
  ) dut_sat (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_start   (sat_start),
      .i_valid   (sat_valid),
      .i_apply   (sat_apply),
      .i_new_en  ('{blank: 1'b1, notch0: 1'b0, notch1: 1'b0}),
      .i_new_cfg ('{threshold: 8'd0, hold: 16'd0, pole: {4'd6, 4'd6}, step: {4'd10, 4'd10}}),
      .i_d_re    (sat_re),
      .i_d_im    (sat_im),
      .o_valid   (),
      .o_apply   (),
      .o_e_re    (),
      .o_e_im    (),
      .o_snap_vld(sat_snap_vld),
      .o_snap    (sat_snap)
  );

  initial begin
    wait (rst_n);
    @(posedge clk);
    sat_start <= 1'b1;
    @(posedge clk);
    sat_start <= 1'b0;
    sat_valid <= 1'b1;
    sat_apply <= 1'b1;
    @(posedge clk);
    sat_apply <= 1'b0;
    repeat (SAT_PLACED_AT - 1) @(posedge clk);
    @(negedge clk);
    dut_sat.count_r = SAT_PLACED;
    @(posedge sat_snap_vld);
    if (sat_snap.blanked != '1) begin
      $error("wide blank count %h at the window end, expected ffffffff", sat_snap.blanked);
      errors++;
    end
    sat_checked = 1'b1;
  end

  // REGISTERS
  localparam logic [AXIL_AW-1:0] ITF_BASE = AXIL_AW'(32'h200);

  // The registers without the wide stream answer in the same cycle, into plain_rdata.
  logic [31:0] plain_rdata;

  task automatic reg_access(input bit write, input logic [7:0] offset, input logic [31:0] wdata,
                            output logic [31:0] rdata);
    bit answered;
    @(posedge clk);
    reg_req <= '{vld: 1'b1, we: write, addr: ITF_BASE + AXIL_AW'(offset), wdata: wdata};
    @(posedge clk);
    reg_req <= '0;
    answered = 1'b0;
    rdata = 'x;
    plain_rdata = 'x;
    for (int wait_cycles = 0; wait_cycles < 8 && !answered; wait_cycles++) begin
      @(negedge clk);
      if (reg_rsp.vld) begin
        answered = 1'b1;
        rdata = reg_rsp.rdata;
        if (plain_rsp.vld) plain_rdata = plain_rsp.rdata;
      end
    end
    if (!answered) begin
      $error("register 0x%03h: no response", 12'h200 + 12'(offset));
      errors++;
    end
  endtask

  task automatic reg_write(input logic [7:0] offset, input logic [31:0] wdata);
    logic [31:0] unused;
    reg_access(1'b1, offset, wdata, unused);
  endtask

  task automatic reg_expect_both(input logic [7:0] offset, input logic [31:0] expected,
                                 input logic [31:0] expected_plain);
    logic [31:0] rdata;
    reg_access(1'b0, offset, '0, rdata);
    if (rdata !== expected) begin
      $error("register 0x%03h reads %h, expected %h", 12'h200 + 12'(offset), rdata, expected);
      errors++;
    end
    if (plain_rdata !== expected_plain) begin
      $error("register 0x%03h without the wide stream reads %h, expected %h",
             12'h200 + 12'(offset), plain_rdata, expected_plain);
      errors++;
    end
  endtask

  task automatic reg_expect(input logic [7:0] offset, input logic [31:0] expected);
    reg_expect_both(offset, expected, expected);
  endtask

  task automatic expect_reset_values();
    reg_expect(8'h00, 32'h0000_0000);
    reg_expect(8'h04, 32'h0000_0000);
    reg_expect(8'h08, 32'h0000_66AA);
    for (int stream = 0; stream < 3; stream++) begin
      for (int offset = 0; offset < 16; offset += 4) begin
        reg_expect(8'(32'h10 + 16 * (stream == 2 ? 3 : stream) + offset), 32'h0);
      end
    end
    reg_expect(8'h30, 32'h0);
    if (reg_wide_en != '0 || plain_wide_en != '0) begin
      $error("wide enables not cleared by reset");
      errors++;
    end
  endtask

  // Stream 2, the wide stream, has its status at 0x240.
  task automatic expect_snapshot(input itf_snap_t [2:0] taken, input logic [31:0] seq);
    for (int stream = 0; stream < 2; stream++) begin
      reg_expect(8'(32'h10 + 16 * stream), taken[stream].freq[0]);
      reg_expect(8'(32'h14 + 16 * stream), taken[stream].freq[1]);
      reg_expect(8'(32'h18 + 16 * stream), taken[stream].blanked);
      reg_expect(8'(32'h1C + 16 * stream), 32'(taken[stream].lock));
    end
    reg_expect_both(8'h40, taken[2].freq[0], 32'h0);
    reg_expect_both(8'h44, taken[2].freq[1], 32'h0);
    reg_expect_both(8'h48, taken[2].blanked, 32'h0);
    reg_expect_both(8'h4C, 32'(taken[2].lock), 32'h0);
    reg_expect(8'h30, seq);
  endtask

  task automatic send_snapshot(input bit running, input itf_snap_t [2:0] taken,
                               input logic [31:0] seq);
    @(posedge clk);
    fe_running    <= running;
    reg_snap_vld  <= 1'b1;
    reg_snap      <= taken[1:0];
    reg_wide_snap <= taken[2];
    reg_seq       <= seq;
    @(posedge clk);
    reg_snap_vld  <= 1'b0;
    reg_snap      <= '0;
    reg_wide_snap <= '0;
    reg_seq       <= '0;
    @(posedge clk);
  endtask

  task automatic core_reset();
    @(posedge clk);
    core_rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    core_rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // Reset values, field widths and pole clamping, snapshots taken only while
  // the front end runs, and a core reset that clears every register.
  task automatic register_test();
    itf_snap_t [2:0] first;
    itf_snap_t [2:0] dropped;
    core_reset();
    expect_reset_values();
    reg_write(8'h00, 32'hFFFF_FFFF);
    reg_expect_both(8'h00, 32'h0000_0777, 32'h0000_0077);
    if (reg_wide_en != 3'b111 || plain_wide_en != '0) begin
      $error("wide enables %b and %b after writing all ones", reg_wide_en, plain_wide_en);
      errors++;
    end
    reg_write(8'h00, 32'h0000_0352);
    reg_expect_both(8'h00, 32'h0000_0352, 32'h0000_0052);
    if (reg_wide_en !=
        '{blank: 1'b1, notch0: 1'b1, notch1: 1'b0}
        || reg_en[0] != 3'b010 || reg_en[1] != 3'b101) begin
      $error("enables %b %b %b after writing 0x352", reg_wide_en, reg_en[1], reg_en[0]);
      errors++;
    end
    reg_write(8'h00, 32'h0000_0452);
    reg_expect_both(8'h00, 32'h0000_0452, 32'h0000_0052);
    reg_write(8'h04, 32'hFFFF_FFFF);
    reg_expect(8'h04, 32'h00FF_FFFF);
    reg_write(8'h04, 32'h1234_5678);
    reg_expect(8'h04, 32'h0034_5678);
    reg_write(8'h08, 32'h0000_01F0);
    reg_expect(8'h08, 32'h0000_22F0);
    reg_write(8'h08, 32'hFFFF_B3C5);
    reg_expect(8'h08, 32'h0000_A3C5);
    reg_write(8'h08, 32'h0000_7A9E);
    reg_expect(8'h08, 32'h0000_7A9E);
    reg_expect_both(8'h00, 32'h0000_0452, 32'h0000_0052);
    reg_expect(8'h04, 32'h0034_5678);
    foreach (first[stream]) begin
      first[stream] = '{
          freq: {$urandom(), $urandom()},
          blanked: $urandom(),
          lock: 2'($urandom())
      };
      dropped[stream] = ~first[stream];
    end
    send_snapshot(1'b1, first, 32'h0000_0003);
    expect_snapshot(first, 32'h0000_0003);
    send_snapshot(1'b0, dropped, 32'h0000_0004);
    expect_snapshot(first, 32'h0000_0003);
    core_reset();
    expect_reset_values();
  endtask

  initial begin
    register_test();
    build_stimulus();
    run_model();
    run_wide_model();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    for (int n = 0; n < TOTAL; n++) begin
      if (n == CUT) begin
        valid <= 1'b0;
        apply <= 1'b0;
        repeat (20) @(posedge clk);
        start <= 1'b1;
        @(posedge clk);
        start <= 1'b0;
      end
      if (n == RESTART) begin
        valid <= 1'b0;
        apply <= 1'b0;
        start <= 1'b1;
        @(posedge clk);
        start <= 1'b0;
      end
      valid   <= 1'b1;
      apply   <= apply_at[n];
      new_en  <= apply_at[n] ? en_at[n] : '0;
      new_cfg <= apply_at[n] ? cfg_at[n] : ITF_CFG_RESET;
      d_re    <= ITF_V_W'(in_re[n]);
      d_im    <= ITF_V_W'(in_im[n]);
      wide_new_en <= apply_at[n] ? wide_en_at[n] : '0;
      for (int e = 0; e < PAIR; e++) begin
        wide_d_re[e] <= ITF_V_W'(wide_re[n][e]);
        wide_d_im[e] <= ITF_V_W'(wide_im[n][e]);
      end
      @(posedge clk);
    end
    valid <= 1'b0;
    apply <= 1'b0;
    repeat (20) @(posedge clk);
    if (outputs != TOTAL || snaps != expect_snap.size()) begin
      $error("%0d outputs and %0d snapshots, expected %0d and %0d", outputs, snaps, TOTAL,
             expect_snap.size());
      errors++;
    end
    if (locks == 0 || blanks == 0 || angle_hits == 0) begin
      $error("no lock, no blanking or no estimate at the coarse angle 154 seen");
      errors++;
    end
    if (wide_outputs != TOTAL || wide_snaps != wide_expect_snap.size()) begin
      $error("%0d wide outputs and %0d snapshots, expected %0d and %0d", wide_outputs, wide_snaps,
             TOTAL, wide_expect_snap.size());
      errors++;
    end
    if (!sat_checked) begin
      $error("the wide blank count at its top was not checked");
      errors++;
    end
    if (wide_locks == 0 || wide_blanks == 0 || wide_angle_hits == 0) begin
      $error("wide stream: no lock, no blanking or no estimate at the coarse angle 154 seen");
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "tb_itf: %0d errors", errors);
    end
    $display("%0d samples through notch 0 at the coarse angle 154, %0d locks", angle_hits, locks);
    $display(
        "wide stream: %0d pairs through notch 0 at the coarse angle 154, %0d locks, %0d blanked",
        wide_angle_hits, wide_locks, wide_blanks);
    $display("PASS");
    $finish;
  end

endmodule
