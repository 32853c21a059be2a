`include "gd_defs.vh"

module tb_gd_act;

  localparam int NUM_BRANCH = `GD_NUM_BRANCH;
  localparam int NUM_GMP = 12;
  localparam int ENTRIES = `GD_LUT_ENTRIES;
  localparam int WORDS = NUM_BRANCH * ENTRIES;
  localparam int LAT = `GD_LAT_ACT;
  localparam int LEAD = `GD_ACT_ENV_LEAD;
  localparam int NUM_SAMPLES = 9000;
  localparam int NUM_CYCLES = NUM_SAMPLES + LEAD + LAT + 8;
  localparam int MAX_VERSIONS = 40;
  localparam int NO_RESET = -1000;
  localparam longint ENV_MAX = 64'h7fff_ffff;

  // lut contents
  localparam int FILL_RANDOM = 0;
  localparam int FILL_EXTREME = 1;
  localparam int FILL_CROSSTALK = 2;
  localparam int FILL_SMALL = 3;
  localparam int FILL_TIE = 4;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  // dut
  logic [`GD_ENV_W-1:0] s_env;
  logic s_env_bnd;
  logic s_env_commit;
  logic [`GD_IQ_W-1:0] s_data;
  logic [`GD_IQ_W-1:0] s_nbr_a;
  logic [`GD_IQ_W-1:0] s_nbr_b;
  logic s_commit;
  logic s_dpd_en;
  logic [`GD_SHIFT_W-1:0] s_shift;
  logic m_rd_en;
  logic [NUM_BRANCH*`GD_LUT_IDX_W-1:0] m_rd_idx;
  logic m_rd_bnd;
  logic [NUM_BRANCH*`GD_LUT_WORD_W-1:0] s_rd_data;
  logic s_rd_valid;
  logic [`GD_BANK_GEN_W-1:0] s_rd_gen;
  logic [`GD_IQ_W-1:0] m_data;
  logic [`GD_BANK_GEN_W-1:0] m_gen;
  logic m_sat_hit;
  logic [15:0] m_pwr;

  gd_act u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_env       (s_env),
      .s_env_bnd   (s_env_bnd),
      .s_env_commit(s_env_commit),
      .s_data      (s_data),
      .s_nbr_a     (s_nbr_a),
      .s_nbr_b     (s_nbr_b),
      .s_commit    (s_commit),
      .s_dpd_en    (s_dpd_en),
      .s_shift     (s_shift),
      .m_rd_en     (m_rd_en),
      .m_rd_idx    (m_rd_idx),
      .m_rd_bnd    (m_rd_bnd),
      .s_rd_data   (s_rd_data),
      .s_rd_valid  (s_rd_valid),
      .s_rd_gen    (s_rd_gen),
      .m_data      (m_data),
      .m_gen       (m_gen),
      .m_sat_hit   (m_sat_hit),
      .m_pwr       (m_pwr)
  );

  // samples, by index; the envelope of sample k is driven in cycle k
  logic [31:0] smp_x[NUM_SAMPLES];
  logic [31:0] smp_a[NUM_SAMPLES];
  logic [31:0] smp_b[NUM_SAMPLES];
  int unsigned smp_u[NUM_SAMPLES];
  bit smp_bnd[NUM_SAMPLES];
  bit smp_commit[NUM_SAMPLES];

  // per-cycle controls
  bit cyc_reset[NUM_CYCLES];
  bit cyc_dpd[NUM_CYCLES];
  logic [2:0] cyc_shift[NUM_CYCLES];
  bit cyc_invalidate[NUM_CYCLES];
  int cyc_rewrite_bank[NUM_CYCLES];
  int cyc_rewrite_version[NUM_CYCLES];
  int last_reset[NUM_CYCLES];

  // boundaries in order, with the commit values and the bank change they bring
  int bnd_sample[$];
  bit bnd_commit[$];
  bit bnd_dpd[$];
  int bnd_shift[$];
  bit bnd_swap[$];
  int bnd_bank[$];
  bit bnd_bank_valid[$];

  // lut versions
  logic [63:0] lut_store[MAX_VERSIONS][WORDS];
  int num_versions;

  // behavioural bank and its read record, by read cycle
  int bank_version[3];
  int bank_active;
  bit bank_valid;
  logic [7:0] bank_gen;
  int bank_bnd_seen;
  bit rec_read[NUM_CYCLES];
  int rec_version[NUM_CYCLES];
  bit rec_valid[NUM_CYCLES];
  logic [7:0] rec_gen[NUM_CYCLES];
  int bnd_read_cycle[$];

  // observed outputs, by cycle
  logic [31:0] out_data[NUM_CYCLES];
  logic [7:0] out_gen[NUM_CYCLES];
  logic out_sat[NUM_CYCLES];
  logic [15:0] out_pwr[NUM_CYCLES];

  int cycle;
  int errors;
  int seed;

  // stimulus helpers
  // components of random size, so that only some sums saturate
  function automatic logic [31:0] random_sample();
    logic signed [15:0] i;
    logic signed [15:0] q;
    i = 16'($urandom());
    q = 16'($urandom());
    i = i >>> $urandom_range(0, 8);
    q = q >>> $urandom_range(0, 8);
    return {q, i};
  endfunction

  function automatic logic [15:0] extreme_value();
    case ($urandom_range(
        0, 6
    ))
      0: return 16'h7fff;
      1: return 16'h8000;
      2: return 16'h0000;
      3: return 16'h0001;
      4: return 16'hffff;
      default: return 16'($urandom());
    endcase
  endfunction

  function automatic logic [31:0] full_scale_sample();
    logic [15:0] i;
    logic [15:0] q;
    i = ($urandom_range(0, 1) != 0) ? 16'h7fff : 16'h8000;
    q = ($urandom_range(0, 1) != 0) ? 16'h7fff : 16'h8000;
    if ($urandom_range(0, 3) == 0) begin
      q = 16'($urandom());
    end
    return {q, i};
  endfunction

  function automatic int new_version(int fill);
    int version;
    version = num_versions;
    num_versions++;
    for (int word = 0; word < WORDS; word++) begin
      int branch;
      branch = word / ENTRIES;
      case (fill)
        FILL_EXTREME: begin
          lut_store[version][word] = {
            extreme_value(), extreme_value(), extreme_value(), extreme_value()
          };
        end
        FILL_CROSSTALK: begin
          lut_store[version][word] = (branch < NUM_GMP) ? 64'd0 : {$urandom(), $urandom()};
        end
        FILL_SMALL: begin
          lut_store[version][word] = {
            16'($signed(12'($urandom()))),
            16'($signed(12'($urandom()))),
            16'($signed(12'($urandom()))),
            16'($signed(12'($urandom())))
          };
        end
        FILL_TIE: begin
          lut_store[version][word] = {
            32'd0, 16'($signed(4'($urandom()))), 16'($signed(4'($urandom())))
          };
        end
        default: lut_store[version][word] = {$urandom(), $urandom()};
      endcase
    end
    return version;
  endfunction

  function automatic void rewrite(int at_cycle, int bank, int fill);
    cyc_rewrite_bank[at_cycle] = bank;
    cyc_rewrite_version[at_cycle] = new_version(fill);
  endfunction

  // commit values take effect at B; the active copy changes ten cycles ahead
  function automatic void boundary(int sample, bit commit, bit dpd, int shift, bit swap, int bank,
                                   bit valid);
    bnd_sample.push_back(sample);
    bnd_commit.push_back(commit);
    bnd_dpd.push_back(dpd);
    bnd_shift.push_back(shift);
    bnd_swap.push_back(swap);
    bnd_bank.push_back(bank);
    bnd_bank_valid.push_back(valid);
    smp_bnd[sample] = 1'b1;
    smp_commit[sample] = commit;
    if (commit) begin
      for (int c = sample - 10; c < NUM_CYCLES; c++) begin
        cyc_dpd[c]   = dpd;
        cyc_shift[c] = 3'(shift);
      end
    end
  endfunction

  function automatic void reset_at(int first, int length);
    for (int c = first; c < first + length; c++) begin
      cyc_reset[c] = 1'b1;
    end
  endfunction

  task automatic plan();
    int frac_edge[6] = '{0, 1, 511, 512, 1022, 1023};
    int sample;
    int next_bnd;
    int bank;

    for (int k = 0; k < NUM_SAMPLES; k++) begin
      smp_x[k] = random_sample();
      smp_a[k] = random_sample();
      smp_b[k] = random_sample();
      smp_u[k] = $urandom() & 32'h7fff_ffff;
      smp_bnd[k] = 1'b0;
      smp_commit[k] = 1'b0;
    end
    for (int c = 0; c < NUM_CYCLES; c++) begin
      cyc_reset[c] = (c < 5);
      cyc_dpd[c] = 1'b0;
      cyc_shift[c] = 3'd0;
      cyc_invalidate[c] = 1'b0;
      cyc_rewrite_bank[c] = -1;
    end

    num_versions = 0;
    bank_version[0] = new_version(FILL_SMALL);
    bank_version[1] = new_version(FILL_RANDOM);
    bank_version[2] = new_version(FILL_SMALL);

    // bypass after reset, with a marker for the latency
    smp_x[50] = 32'h1234_5678;

    // segment edges and fraction extremes at shift 0
    boundary(100, 1, 1, 0, 1, 0, 1);
    for (int i = 0; i < 2 * ENTRIES * 6; i++) begin
      sample = 120 + i;
      smp_u[sample] = ((i / 6) % ENTRIES) << 25 | frac_edge[i%6] << 15 | ($urandom() & 32'h7fff);
    end
    boundary(500, 0, 0, 0, 1, 1, 1);

    // shifts, with envelopes around the saturation point of each
    next_bnd = 1000;
    for (int shift = 0; shift < 8; shift++) begin
      boundary(next_bnd, 1, 1, shift, (shift % 2) == 0, (shift / 2) % 3, 1);
      for (int i = 0; i < 200; i++) begin
        longint limit;
        sample = next_bnd + 20 + i;
        limit  = ENV_MAX >> shift;
        case (i % 5)
          0: smp_u[sample] = int'(limit);
          1: smp_u[sample] = int'(limit + 1);
          2: smp_u[sample] = int'(limit - longint'($urandom_range(0, 1 << 16)));
          3: smp_u[sample] = $urandom();
          default: smp_u[sample] = $urandom() & int'(limit);
        endcase
        smp_u[sample] &= 32'h7fff_ffff;
      end
      next_bnd += 250;
    end

    // full-scale inputs on extreme contents
    rewrite(2950, 1, FILL_EXTREME);
    boundary(3000, 1, 1, 0, 1, 1, 1);
    for (int k = 3000; k < 3400; k++) begin
      smp_x[k] = full_scale_sample();
      smp_a[k] = full_scale_sample();
      smp_b[k] = full_scale_sample();
    end
    boundary(3400, 1, 1, 2, 0, 0, 0);
    for (int k = 3400; k < 3600; k++) begin
      smp_x[k] = full_scale_sample();
    end

    // crosstalk branches alone
    rewrite(3900, 2, FILL_CROSSTALK);
    boundary(4000, 1, 1, 1, 1, 2, 1);
    for (int k = 4000; k < 4300; k++) begin
      smp_x[k] = 32'd0;
    end
    for (int k = 4300; k < 4400; k++) begin
      smp_a[k] = 32'd0;
    end
    for (int k = 4400; k < 4500; k++) begin
      smp_b[k] = 32'd0;
    end

    // sums that land exactly on the rounding half
    rewrite(4550, 0, FILL_TIE);
    boundary(4600, 1, 1, 0, 1, 0, 1);
    for (int k = 4600; k < 5000; k++) begin
      smp_x[k] = {3'($urandom()), 13'd0, 3'($urandom()), 13'd0};
      smp_a[k] = {3'($urandom()), 13'd0, 3'($urandom()), 13'd0};
      smp_b[k] = {3'($urandom()), 13'd0, 3'($urandom()), 13'd0};
    end

    // bypass toggled at commits, and banks that are not valid
    boundary(5000, 1, 0, 0, 0, 0, 0);
    boundary(5200, 1, 1, 4, 0, 0, 0);
    cyc_invalidate[5500] = 1'b1;
    boundary(5700, 0, 0, 0, 1, 1, 1);
    boundary(5800, 0, 0, 0, 1, 2, 0);
    boundary(5900, 0, 0, 0, 1, 2, 1);
    boundary(5950, 1, 0, 4, 0, 0, 0);
    boundary(6000, 1, 1, 4, 0, 0, 0);

    // reset in traffic, one cycle and then three
    reset_at(6200, 1);
    boundary(6250, 1, 1, 2, 1, 2, 1);
    reset_at(6700, 3);
    boundary(6760, 1, 1, 0, 1, 0, 1);

    // random tail
    next_bnd = 6900;
    bank = 0;
    while (next_bnd < NUM_SAMPLES - 60) begin
      bit swap;
      swap = $urandom_range(0, 2) != 0;
      if (swap) begin
        int next_bank;
        next_bank = (bank + $urandom_range(1, 2)) % 3;
        rewrite(next_bnd - 40, next_bank, $urandom_range(0, 3));
        bank = next_bank;
      end
      boundary(next_bnd, $urandom_range(0, 1) != 0, $urandom_range(0, 5) != 0, $urandom_range(0, 7),
               swap, bank, $urandom_range(0, 7) != 0);
      next_bnd += $urandom_range(60, 200);
    end

    last_reset[0] = cyc_reset[0] ? 0 : NO_RESET;
    for (int c = 1; c < NUM_CYCLES; c++) begin
      last_reset[c] = cyc_reset[c] ? c : last_reset[c-1];
    end
  endtask

  // drive: inputs of a cycle change just after the edge that opens it
  task automatic drive(int c);
    int k;
    rst_n <= !cyc_reset[c];
    s_dpd_en <= cyc_dpd[c];
    s_shift <= cyc_shift[c];

    // envelope and samples come one cycle before their flags
    k = c + 1;
    if (k < NUM_SAMPLES) begin
      s_env <= smp_u[k][30:0];
    end else begin
      s_env <= '0;
    end
    k = c - LEAD + 1;
    if (k >= 0 && k < NUM_SAMPLES) begin
      s_data  <= smp_x[k];
      s_nbr_a <= smp_a[k];
      s_nbr_b <= smp_b[k];
    end else begin
      s_data  <= random_sample();
      s_nbr_a <= random_sample();
      s_nbr_b <= random_sample();
    end

    k = c;
    if (k < NUM_SAMPLES) begin
      s_env_bnd <= smp_bnd[k];
      s_env_commit <= smp_commit[k];
    end else begin
      s_env_bnd <= 1'b0;
      s_env_commit <= 1'b0;
    end

    k = c - LEAD;
    if (k >= 0 && k < NUM_SAMPLES) begin
      s_commit <= smp_commit[k];
    end else begin
      s_commit <= 1'b0;
    end
  endtask

  // behavioural bank, switching at the read flagged as the boundary
  always @(posedge clk) begin
    if (cycle >= 0 && cycle < NUM_CYCLES) begin
      out_data[cycle] = m_data;
      out_gen[cycle]  = m_gen;
      out_sat[cycle]  = m_sat_hit;
      out_pwr[cycle]  = m_pwr;
      rec_read[cycle] = 1'b0;

      if (cyc_rewrite_bank[cycle] >= 0) begin
        bank_version[cyc_rewrite_bank[cycle]] = cyc_rewrite_version[cycle];
      end

      if (cyc_reset[cycle]) begin
        bank_active = 0;
        bank_valid = 1'b0;
        bank_gen = 8'd0;
        s_rd_valid <= 1'b0;
        s_rd_gen   <= 8'd0;
      end else begin
        if (cyc_invalidate[cycle]) begin
          bank_valid = 1'b0;
          bank_gen++;
        end
        if (m_rd_en) begin
          if (m_rd_bnd) begin
            bnd_read_cycle.push_back(cycle);
            if (bank_bnd_seen < bnd_swap.size()) begin
              if (bnd_swap[bank_bnd_seen]) begin
                bank_active = bnd_bank[bank_bnd_seen];
                bank_valid  = bnd_bank_valid[bank_bnd_seen];
                bank_gen++;
              end
            end
            bank_bnd_seen++;
          end
          for (int b = 0; b < NUM_BRANCH; b++) begin
            s_rd_data[b*64+:64] <= lut_store[bank_version[bank_active]][b*ENTRIES+int'(m_rd_idx[b*6+:6])];
          end
          s_rd_valid <= bank_valid;
          s_rd_gen   <= bank_gen;
          rec_read[cycle] = 1'b1;
          rec_version[cycle] = bank_version[bank_active];
          rec_valid[cycle] = bank_valid;
          rec_gen[cycle] = bank_gen;
        end else begin
          s_rd_valid <= 1'b0;
        end
      end
    end
  end

  // reference model
  // a sample presented in a reset cycle is never taken, so it reads as zero
  function automatic logic [31:0] sample_x(int k, int reset_cycle, int which);
    if (k < 0 || k + LEAD - 1 <= reset_cycle) begin
      return 32'd0;
    end
    case (which)
      1: return smp_a[k];
      2: return smp_b[k];
      default: return smp_x[k];
    endcase
  endfunction

  function automatic int unsigned sample_u(int k, int reset_cycle);
    if (k < 0 || k <= reset_cycle) begin
      return 0;
    end
    return smp_u[k];
  endfunction

  function automatic logic [15:0] sat16(longint value);
    if (value > 32767) begin
      return 16'h7fff;
    end
    if (value < -32768) begin
      return 16'h8000;
    end
    return 16'(value);
  endfunction

  // working dpd enable and shift of sample n: the last commit at or before n since reset
  function automatic void working(int n, int reset_cycle, output bit dpd, output int shift);
    dpd   = 1'b0;
    shift = 0;
    for (int i = 0; i < bnd_sample.size(); i++) begin
      if (bnd_commit[i] && bnd_sample[i] <= n && bnd_sample[i] > reset_cycle) begin
        dpd   = bnd_dpd[i];
        shift = bnd_shift[i];
      end
    end
  endfunction

  function automatic void expect_sample(int n, int read_cycle, output logic [31:0] y,
                                        output bit sat, output bit used);
    int reset_cycle;
    bit dpd;
    int shift;
    longint acc_i;
    longint acc_q;

    reset_cycle = last_reset[n+LEAD-1];
    working(n, reset_cycle, dpd, shift);
    sat  = 1'b0;
    used = dpd && rec_valid[read_cycle];
    if (!used) begin
      y = sample_x(n, reset_cycle, 0);
      return;
    end

    acc_i = 0;
    acc_q = 0;
    for (int b = 0; b < NUM_BRANCH; b++) begin
      int lag;
      int tap;
      int which;
      longint v;
      int idx;
      int frac;
      logic [63:0] word;
      logic [31:0] d;
      longint d_i;
      longint d_q;
      longint g_i;
      longint g_q;

      if (b < NUM_GMP) begin
        tap   = b / 3;
        lag   = b / 3 + b % 3;
        which = 0;
      end else begin
        tap   = b % 2;
        lag   = b % 2;
        which = (b < 14) ? 1 : 2;
      end

      v = longint'(sample_u(n - lag, reset_cycle)) << shift;
      if (v > ENV_MAX) begin
        v = ENV_MAX;
      end
      idx = int'((v >> 25) & 63);
      frac = int'((v >> 15) & 1023);

      word = lut_store[rec_version[read_cycle]][b*ENTRIES+idx];
      g_i = longint'($signed(word[15:0])) + ((longint'($signed(word[47:32])) * frac) >>> 10);
      g_q = longint'($signed(word[31:16])) + ((longint'($signed(word[63:48])) * frac) >>> 10);

      d = sample_x(n - tap, reset_cycle, which);
      d_i = longint'($signed(d[15:0]));
      d_q = longint'($signed(d[31:16]));
      acc_i += d_i * g_i - d_q * g_q;
      acc_q += d_i * g_q + d_q * g_i;
    end

    acc_i = (acc_i + (1 << 13)) >>> 14;
    acc_q = (acc_q + (1 << 13)) >>> 14;
    y = {sat16(acc_q), sat16(acc_i)};
    sat = (acc_i > 32767 || acc_i < -32768 || acc_q > 32767 || acc_q < -32768);
  endfunction

  function automatic logic [15:0] power(logic [31:0] y);
    longint yi;
    longint yq;
    yi = longint'($signed(y[15:0]));
    yq = longint'($signed(y[31:16]));
    return 16'((yi * yi + yq * yq) >> 16);
  endfunction

  task automatic check(string what, int n, logic [63:0] seen, logic [63:0] expected);
    if (seen !== expected) begin
      errors++;
      if (errors <= 20) begin
        $error("sample %0d: %s is %h, expected %h", n, what, seen, expected);
      end
    end
  endtask

  task automatic compare();
    int offset;
    int checked;
    int dpd_samples;
    int saturated;
    int latency;

    // the first boundary read fixes how far the reads trail the envelope
    if (bnd_read_cycle.size() == 0) begin
      $error("no boundary read seen");
      errors++;
      return;
    end
    offset = bnd_read_cycle[0] - bnd_sample[0];
    $display("boundary read %0d cycles after its envelope", offset);
    if (bnd_read_cycle.size() != bnd_sample.size()) begin
      $error("%0d boundary reads for %0d boundaries", bnd_read_cycle.size(), bnd_sample.size());
      errors++;
    end
    for (int i = 0; i < bnd_read_cycle.size() && i < bnd_sample.size(); i++) begin
      if (bnd_read_cycle[i] != bnd_sample[i] + offset) begin
        $error("boundary %0d at sample %0d read in cycle %0d", i, bnd_sample[i], bnd_read_cycle[i]);
        errors++;
      end
    end

    // latency of the marker in bypass
    latency = -1;
    for (int c = 50 + LEAD; c < 50 + LEAD + 20; c++) begin
      if (out_data[c] === 32'h1234_5678 && latency < 0) begin
        latency = c - (50 + LEAD);
      end
    end
    $display("measured latency %0d cycles", latency);
    if (latency != LAT) begin
      $error("latency %0d, expected %0d", latency, LAT);
      errors++;
    end

    checked = 0;
    dpd_samples = 0;
    saturated = 0;
    for (int n = 0; n < NUM_SAMPLES; n++) begin
      int data_cycle;
      int out_cycle;
      int read_cycle;
      logic [31:0] y;
      bit sat;
      bit used;

      data_cycle = n + LEAD;
      out_cycle  = data_cycle + LAT;
      read_cycle = n + offset;
      if (out_cycle + 2 >= NUM_CYCLES) begin
        break;
      end

      if (last_reset[out_cycle-1] >= data_cycle) begin
        y    = 32'd0;
        sat  = 1'b0;
        used = 1'b0;
      end else begin
        if (!rec_read[read_cycle]) begin
          $error("sample %0d: no read in cycle %0d", n, read_cycle);
          errors++;
          continue;
        end
        expect_sample(n, read_cycle, y, sat, used);
        if (last_reset[out_cycle-1] < data_cycle - 4) begin
          check("generation", n, 64'(out_gen[out_cycle]), 64'(rec_gen[read_cycle]));
        end
      end

      check("output", n, 64'(out_data[out_cycle]), 64'(y));
      check("saturation", n, 64'(out_sat[out_cycle]), 64'(sat));
      if (last_reset[out_cycle+1] >= out_cycle) begin
        check("power", n, 64'(out_pwr[out_cycle+2]), 64'd0);
      end else begin
        check("power", n, 64'(out_pwr[out_cycle+2]), 64'(power(y)));
      end
      checked++;
      dpd_samples += used;
      saturated += sat;
    end
    $display("%0d samples compared, %0d predistorted, %0d saturated", checked, dpd_samples,
             saturated);
    if (saturated < 100 || dpd_samples - saturated < 1000) begin
      $error("too few saturated or unsaturated samples");
      errors++;
    end
  endtask

  initial begin
    // the simulator's seed drives $urandom unless a seed is given here
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    errors = 0;
    bank_active = 0;
    bank_valid = 1'b0;
    bank_gen = 8'd0;
    bank_bnd_seen = 0;
    cycle = 0;
    rst_n = 1'b0;
    s_rd_data = '0;
    s_rd_valid = 1'b0;
    s_rd_gen = '0;
    plan();
    drive(0);

    for (int c = 0; c < NUM_CYCLES; c++) begin
      @(posedge clk);
      cycle <= c + 1;
      if (c + 1 < NUM_CYCLES) begin
        drive(c + 1);
      end
    end
    @(posedge clk);

    compare();
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d mismatches", errors);
    end
    $finish;
  end

endmodule
