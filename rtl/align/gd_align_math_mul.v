module gd_align_math_mul #(
    parameter A_W = 25,
    parameter B_W = 25
) (
    input  wire                      clk,
    input  wire signed [    A_W-1:0] s_a,
    input  wire signed [    B_W-1:0] s_b,
    output wire signed [A_W+B_W-1:0] m_product
);

  // four partial products of half width, then the sum in pieces of about 24 bits
  localparam LOW_W = B_W / 2;
  localparam A_HIGH_W = A_W - LOW_W;
  localparam B_HIGH_W = B_W - LOW_W;
  localparam PRODUCT_W = A_W + B_W;
  localparam HH_W = A_HIGH_W + B_HIGH_W;
  localparam HL_W = A_HIGH_W + LOW_W + 1;
  localparam LH_W = B_HIGH_W + LOW_W + 1;
  localparam LL_W = 2 * LOW_W;
  localparam MID_W = ((HL_W > LH_W) ? HL_W : LH_W) + 1;
  localparam UPPER_W = PRODUCT_W - LL_W;

  wire signed [A_HIGH_W-1:0] a_high = s_a[A_W-1:LOW_W];
  wire signed [B_HIGH_W-1:0] b_high = s_b[B_W-1:LOW_W];
  wire signed [LOW_W:0] a_low = {1'b0, s_a[LOW_W-1:0]};
  wire signed [LOW_W:0] b_low = {1'b0, s_b[LOW_W-1:0]};

  reg signed [HH_W-1:0] hh_reg;
  reg signed [HL_W-1:0] hl_reg;
  reg signed [LH_W-1:0] lh_reg;
  reg [LL_W-1:0] ll_reg;
  reg signed [HH_W-1:0] hh_mid_reg;
  reg signed [MID_W-1:0] mid_reg;
  reg [LL_W-1:0] ll_mid_reg;
  reg signed [UPPER_W-1:0] upper_reg;
  reg [LL_W:0] lower_reg;
  reg signed [PRODUCT_W-1:0] product_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [2*LOW_W+1:0] ll_full = a_low * b_low;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [MID_W-1:0] hl_wide = {{(MID_W - HL_W) {hl_reg[HL_W-1]}}, hl_reg};
  wire signed [MID_W-1:0] lh_wide = {{(MID_W - LH_W) {lh_reg[LH_W-1]}}, lh_reg};
  wire signed [UPPER_W-1:0] hh_upper = {{(UPPER_W - HH_W) {hh_mid_reg[HH_W-1]}}, hh_mid_reg};
  wire signed [UPPER_W-1:0] mid_upper = {
    {(UPPER_W - MID_W + LOW_W) {mid_reg[MID_W-1]}}, mid_reg[MID_W-1:LOW_W]
  };
  wire signed [UPPER_W-1:0] carry_upper = {{(UPPER_W - 1) {1'b0}}, lower_reg[LL_W]};

  always @(posedge clk) begin
    hh_reg      <= a_high * b_high;
    hl_reg      <= a_high * b_low;
    lh_reg      <= a_low * b_high;
    ll_reg      <= ll_full[LL_W-1:0];

    hh_mid_reg  <= hh_reg;
    mid_reg     <= hl_wide + lh_wide;
    ll_mid_reg  <= ll_reg;

    upper_reg   <= hh_upper + mid_upper;
    lower_reg   <= {1'b0, ll_mid_reg} + {1'b0, mid_reg[LOW_W-1:0], {LOW_W{1'b0}}};

    product_reg <= {upper_reg + carry_upper, lower_reg[LL_W-1:0]};
  end

  assign m_product = product_reg;

endmodule
