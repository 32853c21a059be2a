module gd_lutb_acc #(
    parameter PROD_W = 50
) (
    input  wire              clk,
    input  wire              s_valid,
    input  wire              s_first,
    input  wire [PROD_W-1:0] s_even,
    input  wire [PROD_W-1:0] s_odd,
    output wire [      15:0] m_value
);

  localparam ACC_W = 53;
  localparam SPLIT = 27;
  localparam HIGH_W = ACC_W - SPLIT;
  localparam VAL_W = 16;

  // the rounding half is the start value, so the sum only needs its top bits
  localparam [ACC_W-1:0] ROUND_BIAS = 1 << (SPLIT - 1);
  localparam signed [HIGH_W-1:0] VAL_MAX = (1 << (VAL_W - 1)) - 1;
  localparam signed [HIGH_W-1:0] VAL_MIN = -(1 << (VAL_W - 1));

  wire [ACC_W-1:0] even = {{(ACC_W - PROD_W) {s_even[PROD_W-1]}}, s_even};
  wire [ACC_W-1:0] odd = {{(ACC_W - PROD_W) {s_odd[PROD_W-1]}}, s_odd};

  function [ACC_W-2:0] majority;
    input [ACC_W-2:0] a;
    input [ACC_W-2:0] b;
    input [ACC_W-2:0] c;
    begin
      majority = (a & b) | (a & c) | (b & c);
    end
  endfunction

  // carry-save accumulation, exact modulo 2^53
  reg [ACC_W-1:0] sum_reg;
  reg [ACC_W-1:0] carry_reg;

  wire [ACC_W-1:0] prior_sum = s_first ? ROUND_BIAS : sum_reg;
  wire [ACC_W-1:0] prior_carry = s_first ? {ACC_W{1'b0}} : carry_reg;
  wire [ACC_W-1:0] level_sum = prior_sum ^ prior_carry ^ even;
  wire [ACC_W-2:0] level_carry = majority(
      prior_sum[ACC_W-2:0], prior_carry[ACC_W-2:0], even[ACC_W-2:0]
  );
  wire [ACC_W-1:0] level_shifted = {level_carry, 1'b0};
  wire [ACC_W-1:0] next_sum = level_sum ^ level_shifted ^ odd;
  wire [ACC_W-2:0] next_carry = majority(
      level_sum[ACC_W-2:0], level_shifted[ACC_W-2:0], odd[ACC_W-2:0]
  );

  always @(posedge clk) begin
    if (s_valid) begin
      sum_reg   <= next_sum;
      carry_reg <= {next_carry, 1'b0};
    end
  end

  // resolve, low half first
  reg [   SPLIT:0] low_reg;
  reg [HIGH_W-1:0] high_sum_reg;
  reg [HIGH_W-1:0] high_carry_reg;

  always @(posedge clk) begin
    low_reg        <= {1'b0, sum_reg[SPLIT-1:0]} + {1'b0, carry_reg[SPLIT-1:0]};
    high_sum_reg   <= sum_reg[ACC_W-1:SPLIT];
    high_carry_reg <= carry_reg[ACC_W-1:SPLIT];
  end

  reg signed [HIGH_W-1:0] rounded_reg;

  always @(posedge clk) begin
    rounded_reg <= high_sum_reg + high_carry_reg + {{(HIGH_W - 1) {1'b0}}, low_reg[SPLIT]};
  end

  // saturate
  reg [VAL_W-1:0] value_reg;

  always @(posedge clk) begin
    if (rounded_reg > VAL_MAX) begin
      value_reg <= VAL_MAX[VAL_W-1:0];
    end else if (rounded_reg < VAL_MIN) begin
      value_reg <= VAL_MIN[VAL_W-1:0];
    end else begin
      value_reg <= rounded_reg[VAL_W-1:0];
    end
  end

  // the low bits only carry into the result
  wire unused_low = &{1'b0, low_reg[SPLIT-1:0]};

  assign m_value = value_reg;

endmodule
