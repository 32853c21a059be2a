`include "gd_defs.vh"

module gd_chain_gen_formal (
    input logic clk,
    input logic rst_n,

    // actuator inputs
    input logic [  `GD_ENV_W-1:0] env,
    input logic                   env_bnd,
    input logic                   env_commit,
    input logic [   `GD_IQ_W-1:0] data,
    input logic [   `GD_IQ_W-1:0] nbr_a,
    input logic [   `GD_IQ_W-1:0] nbr_b,
    input logic                   commit,
    input logic                   dpd_en,
    input logic [`GD_SHIFT_W-1:0] shift,

    // builder and guard inputs of the banks
    input logic                      build_start,
    input logic [`GD_BANK_GEN_W-1:0] build_gen,
    input logic                      build_check,
    input logic                      wr_en,
    input logic [  `GD_BRANCH_W-1:0] wr_branch,
    input logic [ `GD_LUT_IDX_W-1:0] wr_entry,
    input logic [`GD_LUT_WORD_W-1:0] wr_data,
    input logic                      build_done,
    input logic                      rollback_req,
    input logic [`GD_BANK_GEN_W-1:0] rollback_gen,
    input logic                      judge,
    input logic [`GD_BANK_GEN_W-1:0] judge_gen,
    input logic                      invalidate
);

  localparam int NUM_BRANCH = `GD_NUM_BRANCH;
  localparam int WORD_W = `GD_LUT_WORD_W;
  localparam int BANK_W = `GD_BANK_W;
  localparam int GEN_W = `GD_BANK_GEN_W;
  localparam int IDX_W = `GD_LUT_IDX_W;

  // the actuator's generation leaves this many cycles after the banks answer a read
  localparam int DEPTH = `GD_LAT_ACT - 2;

  // one chain: actuator and banks
  logic                         rd_en;
  logic [ NUM_BRANCH*IDX_W-1:0] rd_idx;
  logic                         rd_bnd;
  logic [NUM_BRANCH*WORD_W-1:0] rd_data;
  logic                         rd_valid;
  logic [            GEN_W-1:0] rd_gen;
  logic [            GEN_W-1:0] out_gen;
  logic [            GEN_W-1:0] bank_gen;
  logic [      `GD_ROLES_W-1:0] roles;

  gd_act u_act (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_env       (env),
      .s_env_bnd   (env_bnd),
      .s_env_commit(env_commit),
      .s_data      (data),
      .s_nbr_a     (nbr_a),
      .s_nbr_b     (nbr_b),
      .s_commit    (commit),
      .s_dpd_en    (dpd_en),
      .s_shift     (shift),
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
      .m_build_started   (),
      .m_build_refused   (),
      .m_build_stale     (),
      .s_wr_en           (wr_en),
      .s_wr_branch       (wr_branch),
      .s_wr_entry        (wr_entry),
      .s_wr_data         (wr_data),
      .s_build_done      (build_done),
      .m_build_abort     (),
      .s_rollback_req    (rollback_req),
      .s_rollback_gen    (rollback_gen),
      .m_rollback_ack    (),
      .m_rollback_refused(),
      .s_judge           (judge),
      .s_judge_gen       (judge_gen),
      .m_stale           (),
      .s_invalidate      (invalidate),
      .m_swap            (),
      .m_rollback_done   (),
      .m_roles           (roles),
      .m_role_valid      (),
      .m_judged          (),
      .m_shadow_state    (),
      .m_rb_pending      (),
      .m_gen             (bank_gen)
  );

  // reset in the first cycle
  logic init = 1'b1;

  always_ff @(posedge clk) init <= 1'b0;

  reset_first :
  assume property (@(posedge clk) !init || !rst_n);

  // the banks take an invalidation one cycle after their port
  logic invalidate_taken;
  logic rd_en_last;
  logic rst_n_last = 1'b0;

  always_ff @(posedge clk) begin
    rst_n_last <= rst_n;
    if (!rst_n) begin
      invalidate_taken <= 1'b0;
      rd_en_last       <= 1'b0;
    end else begin
      invalidate_taken <= invalidate;
      rd_en_last       <= rd_en;
    end
  end

  logic invalidate_taken_last;

  always_ff @(posedge clk) begin
    invalidate_taken_last <= invalidate_taken;
  end

  // what each branch's word of the last read names, and the generation of that read's cycle
  logic              answer_valid;
  logic              answer_one_bank;
  logic [BANK_W-1:0] answer_bank;
  logic [ GEN_W-1:0] answer_gen;

  always_comb begin
    answer_bank = rd_data[BANK_W-1:0];
    answer_one_bank = 1'b1;
    for (int branch = 1; branch < NUM_BRANCH; branch++) begin
      if (rd_data[branch*WORD_W+:BANK_W] != answer_bank) begin
        answer_one_bank = 1'b0;
      end
    end
  end

  // an invalidation taken with the read steps the generation after the read
  assign answer_valid = rst_n_last && rd_en_last;
  assign answer_gen   = bank_gen - {{(GEN_W - 1) {1'b0}}, invalidate_taken_last};

  // per output sample, from the answer of its read to the actuator output
  logic              out_valid;
  logic              out_used;
  logic              out_one_bank;
  logic [BANK_W-1:0] out_bank;
  logic [BANK_W-1:0] out_active;
  logic [ GEN_W-1:0] out_read_gen;
  logic              sample_valid;
  logic              sample_used;
  logic [BANK_W-1:0] sample_bank;
  logic [ GEN_W-1:0] sample_gen;

  gd_chain_gen_monitor #(
      .BANK_W(BANK_W),
      .GEN_W (GEN_W)
  ) u_monitor (
      .clk            (clk),
      .rst_n          (rst_n),
      .answer_valid   (answer_valid),
      .answer_used    (rd_valid),
      .answer_one_bank(answer_one_bank),
      .answer_bank    (answer_bank),
      .active         (roles[BANK_W-1:0]),
      .answer_gen     (answer_gen),
      .out_gen        (out_gen),
      .out_valid      (out_valid),
      .out_used       (out_used),
      .out_one_bank   (out_one_bank),
      .out_bank       (out_bank),
      .out_active     (out_active),
      .out_read_gen   (out_read_gen),
      .sample_valid   (sample_valid),
      .sample_used    (sample_used),
      .sample_bank    (sample_bank),
      .sample_gen     (sample_gen)
  );

  // generation the banks returned with each sample's read
  logic [DEPTH-1:0][GEN_W-1:0] line_rd_gen;

  always_ff @(posedge clk) begin
    line_rd_gen[0] <= rd_gen;
    for (int k = 1; k < DEPTH; k++) begin
      line_rd_gen[k] <= line_rd_gen[k-1];
    end
  end

  // every output sample uses one bank generation
  sample_one_bank :
  assert property (@(posedge clk) !rst_n || !out_valid || out_one_bank);

  sample_generation :
  assert property (@(posedge clk) !rst_n || !out_valid || out_gen == out_read_gen);

  sample_returned_generation :
  assert property (@(posedge clk) !rst_n || !out_valid || line_rd_gen[DEPTH-1] == out_read_gen);

  sample_active_bank :
  assert property (@(posedge clk) !rst_n || !out_valid || !out_used || out_bank == out_active);

  generation_names_bank :
  assert property (@(posedge clk) !rst_n || !out_valid || !out_used || !sample_valid ||
      !sample_used || sample_gen != out_gen || sample_bank == out_bank);

endmodule
