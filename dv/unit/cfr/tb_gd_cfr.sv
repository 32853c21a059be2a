`include "gd_defs.vh"

module tb_gd_cfr;
  import gd_cfr_tb_pkg::*;

  localparam int LAT_DATA = `GD_LAT_CFR_DATA;
  localparam int LAT_ENV = `GD_LAT_CFR_ENV;
  localparam int LAT_OVF1 = 6;
  localparam int LAT_OVF2 = `GD_LAT_CFR_STAGE + 6;
  localparam int NOTICE = `GD_BND_NOTICE;
  localparam int ACTIVE_LEAD = `GD_BND_NOTICE + 1;
  localparam int COMMIT_SPACING = 150;
  localparam int PAD = 300;
  localparam int TAIL = 200;
  localparam int MAX_REPORTS = 20;
  localparam int SWEEP = 40;
  localparam int SETTLE = 2;
  localparam int CANCEL_DEPTH1 = 9;
  localparam int CANCEL_DEPTH2 = `GD_LAT_CFR_STAGE + 9;
  localparam int BND_GAP_MIN = 200;
  localparam int BND_GAP_MAX = 1500;
  localparam int BND_GAP_SHORT = 45;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  // dut
  logic rst_n;
  logic s_valid;
  logic [`GD_IQ_W-1:0] s_data;
  logic s_commit;
  logic s_commit_notice;
  logic s_bnd;
  logic s_cfr_en;
  logic [15:0] s_thr1;
  logic [15:0] s_thr2;
  logic [1:0] s_win1;
  logic [1:0] s_win2;
  logic [15:0] s_clip_level;
  logic [`GD_CPULSE_BITS-1:0] s_pulse1;
  logic [`GD_CPULSE_BITS-1:0] s_pulse2;
  logic [`GD_IQ_W-1:0] m_data;
  logic [`GD_ENV_W-1:0] m_env;
  logic m_clip_hit;
  logic [1:0] m_ovf;
  logic [63:0] m_cancel;
  logic [`GD_CPULSE_BITS-1:0] work_pulse1;
  logic [`GD_CPULSE_BITS-1:0] work_pulse2;

  // working pulse tables as the top keeps them for a group of chains
  gd_cfr_pulse u_pulse (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_commit(s_commit),
      .s_pulse1(s_pulse1),
      .s_pulse2(s_pulse2),
      .m_pulse1(work_pulse1),
      .m_pulse2(work_pulse2)
  );

  gd_cfr u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_valid        (s_valid),
      .s_data         (s_data),
      .s_commit       (s_commit),
      .s_commit_notice(s_commit_notice),
      .s_bnd          (s_bnd),
      .s_cfr_en       (s_cfr_en),
      .s_thr1         (s_thr1),
      .s_thr2         (s_thr2),
      .s_win1         (s_win1),
      .s_win2         (s_win2),
      .s_clip_level   (s_clip_level),
      .s_pulse1       (work_pulse1),
      .s_pulse2       (work_pulse2),
      .m_data         (m_data),
      .m_env          (m_env),
      .m_clip_hit     (m_clip_hit),
      .m_ovf          (m_ovf),
      .m_cancel       (m_cancel)
  );

  // stimulus timeline, one entry per cycle
  bit tl_rst_n[$];
  bit tl_valid[$];
  logic [31:0] tl_data[$];
  int tl_set[$];
  bit tl_notice[$];
  bit tl_commit[$];
  bit tl_bnd[$];

  cfr_settings settings_list[$];
  int commit_b[$];
  int commit_set[$];
  int reset_change_at[$];
  int reset_change_set[$];
  int sweep_b[$];
  int sweep_stage[$];

  // expected outputs per cycle
  logic [31:0] exp_data[];
  logic [30:0] exp_env[];
  bit exp_hit[];
  bit exp_ovf1[];
  bit exp_ovf2[];
  logic [31:0] exp_cancel[2][];

  int errors;
  int checks;
  int reports;
  int total_peaks[2];
  int total_claims[2];
  int total_ovf[2];
  int total_blackout[2];
  int total_full_reduce[2];
  int total_hits;
  int total_full_scale;
  int total_complex_claims[2];
  int total_real_claims[2];
  int total_full_complex[2];
  int total_sat_complex[2];
  int total_slots[2];
  int total_busy_slots[2];

  cfr_random rng;

  function automatic int rand_range(int low, int high);
    return rng.range(low, high);
  endfunction

  function automatic int unsigned rand32();
    return rng.next();
  endfunction

  function automatic int noise(int sigma);
    return rng.gauss(sigma);
  endfunction

  function automatic logic [31:0] pack(int value_i, int value_q);
    return {16'(value_q), 16'(value_i)};
  endfunction

  function automatic int full_scale_component();
    int pick = rand_range(0, 5);
    case (pick)
      0: return -32768;
      1: return 32767;
      2: return -32767;
      3: return 0;
      default: return rand_range(-32768, 32767);
    endcase
  endfunction

  function automatic cfr_settings random_settings(bit enable);
    cfr_settings s;
    s = new();
    s.make_random(rng, enable);
    return s;
  endfunction

  function automatic int add_settings(cfr_settings s);
    settings_list.push_back(s);
    return settings_list.size() - 1;
  endfunction

  // timeline building
  function automatic int now();
    return tl_data.size();
  endfunction

  function automatic void append(bit valid, logic [31:0] data);
    tl_rst_n.push_back(1'b1);
    tl_valid.push_back(valid);
    tl_data.push_back(data);
  endfunction

  function automatic void append_reset(int cycles);
    for (int i = 0; i < cycles; i++) begin
      tl_rst_n.push_back(1'b0);
      tl_valid.push_back(1'(rand_range(0, 1)));
      tl_data.push_back(rand32());
    end
  endfunction

  // The active copies take new values lag cycles after the first reset edge,
  // as the register file's reset values would, registered once more in the
  // top for lag 2.
  function automatic void append_reset_settings(int cycles, int set_index, int lag);
    reset_change_at.push_back(now() + lag);
    reset_change_set.push_back(set_index);
    append_reset(cycles);
  endfunction

  function automatic void append_zero(int cycles);
    for (int i = 0; i < cycles; i++) append(1'(rand_range(0, 1)), 32'd0);
  endfunction

  function automatic void append_noise(int cycles, int sigma);
    for (int i = 0; i < cycles; i++) append(1'b1, pack(noise(sigma), noise(sigma)));
  endfunction

  // noise with occasional strong bursts
  function automatic void append_traffic(int cycles, int sigma, int burst_sigma);
    int burst = 0;
    for (int i = 0; i < cycles; i++) begin
      if (burst == 0 && rand_range(0, 199) == 0) burst = rand_range(5, 40);
      if (burst > 0) begin
        append(1'b1, pack(noise(burst_sigma), noise(burst_sigma)));
        burst--;
      end else begin
        append(1'b1, pack(noise(sigma), noise(sigma)));
      end
    end
  endfunction

  function automatic void put(int cycle, int value_i, int value_q);
    tl_valid[cycle] = 1'b1;
    tl_data[cycle]  = pack(value_i, value_q);
  endfunction

  // a sample of power close to amplitude^2 with a random phase quadrant
  function automatic void put_power(int cycle, int amplitude);
    int quadrant = rand_range(0, 3);
    case (quadrant)
      0: put(cycle, amplitude, 0);
      1: put(cycle, 0, amplitude);
      2: put(cycle, -amplitude, 0);
      default: put(cycle, 0, -amplitude);
    endcase
  endfunction

  function automatic void schedule_commit(int boundary, int set_index);
    if (commit_b.size() > 0 && boundary - commit_b[commit_b.size()-1] < COMMIT_SPACING) begin
      $fatal(1, "commits at %0d and %0d are too close", commit_b[commit_b.size()-1], boundary);
    end
    commit_b.push_back(boundary);
    commit_set.push_back(set_index);
  endfunction

  // a commit whose boundary is lead cycles from now
  function automatic int commit_ahead(int lead, int set_index);
    int boundary = now() + lead;
    schedule_commit(boundary, set_index);
    return boundary;
  endfunction

  // scenarios
  function automatic void build();
    cfr_settings s;
    int boundary;
    int start;

    // reset into bypass
    s = random_settings(1'b0);
    void'(add_settings(s));
    append_reset(4);

    // latency probe in bypass
    append_zero(60);
    append(1'b1, pack(12345, -321));
    append_zero(140);

    // ordinary traffic
    s = random_settings(1'b1);
    s.thr[0] = 'h4000;
    s.thr[1] = 'h3800;
    s.win[0] = 1;
    s.win[1] = 2;
    s.clip = 'h3400;
    s.make_pulse(rng, 0, PULSE_SINC);
    s.make_pulse(rng, 1, PULSE_SINC);
    void'(commit_ahead(40, add_settings(s)));
    append_traffic(3000, 6000, 15000);

    // windows, ties and threshold edges, each window length
    for (int win = 0; win < 3; win++) begin
      s = random_settings(1'b1);
      s.thr[0] = 'h3000;
      s.thr[1] = 'h2c00;
      s.win[0] = win;
      s.win[1] = 2 - win;
      s.clip = 'h7000;
      void'(commit_ahead(40, add_settings(s)));
      append_noise(80, 300);
      for (int rep = 0; rep < 12; rep++) begin
        int a = rand_range('h3400, 'h7000);
        int b = a - rand_range(1, 3000);
        start = now() + 5;
        append_noise(420, 300);
        // isolated, adjacent tie, tie two apart
        put_power(start, a);
        put_power(start + 20, a);
        put_power(start + 21, a);
        put_power(start + 40, a);
        put_power(start + 41, b);
        put_power(start + 42, a);
        // plateau and ramps
        for (int i = 0; i < 4; i++) put_power(start + 60 + i, a);
        put_power(start + 80, b);
        put_power(start + 81, a);
        put_power(start + 82, a);
        put_power(start + 83, b);
        put_power(start + 100, a);
        put_power(start + 101, a + 1);
        put_power(start + 102, a + 2);
        put_power(start + 103, a);
        // peaks three and two apart, alternating
        put_power(start + 120, a);
        put_power(start + 123, a);
        put_power(start + 140, a);
        put_power(start + 142, a + 1);
        for (int i = 0; i < 7; i++) put_power(start + 160 + i, (i % 2 == 0) ? a : b);
        // one sample later the larger one
        put_power(start + 180, b);
        put_power(start + 182, a);
        // exactly at the threshold and one above
        put(start + 200, 'h3000, 0);
        put(start + 220, 'h3000, 1);
        put(start + 240, 0, 'h2c00);
        // ties once more, under the other window of stage 2
        put_power(start + 300, b);
        put_power(start + 302, a);
        put_power(start + 303, a);
        put_power(start + 330, a);
        put_power(start + 331, a);
      end
    end

    // allocators run out, in both stages
    s = random_settings(1'b1);
    s.thr[0] = 'h0800;
    s.thr[1] = 'h0600;
    s.win[0] = 0;
    s.win[1] = 0;
    void'(commit_ahead(40, add_settings(s)));
    append_noise(60, 200);
    append_noise(150, 12000);
    append_noise(200, 200);
    for (int i = 0; i < 120; i++) append(1'b1, pack((i % 2 == 0) ? 20000 : 3000, 0));
    append_noise(200, 200);

    s = s.copy();
    s.win[0] = 1;
    s.win[1] = 1;
    void'(commit_ahead(20, add_settings(s)));
    append_noise(40, 200);
    for (int i = 0; i < 160; i++) append(1'b1, pack(0, (i % 2 == 0) ? -25000 : 9000));
    append_noise(200, 200);

    s = s.copy();
    s.thr[0] = 'hffff;
    s.win[1] = 0;
    void'(commit_ahead(20, add_settings(s)));
    append_noise(40, 200);
    append_noise(200, 10000);
    append_noise(200, 200);

    // the same with complex pulses, eight of them live at once
    for (int kind = PULSE_SHAPED; kind <= PULSE_IMAG_EXTREME; kind++) begin
      s = s.copy();
      s.thr[0] = 'h0800;
      s.thr[1] = 'h0600;
      s.win[0] = 0;
      s.win[1] = 0;
      s.make_pulse(rng, 0, kind);
      s.make_pulse(rng, 1, kind);
      void'(commit_ahead(40, add_settings(s)));
      append_noise(60, 200);
      append_noise(150, 12000);
      append_noise(200, 200);
    end

    // extremes of threshold, clip level and input
    for (int kind = 0; kind < 8; kind++) begin
      s = random_settings(1'b1);
      case (kind)
        0: begin
          s.thr[0] = 0;
          s.win[0] = 0;
          s.thr[1] = 0;
          s.win[1] = 1;
        end
        1: begin
          s.thr[0] = 'hffff;
          s.thr[1] = 'hffff;
          s.clip   = 0;
        end
        2: begin
          s.thr[0] = 'hffff;
          s.thr[1] = 'hffff;
          s.clip   = 'hffff;
        end
        3: begin
          s.thr[0] = 1;
          s.thr[1] = 1;
          s.clip   = 1;
        end
        4: begin
          s.make_pulse(rng, 0, PULSE_EXTREME);
          s.make_pulse(rng, 1, PULSE_EXTREME);
        end
        5: begin
          s.thr[0] = 'h7fff;
          s.thr[1] = 'h8000;
          s.clip   = 'hb505;
          s.make_pulse(rng, 0, PULSE_CENTER);
        end
        6: begin
          s.clip = 'hb504;
          s.make_pulse(rng, 0, PULSE_RANDOM);
          s.make_pulse(rng, 1, PULSE_RANDOM);
        end
        default: begin
          s.make_pulse(rng, 0, PULSE_IMAG_EXTREME);
          s.make_pulse(rng, 1, PULSE_IMAG_EXTREME);
        end
      endcase
      void'(commit_ahead(40, add_settings(s)));
      append_noise(50, 3000);
      for (int i = 0; i < 300; i++) begin
        if (rand_range(0, 3) == 0) append(1'b1, pack(-32768, -32768));
        else if (rand_range(0, 5) == 0) append(1'b0, rand32());
        else append(1'b1, pack(full_scale_component(), full_scale_component()));
      end
      append_noise(100, 3000);
    end

    // Peaks and clips just above their level, where the table read can make
    // the reduction reach one and the amplitude or scale saturates.
    for (int pass = 0; pass < 12; pass++) begin
      int level = rand_range('h1000, 'h7000);
      s = random_settings(1'b1);
      s.win[0] = 0;
      s.win[1] = 0;
      s.thr[0] = (pass % 2 == 0) ? level : 'hffff;
      s.thr[1] = (pass % 2 == 0) ? 'hffff : level;
      s.clip = (pass % 3 == 0) ? level : 'hffff;
      void'(commit_ahead(40, add_settings(s)));
      append_noise(40, 300);
      for (int i = 0; i < 40; i++) begin
        int amplitude = level + rand_range(1, level / 100 + 1);
        append(1'b1, (i % 2 == 0) ? pack(-amplitude, 0) : pack(0, -amplitude));
        append_noise(8, 300);
      end
      append_noise(100, 300);
    end

    // bypass switched at commits under dense peaks
    for (int toggle = 0; toggle < 6; toggle++) begin
      s = random_settings(toggle % 2 == 1);
      s.thr[0] = 'h2800;
      s.win[0] = rand_range(0, 2);
      boundary = commit_ahead(60, add_settings(s));
      append_traffic(170, 9000, 16000);
      for (int offset = -35; offset <= 35; offset += 7) put_power(boundary + offset, 30000);
    end

    // a peak at every offset from the boundary, in stage 1 and in stage 2
    for (int stage = 0; stage < 2; stage++) begin
      // stage 1 is shut off before the stage 2 sweep, so its first peak
      // reaches stage 2 unchanged
      if (stage == 1) begin
        s = random_settings(1'b1);
        s.thr[0] = 'hffff;
        void'(commit_ahead(70, add_settings(s)));
        append_noise(170, 600);
      end
      for (int offset = -SWEEP; offset <= SWEEP; offset++) begin
        s = random_settings(1'b1);
        if (stage == 1) s.thr[0] = 'hffff;
        boundary = commit_ahead(70, add_settings(s));
        append_noise(170, 600);
        put_power(boundary + offset, rand_range(26000, 32767));
        put_power(boundary + offset + 3, rand_range(2000, 9000));
        sweep_b.push_back(boundary + offset);
        sweep_stage.push_back(stage);
      end
    end
    append_noise(100, 600);

    // valid gaps with junk on the bus
    s = random_settings(1'b1);
    s.thr[0] = 'h2400;
    void'(commit_ahead(40, add_settings(s)));
    append_noise(40, 2000);
    for (int i = 0; i < 2000; i++) begin
      if (rand_range(0, 9) < 3) append(1'b0, rand32());
      else append(1'b1, pack(noise(9000), noise(9000)));
    end

    // resets in mid traffic: one cycle, several cycles, with new settings,
    // between the notice and B, and between B and the clipper
    s = random_settings(1'b1);
    s.thr[0] = 'h2000;
    s.thr[1] = 'h2000;
    void'(commit_ahead(40, add_settings(s)));
    append_traffic(300, 9000, 16000);
    append_reset(1);
    append_traffic(400, 9000, 16000);
    append_reset(3);
    append_traffic(300, 9000, 16000);
    s = random_settings(1'b1);
    s.thr[0] = 'h1800;
    s.thr[1] = 'h1c00;
    append_reset_settings(1, add_settings(s), 2);
    append_traffic(300, 9000, 16000);
    s = random_settings(1'b1);
    append_reset_settings(2, add_settings(s), 1);
    append_traffic(300, 9000, 16000);
    s = random_settings(1'b1);
    void'(commit_ahead(60, add_settings(s)));
    append_traffic(50, 9000, 16000);
    append_reset(2);
    append_traffic(400, 9000, 16000);
    s = random_settings(1'b0);
    void'(commit_ahead(60, add_settings(s)));
    append_traffic(110, 9000, 16000);
    append_reset(1);
    append_traffic(400, 9000, 16000);

    // long random run with random commits
    for (int block = 0; block < 16; block++) begin
      int gap_rate = rand_range(0, 3) == 0 ? 4 : 0;
      int length = rand_range(COMMIT_SPACING + 50, 600);
      s = random_settings(rand_range(0, 4) != 0);
      void'(commit_ahead(rand_range(35, 80), add_settings(s)));
      for (int i = 0; i < length; i++) begin
        if (rand_range(0, 9) < gap_rate) append(1'b0, rand32());
        else if (rand_range(0, 99) == 0)
          append(1'b1, pack(full_scale_component(), full_scale_component()));
        else append(1'b1, pack(noise(7000), noise(7000)));
      end
    end

    append_zero(TAIL);
  endfunction

  // settings and marks per cycle
  function automatic bit in_reset(int first, int last);
    for (int t = first; t <= last; t++) begin
      if (t >= 0 && t < tl_rst_n.size() && !tl_rst_n[t]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void place_commits();
    int cycles = tl_data.size();
    int next = 0;
    int next_reset = 0;
    int current = 0;
    for (int t = 0; t < cycles; t++) begin
      tl_notice.push_back(1'b0);
      tl_commit.push_back(1'b0);
    end
    for (int t = 0; t < cycles; t++) begin
      while (next < commit_b.size() && commit_b[next] - ACTIVE_LEAD <= t) begin
        current = commit_set[next];
        next++;
      end
      while (next_reset < reset_change_at.size() && reset_change_at[next_reset] <= t) begin
        current = reset_change_set[next_reset];
        next_reset++;
      end
      tl_set.push_back(current);
    end

    // A reset between the notice and B loses the commit marks that follow
    // it, as the top's flag pipeline is reset too.
    foreach (commit_b[j]) begin
      int boundary = commit_b[j];
      if (boundary >= cycles) $fatal(1, "commit at %0d past the end", boundary);
      if (in_reset(boundary - ACTIVE_LEAD - 4, boundary - ACTIVE_LEAD + 2)) begin
        $fatal(1, "commit at %0d changes the settings next to a reset", boundary);
      end
      if (tl_rst_n[boundary-NOTICE]) tl_notice[boundary-NOTICE] = 1'b1;
      if (!in_reset(boundary - NOTICE, boundary)) tl_commit[boundary] = 1'b1;
    end

    // Every commit boundary is a slot boundary, and more lie between them,
    // some of them close enough to pass through a stage together.
    for (int t = 0; t < cycles; t++) tl_bnd.push_back(tl_commit[t]);
    for (int t = rand_range(1, BND_GAP_MAX); t < cycles;) begin
      if (tl_rst_n[t]) tl_bnd[t] = 1'b1;
      t += (rand_range(
          0, 7
      ) == 0) ? rand_range(
          1, BND_GAP_SHORT
      ) : rand_range(
          BND_GAP_MIN, BND_GAP_MAX
      );
    end
  endfunction

  // Slot sums of the claimed peaks, each readable from its boundary
  // sample's depth 9 in the stage until the next boundary's.
  function automatic void expect_cancel(gd_cfr_ref model, int base, int live_first, int live_end,
                                        int reset_first, int owned_last);
    int bounds[$];
    for (int t = live_first; t < live_end; t++) begin
      if (tl_bnd[t]) bounds.push_back(t);
    end
    for (int stage = 0; stage < 2; stage++) begin
      longint slot_sum[$];
      int depth = (stage == 0) ? CANCEL_DEPTH1 : CANCEL_DEPTH2;
      int next = 0;
      longint value = 0;
      foreach (bounds[j]) slot_sum.push_back(0);
      for (int index = 0; index < model.claim_n[stage].size(); index++) begin
        int n = model.claim_n[stage][index] + base;
        int slot = 0;
        while (slot < bounds.size() && bounds[slot] <= n) slot++;
        if (slot < bounds.size()) begin
          slot_sum[slot] += model.claim_energy[stage][index];
          if (slot_sum[slot] > ENERGY_MAX) slot_sum[slot] = ENERGY_MAX;
        end
      end
      for (int t = reset_first + 1; t <= owned_last; t++) begin
        while (next < bounds.size() && bounds[next] + depth <= t) begin
          value = slot_sum[next];
          total_slots[stage]++;
          if (value != 0) total_busy_slots[stage]++;
          next++;
        end
        exp_cancel[stage][t] = 32'(value);
      end
    end
  endfunction

  // reference model over each stretch between resets
  function automatic void expect_segment(int reset_first, int live_first, int live_end,
                                         int owned_last);
    gd_cfr_ref model;
    int base;
    int len;
    int set_index;
    int next;

    model = new();
    base = live_first - PAD;
    len = live_end + TAIL - base;
    set_index = tl_set[live_first+SETTLE];
    next = 0;

    model.set_length(len);
    for (int k = 0; k < len; k++) begin
      int t = base + k;
      while (next < commit_b.size() && commit_b[next] <= t) begin
        if (commit_b[next] >= live_first && commit_b[next] < live_end && tl_commit[commit_b[next]]) begin
          set_index = commit_set[next];
        end
        next++;
      end
      if (t >= live_first && t < live_end && tl_valid[t]) begin
        model.x_i[k] = int'($signed(tl_data[t][15:0]));
        model.x_q[k] = int'($signed(tl_data[t][31:16]));
      end else begin
        model.x_i[k] = 0;
        model.x_q[k] = 0;
      end
      model.setting[k] = settings_list[set_index];
    end
    foreach (commit_b[j]) begin
      int notice = commit_b[j] - NOTICE;
      if (notice >= live_first && notice < live_end && tl_notice[notice]) begin
        model.bound.push_back(commit_b[j] - base);
      end
    end

    model.run();
    expect_cancel(model, base, live_first, live_end, reset_first, owned_last);

    for (int t = reset_first + 1; t <= owned_last; t++) begin
      int k;
      k = t - LAT_DATA - base;
      if (k >= 0) begin
        exp_data[t] = pack(model.z_i[k], model.z_q[k]);
        exp_hit[t]  = model.hit[k];
      end else begin
        exp_data[t] = 32'd0;
        exp_hit[t]  = 1'b0;
      end
      k = t - LAT_ENV - base;
      exp_env[t] = (k >= 0) ? 31'(model.env[k]) : 31'd0;
      k = t - LAT_OVF1 - base;
      exp_ovf1[t] = (k >= 0) ? model.ovf1[k] : 1'b0;
      k = t - LAT_OVF2 - base;
      exp_ovf2[t] = (k >= 0) ? model.ovf2[k] : 1'b0;
    end

    // the directed sweep must give the peak it was built for
    foreach (sweep_b[j]) begin
      int k = sweep_b[j] - base;
      if (sweep_b[j] >= live_first && sweep_b[j] < live_end) begin
        bit peak = (sweep_stage[j] == 0) ? model.peak1[k] : model.peak2[k];
        if (!peak) begin
          $error("sweep peak at cycle %0d is no peak of stage %0d", sweep_b[j], sweep_stage[j] + 1);
          errors++;
        end
      end
    end

    for (int stage = 0; stage < 2; stage++) begin
      total_peaks[stage] += model.peak_count[stage];
      total_claims[stage] += model.claim_count[stage];
      total_ovf[stage] += model.ovf_count[stage];
      total_blackout[stage] += model.blackout_count[stage];
      total_full_reduce[stage] += model.full_reduce_count[stage];
    end
    for (int stage = 0; stage < 2; stage++) begin
      total_complex_claims[stage] += model.complex_claim_count[stage];
      total_real_claims[stage] += model.real_claim_count[stage];
      total_full_complex[stage] += model.full_complex_count[stage];
      total_sat_complex[stage] += model.sat_complex_count[stage];
    end
    total_hits += model.hit_count;
    total_full_scale += model.full_scale_count;
  endfunction

  function automatic void expect_all();
    int cycles = tl_data.size();
    int reset_first = 0;
    int t = 0;
    exp_data = new[cycles];
    exp_env = new[cycles];
    exp_hit = new[cycles];
    exp_ovf1 = new[cycles];
    exp_ovf2 = new[cycles];
    exp_cancel[0] = new[cycles];
    exp_cancel[1] = new[cycles];
    if (tl_rst_n[0]) $fatal(1, "the timeline must start in reset");
    while (t < cycles) begin
      int live_first;
      int live_end;
      while (t < cycles && !tl_rst_n[t]) t++;
      live_first = t;
      while (t < cycles && tl_rst_n[t]) t++;
      live_end = t;
      expect_segment(reset_first, live_first, live_end, (t < cycles) ? t : cycles - 1);
      reset_first = t;
    end
  endfunction

  function automatic void check(int t, string name, logic [31:0] seen, logic [31:0] expected);
    checks++;
    if (seen !== expected) begin
      errors++;
      if (reports < MAX_REPORTS) begin
        $error("cycle %0d %s: got %h, expected %h", t, name, seen, expected);
        reports++;
      end
    end
  endfunction

  // latency from the lone sample of the probe
  int probe_in;
  int probe_data;
  int probe_env;

  initial begin
    int cycles;
    int seed;

    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    rng = new(seed);

    build();
    place_commits();
    expect_all();
    cycles = tl_data.size();
    probe_in = -1;
    probe_data = -1;
    probe_env = -1;
    for (int t = 0; t < cycles; t++) begin
      if (probe_in < 0 && tl_rst_n[t] && tl_valid[t] && tl_data[t] != 0) probe_in = t;
    end

    rst_n = 1'b0;
    s_valid = 1'b0;
    s_data = '0;
    s_commit = 1'b0;
    s_commit_notice = 1'b0;
    s_bnd = 1'b0;

    for (int t = 0; t < cycles; t++) begin
      cfr_settings s;
      @(negedge clk);
      s = settings_list[tl_set[t]];

      // outputs of this cycle
      if (t > 0) begin
        check(t, "data", m_data, exp_data[t]);
        check(t, "env", 32'(m_env), 32'(exp_env[t]));
        check(t, "clip hit", 32'(m_clip_hit), 32'(exp_hit[t]));
        check(t, "overflow", 32'(m_ovf), {30'd0, exp_ovf2[t], exp_ovf1[t]});
        check(t, "cancel 1", m_cancel[31:0], exp_cancel[0][t]);
        check(t, "cancel 2", m_cancel[63:32], exp_cancel[1][t]);
        if (probe_data < 0 && t > probe_in && m_data != 0) probe_data = t - probe_in;
        if (probe_env < 0 && t > probe_in && m_env != 0) probe_env = t - probe_in;
      end

      // inputs of this cycle
      rst_n = tl_rst_n[t];
      s_valid = tl_valid[t];
      s_data = tl_data[t];
      s_commit = tl_commit[t];
      s_commit_notice = tl_notice[t];
      s_bnd = tl_bnd[t];
      s_cfr_en = s.cfr_en;
      s_thr1 = 16'(s.thr[0]);
      s_thr2 = 16'(s.thr[1]);
      s_win1 = 2'(s.win[0]);
      s_win2 = 2'(s.win[1]);
      s_clip_level = 16'(s.clip);
      s_pulse1 = s.pulse_bits(0);
      s_pulse2 = s.pulse_bits(1);
    end

    if (probe_data != LAT_DATA || probe_env != LAT_ENV) begin
      $error("latency: data %0d, envelope %0d, expected %0d and %0d", probe_data, probe_env,
             LAT_DATA, LAT_ENV);
      errors++;
    end

    // every directed case has to happen at least once
    for (int stage = 0; stage < 2; stage++) begin
      if (total_ovf[stage] == 0 || total_blackout[stage] == 0 || total_claims[stage] == 0) begin
        $error("stage %0d saw %0d claims, %0d overflows, %0d blacked out peaks", stage + 1,
               total_claims[stage], total_ovf[stage], total_blackout[stage]);
        errors++;
      end
    end
    if (total_hits == 0 || total_full_scale == 0 || total_full_reduce[0] == 0 ||
        total_full_reduce[1] == 0) begin
      $error("clip hits %0d, saturated scales %0d, saturated reductions %0d and %0d", total_hits,
             total_full_scale, total_full_reduce[0], total_full_reduce[1]);
      errors++;
    end

    for (int stage = 0; stage < 2; stage++) begin
      if (total_complex_claims[stage] == 0 || total_real_claims[stage] == 0 ||
          total_full_complex[stage] == 0 || total_busy_slots[stage] == 0) begin
        $error(
            "stage %0d saw %0d complex and %0d real claims, %0d samples under 8 complex pulses, %0d slots with energy",
            stage + 1, total_complex_claims[stage], total_real_claims[stage],
            total_full_complex[stage], total_busy_slots[stage]);
        errors++;
      end
    end
    if (total_sat_complex[0] + total_sat_complex[1] == 0) begin
      $error("no saturated output under a complex pulse");
      errors++;
    end

    $display("cycles %0d, checks %0d, commits %0d, latency %0d and %0d", cycles, checks,
             commit_b.size(), probe_data, probe_env);
    for (int stage = 0; stage < 2; stage++) begin
      $display("stage %0d: peaks %0d, claims %0d, overflows %0d, blacked out %0d", stage + 1,
               total_peaks[stage], total_claims[stage], total_ovf[stage], total_blackout[stage]);
    end
    $display("clip hits %0d, saturated scales %0d, saturated reductions %0d and %0d", total_hits,
             total_full_scale, total_full_reduce[0], total_full_reduce[1]);
    for (int stage = 0; stage < 2; stage++) begin
      $display(
          "stage %0d: complex claims %0d, real claims %0d, full complex %0d, saturated complex %0d, slots %0d, with energy %0d",
          stage + 1, total_complex_claims[stage], total_real_claims[stage],
          total_full_complex[stage], total_sat_complex[stage], total_slots[stage],
          total_busy_slots[stage]);
    end
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $error("FAIL: %0d mismatches", errors);
    end
    $finish;
  end

endmodule
