module gd_align_mul #(
    parameter A_W = 25,
    parameter B_W = 25
) (
    input  wire                      clk,
    input  wire signed [    A_W-1:0] s_a,
    input  wire signed [    B_W-1:0] s_b,
    output wire signed [A_W+B_W-1:0] m_product
);

  // the multiplier is split in two halves of b so each stage stays near a 16x16 delay
  localparam LOW_W = B_W / 2;
  localparam HIGH_W = B_W - LOW_W;
  localparam PRODUCT_W = A_W + B_W;

  wire signed [    HIGH_W-1:0] b_high = s_b[B_W-1:LOW_W];
  wire signed [       LOW_W:0] b_low = {1'b0, s_b[LOW_W-1:0]};

  reg signed  [A_W+HIGH_W-1:0] high_reg;
  reg signed  [   A_W+LOW_W:0] low_reg;
  reg signed  [ PRODUCT_W-1:0] product_reg;

  wire signed [ PRODUCT_W-1:0] high_wide = {high_reg, {LOW_W{1'b0}}};
  wire signed [ PRODUCT_W-1:0] low_wide = {{(HIGH_W - 1) {low_reg[A_W+LOW_W]}}, low_reg};

  always @(posedge clk) begin
    high_reg    <= s_a * b_high;
    low_reg     <= s_a * b_low;
    product_reg <= high_wide + low_wide;
  end

  assign m_product = product_reg;

endmodule
