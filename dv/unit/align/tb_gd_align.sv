`include "gd_defs.vh"

module tb_gd_align;

  localparam int CAP_LEN = `GD_CAP_LEN;
  localparam int WIN_START = `GD_ALIGN_START;
  localparam int WIN_LEN = `GD_ALIGN_LEN;
  localparam int LAGS = `GD_NUM_LAGS;
  localparam int TONES = 24;
  localparam real FULL_SCALE = 32768.0;
  localparam real PI = 3.14159265358979;

  // tolerances against the real-arithmetic model
  localparam real GAIN_TOL = 4.0 / 16384.0;
  localparam int ERR_TOL_LSB = 4;
  localparam real ERR_TOL_REL = 0.01;
  localparam real DELAY_TOL = 0.1;
  localparam int PASS_BUDGET = 2 * 4300;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  // capture side
  logic                      cap_done;
  logic [   `GD_CHAIN_W-1:0] cap_chain;
  logic [`GD_BANK_GEN_W-1:0] cap_gen;
  logic [               1:0] cap_nbr_live;
  logic [     `GD_ENV_W-1:0] cap_env_max;
  logic                      rd_en;
  logic [`GD_CAP_ADDR_W-1:0] rd_ref_addr;
  logic [`GD_CAP_ADDR_W-1:0] rd_obs_addr;
  logic [    4*`GD_IQ_W-1:0] rd_ref;
  logic                      rd_clip;
  logic [      `GD_IQ_W-1:0] rd_obs;
  logic                      cap_release;

  // verdict and stream
  logic                      vrd_valid;
  logic [   `GD_CHAIN_W-1:0] vrd_chain;
  logic [`GD_BANK_GEN_W-1:0] vrd_gen;
  logic [     `GD_ERR_W-1:0] vrd_err;
  logic                      vrd_ack;
  logic                      vrd_go;
  logic [               7:0] lag;
  logic [              31:0] gain;
  logic                      sv_valid;
  logic                      sv_ready;
  logic [      `GD_IQ_W-1:0] sv_x;
  logic                      sv_clip;
  logic [      `GD_IQ_W-1:0] sv_a;
  logic [      `GD_IQ_W-1:0] sv_b;
  logic [      `GD_IQ_W-1:0] sv_e;
  logic                      sv_last;
  logic [   `GD_CHAIN_W-1:0] sv_chain;
  logic [`GD_BANK_GEN_W-1:0] sv_gen;
  logic [               1:0] sv_nbr_live;
  logic [     `GD_ENV_W-1:0] sv_env_max;
  logic [              31:0] sv_drive;
  logic [   4*`GD_EXP_W-1:0] sv_exp;

  // restarts of the delay estimates
  logic                      cmd_valid;
  logic [   `GD_CHAIN_W-1:0] cmd_chain;
  logic                      cmd_init;
  logic [`GD_NUM_CHAINS-1:0] active_valid;

  gd_align u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_cmd_valid   (cmd_valid),
      .s_cmd_chain   (cmd_chain),
      .s_cmd_init    (cmd_init),
      .s_active_valid(active_valid),
      .s_cap_done    (cap_done),
      .s_cap_chain   (cap_chain),
      .s_cap_gen     (cap_gen),
      .s_cap_nbr_live(cap_nbr_live),
      .s_cap_env_max (cap_env_max),
      .m_rd_en       (rd_en),
      .m_rd_ref_addr (rd_ref_addr),
      .m_rd_obs_addr (rd_obs_addr),
      .s_rd_ref      (rd_ref),
      .s_rd_clip     (rd_clip),
      .s_rd_obs      (rd_obs),
      .m_cap_release (cap_release),
      .m_vrd_valid   (vrd_valid),
      .m_vrd_chain   (vrd_chain),
      .m_vrd_gen     (vrd_gen),
      .m_vrd_err     (vrd_err),
      .s_vrd_ack     (vrd_ack),
      .s_vrd_go      (vrd_go),
      .m_lag         (lag),
      .m_gain        (gain),
      .m_sv_valid    (sv_valid),
      .s_sv_ready    (sv_ready),
      .m_sv_x        (sv_x),
      .m_sv_clip     (sv_clip),
      .m_sv_a        (sv_a),
      .m_sv_b        (sv_b),
      .m_sv_e        (sv_e),
      .m_sv_last     (sv_last),
      .m_sv_chain    (sv_chain),
      .m_sv_gen      (sv_gen),
      .m_sv_nbr_live (sv_nbr_live),
      .m_sv_env_max  (sv_env_max),
      .m_sv_drive    (sv_drive),
      .m_sv_exp      (sv_exp)
  );

  // capture memory with one cycle of read latency, unknown data when not read
  logic [4*`GD_IQ_W-1:0] ref_mem [CAP_LEN];
  logic [  `GD_IQ_W-1:0] obs_mem [CAP_LEN];
  logic                  clip_mem[CAP_LEN];
  bit                    held;

  always @(posedge clk) begin
    if (rd_en) begin
      rd_ref  <= ref_mem[rd_ref_addr];
      rd_clip <= clip_mem[rd_ref_addr];
      rd_obs  <= obs_mem[rd_obs_addr];
    end else begin
      rd_ref  <= 'x;
      rd_clip <= 1'bx;
      rd_obs  <= 'x;
    end
  end

  int errors;
  int cycle;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string text);
    errors++;
    $error("%s", text);
  endtask

  function automatic real uniform();
    return real'($urandom) / 4294967296.0;
  endfunction

  function automatic int sat16(input real value);
    longint rounded;
    rounded = longint'($floor(value + 0.5));
    if (rounded > 32767) return 32767;
    if (rounded < -32768) return -32768;
    return int'(rounded);
  endfunction

  function automatic int lo16(input logic [31:0] word);
    return int'($signed(word[15:0]));
  endfunction

  function automatic int hi16(input logic [31:0] word);
    return int'($signed(word[31:16]));
  endfunction

  function automatic logic [31:0] pack(input int i, input int q);
    logic [15:0] ii;
    logic [15:0] qq;
    ii = i[15:0];
    qq = q[15:0];
    return {qq, ii};
  endfunction

  // band-limited test signal, a sum of tones within +-0.15 cycles per sample
  class tone_set;
    real freq[TONES];
    real amp[TONES];
    real phase[TONES];
    real scale;

    function new(real rms_dbfs);
      real power;
      power = 0.0;
      for (int k = 0; k < TONES; k++) begin
        freq[k]  = (uniform() - 0.5) * 0.3;
        amp[k]   = 0.3 + 0.7 * uniform();
        phase[k] = 2.0 * PI * uniform();
        power += amp[k] * amp[k];
      end
      scale = FULL_SCALE * $pow(10.0, rms_dbfs / 20.0) / $sqrt(power);
    endfunction

    function void at(input real t, output real i, output real q);
      i = 0.0;
      q = 0.0;
      for (int k = 0; k < TONES; k++) begin
        i += amp[k] * $cos(2.0 * PI * freq[k] * t + phase[k]);
        q += amp[k] * $sin(2.0 * PI * freq[k] * t + phase[k]);
      end
      i *= scale;
      q *= scale;
    endfunction
  endclass

  // one capture with its true delay and gain
  typedef struct {
    string name;
    real   delay;
    real   gain_i;
    real   gain_q;
    real   compress;
    real   expand;
    bit    go;
    int    ready_pct;
    int    chain;
    int    gen;
    real   x_dbfs;
    real   a_dbfs;
    real   b_dbfs;
  } case_t;

  // clip hits come from a generator of their own, so the signal noise is the same as without them
  int clip_seed = 1;

  function automatic void build(input case_t c);
    tone_set x_tones;
    tone_set a_tones;
    tone_set b_tones;
    real xi, xq, yi, yq, ai, aq, bi, bq, oi, oq, p, g;
    x_tones = new(c.x_dbfs);
    a_tones = new(c.a_dbfs);
    b_tones = new(c.b_dbfs);
    for (int n = 0; n < CAP_LEN; n++) begin
      x_tones.at(real'(n), xi, xq);
      a_tones.at(real'(n), ai, aq);
      b_tones.at(real'(n), bi, bq);
      p = (xi * xi + xq * xq) / (FULL_SCALE * FULL_SCALE);
      yi = xi * (1.0 + c.expand * p);
      yq = xq * (1.0 + c.expand * p);
      ref_mem[n][127:96] = pack(sat16(bi), sat16(bq));
      ref_mem[n][95:64] = pack(sat16(ai), sat16(aq));
      ref_mem[n][63:32] = pack(sat16(yi), sat16(yq));
      ref_mem[n][31:0] = pack(sat16(xi), sat16(xq));
      clip_mem[n] = 1'($random(clip_seed));

      // the receiver sees the actuator output delayed, scaled and compressed, with a little noise
      x_tones.at(real'(n) - c.delay, xi, xq);
      p  = (xi * xi + xq * xq) / (FULL_SCALE * FULL_SCALE);
      yi = xi * (1.0 + c.expand * p);
      yq = xq * (1.0 + c.expand * p);
      p  = (yi * yi + yq * yq) / (FULL_SCALE * FULL_SCALE);
      g  = 1.0 - c.compress * p;

      // the fold-over of a strong compression stops at -0.4 to keep the receiver in range
      if (g < -0.4) g = -0.4;

      oi = g * (c.gain_i * yi - c.gain_q * yq) + (uniform() - 0.5);
      oq = g * (c.gain_i * yq + c.gain_q * yi) + (uniform() - 0.5);
      if (oi > 32000.0 || oi < -32000.0 || oq > 32000.0 || oq < -32000.0) begin
        $fatal(1, "test signal too large");
      end
      obs_mem[n] = pack(sat16(oi), sat16(oq));
    end
  endfunction

  // kept delay estimates of the model
  int want_follow = -1;
  int follows;
  int restarts;
  int tracks_seen;
  real track_delay_used;
  int track_delay_q16;
  bit last_followed;
  bit known[`GD_NUM_CHAINS];
  int kept[`GD_NUM_CHAINS];
  int fresh;
  int fresh_chain;

  // real-arithmetic model of the alignment, at the delay of the kept estimate when forced
  bit force_delay;
  int forced_delay_q16;
  int model_lag;
  real model_delay;
  real model_gain_i;
  real model_gain_q;
  real model_err;
  real model_drive;
  int model_exp[4];
  int model_exp_bound;
  int model_e_over;

  // integer model of the error stream, formed at the kept estimate only
  longint model_sxx;
  longint model_syy;
  longint model_syx_re;
  longint model_syx_im;
  int model_inv_i;
  int model_inv_q;
  int model_y_i[WIN_LEN];
  int model_y_q[WIN_LEN];
  int model_e_i[WIN_LEN];
  int model_e_q[WIN_LEN];

  function automatic int exponent_of(input real peak);
    int shift;
    if (peak <= 0.0) return 31;
    shift = 0;
    while (shift < 31 && peak * $pow(4.0, shift + 1) < 1073741824.0) shift++;
    return shift;
  endfunction

  // interpolator taps of the specification for the fraction mu in units of 2^-14
  localparam longint LagrangeWeight[8] = '{
      -3329,
      23302,
      -69905,
      116508,
      -116508,
      69905,
      -23302,
      3329
  };

  function automatic void exact_taps(input longint mu, output longint h[8]);
    longint p;
    bit first;
    for (int k = 0; k < 8; k++) begin
      first = 1'b1;
      for (int j = 0; j < 8; j++) begin
        if (j != k) begin
          if (first) p = mu - longint'(j - 3) * 16384;
          else p = (p * (mu - longint'(j - 3) * 16384) + 8192) >>> 14;
          first = 1'b0;
        end
      end
      h[k] = (p * LagrangeWeight[k] + (64'sd1 <<< 21)) >>> 22;
    end
  endfunction

  function automatic real lagrange(input int k, input real mu);
    real value;
    value = 1.0;
    for (int m = -3; m <= 4; m++) begin
      if (m != k) value *= (mu - m) / real'(k - m);
    end
    return value;
  endfunction

  function automatic void model();
    real re[LAGS];
    real im[LAGS];
    real pw[LAGS];
    real best, left, right, delta, mu, sxx, syy, sr, si, g2;
    real yi[WIN_LEN];
    real yq[WIN_LEN];
    real h[8];
    real peak_x, peak_a, peak_b, peak_e, peak_y, v;
    int best_index, base, n, shift, least;
    longint component, r_i, r_q, power, best_power;
    longint taps[8];
    longint sum_i, sum_q;

    for (int lane = 0; lane < LAGS; lane++) begin
      re[lane] = 0.0;
      im[lane] = 0.0;
      for (int w = 0; w < WIN_LEN; w++) begin
        n = WIN_START + w;
        re[lane] += lo16(
            obs_mem[n]
        ) * lo16(
            ref_mem[n-lane+64][63:32]
        ) + hi16(
            obs_mem[n]
        ) * hi16(
            ref_mem[n-lane+64][63:32]
        );
        im[lane] += hi16(
            obs_mem[n]
        ) * lo16(
            ref_mem[n-lane+64][63:32]
        ) - lo16(
            obs_mem[n]
        ) * hi16(
            ref_mem[n-lane+64][63:32]
        );
      end
    end

    // lane i correlates obs(n) with y(n + 64 - i), so it holds lag i - 64
    for (int lane = 0; lane < LAGS; lane++) begin
      pw[lane] = re[lane] * re[lane] + im[lane] * im[lane];
    end

    // The peak lag is chosen on the lag power of the specification, so that a delay near half a
    // sample, whose two lags are nearly tied, gets the lag that the truncated powers give.
    shift = 28;
    for (int lane = 0; lane < LAGS; lane++) begin
      for (int part = 0; part < 2; part++) begin
        component = longint'(part ? im[lane] : re[lane]);
        least = 0;
        while (least < 28 && (component <<< least) < (64'sd1 <<< 42) &&
               (component <<< least) >= -(64'sd1 <<< 42))
        least++;
        if (least < shift) shift = least;
      end
    end
    best_power = -1;
    best_index = 0;
    for (int lane = 0; lane < LAGS; lane++) begin
      r_i   = (longint'(re[lane]) <<< shift) >>> 28;
      r_q   = (longint'(im[lane]) <<< shift) >>> 28;
      power = r_i * r_i + r_q * r_q;
      if (power > best_power) begin
        best_power = power;
        best_index = lane;
      end
    end
    best = pw[best_index];
    model_lag = best_index - 64;
    delta = 0.0;
    if (best_index > 0 && best_index < LAGS - 1) begin
      left  = pw[best_index-1];
      right = pw[best_index+1];
      if (2.0 * best - left - right > 0.0)
        delta = (right - left) / (2.0 * (2.0 * best - left - right));
    end
    model_delay = model_lag + delta;
    if (force_delay) model_delay = real'(forced_delay_q16) / 65536.0;

    base = int'($floor(model_delay));
    mu   = model_delay - base;
    for (int k = 0; k < 8; k++) h[k] = lagrange(k - 3, mu);
    if (force_delay) begin
      base = forced_delay_q16 >>> 16;
      exact_taps(longint'(forced_delay_q16 & 32'hffff) >> 2, taps);
    end

    sxx = 0.0;
    syy = 0.0;
    sr = 0.0;
    si = 0.0;
    peak_x = 0.0;
    peak_a = 0.0;
    peak_b = 0.0;
    for (int w = 0; w < WIN_LEN; w++) begin
      n = WIN_START + w;
      yi[w] = 0.0;
      yq[w] = 0.0;
      if (force_delay) begin
        sum_i = 0;
        sum_q = 0;
        for (int k = 0; k < 8; k++) begin
          sum_i += taps[k] * lo16(obs_mem[n+base+k-3]);
          sum_q += taps[k] * hi16(obs_mem[n+base+k-3]);
        end
        model_y_i[w] = sat16(real'((sum_i + 32768) >>> 16));
        model_y_q[w] = sat16(real'((sum_q + 32768) >>> 16));
        yi[w] = real'(model_y_i[w]);
        yq[w] = real'(model_y_q[w]);
      end else begin
        for (int k = 0; k < 8; k++) begin
          yi[w] += h[k] * lo16(obs_mem[n+base+k-3]);
          yq[w] += h[k] * hi16(obs_mem[n+base+k-3]);
        end
      end
      syy += yi[w] * yi[w] + yq[w] * yq[w];
      sxx += lo16(ref_mem[n][31:0]) ** 2 + hi16(ref_mem[n][31:0]) ** 2;
      sr += yi[w] * lo16(ref_mem[n][31:0]) + yq[w] * hi16(ref_mem[n][31:0]);
      si += yq[w] * lo16(ref_mem[n][31:0]) - yi[w] * hi16(ref_mem[n][31:0]);
      v = lo16(ref_mem[n][31:0]) ** 2 + hi16(ref_mem[n][31:0]) ** 2;
      if (v > peak_x) peak_x = v;
      v = lo16(ref_mem[n][95:64]) ** 2 + hi16(ref_mem[n][95:64]) ** 2;
      if (v > peak_a) peak_a = v;
      v = lo16(ref_mem[n][127:96]) ** 2 + hi16(ref_mem[n][127:96]) ** 2;
      if (v > peak_b) peak_b = v;
    end
    model_gain_i = sr / sxx;
    model_gain_q = si / sxx;
    model_err = (syy * sxx > 0.0) ? 1.0 - (sr * sr + si * si) / (syy * sxx) : 1.0;
    model_drive = sxx / real'(WIN_LEN);

    model_exp[0] = exponent_of(peak_x);
    model_exp[1] = exponent_of(peak_a);
    model_exp[2] = exponent_of(peak_b);
    if (force_delay) begin
      error_stream();
      peak_e = 0.0;
      for (int w = 0; w < WIN_LEN; w++) begin
        v = real'(model_e_i[w]) ** 2 + real'(model_e_q[w]) ** 2;
        if (v > peak_e) peak_e = v;
      end
      model_exp[3] = exponent_of(peak_e);
    end
    g2 = model_gain_i * model_gain_i + model_gain_q * model_gain_q;

    // the error shift may rest on |e| <= |x| + |y~| / |G| instead of the error peak
    peak_y = 0.0;
    for (int w = 0; w < WIN_LEN; w++) begin
      v = yi[w] * yi[w] + yq[w] * yq[w];
      if (v > peak_y) peak_y = v;
    end
    model_exp_bound = (g2 > 0.0) ? exponent_of(peak_y / g2) : 31;
    if (model_exp[0] < model_exp_bound) model_exp_bound = model_exp[0];
    model_exp_bound = (model_exp_bound > 0) ? model_exp_bound - 1 : 0;
  endfunction

  // window sums as the gain step takes them, for the exact error code
  `include "gd_err_code_model.svh"

  typedef logic signed [127:0] wide_t;

  // floor(a * 2^k)
  function automatic wide_t scaled(input wide_t a, input int k);
    return (k >= 0) ? a <<< k : a >>> -k;
  endfunction

  // floor(a / 2^t + 1/2)
  function automatic wide_t rounded(input wide_t a, input int t);
    return (t <= 0) ? a <<< -t : (a + (wide_t'(1) <<< (t - 1))) >>> t;
  endfunction

  function automatic int bit_length(input wide_t a);
    return top_bit(a < 0 ? ~a : a) + 1;
  endfunction

  function automatic int clamp24(input wide_t a);
    if (a > 8388607) return 8388607;
    if (a < -8388608) return -8388608;
    return int'(a);
  endfunction

  function automatic int saturate16(input longint a);
    if (a > 32767) return 32767;
    if (a < -32768) return -32768;
    return int'(a);
  endfunction

  // inverse gain 1/G in Q6.17 from the exact window sums
  function automatic void inverse_gain(input longint xx, input longint re, input longint im,
                                       output int inv_i, output int inv_q);
    wide_t mx, mi, mq, m, rcp, ui, uq;
    int sx, sy, sm, t;
    inv_i = 0;
    inv_q = 0;
    if (xx == 0 || (re == 0 && im == 0)) return;
    sx = 47 - top_bit(xx);
    sy = 47 - ((bit_length(re) > bit_length(im)) ? bit_length(re) : bit_length(im));
    mx = scaled(xx, sx - 24);
    mi = scaled(re, sy - 24);
    mq = scaled(im, sy - 24);
    m = mi * mi + mq * mq;
    sm = 47 - top_bit(m);
    rcp = (wide_t'(1) <<< 70) / (m <<< sm);
    ui = rounded(mx * mi, 23);
    uq = rounded(-(mx * mq), 23);
    t = 30 + sx - sy - sm;
    inv_i = clamp24(rounded(ui * rcp, t));
    inv_q = clamp24(rounded(uq * rcp, t));
  endfunction

  // exact window sums of the interpolated observation, then e = x - y~ * (1/G) per sample
  function automatic void error_stream();
    longint x_i, x_q, y_i, y_q, c_i, c_q;
    model_sxx = 0;
    model_syy = 0;
    model_syx_re = 0;
    model_syx_im = 0;
    for (int w = 0; w < WIN_LEN; w++) begin
      x_i = lo16(ref_mem[WIN_START+w][31:0]);
      x_q = hi16(ref_mem[WIN_START+w][31:0]);
      y_i = model_y_i[w];
      y_q = model_y_q[w];
      model_sxx += x_i * x_i + x_q * x_q;
      model_syy += y_i * y_i + y_q * y_q;
      model_syx_re += y_i * x_i + y_q * x_q;
      model_syx_im += y_q * x_i - y_i * x_q;
    end
    inverse_gain(model_sxx, model_syx_re, model_syx_im, model_inv_i, model_inv_q);

    model_e_over = 0;
    for (int w = 0; w < WIN_LEN; w++) begin
      x_i = lo16(ref_mem[WIN_START+w][31:0]);
      x_q = hi16(ref_mem[WIN_START+w][31:0]);
      y_i = model_y_i[w];
      y_q = model_y_q[w];
      c_i = (y_i * model_inv_i - y_q * model_inv_q + 65536) >>> 17;
      c_q = (y_i * model_inv_q + y_q * model_inv_i + 65536) >>> 17;
      model_e_i[w] = saturate16(x_i - c_i);
      model_e_q[w] = saturate16(x_q - c_q);
      if (model_e_i[w] != x_i - c_i || model_e_q[w] != x_q - c_q) model_e_over++;
    end
  endfunction

  logic [43:0] sums_sxx;
  logic [43:0] sums_syy;
  logic signed [44:0] sums_syx_re;
  logic signed [44:0] sums_syx_im;
  int sums_seen;

  // verdict responder
  int verdict_delay;
  bit verdict_go;
  int verdict_seen;
  int verdict_cycle;
  bit ack_seen;
  logic [`GD_ERR_W-1:0] verdict_err;

  always @(posedge clk) begin
    if (!rst_n) begin
      vrd_ack <= 1'b0;
      vrd_go <= 1'b0;
      verdict_seen <= 0;
    end else begin
      vrd_ack <= 1'b0;
      if (!vrd_valid) verdict_seen <= 0;
      if (vrd_valid && !vrd_ack) begin
        if (verdict_seen == 0) begin
          verdict_cycle <= cycle;
          verdict_err   <= vrd_err;
        end else if (vrd_err != verdict_err || vrd_chain != cap_chain || vrd_gen != cap_gen) begin
          fail("verdict request changed while waiting");
        end
        verdict_seen <= verdict_seen + 1;
        if (verdict_seen == verdict_delay) begin
          vrd_ack <= 1'b1;
          vrd_go  <= verdict_go;
        end
      end
      if (vrd_valid && ack_seen) fail("verdict request still valid after the ack");
      ack_seen <= vrd_valid && vrd_ack;
    end
  end

  // stream checker with backpressure
  int ready_pct;
  int beats;
  int releases;
  int last_seen;
  int stalls;
  logic [31:0] held_x, held_e;
  logic held_clip;
  bit   held_valid;
  int   e_mismatches;

  always @(posedge clk) begin
    if (!rst_n) begin
      sv_ready <= 1'b0;
    end else begin
      sv_ready <= ($urandom_range(99) < ready_pct);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (held_valid && !(sv_valid && sv_x == held_x && sv_e == held_e && sv_clip == held_clip))
      begin
        fail("stream beat changed or dropped under backpressure");
      end
      held_valid <= sv_valid && !sv_ready;
      held_x <= sv_x;
      held_clip <= sv_clip;
      held_e <= sv_e;
      if (sv_valid && !sv_ready) stalls++;
      if (cap_release) begin
        releases++;
        if (!held) fail("release without a held capture");
        held = 1'b0;
      end
      if (sv_valid && sv_ready) begin
        int n;
        n = WIN_START + beats;
        if (beats >= WIN_LEN) begin
          fail("more than one window of beats");
        end else begin
          if (sv_x != ref_mem[n][31:0] || sv_a != ref_mem[n][95:64] || sv_b != ref_mem[n][127:96]) begin
            fail($sformatf("beat %0d: reference words differ", beats));
          end
          if (sv_clip !== clip_mem[n]) fail($sformatf("beat %0d: clip hit differs", beats));
          if (sv_e !== pack(model_e_i[beats], model_e_q[beats])) begin
            e_mismatches++;
            fail($sformatf(
                 "beat %0d: e %0d %0d, expected %0d %0d from x %0d %0d and y~ %0d %0d",
                 beats,
                 lo16(
                     sv_e
                 ),
                 hi16(
                     sv_e
                 ),
                 model_e_i[beats],
                 model_e_q[beats],
                 lo16(
                     ref_mem[n][31:0]
                 ),
                 hi16(
                     ref_mem[n][31:0]
                 ),
                 model_y_i[beats],
                 model_y_q[beats]
                 ));
          end
          if (sv_last != (beats == WIN_LEN - 1))
            fail($sformatf("beat %0d: last %b", beats, sv_last));
        end
        if (sv_chain != cap_chain || sv_gen != cap_gen || sv_nbr_live != cap_nbr_live ||
            sv_env_max != cap_env_max) begin
          fail("stream header differs from the capture");
        end
        beats++;
      end
    end
  end

  // header fields must hold from the first beat to the last
  logic [31:0] header_drive;
  logic [4*`GD_EXP_W-1:0] header_exp;
  bit stream_open;
  always @(posedge clk) begin
    if (rst_n && sv_valid) begin
      if (!stream_open) begin
        header_drive <= sv_drive;
        header_exp   <= sv_exp;
        stream_open  <= 1'b1;
      end else if (sv_drive != header_drive || sv_exp != header_exp) begin
        fail("stream header moved during the stream");
      end
    end
    if (cap_release) stream_open <= 1'b0;
  end

  task automatic run_case(input case_t c);
    int start_cycle;
    int rtl_lag;
    real rtl_gain_i, rtl_gain_q, e_rtl, diff;
    int release_before;
    int sums_before;
    int tracks_before;
    expect_t code_model;
    int exp_rtl;

    build(c);
    model();
    $display("%s: true delay %0.3f, model delay %0.3f, lag %0d, E %0.6f", c.name, c.delay,
             model_delay, model_lag, model_err);
    if ((c.gain_i != 0.0 || c.gain_q != 0.0) &&
        ((model_delay - c.delay) > DELAY_TOL || (c.delay - model_delay) > DELAY_TOL)) begin
      fail($sformatf("%s: model delay %0.3f far from the true %0.3f", c.name, model_delay, c.delay
           ));
    end

    verdict_go = c.go;
    verdict_delay = $urandom_range(20);
    ready_pct = c.ready_pct;
    beats = 0;
    e_mismatches = 0;
    stalls = 0;
    release_before = releases;
    sums_before = sums_seen;
    cap_chain = c.chain[`GD_CHAIN_W-1:0];
    cap_gen = c.gen[`GD_BANK_GEN_W-1:0];
    cap_nbr_live = 2'(c.chain);
    cap_env_max = 31'(c.gen * 1000 + 7);

    @(posedge clk);
    held = 1'b1;
    cap_done <= 1'b1;
    start_cycle = cycle + 1;
    @(posedge clk);
    cap_done <= 1'b0;

    // The interpolator runs at the kept estimate, which the monitor below checks against the
    // rule of the specification, so the model interpolates there as the specification does.
    tracks_before = tracks_seen;
    wait (tracks_seen != tracks_before);
    force_delay = 1'b1;
    forced_delay_q16 = track_delay_q16;
    model();
    force_delay = 1'b0;
    $display("%s: kept estimate %0.4f (%s), model at it", c.name, track_delay_used,
             last_followed ? "followed" : "fresh");
    wait (vrd_valid);
    $display("%s: verdict request after %0d cycles", c.name, cycle - start_cycle);
    if (cycle - start_cycle > PASS_BUDGET) begin
      fail(
          $sformatf(
          "%s: passes 1 and 2 took %0d cycles, budget %0d", c.name, cycle - start_cycle, PASS_BUDGET
          ));
    end
    wait (releases != release_before);
    repeat (3) @(posedge clk);

    // lag and gain
    rtl_lag = int'($signed(lag));
    if (rtl_lag != model_lag) fail($sformatf("%s: lag %0d, model %0d", c.name, rtl_lag, model_lag));
    rtl_gain_i = real'($signed(gain[15:0])) / 16384.0;
    rtl_gain_q = real'($signed(gain[31:16])) / 16384.0;
    diff = rtl_gain_i - model_gain_i;
    if (diff < 0.0) diff = -diff;
    if (diff > GAIN_TOL)
      fail($sformatf("%s: gain I %0.5f, model %0.5f", c.name, rtl_gain_i, model_gain_i));
    diff = rtl_gain_q - model_gain_q;
    if (diff < 0.0) diff = -diff;
    if (diff > GAIN_TOL)
      fail($sformatf("%s: gain Q %0.5f, model %0.5f", c.name, rtl_gain_q, model_gain_q));

    // error code, exact from the window sums, and near the real-arithmetic model
    if (sums_seen != sums_before + 1)
      fail($sformatf("%s: %0d gain steps", c.name, sums_seen - sums_before));
    if (sums_sxx != 44'(model_sxx) || sums_syy != 44'(model_syy) ||
        sums_syx_re != 45'(model_syx_re) || sums_syx_im != 45'(model_syx_im)) begin
      fail($sformatf(
           "%s: window sums %0d %0d %0d %0d, model %0d %0d %0d %0d",
           c.name,
           sums_sxx,
           sums_syy,
           sums_syx_re,
           sums_syx_im,
           model_sxx,
           model_syy,
           model_syx_re,
           model_syx_im
           ));
    end
    code_model = code_of_sums(sums_sxx, sums_syy, sums_syx_re, sums_syx_im);
    if (verdict_err !== code_model.code) begin
      fail($sformatf(
           "%s: code 0x%04h, model of the sums 0x%04h", c.name, verdict_err, code_model.code));
    end
    e_rtl = value_of(verdict_err);
    diff  = e_rtl - model_err;
    if (diff < 0.0) diff = -diff;
    if (diff > (ERR_TOL_LSB + ERR_TOL_REL * model_err * 65536.0) / 65536.0) begin
      fail($sformatf("%s: E %g (code 0x%04h), model %g", c.name, e_rtl, verdict_err, model_err));
    end
    $display("%s: E %g (code 0x%04h, model %g), gain %0.5f %0.5f (model %0.5f %0.5f)", c.name,
             e_rtl, verdict_err, model_err, rtl_gain_i, rtl_gain_q, model_gain_i, model_gain_q);

    if (c.go) begin
      if (beats != WIN_LEN) fail($sformatf("%s: %0d beats", c.name, beats));
      $display("%s: %0d beats, %0d stalls, %0d e beats differ, 1/G %0d %0d (2^-17)", c.name, beats,
               stalls, e_mismatches, model_inv_i, model_inv_q);
      if (e_mismatches != 0) begin
        $display("%s: sums Sxx %0d, Syy %0d, Syx %0d %0d", c.name, model_sxx, model_syy,
                 model_syx_re, model_syx_im);
      end
      diff = real'(header_drive) - model_drive;
      if (diff < 0.0) diff = -diff;
      if (diff > 1.0 + 2.0e-5 * model_drive) begin
        fail($sformatf("%s: drive %0d, model %0.1f", c.name, header_drive, model_drive));
      end
      for (int s = 0; s < 3; s++) begin
        exp_rtl = int'(header_exp[s*`GD_EXP_W+:`GD_EXP_W]);
        if (exp_rtl != model_exp[s])
          fail($sformatf("%s: exponent %0d is %0d, model %0d", c.name, s, exp_rtl, model_exp[s]));
      end
      exp_rtl = int'(header_exp[3*`GD_EXP_W+:`GD_EXP_W]);
      if (exp_rtl > model_exp[3] || exp_rtl > model_exp_bound ||
          exp_rtl < model_exp_bound - 2) begin
        fail($sformatf(
             "%s: error exponent %0d, error peak allows %0d, bound %0d",
             c.name,
             exp_rtl,
             model_exp[3],
             model_exp_bound
             ));
      end
      $display("%s: exponents %0d %0d %0d %0d, error peak allows %0d, bound %0d", c.name,
               header_exp[0+:`GD_EXP_W], header_exp[`GD_EXP_W+:`GD_EXP_W],
               header_exp[2*`GD_EXP_W+:`GD_EXP_W], exp_rtl, model_exp[3], model_exp_bound);
    end else if (beats != 0) begin
      fail($sformatf("%s: %0d beats after a refused verdict", c.name, beats));
    end
  endtask

  case_t cases[$];
  real linear_err;

  initial begin
    case_t c;
    rst_n = 1'b0;
    cmd_valid = 1'b0;
    cmd_chain = '0;
    cmd_init = 1'b0;
    active_valid = '1;
    cap_done = 1'b0;
    cap_chain = '0;
    cap_gen = '0;
    cap_nbr_live = '0;
    cap_env_max = '0;
    ready_pct = 100;
    held = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (40) @(posedge clk);

    c = '{
        name: "linear",
        delay: -17.37,
        gain_i: 0.66,
        gain_q: 0.45,
        compress: 0.0,
        expand: 0.0,
        go: 1'b1,
        ready_pct: 100,
        chain: 5,
        gen: 17,
        x_dbfs: -11.0,
        a_dbfs: -12.0,
        b_dbfs: -13.0
    };
    run_case(c);
    linear_err = value_of(verdict_err);
    if (linear_err > 65.0 / 65536.0) fail($sformatf("linear observation gives E %g", linear_err));

    c = '{
        name: "distorted",
        delay: 41.62,
        gain_i: -0.65,
        gain_q: -1.12,
        compress: 1.2,
        expand: 0.0,
        go: 1'b1,
        ready_pct: 60,
        chain: 62,
        gen: 200,
        x_dbfs: -11.0,
        a_dbfs: -12.0,
        b_dbfs: -13.0
    };
    run_case(c);
    if (value_of(
            verdict_err
        ) < 20.0 * (linear_err + 1.0 / 65536.0) || value_of(
            verdict_err
        ) < 300.0 / 65536.0) begin
      fail($sformatf(
           "distorted observation gives E %g against %g", value_of(verdict_err), linear_err));
    end

    c = '{
        name: "refused",
        delay: 3.5,
        gain_i: 1.2,
        gain_q: -0.3,
        compress: 0.3,
        expand: 0.2,
        go: 1'b0,
        ready_pct: 100,
        chain: 1,
        gen: 3,
        x_dbfs: -12.0,
        a_dbfs: -14.0,
        b_dbfs: -16.0
    };
    run_case(c);

    c = '{
        name: "expanded",
        delay: -60.81,
        gain_i: 0.2,
        gain_q: 0.31,
        compress: 0.5,
        expand: 0.4,
        go: 1'b1,
        ready_pct: 25,
        chain: 33,
        gen: 99,
        x_dbfs: -11.0,
        a_dbfs: -12.0,
        b_dbfs: -13.0
    };
    run_case(c);

    // quiet streams give exponents above zero and a low drive
    c = '{
        name: "quiet",
        delay: 12.2,
        gain_i: 0.9,
        gain_q: -0.2,
        compress: 0.0,
        expand: 0.0,
        go: 1'b1,
        ready_pct: 80,
        chain: 40,
        gen: 41,
        x_dbfs: -36.0,
        a_dbfs: -30.0,
        b_dbfs: -45.0
    };
    run_case(c);

    // the receiver folds the peaks over, so e passes full scale and saturates
    c = '{
        name: "overdriven",
        delay: -5.4,
        gain_i: 0.9,
        gain_q: 0.35,
        compress: 2.2,
        expand: 0.0,
        go: 1'b1,
        ready_pct: 70,
        chain: 9,
        gen: 77,
        x_dbfs: -9.5,
        a_dbfs: -12.0,
        b_dbfs: -13.0
    };
    run_case(c);
    $display("overdriven: %0d beats with e saturated", model_e_over);
    if (model_e_over == 0) fail("overdriven: e stays inside full scale");

    // quiet streams folded over at their peaks bring the error peak close to its bound
    c = '{
        name: "quiet folded",
        delay: 7.9,
        gain_i: 0.85,
        gain_q: 0.3,
        compress: 900.0,
        expand: 0.0,
        go: 1'b1,
        ready_pct: 90,
        chain: 21,
        gen: 5,
        x_dbfs: -36.0,
        a_dbfs: -30.0,
        b_dbfs: -45.0
    };
    run_case(c);

    // At 45 degrees |I| and |Q| of 1/G are both |1/G| / sqrt(2), the furthest that the larger
    // part falls below |1/G| and the furthest |I| + |Q| lies above it. The gain puts |1/G| just
    // above one, and quiet expanded streams leave the shift of e to the bound on y~ / G.
    c = '{
        name: "45 degrees",
        delay: -23.45,
        gain_i: 0.61,
        gain_q: 0.61,
        compress: 0.0,
        expand: 300.0,
        go: 1'b1,
        ready_pct: 100,
        chain: 12,
        gen: 45,
        x_dbfs: -36.0,
        a_dbfs: -12.0,
        b_dbfs: -13.0
    };
    run_case(c);

    // |1/G| near 80 is past the 64 that Q6.17 holds, so the inverse gain clamps
    c = '{
        name: "attenuated",
        delay: 30.3,
        gain_i: 0.012,
        gain_q: -0.0045,
        compress: 0.0,
        expand: 0.0,
        go: 1'b1,
        ready_pct: 100,
        chain: 50,
        gen: 8,
        x_dbfs: -11.0,
        a_dbfs: -12.0,
        b_dbfs: -13.0
    };
    run_case(c);
    if (model_inv_i != 8388607) fail("attenuated: the inverse gain does not clamp");

    // a silent receiver gives Syx = 0 and no delay to find, so e equals x
    c = '{
        name: "silent",
        delay: 0.0,
        gain_i: 0.0,
        gain_q: 0.0,
        compress: 0.0,
        expand: 0.0,
        go: 1'b1,
        ready_pct: 100,
        chain: 51,
        gen: 9,
        x_dbfs: -11.0,
        a_dbfs: -12.0,
        b_dbfs: -13.0
    };
    run_case(c);
    if (model_syx_re != 0 || model_syx_im != 0) fail("silent: the observation is not silent");

    // the same chain again: the estimate follows a fresh one within half a sample, restarts
    // on a larger step, at an init and while the active bank is invalid
    c = '{
        name: "linear again",
        delay: -17.37,
        gain_i: 0.66,
        gain_q: 0.45,
        compress: 0.0,
        expand: 0.0,
        go: 1'b1,
        ready_pct: 100,
        chain: 5,
        gen: 18,
        x_dbfs: -11.0,
        a_dbfs: -12.0,
        b_dbfs: -13.0
    };
    want_follow = 1;
    run_case(c);
    c.name  = "linear moved 0.3";
    c.delay = -17.07;
    c.gen   = 19;
    run_case(c);
    c.name = "linear stepped";
    c.delay = -16.2;
    c.gen = 20;
    want_follow = 0;
    run_case(c);
    c.name = "linear after init";
    c.gen  = 21;
    @(posedge clk);
    cmd_valid <= 1'b1;
    cmd_chain <= 6'd5;
    cmd_init  <= 1'b1;
    @(posedge clk);
    cmd_valid <= 1'b0;
    cmd_init  <= 1'b0;
    run_case(c);
    c.name = "linear after invalidation";
    c.gen  = 22;
    @(posedge clk);
    active_valid[5] <= 1'b0;
    repeat (3) @(posedge clk);
    active_valid[5] <= 1'b1;
    run_case(c);
    c.name = "linear kept";
    c.gen = 23;
    want_follow = 1;
    run_case(c);

    // an init of another chain leaves the estimate of this one
    @(posedge clk);
    cmd_valid <= 1'b1;
    cmd_chain <= 6'd6;
    cmd_init  <= 1'b1;
    @(posedge clk);
    cmd_valid <= 1'b0;
    cmd_init  <= 1'b0;
    c.name = "linear beside an init";
    c.gen  = 24;
    run_case(c);
    if (follows < 4 || restarts < 11) begin
      fail($sformatf("%0d captures followed the kept estimate and %0d restarted", follows, restarts
           ));
    end

    if (releases != 17) fail($sformatf("%0d releases for 17 captures", releases));
    if (errors != 0) begin
      $error("%0d errors", errors);
    end else begin
      $display("PASS");
    end
    $finish;
  end

  initial begin
    #50_000_000;
    $error("timeout");
    $finish;
  end

  // sampled last, so that the processes above keep their random streams
  always @(posedge clk) begin
    if (rst_n && u_dut.gain_start) begin
      sums_sxx <= u_dut.stats_sxx;
      sums_syy <= u_dut.stats_syy;
      sums_syx_re <= u_dut.stats_syx_re;
      sums_syx_im <= u_dut.stats_syx_im;
      sums_seen <= sums_seen + 1;
    end
  end

  // kept delay estimates: every fresh estimate of the aligner against the rule of the
  // specification, Q8.16, half a sample of range and a step of a quarter of the difference
  always @(posedge clk) begin
    int difference, expected;
    bit follow;
    if (rst_n !== 1'b1) begin
      foreach (known[index]) known[index] = 1'b0;
    end else begin
      if (u_dut.frac_done) begin
        fresh = int'($signed(u_dut.math_delay));
        fresh_chain = int'(u_dut.chain_reg);
      end
      if (u_dut.track_done) begin
        difference = fresh - kept[fresh_chain];
        follow = known[fresh_chain] && difference <= 32768 && difference >= -32768;
        expected = follow ? kept[fresh_chain] + (difference >>> 2) : fresh;
        if (int'($signed(u_dut.track_delay)) != expected) begin
          fail($sformatf(
               "chain %0d: kept estimate %0d, expected %0d (fresh %0d, kept %0d, known %0d)",
               fresh_chain,
               int'($signed(
                   u_dut.track_delay
               )),
               expected,
               fresh,
               kept[fresh_chain],
               known[fresh_chain]
               ));
        end
        if (want_follow >= 0 && follow != want_follow) begin
          fail($sformatf(
               "chain %0d: the estimate %s", fresh_chain, follow ? "followed" : "restarted"));
        end
        if (follow) follows++;
        else restarts++;
        kept[fresh_chain] = expected;
        known[fresh_chain] = 1'b1;
        track_delay_used = real'(expected) / 65536.0;
        track_delay_q16 = expected;
        last_followed = follow;
        tracks_seen++;
      end
      if (cmd_valid && cmd_init) known[cmd_chain] = 1'b0;
      foreach (known[index]) if (!active_valid[index]) known[index] = 1'b0;
    end
  end

endmodule
