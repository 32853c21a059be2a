module gd_solve_fetch #(
    parameter NUM_COLS = 41,
    parameter ACC_W    = 61,
    parameter FX_W     = 34
) (
    input wire clk,
    input wire rst_n,
    input wire s_start,

    // scaling from the preparation
    input wire [   NUM_COLS*8-1:0] s_shift_u,
    input wire [   NUM_COLS*8-1:0] s_shift_r,
    input wire [NUM_COLS*FX_W-1:0] s_diag_u,
    input wire [NUM_COLS*FX_W-1:0] s_diag_r,
    input wire [     NUM_COLS-2:0] s_keep,

    // store read
    output wire               m_rd_en,
    output wire [        9:0] m_rd_entry,
    input  wire               s_rd_valid,
    input  wire [2*ACC_W-1:0] s_rd_data,

    // scaled sums into the queues of the units, released as the units pop them
    input  wire [       7:0] s_pop,
    output wire              m_push,
    output wire [       2:0] m_push_unit,
    output wire [2*FX_W-1:0] m_push_data
);

  localparam NUM_UNITS = 8;
  localparam NUM_FACT = NUM_COLS - 1;
  localparam CPX_W = 2 * FX_W;
  localparam FIFO_DEPTH = 8;
  localparam [FX_W-1:0] FX_MAX = {1'b0, {(FX_W - 1) {1'b1}}};
  localparam [FX_W-1:0] FX_MIN = {1'b1, {(FX_W - 1) {1'b0}}};

  // sum value * 2^shift, saturated to the fixed-point word
  function [FX_W-1:0] scale_entry;
    input [ACC_W-1:0] value;
    input signed [7:0] shift;
    reg signed [ACC_W+31:0] wide;
    begin
      if (shift >= 0) begin
        wide = $signed({{32{value[ACC_W-1]}}, value}) <<< shift[4:0];
        if (shift > 31)
          wide = value[ACC_W-1] ? {1'b1, {(ACC_W + 31) {1'b0}}} : {1'b0, {(ACC_W + 31) {1'b1}}};
      end else if (shift < -62) begin
        wide = {(ACC_W + 32) {value[ACC_W-1]}};
      end else begin
        wide = $signed({{32{value[ACC_W-1]}}, value}) >>> (-shift);
      end
      if (wide > $signed({{(ACC_W + 32 - FX_W) {1'b0}}, FX_MAX})) scale_entry = FX_MAX;
      else if (wide < $signed({{(ACC_W + 32 - FX_W) {1'b1}}, FX_MIN})) scale_entry = FX_MIN;
      else scale_entry = wide[FX_W-1:0];
    end
  endfunction

  integer unit;

  // sums in job order: column by column, the unregularized pass first

  reg pf_run_reg;
  reg pf_pass_reg;
  reg [5:0] pf_col_reg;
  reg [5:0] pf_row_reg;
  reg [9:0] pf_entry_reg;
  reg [9:0] pf_diag_entry_reg;
  reg [3:0] a_credit_reg[0:NUM_UNITS-1];

  // index space padded to 64 columns
  wire [64*8-1:0] shift_r_pad = {{((64 - NUM_COLS) * 8) {1'b0}}, s_shift_r};
  wire [64*8-1:0] shift_u_pad = {{((64 - NUM_COLS) * 8) {1'b0}}, s_shift_u};
  wire [64*FX_W-1:0] diag_r_pad = {{((64 - NUM_COLS) * FX_W) {1'b0}}, s_diag_r};
  wire [64*FX_W-1:0] diag_u_pad = {{((64 - NUM_COLS) * FX_W) {1'b0}}, s_diag_u};
  wire [63:0] keep_pad = {{(65 - NUM_COLS) {1'b0}}, s_keep};

  wire [5:0] pf_last_row = pf_pass_reg ? 6'd40 : 6'd39;
  wire [2:0] pf_unit = pf_row_reg[2:0];
  wire pf_issue = pf_run_reg && a_credit_reg[pf_unit] < FIFO_DEPTH;

  wire signed [7:0] pf_shift_row = pf_pass_reg ? shift_r_pad[pf_row_reg*8+:8] :
      shift_u_pad[pf_row_reg*8+:8];
  wire signed [7:0] pf_shift_col = pf_pass_reg ? shift_r_pad[pf_col_reg*8+:8] :
      shift_u_pad[pf_col_reg*8+:8];
  wire pf_row_keep = (pf_row_reg == 6'd40) || keep_pad[pf_row_reg];
  wire pf_zero = !pf_row_keep || !keep_pad[pf_col_reg];
  wire pf_diag = (pf_row_reg == pf_col_reg);
  wire [FX_W-1:0] pf_diag_value = pf_pass_reg ? diag_r_pad[pf_col_reg*FX_W+:FX_W] :
      diag_u_pad[pf_col_reg*FX_W+:FX_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      pf_run_reg <= 1'b0;
      pf_pass_reg <= 1'b0;
      pf_col_reg <= 6'd0;
      pf_row_reg <= 6'd0;
      pf_entry_reg <= 10'd0;
      pf_diag_entry_reg <= 10'd0;
    end else if (s_start) begin
      pf_run_reg <= 1'b1;
      pf_pass_reg <= 1'b0;
      pf_col_reg <= 6'd0;
      pf_row_reg <= 6'd0;
      pf_entry_reg <= 10'd0;
      pf_diag_entry_reg <= 10'd0;
    end else if (pf_issue) begin
      if (pf_row_reg == pf_last_row) begin
        if (!pf_pass_reg) begin
          pf_pass_reg  <= 1'b1;
          pf_row_reg   <= pf_col_reg;
          pf_entry_reg <= pf_diag_entry_reg;
        end else if (pf_col_reg == NUM_FACT - 1) begin
          pf_run_reg <= 1'b0;
        end else begin
          pf_pass_reg <= 1'b0;
          pf_col_reg <= pf_col_reg + 6'd1;
          pf_row_reg <= pf_col_reg + 6'd1;
          pf_entry_reg <= pf_diag_entry_reg + {4'd0, pf_col_reg} + 10'd2;
          pf_diag_entry_reg <= pf_diag_entry_reg + {4'd0, pf_col_reg} + 10'd2;
        end
      end else begin
        pf_row_reg   <= pf_row_reg + 6'd1;
        pf_entry_reg <= pf_entry_reg + {4'd0, pf_row_reg} + 10'd1;
      end
    end
  end

  assign m_rd_en = pf_issue;
  assign m_rd_entry = pf_entry_reg;

  // side band for the store read, three cycles in the store and one in each register at the
  // ports of gd_solve_chol
  localparam RD_DELAY = 5;
  reg        [     2:0] pf_unit_reg [0:RD_DELAY-1];
  reg                   pf_diag_reg [0:RD_DELAY-1];
  reg                   pf_zero_reg [0:RD_DELAY-1];
  reg signed [     7:0] pf_shift_reg[0:RD_DELAY-1];
  reg        [FX_W-1:0] pf_value_reg[0:RD_DELAY-1];
  integer               stage;

  always @(posedge clk) begin
    pf_unit_reg[0]  <= pf_unit;
    pf_diag_reg[0]  <= pf_diag;
    pf_zero_reg[0]  <= pf_zero;
    pf_shift_reg[0] <= pf_shift_row + pf_shift_col;
    pf_value_reg[0] <= pf_diag_value;
    for (stage = 1; stage < RD_DELAY; stage = stage + 1) begin
      pf_unit_reg[stage]  <= pf_unit_reg[stage-1];
      pf_diag_reg[stage]  <= pf_diag_reg[stage-1];
      pf_zero_reg[stage]  <= pf_zero_reg[stage-1];
      pf_shift_reg[stage] <= pf_shift_reg[stage-1];
      pf_value_reg[stage] <= pf_value_reg[stage-1];
    end
  end

  // scaled entry into the unit queue
  reg             conv_valid_reg;
  reg [      2:0] conv_unit_reg;
  reg [CPX_W-1:0] conv_data_reg;

  always @(posedge clk) begin
    if (!rst_n) conv_valid_reg <= 1'b0;
    else conv_valid_reg <= s_rd_valid;
    conv_unit_reg <= pf_unit_reg[RD_DELAY-1];
    if (pf_diag_reg[RD_DELAY-1]) begin
      conv_data_reg <= {{FX_W{1'b0}}, pf_value_reg[RD_DELAY-1]};
    end else if (pf_zero_reg[RD_DELAY-1]) begin
      conv_data_reg <= {CPX_W{1'b0}};
    end else begin
      conv_data_reg <= {
        scale_entry(s_rd_data[2*ACC_W-1:ACC_W], pf_shift_reg[RD_DELAY-1]),
        scale_entry(s_rd_data[ACC_W-1:0], pf_shift_reg[RD_DELAY-1])
      };
    end
  end
  always @(posedge clk) begin
    if (!rst_n) begin
      for (unit = 0; unit < NUM_UNITS; unit = unit + 1) a_credit_reg[unit] <= 4'd0;
    end else begin
      for (unit = 0; unit < NUM_UNITS; unit = unit + 1) begin
        a_credit_reg[unit] <= a_credit_reg[unit] + {3'd0, pf_issue && pf_unit == unit[2:0]} -
            {3'd0, s_pop[unit]};
      end
    end
  end

  assign m_push = conv_valid_reg;
  assign m_push_unit = conv_unit_reg;
  assign m_push_data = conv_data_reg;

endmodule
