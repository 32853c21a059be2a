`include "gd_defs.vh"

module gd_lutb #(
    parameter NUM_CHAINS = `GD_NUM_CHAINS
) (
    input wire clk,
    input wire rst_n,

    // update job from the solver
    input  wire                       s_upd_valid,
    output wire                       s_upd_ready,
    input  wire [    `GD_CHAIN_W-1:0] s_upd_chain,
    input  wire [`GD_COEF_CPLX_W-1:0] s_upd_coef,
    input  wire                       s_upd_last,
    input  wire [      `GD_ACQ_W-1:0] s_upd_count,
    input  wire [ `GD_BANK_GEN_W-1:0] s_upd_gen,

    // image job from the dma
    input  wire                       s_img_valid,
    output wire                       s_img_ready,
    input  wire [    `GD_CHAIN_W-1:0] s_img_chain,
    input  wire [`GD_COEF_CPLX_W-1:0] s_img_coef,
    input  wire                       s_img_last,

    // init command
    input  wire                   s_init_valid,
    output wire                   s_init_ready,
    input  wire [`GD_CHAIN_W-1:0] s_init_chain,
    output wire [            2:0] m_init_level,

    // step job and its datapath
    input  wire                       s_step_valid,
    output wire                       s_step_ready,
    input  wire [    `GD_CHAIN_W-1:0] s_step_chain,
    input  wire [ `GD_BANK_GEN_W-1:0] s_step_gen,
    input  wire [     NUM_CHAINS-1:0] s_step_elig,
    output wire                       m_step_go,
    output wire [    `GD_CHAIN_W-1:0] m_step_go_chain,
    input  wire                       s_step_done,
    input  wire                       s_step_fail,
    input  wire                       s_step_none,
    input  wire [     `GD_TEMP_W-1:0] s_step_temp,
    output wire                       m_step_end,
    output wire [    `GD_CHAIN_W-1:0] m_step_end_chain,
    output wire [                2:0] m_step_result,
    input  wire                       s_sst_req,
    output wire                       m_sst_grant,
    input  wire                       s_sst_rd_en,
    input  wire                       s_sst_wr_en,
    input  wire [ `GD_COEF_IDX_W-1:0] s_sst_col,
    input  wire [`GD_COEF_CPLX_W-1:0] s_sst_wdata,
    output wire [`GD_COEF_CPLX_W-1:0] m_sst_rdata,

    // active set copy for a table save
    input  wire                       s_crd_hold,
    input  wire                       s_save_req,
    input  wire [    `GD_CHAIN_W-1:0] s_save_chain,
    output wire                       m_save_valid,
    output wire [`GD_COEF_CPLX_W-1:0] m_save_coef,
    output wire                       m_save_last,

    // chain state and temperatures
    input  wire [`GD_BANK_GEN_W*NUM_CHAINS-1:0] s_ch_gen,
    input  wire [               NUM_CHAINS-1:0] s_ch_rb_pending,
    input  wire [               NUM_CHAINS-1:0] s_ch_active_valid,
    input  wire [               NUM_CHAINS-1:0] s_ch_rollback,
    input  wire [               NUM_CHAINS-1:0] s_ch_env_changed,
    input  wire [    `GD_TEMP_W*NUM_CHAINS-1:0] s_ch_temp,
    input  wire [    `GD_TEMP_W*NUM_CHAINS-1:0] s_cap_temp,
    output wire [    `GD_TEMP_W*NUM_CHAINS-1:0] m_set_temp,
    output wire [               NUM_CHAINS-1:0] m_lg_step,
    output wire [    `GD_TEMP_W*NUM_CHAINS-1:0] m_lg_temp,
    output wire [               NUM_CHAINS-1:0] m_ch_busy,
    output wire [               NUM_CHAINS-1:0] m_ch_ready,

    // active set read for the solver
    input  wire                       s_crd_req,
    input  wire [    `GD_CHAIN_W-1:0] s_crd_chain,
    output wire                       m_crd_valid,
    output wire [`GD_COEF_CPLX_W-1:0] m_crd_coef,
    output wire                       m_crd_last,
    output wire [      `GD_ACQ_W-1:0] m_crd_count,

    // bank roles of every chain
    input wire [`GD_ROLES_W*NUM_CHAINS-1:0] s_roles,
    input wire [            NUM_CHAINS-1:0] s_swap,

    // build port to the banks
    output wire                      m_bld_start,
    output wire [   `GD_CHAIN_W-1:0] m_bld_chain,
    output wire [`GD_BANK_GEN_W-1:0] m_bld_gen,
    output wire                      m_bld_check,
    input  wire                      s_bld_started,
    input  wire                      s_bld_refused,
    input  wire                      s_bld_stale,
    input  wire [    NUM_CHAINS-1:0] s_bld_abort,
    output wire                      m_wr_en,
    output wire [  `GD_BRANCH_W-1:0] m_wr_branch,
    output wire [ `GD_LUT_IDX_W-1:0] m_wr_entry,
    output wire [`GD_LUT_WORD_W-1:0] m_wr_data,
    output wire                      m_bld_done,

    // job outcome
    output wire                   m_job_valid,
    output wire [`GD_CHAIN_W-1:0] m_job_chain,
    output wire [            1:0] m_job_kind,
    output wire                   m_job_ok,
    output wire                   m_stale_valid,
    output wire [`GD_CHAIN_W-1:0] m_stale_chain
);

  localparam SETS = 3;
  localparam SET_WORDS = `GD_NUM_COEF;
  localparam CHAIN_WORDS = SETS * SET_WORDS;
  localparam STORE_DEPTH = NUM_CHAINS * CHAIN_WORDS;
  localparam STORE_ADDR_W = $clog2(STORE_DEPTH);
  localparam COL_W = `GD_COEF_IDX_W;
  localparam [COL_W-1:0] LAST_COLUMN = SET_WORDS - 1;
  localparam [STORE_ADDR_W-1:0] CHAIN_STRIDE = CHAIN_WORDS;
  localparam [STORE_ADDR_W-1:0] SET_STRIDE = SET_WORDS;
  localparam ACQ_W = `GD_ACQ_W;
  localparam GEN_W = `GD_BANK_GEN_W;
  localparam TEMP_W = `GD_TEMP_W;
  localparam [TEMP_W-1:0] TEMP_NONE = `GD_TEMP_NONE;

  localparam INIT_DEPTH = 4;
  localparam INIT_LEVEL_W = 3;
  localparam CRD_DEPTH = 2;
  localparam CRD_LEVEL_W = 2;

  // one ticket per queued job, so the width must cover INIT_DEPTH + 3
  localparam TICKET_W = 3;

  localparam [`GD_COEF_CPLX_W-1:0] IDENTITY_COEF = {32'd0, `GD_COEF_ONE};

  localparam JOB_STATE_W = 4;
  localparam [JOB_STATE_W-1:0] JOB_IDLE = 4'd0;
  localparam [JOB_STATE_W-1:0] JOB_WAIT = 4'd1;
  localparam [JOB_STATE_W-1:0] JOB_BASE = 4'd2;
  localparam [JOB_STATE_W-1:0] JOB_INTAKE = 4'd3;
  localparam [JOB_STATE_W-1:0] JOB_EVAL = 4'd4;
  localparam [JOB_STATE_W-1:0] JOB_DRAIN = 4'd5;
  localparam [JOB_STATE_W-1:0] JOB_REPORT = 4'd6;
  localparam [JOB_STATE_W-1:0] JOB_STEP_BANK = 4'd7;
  localparam [JOB_STATE_W-1:0] JOB_STEP_BASE = 4'd8;
  localparam [JOB_STATE_W-1:0] JOB_STEP = 4'd9;

  localparam CRD_STATE_W = 2;
  localparam [CRD_STATE_W-1:0] CRD_IDLE = 2'd0;
  localparam [CRD_STATE_W-1:0] CRD_BANK = 2'd1;
  localparam [CRD_STATE_W-1:0] CRD_BASE = 2'd2;
  localparam [CRD_STATE_W-1:0] CRD_READ = 2'd3;

  // first store word of a chain's set in a physical bank
  function [STORE_ADDR_W-1:0] set_base;
    input [`GD_CHAIN_W-1:0] chain;
    input [`GD_BANK_W-1:0] bank;
    begin
      set_base = chain * CHAIN_STRIDE + bank * SET_STRIDE;
    end
  endfunction

  integer chain_index;
  integer bank_index;

  // arrivals, one ticket each in the order update, image, init
  reg upd_pending_reg;
  reg [TICKET_W-1:0] upd_ticket_reg;
  reg [`GD_CHAIN_W-1:0] upd_chain_reg;
  reg [ACQ_W-1:0] upd_count_reg;
  reg img_pending_reg;
  reg [TICKET_W-1:0] img_ticket_reg;
  reg [`GD_CHAIN_W-1:0] img_chain_reg;
  reg [GEN_W-1:0] upd_gen_reg;
  reg step_pending_reg;
  reg step_dropped_reg;
  reg [TICKET_W-1:0] step_ticket_reg;
  reg [`GD_CHAIN_W-1:0] step_chain_reg;
  reg [GEN_W-1:0] step_gen_reg;
  reg [TICKET_W-1:0] ticket_reg;
  reg [TICKET_W-1:0] serve_reg;

  wire init_fifo_ready;
  wire init_fifo_valid;
  wire init_fifo_pop;
  wire [TICKET_W+`GD_CHAIN_W-1:0] init_fifo_data;
  wire [INIT_LEVEL_W-1:0] init_fifo_level;

  wire upd_arrive = s_upd_valid && !upd_pending_reg;
  wire img_arrive = s_img_valid && !img_pending_reg;
  wire init_arrive = s_init_valid && init_fifo_ready;
  wire step_arrive = s_step_valid && !step_pending_reg;
  wire [TICKET_W-1:0] img_ticket = ticket_reg + {{(TICKET_W - 1) {1'b0}}, upd_arrive};
  wire [TICKET_W-1:0] init_ticket = img_ticket + {{(TICKET_W - 1) {1'b0}}, img_arrive};
  wire [TICKET_W-1:0] step_ticket = init_ticket + {{(TICKET_W - 1) {1'b0}}, init_arrive};
  wire [TICKET_W-1:0] ticket_next = step_ticket + {{(TICKET_W - 1) {1'b0}}, step_arrive};

  gd_fifo #(
      .WIDTH  (TICKET_W + `GD_CHAIN_W),
      .DEPTH  (INIT_DEPTH),
      .LEVEL_W(INIT_LEVEL_W)
  ) u_init_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_init_valid),
      .s_ready(init_fifo_ready),
      .s_data ({init_ticket, s_init_chain}),
      .m_valid(init_fifo_valid),
      .m_ready(init_fifo_pop),
      .m_data (init_fifo_data),
      .level  (init_fifo_level)
  );

  // job state
  reg [JOB_STATE_W-1:0] job_state_reg;
  reg [1:0] job_kind_reg;
  reg [`GD_CHAIN_W-1:0] job_chain_reg;
  reg job_aborted_reg;
  reg [`GD_BANK_W-1:0] job_bank_reg;
  reg [STORE_ADDR_W-1:0] job_base_reg;
  reg [COL_W-1:0] job_col_reg;
  reg bld_start_reg;
  reg job_valid_reg;
  reg job_ok_reg;
  reg [`GD_CHAIN_W-1:0] report_chain_reg;
  reg [1:0] report_kind_reg;
  reg report_ok_reg;
  reg job_stale_reg;
  reg [GEN_W-1:0] job_gen_reg;
  reg [`GD_BANK_W-1:0] step_active_reg;
  reg [STORE_ADDR_W-1:0] step_base_reg;
  reg step_go_reg;
  reg step_end_reg;
  reg [`GD_CHAIN_W-1:0] step_end_chain_reg;
  reg [2:0] step_result_reg;
  reg stale_valid_reg;
  reg [`GD_CHAIN_W-1:0] stale_chain_reg;

  // crd state
  reg [CRD_STATE_W-1:0] crd_state_reg;
  reg crd_save_reg;
  reg save_wait_reg;
  reg [`GD_CHAIN_W-1:0] save_chain_reg;
  reg [`GD_CHAIN_W-1:0] crd_chain_reg;
  reg [`GD_BANK_W-1:0] crd_bank_reg;
  reg [STORE_ADDR_W-1:0] crd_base_reg;
  reg [COL_W-1:0] crd_col_reg;
  reg [ACQ_W-1:0] crd_count_reg;

  // update count, temperature and step origin of the set in each physical bank of each chain
  reg [ACQ_W*SETS*NUM_CHAINS-1:0] set_count_reg;
  reg [TEMP_W*SETS*NUM_CHAINS-1:0] set_temp_reg;
  reg [SETS*NUM_CHAINS-1:0] set_step_reg;

  // picks at the head of the order
  wire init_head = init_fifo_valid && init_fifo_data[`GD_CHAIN_W+:TICKET_W] == serve_reg;
  wire pick_upd = upd_pending_reg && upd_ticket_reg == serve_reg;
  wire pick_img = img_pending_reg && img_ticket_reg == serve_reg;
  wire pick_step = step_pending_reg && step_ticket_reg == serve_reg;
  wire pick_any = job_state_reg == JOB_IDLE && (pick_upd || pick_img || pick_step || init_head);

  assign init_fifo_pop = job_state_reg == JOB_IDLE && !pick_upd && !pick_img && !pick_step &&
      init_head;

  // chain selects
  reg                  abort_now;
  reg [`GD_BANK_W-1:0] job_shadow;
  reg [`GD_BANK_W-1:0] job_active;
  reg [     GEN_W-1:0] job_chain_gen;
  reg                  job_rb_pending;
  reg                  job_active_valid;
  reg [    TEMP_W-1:0] job_cap_temp;
  reg [    TEMP_W-1:0] job_chain_temp;
  reg [     GEN_W-1:0] upd_chain_gen;
  reg [     GEN_W-1:0] step_chain_gen;
  reg                  step_chain_rb;
  reg                  step_chain_elig;
  reg [`GD_BANK_W-1:0] crd_active;
  reg [ACQ_W*SETS-1:0] crd_counts;
  reg [ACQ_W*SETS-1:0] job_counts;

  always @(*) begin
    abort_now        = 1'b0;
    job_shadow       = {`GD_BANK_W{1'b0}};
    job_active       = {`GD_BANK_W{1'b0}};
    job_chain_gen    = {GEN_W{1'b0}};
    job_rb_pending   = 1'b0;
    job_active_valid = 1'b0;
    job_cap_temp     = TEMP_NONE;
    job_chain_temp   = TEMP_NONE;
    job_counts       = {(ACQ_W * SETS) {1'b0}};
    upd_chain_gen    = {GEN_W{1'b0}};
    step_chain_gen   = {GEN_W{1'b0}};
    step_chain_rb    = 1'b0;
    step_chain_elig  = 1'b0;
    crd_active       = {`GD_BANK_W{1'b0}};
    crd_counts       = {(ACQ_W * SETS) {1'b0}};
    for (chain_index = 0; chain_index < NUM_CHAINS; chain_index = chain_index + 1) begin
      if (job_chain_reg == chain_index[`GD_CHAIN_W-1:0]) begin
        abort_now        = s_bld_abort[chain_index];
        job_shadow       = s_roles[chain_index*`GD_ROLES_W+`GD_BANK_W+:`GD_BANK_W];
        job_active       = s_roles[chain_index*`GD_ROLES_W+:`GD_BANK_W];
        job_chain_gen    = s_ch_gen[chain_index*GEN_W+:GEN_W];
        job_rb_pending   = s_ch_rb_pending[chain_index];
        job_active_valid = s_ch_active_valid[chain_index];
        job_cap_temp     = s_cap_temp[chain_index*TEMP_W+:TEMP_W];
        job_chain_temp   = s_ch_temp[chain_index*TEMP_W+:TEMP_W];
        job_counts       = set_count_reg[chain_index*ACQ_W*SETS+:ACQ_W*SETS];
      end
      if (upd_chain_reg == chain_index[`GD_CHAIN_W-1:0]) begin
        upd_chain_gen = s_ch_gen[chain_index*GEN_W+:GEN_W];
      end
      if (step_chain_reg == chain_index[`GD_CHAIN_W-1:0]) begin
        step_chain_gen  = s_ch_gen[chain_index*GEN_W+:GEN_W];
        step_chain_rb   = s_ch_rb_pending[chain_index];
        step_chain_elig = s_step_elig[chain_index];
      end
      if (crd_chain_reg == chain_index[`GD_CHAIN_W-1:0]) begin
        crd_active = s_roles[chain_index*`GD_ROLES_W+:`GD_BANK_W];
        crd_counts = set_count_reg[chain_index*ACQ_W*SETS+:ACQ_W*SETS];
      end
    end
  end

  // start checks: a stale update or step is dropped, and so is a step no longer eligible
  wire upd_stale = upd_gen_reg != upd_chain_gen;
  wire step_stale = step_gen_reg != step_chain_gen;
  wire step_drop = step_dropped_reg || !step_chain_elig || step_chain_rb;
  wire [2:0] step_drop_result = step_stale && !step_dropped_reg ? `GD_STEP_STALE : `GD_STEP_DROPPED;
  wire step_start = pick_step && !step_stale && !step_drop;

  // store port, an active-set read holds it for a whole set
  wire port_free = crd_state_reg != CRD_READ;
  wire job_is_init = job_kind_reg == `GD_JOB_INIT;
  wire job_is_upd = job_kind_reg == `GD_JOB_UPDATE;
  wire job_is_img = job_kind_reg == `GD_JOB_IMAGE;
  wire job_is_step = job_kind_reg == `GD_JOB_STEP;
  wire step_state = job_state_reg == JOB_STEP;
  wire sst_grant = step_state && s_sst_req && crd_state_reg == CRD_IDLE;
  wire intake_state = job_state_reg == JOB_INTAKE;
  wire drain_state = job_state_reg == JOB_DRAIN;
  wire eval_state = job_state_reg == JOB_EVAL;

  wire upd_ready = job_is_upd && upd_pending_reg && ((intake_state && port_free) || drain_state);
  wire img_ready = job_is_img && img_pending_reg && ((intake_state && port_free) || drain_state);
  wire upd_take = s_upd_valid && upd_ready;
  wire img_take = s_img_valid && img_ready;
  wire upd_last_take = upd_take && s_upd_last;
  wire img_last_take = img_take && s_img_last;
  wire source_take = upd_take || img_take;
  wire source_last_take = upd_last_take || img_last_take;
  wire [`GD_COEF_CPLX_W-1:0] source_coef = job_is_img ? s_img_coef : s_upd_coef;

  wire init_take = intake_state && job_is_init && port_free;
  wire intake_take = intake_state && (source_take || init_take);
  wire intake_last = job_is_init ? job_col_reg == LAST_COLUMN : source_last_take;
  wire job_write = intake_take && !abort_now;
  wire [`GD_COEF_CPLX_W-1:0] job_wdata = !job_is_init ? source_coef :
      (job_col_reg == {COL_W{1'b0}}) ? IDENTITY_COEF : {`GD_COEF_CPLX_W{1'b0}};

  // evaluation
  wire eval_busy;
  wire eval_done;
  wire eval_rd_req;
  wire [COL_W-1:0] eval_rd_column;
  wire eval_wr_en;
  wire [`GD_BRANCH_W-1:0] eval_wr_branch;
  wire [`GD_LUT_IDX_W-1:0] eval_wr_entry;
  wire [`GD_LUT_WORD_W-1:0] eval_wr_data;
  wire [`GD_COEF_CPLX_W-1:0] store_rdata;

  wire eval_start = (job_write && intake_last) || (intake_state && job_is_step && !abort_now);
  wire eval_kill = eval_state && abort_now;
  wire eval_grant = eval_state && eval_rd_req && port_free;
  wire crd_read = crd_state_reg == CRD_READ;

  gd_lutb_eval u_eval (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_start    (eval_start),
      .s_kill     (eval_kill),
      .m_busy     (eval_busy),
      .m_done     (eval_done),
      .m_rd_req   (eval_rd_req),
      .m_rd_column(eval_rd_column),
      .s_rd_grant (eval_grant),
      .s_rd_data  (store_rdata),
      .m_wr_en    (eval_wr_en),
      .m_wr_branch(eval_wr_branch),
      .m_wr_entry (eval_wr_entry),
      .m_wr_data  (eval_wr_data)
  );

  // coefficient store
  // a step reads the active set and writes the shadow's while no other access runs
  wire sst_read = sst_grant && s_sst_rd_en;
  wire sst_write = sst_grant && s_sst_wr_en;
  wire store_en = crd_read || job_write || eval_grant || sst_read || sst_write;
  wire store_we = job_write || sst_write;
  wire [`GD_COEF_CPLX_W-1:0] store_wdata = step_state ? s_sst_wdata : job_wdata;
  wire [COL_W-1:0] job_column = step_state ? s_sst_col : intake_state ? job_col_reg : eval_rd_column;
  wire [STORE_ADDR_W-1:0] store_addr = crd_read ?
      crd_base_reg + {{(STORE_ADDR_W - COL_W) {1'b0}}, crd_col_reg} :
      (sst_read ? step_base_reg : job_base_reg) + {{(STORE_ADDR_W - COL_W) {1'b0}}, job_column};

  gd_ram_1rw #(
      .WIDTH (`GD_COEF_CPLX_W),
      .DEPTH (STORE_DEPTH),
      .ADDR_W(STORE_ADDR_W)
  ) u_store (
      .clk    (clk),
      .s_en   (store_en),
      .s_we   (store_we),
      .s_addr (store_addr),
      .s_wdata(store_wdata),
      .m_rdata(store_rdata)
  );

  // arrival order
  always @(posedge clk) begin
    if (!rst_n) begin
      upd_pending_reg  <= 1'b0;
      upd_ticket_reg   <= {TICKET_W{1'b0}};
      upd_chain_reg    <= {`GD_CHAIN_W{1'b0}};
      upd_count_reg    <= {ACQ_W{1'b0}};
      img_pending_reg  <= 1'b0;
      img_ticket_reg   <= {TICKET_W{1'b0}};
      img_chain_reg    <= {`GD_CHAIN_W{1'b0}};
      upd_gen_reg      <= {GEN_W{1'b0}};
      step_pending_reg <= 1'b0;
      step_dropped_reg <= 1'b0;
      step_ticket_reg  <= {TICKET_W{1'b0}};
      step_chain_reg   <= {`GD_CHAIN_W{1'b0}};
      step_gen_reg     <= {GEN_W{1'b0}};
      ticket_reg       <= {TICKET_W{1'b0}};
      serve_reg        <= {TICKET_W{1'b0}};
    end else begin
      ticket_reg <= ticket_next;
      if (pick_any) begin
        serve_reg <= serve_reg + 1'b1;
      end

      if (upd_arrive) begin
        upd_pending_reg <= 1'b1;
        upd_ticket_reg  <= ticket_reg;
        upd_chain_reg   <= s_upd_chain;
        upd_count_reg   <= s_upd_count;
        upd_gen_reg     <= s_upd_gen;
      end else if (upd_last_take) begin
        upd_pending_reg <= 1'b0;
      end

      if (img_arrive) begin
        img_pending_reg <= 1'b1;
        img_ticket_reg  <= img_ticket;
        img_chain_reg   <= s_img_chain;
      end else if (img_last_take) begin
        img_pending_reg <= 1'b0;
      end

      // an init or image accepted for the chain drops a waiting step, which keeps its ticket
      if (step_arrive) begin
        step_pending_reg <= 1'b1;
        step_dropped_reg <= 1'b0;
        step_ticket_reg  <= step_ticket;
        step_chain_reg   <= s_step_chain;
        step_gen_reg     <= s_step_gen;
      end else if (job_state_reg == JOB_IDLE && pick_step) begin
        step_pending_reg <= 1'b0;
      end else if (step_pending_reg && ((init_arrive && s_init_chain == step_chain_reg) ||
                                        (img_arrive && s_img_chain == step_chain_reg))) begin
        step_dropped_reg <= 1'b1;
      end
    end
  end

  // builds of every chain that wait for a boundary, and the results that an accepted rollback
  // cancels among them
  reg  [ NUM_CHAINS-1:0] ready_reg;
  wire                   cancel_valid;
  wire [`GD_CHAIN_W-1:0] cancel_chain;
  wire [            1:0] cancel_kind;
  wire                   cancel_take = cancel_valid && job_state_reg != JOB_REPORT;

  gd_lutb_cancel #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_cancel (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_ready     (ready_reg),
      .s_done      (m_bld_done),
      .s_done_chain(job_chain_reg),
      .s_done_kind (job_kind_reg),
      .s_rb_pending(s_ch_rb_pending),
      .s_swap      (s_swap),
      .m_valid     (cancel_valid),
      .m_chain     (cancel_chain),
      .m_kind      (cancel_kind),
      .s_take      (cancel_take)
  );

  // job sequence
  always @(posedge clk) begin
    if (!rst_n) begin
      job_state_reg      <= JOB_IDLE;
      job_kind_reg       <= `GD_JOB_UPDATE;
      job_chain_reg      <= {`GD_CHAIN_W{1'b0}};
      job_aborted_reg    <= 1'b0;
      job_bank_reg       <= {`GD_BANK_W{1'b0}};
      job_base_reg       <= {STORE_ADDR_W{1'b0}};
      job_col_reg        <= {COL_W{1'b0}};
      bld_start_reg      <= 1'b0;
      job_valid_reg      <= 1'b0;
      job_ok_reg         <= 1'b0;
      report_chain_reg   <= {`GD_CHAIN_W{1'b0}};
      report_kind_reg    <= `GD_JOB_UPDATE;
      report_ok_reg      <= 1'b0;
      job_stale_reg      <= 1'b0;
      step_active_reg    <= {`GD_BANK_W{1'b0}};
      step_base_reg      <= {STORE_ADDR_W{1'b0}};
      step_go_reg        <= 1'b0;
      step_end_reg       <= 1'b0;
      step_end_chain_reg <= {`GD_CHAIN_W{1'b0}};
      step_result_reg    <= `GD_STEP_NONE;
      stale_valid_reg    <= 1'b0;
      stale_chain_reg    <= {`GD_CHAIN_W{1'b0}};
    end else begin
      bld_start_reg   <= 1'b0;
      job_valid_reg   <= 1'b0;
      step_go_reg     <= 1'b0;
      step_end_reg    <= 1'b0;
      stale_valid_reg <= 1'b0;

      case (job_state_reg)
        JOB_IDLE: begin
          job_aborted_reg <= 1'b0;
          job_ok_reg      <= 1'b0;
          job_stale_reg   <= 1'b0;
          job_col_reg     <= {COL_W{1'b0}};
          if (pick_upd) begin
            job_kind_reg  <= `GD_JOB_UPDATE;
            job_chain_reg <= upd_chain_reg;
          end else if (pick_img) begin
            job_kind_reg  <= `GD_JOB_IMAGE;
            job_chain_reg <= img_chain_reg;
          end else if (pick_step) begin
            job_kind_reg  <= `GD_JOB_STEP;
            job_chain_reg <= step_chain_reg;
          end else if (init_head) begin
            job_kind_reg  <= `GD_JOB_INIT;
            job_chain_reg <= init_fifo_data[`GD_CHAIN_W-1:0];
          end

          if (pick_upd && upd_stale) begin
            job_stale_reg <= 1'b1;
            job_state_reg <= JOB_DRAIN;
          end else if (pick_step) begin
            if (step_start) begin
              job_state_reg <= JOB_STEP_BANK;
            end else begin
              step_end_reg       <= 1'b1;
              step_end_chain_reg <= step_chain_reg;
              step_result_reg    <= step_drop_result;
            end
          end else if (pick_any) begin
            bld_start_reg <= 1'b1;
            job_state_reg <= JOB_WAIT;
          end
        end

        // an active-set read in flight ends first, so the step never holds the table port
        // waiting for the store
        JOB_STEP_BANK: begin
          job_bank_reg    <= job_shadow;
          step_active_reg <= job_active;
          if (crd_state_reg == CRD_IDLE) begin
            job_state_reg <= JOB_STEP_BASE;
          end
        end

        JOB_STEP_BASE: begin
          job_base_reg  <= set_base(job_chain_reg, job_bank_reg);
          step_base_reg <= set_base(job_chain_reg, step_active_reg);
          step_go_reg   <= 1'b1;
          job_state_reg <= JOB_STEP;
        end

        // the set is written into the shadow's slot before the bank is asked to build
        JOB_STEP: begin
          if (s_step_done) begin
            step_end_chain_reg <= job_chain_reg;
            if (s_step_none || s_step_fail || job_chain_gen != job_gen_reg || job_rb_pending) begin
              step_end_reg  <= 1'b1;
              job_state_reg <= JOB_IDLE;
            end else begin
              bld_start_reg <= 1'b1;
              job_state_reg <= JOB_WAIT;
            end
            if (s_step_none) begin
              step_result_reg <= `GD_STEP_DROPPED;
            end else if (s_step_fail) begin
              step_result_reg <= `GD_STEP_BOUND;
            end else if (job_chain_gen != job_gen_reg) begin
              step_result_reg <= `GD_STEP_STALE;
            end else begin
              step_result_reg <= `GD_STEP_ABORTED;
            end
          end
        end

        // a rollback can end the build before its start is seen, and the bank drops a start
        // whose generation changed after the pick
        JOB_WAIT: begin
          if (abort_now) begin
            job_aborted_reg <= 1'b1;
          end
          if (s_bld_stale) begin
            job_stale_reg <= 1'b1;
            job_state_reg <= JOB_DRAIN;
          end else if (s_bld_refused) begin
            job_state_reg <= JOB_DRAIN;
          end else if (s_bld_started) begin
            job_bank_reg  <= job_shadow;
            job_state_reg <= (job_aborted_reg || abort_now) ? JOB_DRAIN : JOB_BASE;
          end
        end

        JOB_BASE: begin
          job_base_reg  <= set_base(job_chain_reg, job_bank_reg);
          job_state_reg <= abort_now ? JOB_DRAIN : JOB_INTAKE;
        end

        JOB_INTAKE: begin
          if (intake_take) begin
            job_col_reg <= job_col_reg + 1'b1;
          end
          if (job_is_step) begin
            job_state_reg <= abort_now ? JOB_DRAIN : JOB_EVAL;
          end else if (abort_now) begin
            job_state_reg <= (intake_take && intake_last) ? JOB_REPORT : JOB_DRAIN;
          end else if (intake_take && intake_last) begin
            job_state_reg <= JOB_EVAL;
          end
        end

        JOB_EVAL: begin
          if (abort_now || eval_done) begin
            job_ok_reg    <= !abort_now;
            job_state_reg <= JOB_REPORT;
          end
        end

        JOB_DRAIN: begin
          job_ok_reg <= 1'b0;
          if (job_is_init || job_is_step || (job_is_upd && (!upd_pending_reg || upd_last_take)) ||
              (job_is_img && (!img_pending_reg || img_last_take))) begin
            job_state_reg <= JOB_REPORT;
          end
        end

        // steps report to the temperature unit only, so the loop's result is left alone
        JOB_REPORT: begin
          job_valid_reg    <= !job_is_step || job_ok_reg;
          report_chain_reg <= job_chain_reg;
          report_kind_reg  <= job_kind_reg;
          report_ok_reg    <= job_ok_reg;
          stale_valid_reg  <= job_stale_reg && !job_is_step;
          stale_chain_reg  <= job_chain_reg;
          if (job_is_step) begin
            step_end_reg <= 1'b1;
            step_end_chain_reg <= job_chain_reg;
            step_result_reg <= job_ok_reg ? `GD_STEP_BUILT :
                (job_stale_reg || job_chain_gen != job_gen_reg) ? `GD_STEP_STALE : `GD_STEP_ABORTED;
          end
          job_state_reg <= JOB_IDLE;
        end

        default: job_state_reg <= JOB_IDLE;
      endcase

      // a cancelled result is reported in a cycle with no report of a job
      if (cancel_take) begin
        job_valid_reg    <= 1'b1;
        report_chain_reg <= cancel_chain;
        report_kind_reg  <= cancel_kind;
        report_ok_reg    <= 1'b0;
      end
    end
  end

  // generation tag of an update or step job; the bank reads it only with the check, so it
  // carries no reset, like the other data registers
  always @(posedge clk) begin
    if (rst_n && job_state_reg == JOB_IDLE) begin
      if (pick_upd) begin
        job_gen_reg <= upd_gen_reg;
      end else if (!pick_img && pick_step) begin
        job_gen_reg <= step_gen_reg;
      end
    end
  end

  // counts, temperatures and step origins travel with the physical bank, so a rollback
  // brings back those of last-good
  wire [ACQ_W-1:0] active_count = (step_active_reg == 2'd2) ? job_counts[2*ACQ_W+:ACQ_W] :
      (step_active_reg == 2'd1) ? job_counts[ACQ_W+:ACQ_W] : job_counts[0+:ACQ_W];
  wire [ACQ_W-1:0] job_count = job_is_init ? {ACQ_W{1'b0}} : job_is_img ? `GD_ACQ_MAX :
      job_is_step ? (job_active_valid ? active_count : {ACQ_W{1'b0}}) : upd_count_reg;
  wire [TEMP_W-1:0] job_temp = job_is_upd ? job_cap_temp : job_is_step ? s_step_temp : TEMP_NONE;
  wire tag_base = job_state_reg == JOB_BASE && !abort_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      set_count_reg <= {(ACQ_W * SETS * NUM_CHAINS) {1'b0}};
      set_temp_reg  <= {(SETS * NUM_CHAINS) {TEMP_NONE}};
      set_step_reg  <= {(SETS * NUM_CHAINS) {1'b0}};
    end else begin
      for (chain_index = 0; chain_index < NUM_CHAINS; chain_index = chain_index + 1) begin
        for (bank_index = 0; bank_index < SETS; bank_index = bank_index + 1) begin
          if (job_chain_reg == chain_index[`GD_CHAIN_W-1:0] &&
              job_bank_reg == bank_index[`GD_BANK_W-1:0]) begin
            if (tag_base) begin
              set_count_reg[(chain_index*SETS+bank_index)*ACQ_W+:ACQ_W] <= job_count;
              set_temp_reg[(chain_index*SETS+bank_index)*TEMP_W+:TEMP_W] <= job_temp;
              set_step_reg[chain_index*SETS+bank_index] <= job_is_step;
            end else if (img_last_take && intake_state) begin
              set_temp_reg[(chain_index*SETS+bank_index)*TEMP_W+:TEMP_W] <= job_chain_temp;
            end
          end
        end
      end
    end
  end

  function [TEMP_W-1:0] bank_temp;
    input [SETS*TEMP_W-1:0] temps;
    input [`GD_BANK_W-1:0] bank;
    begin
      case (bank)
        2'd1: bank_temp = temps[TEMP_W+:TEMP_W];
        2'd2: bank_temp = temps[2*TEMP_W+:TEMP_W];
        default: bank_temp = temps[0+:TEMP_W];
      endcase
    end
  endfunction

  // queued inits of every chain
  reg [3*NUM_CHAINS-1:0] init_count_reg;
  reg [NUM_CHAINS-1:0] ch_busy;
  reg [TEMP_W*NUM_CHAINS-1:0] active_temp;
  reg [NUM_CHAINS-1:0] lg_step;
  reg [TEMP_W*NUM_CHAINS-1:0] lg_temp;
  reg [`GD_BANK_W-1:0] role_active;
  reg [`GD_BANK_W-1:0] role_last_good;

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg      <= {NUM_CHAINS{1'b0}};
      init_count_reg <= {(3 * NUM_CHAINS) {1'b0}};
    end else begin
      for (chain_index = 0; chain_index < NUM_CHAINS; chain_index = chain_index + 1) begin
        if (m_bld_done && job_chain_reg == chain_index[`GD_CHAIN_W-1:0]) begin
          ready_reg[chain_index] <= 1'b1;
        end else if (s_swap[chain_index] || s_bld_abort[chain_index] ||
                     s_ch_rollback[chain_index] || s_ch_env_changed[chain_index] ||
                     (s_bld_started && job_chain_reg == chain_index[`GD_CHAIN_W-1:0])) begin
          ready_reg[chain_index] <= 1'b0;
        end
        init_count_reg[chain_index*3+:3] <= init_count_reg[chain_index*3+:3] +
            {2'd0, init_arrive && s_init_chain == chain_index[`GD_CHAIN_W-1:0]} -
            {2'd0, init_fifo_pop && init_fifo_data[`GD_CHAIN_W-1:0] == chain_index[`GD_CHAIN_W-1:0]};
      end
    end
  end

  always @(*) begin
    for (chain_index = 0; chain_index < NUM_CHAINS; chain_index = chain_index + 1) begin
      role_active = s_roles[chain_index*`GD_ROLES_W+:`GD_BANK_W];
      role_last_good = s_roles[chain_index*`GD_ROLES_W+2*`GD_BANK_W+:`GD_BANK_W];
      active_temp[chain_index*TEMP_W+:TEMP_W] =
          bank_temp(set_temp_reg[chain_index*SETS*TEMP_W+:SETS*TEMP_W], role_active);
      lg_temp[chain_index*TEMP_W+:TEMP_W] =
          bank_temp(set_temp_reg[chain_index*SETS*TEMP_W+:SETS*TEMP_W], role_last_good);
      lg_step[chain_index] = (role_last_good == 2'd2) ? set_step_reg[chain_index*SETS+2] :
          (role_last_good == 2'd1) ? set_step_reg[chain_index*SETS+1] :
          set_step_reg[chain_index*SETS];
      ch_busy[chain_index] = ready_reg[chain_index] ||
          init_count_reg[chain_index*3+:3] != 3'd0 ||
          (upd_pending_reg && upd_chain_reg == chain_index[`GD_CHAIN_W-1:0]) ||
          (img_pending_reg && img_chain_reg == chain_index[`GD_CHAIN_W-1:0]) ||
          (job_state_reg != JOB_IDLE && job_chain_reg == chain_index[`GD_CHAIN_W-1:0]);
    end
  end

  // active set reads
  wire crd_fifo_valid;
  wire [`GD_CHAIN_W-1:0] crd_fifo_chain;
  wire crd_fifo_ready;
  wire [CRD_LEVEL_W-1:0] crd_fifo_level;
  // the step's store accesses and a save copy keep the solver's reads waiting
  wire step_phase = job_state_reg == JOB_STEP_BANK || job_state_reg == JOB_STEP_BASE || step_state;
  wire save_pop = crd_state_reg == CRD_IDLE && save_wait_reg && !s_sst_req;
  wire crd_pop = crd_state_reg == CRD_IDLE && crd_fifo_valid && !save_wait_reg &&
      !s_crd_hold && !step_phase && !s_sst_req;

  gd_fifo #(
      .WIDTH  (`GD_CHAIN_W),
      .DEPTH  (CRD_DEPTH),
      .LEVEL_W(CRD_LEVEL_W)
  ) u_crd_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_crd_req),
      .s_ready(crd_fifo_ready),
      .s_data (s_crd_chain),
      .m_valid(crd_fifo_valid),
      .m_ready(crd_pop),
      .m_data (crd_fifo_chain),
      .level  (crd_fifo_level)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      crd_state_reg <= CRD_IDLE;
      crd_chain_reg <= {`GD_CHAIN_W{1'b0}};
      crd_bank_reg <= {`GD_BANK_W{1'b0}};
      crd_base_reg <= {STORE_ADDR_W{1'b0}};
      crd_col_reg <= {COL_W{1'b0}};
      crd_count_reg <= {ACQ_W{1'b0}};
      crd_save_reg <= 1'b0;
      save_wait_reg <= 1'b0;
      save_chain_reg <= {`GD_CHAIN_W{1'b0}};
    end else begin
      if (s_save_req) begin
        save_wait_reg  <= 1'b1;
        save_chain_reg <= s_save_chain;
      end else if (save_pop) begin
        save_wait_reg <= 1'b0;
      end

      case (crd_state_reg)
        CRD_IDLE: begin
          if (save_pop) begin
            crd_chain_reg <= save_chain_reg;
            crd_save_reg  <= 1'b1;
            crd_state_reg <= CRD_BANK;
          end else if (crd_pop) begin
            crd_chain_reg <= crd_fifo_chain;
            crd_save_reg  <= 1'b0;
            crd_state_reg <= CRD_BANK;
          end
        end
        CRD_BANK: begin
          crd_bank_reg  <= crd_active;
          crd_state_reg <= CRD_BASE;
        end
        CRD_BASE: begin
          crd_base_reg <= set_base(crd_chain_reg, crd_bank_reg);
          crd_count_reg <= (crd_bank_reg == 2'd2) ? crd_counts[2*ACQ_W+:ACQ_W] :
              (crd_bank_reg == 2'd1) ? crd_counts[ACQ_W+:ACQ_W] : crd_counts[0+:ACQ_W];
          crd_col_reg <= {COL_W{1'b0}};
          crd_state_reg <= CRD_READ;
        end
        default: begin
          crd_col_reg <= crd_col_reg + 1'b1;
          if (crd_col_reg == LAST_COLUMN) begin
            crd_state_reg <= CRD_IDLE;
          end
        end
      endcase
    end
  end

  // read data returns one cycle after the read
  reg                       crd_landing_reg;
  reg                       crd_landing_save_reg;
  reg                       crd_out_save_reg;
  reg                       crd_landing_last_reg;
  reg                       crd_valid_reg;
  reg                       crd_last_reg;
  reg [          ACQ_W-1:0] crd_out_count_reg;
  reg [`GD_COEF_CPLX_W-1:0] crd_coef_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      crd_landing_reg      <= 1'b0;
      crd_landing_save_reg <= 1'b0;
      crd_out_save_reg     <= 1'b0;
      crd_landing_last_reg <= 1'b0;
      crd_valid_reg        <= 1'b0;
      crd_last_reg         <= 1'b0;
      crd_out_count_reg    <= {ACQ_W{1'b0}};
    end else begin
      crd_landing_reg      <= crd_read;
      crd_landing_save_reg <= crd_save_reg;
      crd_out_save_reg     <= crd_landing_save_reg;
      crd_landing_last_reg <= crd_read && crd_col_reg == LAST_COLUMN;
      crd_valid_reg        <= crd_landing_reg;
      crd_last_reg         <= crd_landing_last_reg;
      crd_out_count_reg    <= crd_count_reg;
    end
  end

  always @(posedge clk) begin
    if (crd_landing_reg) begin
      crd_coef_reg <= store_rdata;
    end
  end

  assign s_upd_ready      = upd_ready;
  assign s_img_ready      = img_ready;
  assign s_init_ready     = init_fifo_ready;
  assign m_init_level     = init_fifo_level;

  assign m_crd_valid      = crd_valid_reg && !crd_out_save_reg;
  assign m_crd_coef       = crd_coef_reg;
  assign m_crd_last       = crd_last_reg;
  assign m_crd_count      = crd_out_count_reg;
  assign m_save_valid     = crd_valid_reg && crd_out_save_reg;
  assign m_save_coef      = crd_coef_reg;
  assign m_save_last      = crd_last_reg;

  assign s_step_ready     = !step_pending_reg;
  assign m_step_go        = step_go_reg;
  assign m_step_go_chain  = job_chain_reg;
  assign m_step_end       = step_end_reg;
  assign m_step_end_chain = step_end_chain_reg;
  assign m_step_result    = step_result_reg;
  assign m_sst_grant      = sst_grant;
  assign m_sst_rdata      = store_rdata;
  assign m_set_temp       = active_temp;
  assign m_lg_step        = lg_step;
  assign m_lg_temp        = lg_temp;
  assign m_ch_busy        = ch_busy;
  assign m_ch_ready       = ready_reg;
  assign m_stale_valid    = stale_valid_reg;
  assign m_stale_chain    = stale_chain_reg;

  assign m_bld_start      = bld_start_reg;
  assign m_bld_chain      = job_chain_reg;
  assign m_bld_gen        = job_gen_reg;
  assign m_bld_check      = job_is_upd || job_is_step;
  assign m_wr_en          = eval_wr_en && eval_state && !abort_now;
  assign m_wr_branch      = eval_wr_branch;
  assign m_wr_entry       = eval_wr_entry;
  assign m_wr_data        = eval_wr_data;
  assign m_bld_done       = eval_done && eval_state && !abort_now;

  assign m_job_valid      = job_valid_reg;
  assign m_job_chain      = report_chain_reg;
  assign m_job_kind       = report_kind_reg;
  assign m_job_ok         = report_ok_reg;

  // the builder follows roles rather than swap events
  wire unused_inputs = &{1'b0, eval_busy, crd_fifo_level, crd_fifo_ready};

endmodule
