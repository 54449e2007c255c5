// Interference unit against a model written from its formulas, sample by sample.
module tb;
  import chb_pkg::*;
  import chb_itf_pkg::*;

  localparam int SAMPLES = 30000;
  localparam int WINDOW = 1 << ITF_WINDOW_W;
  localparam real FS = 65.4704e6;
  localparam real PI = 3.14159265358979323846;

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

  // STIMULUS
  // Two tones, noise, a pulse train with a hold, full-scale corners and
  // applies that switch every function on and off.
  longint   in_re      [SAMPLES];
  longint   in_im      [SAMPLES];
  bit       apply_at   [SAMPLES];
  itf_en_t  en_at      [SAMPLES];
  itf_cfg_t cfg_at     [SAMPLES];
  longint   expect_re  [      $];
  longint   expect_im  [      $];
  longint   expect_snap[      $] [4];

  task automatic build_stimulus();
    for (int n = 0; n < SAMPLES; n++) begin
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
  endtask

  task automatic run_model();
    itf_en_t  en;
    itf_cfg_t cfg;
    notch_t   notch [2];
    longint   hold;
    longint   count;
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
    for (int n = 0; n < SAMPLES; n++) begin
      longint b_re, b_im, y0_re, y0_im, y1_re, y1_im;
      bit blank, window_end;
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
      window_end = (n + 1) % WINDOW == 0;
      notch_step(notch[0], en.notch0, int'(cfg.pole[0]), int'(cfg.step[0]), b_re, b_im, window_end,
                 y0_re, y0_im);
      notch_step(notch[1], en.notch1, int'(cfg.pole[1]), int'(cfg.step[1]), y0_re, y0_im,
                 window_end, y1_re, y1_im);
      expect_re.push_back(y1_re);
      expect_im.push_back(y1_im);
      if (window_end) begin
        expect_snap.push_back('{notch[0].freq, notch[1].freq, count, {notch[1].lock, notch[0].lock}
                              });
      end
    end
  endtask

  // CHECK
  int errors = 0;
  int outputs = 0;
  int snaps = 0;
  int locks = 0;
  int blanks = 0;

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (outputs >= SAMPLES) begin
        $error("output beyond the input");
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
      end
      locks += $countones(snap.lock);
      blanks = int'(snap.blanked);
      snaps++;
    end
  end

  initial begin
    build_stimulus();
    run_model();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    for (int n = 0; n < SAMPLES; n++) begin
      valid   <= 1'b1;
      apply   <= apply_at[n];
      new_en  <= apply_at[n] ? en_at[n] : '0;
      new_cfg <= apply_at[n] ? cfg_at[n] : ITF_CFG_RESET;
      d_re    <= ITF_V_W'(in_re[n]);
      d_im    <= ITF_V_W'(in_im[n]);
      @(posedge clk);
    end
    valid <= 1'b0;
    apply <= 1'b0;
    repeat (20) @(posedge clk);
    if (outputs != SAMPLES || snaps != expect_snap.size()) begin
      $error("%0d outputs and %0d snapshots, expected %0d and %0d", outputs, snaps, SAMPLES,
             expect_snap.size());
      errors++;
    end
    if (locks == 0 || blanks == 0) begin
      $error("no lock or no blanking seen");
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "tb_itf: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
