`include "gd_defs.vh"

module gd_solve_basis #(
    parameter NUM_COLS = 41,
    parameter MANT_W   = 24
) (
    input wire clk,
    input wire rst_n,

    // stream header, held by the caller for the whole stream
    input wire                   s_start,
    input wire [  `GD_ENV_W-1:0] s_env_max,
    input wire [`GD_SHIFT_W-1:0] s_shift,
    input wire [3*`GD_EXP_W-1:0] s_exp,

    // samples
    input  wire                s_valid,
    output wire                s_ready,
    input  wire [`GD_IQ_W-1:0] s_x,
    input  wire                s_clip,
    input  wire [`GD_IQ_W-1:0] s_a,
    input  wire [`GD_IQ_W-1:0] s_b,
    input  wire [`GD_IQ_W-1:0] s_e,
    input  wire                s_last,

    // column values and lane timing
    output wire [NUM_COLS*2*MANT_W-1:0] m_col,
    output wire [                  2:0] m_lane_step,
    output wire                         m_lane_valid,
    output wire                         m_lane_clear,
    output wire                         m_done,
    output wire [                 29:0] m_power_shift
);

  localparam SAMPLE_W = `GD_SAMPLE_W;
  localparam POWER_W = `GD_POWER_W;
  localparam COL_W = 2 * MANT_W;
  localparam NUM_STEPS = 7;
  localparam NUM_FILL = 5;
  localparam NUM_UNITS = 6;
  localparam NUM_DATA = 9;
  localparam NUM_POWER = 22;
  localparam POWER_ONE = 18'd131072;
  localparam SHIFT_MAX = 17;
  localparam PROD_W = SAMPLE_W + POWER_W + 1;
  localparam ROUND_SHIFT = SAMPLE_W + POWER_W - 1 - MANT_W;

  // pipeline timing in cycles after the accepting cycle
  localparam LANE_DELAY = 18;
  localparam DONE_DELAY = 28;
  localparam STEP_ISSUE = 2;
  localparam STEP_LOAD = 4;
  localparam LANE_STEP_START = 2;

  // column map of the basis table
  function integer col_stream;
    input integer col;
    begin
      if (col < 34) col_stream = 0;
      else if (col < 37) col_stream = 1;
      else if (col < 40) col_stream = 2;
      else col_stream = 3;
    end
  endfunction

  function integer col_dlag;
    input integer col;
    begin
      if (col < 7) col_dlag = 0;
      else if (col < 22) col_dlag = (col - 2) / 5;
      else if (col < 30) col_dlag = (col - 22) / 2;
      else if (col < 34) col_dlag = col - 30;
      else if (col == 36 || col == 39) col_dlag = 1;
      else col_dlag = 0;
    end
  endfunction

  function integer col_order;
    input integer col;
    begin
      if (col < 7) col_order = col + 1;
      else if (col < 22) col_order = (col - 7) % 5 + 1;
      else if (col < 30) col_order = (col % 2 == 0) ? 3 : 5;
      else if (col < 34) col_order = 3;
      else if (col == 35 || col == 38) col_order = 3;
      else col_order = 1;
    end
  endfunction

  function integer col_elag;
    input integer col;
    begin
      if (col < 22) col_elag = col_dlag(col);
      else if (col < 30) col_elag = col_dlag(col) + 1;
      else if (col < 34) col_elag = col_dlag(col) + 2;
      else col_elag = col_dlag(col);
    end
  endfunction

  function integer data_index;
    input integer col;
    begin
      case (col_stream(
          col
      ))
        0: data_index = col_dlag(col);
        1: data_index = 4 + col_dlag(col);
        2: data_index = 6 + col_dlag(col);
        default: data_index = 8;
      endcase
    end
  endfunction

  function integer power_index;
    input integer col;
    begin
      case (col_order(
          col
      ))
        2: power_index = col_elag(col);
        3: power_index = 4 + col_elag(col);
        4: power_index = 10 + col_elag(col);
        5: power_index = 14 + col_elag(col);
        6: power_index = 19;
        7: power_index = 20;
        default: power_index = 21;
      endcase
    end
  endfunction

  function [SAMPLE_W-1:0] sat_shift;
    input [SAMPLE_W-1:0] value;
    input [3:0] amount;
    reg signed [2*SAMPLE_W-1:0] wide;
    begin
      wide = $signed({{SAMPLE_W{value[SAMPLE_W-1]}}, value}) <<< amount;
      if (wide > 32767) sat_shift = 16'h7fff;
      else if (wide < -32768) sat_shift = 16'h8000;
      else sat_shift = wide[SAMPLE_W-1:0];
    end
  endfunction

  function [3:0] cap_exp;
    input [`GD_EXP_W-1:0] value;
    begin
      cap_exp = (value > 15) ? 4'd15 : value[3:0];
    end
  endfunction

  // step counters
  reg [2:0] step_reg;
  reg [2:0] lane_step_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg <= 3'd0;
      lane_step_reg <= LANE_STEP_START;
    end else begin
      step_reg <= (step_reg == NUM_STEPS - 1) ? 3'd0 : step_reg + 3'd1;
      lane_step_reg <= (lane_step_reg == NUM_STEPS - 1) ? 3'd0 : lane_step_reg + 3'd1;
    end
  end

  // stream state
  reg         run_reg;
  reg         header_reg;
  reg         last_seen_reg;
  reg  [11:0] count_reg;

  reg         ready_reg;
  reg         run_next;
  reg         header_next;
  reg         last_seen_next;

  wire        at_accept = (step_reg == 3'd0);
  wire        accept_next = (step_reg == NUM_STEPS - 1);
  wire        take_header = run_reg && header_reg && at_accept;
  wire        take_sample = s_valid && ready_reg;

  // the ready is made from the next state, so that it leaves a register
  always @(*) begin
    run_next = run_reg;
    header_next = header_reg;
    last_seen_next = last_seen_reg;
    if (s_start) begin
      run_next = 1'b1;
      header_next = 1'b1;
      last_seen_next = 1'b0;
    end else begin
      if (take_header) header_next = 1'b0;
      if (take_sample && s_last) begin
        last_seen_next = 1'b1;
        run_next = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= 1'b0;
      header_reg <= 1'b0;
      last_seen_reg <= 1'b0;
      ready_reg <= 1'b0;
      count_reg <= 12'd0;
    end else begin
      run_reg <= run_next;
      header_reg <= header_next;
      last_seen_reg <= last_seen_next;
      ready_reg <= run_next && !header_next && !last_seen_next && accept_next;
      if (s_start) count_reg <= 12'd0;
      else if (take_sample) count_reg <= count_reg + 12'd1;
    end
  end

  assign s_ready = ready_reg;

  // input registers
  reg [`GD_IQ_W-1:0] in_x_reg;
  reg [`GD_IQ_W-1:0] in_a_reg;
  reg [`GD_IQ_W-1:0] in_b_reg;
  reg [`GD_IQ_W-1:0] in_e_reg;
  reg in_clip_reg;

  always @(posedge clk) begin
    if (take_sample) begin
      in_x_reg <= s_x;
      in_clip_reg <= s_clip;
      in_a_reg <= s_a;
      in_b_reg <= s_b;
      in_e_reg <= s_e;
    end
  end

  // kind of the item in each envelope stage: bit 0 sample, bit 1 header
  reg [1:0] kind_reg[1:8];
  integer stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 1; stage <= 8; stage = stage + 1) kind_reg[stage] <= 2'b00;
    end else begin
      kind_reg[1] <= {take_header, take_sample};
      for (stage = 2; stage <= 8; stage = stage + 1) kind_reg[stage] <= kind_reg[stage-1];
    end
  end

  // envelope: squares, sum, clamp, address
  wire [3:0] exp_x = cap_exp(s_exp[0*`GD_EXP_W+:`GD_EXP_W]);
  wire [3:0] exp_a = cap_exp(s_exp[1*`GD_EXP_W+:`GD_EXP_W]);
  wire [3:0] exp_b = cap_exp(s_exp[2*`GD_EXP_W+:`GD_EXP_W]);

  reg [30:0] square_i_reg;
  reg [30:0] square_q_reg;
  reg [31:0] power_sum_reg;
  reg square_clip_reg;
  reg sum_clip_reg;
  reg [30:0] env_reg;
  reg [5:0] index_reg;
  reg [9:0] frac_reg;

  wire signed [SAMPLE_W-1:0] x_i = in_x_reg[15:0];
  wire signed [SAMPLE_W-1:0] x_q = in_x_reg[31:16];
  wire [32:0] header_bound = 33'd1 << (31 - 2 * exp_x);
  wire [30:0] header_env = (header_bound > {2'b00, s_env_max}) ? s_env_max : header_bound[30:0];
  wire [30:0] power_env = power_sum_reg[31] ? `GD_ENV_MAX : power_sum_reg[30:0];
  wire [37:0] env_shifted = {7'd0, env_reg} << s_shift;

  always @(posedge clk) begin
    square_i_reg <= x_i * x_i;
    square_q_reg <= x_q * x_q;
    power_sum_reg <= square_i_reg + square_q_reg;
    square_clip_reg <= in_clip_reg;
    sum_clip_reg <= square_clip_reg;

    // a clipped sample takes the clip level, the others their own power, as the actuator does
    if (kind_reg[3][1]) env_reg <= header_env;
    else if (sum_clip_reg) env_reg <= s_env_max;
    else env_reg <= power_env;

    if (env_shifted > 38'h007fffffff) begin
      index_reg <= 6'd63;
      frac_reg  <= 10'd1023;
    end else begin
      index_reg <= env_shifted[30:25];
      frac_reg  <= env_shifted[24:15];
    end
  end

  // data shifted by the stream exponents
  reg [`GD_IQ_W-1:0] shifted_x_reg;
  reg [`GD_IQ_W-1:0] shifted_a_reg;
  reg [`GD_IQ_W-1:0] shifted_b_reg;
  reg [`GD_IQ_W-1:0] shifted_e_reg;

  always @(posedge clk) begin
    shifted_x_reg <= {sat_shift(in_x_reg[31:16], exp_x), sat_shift(in_x_reg[15:0], exp_x)};
    shifted_a_reg <= {sat_shift(in_a_reg[31:16], exp_a), sat_shift(in_a_reg[15:0], exp_a)};
    shifted_b_reg <= {sat_shift(in_b_reg[31:16], exp_b), sat_shift(in_b_reg[15:0], exp_b)};
    shifted_e_reg <= in_e_reg;
  end

  // interpolated powers of orders 2 to 7
  reg [        4:0] power_shift_reg [2:7];
  reg [POWER_W-1:0] scaled_power_reg[2:7];

  genvar order;
  generate
    for (order = 2; order <= 7; order = order + 1) begin : g_order
      wire [POWER_W-1:0] table_power;
      wire [POWER_W-1:0] table_delta;
      reg  [POWER_W-1:0] base_reg;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [       27:0] slope = table_delta * frac_reg;
      /* verilator lint_on UNUSEDSIGNAL */
      reg  [POWER_W-1:0] slope_reg;
      reg  [POWER_W-1:0] interp_reg;
      localparam [2:0] ORDER_CODE = order - 1;
      wire [34:0] shifted = {17'd0, interp_reg} << power_shift_reg[order];

      gd_power_table u_table (
          .s_order(ORDER_CODE),
          .s_entry({1'b0, index_reg}),
          .m_power(table_power),
          .m_delta(table_delta)
      );

      always @(posedge clk) begin
        base_reg   <= table_power;
        slope_reg  <= slope[27:10];
        interp_reg <= base_reg + slope_reg;
        if (kind_reg[7][1]) scaled_power_reg[order] <= interp_reg;
        else if (shifted > {17'd0, POWER_ONE}) scaled_power_reg[order] <= POWER_ONE;
        else scaled_power_reg[order] <= shifted[POWER_W-1:0];
      end

      // header item: largest shift that keeps the bound within 1.0
      always @(posedge clk) begin
        if (!rst_n) begin
          power_shift_reg[order] <= 5'd0;
        end else if (kind_reg[8][1]) begin
          power_shift_reg[order] <= (scaled_power_reg[order] == 18'd0) ? SHIFT_MAX[4:0] :
              SHIFT_MAX[4:0] - bound_bits_of_scaled(scaled_power_reg[order]);
        end
      end

      assign m_power_shift[(order-2)*5+:5] = power_shift_reg[order];
    end
  endgenerate

  function [4:0] bound_bits_of_scaled;
    input [POWER_W-1:0] value;
    reg [POWER_W-1:0] less_one;
    integer bit_index;
    begin
      less_one = value - 18'd1;
      bound_bits_of_scaled = 5'd0;
      for (bit_index = 0; bit_index < POWER_W; bit_index = bit_index + 1) begin
        if (less_one[bit_index]) bound_bits_of_scaled = bit_index[4:0] + 5'd1;
      end
    end
  endfunction

  // delay lines, committed one cycle after the powers are scaled
  reg [`GD_IQ_W-1:0] data_reg[0:NUM_DATA-1];
  reg [POWER_W-1:0] power_reg[0:NUM_POWER-1];
  wire commit = kind_reg[8][0];

  always @(posedge clk) begin
    if (commit) begin
      data_reg[3]   <= data_reg[2];
      data_reg[2]   <= data_reg[1];
      data_reg[1]   <= data_reg[0];
      data_reg[0]   <= shifted_x_reg;
      data_reg[5]   <= data_reg[4];
      data_reg[4]   <= shifted_a_reg;
      data_reg[7]   <= data_reg[6];
      data_reg[6]   <= shifted_b_reg;
      data_reg[8]   <= shifted_e_reg;

      power_reg[3]  <= power_reg[2];
      power_reg[2]  <= power_reg[1];
      power_reg[1]  <= power_reg[0];
      power_reg[0]  <= scaled_power_reg[2];
      power_reg[9]  <= power_reg[8];
      power_reg[8]  <= power_reg[7];
      power_reg[7]  <= power_reg[6];
      power_reg[6]  <= power_reg[5];
      power_reg[5]  <= power_reg[4];
      power_reg[4]  <= scaled_power_reg[3];
      power_reg[13] <= power_reg[12];
      power_reg[12] <= power_reg[11];
      power_reg[11] <= power_reg[10];
      power_reg[10] <= scaled_power_reg[4];
      power_reg[18] <= power_reg[17];
      power_reg[17] <= power_reg[16];
      power_reg[16] <= power_reg[15];
      power_reg[15] <= power_reg[14];
      power_reg[14] <= scaled_power_reg[5];
      power_reg[19] <= scaled_power_reg[6];
      power_reg[20] <= scaled_power_reg[7];
    end
    power_reg[21] <= POWER_ONE;
  end

  // column units, six per slot over seven slots
  wire [2:0] issue_slot = (step_reg >= STEP_ISSUE) ? step_reg - STEP_ISSUE :
      step_reg + NUM_STEPS - STEP_ISSUE;
  reg [2:0] product_slot_reg;
  reg [2:0] round_slot_reg;
  reg [COL_W-1:0] col_next_reg[0:NUM_COLS-1];
  reg [COL_W-1:0] col_cur_reg[0:NUM_COLS-1];

  always @(posedge clk) begin
    product_slot_reg <= issue_slot;
    round_slot_reg   <= product_slot_reg;
  end

  reg        [`GD_IQ_W-1:0] operand_data_reg [0:NUM_UNITS-1];
  reg        [ POWER_W-1:0] operand_power_reg[0:NUM_UNITS-1];
  reg signed [  PROD_W-1:0] product_i_reg    [0:NUM_UNITS-1];
  reg signed [  PROD_W-1:0] product_q_reg    [0:NUM_UNITS-1];
  integer                   issue_unit;
  integer                   issue_index;
  integer                   mult_unit;
  integer                   write_unit;
  integer                   write_index;

  always @(posedge clk) begin
    for (issue_unit = 0; issue_unit < NUM_UNITS; issue_unit = issue_unit + 1) begin
      operand_data_reg[issue_unit]  <= 32'd0;
      operand_power_reg[issue_unit] <= 18'd0;
      for (issue_index = 0; issue_index < NUM_STEPS; issue_index = issue_index + 1) begin
        if (issue_index * NUM_UNITS + issue_unit < NUM_COLS &&
            {29'd0, issue_slot} == issue_index) begin
          operand_data_reg[issue_unit] <= data_reg[data_index(issue_index*NUM_UNITS+issue_unit)];
          operand_power_reg[issue_unit] <= power_reg[power_index(issue_index*NUM_UNITS+issue_unit)];
        end
      end
    end
  end

  always @(posedge clk) begin
    for (mult_unit = 0; mult_unit < NUM_UNITS; mult_unit = mult_unit + 1) begin
      product_i_reg[mult_unit] <= $signed(
          operand_data_reg[mult_unit][15:0]
      ) * $signed(
          {1'b0, operand_power_reg[mult_unit]}
      );
      product_q_reg[mult_unit] <= $signed(
          operand_data_reg[mult_unit][31:16]
      ) * $signed(
          {1'b0, operand_power_reg[mult_unit]}
      );
    end
  end

  always @(posedge clk) begin
    for (write_unit = 0; write_unit < NUM_UNITS; write_unit = write_unit + 1) begin
      for (write_index = 0; write_index < NUM_STEPS; write_index = write_index + 1) begin
        if (write_index * NUM_UNITS + write_unit < NUM_COLS &&
            {29'd0, round_slot_reg} == write_index) begin
          col_next_reg[write_index*NUM_UNITS+write_unit] <= {
            round_mant(product_q_reg[write_unit]), round_mant(product_i_reg[write_unit])
          };
        end
      end
    end
  end

  function [MANT_W-1:0] round_mant;
    input signed [PROD_W-1:0] product;
    reg signed [PROD_W:0] rounded;
    begin
      rounded = ($signed({product[PROD_W-1], product}) + (1 << (ROUND_SHIFT - 1))) >>> ROUND_SHIFT;
      if (rounded > (1 << (MANT_W - 1)) - 1) round_mant = {1'b0, {(MANT_W - 1) {1'b1}}};
      else if (rounded < -(1 << (MANT_W - 1))) round_mant = {1'b1, {(MANT_W - 1) {1'b0}}};
      else round_mant = rounded[MANT_W-1:0];
    end
  endfunction

  // column set handed to the lanes once per period
  integer col_index;

  always @(posedge clk) begin
    if (step_reg == STEP_LOAD) begin
      for (col_index = 0; col_index < NUM_COLS; col_index = col_index + 1) begin
        col_cur_reg[col_index] <= col_next_reg[col_index];
      end
    end
  end

  genvar col_out;
  generate
    for (col_out = 0; col_out < NUM_COLS; col_out = col_out + 1) begin : g_col_out
      assign m_col[col_out*COL_W+:COL_W] = col_cur_reg[col_out];
    end
  endgenerate

  // lane flags: accumulate or clear for the period of each sample
  reg  [LANE_DELAY-1:0] acc_delay_reg;
  reg  [LANE_DELAY-1:0] fill_delay_reg;
  reg  [DONE_DELAY-1:0] done_delay_reg;
  reg                   lane_valid_reg;
  reg                   lane_clear_reg;
  wire                  is_fill = (count_reg < NUM_FILL);

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_delay_reg  <= {LANE_DELAY{1'b0}};
      fill_delay_reg <= {LANE_DELAY{1'b0}};
      done_delay_reg <= {DONE_DELAY{1'b0}};
      lane_valid_reg <= 1'b0;
      lane_clear_reg <= 1'b0;
    end else begin
      acc_delay_reg  <= {acc_delay_reg[LANE_DELAY-2:0], take_sample && !is_fill};
      fill_delay_reg <= {fill_delay_reg[LANE_DELAY-2:0], take_sample && is_fill};
      done_delay_reg <= {done_delay_reg[DONE_DELAY-2:0], take_sample && s_last};
      if (step_reg == STEP_LOAD) begin
        lane_valid_reg <= acc_delay_reg[LANE_DELAY-1];
        lane_clear_reg <= fill_delay_reg[LANE_DELAY-1];
      end
    end
  end

  assign m_lane_step = lane_step_reg;
  assign m_lane_valid = lane_valid_reg;
  assign m_lane_clear = lane_clear_reg;
  assign m_done = done_delay_reg[DONE_DELAY-1];

endmodule
