`include "gd_defs.vh"

module tb_gd_cfr_shape;

  localparam int TAPS = `GD_PULSE_STORED;
  localparam int CARRIERS = `GD_NUM_CARRIERS;
  localparam int TAG_W = `GD_SHAPE_TAG_W;
  // cycles from the start to the done, one less than the longest hold
  localparam int RUN_CYCLES = `GD_SHAPE_CYCLES - 1;
  localparam int RANDOM_RUNS = 12;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  // dut
  logic                      rst_n;
  logic                      s_enable;
  logic                      s_start;
  logic [         TAG_W-1:0] s_tag;
  logic [ `GD_CARRIER_W-1:0] m_rd_carrier;
  logic [               5:0] m_rd_tap;
  logic                      s_rd_enable;
  logic                      s_rd_proto;
  logic [`GD_CAR_FREQ_W-1:0] s_rd_freq;
  logic [              31:0] s_rd_weight;
  logic [              15:0] s_rd_pulse1;
  logic [              15:0] s_rd_pulse2;
  logic                      m_tap_valid;
  logic                      m_tap_stage;
  logic [               5:0] m_tap_index;
  logic [              31:0] m_tap_data;
  logic [         TAG_W-1:0] m_tap_tag;
  logic                      m_done;
  logic [         TAG_W-1:0] m_done_tag;

  gd_cfr_shape u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_enable    (s_enable),
      .s_start     (s_start),
      .s_tag       (s_tag),
      .m_rd_carrier(m_rd_carrier),
      .m_rd_tap    (m_rd_tap),
      .s_rd_enable (s_rd_enable),
      .s_rd_proto  (s_rd_proto),
      .s_rd_freq   (s_rd_freq),
      .s_rd_weight (s_rd_weight),
      .s_rd_pulse1 (s_rd_pulse1),
      .s_rd_pulse2 (s_rd_pulse2),
      .m_tap_valid (m_tap_valid),
      .m_tap_stage (m_tap_stage),
      .m_tap_index (m_tap_index),
      .m_tap_data  (m_tap_data),
      .m_tap_tag   (m_tap_tag),
      .m_done      (m_done),
      .m_done_tag  (m_done_tag)
  );

  // settings, as the register file holds them
  logic             car_enable  [CARRIERS];
  logic             car_proto   [CARRIERS];
  logic [     23:0] car_freq    [CARRIERS];
  logic [     31:0] car_weight  [CARRIERS];
  logic [     15:0] pulse1      [    TAPS];
  logic [     15:0] pulse2      [    TAPS];

  // reference taps of the current settings, {imaginary, real}
  logic [     31:0] expected    [       2] [TAPS];
  int               qtable      [     257];

  int               cycle;
  int               errors;
  int               start_cycle;
  logic [TAG_W-1:0] run_tag;
  bit               written     [       2] [TAPS];
  int               writes;
  int               dones;
  bit               done_seen;

  // register file answer, one cycle after the index
  always @(posedge clk) begin
    s_rd_enable <= car_enable[m_rd_carrier];
    s_rd_proto  <= car_proto[m_rd_carrier];
    s_rd_freq   <= car_freq[m_rd_carrier];
    s_rd_weight <= car_weight[m_rd_carrier];
    s_rd_pulse1 <= (m_rd_tap < TAPS) ? pulse1[m_rd_tap] : 16'hxxxx;
    s_rd_pulse2 <= (m_rd_tap < TAPS) ? pulse2[m_rd_tap] : 16'hxxxx;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // reference model, written from the pulse synthesis arithmetic
  function automatic longint sine(int n);
    int q = (n >> 8) & 3;
    int r = n & 255;
    case (q)
      0: return qtable[r];
      1: return qtable[256-r];
      2: return -qtable[r];
      default: return -qtable[256-r];
    endcase
  endfunction

  function automatic longint cosine(int n);
    return sine((n + 256) % 1024);
  endfunction

  function automatic logic [15:0] sat16(longint value);
    if (value > 32767) return 16'h7fff;
    if (value < -32768) return 16'h8000;
    return 16'(value);
  endfunction

  function automatic logic [31:0] model_tap(int stage, int tap);
    longint acc_re = 0;
    longint acc_im = 0;
    for (int k = 0; k < CARRIERS; k++) begin
      longint phase;
      int index;
      longint weight;
      longint proto;
      longint scaled;
      if (!car_enable[k]) continue;
      phase  = (longint'(car_freq[k]) * tap) % (64'sd1 << 24);
      index  = int'(((phase + 8192) >> 14) % 1024);
      weight = stage ? longint'(car_weight[k][31:16]) : longint'(car_weight[k][15:0]);
      proto  = car_proto[k] ? longint'($signed(pulse2[tap])) : longint'($signed(pulse1[tap]));
      scaled = (weight * proto) >>> 15;
      acc_re += scaled * cosine(index);
      acc_im += scaled * sine(index);
    end
    return {sat16((acc_im + 16384) >>> 15), sat16((acc_re + 16384) >>> 15)};
  endfunction

  function automatic void update_model();
    for (int stage = 0; stage < 2; stage++) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        expected[stage][tap] = model_tap(stage, tap);
      end
    end
  endfunction

  // reset state, until the first start
  // reset_age counts clock edges from the first one in reset, and is -1 once a start is taken
  logic rst_n_q;
  int   reset_age;

  always @(posedge clk) begin
    rst_n_q <= rst_n;
    if (!rst_n && rst_n_q !== 1'b0) begin
      reset_age <= 1;
    end else if (rst_n && s_start) begin
      reset_age <= -1;
    end else if (reset_age > 0) begin
      reset_age <= reset_age + 1;
    end
  end

  always @(negedge clk) begin
    if (rst_n && reset_age > 0) begin
      if (m_tap_valid !== 1'b0 || m_done !== 1'b0 || m_tap_tag !== '0 || m_done_tag !== '0 ||
          m_rd_carrier !== '0 || m_rd_tap !== '0) begin
        $error("reset state: valid %b done %b tags %h %h read %h %h in cycle %0d", m_tap_valid,
               m_done, m_tap_tag, m_done_tag, m_rd_carrier, m_rd_tap, cycle);
        errors++;
      end
      if (reset_age >= 8 && (m_tap_stage !== 1'b0 || m_tap_index !== '0)) begin
        $error("reset state: stage %b index %h in cycle %0d", m_tap_stage, m_tap_index, cycle);
        errors++;
      end
    end
  end

  // monitor, in the middle of each cycle
  always @(negedge clk) begin
    if (rst_n && m_tap_valid) begin
      if (m_tap_tag !== run_tag) begin
        // a write already on its way when the start arrived is the only one allowed
        if (cycle != start_cycle) begin
          $error("tap write with tag %0d in cycle %0d, run tag %0d", m_tap_tag, cycle, run_tag);
          errors++;
        end
      end else if (m_tap_index >= TAPS) begin
        $error("tap index %0d out of range", m_tap_index);
        errors++;
      end else begin
        if (written[m_tap_stage][m_tap_index]) begin
          $error("stage %0d tap %0d written twice", m_tap_stage + 1, m_tap_index);
          errors++;
        end
        written[m_tap_stage][m_tap_index] = 1'b1;
        writes++;
        if (m_tap_data !== expected[m_tap_stage][m_tap_index]) begin
          $error("stage %0d tap %0d: %h, expected %h", m_tap_stage + 1, m_tap_index, m_tap_data,
                 expected[m_tap_stage][m_tap_index]);
          errors++;
        end
      end
    end
    if (rst_n && m_done) begin
      if (m_done_tag !== run_tag && cycle == start_cycle) begin
        // the run that the start abandons ends in the same cycle
      end else if (m_done_tag !== run_tag) begin
        $error("done with tag %0d, run tag %0d", m_done_tag, run_tag);
        errors++;
      end else begin
        dones++;
        done_seen = 1'b1;
        if (cycle != start_cycle + RUN_CYCLES) begin
          $error("done in cycle %0d, %0d after the start, expected %0d", cycle,
                 cycle - start_cycle, RUN_CYCLES);
          errors++;
        end
        if (writes != 2 * TAPS) begin
          $error("done after %0d tap writes", writes);
          errors++;
        end
      end
    end
  end

  // a start in the current cycle with the settings already in place
  task automatic start_run();
    update_model();
    run_tag = run_tag + 1'b1;
    s_tag = run_tag;
    s_start = 1'b1;
    start_cycle = cycle;
    for (int stage = 0; stage < 2; stage++) begin
      for (int tap = 0; tap < TAPS; tap++) written[stage][tap] = 1'b0;
    end
    writes = 0;
    done_seen = 1'b0;
    @(negedge clk);
    s_start = 1'b0;
  endtask

  task automatic finish_run(string name);
    int limit = RUN_CYCLES + 20;
    while (!done_seen && limit > 0) begin
      @(negedge clk);
      limit--;
    end
    if (!done_seen) begin
      $error("%s: no done", name);
      errors++;
    end
    repeat (12) @(negedge clk);
  endtask

  task automatic clear_settings();
    for (int k = 0; k < CARRIERS; k++) begin
      car_enable[k] = 1'b0;
      car_proto[k]  = 1'b0;
      car_freq[k]   = 24'd0;
      car_weight[k] = 32'h80008000;
    end
  endtask

  task automatic random_pulses();
    for (int tap = 0; tap < TAPS; tap++) begin
      pulse1[tap] = 16'($urandom);
      pulse2[tap] = 16'($urandom);
    end
  endtask

  task automatic random_carriers();
    for (int k = 0; k < CARRIERS; k++) begin
      car_enable[k] = 1'($urandom);
      car_proto[k]  = 1'($urandom);
      car_freq[k]   = 24'($urandom);
      car_weight[k] = $urandom;
    end
  endtask

  task automatic run(string name);
    start_run();
    finish_run(name);
  endtask

  function automatic void check_identity(int stage);
    for (int tap = 0; tap < TAPS; tap++) begin
      logic [15:0] want = stage ? pulse2[tap] : pulse1[tap];
      if (expected[stage][tap] !== {16'd0, want}) begin
        $error("identity: model gives %h for stage %0d tap %0d, pulse %h", expected[stage][tap],
               stage + 1, tap, want);
        errors++;
      end
    end
  endfunction

  initial begin
    for (int i = 0; i <= 256; i++) begin
      qtable[i] = int'($floor(32768.0 * $sin(2.0 * 3.14159265358979323846 * i / 1024.0) + 0.5));
    end
    cycle = 0;
    errors = 0;
    dones = 0;
    run_tag = '0;
    start_cycle = -10;
    rst_n = 1'b0;
    s_enable = 1'b0;
    s_start = 1'b0;
    s_tag = '0;
    clear_settings();
    random_pulses();
    update_model();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    s_enable = 1'b1;

    // no carrier enabled
    run("no carrier");

    // one carrier at offset 0, weight 1.0, each prototype
    car_enable[1] = 1'b1;
    run("identity stage 1");
    check_identity(0);
    car_proto[1] = 1'b1;
    run("identity stage 2");
    check_identity(1);

    // extreme offsets and weights
    clear_settings();
    car_enable = '{1'b1, 1'b1, 1'b1, 1'b1};
    car_proto  = '{1'b0, 1'b1, 1'b0, 1'b1};
    car_freq   = '{24'h800000, 24'h7fffff, 24'hffffff, 24'h000001};
    car_weight = '{32'h0000ffff, 32'h80000000, 32'hffff8000, 32'h00008000};
    run("extreme offsets");
    car_freq   = '{24'hfc0000, 24'h040000, 24'hffe000, 24'h002000};
    car_weight = '{32'hffffffff, 32'h00000000, 32'h80008000, 32'hffff0001};
    run("negative offsets");

    // exact rounding ties, w * Q[128] is an odd multiple of 2^14
    clear_settings();
    car_enable[0] = 1'b1;
    car_freq[0]   = 24'd128 << 14;
    for (int tap = 0; tap < TAPS; tap++) begin
      pulse1[tap] = (tap % 2) ? 16'd8192 : -16'sd8192;
      pulse2[tap] = -16'sd8192;
    end
    run("rounding ties");
    car_enable = '{1'b1, 1'b1, 1'b1, 1'b1};
    car_freq   = '{24'd128 << 14, 24'd384 << 14, 24'd640 << 14, 24'd896 << 14};
    car_proto  = '{1'b0, 1'b1, 1'b0, 1'b1};
    run("rounding ties, four carriers");

    // saturation, every carrier in phase at full weight
    for (int tap = 0; tap < TAPS; tap++) begin
      pulse1[tap] = (tap % 2) ? 16'h8000 : 16'h7fff;
      pulse2[tap] = 16'h7fff;
    end
    car_freq   = '{24'd0, 24'd0, 24'd0, 24'd0};
    car_weight = '{32'hffffffff, 32'hffffffff, 32'hffffffff, 32'hffffffff};
    run("saturation");

    // four carriers on random settings
    random_pulses();
    for (int i = 0; i < RANDOM_RUNS; i++) begin
      random_carriers();
      car_enable = '{1'b1, 1'b1, 1'b1, 1'b1};
      if (i % 3 == 0) random_pulses();
      run("random");
    end

    // restart in mid-run with new settings, at several depths
    for (int i = 0; i < 6; i++) begin
      random_carriers();
      start_run();
      repeat (3 + $urandom_range(0, RUN_CYCLES + 2)) @(negedge clk);
      random_carriers();
      random_pulses();
      start_run();
      finish_run("restart");
    end

    // cleared enable abandons the run
    random_carriers();
    start_run();
    repeat (100) @(negedge clk);
    s_enable = 1'b0;
    @(negedge clk);
    run_tag = run_tag + 1'b1;
    repeat (RUN_CYCLES + 20) @(negedge clk);
    if (done_seen) begin
      $error("done after the enable was cleared");
      errors++;
    end
    s_enable = 1'b1;
    run("after enable");

    // reset in mid-run
    random_carriers();
    start_run();
    repeat (50) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (RUN_CYCLES + 20) @(negedge clk);
    if (done_seen) begin
      $error("done after a reset");
      errors++;
    end
    run("after reset");

    if (errors == 0 && dones == 0) begin
      $error("no run completed");
      errors++;
    end
    $display("%0d runs completed", dones);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
