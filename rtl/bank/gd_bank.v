`include "gd_defs.vh"

module gd_bank (
    input wire clk,
    input wire rst_n,

    // read side
    input  wire                                     s_rd_en,
    input  wire [ `GD_NUM_BRANCH*`GD_LUT_IDX_W-1:0] s_rd_idx,
    input  wire                                     s_rd_bnd,
    output wire [`GD_NUM_BRANCH*`GD_LUT_WORD_W-1:0] m_rd_data,
    output wire                                     m_rd_valid,
    output wire [               `GD_BANK_GEN_W-1:0] m_rd_gen,

    // build side
    input  wire                      s_build_start,
    input  wire [`GD_BANK_GEN_W-1:0] s_build_gen,
    input  wire                      s_build_check,
    output wire                      m_build_started,
    output wire                      m_build_refused,
    output wire                      m_build_stale,
    input  wire                      s_wr_en,
    input  wire [  `GD_BRANCH_W-1:0] s_wr_branch,
    input  wire [ `GD_LUT_IDX_W-1:0] s_wr_entry,
    input  wire [`GD_LUT_WORD_W-1:0] s_wr_data,
    input  wire                      s_build_done,
    output wire                      m_build_abort,

    // control
    input  wire                      s_rollback_req,
    input  wire [`GD_BANK_GEN_W-1:0] s_rollback_gen,
    output wire                      m_rollback_ack,
    output wire                      m_rollback_refused,
    input  wire                      s_judge,
    input  wire [`GD_BANK_GEN_W-1:0] s_judge_gen,
    output wire                      m_stale,
    input  wire                      s_invalidate,

    // boundary events
    output wire m_swap,
    output wire m_rollback_done,

    // state
    output wire [   `GD_ROLES_W-1:0] m_roles,
    output wire [               2:0] m_role_valid,
    output wire                      m_judged,
    output wire [               1:0] m_shadow_state,
    output wire                      m_rb_pending,
    output wire [`GD_BANK_GEN_W-1:0] m_gen
);

  localparam NUM_BRANCH = `GD_NUM_BRANCH;
  localparam BANK_W = `GD_BANK_W;
  localparam IDX_W = `GD_LUT_IDX_W;
  localparam WORD_W = `GD_LUT_WORD_W;
  localparam ADDR_W = `GD_BANK_ADDR_W;
  localparam GEN_W = `GD_BANK_GEN_W;
  localparam BRANCH_W = `GD_BRANCH_W;

  localparam [1:0] SHADOW_EMPTY = `GD_SHADOW_EMPTY;
  localparam [1:0] SHADOW_BUILDING = `GD_SHADOW_BUILDING;
  localparam [1:0] SHADOW_READY = `GD_SHADOW_READY;

  localparam [BANK_W-1:0] RESET_ACTIVE = 2'd0;
  localparam [BANK_W-1:0] RESET_SHADOW = 2'd1;
  localparam [BANK_W-1:0] RESET_LAST_GOOD = 2'd2;

  // input stage for everything but the read side, which the latency budget leaves unregistered
  reg                start_in_reg;
  reg [   GEN_W-1:0] start_gen_in_reg;
  reg                start_check_in_reg;
  reg                wr_en_in_reg;
  reg [BRANCH_W-1:0] wr_branch_in_reg;
  reg [   IDX_W-1:0] wr_entry_in_reg;
  reg [  WORD_W-1:0] wr_data_in_reg;
  reg                done_in_reg;
  reg                rollback_in_reg;
  reg [   GEN_W-1:0] rollback_gen_in_reg;
  reg                judge_in_reg;
  reg [   GEN_W-1:0] judge_gen_in_reg;
  reg                invalidate_in_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      start_in_reg      <= 1'b0;
      wr_en_in_reg      <= 1'b0;
      done_in_reg       <= 1'b0;
      rollback_in_reg   <= 1'b0;
      judge_in_reg      <= 1'b0;
      invalidate_in_reg <= 1'b0;
    end else begin
      start_in_reg      <= s_build_start;
      wr_en_in_reg      <= s_wr_en;
      done_in_reg       <= s_build_done;
      rollback_in_reg   <= s_rollback_req;
      judge_in_reg      <= s_judge;
      invalidate_in_reg <= s_invalidate;
    end
  end

  // a start deferred by a boundary read keeps its tag
  always @(posedge clk) begin
    if (!rst_n) begin
      start_check_in_reg <= 1'b0;
    end else if (s_build_start) begin
      start_check_in_reg <= s_build_check;
    end
  end

  always @(posedge clk) begin
    if (s_build_start) begin
      start_gen_in_reg <= s_build_gen;
    end
  end

  always @(posedge clk) begin
    wr_branch_in_reg    <= s_wr_branch;
    wr_entry_in_reg     <= s_wr_entry;
    wr_data_in_reg      <= s_wr_data;
    rollback_gen_in_reg <= s_rollback_gen;
    judge_gen_in_reg    <= s_judge_gen;
  end

  // role table
  reg  [BANK_W-1:0] active_reg;
  reg  [BANK_W-1:0] shadow_reg;
  reg  [BANK_W-1:0] last_good_reg;
  reg               active_valid_reg;
  reg               shadow_valid_reg;
  reg               last_good_valid_reg;
  reg               judged_reg;
  reg  [       1:0] shadow_state_reg;
  reg               rb_pending_reg;
  reg  [ GEN_W-1:0] gen_reg;
  reg               start_wait_reg;

  reg  [BANK_W-1:0] active_next;
  reg  [BANK_W-1:0] shadow_next;
  reg  [BANK_W-1:0] last_good_next;
  reg               active_valid_next;
  reg               shadow_valid_next;
  reg               last_good_valid_next;
  reg               judged_next;
  reg  [       1:0] shadow_state_next;
  reg               rb_pending_next;
  reg  [ GEN_W-1:0] gen_next;

  // boundary event, decided from the registered table
  wire              boundary;
  wire              rollback_now;
  wire              swap_now;
  wire              swap_keeps_active;

  assign boundary = s_rd_en && s_rd_bnd;
  assign rollback_now = boundary && rb_pending_reg;
  assign swap_now = boundary && !rb_pending_reg && (shadow_state_reg == SHADOW_READY);
  assign swap_keeps_active = active_valid_reg && judged_reg;

  // table as seen by the boundary read
  reg [BANK_W-1:0] read_active;
  reg [BANK_W-1:0] read_shadow;
  reg [BANK_W-1:0] read_last_good;
  reg              read_active_valid;
  reg              read_last_good_valid;
  reg [ GEN_W-1:0] read_gen;

  always @(*) begin
    read_active          = active_reg;
    read_shadow          = shadow_reg;
    read_last_good       = last_good_reg;
    read_active_valid    = active_valid_reg;
    read_last_good_valid = last_good_valid_reg;
    read_gen             = gen_reg;

    if (rollback_now) begin
      read_active          = last_good_reg;
      read_last_good       = active_reg;
      read_active_valid    = 1'b1;
      read_last_good_valid = 1'b0;
      read_gen             = gen_reg + 1'b1;
    end else if (swap_now) begin
      read_active       = shadow_reg;
      read_active_valid = 1'b1;
      read_gen          = gen_reg + 1'b1;
      if (swap_keeps_active) begin
        read_shadow          = last_good_reg;
        read_last_good       = active_reg;
        read_last_good_valid = 1'b1;
      end else begin
        read_shadow = active_reg;
      end
    end
  end

  // request tags, compared with the generation after this cycle's boundary and invalidation
  reg  [GEN_W-1:0] gen_plus1_reg;
  reg  [GEN_W-1:0] gen_plus2_reg;
  wire [      1:0] gen_steps;
  reg              judge_match;
  reg              rollback_match;

  assign gen_steps = {1'b0, rollback_now || swap_now} + {1'b0, invalidate_in_reg};

  always @(*) begin
    case (gen_steps)
      2'd0: begin
        judge_match    = judge_gen_in_reg == gen_reg;
        rollback_match = rollback_gen_in_reg == gen_reg;
      end
      2'd1: begin
        judge_match    = judge_gen_in_reg == gen_plus1_reg;
        rollback_match = rollback_gen_in_reg == gen_plus1_reg;
      end
      default: begin
        judge_match    = judge_gen_in_reg == gen_plus2_reg;
        rollback_match = rollback_gen_in_reg == gen_plus2_reg;
      end
    endcase
  end

  wire judge_take;
  wire rollback_take;
  wire stale;

  assign judge_take = judge_in_reg && judge_match;
  assign rollback_take = rollback_in_reg && rollback_match;
  assign stale = (judge_in_reg && !judge_match) || (rollback_in_reg && !rollback_match);

  // rollback request, judged against the table after the boundary and any invalidation
  wire rollback_accept;
  wire rollback_refuse;
  wire rollback_held;
  wire build_aborted;

  assign rollback_accept = rollback_take && !invalidate_in_reg && read_last_good_valid &&
      !(rb_pending_reg && !rollback_now);
  assign rollback_refuse = rollback_take && !rollback_accept;
  assign rollback_held = rollback_accept || (rb_pending_reg && !invalidate_in_reg);
  assign build_aborted = (shadow_state_reg == SHADOW_BUILDING) &&
      (invalidate_in_reg || rollback_accept);

  // build start, held over a boundary read and dropped as stale when its job's generation is
  // not the one after this cycle's events
  wire start_request;
  wire start_take;
  wire start_match;
  wire start_stale;
  wire start_go;
  wire start_refuse;
  wire done_take;
  wire write_take;

  assign start_request = start_in_reg || start_wait_reg;
  assign start_take = start_request && !boundary;
  assign start_match = start_gen_in_reg == (invalidate_in_reg ? gen_plus1_reg : gen_reg);
  assign start_stale = start_take && start_check_in_reg && !start_match;
  assign start_refuse = start_take && !start_stale && rollback_held;
  assign start_go = start_take && !start_stale && !rollback_held;
  assign done_take = done_in_reg && (shadow_state_reg == SHADOW_BUILDING) && !build_aborted &&
      !start_go;
  assign write_take = rst_n && wr_en_in_reg && (shadow_state_reg == SHADOW_BUILDING) && !build_aborted;

  // next table
  always @(*) begin
    active_next          = read_active;
    shadow_next          = read_shadow;
    last_good_next       = read_last_good;
    active_valid_next    = read_active_valid;
    shadow_valid_next    = shadow_valid_reg;
    last_good_valid_next = read_last_good_valid;
    judged_next          = judged_reg;
    shadow_state_next    = shadow_state_reg;
    rb_pending_next      = rb_pending_reg;
    gen_next             = read_gen;

    // boundary
    if (rollback_now) begin
      shadow_valid_next = 1'b0;
      judged_next       = 1'b1;
      shadow_state_next = SHADOW_EMPTY;
      rb_pending_next   = 1'b0;
    end else if (swap_now) begin
      shadow_valid_next = 1'b0;
      judged_next       = 1'b0;
      shadow_state_next = SHADOW_EMPTY;
    end

    // a judge in the boundary cycle names the new active bank
    if (judge_take) begin
      judged_next = 1'b1;
    end

    // invalidation
    if (invalidate_in_reg) begin
      active_valid_next    = 1'b0;
      shadow_valid_next    = 1'b0;
      last_good_valid_next = 1'b0;
      shadow_state_next    = SHADOW_EMPTY;
      rb_pending_next      = 1'b0;
      gen_next             = read_gen + 1'b1;
    end

    // rollback acceptance drops a ready shadow and ends a build
    if (rollback_accept) begin
      shadow_valid_next = 1'b0;
      shadow_state_next = SHADOW_EMPTY;
      rb_pending_next   = 1'b1;
    end

    // build
    if (start_go) begin
      shadow_valid_next = 1'b0;
      shadow_state_next = SHADOW_BUILDING;
    end else if (done_take) begin
      shadow_valid_next = 1'b1;
      shadow_state_next = SHADOW_READY;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg          <= RESET_ACTIVE;
      shadow_reg          <= RESET_SHADOW;
      last_good_reg       <= RESET_LAST_GOOD;
      active_valid_reg    <= 1'b0;
      shadow_valid_reg    <= 1'b0;
      last_good_valid_reg <= 1'b0;
      judged_reg          <= 1'b0;
      shadow_state_reg    <= SHADOW_EMPTY;
      rb_pending_reg      <= 1'b0;
      gen_reg             <= {GEN_W{1'b0}};
      gen_plus1_reg       <= {{(GEN_W - 1) {1'b0}}, 1'b1};
      gen_plus2_reg       <= {{(GEN_W - 2) {1'b0}}, 2'd2};
      start_wait_reg      <= 1'b0;
    end else begin
      active_reg          <= active_next;
      shadow_reg          <= shadow_next;
      last_good_reg       <= last_good_next;
      active_valid_reg    <= active_valid_next;
      shadow_valid_reg    <= shadow_valid_next;
      last_good_valid_reg <= last_good_valid_next;
      judged_reg          <= judged_next;
      shadow_state_reg    <= shadow_state_next;
      rb_pending_reg      <= rb_pending_next;
      gen_reg             <= gen_next;
      gen_plus1_reg       <= gen_next + {{(GEN_W - 1) {1'b0}}, 1'b1};
      gen_plus2_reg       <= gen_next + {{(GEN_W - 2) {1'b0}}, 2'd2};
      start_wait_reg      <= start_request && boundary;
    end
  end

  // answers and events
  reg rd_valid_reg;
  reg [GEN_W-1:0] rd_gen_reg;
  reg started_reg;
  reg refused_reg;
  reg bld_stale_reg;
  reg abort_reg;
  reg rb_ack_reg;
  reg rb_refused_reg;
  reg swap_reg;
  reg rb_done_reg;
  reg stale_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg   <= 1'b0;
      rd_gen_reg     <= {GEN_W{1'b0}};
      started_reg    <= 1'b0;
      refused_reg    <= 1'b0;
      bld_stale_reg  <= 1'b0;
      abort_reg      <= 1'b0;
      rb_ack_reg     <= 1'b0;
      rb_refused_reg <= 1'b0;
      swap_reg       <= 1'b0;
      rb_done_reg    <= 1'b0;
      stale_reg      <= 1'b0;
    end else begin
      rd_valid_reg   <= s_rd_en && read_active_valid;
      rd_gen_reg     <= read_gen;
      started_reg    <= start_go;
      refused_reg    <= start_refuse;
      bld_stale_reg  <= start_stale;
      abort_reg      <= build_aborted;
      rb_ack_reg     <= rollback_accept;
      rb_refused_reg <= rollback_refuse;
      swap_reg       <= swap_now;
      rb_done_reg    <= rollback_now;
      stale_reg      <= stale;
    end
  end

  assign m_rd_valid = rd_valid_reg;
  assign m_rd_gen = rd_gen_reg;
  assign m_build_started = started_reg;
  assign m_build_refused = refused_reg;
  assign m_build_stale = bld_stale_reg;
  assign m_build_abort = abort_reg;
  assign m_rollback_ack = rb_ack_reg;
  assign m_rollback_refused = rb_refused_reg;
  assign m_swap = swap_reg;
  assign m_rollback_done = rb_done_reg;
  assign m_stale = stale_reg;

  assign m_roles = {last_good_reg, shadow_reg, active_reg};
  assign m_role_valid = {last_good_valid_reg, shadow_valid_reg, active_valid_reg};
  assign m_judged = judged_reg;
  assign m_shadow_state = shadow_state_reg;
  assign m_rb_pending = rb_pending_reg;
  assign m_gen = gen_reg;

  // branch arrays, each bank in a 64-word block of its own
  wire [NUM_BRANCH*ADDR_W-1:0] ram_rd_addr;
  wire [       NUM_BRANCH-1:0] ram_wr_en;
  wire [           ADDR_W-1:0] ram_wr_addr;

  assign ram_wr_addr = {shadow_reg, wr_entry_in_reg};

  genvar branch;
  generate
    for (branch = 0; branch < NUM_BRANCH; branch = branch + 1) begin : g_branch
      assign ram_rd_addr[branch*ADDR_W+:ADDR_W] = {read_active, s_rd_idx[branch*IDX_W+:IDX_W]};
      assign ram_wr_en[branch] = write_take && (wr_branch_in_reg == branch);

      gd_ram_1r1w #(
          .WIDTH      (WORD_W),
          .DEPTH      (3 << IDX_W),
          .ADDR_W     (ADDR_W),
          .BLOCK_DEPTH(1 << IDX_W)
      ) u_ram (
          .clk      (clk),
          .s_wr_en  (ram_wr_en[branch]),
          .s_wr_addr(ram_wr_addr),
          .s_wr_data(wr_data_in_reg),
          .s_rd_en  (s_rd_en),
          .s_rd_addr(ram_rd_addr[branch*ADDR_W+:ADDR_W]),
          .m_rd_data(m_rd_data[branch*WORD_W+:WORD_W])
      );
    end
  endgenerate

endmodule
