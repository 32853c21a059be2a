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
    input  wire                      s_bld_started,
    input  wire                      s_bld_refused,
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
    output wire                   m_job_ok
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

  localparam INIT_DEPTH = 4;
  localparam INIT_LEVEL_W = 3;
  localparam CRD_DEPTH = 2;
  localparam CRD_LEVEL_W = 2;

  // one ticket per queued job, so the width must cover INIT_DEPTH + 2
  localparam TICKET_W = 3;

  localparam [`GD_COEF_CPLX_W-1:0] IDENTITY_COEF = {32'd0, `GD_COEF_ONE};

  localparam JOB_STATE_W = 3;
  localparam [JOB_STATE_W-1:0] JOB_IDLE = 3'd0;
  localparam [JOB_STATE_W-1:0] JOB_WAIT = 3'd1;
  localparam [JOB_STATE_W-1:0] JOB_BASE = 3'd2;
  localparam [JOB_STATE_W-1:0] JOB_INTAKE = 3'd3;
  localparam [JOB_STATE_W-1:0] JOB_EVAL = 3'd4;
  localparam [JOB_STATE_W-1:0] JOB_DRAIN = 3'd5;
  localparam [JOB_STATE_W-1:0] JOB_REPORT = 3'd6;

  localparam CRD_STATE_W = 2;
  localparam [CRD_STATE_W-1:0] CRD_IDLE = 2'd0;
  localparam [CRD_STATE_W-1:0] CRD_BANK = 2'd1;
  localparam [CRD_STATE_W-1:0] CRD_BASE = 2'd2;
  localparam [CRD_STATE_W-1:0] CRD_READ = 2'd3;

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
  wire [TICKET_W-1:0] img_ticket = ticket_reg + {{(TICKET_W - 1) {1'b0}}, upd_arrive};
  wire [TICKET_W-1:0] init_ticket = img_ticket + {{(TICKET_W - 1) {1'b0}}, img_arrive};
  wire [TICKET_W-1:0] ticket_next = init_ticket + {{(TICKET_W - 1) {1'b0}}, init_arrive};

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

  // crd state
  reg [CRD_STATE_W-1:0] crd_state_reg;
  reg [`GD_CHAIN_W-1:0] crd_chain_reg;
  reg [`GD_BANK_W-1:0] crd_bank_reg;
  reg [STORE_ADDR_W-1:0] crd_base_reg;
  reg [COL_W-1:0] crd_col_reg;
  reg [ACQ_W-1:0] crd_count_reg;

  // update count of the set in each physical bank of each chain
  reg [ACQ_W*SETS*NUM_CHAINS-1:0] set_count_reg;

  // picks at the head of the order
  wire init_head = init_fifo_valid && init_fifo_data[`GD_CHAIN_W+:TICKET_W] == serve_reg;
  wire pick_upd = upd_pending_reg && upd_ticket_reg == serve_reg;
  wire pick_img = img_pending_reg && img_ticket_reg == serve_reg;
  wire pick_any = job_state_reg == JOB_IDLE && (pick_upd || pick_img || init_head);

  assign init_fifo_pop = job_state_reg == JOB_IDLE && !pick_upd && !pick_img && init_head;

  // chain selects
  reg                  abort_now;
  reg [`GD_BANK_W-1:0] job_shadow;
  reg [`GD_BANK_W-1:0] crd_active;
  reg [ACQ_W*SETS-1:0] crd_counts;

  always @(*) begin
    abort_now  = 1'b0;
    job_shadow = {`GD_BANK_W{1'b0}};
    crd_active = {`GD_BANK_W{1'b0}};
    crd_counts = {(ACQ_W * SETS) {1'b0}};
    for (chain_index = 0; chain_index < NUM_CHAINS; chain_index = chain_index + 1) begin
      if (job_chain_reg == chain_index[`GD_CHAIN_W-1:0]) begin
        abort_now  = s_bld_abort[chain_index];
        job_shadow = s_roles[chain_index*`GD_ROLES_W+`GD_BANK_W+:`GD_BANK_W];
      end
      if (crd_chain_reg == chain_index[`GD_CHAIN_W-1:0]) begin
        crd_active = s_roles[chain_index*`GD_ROLES_W+:`GD_BANK_W];
        crd_counts = set_count_reg[chain_index*ACQ_W*SETS+:ACQ_W*SETS];
      end
    end
  end

  // store port, an active-set read holds it for a whole set
  wire port_free = crd_state_reg != CRD_READ;
  wire job_is_init = job_kind_reg == `GD_JOB_INIT;
  wire job_is_upd = job_kind_reg == `GD_JOB_UPDATE;
  wire job_is_img = job_kind_reg == `GD_JOB_IMAGE;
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

  wire eval_start = job_write && intake_last;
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
  wire store_en = crd_read || job_write || eval_grant;
  wire [COL_W-1:0] job_column = intake_state ? job_col_reg : eval_rd_column;
  wire [STORE_ADDR_W-1:0] store_addr = crd_read ?
      crd_base_reg + {{(STORE_ADDR_W - COL_W) {1'b0}}, crd_col_reg} :
      job_base_reg + {{(STORE_ADDR_W - COL_W) {1'b0}}, job_column};

  gd_ram_1rw #(
      .WIDTH (`GD_COEF_CPLX_W),
      .DEPTH (STORE_DEPTH),
      .ADDR_W(STORE_ADDR_W)
  ) u_store (
      .clk    (clk),
      .s_en   (store_en),
      .s_we   (job_write),
      .s_addr (store_addr),
      .s_wdata(job_wdata),
      .m_rdata(store_rdata)
  );

  // arrival order
  always @(posedge clk) begin
    if (!rst_n) begin
      upd_pending_reg <= 1'b0;
      upd_ticket_reg  <= {TICKET_W{1'b0}};
      upd_chain_reg   <= {`GD_CHAIN_W{1'b0}};
      upd_count_reg   <= {ACQ_W{1'b0}};
      img_pending_reg <= 1'b0;
      img_ticket_reg  <= {TICKET_W{1'b0}};
      img_chain_reg   <= {`GD_CHAIN_W{1'b0}};
      ticket_reg      <= {TICKET_W{1'b0}};
      serve_reg       <= {TICKET_W{1'b0}};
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
    end
  end

  // job sequence
  always @(posedge clk) begin
    if (!rst_n) begin
      job_state_reg    <= JOB_IDLE;
      job_kind_reg     <= `GD_JOB_UPDATE;
      job_chain_reg    <= {`GD_CHAIN_W{1'b0}};
      job_aborted_reg  <= 1'b0;
      job_bank_reg     <= {`GD_BANK_W{1'b0}};
      job_base_reg     <= {STORE_ADDR_W{1'b0}};
      job_col_reg      <= {COL_W{1'b0}};
      bld_start_reg    <= 1'b0;
      job_valid_reg    <= 1'b0;
      job_ok_reg       <= 1'b0;
      report_chain_reg <= {`GD_CHAIN_W{1'b0}};
      report_kind_reg  <= `GD_JOB_UPDATE;
      report_ok_reg    <= 1'b0;
    end else begin
      bld_start_reg <= 1'b0;
      job_valid_reg <= 1'b0;

      case (job_state_reg)
        JOB_IDLE: begin
          job_aborted_reg <= 1'b0;
          job_ok_reg      <= 1'b0;
          job_col_reg     <= {COL_W{1'b0}};
          if (pick_upd) begin
            job_kind_reg  <= `GD_JOB_UPDATE;
            job_chain_reg <= upd_chain_reg;
          end else if (pick_img) begin
            job_kind_reg  <= `GD_JOB_IMAGE;
            job_chain_reg <= img_chain_reg;
          end else if (init_head) begin
            job_kind_reg  <= `GD_JOB_INIT;
            job_chain_reg <= init_fifo_data[`GD_CHAIN_W-1:0];
          end
          if (pick_any) begin
            bld_start_reg <= 1'b1;
            job_state_reg <= JOB_WAIT;
          end
        end

        // a rollback can end the build before its start is seen
        JOB_WAIT: begin
          if (abort_now) begin
            job_aborted_reg <= 1'b1;
          end
          if (s_bld_refused) begin
            job_state_reg <= JOB_DRAIN;
          end else if (s_bld_started) begin
            job_bank_reg  <= job_shadow;
            job_state_reg <= (job_aborted_reg || abort_now) ? JOB_DRAIN : JOB_BASE;
          end
        end

        JOB_BASE: begin
          job_base_reg  <= job_chain_reg * CHAIN_STRIDE + job_bank_reg * SET_STRIDE;
          job_state_reg <= abort_now ? JOB_DRAIN : JOB_INTAKE;
        end

        JOB_INTAKE: begin
          if (intake_take) begin
            job_col_reg <= job_col_reg + 1'b1;
          end
          if (abort_now) begin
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
          if (job_is_init || (job_is_upd && (!upd_pending_reg || upd_last_take)) ||
              (job_is_img && (!img_pending_reg || img_last_take))) begin
            job_state_reg <= JOB_REPORT;
          end
        end

        JOB_REPORT: begin
          job_valid_reg    <= 1'b1;
          report_chain_reg <= job_chain_reg;
          report_kind_reg  <= job_kind_reg;
          report_ok_reg    <= job_ok_reg;
          job_state_reg    <= JOB_IDLE;
        end

        default: job_state_reg <= JOB_IDLE;
      endcase
    end
  end

  // counts travel with the physical bank, so a rollback brings back the count of last-good
  wire [ACQ_W-1:0] job_count = job_is_init ? {ACQ_W{1'b0}} :
      job_is_img ? `GD_ACQ_MAX : upd_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      set_count_reg <= {(ACQ_W * SETS * NUM_CHAINS) {1'b0}};
    end else if (job_state_reg == JOB_BASE && !abort_now) begin
      for (chain_index = 0; chain_index < NUM_CHAINS; chain_index = chain_index + 1) begin
        for (bank_index = 0; bank_index < SETS; bank_index = bank_index + 1) begin
          if (job_chain_reg == chain_index[`GD_CHAIN_W-1:0] &&
              job_bank_reg == bank_index[`GD_BANK_W-1:0]) begin
            set_count_reg[(chain_index*SETS+bank_index)*ACQ_W+:ACQ_W] <= job_count;
          end
        end
      end
    end
  end

  // active set reads
  wire                   crd_fifo_valid;
  wire [`GD_CHAIN_W-1:0] crd_fifo_chain;
  wire                   crd_fifo_ready;
  wire [CRD_LEVEL_W-1:0] crd_fifo_level;
  wire                   crd_pop = crd_state_reg == CRD_IDLE && crd_fifo_valid;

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
      crd_bank_reg  <= {`GD_BANK_W{1'b0}};
      crd_base_reg  <= {STORE_ADDR_W{1'b0}};
      crd_col_reg   <= {COL_W{1'b0}};
      crd_count_reg <= {ACQ_W{1'b0}};
    end else begin
      case (crd_state_reg)
        CRD_IDLE: begin
          if (crd_pop) begin
            crd_chain_reg <= crd_fifo_chain;
            crd_state_reg <= CRD_BANK;
          end
        end
        CRD_BANK: begin
          crd_bank_reg  <= crd_active;
          crd_state_reg <= CRD_BASE;
        end
        CRD_BASE: begin
          crd_base_reg <= crd_chain_reg * CHAIN_STRIDE + crd_bank_reg * SET_STRIDE;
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
  reg                       crd_landing_last_reg;
  reg                       crd_valid_reg;
  reg                       crd_last_reg;
  reg [          ACQ_W-1:0] crd_out_count_reg;
  reg [`GD_COEF_CPLX_W-1:0] crd_coef_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      crd_landing_reg      <= 1'b0;
      crd_landing_last_reg <= 1'b0;
      crd_valid_reg        <= 1'b0;
      crd_last_reg         <= 1'b0;
      crd_out_count_reg    <= {ACQ_W{1'b0}};
    end else begin
      crd_landing_reg      <= crd_read;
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

  assign s_upd_ready  = upd_ready;
  assign s_img_ready  = img_ready;
  assign s_init_ready = init_fifo_ready;

  assign m_crd_valid  = crd_valid_reg;
  assign m_crd_coef   = crd_coef_reg;
  assign m_crd_last   = crd_last_reg;
  assign m_crd_count  = crd_out_count_reg;

  assign m_bld_start  = bld_start_reg;
  assign m_bld_chain  = job_chain_reg;
  assign m_wr_en      = eval_wr_en && eval_state && !abort_now;
  assign m_wr_branch  = eval_wr_branch;
  assign m_wr_entry   = eval_wr_entry;
  assign m_wr_data    = eval_wr_data;
  assign m_bld_done   = eval_done && eval_state && !abort_now;

  assign m_job_valid  = job_valid_reg;
  assign m_job_chain  = report_chain_reg;
  assign m_job_kind   = report_kind_reg;
  assign m_job_ok     = report_ok_reg;

  // the builder follows roles rather than swap events
  wire unused_inputs = &{1'b0, s_swap, eval_busy, init_fifo_level, crd_fifo_level, crd_fifo_ready};

endmodule
