`include "gd_defs.vh"

module gd_lutb_eval (
    input wire clk,
    input wire rst_n,

    // control
    input  wire s_start,
    input  wire s_kill,
    output wire m_busy,
    output wire m_done,

    // coefficient reads, data one cycle after the grant
    output wire                       m_rd_req,
    output wire [ `GD_COEF_IDX_W-1:0] m_rd_column,
    input  wire                       s_rd_grant,
    input  wire [`GD_COEF_CPLX_W-1:0] s_rd_data,

    // lut words
    output wire                      m_wr_en,
    output wire [  `GD_BRANCH_W-1:0] m_wr_branch,
    output wire [ `GD_LUT_IDX_W-1:0] m_wr_entry,
    output wire [`GD_LUT_WORD_W-1:0] m_wr_data
);

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] STATE_IDLE = 2'd0;
  localparam [STATE_W-1:0] STATE_LOAD = 2'd1;
  localparam [STATE_W-1:0] STATE_RUN = 2'd2;
  localparam [STATE_W-1:0] STATE_FLUSH = 2'd3;

  localparam WINDOW = 7;
  localparam SLOT_W = 3;
  localparam STEP_W = 2;
  localparam PROD_W = 50;
  localparam PIPE_DEPTH = 4;
  localparam FINISH_DEPTH = 3;
  localparam VAL_W = `GD_LUT_VAL_W;

  localparam [`GD_COEF_IDX_W-1:0] LAST_COLUMN = `GD_NUM_COEF - 1;
  localparam [`GD_LUT_IDX_W-1:0] LAST_ENTRY = {`GD_LUT_IDX_W{1'b1}};

  reg  [        STATE_W-1:0] state_reg;
  reg  [        STATE_W-1:0] state_next;
  reg  [ `GD_COEF_IDX_W-1:0] column_reg;
  reg                        column_end_reg;
  reg  [   `GD_BRANCH_W-1:0] branch_reg;
  reg  [         SLOT_W-1:0] issued_reg;
  reg  [         SLOT_W-1:0] landing_reg;
  reg                        landing_valid_reg;
  reg  [  `GD_LUT_IDX_W-1:0] entry_reg;
  reg  [         STEP_W-1:0] step_reg;

  reg  [`GD_COEF_CPLX_W-1:0] window_coef_reg   [0:WINDOW-1];
  reg  [                2:0] window_order_reg  [0:WINDOW-1];
  reg  [         SLOT_W-1:0] loaded_reg;

  wire [   `GD_BRANCH_W-1:0] map_branch;
  wire [                2:0] map_order;

  gd_basis_map u_basis_map (
      .s_column(column_reg),
      .m_branch(map_branch),
      .m_order (map_order)
  );

  // segment load, columns of one branch are contiguous
  wire load_more = !column_end_reg && (issued_reg == {SLOT_W{1'b0}} || map_branch == branch_reg);
  wire read_fire = state_reg == STATE_LOAD && load_more && s_rd_grant;
  wire load_finished = state_reg == STATE_LOAD && !load_more && !landing_valid_reg;

  // two columns per step
  wire [STEP_W-1:0] last_step = loaded_reg[SLOT_W-1:1] - {1'b0, ~loaded_reg[0]};
  wire step_last = step_reg == last_step;
  wire run_fire = state_reg == STATE_RUN;
  wire segment_end = run_fire && step_last && entry_reg == LAST_ENTRY;

  // pipeline occupancy
  reg [PIPE_DEPTH-1:0] valid_pipe_reg;
  reg [FINISH_DEPTH-1:0] finish_valid_reg;
  reg done_reg;

  wire pipe_empty = valid_pipe_reg == {PIPE_DEPTH{1'b0}} &&
      finish_valid_reg == {FINISH_DEPTH{1'b0}};

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      STATE_IDLE: begin
        if (s_start) begin
          state_next = STATE_LOAD;
        end
      end
      STATE_LOAD: begin
        if (load_finished) begin
          state_next = STATE_RUN;
        end
      end
      STATE_RUN: begin
        if (segment_end) begin
          state_next = column_end_reg ? STATE_FLUSH : STATE_LOAD;
        end
      end
      STATE_FLUSH: begin
        if (pipe_empty) begin
          state_next = STATE_IDLE;
        end
      end
      default: state_next = STATE_IDLE;
    endcase
  end

  // sequencing
  always @(posedge clk) begin
    if (!rst_n || s_kill) begin
      state_reg         <= STATE_IDLE;
      column_reg        <= {`GD_COEF_IDX_W{1'b0}};
      column_end_reg    <= 1'b0;
      branch_reg        <= {`GD_BRANCH_W{1'b0}};
      issued_reg        <= {SLOT_W{1'b0}};
      landing_reg       <= {SLOT_W{1'b0}};
      landing_valid_reg <= 1'b0;
      loaded_reg        <= {SLOT_W{1'b0}};
      entry_reg         <= {`GD_LUT_IDX_W{1'b0}};
      step_reg          <= {STEP_W{1'b0}};
    end else begin
      state_reg         <= state_next;
      landing_valid_reg <= read_fire;
      landing_reg       <= issued_reg;

      if (state_reg == STATE_IDLE && s_start) begin
        column_reg     <= {`GD_COEF_IDX_W{1'b0}};
        column_end_reg <= 1'b0;
        issued_reg     <= {SLOT_W{1'b0}};
      end

      if (read_fire) begin
        column_reg     <= column_reg + 1'b1;
        column_end_reg <= column_reg == LAST_COLUMN;
        issued_reg     <= issued_reg + 1'b1;
        if (issued_reg == {SLOT_W{1'b0}}) begin
          branch_reg <= map_branch;
        end
      end

      if (load_finished) begin
        loaded_reg <= issued_reg;
        entry_reg  <= {`GD_LUT_IDX_W{1'b0}};
        step_reg   <= {STEP_W{1'b0}};
      end

      if (run_fire) begin
        if (step_last) begin
          step_reg  <= {STEP_W{1'b0}};
          entry_reg <= entry_reg + 1'b1;
        end else begin
          step_reg <= step_reg + 1'b1;
        end
      end

      if (segment_end) begin
        issued_reg <= {SLOT_W{1'b0}};
      end
    end
  end

  // window of the segment
  always @(posedge clk) begin
    if (read_fire) begin
      window_order_reg[issued_reg] <= map_order;
    end
    if (landing_valid_reg) begin
      window_coef_reg[landing_reg] <= s_rd_data;
    end
  end

  // lane operands, the odd lane is zero past the loaded columns
  reg  [                2:0] order_even;
  reg  [                2:0] order_odd;
  reg  [`GD_COEF_CPLX_W-1:0] coef_even;
  reg  [`GD_COEF_CPLX_W-1:0] coef_odd;

  wire                       odd_used = {step_reg, 1'b1} < loaded_reg;

  always @(*) begin
    case (step_reg)
      2'd0: begin
        order_even = window_order_reg[0];
        coef_even  = window_coef_reg[0];
        order_odd  = window_order_reg[1];
        coef_odd   = window_coef_reg[1];
      end
      2'd1: begin
        order_even = window_order_reg[2];
        coef_even  = window_coef_reg[2];
        order_odd  = window_order_reg[3];
        coef_odd   = window_coef_reg[3];
      end
      2'd2: begin
        order_even = window_order_reg[4];
        coef_even  = window_coef_reg[4];
        order_odd  = window_order_reg[5];
        coef_odd   = window_coef_reg[5];
      end
      default: begin
        order_even = window_order_reg[6];
        coef_even  = window_coef_reg[6];
        order_odd  = 3'd0;
        coef_odd   = {`GD_COEF_CPLX_W{1'b0}};
      end
    endcase
    if (!odd_used) begin
      order_odd = 3'd0;
      coef_odd  = {`GD_COEF_CPLX_W{1'b0}};
    end
  end

  wire [`GD_POWER_W-1:0] power_even;
  wire [`GD_POWER_W-1:0] delta_even;
  wire [`GD_POWER_W-1:0] power_odd;
  wire [`GD_POWER_W-1:0] delta_odd;

  gd_power_table u_table_even (
      .s_order(order_even),
      .s_entry({1'b0, entry_reg}),
      .m_power(power_even),
      .m_delta(delta_even)
  );

  gd_power_table u_table_odd (
      .s_order(order_odd),
      .s_entry({1'b0, entry_reg}),
      .m_power(power_odd),
      .m_delta(delta_odd)
  );

  // operand stage
  reg [`GD_COEF_CPLX_W-1:0] op_coef_even_reg;
  reg [`GD_COEF_CPLX_W-1:0] op_coef_odd_reg;
  reg [    `GD_POWER_W-1:0] op_power_even_reg;
  reg [    `GD_POWER_W-1:0] op_delta_even_reg;
  reg [    `GD_POWER_W-1:0] op_power_odd_reg;
  reg [    `GD_POWER_W-1:0] op_delta_odd_reg;

  always @(posedge clk) begin
    op_coef_even_reg  <= coef_even;
    op_coef_odd_reg   <= coef_odd;
    op_power_even_reg <= power_even;
    op_delta_even_reg <= delta_even;
    op_power_odd_reg  <= power_odd;
    op_delta_odd_reg  <= delta_odd;
  end

  // step tags travel beside the data
  localparam WORD_TAG_W = `GD_BRANCH_W + `GD_LUT_IDX_W;
  localparam TAG_W = 2 + WORD_TAG_W;

  reg [TAG_W-1:0] tag_pipe_reg[0:PIPE_DEPTH-1];
  wire [TAG_W-1:0] tag_in = {step_reg == {STEP_W{1'b0}}, step_last, branch_reg, entry_reg};
  integer stage;

  always @(posedge clk) begin
    if (!rst_n || s_kill) begin
      valid_pipe_reg <= {PIPE_DEPTH{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[PIPE_DEPTH-2:0], run_fire};
    end
  end

  always @(posedge clk) begin
    tag_pipe_reg[0] <= tag_in;
    for (stage = 1; stage < PIPE_DEPTH; stage = stage + 1) begin
      tag_pipe_reg[stage] <= tag_pipe_reg[stage-1];
    end
  end

  // products, two stages
  wire [PROD_W-1:0] even_value_i;
  wire [PROD_W-1:0] even_value_q;
  wire [PROD_W-1:0] even_slope_i;
  wire [PROD_W-1:0] even_slope_q;
  wire [PROD_W-1:0] odd_value_i;
  wire [PROD_W-1:0] odd_value_q;
  wire [PROD_W-1:0] odd_slope_i;
  wire [PROD_W-1:0] odd_slope_q;

  gd_lutb_lane u_lane_even (
      .clk      (clk),
      .s_coef   (op_coef_even_reg),
      .s_power  (op_power_even_reg),
      .s_delta  (op_delta_even_reg),
      .m_value_i(even_value_i),
      .m_value_q(even_value_q),
      .m_slope_i(even_slope_i),
      .m_slope_q(even_slope_q)
  );

  gd_lutb_lane u_lane_odd (
      .clk      (clk),
      .s_coef   (op_coef_odd_reg),
      .s_power  (op_power_odd_reg),
      .s_delta  (op_delta_odd_reg),
      .m_value_i(odd_value_i),
      .m_value_q(odd_value_q),
      .m_slope_i(odd_slope_i),
      .m_slope_q(odd_slope_q)
  );

  // accumulate each word, then round and saturate
  wire [VAL_W-1:0] value_i;
  wire [VAL_W-1:0] value_q;
  wire [VAL_W-1:0] slope_i;
  wire [VAL_W-1:0] slope_q;
  wire             acc_valid = valid_pipe_reg[2];
  wire             acc_first = tag_pipe_reg[2][TAG_W-1];

  gd_lutb_acc #(
      .PROD_W(PROD_W)
  ) u_acc_value_i (
      .clk    (clk),
      .s_valid(acc_valid),
      .s_first(acc_first),
      .s_even (even_value_i),
      .s_odd  (odd_value_i),
      .m_value(value_i)
  );

  gd_lutb_acc #(
      .PROD_W(PROD_W)
  ) u_acc_value_q (
      .clk    (clk),
      .s_valid(acc_valid),
      .s_first(acc_first),
      .s_even (even_value_q),
      .s_odd  (odd_value_q),
      .m_value(value_q)
  );

  gd_lutb_acc #(
      .PROD_W(PROD_W)
  ) u_acc_slope_i (
      .clk    (clk),
      .s_valid(acc_valid),
      .s_first(acc_first),
      .s_even (even_slope_i),
      .s_odd  (odd_slope_i),
      .m_value(slope_i)
  );

  gd_lutb_acc #(
      .PROD_W(PROD_W)
  ) u_acc_slope_q (
      .clk    (clk),
      .s_valid(acc_valid),
      .s_first(acc_first),
      .s_even (even_slope_q),
      .s_odd  (odd_slope_q),
      .m_value(slope_q)
  );

  // a word leaves three cycles after its last step is accumulated
  reg [WORD_TAG_W-1:0] finish_tag_reg[0:FINISH_DEPTH-1];

  wire word_done = valid_pipe_reg[3] && tag_pipe_reg[3][TAG_W-2];

  always @(posedge clk) begin
    if (!rst_n || s_kill) begin
      finish_valid_reg <= {FINISH_DEPTH{1'b0}};
      done_reg         <= 1'b0;
    end else begin
      finish_valid_reg <= {finish_valid_reg[FINISH_DEPTH-2:0], word_done};
      done_reg         <= state_reg == STATE_FLUSH && pipe_empty;
    end
  end

  always @(posedge clk) begin
    finish_tag_reg[0] <= tag_pipe_reg[3][WORD_TAG_W-1:0];
    for (stage = 1; stage < FINISH_DEPTH; stage = stage + 1) begin
      finish_tag_reg[stage] <= finish_tag_reg[stage-1];
    end
  end

  assign m_busy      = state_reg != STATE_IDLE;
  assign m_done      = done_reg;
  assign m_rd_req    = state_reg == STATE_LOAD && load_more;
  assign m_rd_column = column_reg;
  assign m_wr_en     = finish_valid_reg[FINISH_DEPTH-1];
  assign m_wr_branch = finish_tag_reg[FINISH_DEPTH-1][`GD_LUT_IDX_W+:`GD_BRANCH_W];
  assign m_wr_entry  = finish_tag_reg[FINISH_DEPTH-1][`GD_LUT_IDX_W-1:0];
  assign m_wr_data   = {slope_q, slope_i, value_q, value_i};

endmodule
