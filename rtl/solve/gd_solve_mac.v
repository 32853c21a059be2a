module gd_solve_mac #(
    parameter FX_W  = 34,
    parameter TAG_W = 14
) (
    input wire clk,
    input wire rst_n,

    // one term a * conj(b) per cycle
    input wire              s_valid,
    input wire              s_first,
    input wire              s_last,
    input wire [2*FX_W-1:0] s_a,
    input wire [2*FX_W-1:0] s_b,
    input wire [ TAG_W-1:0] s_tag,

    // sum of a dot product, 38 fraction bits
    output wire             m_valid,
    output wire [     47:0] m_sum_i,
    output wire [     47:0] m_sum_q,
    output wire [TAG_W-1:0] m_tag
);

  localparam PROD_W = 2 * FX_W;
  localparam DROP = 22;
  localparam TERM_W = PROD_W - DROP;
  localparam ACC_W = 48;
  localparam MUL_DELAY = 3;

  reg     [2*FX_W-1:0] a_reg;
  reg     [2*FX_W-1:0] b_reg;
  reg     [       2:0] flag_reg[0:MUL_DELAY];
  reg     [ TAG_W-1:0] tag_reg [0:MUL_DELAY];
  integer              stage;

  always @(posedge clk) begin
    a_reg <= s_a;
    b_reg <= s_b;
    tag_reg[0] <= s_tag;
    for (stage = 1; stage <= MUL_DELAY; stage = stage + 1) tag_reg[stage] <= tag_reg[stage-1];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 0; stage <= MUL_DELAY; stage = stage + 1) flag_reg[stage] <= 3'b000;
    end else begin
      flag_reg[0] <= {s_last, s_first, s_valid};
      for (stage = 1; stage <= MUL_DELAY; stage = stage + 1) flag_reg[stage] <= flag_reg[stage-1];
    end
  end

  // four real products
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PROD_W-1:0] ii;
  wire [PROD_W-1:0] qq;
  wire [PROD_W-1:0] qi;
  wire [PROD_W-1:0] iq;
  /* verilator lint_on UNUSEDSIGNAL */

  gd_solve_mul #(
      .A_W(FX_W),
      .B_W(FX_W)
  ) u_mul_ii (
      .clk      (clk),
      .s_a      (a_reg[FX_W-1:0]),
      .s_b      (b_reg[FX_W-1:0]),
      .m_product(ii)
  );

  gd_solve_mul #(
      .A_W(FX_W),
      .B_W(FX_W)
  ) u_mul_qq (
      .clk      (clk),
      .s_a      (a_reg[2*FX_W-1:FX_W]),
      .s_b      (b_reg[2*FX_W-1:FX_W]),
      .m_product(qq)
  );

  gd_solve_mul #(
      .A_W(FX_W),
      .B_W(FX_W)
  ) u_mul_qi (
      .clk      (clk),
      .s_a      (a_reg[2*FX_W-1:FX_W]),
      .s_b      (b_reg[FX_W-1:0]),
      .m_product(qi)
  );

  gd_solve_mul #(
      .A_W(FX_W),
      .B_W(FX_W)
  ) u_mul_iq (
      .clk      (clk),
      .s_a      (a_reg[FX_W-1:0]),
      .s_b      (b_reg[2*FX_W-1:FX_W]),
      .m_product(iq)
  );

  // combine into a * conj(b)
  reg signed  [  TERM_W:0] term_i_reg;
  reg signed  [  TERM_W:0] term_q_reg;
  reg         [       2:0] term_flag_reg;
  reg         [ TAG_W-1:0] term_tag_reg;

  wire signed [TERM_W-1:0] ii_top = ii[PROD_W-1:DROP];
  wire signed [TERM_W-1:0] qq_top = qq[PROD_W-1:DROP];
  wire signed [TERM_W-1:0] qi_top = qi[PROD_W-1:DROP];
  wire signed [TERM_W-1:0] iq_top = iq[PROD_W-1:DROP];

  always @(posedge clk) begin
    term_i_reg   <= {ii_top[TERM_W-1], ii_top} + {qq_top[TERM_W-1], qq_top};
    term_q_reg   <= {qi_top[TERM_W-1], qi_top} - {iq_top[TERM_W-1], iq_top};
    term_tag_reg <= tag_reg[MUL_DELAY];
  end

  always @(posedge clk) begin
    if (!rst_n) term_flag_reg <= 3'b000;
    else term_flag_reg <= flag_reg[MUL_DELAY];
  end

  // accumulate
  reg  [ACC_W-1:0] sum_i_reg;
  reg  [ACC_W-1:0] sum_q_reg;
  reg              out_valid_reg;
  reg  [TAG_W-1:0] out_tag_reg;

  wire [ACC_W-1:0] ext_i = {{(ACC_W - TERM_W - 1) {term_i_reg[TERM_W]}}, term_i_reg};
  wire [ACC_W-1:0] ext_q = {{(ACC_W - TERM_W - 1) {term_q_reg[TERM_W]}}, term_q_reg};

  always @(posedge clk) begin
    if (term_flag_reg[0]) begin
      sum_i_reg <= (term_flag_reg[1] ? {ACC_W{1'b0}} : sum_i_reg) + ext_i;
      sum_q_reg <= (term_flag_reg[1] ? {ACC_W{1'b0}} : sum_q_reg) + ext_q;
    end
    out_tag_reg <= term_tag_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) out_valid_reg <= 1'b0;
    else out_valid_reg <= term_flag_reg[0] && term_flag_reg[2];
  end

  assign m_valid = out_valid_reg;
  assign m_sum_i = sum_i_reg;
  assign m_sum_q = sum_q_reg;
  assign m_tag   = out_tag_reg;

endmodule
