`include "gd_defs.vh"

module gd_temp_table #(
    parameter NUM_CHAINS = `GD_NUM_CHAINS
) (
    input wire clk,
    input wire rst_n,

    // point clears
    input  wire                                  s_clear_all,
    input  wire [                NUM_CHAINS-1:0] s_clear_chain,
    output wire [`GD_TEMP_POINTS*NUM_CHAINS-1:0] m_points,

    // table load
    input  wire                        s_tld_valid,
    output wire                        s_tld_ready,
    input  wire [     `GD_CHAIN_W-1:0] s_tld_chain,
    input  wire [`GD_TEMP_POINT_W-1:0] s_tld_point,
    input  wire [ `GD_COEF_CPLX_W-1:0] s_tld_coef,
    input  wire                        s_tld_last,

    // save copy through the active-set read of the builder
    input  wire                        s_save_valid,
    input  wire [     `GD_CHAIN_W-1:0] s_save_chain,
    input  wire [`GD_TEMP_POINT_W-1:0] s_save_point,
    output wire                        m_save_busy,
    output wire                        m_save_rd_req,
    output wire [     `GD_CHAIN_W-1:0] m_save_rd_chain,
    input  wire                        s_save_rd_valid,
    input  wire [ `GD_COEF_CPLX_W-1:0] s_save_rd_coef,
    input  wire                        s_save_rd_last,

    // export
    input  wire                        s_tex_valid,
    output wire                        s_tex_ready,
    input  wire [     `GD_CHAIN_W-1:0] s_tex_chain,
    input  wire [`GD_TEMP_POINT_W-1:0] s_tex_point,
    output wire                        m_tex_valid,
    output wire [ `GD_COEF_CPLX_W-1:0] m_tex_coef,
    output wire                        m_tex_last,
    output wire                        m_tex_point_valid,

    // step reads
    input  wire                        s_step_req,
    input  wire [     `GD_CHAIN_W-1:0] s_step_chain,
    output wire                        m_step_grant,
    output wire [ `GD_TEMP_POINTS-1:0] m_step_points,
    input  wire                        s_step_rd_en,
    input  wire [`GD_TEMP_POINT_W-1:0] s_step_point,
    input  wire [  `GD_COEF_IDX_W-1:0] s_step_coef,
    input  wire                        s_step_end,
    output wire [ `GD_COEF_CPLX_W-1:0] m_rdata
);

  localparam POINTS = `GD_TEMP_POINTS;
  localparam POINT_W = `GD_TEMP_POINT_W;
  localparam CHAIN_W = `GD_CHAIN_W;
  localparam COEF_W = `GD_COEF_IDX_W;
  localparam WORD_W = `GD_COEF_CPLX_W;
  localparam CHAIN_WORDS = POINTS * `GD_NUM_COEF;
  localparam DEPTH = NUM_CHAINS * CHAIN_WORDS;
  localparam ADDR_W = $clog2(DEPTH);
  localparam [COEF_W-1:0] LAST_COEF = `GD_NUM_COEF - 1;
  localparam [ADDR_W-1:0] CHAIN_STRIDE = CHAIN_WORDS;
  localparam [ADDR_W-1:0] POINT_STRIDE = `GD_NUM_COEF;

  // operation kinds in their cyclic order
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_LOAD = 2'd0;
  localparam [KIND_W-1:0] KIND_SAVE = 2'd1;
  localparam [KIND_W-1:0] KIND_EXPORT = 2'd2;
  localparam [KIND_W-1:0] KIND_STEP = 2'd3;

  integer chain_index;

  reg [POINTS*NUM_CHAINS-1:0] points_reg;

  // port state
  reg busy_reg;
  reg [KIND_W-1:0] kind_reg;
  reg [KIND_W-1:0] last_kind_reg;
  reg [CHAIN_W-1:0] op_chain_reg;
  reg [POINT_W-1:0] op_point_reg;
  reg [COEF_W-1:0] op_coef_reg;
  reg op_clobbered_reg;
  reg op_first_reg;

  // save command, waiting and running
  reg save_pending_reg;
  reg [CHAIN_W-1:0] save_chain_reg;
  reg [POINT_W-1:0] save_point_reg;
  reg save_rd_req_reg;

  // export read side
  reg tex_rd_reg;
  reg tex_rd_last_reg;
  reg tex_valid_reg;
  reg tex_last_reg;
  reg [WORD_W-1:0] tex_coef_reg;
  reg tex_point_valid_reg;

  // waiting operations
  wire [POINTS-1:0] step_points;
  wire [POINTS-1:0] op_points;
  wire [3:0] waiting = {s_step_req, s_tex_valid, save_pending_reg, s_tld_valid};

  reg [POINTS-1:0] step_points_mux;
  reg [POINTS-1:0] op_points_mux;

  always @(*) begin
    step_points_mux = {POINTS{1'b0}};
    op_points_mux   = {POINTS{1'b0}};
    for (chain_index = 0; chain_index < NUM_CHAINS; chain_index = chain_index + 1) begin
      if (s_step_chain == chain_index[CHAIN_W-1:0]) begin
        step_points_mux = points_reg[chain_index*POINTS+:POINTS];
      end
      if (op_chain_reg == chain_index[CHAIN_W-1:0]) begin
        op_points_mux = points_reg[chain_index*POINTS+:POINTS];
      end
    end
  end

  assign step_points = step_points_mux;
  assign op_points   = op_points_mux;

  // next kind after the last one served, in the cyclic order
  reg     [KIND_W-1:0] grant_kind;
  reg                  grant_any;
  integer              offset;
  reg     [KIND_W-1:0] candidate;

  always @(*) begin
    grant_any  = 1'b0;
    grant_kind = KIND_LOAD;
    for (offset = 4; offset >= 1; offset = offset - 1) begin
      candidate = last_kind_reg + offset[KIND_W-1:0];
      if (waiting[candidate]) begin
        grant_any  = 1'b1;
        grant_kind = candidate;
      end
    end
  end

  wire grant = !busy_reg && grant_any;
  wire grant_save = grant && grant_kind == KIND_SAVE;
  wire grant_export = grant && grant_kind == KIND_EXPORT;
  wire grant_step = grant && grant_kind == KIND_STEP;

  wire running_load = busy_reg && kind_reg == KIND_LOAD;
  wire running_save = busy_reg && kind_reg == KIND_SAVE;
  wire running_export = busy_reg && kind_reg == KIND_EXPORT;
  wire running_step = busy_reg && kind_reg == KIND_STEP;

  wire load_take = running_load && s_tld_valid;
  wire save_take = running_save && s_save_rd_valid;
  wire point_write = load_take || save_take;
  wire point_last = (load_take && s_tld_last) || (save_take && s_save_rd_last);
  wire export_last = running_export && op_coef_reg == LAST_COEF;
  wire op_end = point_last || export_last || (running_step && s_step_end);

  // a clear of the written chain within the write leaves the point invalid
  reg  chain_cleared;

  always @(*) begin
    chain_cleared = 1'b0;
    for (chain_index = 0; chain_index < NUM_CHAINS; chain_index = chain_index + 1) begin
      if (op_chain_reg == chain_index[CHAIN_W-1:0]) begin
        chain_cleared = s_clear_chain[chain_index];
      end
    end
  end

  wire               op_cleared = s_clear_all || chain_cleared;

  // table ram
  wire               ram_en = point_write || running_export || (running_step && s_step_rd_en);
  wire [CHAIN_W-1:0] ram_chain = running_step ? s_step_chain : op_chain_reg;
  wire [POINT_W-1:0] ram_point = running_step ? s_step_point : op_point_reg;
  wire [ COEF_W-1:0] ram_coef = running_step ? s_step_coef : op_coef_reg;
  wire [ WORD_W-1:0] ram_wdata = running_load ? s_tld_coef : s_save_rd_coef;
  wire [ ADDR_W-1:0] chain_base = ram_chain * CHAIN_STRIDE;
  wire [ ADDR_W-1:0] point_base = ram_point * POINT_STRIDE;
  wire [ ADDR_W-1:0] ram_addr = chain_base + point_base + {{(ADDR_W - COEF_W) {1'b0}}, ram_coef};
  wire [ WORD_W-1:0] ram_rdata;

  gd_ram_1rw #(
      .WIDTH (WORD_W),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .s_en   (ram_en),
      .s_we   (point_write),
      .s_addr (ram_addr),
      .s_wdata(ram_wdata),
      .m_rdata(ram_rdata)
  );

  // operations
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg         <= 1'b0;
      kind_reg         <= KIND_LOAD;
      last_kind_reg    <= KIND_STEP;
      op_chain_reg     <= {CHAIN_W{1'b0}};
      op_point_reg     <= {POINT_W{1'b0}};
      op_coef_reg      <= {COEF_W{1'b0}};
      op_clobbered_reg <= 1'b0;
      op_first_reg     <= 1'b0;
      save_rd_req_reg  <= 1'b0;
    end else begin
      save_rd_req_reg <= grant_save;
      if (grant) begin
        busy_reg         <= 1'b1;
        kind_reg         <= grant_kind;
        last_kind_reg    <= grant_kind;
        op_coef_reg      <= {COEF_W{1'b0}};
        op_clobbered_reg <= 1'b0;
        op_first_reg     <= 1'b1;
        case (grant_kind)
          KIND_LOAD: begin
            op_chain_reg <= s_tld_chain;
            op_point_reg <= s_tld_point;
          end
          KIND_SAVE: begin
            op_chain_reg <= save_chain_reg;
            op_point_reg <= save_point_reg;
          end
          KIND_EXPORT: begin
            op_chain_reg <= s_tex_chain;
            op_point_reg <= s_tex_point;
          end
          default: begin
            op_chain_reg <= s_step_chain;
            op_point_reg <= {POINT_W{1'b0}};
          end
        endcase
      end else if (busy_reg) begin
        if (point_write || running_export) begin
          op_coef_reg  <= op_coef_reg + 1'b1;
          op_first_reg <= 1'b0;
        end
        if ((point_write || !op_first_reg) && op_cleared) begin
          op_clobbered_reg <= 1'b1;
        end
        if (op_end) begin
          busy_reg <= 1'b0;
        end
      end
    end
  end

  // point valid bits
  always @(posedge clk) begin
    if (!rst_n) begin
      points_reg <= {(POINTS * NUM_CHAINS) {1'b0}};
    end else begin
      for (chain_index = 0; chain_index < NUM_CHAINS; chain_index = chain_index + 1) begin
        if (s_clear_all || s_clear_chain[chain_index]) begin
          points_reg[chain_index*POINTS+:POINTS] <= {POINTS{1'b0}};
        end else if (point_write && op_chain_reg == chain_index[CHAIN_W-1:0]) begin
          points_reg[chain_index*POINTS+{29'd0, op_point_reg}] <= point_last && !op_clobbered_reg;
        end
      end
    end
  end

  // save command
  always @(posedge clk) begin
    if (!rst_n) begin
      save_pending_reg <= 1'b0;
      save_chain_reg   <= {CHAIN_W{1'b0}};
      save_point_reg   <= {POINT_W{1'b0}};
    end else if (grant_save) begin
      save_pending_reg <= 1'b0;
    end else if (s_save_valid && !save_pending_reg && !running_save) begin
      save_pending_reg <= 1'b1;
      save_chain_reg   <= s_save_chain;
      save_point_reg   <= s_save_point;
    end
  end

  // export words, one cycle after each read
  always @(posedge clk) begin
    if (!rst_n) begin
      tex_rd_reg          <= 1'b0;
      tex_rd_last_reg     <= 1'b0;
      tex_valid_reg       <= 1'b0;
      tex_last_reg        <= 1'b0;
      tex_point_valid_reg <= 1'b0;
    end else begin
      tex_rd_reg      <= running_export;
      tex_rd_last_reg <= export_last;
      tex_valid_reg   <= tex_rd_reg;
      tex_last_reg    <= tex_rd_last_reg;
      if (running_export && op_coef_reg == {COEF_W{1'b0}}) begin
        tex_point_valid_reg <= op_points[op_point_reg] && !op_cleared;
      end else if (running_export && op_cleared) begin
        tex_point_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (tex_rd_reg) begin
      tex_coef_reg <= ram_rdata;
    end
  end

  assign m_points          = points_reg;
  assign s_tld_ready       = running_load;
  assign m_save_busy       = save_pending_reg || running_save;
  assign m_save_rd_req     = save_rd_req_reg;
  assign m_save_rd_chain   = op_chain_reg;
  assign s_tex_ready       = grant_export;
  assign m_tex_valid       = tex_valid_reg;
  assign m_tex_coef        = tex_coef_reg;
  assign m_tex_last        = tex_last_reg;
  assign m_tex_point_valid = tex_point_valid_reg;
  assign m_step_grant      = grant_step;
  assign m_step_points     = step_points;
  assign m_rdata           = ram_rdata;


endmodule
