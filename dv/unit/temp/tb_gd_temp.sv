module tb_gd_temp;

  localparam int NUM_CHAINS = 4;
  localparam int NUM_OBS = 2;
  localparam int NUM_COEF = 40;
  localparam int POINTS = 8;
  localparam int WAIT_LIMIT = 300;
  localparam int STEP_LIMIT = 530;

  localparam int STEP_NONE = 0;
  localparam int STEP_BUILT = 1;
  localparam int STEP_BOUND = 2;
  localparam int STEP_STALE = 3;
  localparam int STEP_DROPPED = 4;

  localparam logic [11:0] TEMP_NONE = 12'h800;

  typedef logic [63:0] coef_set_t[NUM_COEF];

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  logic                     s_temp_valid;
  logic [              5:0] s_temp_chain;
  logic [             11:0] s_temp_value;
  logic [             11:0] s_temp_base;
  logic [              3:0] s_temp_step;
  logic [             11:0] s_temp_hyst;
  logic [   NUM_CHAINS-1:0] s_ch_temp_en;
  logic [   NUM_CHAINS-1:0] s_ch_adapt_en;
  logic [   NUM_CHAINS-1:0] s_ch_env_changed;
  logic [ 8*NUM_CHAINS-1:0] s_ch_gen;
  logic [   NUM_CHAINS-1:0] s_ch_active_valid;
  logic [   NUM_CHAINS-1:0] s_ch_judged;
  logic [   NUM_CHAINS-1:0] s_ch_rb_pending;
  logic [   NUM_CHAINS-1:0] s_ch_blocked;
  logic [   NUM_CHAINS-1:0] s_ch_rollback;
  logic [      NUM_OBS-1:0] s_cap_start;
  logic [    6*NUM_OBS-1:0] s_cap_chain;
  logic                     s_save_valid;
  logic [              5:0] s_save_chain;
  logic [              2:0] s_save_point;
  logic                     m_save_busy;
  logic                     s_clear_valid;
  logic [              5:0] s_clear_chain;
  logic [   NUM_CHAINS-1:0] s_xfer;
  logic                     s_tld_valid;
  logic                     s_tld_ready;
  logic [              5:0] s_tld_chain;
  logic [              2:0] s_tld_point;
  logic [             63:0] s_tld_coef;
  logic                     s_tld_last;
  logic                     s_tex_valid;
  logic                     s_tex_ready;
  logic [              5:0] s_tex_chain;
  logic [              2:0] s_tex_point;
  logic                     m_tex_valid;
  logic [             63:0] m_tex_coef;
  logic                     m_tex_last;
  logic                     m_tex_point_valid;
  logic [32*NUM_CHAINS-1:0] m_ch_temp;
  logic [32*NUM_CHAINS-1:0] m_ch_tstat;
  logic                     m_hold_event;
  logic [   NUM_CHAINS-1:0] m_step_block;
  logic                     m_step_valid;
  logic                     m_step_ready;
  logic [              5:0] m_step_chain;
  logic [              7:0] m_step_gen;
  logic [   NUM_CHAINS-1:0] m_elig;
  logic                     s_go;
  logic [              5:0] s_go_chain;
  logic                     s_end;
  logic [              5:0] s_end_chain;
  logic [              2:0] s_end_result;
  logic                     m_done;
  logic                     m_fail;
  logic                     m_none;
  logic [             11:0] m_step_temp;
  logic [             31:0] s_bound;
  logic                     m_store_req;
  logic                     s_store_grant;
  logic                     m_store_rd_en;
  logic                     m_store_wr_en;
  logic [              5:0] m_store_col;
  logic [             63:0] m_store_wdata;
  logic [             63:0] s_store_rdata;
  logic                     m_crd_hold;
  logic                     m_save_rd_req;
  logic [              5:0] m_save_rd_chain;
  logic                     s_save_rd_valid;
  logic [             63:0] s_save_rd_coef;
  logic                     s_save_rd_last;
  logic [12*NUM_CHAINS-1:0] s_set_temp;
  logic [   NUM_CHAINS-1:0] s_lg_step;
  logic [12*NUM_CHAINS-1:0] s_lg_temp;
  logic [   NUM_CHAINS-1:0] s_ch_busy;
  logic [   NUM_CHAINS-1:0] s_ch_ready;
  logic [12*NUM_CHAINS-1:0] m_temp;
  logic [12*NUM_CHAINS-1:0] m_cap_temp;

  gd_temp #(
      .NUM_CHAINS(NUM_CHAINS),
      .NUM_OBS   (NUM_OBS)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_temp_valid     (s_temp_valid),
      .s_temp_chain     (s_temp_chain),
      .s_temp_value     (s_temp_value),
      .s_temp_base      (s_temp_base),
      .s_temp_step      (s_temp_step),
      .s_temp_hyst      (s_temp_hyst),
      .s_ch_temp_en     (s_ch_temp_en),
      .s_ch_adapt_en    (s_ch_adapt_en),
      .s_ch_env_changed (s_ch_env_changed),
      .s_ch_gen         (s_ch_gen),
      .s_ch_active_valid(s_ch_active_valid),
      .s_ch_judged      (s_ch_judged),
      .s_ch_rb_pending  (s_ch_rb_pending),
      .s_ch_blocked     (s_ch_blocked),
      .s_ch_rollback    (s_ch_rollback),
      .s_cap_start      (s_cap_start),
      .s_cap_chain      (s_cap_chain),
      .s_save_valid     (s_save_valid),
      .s_save_chain     (s_save_chain),
      .s_save_point     (s_save_point),
      .m_save_busy      (m_save_busy),
      .s_clear_valid    (s_clear_valid),
      .s_clear_chain    (s_clear_chain),
      .s_xfer           (s_xfer),
      .s_tld_valid      (s_tld_valid),
      .s_tld_ready      (s_tld_ready),
      .s_tld_chain      (s_tld_chain),
      .s_tld_point      (s_tld_point),
      .s_tld_coef       (s_tld_coef),
      .s_tld_last       (s_tld_last),
      .s_tex_valid      (s_tex_valid),
      .s_tex_ready      (s_tex_ready),
      .s_tex_chain      (s_tex_chain),
      .s_tex_point      (s_tex_point),
      .m_tex_valid      (m_tex_valid),
      .m_tex_coef       (m_tex_coef),
      .m_tex_last       (m_tex_last),
      .m_tex_point_valid(m_tex_point_valid),
      .m_ch_temp        (m_ch_temp),
      .m_ch_tstat       (m_ch_tstat),
      .m_hold_event     (m_hold_event),
      .m_step_block     (m_step_block),
      .m_step_valid     (m_step_valid),
      .m_step_ready     (m_step_ready),
      .m_step_chain     (m_step_chain),
      .m_step_gen       (m_step_gen),
      .m_elig           (m_elig),
      .s_go             (s_go),
      .s_go_chain       (s_go_chain),
      .s_end            (s_end),
      .s_end_chain      (s_end_chain),
      .s_end_result     (s_end_result),
      .m_done           (m_done),
      .m_fail           (m_fail),
      .m_none           (m_none),
      .m_step_temp      (m_step_temp),
      .s_bound          (s_bound),
      .m_store_req      (m_store_req),
      .s_store_grant    (s_store_grant),
      .m_store_rd_en    (m_store_rd_en),
      .m_store_wr_en    (m_store_wr_en),
      .m_store_col      (m_store_col),
      .m_store_wdata    (m_store_wdata),
      .s_store_rdata    (s_store_rdata),
      .m_crd_hold       (m_crd_hold),
      .m_save_rd_req    (m_save_rd_req),
      .m_save_rd_chain  (m_save_rd_chain),
      .s_save_rd_valid  (s_save_rd_valid),
      .s_save_rd_coef   (s_save_rd_coef),
      .s_save_rd_last   (s_save_rd_last),
      .s_set_temp       (s_set_temp),
      .s_lg_step        (s_lg_step),
      .s_lg_temp        (s_lg_temp),
      .s_ch_busy        (s_ch_busy),
      .s_ch_ready       (s_ch_ready),
      .m_temp           (m_temp),
      .m_cap_temp       (m_cap_temp)
  );

  int errors = 0;
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // reference arithmetic, written from the interpolation rules
  int        grid_base;
  int        grid_step;

  coef_set_t table_model [NUM_CHAINS] [POINTS];
  bit        valid_model [NUM_CHAINS] [POINTS];
  coef_set_t active_model[NUM_CHAINS];

  function automatic longint lane(logic [63:0] word, int q);
    return q ? longint'(signed'(word[63:32])) : longint'(signed'(word[31:0]));
  endfunction

  function automatic longint sat32(longint value);
    if (value > 64'sd2147483647) return 64'sd2147483647;
    if (value < -64'sd2147483648) return -64'sd2147483648;
    return value;
  endfunction

  function automatic int grid_point(int k);
    return grid_base + (k << grid_step);
  endfunction

  function automatic int recip(int n);
    int table_r[8] = '{0, 65536, 32768, 21845, 16384, 13107, 10923, 9362};
    return table_r[n];
  endfunction

  // c(T) of one lane of one coefficient; found is clear when no point is valid
  function automatic longint table_value(int chain, int temp, bit valid[POINTS], int column, int q,
                                         output bit found);
    int lo = -1;
    int hi = -1;
    longint p_lo, p_hi;
    found = 1'b0;
    for (int k = 0; k < POINTS; k++) begin
      if (valid[k] && grid_point(k) <= temp) lo = k;
    end
    for (int k = POINTS - 1; k >= 0; k--) begin
      if (valid[k] && grid_point(k) >= temp) hi = k;
    end
    if (lo < 0 && hi < 0) return 0;
    found = 1'b1;
    if (lo < 0) return lane(table_model[chain][hi][column], q);
    if (hi < 0 || lo == hi) return lane(table_model[chain][lo][column], q);
    begin
      int n = hi - lo;
      longint d = temp - grid_point(lo);
      longint f = (d * recip(n)) >>> grid_step;
      if (f > 65536) f = 65536;
      p_lo = lane(table_model[chain][lo][column], q);
      p_hi = lane(table_model[chain][hi][column], q);
      return sat32(p_lo + ((f * (p_hi - p_lo) + 32768) >>> 16));
    end
  endfunction

  // the new set of a step, with its bound check
  function automatic bit step_set(int chain, int temp, int tset, bit absolute, bit valid[POINTS],
                                  longint bound, output coef_set_t result, output bit fail);
    bit found;
    fail = 1'b0;
    for (int column = 0; column < NUM_COEF; column++) begin
      longint value[2];
      for (int q = 0; q < 2; q++) begin
        longint now = table_value(chain, temp, valid, column, q, found);
        if (!found) return 1'b0;
        if (absolute) begin
          value[q] = now;
        end else begin
          longint then = table_value(chain, tset, valid, column, q, found);
          value[q] = sat32(lane(active_model[chain][column], q) + now - then);
        end
        if (value[q] > bound || -value[q] > bound) fail = 1'b1;
      end
      result[column] = {value[1][31:0], value[0][31:0]};
    end
    return 1'b1;
  endfunction

  function automatic coef_set_t random_set(int mode);
    coef_set_t set;
    foreach (set[c]) begin
      case (mode)
        0:
        set[c] = {
          32'($signed($urandom_range(0, 1 << 26)) - (1 << 25)),
          32'($signed($urandom_range(0, 1 << 26)) - (1 << 25))
        };
        1: set[c] = {$urandom, $urandom};
        default: begin
          logic [31:0] pick[4] = '{32'h80000000, 32'h7fffffff, 32'h00000001, 32'hffffffff};
          set[c] = {pick[$urandom_range(0, 3)], pick[$urandom_range(0, 3)]};
        end
      endcase
    end
    return set;
  endfunction

  // temperatures
  int temp_model[NUM_CHAINS];
  int tset_model[NUM_CHAINS];

  function automatic logic [11:0] temp_word(int temp);
    return (temp == -100000) ? TEMP_NONE : 12'(temp);
  endfunction

  always_comb begin
    for (int c = 0; c < NUM_CHAINS; c++) begin
      s_set_temp[12*c+:12] = temp_word(tset_model[c]);
    end
  end

  // the builder's side of a step
  int        step_starts;
  int        step_cycles_max = 0;
  int        step_cycles_min = 1000000;
  int        go_cycle;
  int        go_gaps;
  int        load_gaps = 0;
  int        compute_max = 0;
  int        step_checks;
  bit        go_hold;
  int        go_delay;
  int        handed_chain;
  bit        handed;
  bit        expect_valid;
  bit        expect_fail;
  bit        expect_none;
  coef_set_t expected_set;
  coef_set_t written_set;
  int        written_count;
  int        go_temp;
  int        last_result               [NUM_CHAINS];
  bit        grant_enable;

  assign s_store_grant = m_store_req && grant_enable;

  always @(posedge clk) begin
    if (m_store_rd_en) s_store_rdata <= active_model[handed_chain][m_store_col];
    if (m_store_wr_en) begin
      written_set[m_store_col] = m_store_wdata;
      written_count++;
    end
  end

  task automatic send_end(int chain, int result);
    @(negedge clk);
    s_end        = 1'b1;
    s_end_chain  = 6'(chain);
    s_end_result = 3'(result);
    @(negedge clk);
    s_end = 1'b0;
    last_result[chain] = result;
  endtask

  task automatic serve_step();
    int chain = handed_chain;
    bit valid[POINTS];
    bit absolute;
    repeat (go_delay) @(negedge clk);
    while (go_hold) @(negedge clk);
    if (!m_elig[chain]) begin
      send_end(chain, STEP_DROPPED);
      handed = 1'b0;
      return;
    end

    // reference at the start, from the points and values the step will read
    foreach (valid[k]) valid[k] = valid_model[chain][k];
    absolute = !s_ch_active_valid[chain] || tset_model[chain] == -100000;
    go_temp = temp_model[chain];
    expect_valid = step_set(
        chain,
        temp_model[chain],
        tset_model[chain],
        absolute,
        valid,
        longint'(s_bound),
        expected_set,
        expect_fail
    );
    expect_none = !expect_valid;
    written_count = 0;
    s_go = 1'b1;
    s_go_chain = 6'(chain);
    @(negedge clk);
    s_go = 1'b0;
    step_starts++;
    go_cycle = cycle;
    go_gaps  = load_gaps;

    while (!m_done) @(negedge clk);
    if (cycle - go_cycle > step_cycles_max) step_cycles_max = cycle - go_cycle;
    if (cycle - go_cycle < step_cycles_min) step_cycles_min = cycle - go_cycle;

    // from the start to the last word written, without the gaps of a load
    begin
      int compute = cycle - go_cycle - (load_gaps - go_gaps);
      if (compute > compute_max) compute_max = compute;
      if (compute > STEP_LIMIT) begin
        $error("step of chain %0d: compute phase of %0d cycles", chain, compute);
        errors++;
      end
    end
    step_checks++;
    if (m_none != expect_none) begin
      $error("step of chain %0d: no-point flag %0d, expected %0d", chain, m_none, expect_none);
      errors++;
    end
    if (!expect_none) begin
      if (m_fail != expect_fail) begin
        $error("step of chain %0d at T %0d: bound flag %0d, expected %0d", chain, go_temp, m_fail,
               expect_fail);
        errors++;
      end
      if (written_count != NUM_COEF) begin
        $error("step of chain %0d: %0d words written", chain, written_count);
        errors++;
      end
      for (int c = 0; c < NUM_COEF; c++) begin
        if (written_set[c] !== expected_set[c]) begin
          $error("step of chain %0d at T %0d T_set %0d: coefficient %0d %h, expected %h", chain,
                 go_temp, tset_model[chain], c, written_set[c], expected_set[c]);
          errors++;
        end
      end
      if (m_step_temp !== temp_word(go_temp)) begin
        $error("step temperature %h, expected %h", m_step_temp, temp_word(go_temp));
        errors++;
      end
    end

    if (m_none) begin
      send_end(chain, STEP_DROPPED);
    end else if (m_fail) begin
      send_end(chain, STEP_BOUND);
    end else begin
      s_ch_ready[chain] = 1'b1;
      send_end(chain, STEP_BUILT);
      repeat (4) @(negedge clk);

      // the boundary swaps the step's set in
      active_model[chain] = written_set;
      tset_model[chain] = go_temp;
      s_ch_active_valid[chain] = 1'b1;
      s_ch_ready[chain] = 1'b0;
      s_ch_gen[8*chain+:8] = s_ch_gen[8*chain+:8] + 8'd1;
    end
    handed = 1'b0;
  endtask

  always @(posedge clk) begin
    if (rst_n && m_step_valid && m_step_ready) begin
      if (handed) begin
        $error("second step handed over while one is running");
        errors++;
      end
      if (s_ch_adapt_en[m_step_chain]) begin
        $error("step handed over for an adapting chain");
        errors++;
      end
      handed       = 1'b1;
      handed_chain = m_step_chain;
      fork
        serve_step();
      join_none
    end
  end

  // the active-set copy of a save, a few cycles after the request
  int save_rd_delay = 3;

  always @(posedge clk) begin
    if (rst_n && m_save_rd_req) begin
      fork
        begin
          automatic int chain = m_save_rd_chain;
          repeat (save_rd_delay) @(negedge clk);
          for (int c = 0; c < NUM_COEF; c++) begin
            s_save_rd_valid = 1'b1;
            s_save_rd_coef  = active_model[chain][c];
            s_save_rd_last  = c == NUM_COEF - 1;
            @(negedge clk);
          end
          s_save_rd_valid = 1'b0;
          s_save_rd_last  = 1'b0;
        end
      join_none
    end
  end

  // table port grants, seen from the ports one cycle late
  localparam int KIND_LOAD = 0;
  localparam int KIND_SAVE = 1;
  localparam int KIND_EXPORT = 2;
  localparam int KIND_STEP = 3;

  int request_since[4] = '{default: -1};
  int request_gaps[4] = '{default: 0};
  int port_wait_max[4] = '{default: 0};
  int last_kind = KIND_STEP;
  logic tld_ready_seen = 1'b0;
  logic tex_ready_seen = 1'b0;
  logic store_req_seen = 1'b0;

  function automatic bit port_waiting(int kind, int at);
    return request_since[kind] >= 0 && request_since[kind] <= at;
  endfunction

  function automatic void port_grant(int kind, int at);
    for (int offset = 1; offset < 4; offset++) begin
      int passed = (last_kind + offset) % 4;
      if (passed == kind) break;
      if (port_waiting(passed, at)) begin
        $error("table port: kind %0d granted in cycle %0d while kind %0d waited", kind, at, passed);
        errors++;
      end
    end
    if (!port_waiting(kind, at)) begin
      $error("table port: kind %0d granted in cycle %0d with no request", kind, at);
      errors++;
    end else begin
      int waited = at - request_since[kind] - (load_gaps - request_gaps[kind]);
      if (waited > port_wait_max[kind]) port_wait_max[kind] = waited;
      if (waited > WAIT_LIMIT) begin
        $error("table port: kind %0d waited %0d cycles", kind, waited);
        errors++;
      end
    end
    request_since[kind] = -1;
    last_kind = kind;
  endfunction

  // the gaps of a load are not counted in a wait, because the DMA hands a load over without gaps
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      bit gap;
      gap = s_tld_ready && !s_tld_valid;

      if (s_tld_ready && !tld_ready_seen) port_grant(KIND_LOAD, cycle - 1);
      if (m_save_rd_req) port_grant(KIND_SAVE, cycle - 1);
      if (tex_ready_seen) port_grant(KIND_EXPORT, cycle - 1);
      if (m_store_req && !store_req_seen) port_grant(KIND_STEP, cycle - 1);

      if (s_tld_valid && !s_tld_ready && request_since[KIND_LOAD] < 0) begin
        request_since[KIND_LOAD] = cycle;
        request_gaps[KIND_LOAD]  = load_gaps;
      end
      if (s_save_valid && !m_save_busy) begin
        request_since[KIND_SAVE] = cycle + 1;
        request_gaps[KIND_SAVE]  = load_gaps + gap;
      end
      if (s_tex_valid && !tex_ready_seen && request_since[KIND_EXPORT] < 0) begin
        request_since[KIND_EXPORT] = cycle;
        request_gaps[KIND_EXPORT]  = load_gaps;
      end
      if (s_go) begin
        request_since[KIND_STEP] = cycle + 1;
        request_gaps[KIND_STEP]  = load_gaps + gap;
      end
      load_gaps += gap;
    end
    tld_ready_seen <= s_tld_ready;
    tex_ready_seen <= s_tex_ready;
    store_req_seen <= m_store_req;
  end

  // stimulus
  task automatic reading(int chain, int temp);
    @(negedge clk);
    s_temp_valid = 1'b1;
    s_temp_chain = 6'(chain);
    s_temp_value = 12'(temp);
    @(negedge clk);
    s_temp_valid = 1'b0;
    if (chain < NUM_CHAINS && temp_word(temp) != TEMP_NONE) temp_model[chain] = temp;
  endtask

  task automatic set_grid(int base, int step);
    @(negedge clk);
    s_temp_base = 12'(base);
    s_temp_step = 4'(step);
    grid_base   = base;
    grid_step   = step;
    @(negedge clk);
    foreach (valid_model[c, k]) valid_model[c][k] = 1'b0;
  endtask

  task automatic clear_chain(int chain);
    @(negedge clk);
    s_ch_env_changed[chain] = 1'b1;
    @(negedge clk);
    s_ch_env_changed[chain] = 1'b0;
    foreach (valid_model[chain][k]) valid_model[chain][k] = 1'b0;
  endtask

  task automatic load_point(int chain, int point, coef_set_t set, int gap_pct = 0);
    @(negedge clk);
    for (int c = 0; c < NUM_COEF; c++) begin
      s_tld_valid = 1'b1;
      s_tld_chain = 6'(chain);
      s_tld_point = 3'(point);
      s_tld_coef  = set[c];
      s_tld_last  = c == NUM_COEF - 1;
      #1;
      while (!s_tld_ready) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      while ($urandom_range(
          0, 99
      ) < gap_pct) begin
        s_tld_valid = 1'b0;
        @(negedge clk);
      end
    end
    s_tld_valid = 1'b0;
    s_tld_last = 1'b0;
    table_model[chain][point] = set;
    valid_model[chain][point] = 1'b1;
  endtask

  task automatic wait_idle(int limit = 4000);
    int waited = 0;
    while ((handed || m_step_valid) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= limit) begin
      $error("step did not finish");
      errors++;
    end
  endtask

  // one step of chain from the given table to T, checked against the reference
  task automatic run_step(string label, int chain, bit points[POINTS], int temp, int tset,
                          bit active_valid, int set_mode = 0, bit clear_hold = 1'b1,
                          int xfer_cycles = 0);
    int checks = step_checks;
    clear_chain(chain);
    for (int k = 0; k < POINTS; k++) begin
      if (points[k]) load_point(chain, k, random_set(set_mode));
    end
    active_model[chain] = random_set(set_mode);
    tset_model[chain] = tset;
    s_ch_active_valid[chain] = active_valid;
    reading(chain, temp);
    s_ch_temp_en[chain] = 1'b1;

    // a load of the chain in transfer holds the due step back
    if (xfer_cycles > 0) begin
      repeat (xfer_cycles) begin
        @(negedge clk);
        if (handed || m_step_valid) begin
          $error("%s: step handed over while a load of the chain is in transfer", label);
          errors++;
        end
      end
      if (!m_ch_tstat[32*chain]) begin
        $error("%s: chain not due behind the load", label);
        errors++;
      end
      s_xfer = '0;
    end
    repeat (4) @(negedge clk);
    wait_idle();
    s_ch_temp_en[chain] = 1'b0;
    repeat (2) @(negedge clk);
    if (step_checks == checks) begin
      $error("%s: no step ran", label);
      errors++;
    end

    // a coefficient of -2^31 is above every bound, so a random set can hold the chain
    if (clear_hold && m_ch_tstat[32*chain+3]) begin
      @(negedge clk);
      s_clear_valid = 1'b1;
      s_clear_chain = 6'(chain);
      @(negedge clk);
      s_clear_valid = 1'b0;
    end
  endtask

  function automatic void points_of(int mask, output bit points[POINTS]);
    for (int k = 0; k < POINTS; k++) points[k] = mask[k];
  endfunction

  task automatic test_reset_values();
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (m_ch_temp[32*c+:32] !== 32'h00800800 || m_ch_tstat[32*c+:32] !== 32'd0) begin
        $error("chain %0d after reset: CH_TEMP %h CH_TSTAT %h", c, m_ch_temp[32*c+:32],
               m_ch_tstat[32*c+:32]);
        errors++;
      end
    end
  endtask

  task automatic test_readings();
    reading(1, 12'h123);
    #1;
    if (m_ch_temp[32+:12] !== 12'h123) begin
      $error("reading not in CH_TEMP.T: %h", m_ch_temp[32+:12]);
      errors++;
    end
    reading(1, 12'h800);
    reading(5, 12'h456);
    #1;
    if (m_ch_temp[32+:12] !== 12'h123) begin
      $error("reading 0x800 or of a chain above the last replaced T: %h", m_ch_temp[32+:12]);
      errors++;
    end

    // temperature at a capture start
    @(negedge clk);
    s_cap_start = 2'b10;
    s_cap_chain = {6'd1, 6'd0};
    @(negedge clk);
    s_cap_start = 2'b00;
    if (m_cap_temp[12+:12] !== 12'h123 || m_cap_temp[0+:12] !== TEMP_NONE) begin
      $error("capture temperature %h %h", m_cap_temp[12+:12], m_cap_temp[0+:12]);
      errors++;
    end
  endtask

  // one capture start of chain in cycle 0 on input obs, with a reading of read_chain in cycle
  // offset; the top registers the start, so gd_temp takes it in cycle 1
  task automatic capture_case(int chain, int obs, int read_chain, int offset, int value);
    logic [11:0] previous = m_temp[12*chain+:12];
    logic [11:0] expected;
    logic [11:0] after;
    expected = (read_chain == chain && offset < 0 && temp_word(value) != TEMP_NONE) ?
        temp_word(value) : previous;
    for (int k = -3; k <= 2; k++) begin
      @(negedge clk);
      s_temp_valid = k == offset;
      s_temp_chain = 6'(read_chain);
      s_temp_value = temp_word(value);
      s_cap_start = '0;
      s_cap_start[obs] = k == 1;
      s_cap_chain = {NUM_OBS{6'(chain)}};
    end
    @(negedge clk);
    s_temp_valid = 1'b0;
    s_cap_start  = '0;
    if (temp_word(value) != TEMP_NONE) temp_model[read_chain] = value;
    after = m_cap_temp[12*chain+:12];
    if (after !== expected) begin
      $error("capture of chain %0d with a reading of chain %0d in cycle %0d: T %h, expected %h",
             chain, read_chain, offset, after, expected);
      errors++;
    end
  endtask

  task automatic test_capture_around();
    int value = 12'h200;

    // chain 0 has no temperature yet, so its first reading in the start cycle leaves none
    capture_case(0, 0, 0, 0, 12'h0a0);
    capture_case(0, 1, 0, -1, 12'h0b0);

    for (int offset = -2; offset <= 2; offset++) begin
      for (int obs = 0; obs < NUM_OBS; obs++) begin
        capture_case(2, obs, 2, offset, value);
        value += 12'h010;
        capture_case(2, obs, 3, offset, value);
        value += 12'h010;
        capture_case(2, obs, 2, offset, -100000);
      end
    end
  endtask

  // the edges of the grid and of the arithmetic
  task automatic test_arithmetic();
    bit points[POINTS];
    int chain = 2;

    set_grid(-200, 4);
    points_of(8'b0010_0100, points);
    run_step("below the first valid point", chain, points, grid_point(2) - 3, -100000, 1'b0);
    run_step("above the last valid point", chain, points, grid_point(5) + 10, -100000, 1'b0);
    run_step("on a valid point", chain, points, grid_point(5), -100000, 1'b0);
    points_of(8'b0100_0010, points);
    run_step("on an invalid point between valid ones", chain, points, grid_point(3), -100000, 1'b0);
    points_of(8'b0001_0000, points);
    run_step("one valid point, below", chain, points, grid_point(0), -100000, 1'b0);
    run_step("one valid point, above", chain, points, grid_point(7) + 5, -100000, 1'b0);

    // grid steps 0 and 8
    set_grid(10, 0);
    points_of(8'b1000_0001, points);
    run_step("TEMP_STEP 0", chain, points, 13, -100000, 1'b0, 1);
    set_grid(-2048, 8);
    run_step("TEMP_STEP 8", chain, points, -2048 + 1000, -100000, 1'b0, 1);

    // distances 1 to 7, at d = 1 and at the largest d, where f is largest
    for (int n = 1; n <= 7; n++) begin
      int step = (n % 2) ? 8 : 3;
      set_grid(-1900, step);
      points_of((1 << n) | 1, points);
      run_step($sformatf("distance %0d, d 1", n), chain, points, grid_point(0) + 1, -100000, 1'b0,
               1);
      run_step($sformatf("distance %0d, largest d", n), chain, points, grid_point(n) - 1, -100000,
               1'b0, 1);
    end

    // delta steps, with extremes that saturate
    set_grid(0, 5);
    points_of(8'b0001_0001, points);
    run_step("delta step", chain, points, 70, 20, 1'b1);
    run_step("delta step saturated", chain, points, 100, 3, 1'b1, 2);
    run_step("delta step, full range", chain, points, 127, 1, 1'b1, 1);
    run_step("absolute when the active set carries none", chain, points, 64, -100000, 1'b1);
    run_step("absolute when the active bank is invalid", chain, points, 65, 7, 1'b0);
  endtask

  // a load in transfer for the chain holds its step back, and a load of another chain does not
  task automatic test_xfer_block();
    bit points[POINTS];
    set_grid(-400, 5);
    points_of(8'h24, points);
    s_xfer = NUM_CHAINS'(1 << 3);
    run_step("step beside a load of another chain", 1, points, -300, -100000, 1'b1);
    s_xfer = NUM_CHAINS'((1 << 1) | (1 << 3));
    run_step("step behind a load of its own chain", 1, points, -250, -100000, 1'b1, 0, 1'b1, 300);
  endtask

  task automatic test_random_steps();
    bit points[POINTS];
    for (int n = 0; n < 12; n++) begin
      int step = $urandom_range(0, 8);
      int base = $urandom_range(0, 1000) - 1500;
      int mask = $urandom_range(1, 255);
      int chain = $urandom_range(0, NUM_CHAINS - 1);
      int low = base - 40;
      int high = base + (7 << step) + 40;
      int temp = $urandom_range(0, high - low) + low;
      int tset = $urandom_range(0, high - low) + low;
      set_grid(base, step);
      points_of(mask, points);
      if (tset - temp < 16 && temp - tset < 16) tset = (temp > 0) ? temp - 20 : temp + 20;
      run_step($sformatf("random step %0d", n), chain, points, temp, ($urandom_range(0, 3
               ) == 0) ? -100000 : tset, $urandom_range(0, 3) != 0, $urandom_range(0, 2));
    end
  endtask

  // a failed bound check holds the chain, and the hold ends when T moves or on TEMP_CLEAR
  task automatic test_bound_and_hold();
    bit points[POINTS];
    int chain = 1;
    bit event_seen = 1'b0;
    set_grid(0, 4);
    points_of(8'b0000_0011, points);
    s_bound = 32'h00100000;
    last_result[chain] = STEP_NONE;
    fork
      run_step("bound failure", chain, points, 8, -100000, 1'b0, 1, 1'b0);
      begin
        while (last_result[chain] != STEP_BOUND) begin
          @(posedge clk);
          if (m_hold_event) event_seen = 1'b1;
        end
        repeat (3) begin
          @(posedge clk);
          if (m_hold_event) event_seen = 1'b1;
        end
      end
    join
    s_bound = 32'h7fffffff;
    #1;
    if (m_ch_tstat[32*chain+:32] !== {12'd0, 12'd8, 3'(STEP_BOUND), 5'b11000} || !event_seen) begin
      $error("after the bound failure CH_TSTAT %h, hold event %0d", m_ch_tstat[32*chain+:32],
             event_seen);
      errors++;
    end

    // held: no step, even with T moved by less than TEMP_HYST
    s_ch_temp_en[chain] = 1'b1;
    reading(chain, 8 + 15);
    repeat (20) @(negedge clk);
    if (handed || m_ch_tstat[32*chain+3] !== 1'b1) begin
      $error("held chain stepped");
      errors++;
    end
    s_ch_temp_en[chain] = 1'b0;
    reading(chain, 8 + 16);
    repeat (2) @(negedge clk);
    if (m_ch_tstat[32*chain+3+:2] !== 2'b10) begin
      $error("hold not ended by TEMP_HYST: %b", m_ch_tstat[32*chain+3+:2]);
      errors++;
    end
    @(negedge clk);
    s_clear_valid = 1'b1;
    s_clear_chain = 6'(chain);
    @(negedge clk);
    s_clear_valid = 1'b0;
    @(negedge clk);
    if (m_ch_tstat[32*chain+3+:2] !== 2'b00) begin
      $error("TEMP_CLEAR left HELD set");
      errors++;
    end

    // a rollback that removes a set built by a step
    event_seen = 1'b0;
    @(negedge clk);
    s_lg_step[chain] = 1'b1;
    s_lg_temp[12*chain+:12] = 12'd30;
    s_ch_rollback[chain] = 1'b1;
    @(negedge clk);
    s_ch_rollback[chain] = 1'b0;
    event_seen = m_hold_event;
    @(negedge clk);
    if (m_ch_tstat[32*chain+3+:17] !== {12'd30, 3'(STEP_BOUND), 2'b11} || !event_seen) begin
      $error("rollback of a step's set: CH_TSTAT %h", m_ch_tstat[32*chain+:32]);
      errors++;
    end
    s_lg_step[chain] = 1'b0;
    @(negedge clk);
    s_clear_valid = 1'b1;
    s_clear_chain = 6'(chain);
    @(negedge clk);
    s_clear_valid = 1'b0;
  endtask

  // table export of one point, compared with the model
  task automatic export_point(int chain, int point, string label);
    int words = 0;
    @(negedge clk);
    s_tex_valid = 1'b1;
    s_tex_chain = 6'(chain);
    s_tex_point = 3'(point);
    #1;
    while (!s_tex_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    s_tex_valid = 1'b0;
    while (words < NUM_COEF) begin
      @(posedge clk);
      #1;
      if (m_tex_valid) begin
        if (m_tex_coef !== table_model[chain][point][words]) begin
          $error("%s: word %0d %h, expected %h", label, words, m_tex_coef,
                 table_model[chain][point][words]);
          errors++;
        end
        if (m_tex_last && m_tex_point_valid !== valid_model[chain][point]) begin
          $error("%s: point valid %0d, expected %0d", label, m_tex_point_valid,
                 valid_model[chain][point]);
          errors++;
        end
        words++;
      end
    end
  endtask

  task automatic test_save_and_export();
    int chain = 3;
    set_grid(100, 2);
    load_point(chain, 6, random_set(1), 30);
    export_point(chain, 6, "export of a loaded point");
    active_model[chain] = random_set(1);
    @(negedge clk);
    s_save_valid = 1'b1;
    s_save_chain = 6'(chain);
    s_save_point = 3'd2;
    @(negedge clk);
    s_save_valid = 1'b0;
    while (m_save_busy) @(negedge clk);
    table_model[chain][2] = active_model[chain];
    valid_model[chain][2] = 1'b1;
    if (m_ch_temp[32*chain+24+:8] !== 8'b0100_0100) begin
      $error("point valid bits after a save %b", m_ch_temp[32*chain+24+:8]);
      errors++;
    end
    export_point(chain, 2, "export of a saved point");

    // a clear within a load leaves the point invalid
    fork
      load_point(chain, 4, random_set(0), 20);
      begin
        while (!s_tld_ready) @(negedge clk);
        repeat (10) @(negedge clk);
        s_ch_env_changed[chain] = 1'b1;
        @(negedge clk);
        s_ch_env_changed[chain] = 1'b0;
      end
    join
    @(negedge clk);
    foreach (valid_model[chain][k]) valid_model[chain][k] = 1'b0;
    if (m_ch_temp[32*chain+24+:8] !== 8'd0) begin
      $error("point written across a clear is valid: %b", m_ch_temp[32*chain+24+:8]);
      errors++;
    end
  endtask

  // all four kinds waiting at once are served in the cyclic order, each within the bound
  int start_load, start_save, start_export, start_step;
  logic load_ready_reg = 1'b0;
  logic store_req_reg = 1'b0;
  bit   first_load_done;

  always @(posedge clk) begin
    if (rst_n && s_tld_ready && !load_ready_reg) start_load = cycle;
    if (rst_n && m_save_rd_req) start_save = cycle;
    if (rst_n && s_tex_ready) start_export = cycle;
    if (rst_n && m_store_req && !store_req_reg) start_step = cycle;
    load_ready_reg <= s_tld_ready;
    store_req_reg  <= m_store_req;
  end

  task automatic test_arbitration();
    bit points[POINTS];
    int chain = 0;
    int waiting_from;
    set_grid(0, 3);
    points_of(8'b0000_0110, points);
    clear_chain(chain);
    for (int k = 0; k < POINTS; k++) if (points[k]) load_point(chain, k, random_set(0));
    clear_chain(3);
    active_model[chain] = random_set(0);
    active_model[3] = random_set(0);
    tset_model[chain] = -100000;
    s_ch_active_valid[chain] = 1'b1;
    reading(chain, 12);

    // a table load holds the port while the others queue behind it
    go_hold = 1'b1;
    s_ch_temp_en[chain] = 1'b1;
    first_load_done = 1'b0;
    fork
      begin
        load_point(3, 0, random_set(0), 95);
        first_load_done = 1'b1;
      end
      begin
        repeat (5) @(negedge clk);
        go_hold = 1'b0;
        s_save_valid = 1'b1;
        s_save_chain = 6'd3;
        s_save_point = 3'd1;
        @(negedge clk);
        s_save_valid = 1'b0;

        // the export can be granted in the gaps after the load's last word
        fork
          begin
            s_tex_valid = 1'b1;
            s_tex_chain = 6'(chain);
            s_tex_point = 3'd1;
            #1;
            while (!s_tex_ready) begin
              @(negedge clk);
              #1;
            end
            @(negedge clk);
            s_tex_valid = 1'b0;
          end
          begin
            while (!first_load_done) @(negedge clk);
            waiting_from = cycle;
            load_point(3, 5, random_set(0));
          end
        join
      end
    join
    wait_idle();
    s_ch_temp_en[chain] = 1'b0;
    table_model[3][1]   = active_model[3];
    valid_model[3][1]   = 1'b1;
    if (!(start_save < start_export && start_export < start_step && start_step < start_load)) begin
      $error("order save %0d, export %0d, step %0d, load %0d", start_save, start_export,
             start_step, start_load);
      errors++;
    end
    if (start_load - waiting_from > WAIT_LIMIT) begin
      $error("table load waited %0d cycles", start_load - waiting_from);
      errors++;
    end
    $display("waits behind the port: save %0d, export %0d, step %0d, load %0d cycles",
             start_save - waiting_from, start_export - waiting_from, start_step - waiting_from,
             start_load - waiting_from);
  endtask

  // every kind kept waiting at once, with the longest save read of the builder
  task automatic test_port_worst();
    bit points[POINTS];
    int chain = 0;
    int other = 3;
    int temps[2] = '{4, 40};
    bit running = 1'b1;
    set_grid(0, 3);
    points_of(8'b0000_0110, points);
    clear_chain(chain);
    for (int k = 0; k < POINTS; k++) if (points[k]) load_point(chain, k, random_set(0));
    clear_chain(other);
    load_point(other, 6, random_set(0));
    active_model[chain] = random_set(0);
    active_model[other] = random_set(0);
    tset_model[chain] = -100000;
    s_ch_active_valid[chain] = 1'b1;

    // an active-set read of the solver that has just started delays the first word of a save to
    // 46 cycles after its request
    save_rd_delay = 46;
    fork
      while (running) begin
        repeat ($urandom_range(0, 12)) @(negedge clk);
        load_point(other, 5, random_set(0));
      end
      while (running) begin
        @(negedge clk);
        if (!m_save_busy) begin
          s_save_valid = 1'b1;
          s_save_chain = 6'(other);
          s_save_point = 3'd1;
          @(negedge clk);
          s_save_valid = 1'b0;
        end
      end
      while (running) begin
        repeat ($urandom_range(0, 12)) @(negedge clk);
        export_point(other, 6, "export beside the other kinds");
      end
      begin
        for (int round = 0; round < 30; round++) begin
          int checks = step_checks;
          int waited = 0;
          go_delay = $urandom_range(1, 60);
          go_hold  = round % 2 == 0;
          reading(chain, temps[round%2]);
          s_ch_temp_en[chain] = 1'b1;

          // every other step starts just after a load is granted, its longest wait
          if (go_hold) begin
            wait (handed);
            @(posedge s_tld_ready);
            go_hold = 1'b0;
          end
          while ((step_checks == checks || handed) && waited < 4000) begin
            @(negedge clk);
            waited++;
          end
          if (waited >= 4000) begin
            $error("round %0d of the port worst case: no step", round);
            errors++;
          end
        end
        s_ch_temp_en[chain] = 1'b0;
        running = 1'b0;
      end
    join
    save_rd_delay = 3;
    go_delay = 2;
    while (m_save_busy) @(negedge clk);
    table_model[other][1] = active_model[other];
    valid_model[other][1] = 1'b1;
  endtask

  initial begin
    rst_n = 1'b0;
    s_temp_valid = 1'b0;
    s_temp_chain = '0;
    s_temp_value = '0;
    s_temp_base = 12'hec0;
    s_temp_step = 4'd7;
    s_temp_hyst = 12'd16;
    s_ch_temp_en = '0;
    s_ch_adapt_en = '0;
    s_ch_env_changed = '0;
    s_ch_gen = '0;
    s_ch_active_valid = '0;
    s_ch_judged = '0;
    s_ch_rb_pending = '0;
    s_ch_blocked = '0;
    s_ch_rollback = '0;
    s_cap_start = '0;
    s_cap_chain = '0;
    s_save_valid = 1'b0;
    s_save_chain = '0;
    s_save_point = '0;
    s_clear_valid = 1'b0;
    s_clear_chain = '0;
    s_xfer = '0;
    s_tld_valid = 1'b0;
    s_tld_chain = '0;
    s_tld_point = '0;
    s_tld_coef = '0;
    s_tld_last = 1'b0;
    s_tex_valid = 1'b0;
    s_tex_chain = '0;
    s_tex_point = '0;
    m_step_ready = 1'b1;
    s_go = 1'b0;
    s_go_chain = '0;
    s_end = 1'b0;
    s_end_chain = '0;
    s_end_result = '0;
    s_bound = 32'h7fffffff;
    s_save_rd_valid = 1'b0;
    s_save_rd_coef = '0;
    s_save_rd_last = 1'b0;
    s_lg_step = '0;
    s_lg_temp = '0;
    s_ch_busy = '0;
    s_ch_ready = '0;
    grant_enable = 1'b1;
    go_hold = 1'b0;
    go_delay = 2;
    handed = 1'b0;
    step_starts = 0;
    step_checks = 0;
    grid_base = -320;
    grid_step = 7;
    foreach (temp_model[c]) temp_model[c] = -100000;
    foreach (tset_model[c]) tset_model[c] = -100000;
    foreach (valid_model[c, k]) valid_model[c][k] = 1'b0;
    foreach (last_result[c]) last_result[c] = STEP_NONE;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    $display("%0d: reset values", cycle);
    test_reset_values();
    $display("%0d: readings", cycle);
    test_readings();
    $display("%0d: readings around a capture start", cycle);
    test_capture_around();
    $display("%0d: arithmetic at the edges", cycle);
    test_arithmetic();
    $display("%0d: random steps", cycle);
    test_random_steps();
    $display("%0d: bound check and hold", cycle);
    test_bound_and_hold();
    $display("%0d: save and export", cycle);
    test_save_and_export();
    $display("%0d: port arbitration", cycle);
    test_arbitration();
    $display("%0d: port worst case", cycle);
    test_port_worst();
    $display("%0d: loads in transfer", cycle);
    test_xfer_block();

    repeat (20) @(negedge clk);
    $display("%0d steps checked, %0d to %0d cycles from start to the set written", step_checks,
             step_cycles_min, step_cycles_max);
    $display("longest waits on the port: load %0d, save %0d, export %0d, step %0d cycles",
             port_wait_max[KIND_LOAD], port_wait_max[KIND_SAVE], port_wait_max[KIND_EXPORT],
             port_wait_max[KIND_STEP]);
    $display("longest compute phase without the gaps of a table load: %0d cycles", compute_max);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #20_000_000;
    $error("watchdog");
    $finish;
  end

endmodule
