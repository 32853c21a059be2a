`include "gd_defs.vh"

module gd_cfr_sum #(
    parameter ADD_SECOND = 0
) (
    input wire clk,
    input wire rst_n,
    input wire s_live,

    // delayed main path and the two pulse products of one component per allocator
    input wire [                `GD_SAMPLE_W-1:0] s_main,
    input wire [`GD_NUM_ALLOC*4*`GD_SAMPLE_W-1:0] s_product,

    output wire [`GD_SAMPLE_W-1:0] m_data
);

  localparam SAMPLE_W = `GD_SAMPLE_W;
  localparam PRODUCT_W = 2 * SAMPLE_W;
  localparam NUM_TERMS = 2 * `GD_NUM_ALLOC;
  localparam SUM_W = 36;
  localparam ROUND_SHIFT = 15;
  localparam RESULT_W = SUM_W - ROUND_SHIFT;
  localparam signed [RESULT_W-1:0] SAT_MAX = 21'sh007fff;
  localparam signed [RESULT_W-1:0] SAT_MIN = -21'sh008000;
  localparam NUM_NEGATED = ADD_SECOND ? `GD_NUM_ALLOC : NUM_TERMS;

  // x*2^15 - sum(P) + 2^14 - 1 is built from the inverted products, so the
  // +1 of each negation joins the rounding constant.
  localparam [SUM_W-1:0] ROUND_TERM = (36'd1 << (ROUND_SHIFT - 1)) + NUM_NEGATED - 1;

  function [SUM_W-1:0] csa_sum;
    input [SUM_W-1:0] a;
    input [SUM_W-1:0] b;
    input [SUM_W-1:0] c;
    begin
      csa_sum = a ^ b ^ c;
    end
  endfunction

  function [SUM_W-1:0] csa_carry;
    input [SUM_W-1:0] a;
    input [SUM_W-1:0] b;
    input [SUM_W-1:0] c;
    begin
      csa_carry = ((a & b) | (a & c) | (b & c)) << 1;
    end
  endfunction

  // operands
  wire [SUM_W-1:0] main_term = {
    {(SUM_W - SAMPLE_W - ROUND_SHIFT) {s_main[SAMPLE_W-1]}}, s_main, {ROUND_SHIFT{1'b0}}
  };
  wire [SUM_W-1:0] pulse_term[0:NUM_TERMS-1];

  genvar term;
  generate
    for (term = 0; term < NUM_TERMS; term = term + 1) begin : g_term
      wire [PRODUCT_W-1:0] product = s_product[term*PRODUCT_W+:PRODUCT_W];
      wire [SUM_W-1:0] extended = {{(SUM_W - PRODUCT_W) {product[PRODUCT_W-1]}}, product};
      if (ADD_SECOND && (term % 2 == 1)) begin : g_add
        assign pulse_term[term] = extended;
      end else begin : g_subtract
        assign pulse_term[term] = ~extended;
      end
    end
  endgenerate

  // carry-save tree, eighteen operands to two
  wire [SUM_W-1:0] level1_sum0 = csa_sum(main_term, pulse_term[0], pulse_term[1]);
  wire [SUM_W-1:0] level1_carry0 = csa_carry(main_term, pulse_term[0], pulse_term[1]);
  wire [SUM_W-1:0] level1_sum1 = csa_sum(pulse_term[2], pulse_term[3], pulse_term[4]);
  wire [SUM_W-1:0] level1_carry1 = csa_carry(pulse_term[2], pulse_term[3], pulse_term[4]);
  wire [SUM_W-1:0] level1_sum2 = csa_sum(pulse_term[5], pulse_term[6], pulse_term[7]);
  wire [SUM_W-1:0] level1_carry2 = csa_carry(pulse_term[5], pulse_term[6], pulse_term[7]);
  wire [SUM_W-1:0] level1_sum3 = csa_sum(pulse_term[8], pulse_term[9], pulse_term[10]);
  wire [SUM_W-1:0] level1_carry3 = csa_carry(pulse_term[8], pulse_term[9], pulse_term[10]);
  wire [SUM_W-1:0] level1_sum4 = csa_sum(pulse_term[11], pulse_term[12], pulse_term[13]);
  wire [SUM_W-1:0] level1_carry4 = csa_carry(pulse_term[11], pulse_term[12], pulse_term[13]);
  wire [SUM_W-1:0] level1_sum5 = csa_sum(pulse_term[14], pulse_term[15], ROUND_TERM);
  wire [SUM_W-1:0] level1_carry5 = csa_carry(pulse_term[14], pulse_term[15], ROUND_TERM);

  wire [SUM_W-1:0] level2_sum0 = csa_sum(level1_sum0, level1_carry0, level1_sum1);
  wire [SUM_W-1:0] level2_carry0 = csa_carry(level1_sum0, level1_carry0, level1_sum1);
  wire [SUM_W-1:0] level2_sum1 = csa_sum(level1_carry1, level1_sum2, level1_carry2);
  wire [SUM_W-1:0] level2_carry1 = csa_carry(level1_carry1, level1_sum2, level1_carry2);
  wire [SUM_W-1:0] level2_sum2 = csa_sum(level1_sum3, level1_carry3, level1_sum4);
  wire [SUM_W-1:0] level2_carry2 = csa_carry(level1_sum3, level1_carry3, level1_sum4);
  wire [SUM_W-1:0] level2_sum3 = csa_sum(level1_carry4, level1_sum5, level1_carry5);
  wire [SUM_W-1:0] level2_carry3 = csa_carry(level1_carry4, level1_sum5, level1_carry5);

  wire [SUM_W-1:0] level3_sum0 = csa_sum(level2_sum0, level2_carry0, level2_sum1);
  wire [SUM_W-1:0] level3_carry0 = csa_carry(level2_sum0, level2_carry0, level2_sum1);
  wire [SUM_W-1:0] level3_sum1 = csa_sum(level2_carry1, level2_sum2, level2_carry2);
  wire [SUM_W-1:0] level3_carry1 = csa_carry(level2_carry1, level2_sum2, level2_carry2);

  wire [SUM_W-1:0] level4_sum0 = csa_sum(level3_sum0, level3_carry0, level3_sum1);
  wire [SUM_W-1:0] level4_carry0 = csa_carry(level3_sum0, level3_carry0, level3_sum1);
  wire [SUM_W-1:0] level4_sum1 = csa_sum(level3_carry1, level2_sum3, level2_carry3);
  wire [SUM_W-1:0] level4_carry1 = csa_carry(level3_carry1, level2_sum3, level2_carry3);

  wire [SUM_W-1:0] level5_sum = csa_sum(level4_sum0, level4_carry0, level4_sum1);
  wire [SUM_W-1:0] level5_carry = csa_carry(level4_sum0, level4_carry0, level4_sum1);

  wire [SUM_W-1:0] level6_sum = csa_sum(level5_sum, level5_carry, level4_carry1);
  wire [SUM_W-1:0] level6_carry = csa_carry(level5_sum, level5_carry, level4_carry1);

  // final add, round and saturate
  // the low bits only carry into the rounded result
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] total = level6_sum + level6_carry;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [RESULT_W-1:0] result = $signed(total[SUM_W-1:ROUND_SHIFT]);
  wire [SAMPLE_W-1:0] clipped = (result > SAT_MAX) ? SAT_MAX[SAMPLE_W-1:0] :
                                (result < SAT_MIN) ? SAT_MIN[SAMPLE_W-1:0] :
                                result[SAMPLE_W-1:0];

  reg [SAMPLE_W-1:0] data_reg;

  always @(posedge clk) begin
    if (!rst_n || !s_live) begin
      data_reg <= {SAMPLE_W{1'b0}};
    end else begin
      data_reg <= clipped;
    end
  end

  assign m_data = data_reg;

endmodule
