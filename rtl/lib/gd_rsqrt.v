module gd_rsqrt (
    input         clk,
    input  [31:0] s_value,
    output [17:0] m_mant,
    output [ 3:0] m_exp
);

  localparam [6:0] ZERO_INDEX = 7'd32;
  localparam [3:0] ZERO_EXP = 4'd15;

  reg     [ 6:0] index;
  reg     [ 3:0] exponent;
  reg     [ 6:0] norm_index_reg;
  reg     [ 3:0] norm_exp_reg;
  reg     [17:0] mant_reg;
  reg     [ 3:0] exp_reg;
  wire    [17:0] table_value;
  wire    [36:0] padded = {s_value, 5'b00000};
  integer        pair;

  // the highest nonzero bit pair sets the exponent and the table index
  always @(*) begin
    index    = ZERO_INDEX;
    exponent = ZERO_EXP;
    for (pair = 0; pair < 16; pair = pair + 1) begin
      if (s_value[2*pair+:2] != 2'b00) begin
        index    = padded[2*pair+6-:7];
        exponent = 4'd15 - pair[3:0];
      end
    end
  end

  // stage 1: normalize
  always @(posedge clk) begin
    norm_index_reg <= index;
    norm_exp_reg   <= exponent;
  end

  gd_rsqrt_table u_table (
      .s_index(norm_index_reg),
      .m_value(table_value)
  );

  // stage 2: table read
  always @(posedge clk) begin
    mant_reg <= table_value;
    exp_reg  <= norm_exp_reg;
  end

  assign m_mant = mant_reg;
  assign m_exp  = exp_reg;

endmodule
