package gd_cfr_tb_pkg;

  localparam int NUM_ALLOC = 8;
  localparam int TAPS = 33;
  localparam int HALF = 32;
  localparam int BUSY_SAMPLES = 64;
  localparam int BLACKOUT = 31;
  localparam longint ENV_MAX = 64'h7fff_ffff;

  // pulse shapes
  localparam int PULSE_SINC = 0;
  localparam int PULSE_RANDOM = 1;
  localparam int PULSE_EXTREME = 2;
  localparam int PULSE_CENTER = 3;
  localparam int PULSE_SHAPED = 4;
  localparam int PULSE_COMPLEX = 5;
  localparam int PULSE_IMAG_EXTREME = 6;
  localparam longint ENERGY_MAX = 64'hffff_ffff;

  // xorshift, so every simulator draws the same stimulus for a seed
  class cfr_random;
    int unsigned state;

    function new(int seed);
      state = 32'h9e37_79b9 ^ seed;
      void'(next());
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int range(int low, int high);
      return low + int'(next() % (high - low + 1));
    endfunction

    // roughly gaussian, four uniforms
    function int gauss(int sigma);
      longint sum = 0;
      longint value;
      for (int i = 0; i < 4; i++) begin
        int unsigned low = next() % 65536;
        sum += longint'(low) - 32768;
      end
      value = sum * sigma / 37837;
      if (value > 32767) return 32767;
      if (value < -32768) return -32768;
      return int'(value);
    endfunction
  endclass

  // one set of active settings
  class cfr_settings;
    bit cfr_en;
    int thr[2];
    int win[2];
    int clip;
    int pulse[2][TAPS];
    int pulse_im[2][TAPS];

    function cfr_settings copy();
      cfr_settings other;
      other = new();
      other.cfr_en = cfr_en;
      other.clip = clip;
      for (int stage = 0; stage < 2; stage++) begin
        other.thr[stage] = thr[stage];
        other.win[stage] = win[stage];
        for (int tap = 0; tap < TAPS; tap++) begin
          other.pulse[stage][tap] = pulse[stage][tap];
          other.pulse_im[stage][tap] = pulse_im[stage][tap];
        end
      end
      return other;
    endfunction

    static function int clamp16(real value);
      longint rounded = longint'($floor(value + 0.5));
      if (rounded > 32767) return 32767;
      if (rounded < -32768) return -32768;
      return int'(rounded);
    endfunction

    function void make_pulse(cfr_random rng, int stage, int kind);
      real amplitude = real'(rng.range(12000, 32767));
      real width = real'(rng.range(8, 40)) / 100.0;
      real turn = real'(rng.range(-500, 500)) / 1000.0;
      for (int tap = 0; tap < TAPS; tap++) begin
        real arg = 3.14159265358979 * width * tap;
        real sinc = (tap == 0) ? 1.0 : $sin(arg) / arg;
        real window = 0.5 + 0.5 * $cos(3.14159265358979 * tap / 33.0);
        real phase = 2.0 * 3.14159265358979 * turn * tap;
        pulse_im[stage][tap] = 0;
        case (kind)
          PULSE_SINC: pulse[stage][tap] = int'($floor(amplitude * sinc * window + 0.5));
          PULSE_RANDOM: pulse[stage][tap] = rng.range(-32768, 32767);
          PULSE_EXTREME: pulse[stage][tap] = (rng.range(0, 1) != 0) ? 32767 : -32768;
          // one carrier away from the center, as the shape synthesis would give
          PULSE_SHAPED: begin
            pulse[stage][tap] = clamp16(amplitude * sinc * window * $cos(phase));
            pulse_im[stage][tap] = clamp16(amplitude * sinc * window * $sin(phase));
          end
          PULSE_COMPLEX: begin
            pulse[stage][tap] = rng.range(-32768, 32767);
            pulse_im[stage][tap] = rng.range(-32768, 32767);
          end
          PULSE_IMAG_EXTREME: begin
            pulse[stage][tap] = (rng.range(0, 1) != 0) ? 32767 : -32768;
            pulse_im[stage][tap] = (rng.range(0, 3) != 0) ? -32768 : 32767;
          end
          default: pulse[stage][tap] = (tap == 0) ? 32767 : 0;
        endcase
      end
    endfunction

    function bit is_complex(int stage);
      for (int tap = 0; tap < TAPS; tap++) begin
        if (pulse_im[stage][tap] != 0) return 1'b1;
      end
      return 1'b0;
    endfunction

    function int random_kind(cfr_random rng);
      case (rng.range(
          0, 7
      ))
        0: return PULSE_RANDOM;
        1, 2, 3: return PULSE_SINC;
        4, 5: return PULSE_SHAPED;
        6: return PULSE_COMPLEX;
        default: return PULSE_IMAG_EXTREME;
      endcase
    endfunction

    function void make_random(cfr_random rng, bit enable);
      cfr_en = enable;
      clip   = rng.range('h2800, 'h7fff);
      for (int stage = 0; stage < 2; stage++) begin
        thr[stage] = rng.range('h2000, 'h5000);
        win[stage] = rng.range(0, 2);
        make_pulse(rng, stage, random_kind(rng));
      end
    endfunction

    // tap j in bits [32j+31:32j], imaginary part high
    function logic [32*TAPS-1:0] pulse_bits(int stage);
      logic [32*TAPS-1:0] bits;
      for (int tap = 0; tap < TAPS; tap++) begin
        bits[32*tap+:32] = {16'(pulse_im[stage][tap]), 16'(pulse[stage][tap])};
      end
      return bits;
    endfunction
  endclass

  // Reference model of the CFR arithmetic, run over a whole sample record.
  // Index n is the sample index, and every setting is looked up by index.
  class gd_cfr_ref;
    int len;
    int x_i[];
    int x_q[];
    cfr_settings setting[];
    int bound[$];

    int y1_i[];
    int y1_q[];
    int y2_i[];
    int y2_q[];
    int z_i[];
    int z_q[];
    longint env[];
    bit hit[];
    bit ovf1[];
    bit ovf2[];
    bit peak1[];
    bit peak2[];

    int peak_count[2];
    int claim_count[2];
    int ovf_count[2];
    int blackout_count[2];
    int full_reduce_count[2];
    int hit_count;
    int full_scale_count;

    // claims with their energy, by sample index
    int claim_n[2][$];
    longint claim_energy[2][$];
    int complex_claim_count[2];
    int real_claim_count[2];
    int full_complex_count[2];
    int sat_complex_count[2];

    local longint rsqrt_value[128];
    local int in_i[];
    local int in_q[];
    local longint power[];
    local int out_i[];
    local int out_q[];
    local bit ovf_out[];
    local bit peak_out[];

    function new();
      // R = round(2^16 / sqrt((idx + 0.5) / 128))
      for (int idx = 32; idx < 128; idx++) begin
        rsqrt_value[idx] = longint'($floor(65536.0 / $sqrt((real'(idx) + 0.5) / 128.0) + 0.5));
      end
    endfunction

    function void set_length(int samples);
      len = samples;
      x_i = new[len];
      x_q = new[len];
      setting = new[len];
      bound.delete();
    endfunction

    static function int sat16(longint value);
      if (value > 32767) return 32767;
      if (value < -32768) return -32768;
      return int'(value);
    endfunction

    function void rsqrt(longint p, output longint mant, output int exponent);
      int lz;
      longint normal;
      lz = 0;
      while (lz < 32 && p[31-lz] == 1'b0) lz++;
      exponent = lz / 2;
      normal = (p << (2 * exponent)) & 64'hffff_ffff;
      mant = rsqrt_value[normal[31:25]];
    endfunction

    function longint power_at(int n);
      if (n < 0 || n >= len) return 0;
      return power[n];
    endfunction

    function bit in_blackout(int n);
      foreach (bound[j]) begin
        if (n >= bound[j] - BLACKOUT && n <= bound[j] + BLACKOUT) return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit is_peak(int stage, int n);
      longint thr = longint'(setting[n].thr[stage]);
      int win = setting[n].win[stage];
      longint p = power[n];
      if (!(p > thr * thr)) return 1'b0;
      if (win >= 1) begin
        if (!(p > power_at(n - 1)) || !(p >= power_at(n + 1))) return 1'b0;
      end
      if (win >= 2) begin
        if (!(p > power_at(n - 2)) || !(p >= power_at(n + 2))) return 1'b0;
      end
      return 1'b1;
    endfunction

    function void run_stage(int stage);
      longint busy_until[NUM_ALLOC];
      int pulse_n[$];
      int pulse_ci[$];
      int pulse_cq[$];
      cfr_settings pulse_set[$];
      longint acc_i[];
      longint acc_q[];
      int live_complex[];

      power = new[len];
      out_i = new[len];
      out_q = new[len];
      ovf_out = new[len];
      peak_out = new[len];
      acc_i = new[len];
      acc_q = new[len];
      live_complex = new[len];
      claim_n[stage].delete();
      claim_energy[stage].delete();
      for (int n = 0; n < len; n++) begin
        power[n] = longint'(in_i[n]) * in_i[n] + longint'(in_q[n]) * in_q[n];
        acc_i[n] = 0;
        acc_q[n] = 0;
        live_complex[n] = 0;
      end
      for (int a = 0; a < NUM_ALLOC; a++) busy_until[a] = -1000;

      // peaks and allocators, in sample order
      for (int n = 0; n < len; n++) begin
        int free;
        longint mant;
        int exponent;
        longint k;
        longint g;
        if (!is_peak(stage, n)) continue;
        peak_out[n] = 1'b1;
        peak_count[stage]++;
        if (in_blackout(n)) begin
          blackout_count[stage]++;
          continue;
        end
        free = -1;
        for (int a = 0; a < NUM_ALLOC; a++) begin
          if (busy_until[a] <= longint'(n)) begin
            free = a;
            break;
          end
        end
        if (free < 0) begin
          if (setting[n].cfr_en) begin
            ovf_out[n] = 1'b1;
            ovf_count[stage]++;
          end
          continue;
        end
        busy_until[free] = longint'(n) + longint'(BUSY_SAMPLES);
        claim_count[stage]++;
        rsqrt(power[n], mant, exponent);
        k = (longint'(setting[n].thr[stage]) * mant) >> (17 - exponent);
        if (k >= 32768) full_reduce_count[stage]++;
        g = 32768 - ((k < 32768) ? k : 32768);
        pulse_n.push_back(n);
        pulse_ci.push_back(int'((longint'(in_i[n]) * g) >>> 15));
        pulse_cq.push_back(int'((longint'(in_q[n]) * g) >>> 15));
        pulse_set.push_back(setting[n]);
        if (setting[n].cfr_en) begin
          longint ci = longint'(pulse_ci[pulse_ci.size()-1]);
          longint cq = longint'(pulse_cq[pulse_cq.size()-1]);
          claim_n[stage].push_back(n);
          claim_energy[stage].push_back((ci * ci + cq * cq) >> 16);
        end
      end

      foreach (pulse_n[index]) begin
        if (!pulse_set[index].is_complex(stage)) begin
          // real pulse, h(j) = H[|j|] for j = -32..31
          real_claim_count[stage]++;
          for (int j = -HALF; j < HALF; j++) begin
            int m = pulse_n[index] + j;
            int h = pulse_set[index].pulse[stage][(j<0)?-j : j];
            if (m < 0 || m >= len) continue;
            acc_i[m] += longint'(pulse_ci[index]) * h;
            acc_q[m] += longint'(pulse_cq[index]) * h;
          end
        end else begin
          // complex pulse, the conjugate of h(-j) before the peak
          complex_claim_count[stage]++;
          for (int j = -HALF; j < HALF; j++) begin
            int m = pulse_n[index] + j;
            longint ci = longint'(pulse_ci[index]);
            longint cq = longint'(pulse_cq[index]);
            longint t_re = longint'(pulse_set[index].pulse[stage][(j<0)?-j : j]);
            longint t_im = (j < 0) ? -longint'(pulse_set[index].pulse_im[stage][-j]) :
                longint'(pulse_set[index].pulse_im[stage][j]);
            if (m < 0 || m >= len) continue;
            acc_i[m] += ci * t_re - cq * t_im;
            acc_q[m] += ci * t_im + cq * t_re;
            live_complex[m]++;
          end
        end
      end

      for (int m = 0; m < len; m++) begin
        longint raw_i = longint'(in_i[m]) - ((acc_i[m] + 16384) >>> 15);
        longint raw_q = longint'(in_q[m]) - ((acc_q[m] + 16384) >>> 15);
        out_i[m] = sat16(raw_i);
        out_q[m] = sat16(raw_q);
        if (live_complex[m] == NUM_ALLOC) full_complex_count[stage]++;
        if (live_complex[m] > 0 && (out_i[m] != raw_i || out_q[m] != raw_q)) begin
          sat_complex_count[stage]++;
        end
      end
    endfunction

    function void run();
      foreach (peak_count[stage]) begin
        peak_count[stage] = 0;
        claim_count[stage] = 0;
        ovf_count[stage] = 0;
        blackout_count[stage] = 0;
        full_reduce_count[stage] = 0;
        complex_claim_count[stage] = 0;
        real_claim_count[stage] = 0;
        full_complex_count[stage] = 0;
        sat_complex_count[stage] = 0;
      end
      hit_count = 0;
      full_scale_count = 0;

      in_i = x_i;
      in_q = x_q;
      run_stage(0);
      y1_i  = out_i;
      y1_q  = out_q;
      ovf1  = ovf_out;
      peak1 = peak_out;

      in_i  = y1_i;
      in_q  = y1_q;
      run_stage(1);
      y2_i  = out_i;
      y2_q  = out_q;
      ovf2  = ovf_out;
      peak2 = peak_out;

      // hard clipper and bypass, by sample index
      z_i   = new[len];
      z_q   = new[len];
      env   = new[len];
      hit   = new[len];
      for (int m = 0; m < len; m++) begin
        longint level = longint'(setting[m].clip);
        longint level_sq = level * level;
        longint p;
        if (!setting[m].cfr_en) begin
          p = longint'(x_i[m]) * x_i[m] + longint'(x_q[m]) * x_q[m];
          z_i[m] = x_i[m];
          z_q[m] = x_q[m];
          env[m] = (p < ENV_MAX) ? p : ENV_MAX;
          hit[m] = 1'b0;
          continue;
        end
        p = longint'(y2_i[m]) * y2_i[m] + longint'(y2_q[m]) * y2_q[m];
        env[m] = (p < level_sq) ? p : level_sq;
        if (env[m] > ENV_MAX) env[m] = ENV_MAX;
        if (p > level_sq) begin
          longint mant;
          int exponent;
          longint k;
          longint scale;
          rsqrt(p, mant, exponent);
          k = (level * mant) >> (17 - exponent);
          scale = (k < 32767) ? k : 32767;
          if (k > 32767) full_scale_count++;
          z_i[m] = int'((longint'(y2_i[m]) * scale) >>> 15);
          z_q[m] = int'((longint'(y2_q[m]) * scale) >>> 15);
          hit[m] = 1'b1;
          hit_count++;
        end else begin
          z_i[m] = y2_i[m];
          z_q[m] = y2_q[m];
          hit[m] = 1'b0;
        end
      end
    endfunction
  endclass

endpackage
