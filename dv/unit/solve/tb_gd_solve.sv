`timescale 1ns / 1ps
`include "gd_defs.vh"

module tb_gd_solve;

  localparam int NUM_CHAINS = 8;
  localparam int NUM_OBS = 2;
  localparam int WINDOW = 3840;
  localparam int FILL = 5;
  localparam int NUM_COEF = 40;
  localparam real TOLERANCE = 2.0 ** -8;
  localparam real TWO24 = 16777216.0;
  localparam int RESULT_TIMEOUT = 60000;
  localparam int PIVOT_RESET = 24;
  localparam longint ENV_MAX = 64'h7fffffff;
  localparam int ACQ_RESET = 2;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  // settings
  logic [                          1:0] mu;
  logic [                          4:0] tikh;
  logic [                          4:0] pivot;
  logic [                          2:0] acq;
  logic [                         31:0] min_drive;
  logic [                         31:0] coef_bound;
  logic [   `GD_SHIFT_W*NUM_CHAINS-1:0] ch_shift;
  logic [`GD_BANK_GEN_W*NUM_CHAINS-1:0] ch_gen;

  // streams
  logic [                  NUM_OBS-1:0] sv_valid;
  logic [                  NUM_OBS-1:0] sv_ready;
  logic [               32*NUM_OBS-1:0] sv_x;
  logic [                  NUM_OBS-1:0] sv_clip;
  logic [               32*NUM_OBS-1:0] sv_a;
  logic [               32*NUM_OBS-1:0] sv_b;
  logic [               32*NUM_OBS-1:0] sv_e;
  logic [                  NUM_OBS-1:0] sv_last;
  logic [                6*NUM_OBS-1:0] sv_chain;
  logic [                8*NUM_OBS-1:0] sv_gen;
  logic [                2*NUM_OBS-1:0] sv_live;
  logic [               31*NUM_OBS-1:0] sv_env_max;
  logic [               32*NUM_OBS-1:0] sv_drive;
  logic [               20*NUM_OBS-1:0] sv_exp;

  // active set read, update job, result
  logic                                 crd_req;
  logic [                          5:0] crd_chain;
  logic                                 crd_valid;
  logic [                         63:0] crd_coef;
  logic                                 crd_last;
  logic [                          2:0] crd_count;
  logic                                 upd_valid;
  logic                                 upd_ready;
  logic [                          5:0] upd_chain;
  logic [                         63:0] upd_coef;
  logic                                 upd_last;
  logic [                          2:0] upd_count;
  logic                                 res_valid;
  logic [                          5:0] res_chain;
  logic [                          2:0] res_code;
  logic                                 busy_acc;
  logic                                 busy_fact;

  gd_solve #(
      .NUM_CHAINS(NUM_CHAINS),
      .NUM_OBS   (NUM_OBS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_mu         (mu),
      .s_tikh       (tikh),
      .s_pivot      (pivot),
      .s_acq        (acq),
      .s_min_drive  (min_drive),
      .s_coef_bound (coef_bound),
      .s_ch_shift   (ch_shift),
      .s_ch_gen     (ch_gen),
      .s_sv_valid   (sv_valid),
      .s_sv_ready   (sv_ready),
      .s_sv_x       (sv_x),
      .s_sv_clip    (sv_clip),
      .s_sv_a       (sv_a),
      .s_sv_b       (sv_b),
      .s_sv_e       (sv_e),
      .s_sv_last    (sv_last),
      .s_sv_chain   (sv_chain),
      .s_sv_gen     (sv_gen),
      .s_sv_nbr_live(sv_live),
      .s_sv_env_max (sv_env_max),
      .s_sv_drive   (sv_drive),
      .s_sv_exp     (sv_exp),
      .m_crd_req    (crd_req),
      .m_crd_chain  (crd_chain),
      .s_crd_valid  (crd_valid),
      .s_crd_coef   (crd_coef),
      .s_crd_last   (crd_last),
      .s_crd_count  (crd_count),
      .m_upd_valid  (upd_valid),
      .m_upd_ready  (upd_ready),
      .m_upd_chain  (upd_chain),
      .m_upd_coef   (upd_coef),
      .m_upd_last   (upd_last),
      .m_upd_count  (upd_count),
      .m_upd_gen    (),
      .m_res_valid  (res_valid),
      .m_res_chain  (res_chain),
      .m_res_code   (res_code),
      .m_busy_acc   (busy_acc),
      .m_busy_fact  (busy_fact)
  );

  int errors = 0;

  function automatic void fail(input string text);
    errors++;
    $error("%s", text);
  endfunction

  // ------------------------------------------------------------------
  // stimulus held per input

  int stim_x_i[NUM_OBS][WINDOW];
  int stim_x_q[NUM_OBS][WINDOW];
  int stim_a_i[NUM_OBS][WINDOW];
  int stim_a_q[NUM_OBS][WINDOW];
  int stim_b_i[NUM_OBS][WINDOW];
  int stim_b_q[NUM_OBS][WINDOW];
  int stim_e_i[NUM_OBS][WINDOW];
  int stim_e_q[NUM_OBS][WINDOW];
  bit stim_clip[NUM_OBS][WINDOW];
  longint stim_u[NUM_OBS][WINDOW];
  longint stim_env_max[NUM_OBS];
  int stim_shift[NUM_OBS];

  int beat_index[NUM_OBS];
  bit stream_run[NUM_OBS];
  logic [NUM_OBS-1:0] handshake_q;

  always @(posedge clk) handshake_q <= sv_valid & sv_ready;

  always @(negedge clk) begin
    for (int obs = 0; obs < NUM_OBS; obs++) begin
      if (stream_run[obs]) begin
        if (handshake_q[obs]) beat_index[obs]++;
        if (beat_index[obs] >= WINDOW) begin
          stream_run[obs] = 1'b0;
          sv_valid[obs] <= 1'b0;
          sv_last[obs]  <= 1'b0;
        end else begin
          sv_valid[obs] <= 1'b1;
          sv_x[obs*32+:32] <= {
            stim_x_q[obs][beat_index[obs]][15:0], stim_x_i[obs][beat_index[obs]][15:0]
          };
          sv_clip[obs] <= stim_clip[obs][beat_index[obs]];
          sv_a[obs*32+:32] <= {
            stim_a_q[obs][beat_index[obs]][15:0], stim_a_i[obs][beat_index[obs]][15:0]
          };
          sv_b[obs*32+:32] <= {
            stim_b_q[obs][beat_index[obs]][15:0], stim_b_i[obs][beat_index[obs]][15:0]
          };
          sv_e[obs*32+:32] <= {
            stim_e_q[obs][beat_index[obs]][15:0], stim_e_i[obs][beat_index[obs]][15:0]
          };
          sv_last[obs] <= (beat_index[obs] == WINDOW - 1);
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // behavioural builder: active sets and the read port

  int active_i[NUM_CHAINS][NUM_COEF];
  int active_q[NUM_CHAINS][NUM_COEF];
  int active_count[NUM_CHAINS];
  int crd_beat = -1;
  int crd_from;

  always @(negedge clk) begin
    crd_valid <= 1'b0;
    crd_last  <= 1'b0;
    if (crd_req) begin
      if (crd_beat >= 0) fail("active set read requested while one is served");
      crd_beat = 0;
      crd_from = crd_chain;
    end else if (crd_beat >= 0 && $urandom_range(3) != 0) begin
      crd_valid <= 1'b1;
      crd_coef  <= {active_q[crd_from][crd_beat], active_i[crd_from][crd_beat]};
      crd_last  <= (crd_beat == NUM_COEF - 1);
      crd_count <= 3'(active_count[crd_from]);
      crd_beat = (crd_beat == NUM_COEF - 1) ? -1 : crd_beat + 1;
    end
  end

  // update job sink with back-pressure
  int ready_percent = 60;
  int job_chain_q[$];
  int job_coef_i[$][NUM_COEF];
  int job_coef_q[$][NUM_COEF];
  int job_count_q[$];
  int job_now_count;
  int last_job_count;
  int job_beats = 0;
  int job_now_i[NUM_COEF];
  int job_now_q[NUM_COEF];
  int job_now_chain;
  int stall_until = 0;
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // cycle watchdog, about three times the longest passing run
  localparam int WATCHDOG_CYCLES = 1_500_000;
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  always @(negedge clk) begin
    upd_ready <= (cycle >= stall_until) && ($urandom_range(99) < ready_percent);
  end

  always @(posedge clk) begin
    if (rst_n && upd_valid && upd_ready) begin
      if (job_beats == 0) begin
        job_now_chain = upd_chain;
        job_now_count = upd_count;
      end else if (upd_chain != job_now_chain || upd_count != job_now_count) begin
        fail("update chain or count changed within a job");
      end
      job_now_i[job_beats] = $signed(upd_coef[31:0]);
      job_now_q[job_beats] = $signed(upd_coef[63:32]);
      job_beats++;
      if (upd_last != (job_beats == NUM_COEF)) fail("update last flag misplaced");
      if (upd_last) begin
        job_chain_q.push_back(job_now_chain);
        job_coef_i.push_back(job_now_i);
        job_coef_q.push_back(job_now_q);
        job_count_q.push_back(job_now_count);
        job_beats = 0;
      end
    end
  end

  // results and occupancy
  int result_chain_q[$];
  int result_code_q[$];
  int result_cycle_q[$];
  logic busy_fact_q = 1'b0;
  logic busy_acc_q = 1'b0;
  int busy_acc_cycles = 0;
  int busy_fact_cycles = 0;
  int busy_both_cycles = 0;

  int fact_rise;
  int acc_rise;

  always @(posedge clk) begin
    if (rst_n && busy_fact && !busy_fact_q) fact_rise = cycle;
    if (rst_n && !busy_fact && busy_fact_q)
      $display("factorization busy for %0d cycles", cycle - fact_rise);
    if (rst_n && busy_acc && !busy_acc_q) acc_rise = cycle;
    if (rst_n && !busy_acc && busy_acc_q)
      $display("accumulation busy for %0d cycles", cycle - acc_rise);
    busy_fact_q <= busy_fact;
    busy_acc_q  <= busy_acc;
  end

  always @(posedge clk) begin
    if (rst_n && res_valid) begin
      result_chain_q.push_back(res_chain);
      result_code_q.push_back(res_code);
      result_cycle_q.push_back(cycle);
    end
    if (rst_n) begin
      busy_acc_cycles  <= busy_acc_cycles + busy_acc;
      busy_fact_cycles <= busy_fact_cycles + busy_fact;
      busy_both_cycles <= busy_both_cycles + (busy_acc && busy_fact);
    end
  end

  // basis envelope address of every sample against the actuator's LUT address, taken from the
  // clipper's envelope u with the chain's shift
  int addr_obs;
  int addr_sample;
  int addr_checked[2];
  int addr_errors = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_basis.kind_reg[5][1]) begin
      addr_obs = dut.acc_input_reg;
      addr_sample = 0;
    end
    if (rst_n && dut.u_basis.kind_reg[5][0]) begin
      longint v;
      int chain;
      bit clipped;
      chain = sv_chain[addr_obs*6+:6];
      v = stim_u[addr_obs][addr_sample] << ch_shift[chain*3+:3];
      if (v > ENV_MAX) v = ENV_MAX;
      clipped = stim_clip[addr_obs][addr_sample];
      if (dut.u_basis.index_reg != v[30:25] || dut.u_basis.frac_reg != v[24:15]) begin
        if (addr_errors < 10) begin
          fail($sformatf(
               "input %0d sample %0d (clipped %0d): basis address %0d/%0d, actuator %0d/%0d",
               addr_obs,
               addr_sample,
               clipped,
               dut.u_basis.index_reg,
               dut.u_basis.frac_reg,
               v[30:25],
               v[24:15]
               ));
        end
        addr_errors++;
      end
      addr_checked[clipped]++;
      addr_sample++;
    end
  end

  // ------------------------------------------------------------------
  // reference: basis columns, power table and least squares, in real arithmetic

  // columns by branch and order; branch b = 3q + m uses x(n - q) and u(n - q - m),
  // branches 12 to 15 use xA(n), xA(n - 1), xB(n), xB(n - 1) with u(n) and u(n - 1)
  int col_branch[NUM_COEF] = '{
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      3,
      3,
      3,
      3,
      3,
      6,
      6,
      6,
      6,
      6,
      9,
      9,
      9,
      9,
      9,
      1,
      1,
      4,
      4,
      7,
      7,
      10,
      10,
      2,
      5,
      8,
      11,
      12,
      12,
      13,
      14,
      14,
      15
  };
  int col_order[NUM_COEF] = '{
      1,
      2,
      3,
      4,
      5,
      6,
      7,
      1,
      2,
      3,
      4,
      5,
      1,
      2,
      3,
      4,
      5,
      1,
      2,
      3,
      4,
      5,
      3,
      5,
      3,
      5,
      3,
      5,
      3,
      5,
      3,
      3,
      3,
      3,
      1,
      3,
      1,
      1,
      3,
      1
  };

  real power_table[8][65];

  function automatic void build_power_table();
    for (int k = 1; k <= 7; k++) begin
      for (int j = 0; j <= 64; j++) begin
        power_table[k][j] = $floor((2.0 ** 17) * ((j / 64.0) ** ((k - 1) / 2.0)) + 0.5);
      end
    end
  endfunction

  function automatic real interp_power(int k, longint env, int shift);
    longint v;
    int idx;
    int frac;
    real delta;
    v = env << shift;
    if (v > 64'h7fffffff) v = 64'h7fffffff;
    idx   = int'(v >> 25);
    frac  = int'((v >> 15) & 1023);
    delta = power_table[k][idx+1] - power_table[k][idx];
    return power_table[k][idx] + $floor(delta * frac / 1024.0);
  endfunction

  // basis envelope: the clip level for a clipped sample and its own power for any other
  function automatic longint solver_env(int obs, int n);
    longint p;
    if (stim_clip[obs][n]) return stim_env_max[obs];
    p = longint'(stim_x_i[obs][n]) * stim_x_i[obs][n] + longint'(stim_x_q[obs][n]) * stim_x_q[obs][n];
    return (p < ENV_MAX) ? p : ENV_MAX;
  endfunction

  // basis envelope of the input being modelled, by sample
  longint basis_env[WINDOW];

  function automatic void load_basis_env(int obs);
    for (int n = 0; n < WINDOW; n++) basis_env[n] = solver_env(obs, n);
  endfunction

  // data sample and power term (Q.17) of a basis column at time n, from basis_env
  function automatic void basis_term(input int obs, input int n, input int col, output real d_re,
                                     output real d_im, output real pw);
    int b;
    int data_lag;
    int env_lag;
    b = col_branch[col];
    if (b < 12) begin
      data_lag = b / 3;
      env_lag = b / 3 + b % 3;
      d_re = stim_x_i[obs][n-data_lag];
      d_im = stim_x_q[obs][n-data_lag];
    end else begin
      data_lag = (b % 2 == 1) ? 1 : 0;
      env_lag = data_lag;
      d_re = (b < 14) ? stim_a_i[obs][n-data_lag] : stim_b_i[obs][n-data_lag];
      d_im = (b < 14) ? stim_a_q[obs][n-data_lag] : stim_b_q[obs][n-data_lag];
    end
    pw = interp_power(col_order[col], basis_env[n-env_lag], stim_shift[obs]);
  endfunction

  real gram_re[NUM_COEF] [NUM_COEF];
  real gram_im[NUM_COEF] [NUM_COEF];
  real rhs_re [NUM_COEF];
  real rhs_im [NUM_COEF];

  function automatic void reference_gram(int obs);
    real c_re[NUM_COEF];
    real c_im[NUM_COEF];
    load_basis_env(obs);
    for (int i = 0; i < NUM_COEF; i++) begin
      rhs_re[i] = 0.0;
      rhs_im[i] = 0.0;
      for (int j = 0; j < NUM_COEF; j++) begin
        gram_re[i][j] = 0.0;
        gram_im[i][j] = 0.0;
      end
    end
    for (int n = FILL; n < WINDOW; n++) begin
      real e_re;
      real e_im;
      for (int col = 0; col < NUM_COEF; col++) begin
        real d_re;
        real d_im;
        real pw;
        basis_term(obs, n, col, d_re, d_im, pw);
        c_re[col] = d_re * pw / (2.0 ** 32);
        c_im[col] = d_im * pw / (2.0 ** 32);
      end
      e_re = stim_e_i[obs][n] / 32768.0;
      e_im = stim_e_q[obs][n] / 32768.0;
      for (int i = 0; i < NUM_COEF; i++) begin
        for (int j = 0; j <= i; j++) begin
          gram_re[i][j] += c_re[i] * c_re[j] + c_im[i] * c_im[j];
          gram_im[i][j] += c_re[i] * c_im[j] - c_im[i] * c_re[j];
        end
        rhs_re[i] += c_re[i] * e_re + c_im[i] * e_im;
        rhs_im[i] += c_re[i] * e_im - c_im[i] * e_re;
      end
    end
  endfunction

  // complex Cholesky of the lower triangle; returns 0 when a pivot is not positive
  real chol_re[NUM_COEF][NUM_COEF];
  real chol_im[NUM_COEF][NUM_COEF];
  real pivots[NUM_COEF];
  int factored;

  function automatic bit factor(real diag_add, bit [NUM_COEF-1:0] keep);
    for (int j = 0; j < NUM_COEF; j++) begin
      real d;
      if (!keep[j]) begin
        d = 1.0;
      end else begin
        d = gram_re[j][j] + diag_add;
        for (int k = 0; k < j; k++) d -= chol_re[j][k] ** 2 + chol_im[j][k] ** 2;
      end
      pivots[j] = d;
      factored  = j + 1;
      if (d <= 0.0) return 1'b0;
      chol_re[j][j] = $sqrt(d);
      chol_im[j][j] = 0.0;
      for (int i = j + 1; i < NUM_COEF; i++) begin
        real s_re;
        real s_im;
        if (!keep[i] || !keep[j]) begin
          s_re = 0.0;
          s_im = 0.0;
        end else begin
          s_re = gram_re[i][j];
          s_im = gram_im[i][j];
        end
        for (int k = 0; k < j; k++) begin
          s_re -= chol_re[i][k] * chol_re[j][k] + chol_im[i][k] * chol_im[j][k];
          s_im -= chol_im[i][k] * chol_re[j][k] - chol_re[i][k] * chol_im[j][k];
        end
        chol_re[i][j] = s_re / chol_re[j][j];
        chol_im[i][j] = s_im / chol_re[j][j];
      end
    end
    return 1'b1;
  endfunction

  bit ref_rank_ok;
  real ref_min_pivot;
  real ref_dw_re[NUM_COEF];
  real ref_dw_im[NUM_COEF];

  function automatic void reference_solve(bit [NUM_COEF-1:0] keep, int pivot_exp, int tikh_exp);
    real maxdiag;
    real z_re[NUM_COEF];
    real z_im[NUM_COEF];
    maxdiag = 0.0;
    for (int j = 0; j < NUM_COEF; j++)
    if (keep[j] && gram_re[j][j] > maxdiag) maxdiag = gram_re[j][j];
    ref_rank_ok   = factor(0.0, keep);
    ref_min_pivot = 1.0;
    for (int j = 0; j < factored; j++) begin
      real normalized;
      if (!keep[j]) continue;
      normalized = (gram_re[j][j] > 0.0) ? pivots[j] / gram_re[j][j] : 0.0;
      if (normalized < ref_min_pivot) ref_min_pivot = normalized;
      if (pivots[j] < gram_re[j][j] * 2.0 ** (-pivot_exp)) ref_rank_ok = 1'b0;
    end
    if (!factor(maxdiag * 2.0 ** (-tikh_exp), keep)) begin
      fail("reference regularized factorization failed");
      return;
    end
    for (int i = 0; i < NUM_COEF; i++) begin
      real s_re;
      real s_im;
      s_re = keep[i] ? rhs_re[i] : 0.0;
      s_im = keep[i] ? rhs_im[i] : 0.0;
      for (int k = 0; k < i; k++) begin
        s_re -= chol_re[i][k] * z_re[k] - chol_im[i][k] * z_im[k];
        s_im -= chol_re[i][k] * z_im[k] + chol_im[i][k] * z_re[k];
      end
      z_re[i] = s_re / chol_re[i][i];
      z_im[i] = s_im / chol_re[i][i];
    end
    for (int i = NUM_COEF - 1; i >= 0; i--) begin
      real s_re;
      real s_im;
      s_re = z_re[i];
      s_im = z_im[i];
      for (int k = i + 1; k < NUM_COEF; k++) begin
        s_re -= chol_re[k][i] * ref_dw_re[k] + chol_im[k][i] * ref_dw_im[k];
        s_im -= chol_re[k][i] * ref_dw_im[k] - chol_im[k][i] * ref_dw_re[k];
      end
      ref_dw_re[i] = s_re / chol_re[i][i];
      ref_dw_im[i] = s_im / chol_re[i][i];
    end
  endfunction

  function automatic void show_pivot(string name);
    if (ref_min_pivot > 0.0) begin
      real exponent;
      exponent = $ln(ref_min_pivot) / $ln(2.0);
      $display("%s: smallest pivot 2^%0.2f of its own diagonal", name, exponent);
    end else begin
      $display("%s: smallest pivot %0.2e of its own diagonal", name, ref_min_pivot);
    end
  endfunction

  // ------------------------------------------------------------------
  // stimulus

  function automatic real uniform();
    return $urandom / 4294967296.0;
  endfunction

  function automatic int to_sample(real value);
    int v;
    v = $rtoi(value >= 0.0 ? value + 0.5 : value - 0.5);
    if (v > 32767) v = 32767;
    if (v < -32768) v = -32768;
    return v;
  endfunction

  function automatic void random_sample(input real amp, output int sample_i, output int sample_q);
    real r;
    real ph;
    r = uniform() * amp;
    ph = uniform() * 6.283185307179586;
    sample_i = to_sample(32767.0 * r * $cos(ph));
    sample_q = to_sample(32767.0 * r * $sin(ph));
  endfunction

  // samples of uniform magnitude up to amp (full scale 1.0) and random phase
  task automatic make_drive(int obs, real amp, real amp_a, real amp_b);
    for (int n = 0; n < WINDOW; n++) begin
      random_sample(amp, stim_x_i[obs][n], stim_x_q[obs][n]);
      random_sample(amp_a, stim_a_i[obs][n], stim_a_q[obs][n]);
      random_sample(amp_b, stim_b_i[obs][n], stim_b_q[obs][n]);
    end
    clip_drive(obs, -1);
  endtask

  // the hard clipper of the specification on x, in place; level -1 is the CFR bypass
  task automatic clip_drive(int obs, int level);
    int clipped;
    clipped = 0;
    stim_env_max[obs] = (level < 0 || longint'(level) * level > ENV_MAX) ? ENV_MAX :
        longint'(level) * level;
    for (int n = 0; n < WINDOW; n++) begin
      longint p;
      p = longint'(stim_x_i[obs][n]) * stim_x_i[obs][n] + longint'(stim_x_q[obs][n]) * stim_x_q[obs][n];
      stim_clip[obs][n] = 1'b0;
      if (level >= 0 && p > longint'(level) * level) begin
        int e;
        int table_index;
        longint mantissa;
        longint r;
        longint k;
        longint scale;
        e = 0;
        while (e < 15 && p < (64'd1 << (30 - 2 * e))) e++;
        mantissa = (p << (2 * e)) & 64'hffffffff;
        table_index = int'(mantissa >> 25);
        r = longint'($floor(65536.0 / $sqrt((table_index + 0.5) / 128.0) + 0.5));
        k = (longint'(level) * r) >> (17 - e);
        scale = (k < 32767) ? k : 32767;
        stim_x_i[obs][n] = int'((longint'(stim_x_i[obs][n]) * scale) >>> 15);
        stim_x_q[obs][n] = int'((longint'(stim_x_q[obs][n]) * scale) >>> 15);
        stim_clip[obs][n] = 1'b1;
        clipped++;
      end
      stim_u[obs][n] = p;
      if (level >= 0 && stim_u[obs][n] > longint'(level) * level)
        stim_u[obs][n] = longint'(level) * level;
      if (stim_u[obs][n] > ENV_MAX) stim_u[obs][n] = ENV_MAX;
    end
    if (level >= 0) $display("clip level %0d: %0d of %0d samples clipped", level, clipped, WINDOW);
  endtask

  // error stream from a known perturbation through the basis, plus a little noise
  real true_dw_re[NUM_COEF];
  real true_dw_im[NUM_COEF];

  task automatic make_error(int obs, real scale);
    for (int j = 0; j < NUM_COEF; j++) begin
      true_dw_re[j] = (uniform() - 0.5) * 2.0 * scale;
      true_dw_im[j] = (uniform() - 0.5) * 2.0 * scale;
    end
    load_basis_env(obs);
    for (int n = 0; n < WINDOW; n++) begin
      real e_re;
      real e_im;
      e_re = (uniform() + uniform() - 1.0) * 2.0;
      e_im = (uniform() + uniform() - 1.0) * 2.0;
      if (n >= FILL) begin
        for (int col = 0; col < NUM_COEF; col++) begin
          real d_re;
          real d_im;
          real pw;
          basis_term(obs, n, col, d_re, d_im, pw);
          pw = pw / 131072.0;
          e_re += (d_re * true_dw_re[col] - d_im * true_dw_im[col]) * pw;
          e_im += (d_re * true_dw_im[col] + d_im * true_dw_re[col]) * pw;
        end
      end
      stim_e_i[obs][n] = to_sample(e_re);
      stim_e_q[obs][n] = to_sample(e_im);
    end
  endtask

  // left shift that keeps every I and Q of a stream inside Q1.15
  function automatic int headroom(int obs, int stream);
    int high;
    int low;
    int s;
    high = 0;
    low  = 0;
    for (int n = 0; n < WINDOW; n++) begin
      int vi;
      int vq;
      case (stream)
        0: begin
          vi = stim_x_i[obs][n];
          vq = stim_x_q[obs][n];
        end
        1: begin
          vi = stim_a_i[obs][n];
          vq = stim_a_q[obs][n];
        end
        2: begin
          vi = stim_b_i[obs][n];
          vq = stim_b_q[obs][n];
        end
        default: begin
          vi = stim_e_i[obs][n];
          vq = stim_e_q[obs][n];
        end
      endcase
      if (vi > high) high = vi;
      if (vq > high) high = vq;
      if (vi < low) low = vi;
      if (vq < low) low = vq;
    end
    s = 0;
    while (s < 15 && high < (1 << (14 - s)) && low >= -(1 << (14 - s))) s++;
    return s;
  endfunction

  task automatic set_header(int obs, int chain, int gen, bit [1:0] live);
    longint drive;
    drive = 0;
    for (int n = 0; n < WINDOW; n++) begin
      drive += longint'(stim_x_i[obs][n]) * stim_x_i[obs][n] +
          longint'(stim_x_q[obs][n]) * stim_x_q[obs][n];
    end
    sv_chain[obs*6+:6] = chain[5:0];
    sv_gen[obs*8+:8] = gen[7:0];
    sv_live[obs*2+:2] = live;
    sv_env_max[obs*31+:31] = stim_env_max[obs][30:0];
    sv_drive[obs*32+:32] = 32'(drive / WINDOW);
    for (int stream = 0; stream < 4; stream++)
      sv_exp[obs*20+stream*5+:5] = 5'(headroom(obs, stream));
  endtask

  task automatic start_stream(int obs);
    beat_index[obs] = 0;
    stream_run[obs] = 1'b1;
  endtask

  // an identity set for count 0, a perturbed one for any other count
  task automatic set_active(int chain, real spread, int count);
    for (int j = 0; j < NUM_COEF; j++) begin
      active_i[chain][j] = (j == 0) ? 32'h01000000 : 0;
      active_q[chain][j] = 0;
      if (count != 0) begin
        active_i[chain][j] += $rtoi((uniform() - 0.5) * spread * TWO24);
        active_q[chain][j] += $rtoi((uniform() - 0.5) * spread * TWO24);
      end
    end
    active_count[chain] = count;
  endtask

  // ------------------------------------------------------------------
  // checks

  task automatic wait_result(int chain, output int code, output int at_cycle);
    int waited;
    waited = 0;
    code = -1;
    at_cycle = -1;
    while (waited < RESULT_TIMEOUT * 2) begin
      for (int k = 0; k < result_chain_q.size(); k++) begin
        if (result_chain_q[k] == chain) begin
          code = result_code_q[k];
          at_cycle = result_cycle_q[k];
          result_chain_q.delete(k);
          result_code_q.delete(k);
          result_cycle_q.delete(k);
          return;
        end
      end
      @(posedge clk);
      waited++;
    end
    fail($sformatf("no result for chain %0d", chain));
  endtask

  function automatic bit take_job(int chain, output int coef_i[NUM_COEF],
                                  output int coef_q[NUM_COEF]);
    for (int k = 0; k < job_chain_q.size(); k++) begin
      if (job_chain_q[k] == chain) begin
        coef_i = job_coef_i[k];
        coef_q = job_coef_q[k];
        last_job_count = job_count_q[k];
        job_chain_q.delete(k);
        job_coef_i.delete(k);
        job_coef_q.delete(k);
        job_count_q.delete(k);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic check_update(string name, int chain, real step, bit [NUM_COEF-1:0] keep);
    int  coef_i  [NUM_COEF];
    int  coef_q  [NUM_COEF];
    real worst;
    real largest;
    int  count;
    if (!take_job(chain, coef_i, coef_q)) begin
      fail($sformatf("%s: no update job for chain %0d", name, chain));
      return;
    end
    count = (active_count[chain] >= 7) ? 7 : active_count[chain] + 1;
    if (last_job_count != count) begin
      fail($sformatf(
           "%s: update count %0d from active count %0d, expected %0d",
           name,
           last_job_count,
           active_count[chain],
           count
           ));
    end
    worst   = 0.0;
    largest = 0.0;
    for (int j = 0; j < NUM_COEF; j++) begin
      real got_re;
      real got_im;
      real diff;
      got_re = (coef_i[j] - active_i[chain][j]) / TWO24 / step;
      got_im = (coef_q[j] - active_q[chain][j]) / TWO24 / step;
      diff   = $sqrt((got_re - ref_dw_re[j]) ** 2 + (got_im - ref_dw_im[j]) ** 2);
      if (diff > worst) worst = diff;
      if ($sqrt(ref_dw_re[j] ** 2 + ref_dw_im[j] ** 2) > largest) begin
        largest = $sqrt(ref_dw_re[j] ** 2 + ref_dw_im[j] ** 2);
      end
      if (!keep[j] && (coef_i[j] != active_i[chain][j] || coef_q[j] != active_q[chain][j])) begin
        fail($sformatf("%s: coefficient %0d of a neighbor that was not live changed", name, j));
      end
    end
    $display("%s: max |dw| %0.3e, error 2^%0.2f of max |dw| (limit 2^-8)", name, largest, $ln
             (worst / largest + 1e-30) / $ln(2.0));
    if (worst > TOLERANCE * largest) fail($sformatf("%s: dw outside the tolerance", name));
  endtask

  task automatic expect_code(string name, int chain, int want);
    int code;
    int at_cycle;
    wait_result(chain, code, at_cycle);
    if (code != want) fail($sformatf("%s: result code %0d, expected %0d", name, code, want));
    else $display("%s: result code %0d at cycle %0d", name, code, at_cycle);
  endtask

  task automatic expect_no_job(string name, int chain);
    int coef_i[NUM_COEF];
    int coef_q[NUM_COEF];
    if (take_job(chain, coef_i, coef_q)) fail($sformatf("%s: unexpected update job", name));
  endtask

  function automatic real max_new_coef(int chain, real step);
    real largest;
    largest = 0.0;
    for (int j = 0; j < NUM_COEF; j++) begin
      real w_re;
      real w_im;
      w_re = active_i[chain][j] / TWO24 + step * ref_dw_re[j];
      w_im = active_q[chain][j] / TWO24 + step * ref_dw_im[j];
      if (w_re > largest) largest = w_re;
      if (-w_re > largest) largest = -w_re;
      if (w_im > largest) largest = w_im;
      if (-w_im > largest) largest = -w_im;
    end
    return largest;
  endfunction

  task automatic wait_idle();
    while (stream_run[0] || stream_run[1] || busy_acc || busy_fact || crd_beat >= 0) @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  // ------------------------------------------------------------------
  // cases

  localparam bit [NUM_COEF-1:0] ALL = {NUM_COEF{1'b1}};

  // drive of one input, clipped at level (-1 for none), and its error stream
  task automatic drive_input(int obs, int chain, real amp, real amp_side, int level, int shift,
                             bit zero_error = 1'b0);
    make_drive(obs, amp, amp_side, amp_side);
    if (level >= 0) clip_drive(obs, level);
    stim_shift[obs] = shift;
    ch_shift[chain*3+:3] = 3'(shift);
    if (zero_error) begin
      for (int n = 0; n < WINDOW; n++) begin
        stim_e_i[obs][n] = 0;
        stim_e_q[obs][n] = 0;
      end
    end else begin
      make_error(obs, 0.01);
    end
  endtask

  // reference update of the stimulus, which must pass the rank test exactly when full_rank is set
  task automatic solve_reference(string name, int obs, bit [NUM_COEF-1:0] keep, int tikh_exp,
                                 bit full_rank = 1'b1);
    reference_gram(obs);
    reference_solve(keep, PIVOT_RESET, tikh_exp);
    show_pivot(name);
    if (ref_rank_ok != full_rank) begin
      fail($sformatf("%s: stimulus %s the reference rank test", name, full_rank ? "fails" : "passes"
           ));
    end
    pivot = 5'(PIVOT_RESET);
  endtask

  task automatic expect_update(string name, int obs, int chain, real step,
                               bit [NUM_COEF-1:0] keep = ALL);
    start_stream(obs);
    expect_code(name, chain, `GD_RES_UPDATED);
    check_update(name, chain, step, keep);
  endtask

  task automatic expect_refusal(string name, int obs, int chain, int code);
    start_stream(obs);
    expect_code(name, chain, code);
    expect_no_job(name, chain);
  endtask

  task automatic case_full_rank();
    int chain = 1;
    drive_input(0, chain, 0.99, 0.5, 30500, 1);
    set_active(chain, 0.02, 7);
    solve_reference("full rank", 0, ALL, 16);
    mu = 2'd1;
    set_header(0, chain, 7, 2'b11);
    expect_update("full rank", 0, chain, 0.5);
    wait_idle();
  endtask

  task automatic case_bound();
    int  chain = 1;
    real largest;
    largest = max_new_coef(chain, 0.5);
    coef_bound = 32'($rtoi(largest * 0.9 * TWO24));
    expect_refusal("bound", 0, chain, `GD_RES_BOUND);
    coef_bound = 32'h08000000;
    wait_idle();
  endtask

  task automatic case_rank_low_drive();
    int chain = 2;
    drive_input(0, chain, 0.17, 0.1, -1, 0);
    set_active(chain, 0.02, 7);
    solve_reference("rank", 0, ALL, 16, 1'b0);
    set_header(0, chain, 3, 2'b11);
    if (sv_drive[31:0] < min_drive) fail("rank: stimulus is below the minimum drive");
    expect_refusal("rank", 0, chain, `GD_RES_RANK);
    wait_idle();
  endtask

  task automatic case_low_drive();
    int chain = 3;
    drive_input(0, chain, 0.01, 0.01, -1, 0);
    set_active(chain, 0.02, 7);
    set_header(0, chain, 9, 2'b11);
    if (sv_drive[31:0] >= min_drive) fail("low drive: stimulus is not below the minimum drive");
    expect_refusal("low drive", 0, chain, `GD_RES_LOW_DRIVE);
    wait_idle();
  endtask

  task automatic case_neighbor();
    int chain = 5;
    bit [NUM_COEF-1:0] keep;
    keep = ALL;
    keep[39:37] = 3'b000;
    drive_input(1, chain, 0.95, 0.6, 29490, 1);
    set_active(chain, 0.02, 7);
    solve_reference("neighbor not live", 1, keep, 16);
    mu = 2'd2;
    set_header(1, chain, 11, 2'b01);
    expect_update("neighbor not live", 1, chain, 0.25, keep);
    wait_idle();
  endtask

  task automatic case_stale_start();
    int chain = 6;
    drive_input(0, chain, 0.9, 0.5, -1, 0);
    set_header(0, chain, 44, 2'b11);
    expect_refusal("stale at start", 0, chain, `GD_RES_STALE);
    wait_idle();
  endtask

  task automatic case_stale_end();
    int chain = 1;
    drive_input(0, chain, 0.99, 0.5, -1, 1);
    set_header(0, chain, 7, 2'b11);
    start_stream(0);
    while (!busy_fact) @(posedge clk);
    ch_gen[chain*8+:8] = 8'd8;
    expect_code("stale at send", chain, `GD_RES_STALE);
    expect_no_job("stale at send", chain);
    ch_gen[chain*8+:8] = 8'd7;
    wait_idle();
  endtask

  // two inputs back to back, the second input asks first; long stall on the update port
  task automatic case_back_to_back();
    int chain_a = 1;
    int chain_b = 7;
    int acc_before;
    int fact_before;
    int both_before;
    int start_cycle;
    int code_a;
    int code_b;
    int cycle_a;
    int cycle_b;
    bit [NUM_COEF-1:0] keep_b;
    real dw_a_re[NUM_COEF];
    real dw_a_im[NUM_COEF];
    keep_b = ALL;
    keep_b[36:34] = 3'b000;
    drive_input(0, chain_a, 0.99, 0.5, -1, 1);
    set_active(chain_a, 0.02, 7);
    solve_reference("back to back, first input", 0, ALL, 16);
    dw_a_re = ref_dw_re;
    dw_a_im = ref_dw_im;
    drive_input(1, chain_b, 0.99, 0.4, -1, 1);
    set_active(chain_b, 0.0, 0);
    solve_reference("back to back, second input", 1, keep_b, 16);
    mu = 2'd3;
    set_header(0, chain_a, 7, 2'b11);
    set_header(1, chain_b, 2, 2'b10);
    acc_before  = busy_acc_cycles;
    fact_before = busy_fact_cycles;
    both_before = busy_both_cycles;
    start_cycle = cycle;
    @(negedge clk);
    start_stream(1);
    @(negedge clk);
    start_stream(0);
    stall_until = cycle + 40000;
    wait_result(chain_b, code_b, cycle_b);
    wait_result(chain_a, code_a, cycle_a);
    if (code_a != `GD_RES_UPDATED || code_b != `GD_RES_UPDATED) begin
      fail($sformatf("back to back: result codes %0d and %0d", code_a, code_b));
    end
    if (cycle_b > cycle_a) fail("back to back: the older request was not served first");
    check_update("back to back, second input (full step from an init)", chain_b, 1.0, keep_b);
    ref_dw_re = dw_a_re;
    ref_dw_im = dw_a_im;
    check_update("back to back, first input", chain_a, 0.125, ALL);
    $display(
        "back to back: %0d cycles for two streams, accumulation busy %0d, factorization busy %0d, both %0d",
        cycle_a - start_cycle, busy_acc_cycles - acc_before, busy_fact_cycles - fact_before,
        busy_both_cycles - both_before);
    if (busy_both_cycles - both_before == 0)
      fail("back to back: factorization did not overlap accumulation");
    wait_idle();
  endtask

  // at TIKH = 2 the Tikhonov term is larger than most diagonal entries of the Gram matrix
  task automatic case_strong_tikhonov();
    int chain = 4;
    drive_input(0, chain, 0.99, 0.5, -1, 1);
    set_active(chain, 0.02, 7);
    solve_reference("strong Tikhonov term", 0, ALL, 2);
    tikh = 5'd2;
    mu   = 2'd1;
    set_header(0, chain, 0, 2'b11);
    expect_update("strong Tikhonov term", 0, chain, 0.5);
    tikh = 5'd16;
    wait_idle();
  endtask

  // with e zero the regularized system has a zero right-hand side, so dw is exactly zero and
  // the new set is the active set
  task automatic case_zero_error();
    int chain = 0;
    int coef_i[NUM_COEF];
    int coef_q[NUM_COEF];
    int changed;
    drive_input(0, chain, 0.99, 0.5, -1, 1, 1'b1);
    set_active(chain, 0.02, 7);
    solve_reference("zero error", 0, ALL, 16);
    mu = 2'd1;
    set_header(0, chain, 0, 2'b11);
    start_stream(0);
    expect_code("zero error", chain, `GD_RES_UPDATED);
    if (!take_job(chain, coef_i, coef_q)) begin
      fail($sformatf("zero error: no update job for chain %0d", chain));
    end else begin
      changed = 0;
      for (int j = 0; j < NUM_COEF; j++) begin
        if (coef_i[j] != active_i[chain][j] || coef_q[j] != active_q[chain][j]) changed++;
      end
      $display("zero error: %0d coefficients changed", changed);
      if (changed != 0) fail("zero error: the update changed the active set");
    end
    wait_idle();
  endtask

  // full step while the active count is below ACQ, the step of MU from then on
  task automatic case_acquisition();
    int chain = 4;
    int acq_list  [8] = '{0, 1, 1, 2, 2, 2, 7, 7};
    int count_list[8] = '{0, 0, 1, 0, 1, 2, 6, 7};
    drive_input(0, chain, 0.99, 0.5, -1, 1);
    set_active(chain, 0.02, 7);
    solve_reference("acquisition", 0, ALL, 16);
    mu = 2'd2;
    set_header(0, chain, 0, 2'b11);
    foreach (acq_list[k]) begin
      string name;
      real   step;
      name = $sformatf("acquisition, ACQ %0d, active count %0d", acq_list[k], count_list[k]);
      active_count[chain] = count_list[k];
      acq = 3'(acq_list[k]);
      step = (count_list[k] < acq_list[k]) ? 1.0 : 0.25;
      expect_update(name, 0, chain, step);
      wait_idle();
    end
    acq = 3'(ACQ_RESET);
  endtask

  initial begin
    rst_n = 1'b0;
    mu = 2'd1;
    tikh = 5'd16;
    pivot = 5'(PIVOT_RESET);
    acq = 3'(ACQ_RESET);
    min_drive = 32'h00100000;
    coef_bound = 32'h08000000;
    ch_shift = '0;
    for (int c = 0; c < NUM_CHAINS; c++)
    ch_gen[c*8+:8] = 8'(c == 6 ? 45 : (c == 1 ? 7 : (c == 2 ? 3 :
        (c == 3 ? 9 : (c == 5 ? 11 : (c == 7 ? 2 : 0))))));
    sv_valid = '0;
    sv_last = '0;
    sv_x = '0;
    sv_clip = '0;
    sv_a = '0;
    sv_b = '0;
    sv_e = '0;
    crd_valid = 1'b0;
    crd_last = 1'b0;
    crd_coef = '0;
    crd_count = '0;
    upd_ready = 1'b0;
    build_power_table();
    for (int c = 0; c < NUM_CHAINS; c++) set_active(c, 0.0, 0);
    repeat (10) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (10) @(posedge clk);

    case_full_rank();
    case_bound();
    case_rank_low_drive();
    case_low_drive();
    case_stale_start();
    case_neighbor();
    case_stale_end();
    case_back_to_back();
    case_strong_tikhonov();
    case_zero_error();
    case_acquisition();

    $display("basis addresses checked: %0d clipped and %0d unclipped samples, %0d differ",
             addr_checked[1], addr_checked[0], addr_errors);
    if (addr_checked[1] == 0 || addr_checked[0] == 0) fail("basis addresses not checked both ways");

    if (result_chain_q.size() != 0) fail("results left over");
    if (job_chain_q.size() != 0) fail("update jobs left over");
    $display("solver busy: accumulation %0d cycles, factorization %0d cycles, run %0d cycles",
             busy_acc_cycles, busy_fact_cycles, cycle);
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
