module tb_gd_lutb;

  localparam int NUM_CHAINS = 4;
  localparam int NUM_COEF = 40;
  localparam int NUM_BRANCH = 16;
  localparam int NUM_ENTRIES = 64;
  localparam int BUILD_BUDGET = 2048;

  localparam int SHADOW_EMPTY = 0;
  localparam int SHADOW_BUILDING = 1;
  localparam int SHADOW_READY = 2;

  localparam int KIND_UPDATE = 0;
  localparam int KIND_INIT = 1;
  localparam int KIND_IMAGE = 2;
  localparam int KIND_STEP = 3;

  localparam int STEP_BUILT = 1;
  localparam int STEP_BOUND = 2;
  localparam int STEP_STALE = 3;
  localparam int STEP_DROPPED = 4;
  localparam int STEP_ABORTED = 5;
  localparam logic [11:0] TEMP_NONE = 12'h800;

  typedef logic [63:0] coef_set_t[NUM_COEF];

  logic                     clk = 1'b0;
  logic                     rst_n;

  logic                     s_upd_valid;
  logic                     s_upd_ready;
  logic [              5:0] s_upd_chain;
  logic [             63:0] s_upd_coef;
  logic                     s_upd_last;
  logic [              2:0] s_upd_count;
  logic                     s_img_valid;
  logic                     s_img_ready;
  logic [              5:0] s_img_chain;
  logic [             63:0] s_img_coef;
  logic                     s_img_last;
  logic                     s_init_valid;
  logic                     s_init_ready;
  logic [              5:0] s_init_chain;
  logic                     s_crd_req;
  logic [              5:0] s_crd_chain;
  logic                     m_crd_valid;
  logic [             63:0] m_crd_coef;
  logic                     m_crd_last;
  logic [              2:0] m_crd_count;
  logic [ 6*NUM_CHAINS-1:0] s_roles;
  logic [   NUM_CHAINS-1:0] s_swap;
  logic                     m_bld_start;
  logic [              5:0] m_bld_chain;
  logic [              7:0] m_bld_gen;
  logic                     m_bld_check;
  logic                     s_bld_started;
  logic                     s_bld_refused;
  logic                     s_bld_stale;
  logic [   NUM_CHAINS-1:0] s_bld_abort;
  logic                     m_wr_en;
  logic [              3:0] m_wr_branch;
  logic [              5:0] m_wr_entry;
  logic [             63:0] m_wr_data;
  logic                     m_bld_done;
  logic                     m_job_valid;
  logic [              5:0] m_job_chain;
  logic [              1:0] m_job_kind;
  logic                     m_job_ok;
  logic [              7:0] s_upd_gen;
  logic                     s_step_valid;
  logic                     s_step_ready;
  logic [              5:0] s_step_chain;
  logic [              7:0] s_step_gen;
  logic [   NUM_CHAINS-1:0] s_step_elig;
  logic                     m_step_go;
  logic [              5:0] m_step_go_chain;
  logic                     s_step_done;
  logic                     s_step_fail;
  logic                     s_step_none;
  logic [             11:0] s_step_temp;
  logic                     m_step_end;
  logic [              5:0] m_step_end_chain;
  logic [              2:0] m_step_result;
  logic                     s_sst_req;
  logic                     m_sst_grant;
  logic                     s_sst_rd_en;
  logic                     s_sst_wr_en;
  logic [              5:0] s_sst_col;
  logic [             63:0] s_sst_wdata;
  logic [             63:0] m_sst_rdata;
  logic                     s_crd_hold;
  logic                     s_save_req;
  logic [              5:0] s_save_chain;
  logic                     m_save_valid;
  logic [             63:0] m_save_coef;
  logic                     m_save_last;
  logic [ 8*NUM_CHAINS-1:0] s_ch_gen;
  logic [   NUM_CHAINS-1:0] s_ch_rb_pending;
  logic [   NUM_CHAINS-1:0] s_ch_active_valid;
  logic [   NUM_CHAINS-1:0] s_ch_rollback;
  logic [   NUM_CHAINS-1:0] s_ch_env_changed;
  logic [12*NUM_CHAINS-1:0] s_ch_temp;
  logic [12*NUM_CHAINS-1:0] s_cap_temp;
  logic [12*NUM_CHAINS-1:0] m_set_temp;
  logic [   NUM_CHAINS-1:0] m_lg_step;
  logic [12*NUM_CHAINS-1:0] m_lg_temp;
  logic [   NUM_CHAINS-1:0] m_ch_busy;
  logic [   NUM_CHAINS-1:0] m_ch_ready;
  logic                     m_stale_valid;
  logic [              5:0] m_stale_chain;

  always #5 clk = ~clk;

  gd_lutb #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_upd_valid      (s_upd_valid),
      .s_upd_ready      (s_upd_ready),
      .s_upd_chain      (s_upd_chain),
      .s_upd_coef       (s_upd_coef),
      .s_upd_last       (s_upd_last),
      .s_upd_count      (s_upd_count),
      .s_upd_gen        (s_upd_gen),
      .s_step_valid     (s_step_valid),
      .s_step_ready     (s_step_ready),
      .s_step_chain     (s_step_chain),
      .s_step_gen       (s_step_gen),
      .s_step_elig      (s_step_elig),
      .m_step_go        (m_step_go),
      .m_step_go_chain  (m_step_go_chain),
      .s_step_done      (s_step_done),
      .s_step_fail      (s_step_fail),
      .s_step_none      (s_step_none),
      .s_step_temp      (s_step_temp),
      .m_step_end       (m_step_end),
      .m_step_end_chain (m_step_end_chain),
      .m_step_result    (m_step_result),
      .s_sst_req        (s_sst_req),
      .m_sst_grant      (m_sst_grant),
      .s_sst_rd_en      (s_sst_rd_en),
      .s_sst_wr_en      (s_sst_wr_en),
      .s_sst_col        (s_sst_col),
      .s_sst_wdata      (s_sst_wdata),
      .m_sst_rdata      (m_sst_rdata),
      .s_crd_hold       (s_crd_hold),
      .s_save_req       (s_save_req),
      .s_save_chain     (s_save_chain),
      .m_save_valid     (m_save_valid),
      .m_save_coef      (m_save_coef),
      .m_save_last      (m_save_last),
      .s_ch_gen         (s_ch_gen),
      .s_ch_rb_pending  (s_ch_rb_pending),
      .s_ch_active_valid(s_ch_active_valid),
      .s_ch_rollback    (s_ch_rollback),
      .s_ch_env_changed (s_ch_env_changed),
      .s_ch_temp        (s_ch_temp),
      .s_cap_temp       (s_cap_temp),
      .m_set_temp       (m_set_temp),
      .m_lg_step        (m_lg_step),
      .m_lg_temp        (m_lg_temp),
      .m_ch_busy        (m_ch_busy),
      .m_ch_ready       (m_ch_ready),
      .m_stale_valid    (m_stale_valid),
      .m_stale_chain    (m_stale_chain),
      .s_img_valid      (s_img_valid),
      .s_img_ready      (s_img_ready),
      .s_img_chain      (s_img_chain),
      .s_img_coef       (s_img_coef),
      .s_img_last       (s_img_last),
      .s_init_valid     (s_init_valid),
      .s_init_ready     (s_init_ready),
      .s_init_chain     (s_init_chain),
      .s_crd_req        (s_crd_req),
      .s_crd_chain      (s_crd_chain),
      .m_crd_valid      (m_crd_valid),
      .m_crd_coef       (m_crd_coef),
      .m_crd_last       (m_crd_last),
      .m_crd_count      (m_crd_count),
      .s_roles          (s_roles),
      .s_swap           (s_swap),
      .m_bld_start      (m_bld_start),
      .m_bld_chain      (m_bld_chain),
      .m_bld_gen        (m_bld_gen),
      .m_bld_check      (m_bld_check),
      .s_bld_started    (s_bld_started),
      .s_bld_refused    (s_bld_refused),
      .s_bld_stale      (s_bld_stale),
      .s_bld_abort      (s_bld_abort),
      .m_wr_en          (m_wr_en),
      .m_wr_branch      (m_wr_branch),
      .m_wr_entry       (m_wr_entry),
      .m_wr_data        (m_wr_data),
      .m_bld_done       (m_bld_done),
      .m_job_valid      (m_job_valid),
      .m_job_chain      (m_job_chain),
      .m_job_kind       (m_job_kind),
      .m_job_ok         (m_job_ok),
      .m_init_level     ()
  );

  int errors = 0;
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // basis columns and power table, typed in from the specification
  int col_branch[NUM_COEF];
  int col_order[NUM_COEF];
  longint power_ref[8][NUM_ENTRIES+1];

  function automatic void set_column(int column, int branch, int order);
    col_branch[column] = branch;
    col_order[column]  = order;
  endfunction

  function automatic void build_tables();
    int column = 0;
    for (int k = 1; k <= 7; k++) set_column(column++, 0, k);
    for (int q = 1; q <= 3; q++) for (int k = 1; k <= 5; k++) set_column(column++, 3 * q, k);
    for (int q = 0; q <= 3; q++) begin
      set_column(column++, 3 * q + 1, 3);
      set_column(column++, 3 * q + 1, 5);
    end
    for (int q = 0; q <= 3; q++) set_column(column++, 3 * q + 2, 3);
    set_column(column++, 12, 1);
    set_column(column++, 12, 3);
    set_column(column++, 13, 1);
    set_column(column++, 14, 1);
    set_column(column++, 14, 3);
    set_column(column++, 15, 1);
    if (column != NUM_COEF) $fatal(1, "basis table has %0d columns", column);

    for (int k = 1; k <= 7; k++) begin
      for (int j = 0; j <= NUM_ENTRIES; j++) begin
        real value;
        if (k == 1) value = 131072.0;
        else value = 131072.0 * ((j / 64.0) ** ((k - 1) / 2.0));
        power_ref[k][j] = longint'($floor(value + 0.5));
      end
    end
  endfunction

  function automatic logic [15:0] round_sat(longint acc);
    longint rounded = (acc + (longint'(1) << 26)) >>> 27;
    if (rounded > 32767) return 16'h7fff;
    if (rounded < -32768) return 16'h8000;
    return rounded[15:0];
  endfunction

  function automatic logic [63:0] ref_word(coef_set_t set, int branch, int entry);
    longint value_i = 0, value_q = 0, slope_i = 0, slope_q = 0;
    for (int c = 0; c < NUM_COEF; c++) begin
      if (col_branch[c] == branch) begin
        longint w_i = longint'(signed'(set[c][31:0]));
        longint w_q = longint'(signed'(set[c][63:32]));
        longint p = power_ref[col_order[c]][entry];
        longint d = power_ref[col_order[c]][entry+1] - p;
        value_i += w_i * p;
        value_q += w_q * p;
        slope_i += w_i * d;
        slope_q += w_q * d;
      end
    end
    return {round_sat(slope_q), round_sat(slope_i), round_sat(value_q), round_sat(value_i)};
  endfunction

  function automatic coef_set_t identity_set();
    coef_set_t set;
    foreach (set[c]) set[c] = 64'd0;
    set[0] = {32'd0, 32'h01000000};
    return set;
  endfunction

  // mode 0 near unity, 1 full range, 2 extremes
  function automatic coef_set_t random_set(int mode);
    coef_set_t set;
    foreach (set[c]) begin
      case (mode)
        0:
        set[c] = {
          32'($signed($urandom_range(0, 1 << 25)) - (1 << 24)),
          32'($signed($urandom_range(0, 1 << 25)) - (1 << 24))
        };
        1: set[c] = {$urandom, $urandom};
        default: begin
          logic [31:0] pick[4] = '{32'h80000000, 32'h7fffffff, 32'h00000000, 32'hffffffff};
          set[c] = {pick[$urandom_range(0, 3)], pick[$urandom_range(0, 3)]};
        end
      endcase
    end
    return set;
  endfunction

  // behavioural banks
  int          role_active       [NUM_CHAINS];
  int          role_shadow       [NUM_CHAINS];
  int          role_last         [NUM_CHAINS];
  int          shadow_state      [NUM_CHAINS];
  bit          refuse            [NUM_CHAINS];
  logic [63:0] lut               [NUM_CHAINS] [          3] [NUM_BRANCH][NUM_ENTRIES];
  int          build_writes;
  bit          build_written     [NUM_BRANCH] [NUM_ENTRIES];
  int          build_start_cycle;
  int          build_cycles;
  int          build_bank;
  int          answer_count;
  int          answer_chain;
  logic [ 7:0] answer_gen;
  bit          answer_check;
  int          stale_answers;
  bit          abort_in_build;
  int          bank_delay_pct;

  always_comb begin
    for (int c = 0; c < NUM_CHAINS; c++) begin
      s_roles[6*c+:6] = {2'(role_last[c]), 2'(role_shadow[c]), 2'(role_active[c])};
    end
  end

  always @(posedge clk) begin
    s_bld_started <= 1'b0;
    s_bld_refused <= 1'b0;
    s_bld_stale   <= 1'b0;
    if (rst_n) begin
      if (m_bld_start) begin
        if (answer_count != 0) begin
          $error("build start while another start waits");
          errors++;
        end
        answer_chain = m_bld_chain;
        answer_gen = m_bld_gen;
        answer_check = m_bld_check;
        answer_count = ($urandom_range(0, 99) < bank_delay_pct) ? 2 : 1;
        build_start_cycle = cycle;
      end else if (answer_count > 0) begin
        answer_count--;
        // the bank compares the job's generation with the chain's when it takes the start
        if (answer_count == 0) begin
          if (answer_check && answer_gen != s_ch_gen[8*answer_chain+:8]) begin
            s_bld_stale <= 1'b1;
            stale_answers++;
          end else if (refuse[answer_chain] || s_ch_rb_pending[answer_chain]) begin
            s_bld_refused <= 1'b1;
          end else begin
            s_bld_started <= 1'b1;
            shadow_state[answer_chain] = SHADOW_BUILDING;
            build_bank = role_shadow[answer_chain];
            build_writes = 0;
            abort_in_build = 1'b0;
            foreach (build_written[b, e]) build_written[b][e] = 1'b0;
          end
        end
      end

      if (m_wr_en) begin
        if (m_bld_chain >= NUM_CHAINS || shadow_state[m_bld_chain] != SHADOW_BUILDING ||
            s_bld_abort[m_bld_chain]) begin
          $error("write to chain %0d outside a build", m_bld_chain);
          errors++;
        end else begin
          if (build_written[m_wr_branch][m_wr_entry]) begin
            $error("branch %0d entry %0d written twice", m_wr_branch, m_wr_entry);
            errors++;
          end
          build_written[m_wr_branch][m_wr_entry] = 1'b1;
          lut[m_bld_chain][role_shadow[m_bld_chain]][m_wr_branch][m_wr_entry] = m_wr_data;
          build_writes++;
        end
      end

      if (m_bld_done) begin
        if (shadow_state[m_bld_chain] != SHADOW_BUILDING || s_bld_abort[m_bld_chain]) begin
          $error("done for chain %0d outside a build", m_bld_chain);
          errors++;
        end
        shadow_state[m_bld_chain] = SHADOW_READY;
        build_cycles = cycle - build_start_cycle;
      end

      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (s_bld_abort[c] && shadow_state[c] == SHADOW_BUILDING) begin
          shadow_state[c] = SHADOW_EMPTY;
          abort_in_build  = 1'b1;
        end
      end
    end
  end

  // role changes are made between clock edges
  task automatic swap_chain(int chain);
    int old_active = role_active[chain];
    @(negedge clk);
    if (shadow_state[chain] != SHADOW_READY) begin
      $error("swap of chain %0d without a ready shadow", chain);
      errors++;
    end
    role_active[chain]  = role_shadow[chain];
    role_shadow[chain]  = role_last[chain];
    role_last[chain]    = old_active;
    shadow_state[chain] = SHADOW_EMPTY;
  endtask

  task automatic set_roles(int chain, int active, int shadow, int last);
    @(negedge clk);
    role_active[chain]  = active;
    role_shadow[chain]  = shadow;
    role_last[chain]    = last;
    shadow_state[chain] = SHADOW_EMPTY;
  endtask

  task automatic abort_chain(int chain);
    @(negedge clk);
    s_bld_abort[chain] = 1'b1;
    @(negedge clk);
    s_bld_abort[chain] = 1'b0;
  endtask

  // job reports
  typedef struct {
    int chain;
    int kind;
    bit ok;
  } job_t;

  job_t job_log[$];

  // reports of results cancelled by an accepted rollback, kept apart from the reports of jobs
  job_t cancel_log[$];
  bit cancel_last;

  always @(posedge clk) begin
    cancel_last <= u_dut.cancel_take;
    if (rst_n && m_job_valid) begin
      if (cancel_last) begin
        cancel_log.push_back('{chain: m_job_chain, kind: m_job_kind, ok: m_job_ok});
      end else begin
        job_log.push_back('{chain: m_job_chain, kind: m_job_kind, ok: m_job_ok});
      end
    end
  end

  task automatic wait_jobs(int count, int limit = 20000);
    int waited = 0;
    while (job_log.size() < count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (job_log.size() < count) begin
      $error("timeout waiting for %0d job reports, have %0d", count, job_log.size());
      errors++;
    end
  endtask

  function automatic void expect_job(int chain, int kind, bit ok);
    job_t job;
    if (job_log.size() == 0) begin
      $error("no job report, expected chain %0d kind %0d", chain, kind);
      errors++;
      return;
    end
    job = job_log.pop_front();
    if (job.chain != chain || job.kind != kind || job.ok != ok) begin
      $error("job report chain %0d kind %0d ok %0d, expected chain %0d kind %0d ok %0d", job.chain,
             job.kind, job.ok, chain, kind, ok);
      errors++;
    end
  endfunction

  // active set reads
  logic [63:0] crd_beats     [$];
  int          crd_count_seen[$];
  int          crd_sets_done;

  always @(posedge clk) begin
    if (rst_n && m_crd_valid) begin
      crd_beats.push_back(m_crd_coef);
      crd_count_seen.push_back(m_crd_count);
      if (m_crd_last != (crd_beats.size() % NUM_COEF == 0)) begin
        $error("m_crd_last %0d at beat %0d", m_crd_last, crd_beats.size());
        errors++;
      end
      if (m_crd_last) crd_sets_done++;
    end
  end

  task automatic request_read(int chain);
    @(negedge clk);
    s_crd_req   = 1'b1;
    s_crd_chain = 6'(chain);
    @(negedge clk);
    s_crd_req = 1'b0;
  endtask

  task automatic check_read(coef_set_t set, int count, string label);
    int waited = 0;
    while (crd_sets_done == 0 && waited < 400) begin
      @(posedge clk);
      waited++;
    end
    if (crd_beats.size() < NUM_COEF) begin
      $error("%s: active set read returned %0d beats", label, crd_beats.size());
      errors++;
      return;
    end
    for (int c = 0; c < NUM_COEF; c++) begin
      logic [63:0] beat = crd_beats.pop_front();
      int seen = crd_count_seen.pop_front();
      if (beat !== set[c]) begin
        $error("%s: column %0d read %h, expected %h", label, c, beat, set[c]);
        errors++;
      end
      if (seen != count) begin
        $error("%s: column %0d update count %0d, expected %0d", label, c, seen, count);
        errors++;
      end
    end
    crd_sets_done--;
  endtask

  // job sources, driven between edges
  int upd_gap_pct = 0;
  int img_gap_pct = 0;
  int upd_beats_taken;
  int img_beats_taken;

  // update count that the solver sends with the next update
  int upd_count = 1;

  task automatic send_update(int chain, coef_set_t set);
    for (int c = 0; c < NUM_COEF; c++) begin
      @(negedge clk);
      while ($urandom_range(
          0, 99
      ) < upd_gap_pct) begin
        s_upd_valid = 1'b0;
        @(negedge clk);
      end
      s_upd_valid = 1'b1;
      s_upd_chain = 6'(chain);
      s_upd_count = 3'(upd_count);
      s_upd_coef  = set[c];
      s_upd_last  = c == NUM_COEF - 1;
      #1;
      while (!s_upd_ready) begin
        @(negedge clk);
        #1;
      end
      @(posedge clk);
      upd_beats_taken++;
    end
    @(negedge clk);
    s_upd_valid = 1'b0;
    s_upd_coef  = 'x;
    s_upd_last  = 1'b0;
  endtask

  task automatic send_image(int chain, coef_set_t set);
    for (int c = 0; c < NUM_COEF; c++) begin
      @(negedge clk);
      while ($urandom_range(
          0, 99
      ) < img_gap_pct) begin
        s_img_valid = 1'b0;
        @(negedge clk);
      end
      s_img_valid = 1'b1;
      s_img_chain = 6'(chain);
      s_img_coef  = set[c];
      s_img_last  = c == NUM_COEF - 1;
      #1;
      while (!s_img_ready) begin
        @(negedge clk);
        #1;
      end
      @(posedge clk);
      img_beats_taken++;
    end
    @(negedge clk);
    s_img_valid = 1'b0;
    s_img_coef  = 'x;
    s_img_last  = 1'b0;
  endtask

  task automatic send_init(int chain);
    @(negedge clk);
    s_init_valid = 1'b1;
    s_init_chain = 6'(chain);
    #1;
    while (!s_init_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    @(negedge clk);
    s_init_valid = 1'b0;
  endtask

  task automatic send_job(int kind, int chain, coef_set_t set);
    case (kind)
      KIND_UPDATE: send_update(chain, set);
      KIND_IMAGE: send_image(chain, set);
      default: send_init(chain);
    endcase
  endtask

  // expected store contents, per chain and physical bank
  coef_set_t store_model[NUM_CHAINS][3];
  bit        store_known[NUM_CHAINS][3];
  int        store_count[NUM_CHAINS][3];

  function automatic void note_built(int chain, int bank, coef_set_t set, int count);
    store_model[chain][bank] = set;
    store_known[chain][bank] = 1'b1;
    store_count[chain][bank] = count;
  endfunction

  // count of a built set: 0 for an init, 7 for an image, the solver's count for an update
  function automatic int built_count(int kind);
    case (kind)
      KIND_INIT: return 0;
      KIND_IMAGE: return 7;
      default: return upd_count;
    endcase
  endfunction

  // what the solver sends with an update computed from the active set of a chain
  function automatic int next_count(int chain);
    int active_count = store_count[chain][role_active[chain]];
    return (active_count >= 7) ? 7 : active_count + 1;
  endfunction

  function automatic void check_bank(int chain, int bank, coef_set_t set, string label);
    int mismatches = 0;
    if (build_writes != NUM_BRANCH * NUM_ENTRIES) begin
      $error("%s: %0d words written, expected %0d", label, build_writes, NUM_BRANCH * NUM_ENTRIES);
      errors++;
    end
    for (int b = 0; b < NUM_BRANCH; b++) begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        logic [63:0] expected = ref_word(set, b, e);
        if (lut[chain][bank][b][e] !== expected) begin
          if (mismatches < 8) begin
            $error("%s: chain %0d bank %0d branch %0d entry %0d word %h, expected %h", label,
                   chain, bank, b, e, lut[chain][bank][b][e], expected);
          end
          mismatches++;
        end
      end
    end
    errors += mismatches;
  endfunction

  // one complete job with its checks
  task automatic run_build(int kind, int chain, coef_set_t set, string label);
    int bank = role_shadow[chain];
    send_job(kind, chain, set);
    wait_jobs(1);
    expect_job(chain, kind, 1'b1);
    check_bank(chain, bank, set, label);
    if (build_cycles > BUILD_BUDGET) begin
      $error("%s: build took %0d cycles", label, build_cycles);
      errors++;
    end
    note_built(chain, bank, set, built_count(kind));
  endtask

  int max_build_cycles = 0;

  task automatic test_random_builds();
    for (int n = 0; n < 9; n++) begin
      int chain = $urandom_range(0, NUM_CHAINS - 1);
      int kind = (n % 2 == 0) ? KIND_UPDATE : KIND_IMAGE;
      coef_set_t set = random_set(n % 3);
      int active_after;
      upd_gap_pct = (n > 4) ? 30 : 0;
      img_gap_pct = (n > 4) ? 30 : 0;
      upd_count   = next_count(chain);
      run_build(kind, chain, set, $sformatf("random build %0d", n));
      if (build_cycles > max_build_cycles) max_build_cycles = build_cycles;
      swap_chain(chain);
      active_after = role_active[chain];
      request_read(chain);
      check_read(store_model[chain][active_after], store_count[chain][active_after], $sformatf(
                 "read after build %0d", n));
    end
    upd_gap_pct = 0;
    img_gap_pct = 0;
    $display("build cycles, start to done, at most %0d", max_build_cycles);
  endtask

  task automatic test_identity_init();
    coef_set_t identity = identity_set();
    coef_set_t set = random_set(0);
    run_build(KIND_INIT, 2, identity, "identity init");
    for (int b = 0; b < NUM_BRANCH; b++) begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        logic [63:0] expected = (b == 0) ? 64'h0000_0000_0000_4000 : 64'd0;
        if (lut[2][role_shadow[2]][b][e] !== expected) begin
          $error("identity: branch %0d entry %0d word %h", b, e, lut[2][role_shadow[2]][b][e]);
          errors++;
        end
      end
    end
    swap_chain(2);
    request_read(2);
    check_read(identity, 0, "read of the identity set");

    upd_count = next_count(2);
    run_build(KIND_UPDATE, 2, set, "update after init");
    swap_chain(2);
    request_read(2);
    check_read(set, 1, "read after the update");
  endtask

  task automatic test_set_travels();
    coef_set_t first = random_set(1);
    coef_set_t second = random_set(0);
    set_roles(1, 1, 0, 2);
    run_build(KIND_UPDATE, 1, first, "build into bank 0");
    set_roles(1, 2, 1, 0);
    run_build(KIND_IMAGE, 1, second, "build into bank 1");
    set_roles(1, 0, 2, 1);
    request_read(1);
    check_read(first, store_count[1][0], "bank 0 set");
    set_roles(1, 1, 2, 0);
    request_read(1);
    check_read(second, 7, "bank 1 set");
  endtask

  task automatic test_refused();
    coef_set_t set = random_set(1);
    set_roles(1, 2, 0, 1);
    refuse[1] = 1'b1;
    fork
      send_update(1, set);
      send_init(1);
    join
    wait_jobs(2);
    expect_job(1, KIND_UPDATE, 1'b0);
    expect_job(1, KIND_INIT, 1'b0);
    refuse[1] = 1'b0;
    if (shadow_state[1] != SHADOW_EMPTY) begin
      $error("refused build changed the shadow state");
      errors++;
    end
    set_roles(1, 0, 1, 2);
    request_read(1);
    check_read(store_model[1][0], store_count[1][0], "set behind a refused build");
  endtask

  task automatic test_abort();
    coef_set_t set = random_set(0);
    coef_set_t after = random_set(1);
    int abort_at;

    // mid-evaluation, at a random word
    for (int n = 0; n < 3; n++) begin
      int bank = role_shadow[0];
      abort_at = $urandom_range(1, NUM_BRANCH * NUM_ENTRIES - 2);
      fork
        send_update(0, set);
        begin
          while (build_writes < abort_at || shadow_state[0] != SHADOW_BUILDING) @(posedge clk);
          abort_chain(0);
        end
      join
      wait_jobs(1);
      expect_job(0, KIND_UPDATE, 1'b0);
      repeat (20) @(posedge clk);
      if (build_writes > abort_at + 1) begin
        $error("abort after %0d words, %0d written", abort_at, build_writes);
        errors++;
      end
      store_known[0][bank] = 1'b0;
    end

    // during the coefficient intake
    upd_beats_taken = 0;
    fork
      send_update(0, set);
      begin
        while (upd_beats_taken < 20) @(posedge clk);
        abort_chain(0);
      end
    join
    wait_jobs(1);
    expect_job(0, KIND_UPDATE, 1'b0);
    if (build_writes != 0) begin
      $error("abort during intake, %0d words written", build_writes);
      errors++;
    end

    // in the cycle the start answer reaches the builder
    fork
      send_init(0);
      begin
        @(posedge s_bld_started);
        abort_chain(0);
      end
    join
    wait_jobs(1);
    expect_job(0, KIND_INIT, 1'b0);

    // the chain builds normally afterwards
    run_build(KIND_UPDATE, 0, after, "build after aborts");
    swap_chain(0);
    request_read(0);
    check_read(after, store_count[0][role_active[0]], "read after aborts");
  endtask

  task automatic test_order();
    coef_set_t busy = random_set(0);
    coef_set_t image_set = random_set(1);
    coef_set_t update_set = random_set(0);
    coef_set_t last_set = random_set(2);
    int order[4];
    int chains[4];

    // the update holds the builder while the others queue
    upd_beats_taken = 0;
    fork
      send_update(0, busy);
      begin
        while (upd_beats_taken < NUM_COEF) @(posedge clk);
        chains = '{1, 2, 3, 2};
        order  = '{KIND_INIT, KIND_IMAGE, KIND_INIT, KIND_UPDATE};
        for (int i = 0; i < 4; i++) begin
          fork
            automatic int index = i;
            begin
              repeat (3 * index) @(posedge clk);
              send_job(order[index], chains[index],
                       (order[index] == KIND_IMAGE) ? image_set : update_set);
            end
          join_none
        end
        wait fork;
      end
    join
    wait_jobs(5, 40000);
    expect_job(0, KIND_UPDATE, 1'b1);
    expect_job(1, KIND_INIT, 1'b1);
    expect_job(2, KIND_IMAGE, 1'b1);
    expect_job(3, KIND_INIT, 1'b1);
    expect_job(2, KIND_UPDATE, 1'b1);

    // both builds for chain 2 landed in one shadow, the later one stays
    check_bank(2, role_shadow[2], update_set, "later build replaces the earlier");
    note_built(2, role_shadow[2], update_set, upd_count);
    for (int c = 0; c < 4; c++) swap_chain(c);

    // same-cycle arrivals go update, image, init
    fork
      send_init(3);
      send_image(1, image_set);
      send_update(0, last_set);
    join
    wait_jobs(3, 20000);
    expect_job(0, KIND_UPDATE, 1'b1);
    expect_job(1, KIND_IMAGE, 1'b1);
    expect_job(3, KIND_INIT, 1'b1);
    for (int c = 0; c < 4; c++) begin
      if (c != 2) swap_chain(c);
    end
  endtask

  task automatic test_init_queue_full();
    int accepted = 0;
    coef_set_t busy = random_set(0);
    fork
      send_update(3, busy);
      begin
        @(posedge m_bld_start);
        for (int i = 0; i < 4; i++) send_init(i);
        repeat (3) @(posedge clk);
        @(negedge clk);
        if (s_init_ready) begin
          $error("init queue accepts a fifth command");
          errors++;
        end
      end
    join
    wait_jobs(5, 40000);
    expect_job(3, KIND_UPDATE, 1'b1);
    for (int i = 0; i < 4; i++) expect_job(i, KIND_INIT, 1'b1);
    for (int c = 0; c < 4; c++) begin
      note_built(c, role_shadow[c], identity_set(), 0);
      swap_chain(c);
    end
  endtask

  task automatic test_read_during_build();
    coef_set_t set = random_set(1);
    int target = 1;
    coef_set_t expected_first = store_model[2][role_active[2]];
    coef_set_t expected_second = store_model[3][role_active[3]];
    int count_first = store_count[2][role_active[2]];
    int count_second = store_count[3][role_active[3]];
    fork
      run_build(KIND_IMAGE, target, set, "build beside reads");
      begin
        while (build_writes < 300 || shadow_state[target] != SHADOW_BUILDING) @(posedge clk);
        request_read(2);
        request_read(3);
        check_read(expected_first, count_first, "read during a build");
        check_read(expected_second, count_second, "second read during a build");
      end
    join
    swap_chain(target);
  endtask

  // counts per set: 0 after an init, one more per update up to 7, 7 after an image, and a
  // rollback brings back the count of last-good
  task automatic test_counts();
    int chain = 3;
    int old_active;
    coef_set_t set;
    coef_set_t rolled_back;
    run_build(KIND_INIT, chain, identity_set(), "init for the counts");
    swap_chain(chain);
    request_read(chain);
    check_read(identity_set(), 0, "count after an init");
    for (int n = 1; n <= 9; n++) begin
      set = random_set(n % 3);
      upd_count = next_count(chain);
      run_build(KIND_UPDATE, chain, set, $sformatf("update %0d after init", n));
      swap_chain(chain);
      request_read(chain);
      check_read(set, (n > 7) ? 7 : n, $sformatf("count after update %0d", n));
    end

    set = random_set(2);
    run_build(KIND_IMAGE, chain, set, "image for the counts");
    swap_chain(chain);
    request_read(chain);
    check_read(set, 7, "count after an image");

    // init, one update, then a rollback to the init set
    run_build(KIND_INIT, chain, identity_set(), "second init");
    swap_chain(chain);
    rolled_back = identity_set();
    set = random_set(1);
    upd_count = next_count(chain);
    run_build(KIND_UPDATE, chain, set, "update before the rollback");
    swap_chain(chain);
    request_read(chain);
    check_read(set, 1, "count before the rollback");
    old_active = role_active[chain];
    set_roles(chain, role_last[chain], role_shadow[chain], old_active);
    request_read(chain);
    check_read(rolled_back, 0, "count after the rollback");
    upd_count = next_count(chain);
    if (upd_count != 1) begin
      $error("update after the rollback counts from %0d", upd_count - 1);
      errors++;
    end
    set = random_set(0);
    run_build(KIND_UPDATE, chain, set, "update after the rollback");
    swap_chain(chain);
    request_read(chain);
    check_read(set, 1, "count of the update after the rollback");
  endtask

  task automatic test_reset_in_build();
    coef_set_t set = random_set(1);
    coef_set_t after = random_set(0);
    fork
      send_update(2, set);
      begin
        while (build_writes < 200 || shadow_state[2] != SHADOW_BUILDING) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b0;
      end
    join
    repeat (3) begin
      @(negedge clk);
      if (m_wr_en || m_bld_start || m_bld_done || m_job_valid || s_upd_ready || s_img_ready ||
          s_init_ready || m_crd_valid) begin
        $error("builder active in reset");
        errors++;
      end
    end
    rst_n = 1'b1;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      shadow_state[c] = SHADOW_EMPTY;
      store_known[c]  = '{default: 1'b0};
      store_count[c]  = '{default: 0};
    end
    answer_count = 0;

    // the first job after reset runs normally
    upd_count = next_count(2);
    if (upd_count != 1) begin
      $error("count model not cleared by the reset");
      errors++;
    end
    run_build(KIND_UPDATE, 2, after, "build after reset");
    swap_chain(2);
    request_read(2);
    check_read(after, upd_count, "read after reset");
  endtask

  // step outcomes and stale update drops
  typedef struct {
    int chain;
    int result;
  } step_end_t;

  step_end_t step_log[$];
  int stale_log[$];
  int step_go_count = 0;
  int bld_start_count = 0;

  always @(posedge clk) begin
    if (rst_n && m_step_end)
      step_log.push_back('{chain: m_step_end_chain, result: m_step_result});
    if (rst_n && m_stale_valid) stale_log.push_back(m_stale_chain);
    if (rst_n && m_step_go) step_go_count++;
    if (rst_n && m_bld_start) bld_start_count++;
  end

  task automatic expect_step_end(int chain, int result, string label, int limit = 20000);
    int waited = 0;
    step_end_t entry;
    while (step_log.size() == 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (step_log.size() == 0) begin
      $error("%s: no step outcome", label);
      errors++;
      return;
    end
    entry = step_log.pop_front();
    if (entry.chain != chain || entry.result != result) begin
      $error("%s: step outcome chain %0d result %0d, expected chain %0d result %0d", label,
             entry.chain, entry.result, chain, result);
      errors++;
    end
  endtask

  task automatic offer_step(int chain, int gen);
    @(negedge clk);
    s_step_valid = 1'b1;
    s_step_chain = 6'(chain);
    s_step_gen   = 8'(gen);
    #1;
    while (!s_step_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    @(negedge clk);
    s_step_valid = 1'b0;
  endtask

  // what the temperature unit does between the step's start and its end
  task automatic step_datapath(int chain, coef_set_t active_set, coef_set_t result, bit fail,
                               bit none, logic [11:0] temp, string label, bit hold_rb = 1'b0);
    int waited = 0;
    while (!(m_step_go && m_step_go_chain == chain) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 20000) begin
      $error("%s: no step start", label);
      errors++;
      return;
    end
    @(negedge clk);
    s_step_temp = temp;
    s_sst_req   = 1'b1;
    #1;
    while (!m_sst_grant) begin
      @(negedge clk);
      #1;
    end
    if (!none) begin
      for (int c = 0; c < NUM_COEF; c++) begin
        s_sst_rd_en = 1'b1;
        s_sst_col   = 6'(c);
        @(posedge clk);
        #1;
        if (m_sst_rdata !== active_set[c]) begin
          $error("%s: active column %0d read %h, expected %h", label, c, m_sst_rdata,
                 active_set[c]);
          errors++;
        end
        @(negedge clk);
      end
      s_sst_rd_en = 1'b0;
      for (int c = 0; c < NUM_COEF; c++) begin
        s_sst_wr_en = 1'b1;
        s_sst_col   = 6'(c);
        s_sst_wdata = result[c];
        @(negedge clk);
      end
      s_sst_wr_en = 1'b0;
    end
    if (hold_rb) s_ch_rb_pending[chain] = 1'b1;
    s_step_done = 1'b1;
    s_step_fail = fail;
    s_step_none = none;
    @(negedge clk);
    s_step_done = 1'b0;
    s_step_fail = 1'b0;
    s_step_none = 1'b0;
    s_sst_req   = 1'b0;
  endtask

  task automatic test_steps();
    int chain = 2;
    int active;
    int starts;
    coef_set_t result = random_set(0);
    coef_set_t other = random_set(1);
    coef_set_t active_set;

    // a known active set with count 3, and the temperatures that sets carry
    s_cap_temp[12*chain+:12] = 12'h0f0;
    s_ch_temp[0+:12] = 12'h077;
    run_build(KIND_IMAGE, 0, other, "image with a temperature");
    swap_chain(0);
    run_build(KIND_INIT, chain, identity_set(), "init before the steps");
    swap_chain(chain);
    #1;
    if (m_set_temp[0+:12] !== 12'h077 || m_set_temp[12*chain+:12] !== TEMP_NONE) begin
      $error("set temperatures %h after an image, %h after an init", m_set_temp[0+:12],
             m_set_temp[12*chain+:12]);
      errors++;
    end
    for (int n = 1; n <= 3; n++) begin
      coef_set_t set = random_set(0);
      upd_count = next_count(chain);
      run_build(KIND_UPDATE, chain, set, $sformatf("update %0d before the steps", n));
      swap_chain(chain);
    end
    active = role_active[chain];
    active_set = store_model[chain][active];
    #1;
    if (m_set_temp[12*chain+:12] !== 12'h0f0) begin
      $error("update set carries %h, expected the capture's temperature", m_set_temp[12*chain+:12]);
      errors++;
    end

    // written into the shadow's set and built like an image, keeping the count
    begin
      int bank = role_shadow[chain];
      fork
        offer_step(chain, s_ch_gen[8*chain+:8]);
        step_datapath(chain, active_set, result, 1'b0, 1'b0, 12'h123, "built step");
      join
      expect_step_end(chain, STEP_BUILT, "built step");
      wait_jobs(1);
      expect_job(chain, KIND_STEP, 1'b1);
      check_bank(chain, bank, result, "built step");
      note_built(chain, bank, result, 3);
      swap_chain(chain);
      #1;
      if (m_set_temp[12*chain+:12] !== 12'h123) begin
        $error("step set carries %h", m_set_temp[12*chain+:12]);
        errors++;
      end
      request_read(chain);
      check_read(result, 3, "read of the step's set");

      // a rollback moves the step's set to last-good, where the hold looks for it
      begin
        int step_bank = role_active[chain];
        int shadow_bank = role_shadow[chain];
        int last_bank = role_last[chain];
        set_roles(chain, last_bank, shadow_bank, step_bank);
        #1;
        if (m_lg_step[chain] !== 1'b1 || m_lg_temp[12*chain+:12] !== 12'h123) begin
          $error("last-good after a rollback: step %b, temperature %h", m_lg_step[chain],
                 m_lg_temp[12*chain+:12]);
          errors++;
        end
        set_roles(chain, step_bank, shadow_bank, last_bank);
        #1;
        if (m_lg_step[chain] !== 1'b0) begin
          $error("last-good built by an update marked as a step's");
          errors++;
        end
      end
    end

    // a failed bound check asks for no build
    starts = bld_start_count;
    fork
      offer_step(chain, s_ch_gen[8*chain+:8]);
      step_datapath(chain, result, other, 1'b1, 1'b0, 12'h140, "failed step");
    join
    expect_step_end(chain, STEP_BOUND, "failed step");
    if (bld_start_count != starts || shadow_state[chain] != SHADOW_EMPTY) begin
      $error("failed step asked for a build");
      errors++;
    end

    // no valid point at the start of the reads
    fork
      offer_step(chain, s_ch_gen[8*chain+:8]);
      step_datapath(chain, result, other, 1'b0, 1'b1, 12'h140, "step without points");
    join
    expect_step_end(chain, STEP_DROPPED, "step without points");

    // stale and no longer eligible at the start
    starts = step_go_count;
    offer_step(chain, s_ch_gen[8*chain+:8] + 8'd1);
    expect_step_end(chain, STEP_STALE, "stale step");
    s_step_elig[chain] = 1'b0;
    offer_step(chain, s_ch_gen[8*chain+:8]);
    expect_step_end(chain, STEP_DROPPED, "step no longer eligible");
    s_step_elig[chain] = 1'b1;
    s_ch_rb_pending[chain] = 1'b1;
    offer_step(chain, s_ch_gen[8*chain+:8]);
    expect_step_end(chain, STEP_DROPPED, "step with a rollback pending");
    s_ch_rb_pending[chain] = 1'b0;
    if (step_go_count != starts) begin
      $error("a dropped step started");
      errors++;
    end

    // a rollback accepted while the step computes ends it without a build
    starts = bld_start_count;
    fork
      offer_step(chain, s_ch_gen[8*chain+:8]);
      step_datapath(chain, result, other, 1'b0, 1'b0, 12'h150, "step meeting a rollback", 1'b1);
    join
    expect_step_end(chain, STEP_ABORTED, "step meeting a rollback");
    s_ch_rb_pending[chain] = 1'b0;
    if (bld_start_count != starts) begin
      $error("step asked for a build with a rollback pending");
      errors++;
    end

    // an init accepted while the step waits drops it, and the init is served
    fork
      send_update(0, other);
      begin
        @(posedge m_bld_start);
        offer_step(chain, s_ch_gen[8*chain+:8]);
        send_init(chain);
      end
    join
    expect_step_end(chain, STEP_DROPPED, "step behind an init");
    wait_jobs(2, 40000);
    expect_job(0, KIND_UPDATE, 1'b1);
    expect_job(chain, KIND_INIT, 1'b1);
    note_built(0, role_shadow[0], other, upd_count);
    note_built(chain, role_shadow[chain], identity_set(), 0);
    swap_chain(0);
    swap_chain(chain);

    // and so does an image load
    fork
      send_update(0, other);
      begin
        @(posedge m_bld_start);
        offer_step(chain, s_ch_gen[8*chain+:8]);
        send_image(chain, result);
      end
    join
    expect_step_end(chain, STEP_DROPPED, "step behind an image");
    wait_jobs(2, 40000);
    expect_job(0, KIND_UPDATE, 1'b1);
    expect_job(chain, KIND_IMAGE, 1'b1);
    note_built(0, role_shadow[0], other, upd_count);
    note_built(chain, role_shadow[chain], result, 7);
    swap_chain(0);
    swap_chain(chain);
    if (step_log.size() != 0) begin
      $error("%0d unexpected step outcomes", step_log.size());
      errors++;
    end
  endtask

  // a save copy takes the active-set read, and the solver's reads wait while it is held
  task automatic test_save_copy();
    int chain = 3;
    int words = 0;
    int solver_words = 0;
    coef_set_t expected = store_model[chain][role_active[chain]];
    @(negedge clk);
    s_crd_hold  = 1'b1;
    s_crd_req   = 1'b1;
    s_crd_chain = 6'd0;
    @(negedge clk);
    s_crd_req = 1'b0;
    s_save_req = 1'b1;
    s_save_chain = 6'(chain);
    @(negedge clk);
    s_save_req = 1'b0;
    while (words < NUM_COEF) begin
      @(posedge clk);
      #1;
      if (m_crd_valid) solver_words++;
      if (m_save_valid) begin
        if (m_save_coef !== expected[words]) begin
          $error("save copy: word %0d %h, expected %h", words, m_save_coef, expected[words]);
          errors++;
        end
        if (m_save_last != (words == NUM_COEF - 1)) begin
          $error("save copy: last flag at word %0d", words);
          errors++;
        end
        words++;
      end
    end
    repeat (60) @(posedge clk);
    if (solver_words != 0 || crd_beats.size() != 0) begin
      $error("solver read served while held");
      errors++;
    end
    @(negedge clk);
    s_crd_hold = 1'b0;
    check_read(store_model[0][role_active[0]], store_count[0][role_active[0]],
               "solver read after the hold");
  endtask

  // an update that waits while a rollback of its chain takes effect is dropped as stale
  task automatic test_stale_update();
    int chain = 1;
    int writes;
    coef_set_t busy = random_set(0);
    coef_set_t set = random_set(1);
    s_upd_gen = s_ch_gen[8*chain+:8];
    fork
      send_image(0, busy);
      begin
        @(posedge m_bld_start);
        send_update(chain, set);
      end
      begin
        @(posedge m_bld_start);
        repeat (20) @(posedge clk);
        @(negedge clk);
        s_ch_rb_pending[chain] = 1'b1;
        repeat (4) @(negedge clk);
        begin
          int old_active = role_active[chain];
          role_active[chain] = role_last[chain];
          role_last[chain]   = old_active;
        end
        s_ch_gen[8*chain+:8]   = s_ch_gen[8*chain+:8] + 8'd1;
        s_ch_rb_pending[chain] = 1'b0;
      end
    join
    wait_jobs(2, 40000);
    expect_job(0, KIND_IMAGE, 1'b1);
    note_built(0, role_shadow[0], busy, 7);
    writes = build_writes;
    expect_job(chain, KIND_UPDATE, 1'b0);
    repeat (10) @(posedge clk);
    if (stale_log.size() != 1 || stale_log[0] != chain) begin
      $error("stale update: %0d stale results", stale_log.size());
      errors++;
    end
    stale_log.delete();
    if (shadow_state[chain] != SHADOW_EMPTY || build_writes != writes) begin
      $error("stale update was built");
      errors++;
    end
    swap_chain(0);
    s_upd_gen = '0;
    s_ch_gen[8*chain+:8] = '0;
    set_roles(chain, 0, 1, 2);
  endtask

  // a rollback of the chain takes effect between the builder's pick of its update or step and
  // the bank's start, so the bank answers stale and the job ends without a build
  task automatic rollback_in_window(int chain);
    @(posedge m_bld_start);
    @(negedge clk);
    begin
      int old_active = role_active[chain];
      role_active[chain] = role_last[chain];
      role_last[chain]   = old_active;
    end
    s_ch_gen[8*chain+:8] = s_ch_gen[8*chain+:8] + 8'd1;
  endtask

  task automatic test_start_window();
    int chain = 1;
    int starts;
    int answers;
    coef_set_t image = random_set(2);
    coef_set_t set = random_set(1);
    coef_set_t result = random_set(0);

    run_build(KIND_IMAGE, chain, image, "image before the start window");
    swap_chain(chain);
    starts  = bld_start_count;
    answers = stale_answers;

    fork
      offer_step(chain, s_ch_gen[8*chain+:8]);
      step_datapath(chain, image, result, 1'b0, 1'b0, 12'h160, "step in the start window");
      rollback_in_window(chain);
    join
    expect_step_end(chain, STEP_STALE, "step in the start window");

    s_upd_gen = s_ch_gen[8*chain+:8];
    fork
      send_update(chain, set);
      rollback_in_window(chain);
    join
    wait_jobs(1, 40000);
    expect_job(chain, KIND_UPDATE, 1'b0);
    repeat (10) @(posedge clk);
    if (stale_log.size() != 1 || stale_log[0] != chain) begin
      $error("start window: %0d stale results to the loop, expected the update's",
             stale_log.size());
      errors++;
    end
    stale_log.delete();

    if (bld_start_count != starts + 2 || stale_answers != answers + 2 ||
        shadow_state[chain] != SHADOW_EMPTY) begin
      $error("start window: %0d starts, %0d stale answers, shadow state %0d",
             bld_start_count - starts, stale_answers - answers, shadow_state[chain]);
      errors++;
    end
    s_upd_gen = '0;
  endtask

  // An init, an image and an update whose builds would start while a rollback of their chain
  // waits are dropped. The image's coefficients are still taken, so its command can end, and
  // no coefficient set changes. After the boundary an image builds as usual.
  // the accepted rollback raises the pending bit in the cycle after it, as the banks do
  task automatic accept_rollback(int chain, bit swap_too = 1'b0);
    @(negedge clk);
    s_ch_rb_pending[chain] = 1'b1;
    s_swap[chain] = swap_too;
    @(negedge clk);
    s_swap[chain] = 1'b0;
  endtask

  task automatic apply_rollback(int chain);
    @(negedge clk);
    s_ch_rb_pending[chain] = 1'b0;
    s_ch_rollback[chain]   = 1'b1;
    @(negedge clk);
    s_ch_rollback[chain] = 1'b0;
  endtask

  task automatic expect_cancel(int chain, int kind, int limit, string label);
    int waited = 0;
    while (cancel_log.size() == 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (cancel_log.size() == 0) begin
      $error("%s: no report of the cancelled result within %0d cycles", label, limit);
      errors++;
      return;
    end
    if (cancel_log[0].chain != chain || cancel_log[0].kind != kind || cancel_log[0].ok) begin
      $error("%s: cancel report chain %0d kind %0d ok %0d, expected chain %0d kind %0d ok 0",
             label, cancel_log[0].chain, cancel_log[0].kind, cancel_log[0].ok, chain, kind);
      errors++;
    end
    void'(cancel_log.pop_front());
  endtask

  // a result that waits for its boundary and is cancelled by an accepted rollback is reported
  // as a failed job of its kind, once, and one swapped in at that boundary is not
  task automatic test_ready_cancel();
    int chain = 1;
    int other = 2;
    coef_set_t set = random_set(1);
    logic [7:0] gen_before = s_upd_gen;
    cancel_log.delete();

    set_roles(chain, 0, 1, 2);
    s_upd_gen = s_ch_gen[8*chain+:8];
    upd_count = next_count(chain);
    run_build(KIND_UPDATE, chain, set, "update cancelled while ready");
    accept_rollback(chain);
    expect_cancel(chain, KIND_UPDATE, NUM_CHAINS + 4, "ready update");
    repeat (20) @(posedge clk);
    if (cancel_log.size() != 0) begin
      $error("ready update: cancel reported twice");
      errors++;
    end
    apply_rollback(chain);

    set_roles(chain, 0, 1, 2);
    run_build(KIND_IMAGE, chain, set, "image swapped at the acceptance");
    accept_rollback(chain, 1'b1);
    repeat (NUM_CHAINS + 8) @(posedge clk);
    if (cancel_log.size() != 0) begin
      $error("image swapped in at the boundary of the acceptance reported as cancelled");
      errors++;
    end
    apply_rollback(chain);

    // two chains in one cycle, the lower first, and an init keeps its kind
    set_roles(chain, 0, 1, 2);
    set_roles(other, 0, 1, 2);
    run_build(KIND_INIT, other, identity_set(), "init cancelled while ready");
    run_build(KIND_IMAGE, chain, set, "image cancelled while ready");
    @(negedge clk);
    s_ch_rb_pending[chain] = 1'b1;
    s_ch_rb_pending[other] = 1'b1;
    expect_cancel(chain, KIND_IMAGE, NUM_CHAINS + 4, "ready image");
    expect_cancel(other, KIND_INIT, 4, "ready init");
    apply_rollback(chain);
    apply_rollback(other);
    if (job_log.size() != 0) begin
      $error("%0d job reports with the cancels", job_log.size());
      errors++;
    end
    s_upd_gen = gen_before;
  endtask

  task automatic test_rollback_wait();
    int chain = 2;
    int taken;
    int starts;
    coef_set_t kept = random_set(0);
    coef_set_t image = random_set(2);
    coef_set_t update = random_set(1);
    coef_set_t after = random_set(0);

    set_roles(chain, 0, 1, 2);
    run_build(KIND_IMAGE, chain, kept, "set ahead of the rollback");
    set_roles(chain, 0, 1, 2);
    @(negedge clk);
    s_ch_rb_pending[chain] = 1'b1;
    starts = bld_start_count;
    taken = img_beats_taken;
    s_upd_gen = s_ch_gen[8*chain+:8];

    send_init(chain);
    wait_jobs(1);
    expect_job(chain, KIND_INIT, 1'b0);
    send_image(chain, image);
    wait_jobs(1);
    expect_job(chain, KIND_IMAGE, 1'b0);
    if (img_beats_taken != taken + NUM_COEF) begin
      $error("dropped image: %0d coefficients taken", img_beats_taken - taken);
      errors++;
    end
    send_update(chain, update);
    wait_jobs(1);
    expect_job(chain, KIND_UPDATE, 1'b0);
    repeat (10) @(posedge clk);
    if (bld_start_count != starts + 3 || shadow_state[chain] != SHADOW_EMPTY ||
        stale_log.size() != 0) begin
      $error("jobs during a rollback: %0d starts, shadow state %0d, %0d stale results",
             bld_start_count - starts, shadow_state[chain], stale_log.size());
      errors++;
    end
    stale_log.delete();

    // the shadow's set is the one built before the rollback, with the image's count
    set_roles(chain, 1, 0, 2);
    request_read(chain);
    check_read(kept, 7, "set behind the dropped jobs");

    // the rollback takes effect; a later image builds
    @(negedge clk);
    s_ch_rb_pending[chain] = 1'b0;
    s_ch_gen[8*chain+:8]   = s_ch_gen[8*chain+:8] + 8'd1;
    set_roles(chain, 2, 1, 0);
    run_build(KIND_IMAGE, chain, after, "image after the rollback");
    swap_chain(chain);
    request_read(chain);
    check_read(after, 7, "image after the rollback");
    s_upd_gen = '0;
    s_ch_gen[8*chain+:8] = '0;
    set_roles(chain, 0, 1, 2);
  endtask

  initial begin
    build_tables();
    rst_n             = 1'b0;
    s_upd_valid       = 1'b0;
    s_upd_chain       = '0;
    s_upd_count       = '0;
    s_upd_coef        = '0;
    s_upd_last        = 1'b0;
    s_img_valid       = 1'b0;
    s_img_chain       = '0;
    s_img_coef        = '0;
    s_img_last        = 1'b0;
    s_init_valid      = 1'b0;
    s_init_chain      = '0;
    s_crd_req         = 1'b0;
    s_crd_chain       = '0;
    s_swap            = '0;
    s_bld_abort       = '0;
    s_upd_gen         = '0;
    s_step_valid      = 1'b0;
    s_step_chain      = '0;
    s_step_gen        = '0;
    s_step_elig       = '1;
    s_step_done       = 1'b0;
    s_step_fail       = 1'b0;
    s_step_none       = 1'b0;
    s_step_temp       = TEMP_NONE;
    s_sst_req         = 1'b0;
    s_sst_rd_en       = 1'b0;
    s_sst_wr_en       = 1'b0;
    s_sst_col         = '0;
    s_sst_wdata       = '0;
    s_crd_hold        = 1'b0;
    s_save_req        = 1'b0;
    s_save_chain      = '0;
    s_ch_gen          = '0;
    s_ch_rb_pending   = '0;
    s_ch_active_valid = '1;
    s_ch_rollback     = '0;
    s_ch_env_changed  = '0;
    s_ch_temp         = {NUM_CHAINS{TEMP_NONE}};
    s_cap_temp        = {NUM_CHAINS{TEMP_NONE}};
    answer_count      = 0;
    stale_answers     = 0;
    crd_sets_done     = 0;
    bank_delay_pct    = 50;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      role_active[c]  = 0;
      role_shadow[c]  = 1;
      role_last[c]    = 2;
      shadow_state[c] = SHADOW_EMPTY;
      refuse[c]       = 1'b0;
    end
    repeat (5) @(posedge clk);
    @(negedge clk);
    if (s_upd_ready || s_img_ready || s_init_ready || m_bld_start || m_wr_en || m_crd_valid) begin
      $error("ports open in reset");
      errors++;
    end
    rst_n = 1'b1;

    $display("%0d: random builds", cycle);
    test_random_builds();
    $display("%0d: identity init", cycle);
    test_identity_init();
    $display("%0d: set travels", cycle);
    test_set_travels();
    $display("%0d: refused", cycle);
    test_refused();
    $display("%0d: abort", cycle);
    test_abort();
    $display("%0d: order", cycle);
    test_order();
    $display("%0d: init queue full", cycle);
    test_init_queue_full();
    $display("%0d: read during build", cycle);
    test_read_during_build();
    $display("%0d: counts", cycle);
    test_counts();
    $display("%0d: steps", cycle);
    test_steps();
    $display("%0d: save copy", cycle);
    test_save_copy();
    $display("%0d: stale update", cycle);
    test_stale_update();
    $display("%0d: start window", cycle);
    test_start_window();
    $display("%0d: rollback wait", cycle);
    test_rollback_wait();
    $display("%0d: ready cancel", cycle);
    test_ready_cancel();
    $display("%0d: reset in build", cycle);
    test_reset_in_build();

    repeat (20) @(posedge clk);
    if (job_log.size() != 0) begin
      $error("%0d unexpected job reports", job_log.size());
      errors++;
    end
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #5_000_000;
    $error("watchdog");
    $finish;
  end

endmodule
