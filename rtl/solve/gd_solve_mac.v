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

  // kept apart from the equal registers of the other units, which see the same operands:
  // one shared register would drive the multipliers of all units and miss the clock
  (* keep *)reg     [2*FX_W-1:0] a_reg;
  (* keep *)reg     [2*FX_W-1:0] b_reg;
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

  // combine into a * conj(b): the low half here, the high half inside the accumulation
  localparam HALF_W = ACC_W / 2;
  localparam TOP_HIGH_W = TERM_W - HALF_W;

  wire [    TERM_W-1:0] ii_top = ii[PROD_W-1:DROP];
  wire [    TERM_W-1:0] qq_top = qq[PROD_W-1:DROP];
  wire [    TERM_W-1:0] qi_top = qi[PROD_W-1:DROP];
  wire [    TERM_W-1:0] iq_top = iq[PROD_W-1:DROP];

  reg  [      HALF_W:0] term_low_i_reg;
  reg  [      HALF_W:0] term_low_q_reg;
  reg  [TOP_HIGH_W-1:0] ii_high_reg;
  reg  [TOP_HIGH_W-1:0] qq_high_reg;
  reg  [TOP_HIGH_W-1:0] qi_high_reg;
  reg  [TOP_HIGH_W-1:0] iq_high_reg;
  reg  [           2:0] term_flag_reg;
  reg  [     TAG_W-1:0] term_tag_reg;

  // the difference negates iq as its complement plus one
  always @(posedge clk) begin
    term_low_i_reg <= {1'b0, ii_top[HALF_W-1:0]} + {1'b0, qq_top[HALF_W-1:0]};
    term_low_q_reg <= {1'b0, qi_top[HALF_W-1:0]} + {1'b0, ~iq_top[HALF_W-1:0]} +
        {{HALF_W{1'b0}}, 1'b1};
    ii_high_reg <= ii_top[TERM_W-1:HALF_W];
    qq_high_reg <= qq_top[TERM_W-1:HALF_W];
    qi_high_reg <= qi_top[TERM_W-1:HALF_W];
    iq_high_reg <= iq_top[TERM_W-1:HALF_W];
    term_tag_reg <= tag_reg[MUL_DELAY];
  end

  always @(posedge clk) begin
    if (!rst_n) term_flag_reg <= 3'b000;
    else term_flag_reg <= flag_reg[MUL_DELAY];
  end

  // accumulate in two halves, the carry out of the low half kept beside it and added to
  // the high half with the next term, because a 48-bit sum in the loop misses the clock
  wire [HALF_W-1:0] ii_high = {{(HALF_W - TOP_HIGH_W) {ii_high_reg[TOP_HIGH_W-1]}}, ii_high_reg};
  wire [HALF_W-1:0] qq_high = {{(HALF_W - TOP_HIGH_W) {qq_high_reg[TOP_HIGH_W-1]}}, qq_high_reg};
  wire [HALF_W-1:0] qi_high = {{(HALF_W - TOP_HIGH_W) {qi_high_reg[TOP_HIGH_W-1]}}, qi_high_reg};
  wire [HALF_W-1:0] iq_high = {{(HALF_W - TOP_HIGH_W) {iq_high_reg[TOP_HIGH_W-1]}}, iq_high_reg};

  reg [HALF_W:0] acc_low_i_reg;
  reg [HALF_W:0] acc_low_q_reg;
  reg [HALF_W-1:0] acc_high_i_reg;
  reg [HALF_W-1:0] acc_high_q_reg;
  reg acc_valid_reg;
  reg [TAG_W-1:0] acc_tag_reg;

  wire first = term_flag_reg[1];
  wire [HALF_W:0] base_low_i = first ? {(HALF_W + 1) {1'b0}} : {1'b0, acc_low_i_reg[HALF_W-1:0]};
  wire [HALF_W:0] base_low_q = first ? {(HALF_W + 1) {1'b0}} : {1'b0, acc_low_q_reg[HALF_W-1:0]};
  wire [HALF_W-1:0] base_high_i = first ? {HALF_W{1'b0}} :
      acc_high_i_reg + {{(HALF_W - 1) {1'b0}}, acc_low_i_reg[HALF_W]};
  wire [HALF_W-1:0] base_high_q = first ? {HALF_W{1'b0}} :
      acc_high_q_reg + {{(HALF_W - 1) {1'b0}}, acc_low_q_reg[HALF_W]};

  always @(posedge clk) begin
    if (term_flag_reg[0]) begin
      acc_low_i_reg <= base_low_i + {1'b0, term_low_i_reg[HALF_W-1:0]};
      acc_low_q_reg <= base_low_q + {1'b0, term_low_q_reg[HALF_W-1:0]};
      acc_high_i_reg <= base_high_i + ii_high + qq_high +
          {{(HALF_W - 1) {1'b0}}, term_low_i_reg[HALF_W]};
      acc_high_q_reg <= base_high_q + qi_high + ~iq_high +
          {{(HALF_W - 1) {1'b0}}, term_low_q_reg[HALF_W]};
    end
    acc_tag_reg <= term_tag_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) acc_valid_reg <= 1'b0;
    else acc_valid_reg <= term_flag_reg[0] && term_flag_reg[2];
  end

  // the last carry goes in one stage later
  reg [ACC_W-1:0] sum_i_reg;
  reg [ACC_W-1:0] sum_q_reg;
  reg             out_valid_reg;
  reg [TAG_W-1:0] out_tag_reg;

  always @(posedge clk) begin
    if (acc_valid_reg) begin
      sum_i_reg <= {
        acc_high_i_reg + {{(HALF_W - 1) {1'b0}}, acc_low_i_reg[HALF_W]}, acc_low_i_reg[HALF_W-1:0]
      };
      sum_q_reg <= {
        acc_high_q_reg + {{(HALF_W - 1) {1'b0}}, acc_low_q_reg[HALF_W]}, acc_low_q_reg[HALF_W-1:0]
      };
    end
    out_tag_reg <= acc_tag_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) out_valid_reg <= 1'b0;
    else out_valid_reg <= acc_valid_reg;
  end

  assign m_valid = out_valid_reg;
  assign m_sum_i = sum_i_reg;
  assign m_sum_q = sum_q_reg;
  assign m_tag   = out_tag_reg;

endmodule
