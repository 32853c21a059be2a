`include "gd_defs.vh"

module gd_bank_sva #(
    parameter NUM_BRANCH = `GD_NUM_BRANCH,
    parameter ADDR_W     = `GD_BANK_ADDR_W,
    parameter BANK_W     = `GD_BANK_W,
    parameter GEN_W      = `GD_BANK_GEN_W
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [           BANK_W-1:0] active,
    input logic [           BANK_W-1:0] shadow,
    input logic [           BANK_W-1:0] last_good,
    input logic [                  1:0] shadow_state,
    input logic [            GEN_W-1:0] gen,
    input logic [            GEN_W-1:0] rd_gen,
    input logic                         invalidate,
    input logic                         boundary,
    input logic                         judge_req,
    input logic [            GEN_W-1:0] judge_tag,
    input logic                         rollback_req,
    input logic [            GEN_W-1:0] rollback_tag,
    input logic                         judged,
    input logic                         rb_pending,
    input logic                         swap,
    input logic                         rollback_done,
    input logic                         rollback_ack,
    input logic                         rollback_refused,
    input logic                         stale,
    input logic                         start_take,
    input logic                         start_check,
    input logic [            GEN_W-1:0] start_tag,
    input logic                         build_started,
    input logic                         build_refused,
    input logic                         build_stale,
    input logic                         rd_en,
    input logic [NUM_BRANCH*ADDR_W-1:0] rd_addr,
    input logic [       NUM_BRANCH-1:0] wr_en,
    input logic [           ADDR_W-1:0] wr_addr
);

  // monitor registers
  logic [BANK_W-1:0] read_bank;
  logic              one_read_bank;
  logic [BANK_W-1:0] write_bank;
  logic              writing;
  logic              rst_n_last;
  logic [BANK_W-1:0] active_last;
  logic [ GEN_W-1:0] gen_last;
  logic [BANK_W-1:0] read_bank_last;
  logic              read_last;
  logic              boundary_last;
  logic              invalidate_last;
  logic              judge_last;
  logic [ GEN_W-1:0] judge_tag_last;
  logic              rollback_last;
  logic [ GEN_W-1:0] rollback_tag_last;
  logic              judged_last;
  logic              rb_pending_last;
  logic              active_moved;
  logic              roles_moved;
  logic              gen_moved;
  logic              judge_missed;
  logic              rollback_missed;

  gd_bank_monitor #(
      .NUM_BRANCH(NUM_BRANCH),
      .ADDR_W    (ADDR_W),
      .BANK_W    (BANK_W),
      .GEN_W     (GEN_W)
  ) u_monitor (
      .clk              (clk),
      .rst_n            (rst_n),
      .active           (active),
      .shadow           (shadow),
      .last_good        (last_good),
      .gen              (gen),
      .invalidate       (invalidate),
      .boundary         (boundary),
      .judge_req        (judge_req),
      .judge_tag        (judge_tag),
      .rollback_req     (rollback_req),
      .rollback_tag     (rollback_tag),
      .judged           (judged),
      .rb_pending       (rb_pending),
      .rd_en            (rd_en),
      .rd_addr          (rd_addr),
      .wr_en            (wr_en),
      .wr_addr          (wr_addr),
      .read_bank        (read_bank),
      .one_read_bank    (one_read_bank),
      .write_bank       (write_bank),
      .writing          (writing),
      .rst_n_last       (rst_n_last),
      .active_last      (active_last),
      .gen_last         (gen_last),
      .read_bank_last   (read_bank_last),
      .read_last        (read_last),
      .boundary_last    (boundary_last),
      .invalidate_last  (invalidate_last),
      .judge_last       (judge_last),
      .judge_tag_last   (judge_tag_last),
      .rollback_last    (rollback_last),
      .rollback_tag_last(rollback_tag_last),
      .judged_last      (judged_last),
      .rb_pending_last  (rb_pending_last),
      .active_moved     (active_moved),
      .roles_moved      (roles_moved),
      .gen_moved        (gen_moved),
      .judge_missed     (judge_missed),
      .rollback_missed  (rollback_missed)
  );

  // role triple
  roles_permutation :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      active < 3 && shadow < 3 && last_good < 3 &&
      active != shadow && active != last_good && shadow != last_good);

  roles_change_at_boundary :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rst_n_last && roles_moved |-> boundary_last);

  // reads
  reads_one_bank :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rd_en |-> one_read_bank);

  reads_active :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rd_en && !boundary |-> read_bank == active);

  boundary_read_new_active :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rst_n_last && read_last && boundary_last |-> active == read_bank_last);

  // generation
  active_moves_at_boundary :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rst_n_last && active_moved |-> boundary_last);

  gen_moves_at_boundary :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rst_n_last && gen_moved |-> boundary_last || invalidate_last);

  gen_moves_with_active :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rst_n_last |-> gen_moved == (active_moved || invalidate_last));

  read_gen_in_force :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rst_n_last && read_last && !invalidate_last |-> rd_gen == gen);

  // requests of the previous cycle
  stale_answer :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rst_n_last |-> stale == (judge_missed || rollback_missed));

  stale_rollback_unanswered :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rst_n_last && rollback_missed |-> !rollback_ack && !rollback_refused);

  fresh_rollback_answered :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rst_n_last && rollback_last && !rollback_missed |-> rollback_ack || rollback_refused);

  fresh_judge_taken :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rst_n_last && judge_last && !judge_missed |-> judged);

  // a judged or rolled-back bank is the active bank of the generation the request named
  judged_bank_named :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rst_n_last && judged && (!judged_last || swap) && !rollback_done |->
      judge_last && judge_tag_last == gen);

  rollback_accepted_named :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rst_n_last && rb_pending && !rb_pending_last |-> rollback_last && rollback_tag_last == gen);

  pending_keeps_generation :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rst_n_last && rb_pending && rb_pending_last |-> gen == gen_last && active == active_last);

  // build starts: a start whose job names another generation than the one after the events
  // of its cycle is answered stale and never builds
  logic             start_take_last;
  logic             start_check_last;
  logic [GEN_W-1:0] start_tag_last;
  logic [      1:0] shadow_state_last;
  logic             start_missed;

  always_ff @(posedge clk) begin
    start_take_last   <= start_take;
    start_check_last  <= start_check;
    start_tag_last    <= start_tag;
    shadow_state_last <= shadow_state;
  end

  assign start_missed = start_take_last && start_check_last && start_tag_last != gen;

  start_stale_answer :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rst_n_last |-> build_stale == start_missed);

  start_stale_not_built :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      build_stale |-> !build_started && !build_refused);

  fresh_start_answered :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rst_n_last && start_take_last && !start_missed |-> build_started || build_refused);

  build_begins_with_start :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rst_n_last && shadow_state == `GD_SHADOW_BUILDING &&
      shadow_state_last != `GD_SHADOW_BUILDING |-> build_started);

  // writes
  write_while_building :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      writing |-> shadow_state == `GD_SHADOW_BUILDING);

  write_to_shadow :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) writing |-> write_bank == shadow);

  write_not_active :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) writing |-> write_bank != active);

  write_not_read :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      writing && rd_en |-> write_bank != read_bank);

  // the guard's clear of the sticky bits counts on this answer time
  rollback_answer_time :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      rst_n
  ) && (rollback_ack || rollback_refused) |-> $past(
      rollback_req
  ));

