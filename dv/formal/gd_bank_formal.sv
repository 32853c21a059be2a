`include "gd_defs.vh"

module gd_bank_formal #(
    parameter int NUM_BRANCH = `GD_NUM_BRANCH,
    parameter int ADDR_W     = `GD_BANK_ADDR_W,
    parameter int BANK_W     = `GD_BANK_W,
    parameter int GEN_W      = `GD_BANK_GEN_W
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
    input logic                         rd_bnd,
    input logic [NUM_BRANCH*ADDR_W-1:0] rd_addr,
    input logic [       NUM_BRANCH-1:0] wr_en,
    input logic [           ADDR_W-1:0] wr_addr
);

  // reset in the first cycle
  logic init = 1'b1;

  always_ff @(posedge clk) init <= 1'b0;

  reset_first :
  assume property (@(posedge clk) !init || !rst_n);

  // monitor registers
  logic              boundary;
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

  assign boundary = rd_en && rd_bnd;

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

  wire stepped = rst_n && rst_n_last;

  // role triple
  roles_permutation :
  assert property (@(posedge clk) !rst_n || (active < 3 && shadow < 3 && last_good < 3 &&
      active != shadow && active != last_good && shadow != last_good));

  roles_change_at_boundary :
  assert property (@(posedge clk) !stepped || !roles_moved || boundary_last);

  // one bank generation per output sample
  reads_one_bank :
  assert property (@(posedge clk) !rst_n || !rd_en || one_read_bank);

  reads_active :
  assert property (@(posedge clk) !rst_n || !rd_en || boundary || read_bank == active);

  boundary_read_new_active :
  assert property (@(posedge clk) !stepped || !boundary_last || active == read_bank_last);

  active_moves_at_boundary :
  assert property (@(posedge clk) !stepped || !active_moved || boundary_last);

  gen_moves_at_boundary :
  assert property (@(posedge clk) !stepped || !gen_moved || boundary_last || invalidate_last);

  gen_moves_with_active :
  assert property (@(posedge clk) !stepped || gen_moved == (active_moved || invalidate_last));

  read_gen_in_force :
  assert property (@(posedge clk) !stepped || !read_last || invalidate_last || rd_gen == gen);

  // requests: only the generation after the events of their cycle takes them
  stale_answer :
  assert property (@(posedge clk) !stepped || stale == (judge_missed || rollback_missed));

  stale_rollback_unanswered :
  assert property (@(posedge clk) !stepped || !rollback_missed ||
      (!rollback_ack && !rollback_refused));

  fresh_rollback_answered :
  assert property (@(posedge clk) !stepped || !rollback_last || rollback_missed ||
      rollback_ack || rollback_refused);

  fresh_judge_taken :
  assert property (@(posedge clk) !stepped || !judge_last || judge_missed || judged);

  // a judged or rolled-back bank is the active bank of the generation the request named
  judged_bank_named :
  assert property (@(posedge clk) !stepped || !judged || (judged_last && !swap) ||
      rollback_done || (judge_last && judge_tag_last == gen));

  rollback_accepted_named :
  assert property (@(posedge clk) !stepped || !rb_pending || rb_pending_last ||
      (rollback_last && rollback_tag_last == gen));

  pending_keeps_generation :
  assert property (@(posedge clk) !stepped || !rb_pending || !rb_pending_last ||
      (gen == gen_last && active == active_last));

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
  assert property (@(posedge clk) !stepped || build_stale == start_missed);

  start_stale_not_built :
  assert property (@(posedge clk) !rst_n || !build_stale || (!build_started && !build_refused));

  fresh_start_answered :
  assert property (@(posedge clk) !stepped || !start_take_last || start_missed ||
      build_started || build_refused);

  build_begins_with_start :
  assert property (@(posedge clk) !stepped || shadow_state != `GD_SHADOW_BUILDING ||
      shadow_state_last == `GD_SHADOW_BUILDING || build_started);

  // no write to a bank that is read
  write_while_building :
  assert property (@(posedge clk) !rst_n || !writing || shadow_state == `GD_SHADOW_BUILDING);

  write_to_shadow :
  assert property (@(posedge clk) !rst_n || !writing || write_bank == shadow);

  write_not_active :
  assert property (@(posedge clk) !rst_n || !writing || write_bank != active);

  write_not_read :
  assert property (@(posedge clk) !rst_n || !writing || !rd_en || write_bank != read_bank);

endmodule

bind gd_bank gd_bank_formal u_gd_bank_formal (
    .clk             (clk),
    .rst_n           (rst_n),
    .active          (active_reg),
    .shadow          (shadow_reg),
    .last_good       (last_good_reg),
    .shadow_state    (shadow_state_reg),
    .gen             (gen_reg),
    .rd_gen          (m_rd_gen),
    .invalidate      (invalidate_in_reg),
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
    .rd_bnd          (s_rd_bnd),
    .rd_addr         (ram_rd_addr),
    .wr_en           (ram_wr_en),
    .wr_addr         (ram_wr_addr)
);
