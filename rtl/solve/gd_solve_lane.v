module gd_solve_lane #(
    parameter MANT_W = 24,
    parameter ACC_W  = 61
) (
    input  wire                clk,
    input  wire [2*MANT_W-1:0] s_operand_a,
    input  wire [2*MANT_W-1:0] s_operand_b,
    input  wire                s_clear,
    input  wire                s_drain,
    input  wire [ 2*ACC_W-1:0] s_chain,
    output wire [ 2*ACC_W-1:0] m_tail
);

  localparam NUM_STEPS = 7;
  localparam COL_W = 2 * MANT_W;
  localparam LOW_W = 31;
  localparam HIGH_W = ACC_W - LOW_W;

  // clear one cycle ahead, kept in each lane for its own fanout
  (* keep *) reg clear_reg;

  always @(posedge clk) begin
    clear_reg <= s_clear;
  end

  // Each lane keeps its own operand registers, because one register shared with equal ones
  // of other lanes would drive the multipliers of several lanes and miss the clock.
  (* keep *)reg [COL_W-1:0] operand_a_reg;
  (* keep *)reg [COL_W-1:0] operand_b_reg;

  always @(posedge clk) begin
    operand_a_reg <= s_operand_a;
    operand_b_reg <= s_operand_b;
  end

  // conj(a) * b from sixteen partial products, each of a half of a and a half of b, because
  // a product over more than half a mantissa misses the clock; the high half of a mantissa
  // is signed and the low half unsigned, both widened to 13 signed bits
  localparam HALF_W = MANT_W / 2;
  localparam OPERAND_W = HALF_W + 1;
  localparam PART_W = 2 * OPERAND_W;
  localparam NUM_PARTS = 16;

  function [OPERAND_W-1:0] half;
    input [MANT_W-1:0] value;
    input high;
    begin
      half = high ? {value[MANT_W-1], value[MANT_W-1:HALF_W]} : {1'b0, value[HALF_W-1:0]};
    end
  endfunction

  // parts 0 to 3 ii, 4 to 7 qq, 8 to 11 iq, 12 to 15 qi; within each the high half of a
  // is index bit 1 and the high half of b index bit 0
  wire [MANT_W-1:0] a_i = operand_a_reg[MANT_W-1:0];
  wire [MANT_W-1:0] a_q = operand_a_reg[COL_W-1:MANT_W];
  wire [MANT_W-1:0] b_i = operand_b_reg[MANT_W-1:0];
  wire [MANT_W-1:0] b_q = operand_b_reg[COL_W-1:MANT_W];

  reg signed [PART_W-1:0] part_reg[0:NUM_PARTS-1];
  integer part;

  always @(posedge clk) begin
    for (part = 0; part < NUM_PARTS; part = part + 1) begin
      part_reg[part] <= $signed(half((part < 4 || (part >= 8 && part < 12)) ? a_i : a_q, part[1])) *
          $signed(half((part < 4 || part >= 12) ? b_i : b_q, part[0]));
    end
  end

  // each part enters its sum with the sign bit inverted, as an unsigned value, so that no
  // sign extension widens the adders; the offsets take the sign weights back out, and qi
  // is negated as its complement plus one
  localparam [63:0] SIGN_WEIGHTS = (64'd2 << (PART_W - 1)) + (64'd4 << (PART_W - 1 + HALF_W)) +
      (64'd2 << (PART_W - 1 + 2 * HALF_W));
  localparam [63:0] NEGATE_ONES = 64'd1 + (64'd2 << HALF_W) + (64'd1 << (2 * HALF_W));
  localparam [63:0] OFFSET_I = 64'd0 - SIGN_WEIGHTS;
  localparam [63:0] OFFSET_Q = 64'd0 - SIGN_WEIGHTS + NEGATE_ONES;
  localparam SUM_LOW_W = LOW_W + 4;

  reg [ACC_W-1:0] placed[0:NUM_PARTS-1];
  reg [SUM_LOW_W-1:0] low_i;
  reg [SUM_LOW_W-1:0] low_q;
  reg [HIGH_W-1:0] high_i;
  reg [HIGH_W-1:0] high_q;
  integer term;

  always @(*) begin
    for (term = 0; term < NUM_PARTS; term = term + 1) begin
      placed[term] = {
        {(ACC_W - PART_W) {1'b0}},
        part_reg[term] ^ {term < 12, {(PART_W - 1) {term >= 12}}}
      } << (HALF_W * ((term / 2) % 2 + term % 2));
    end
    low_i  = {4'd0, OFFSET_I[LOW_W-1:0]};
    low_q  = {4'd0, OFFSET_Q[LOW_W-1:0]};
    high_i = OFFSET_I[ACC_W-1:LOW_W];
    high_q = OFFSET_Q[ACC_W-1:LOW_W];
    for (term = 0; term < 8; term = term + 1) begin
      low_i  = low_i + {4'd0, placed[term][LOW_W-1:0]};
      low_q  = low_q + {4'd0, placed[term+8][LOW_W-1:0]};
      high_i = high_i + placed[term][ACC_W-1:LOW_W];
      high_q = high_q + placed[term+8][ACC_W-1:LOW_W];
    end
  end

  // sums split at LOW_W: the low bits and their carries, and the high bits without them
  reg [SUM_LOW_W-1:0] sum_low_i_reg;
  reg [SUM_LOW_W-1:0] sum_low_q_reg;
  reg [HIGH_W-1:0] sum_high_i_reg;
  reg [HIGH_W-1:0] sum_high_q_reg;

  always @(posedge clk) begin
    sum_low_i_reg  <= low_i;
    sum_low_q_reg  <= low_q;
    sum_high_i_reg <= high_i;
    sum_high_q_reg <= high_q;
  end

  // ring of seven accumulators, the add split over its first two places
  wire [HIGH_W-1:0] sum_high_i = sum_high_i_reg +
      {{(HIGH_W - 4) {1'b0}}, sum_low_i_reg[SUM_LOW_W-1:LOW_W]};
  wire [HIGH_W-1:0] sum_high_q = sum_high_q_reg +
      {{(HIGH_W - 4) {1'b0}}, sum_low_q_reg[SUM_LOW_W-1:LOW_W]};
  wire [ACC_W-1:0] add_i = {sum_high_i, sum_low_i_reg[LOW_W-1:0]};
  wire [ACC_W-1:0] add_q = {sum_high_q, sum_low_q_reg[LOW_W-1:0]};
  wire [2*ACC_W-1:0] tail;
  wire [ACC_W-1:0] base_i = s_drain ? s_chain[ACC_W-1:0] : clear_reg ? {ACC_W{1'b0}} :
      tail[ACC_W-1:0];
  wire [ACC_W-1:0] base_q = s_drain ? s_chain[2*ACC_W-1:ACC_W] : clear_reg ? {ACC_W{1'b0}} :
      tail[2*ACC_W-1:ACC_W];
  wire [ACC_W-1:0] term_i = (s_drain || clear_reg) ? {ACC_W{1'b0}} : add_i;
  wire [ACC_W-1:0] term_q = (s_drain || clear_reg) ? {ACC_W{1'b0}} : add_q;

  reg [LOW_W:0] low_i_reg;
  reg [LOW_W:0] low_q_reg;
  reg [HIGH_W-1:0] high_base_i_reg;
  reg [HIGH_W-1:0] high_base_q_reg;
  reg [HIGH_W-1:0] high_term_i_reg;
  reg [HIGH_W-1:0] high_term_q_reg;
  reg [2*ACC_W-1:0] ring_reg[1:NUM_STEPS-1];
  integer place;

  always @(posedge clk) begin
    low_i_reg <= {1'b0, base_i[LOW_W-1:0]} + {1'b0, term_i[LOW_W-1:0]};
    low_q_reg <= {1'b0, base_q[LOW_W-1:0]} + {1'b0, term_q[LOW_W-1:0]};
    high_base_i_reg <= base_i[ACC_W-1:LOW_W];
    high_base_q_reg <= base_q[ACC_W-1:LOW_W];
    high_term_i_reg <= term_i[ACC_W-1:LOW_W];
    high_term_q_reg <= term_q[ACC_W-1:LOW_W];
    ring_reg[1] <= {
      high_base_q_reg + high_term_q_reg + {{(HIGH_W - 1) {1'b0}}, low_q_reg[LOW_W]},
      low_q_reg[LOW_W-1:0],
      high_base_i_reg + high_term_i_reg + {{(HIGH_W - 1) {1'b0}}, low_i_reg[LOW_W]},
      low_i_reg[LOW_W-1:0]
    };
    for (place = 2; place < NUM_STEPS; place = place + 1) ring_reg[place] <= ring_reg[place-1];
  end

  assign tail   = ring_reg[NUM_STEPS-1];
  assign m_tail = tail;

endmodule