endmodule

bind gd_bank gd_bank_sva u_gd_bank_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .active          (active_reg),
    .shadow          (shadow_reg),
    .last_good       (last_good_reg),
    .shadow_state    (shadow_state_reg),
    .gen             (gen_reg),
    .rd_gen          (m_rd_gen),
    .invalidate      (invalidate_in_reg),
    .boundary        (boundary),
    .judge_req       (judge_in_reg),
    .judge_tag       (judge_gen_in_reg),
    .rollback_req    (rollback_in_reg),
    .rollback_tag    (rollback_gen_in_reg),
    .judged          (judged_reg),
    .rb_pending      (rb_pending_reg),
    .swap            (m_swap),
    .rollback_done   (m_rollback_done),
    .rollback_ack    (m_rollback_ack),
    .rollback_refused(m_rollback_refused),
    .stale           (m_stale),
    .start_take      (start_take),
    .start_check     (start_check_in_reg),
    .start_tag       (start_gen_in_reg),
    .build_started   (m_build_started),
    .build_refused   (m_build_refused),
    .build_stale     (m_build_stale),
    .rd_en           (s_rd_en),
    .rd_addr         (ram_rd_addr),
    .wr_en           (ram_wr_en),
    .wr_addr         (ram_wr_addr)
);

// one chain's actuator and banks: every output sample uses one bank generation
module gd_chain_gen_sva #(
    parameter int NUM_BRANCH = `GD_NUM_BRANCH,
    parameter int ADDR_W     = `GD_BANK_ADDR_W,
    parameter int BANK_W     = `GD_BANK_W,
    parameter int GEN_W      = `GD_BANK_GEN_W
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         rd_en,
    input logic [NUM_BRANCH*ADDR_W-1:0] rd_addr,
    input logic                         invalidate_taken,
    input logic                         rd_valid,
    input logic [            GEN_W-1:0] bank_gen,
    input logic [           BANK_W-1:0] active,
    input logic [            GEN_W-1:0] out_gen
);

  localparam int IDX_W = ADDR_W - BANK_W;

  // banks of every branch's read, kept for the answer cycle
  logic [NUM_BRANCH*BANK_W-1:0] read_banks;
  logic [NUM_BRANCH*BANK_W-1:0] read_banks_last;
  logic                         read_last;
  logic                         rst_n_last;
  logic                         invalidate_last;
  logic                         one_bank;

  always_comb begin
    one_bank = 1'b1;
    for (int branch = 0; branch < NUM_BRANCH; branch++) begin
      read_banks[branch*BANK_W+:BANK_W] = rd_addr[branch*ADDR_W+IDX_W+:BANK_W];
      if (read_banks_last[branch*BANK_W+:BANK_W] != read_banks_last[BANK_W-1:0]) begin
        one_bank = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    read_banks_last <= read_banks;
    read_last <= rst_n && rd_en;
    rst_n_last <= rst_n;
    invalidate_last <= invalidate_taken;
  end

  // each output sample and the one before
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
      .answer_valid   (rst_n_last && read_last),
      .answer_used    (rd_valid),
      .answer_one_bank(one_bank),
      .answer_bank    (read_banks_last[BANK_W-1:0]),
      .active         (active),
      .answer_gen     (bank_gen - GEN_W'(invalidate_last)),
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

  sample_one_bank :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) out_valid |-> out_one_bank);

  sample_generation :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) out_valid |-> out_gen == out_read_gen);

  sample_active_bank :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      out_valid && out_used |-> out_bank == out_active);

  generation_names_bank :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      out_valid && out_used && sample_valid && sample_used &&
      sample_gen == out_gen |-> sample_bank == out_bank);

endmodule
