`include "gd_defs.vh"

module tb_gd_chain_gen;

  localparam int CYCLES = 60000;
  localparam int NUM_BRANCH = `GD_NUM_BRANCH;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                                 rst_n;
  logic [                `GD_ENV_W-1:0] env;
  logic                                 env_bnd;
  logic [                 `GD_IQ_W-1:0] data;
  logic                                 commit;
  logic                                 build_start;
  logic [           `GD_BANK_GEN_W-1:0] build_gen;
  logic                                 build_check;
  logic                                 wr_en;
  logic [             `GD_BRANCH_W-1:0] wr_branch;
  logic [            `GD_LUT_IDX_W-1:0] wr_entry;
  logic [           `GD_LUT_WORD_W-1:0] wr_data;
  logic                                 build_done;
  logic                                 rollback_req;
  logic [           `GD_BANK_GEN_W-1:0] rollback_gen;
  logic                                 judge;
  logic [           `GD_BANK_GEN_W-1:0] judge_gen;
  logic                                 invalidate;

  wire                                  rd_en;
  wire  [ NUM_BRANCH*`GD_LUT_IDX_W-1:0] rd_idx;
  wire                                  rd_bnd;
  wire  [NUM_BRANCH*`GD_LUT_WORD_W-1:0] rd_data;
  wire                                  rd_valid;
  wire  [           `GD_BANK_GEN_W-1:0] rd_gen;
  wire  [           `GD_BANK_GEN_W-1:0] out_gen;
  wire  [           `GD_BANK_GEN_W-1:0] bank_gen;
  wire  [              `GD_ROLES_W-1:0] roles;
  wire                                  started;
  wire                                  refused;
  wire                                  start_stale;
  wire                                  aborted;
  wire                                  swap;
  wire                                  rollback_done;
  wire                                  stale;

  gd_act u_act (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_env       (env),
      .s_env_bnd   (env_bnd),
      .s_env_commit(1'b0),
      .s_data      (data),
      .s_nbr_a     (data),
      .s_nbr_b     (data),
      .s_commit    (commit),
      .s_dpd_en    (1'b1),
      .s_shift     (3'd0),
      .m_rd_en     (rd_en),
      .m_rd_idx    (rd_idx),
      .m_rd_bnd    (rd_bnd),
      .s_rd_data   (rd_data),
      .s_rd_valid  (rd_valid),
      .s_rd_gen    (rd_gen),
      .m_data      (),
      .m_gen       (out_gen),
      .m_sat_hit   (),
      .m_pwr       ()
  );

  gd_bank u_bank (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_rd_en           (rd_en),
      .s_rd_idx          (rd_idx),
      .s_rd_bnd          (rd_bnd),
      .m_rd_data         (rd_data),
      .m_rd_valid        (rd_valid),
      .m_rd_gen          (rd_gen),
      .s_build_start     (build_start),
      .s_build_gen       (build_gen),
      .s_build_check     (build_check),
      .m_build_started   (started),
      .m_build_refused   (refused),
      .m_build_stale     (start_stale),
      .s_wr_en           (wr_en),
      .s_wr_branch       (wr_branch),
      .s_wr_entry        (wr_entry),
      .s_wr_data         (wr_data),
      .s_build_done      (build_done),
      .m_build_abort     (aborted),
      .s_rollback_req    (rollback_req),
      .s_rollback_gen    (rollback_gen),
      .m_rollback_ack    (),
      .m_rollback_refused(),
      .s_judge           (judge),
      .s_judge_gen       (judge_gen),
      .m_stale           (stale),
      .s_invalidate      (invalidate),
      .m_swap            (swap),
      .m_rollback_done   (rollback_done),
      .m_roles           (roles),
      .m_role_valid      (),
      .m_judged          (),
      .m_shadow_state    (),
      .m_rb_pending      (),
      .m_gen             (bank_gen)
  );

  int swaps;
  int rollbacks;
  int invalidations;
  int stales;
  int seed;

  // a tag that is mostly the generation in force
  function automatic logic [7:0] tag();
    int pick = $urandom_range(0, 7);
    return (pick == 0) ? bank_gen - 8'd1 : (pick == 1) ? bank_gen + 8'd1 : bank_gen;
  endfunction

  initial begin
    int words;
    int wait_cycles;
    bit building;
    bit waiting;

    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    rst_n = 1'b0;
    env = '0;
    env_bnd = 1'b0;
    data = '0;
    commit = 1'b0;
    build_start = 1'b0;
    build_gen = '0;
    build_check = 1'b0;
    wr_en = 1'b0;
    wr_branch = '0;
    wr_entry = '0;
    wr_data = '0;
    build_done = 1'b0;
    rollback_req = 1'b0;
    rollback_gen = '0;
    judge = 1'b0;
    judge_gen = '0;
    invalidate = 1'b0;
    swaps = 0;
    rollbacks = 0;
    invalidations = 0;
    stales = 0;
    words = 0;
    wait_cycles = 0;
    building = 1'b0;
    waiting = 1'b0;
    repeat (4) @(negedge clk);
    rst_n  = 1'b1;
    commit = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      swaps += swap;
      rollbacks += rollback_done;
      stales += stale;
      commit = 1'b0;
      env = `GD_ENV_W'({$urandom(), $urandom()});
      data = $urandom();
      env_bnd = ($urandom_range(0, 11) == 0);
      rst_n = ($urandom_range(0, 19999) != 0);
      invalidate = ($urandom_range(0, 499) == 0);
      invalidations += invalidate;
      judge = ($urandom_range(0, 19) == 0);
      judge_gen = tag();
      rollback_req = ($urandom_range(0, 59) == 0);
      rollback_gen = tag();

      // builder: start, short writes, done
      build_start = 1'b0;
      wr_en = 1'b0;
      build_done = 1'b0;
      if (waiting) begin
        wait_cycles++;
        if (started) begin
          waiting = 1'b0;
          building = 1'b1;
          words = $urandom_range(1, 40);
        end else if (refused || start_stale || wait_cycles > 4) begin
          waiting = 1'b0;
        end
      end else if (building) begin
        if (aborted) begin
          building = 1'b0;
        end else begin
          wr_en = 1'b1;
          wr_branch = 4'($urandom());
          wr_entry = 6'($urandom());
          wr_data = {$urandom(), $urandom()};
          words--;
          if (words == 0) begin
            build_done = 1'b1;
            building   = 1'b0;
          end
        end
      end else if ($urandom_range(0, 9) == 0) begin
        build_start = 1'b1;
        build_gen = tag();
        build_check = $urandom_range(0, 1);
        waiting = 1'b1;
        wait_cycles = 0;
      end
    end

    $display("%0d swaps, %0d rollbacks, %0d invalidations, %0d stale requests", swaps, rollbacks,
             invalidations, stales);
    if (swaps == 0 || rollbacks == 0 || invalidations == 0 || stales == 0) begin
      $error("an event class was never reached");
      $display("FAIL");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule

bind tb_gd_chain_gen gd_chain_gen_sva u_gd_chain_gen_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .rd_en           (rd_en),
    .rd_addr         (u_bank.ram_rd_addr),
    .invalidate_taken(u_bank.invalidate_in_reg),
    .rd_valid        (rd_valid),
    .bank_gen        (bank_gen),
    .active          (roles[`GD_BANK_W-1:0]),
    .out_gen         (out_gen)
);
