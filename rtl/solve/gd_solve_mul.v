module gd_solve_mul #(
    parameter A_W = 34,
    parameter B_W = 34
) (
    input  wire               clk,
    input  wire [    A_W-1:0] s_a,
    input  wire [    B_W-1:0] s_b,
    output wire [A_W+B_W-1:0] m_product
);

  // signed operands split into a signed high half and an unsigned low half
  localparam A_LO_W = A_W / 2;
  localparam B_LO_W = B_W / 2;
  localparam A_HI_W = A_W - A_LO_W;
  localparam B_HI_W = B_W - B_LO_W;
  localparam P_W = A_W + B_W;
  localparam HH_W = A_HI_W + B_HI_W;
  localparam LL_W = A_LO_W + B_LO_W;
  localparam HL_W = A_HI_W + B_LO_W + 1;
  localparam LH_W = A_LO_W + B_HI_W + 1;

  wire signed [A_HI_W-1:0] a_hi = s_a[A_W-1:A_LO_W];
  wire signed [  A_LO_W:0] a_lo = {1'b0, s_a[A_LO_W-1:0]};
  wire signed [B_HI_W-1:0] b_hi = s_b[B_W-1:B_LO_W];
  wire signed [  B_LO_W:0] b_lo = {1'b0, s_b[B_LO_W-1:0]};

  // partial products
  reg signed  [  HH_W-1:0] hh_reg;
  reg signed  [  HL_W-1:0] hl_reg;
  reg signed  [  LH_W-1:0] lh_reg;
  reg         [  LL_W-1:0] ll_reg;

  always @(posedge clk) begin
    hh_reg <= a_hi * b_hi;
    hl_reg <= a_hi * b_lo;
    lh_reg <= a_lo * b_hi;
    ll_reg <= s_a[A_LO_W-1:0] * s_b[B_LO_W-1:0];
  end

  // the sum split at LL_W: the low bits with their carries, and the high bits with the
  // upper parts of the cross terms, so that no stage holds the whole add
  localparam HL_TOP_W = HL_W - B_LO_W;
  localparam LH_TOP_W = LH_W - A_LO_W;

  wire [LL_W-1:0] hl_low = {hl_reg[B_LO_W-1:0], {A_LO_W{1'b0}}};
  wire [LL_W-1:0] lh_low = {lh_reg[A_LO_W-1:0], {B_LO_W{1'b0}}};
  wire [HH_W-1:0] hl_high = {{(HH_W - HL_TOP_W) {hl_reg[HL_W-1]}}, hl_reg[HL_W-1:B_LO_W]};
  wire [HH_W-1:0] lh_high = {{(HH_W - LH_TOP_W) {lh_reg[LH_W-1]}}, lh_reg[LH_W-1:A_LO_W]};

  reg  [LL_W+1:0] low_reg;
  reg  [HH_W-1:0] high_reg;

  always @(posedge clk) begin
    low_reg  <= {2'b00, ll_reg} + {2'b00, hl_low} + {2'b00, lh_low};
    high_reg <= hh_reg + hl_high + lh_high;
  end

  // carries into the high bits
  reg [P_W-1:0] product_reg;

  always @(posedge clk) begin
    product_reg <= {high_reg + {{(HH_W - 2) {1'b0}}, low_reg[LL_W+1:LL_W]}, low_reg[LL_W-1:0]};
  end

  assign m_product = product_reg;

endmodule
