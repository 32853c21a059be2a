module gd_solve_lane #(
    parameter LANE      = 0,
    parameter NUM_LANES = 128,
    parameter NUM_COLS  = 41,
    parameter MANT_W    = 24,
    parameter ACC_W     = 61
) (
    input  wire                         clk,
    input  wire [NUM_COLS*2*MANT_W-1:0] s_col,
    input  wire [                  2:0] s_step,
    input  wire                         s_valid,
    input  wire                         s_clear,
    input  wire                         s_drain,
    input  wire [          2*ACC_W-1:0] s_chain,
    output wire [          2*ACC_W-1:0] m_tail
);

  localparam NUM_STEPS = 7;
  localparam NUM_ENTRIES = 861;
  localparam COL_W = 2 * MANT_W;
  localparam LOW_W = 31;
  localparam HIGH_W = ACC_W - LOW_W;

  // entry s * NUM_LANES + LANE of the packed lower triangle, row-major
  function integer entry_row;
    input integer entry;
    integer row;
    begin
      entry_row = 0;
      for (row = 0; row <= NUM_COLS; row = row + 1) begin
        if (row * (row + 1) / 2 <= entry) entry_row = row;
      end
    end
  endfunction

  function integer entry_col;
    input integer entry;
    begin
      entry_col = entry - entry_row(entry) * (entry_row(entry) + 1) / 2;
    end
  endfunction

  // operand select, each register kept apart from equal ones of other lanes, because one
  // shared register would drive the multipliers of several lanes and miss the clock
  (* keep *) reg [COL_W-1:0] operand_a_reg;
  (* keep *) reg [COL_W-1:0] operand_b_reg;
  integer slot;

  always @(posedge clk) begin
    operand_a_reg <= {COL_W{1'b0}};
    operand_b_reg <= {COL_W{1'b0}};
    for (slot = 0; slot < NUM_STEPS; slot = slot + 1) begin
      if (slot * NUM_LANES + LANE < NUM_ENTRIES && {29'd0, s_step} == slot && s_valid) begin
        operand_a_reg <= s_col[entry_row(slot*NUM_LANES+LANE)*COL_W+:COL_W];
        operand_b_reg <= s_col[entry_col(slot*NUM_LANES+LANE)*COL_W+:COL_W];
      end
    end
  end

  // products of conj(a) * b, each as two partial products over the halves of b, because
  // a whole 24 by 24 product misses the clock
  localparam PART_SHIFT = MANT_W / 2;
  localparam PART_LOW_W = MANT_W + PART_SHIFT + 1;
  localparam PART_HIGH_W = 2 * MANT_W - PART_SHIFT;
  localparam LOW_TOP_W = PART_LOW_W - LOW_W;
  localparam HIGH_TOP_W = PART_HIGH_W + PART_SHIFT - LOW_W;
  localparam HIGH_FIELD_W = LOW_W - PART_SHIFT;

  wire signed [MANT_W-1:0] a_i = operand_a_reg[MANT_W-1:0];
  wire signed [MANT_W-1:0] a_q = operand_a_reg[COL_W-1:MANT_W];
  wire signed [PART_SHIFT:0] b_i_low = {1'b0, operand_b_reg[PART_SHIFT-1:0]};
  wire signed [MANT_W-PART_SHIFT-1:0] b_i_high = operand_b_reg[MANT_W-1:PART_SHIFT];
  wire signed [PART_SHIFT:0] b_q_low = {1'b0, operand_b_reg[MANT_W+PART_SHIFT-1:MANT_W]};
  wire signed [MANT_W-PART_SHIFT-1:0] b_q_high = operand_b_reg[COL_W-1:MANT_W+PART_SHIFT];

  reg signed [PART_LOW_W-1:0] ii_low_reg;
  reg signed [PART_LOW_W-1:0] qq_low_reg;
  reg signed [PART_LOW_W-1:0] iq_low_reg;
  reg signed [PART_LOW_W-1:0] qi_low_reg;
  reg signed [PART_HIGH_W-1:0] ii_high_reg;
  reg signed [PART_HIGH_W-1:0] qq_high_reg;
  reg signed [PART_HIGH_W-1:0] iq_high_reg;
  reg signed [PART_HIGH_W-1:0] qi_high_reg;

  always @(posedge clk) begin
    ii_low_reg  <= a_i * b_i_low;
    ii_high_reg <= a_i * b_i_high;
    qq_low_reg  <= a_q * b_q_low;
    qq_high_reg <= a_q * b_q_high;
    iq_low_reg  <= a_i * b_q_low;
    iq_high_reg <= a_i * b_q_high;
    qi_low_reg  <= a_q * b_i_low;
    qi_high_reg <= a_q * b_i_high;
  end

  // sums of the partial products, split at LOW_W: the low bits and their carries here,
  // the high bits beside the low half of the accumulation
  wire [LOW_W-1:0] ii_low_field = ii_low_reg[LOW_W-1:0];
  wire [LOW_W-1:0] qq_low_field = qq_low_reg[LOW_W-1:0];
  wire [LOW_W-1:0] iq_low_field = iq_low_reg[LOW_W-1:0];
  wire [LOW_W-1:0] qi_low_field = qi_low_reg[LOW_W-1:0];
  wire [LOW_W-1:0] ii_high_field = {ii_high_reg[HIGH_FIELD_W-1:0], {PART_SHIFT{1'b0}}};
  wire [LOW_W-1:0] qq_high_field = {qq_high_reg[HIGH_FIELD_W-1:0], {PART_SHIFT{1'b0}}};
  wire [LOW_W-1:0] iq_high_field = {iq_high_reg[HIGH_FIELD_W-1:0], {PART_SHIFT{1'b0}}};
  wire [LOW_W-1:0] qi_high_field = {qi_high_reg[HIGH_FIELD_W-1:0], {PART_SHIFT{1'b0}}};

  reg [LOW_W+1:0] sum_low_i_reg;
  reg [LOW_W+1:0] sum_low_q_reg;
  reg [LOW_TOP_W-1:0] ii_low_top_reg;
  reg [LOW_TOP_W-1:0] qq_low_top_reg;
  reg [LOW_TOP_W-1:0] iq_low_top_reg;
  reg [LOW_TOP_W-1:0] qi_low_top_reg;
  reg [HIGH_TOP_W-1:0] ii_high_top_reg;
  reg [HIGH_TOP_W-1:0] qq_high_top_reg;
  reg [HIGH_TOP_W-1:0] iq_high_top_reg;
  reg [HIGH_TOP_W-1:0] qi_high_top_reg;

  // the difference negates qi as its complement plus one, once for each partial product
  always @(posedge clk) begin
    sum_low_i_reg <= {2'b00, ii_low_field} + {2'b00, ii_high_field} + {2'b00, qq_low_field} +
        {2'b00, qq_high_field};
    sum_low_q_reg <= {2'b00, iq_low_field} + {2'b00, iq_high_field} + {2'b00, ~qi_low_field} +
        {2'b00, ~qi_high_field} + {{LOW_W{1'b0}}, 2'd2};
    ii_low_top_reg <= ii_low_reg[PART_LOW_W-1:LOW_W];
    qq_low_top_reg <= qq_low_reg[PART_LOW_W-1:LOW_W];
    iq_low_top_reg <= iq_low_reg[PART_LOW_W-1:LOW_W];
    qi_low_top_reg <= qi_low_reg[PART_LOW_W-1:LOW_W];
    ii_high_top_reg <= ii_high_reg[PART_HIGH_W-1:HIGH_FIELD_W];
    qq_high_top_reg <= qq_high_reg[PART_HIGH_W-1:HIGH_FIELD_W];
    iq_high_top_reg <= iq_high_reg[PART_HIGH_W-1:HIGH_FIELD_W];
    qi_high_top_reg <= qi_high_reg[PART_HIGH_W-1:HIGH_FIELD_W];
  end

  // ring of seven accumulators, the add split over its first two places
  wire [HIGH_W-1:0] ii_low_top = {
    {(HIGH_W - LOW_TOP_W) {ii_low_top_reg[LOW_TOP_W-1]}}, ii_low_top_reg
  };
  wire [HIGH_W-1:0] qq_low_top = {
    {(HIGH_W - LOW_TOP_W) {qq_low_top_reg[LOW_TOP_W-1]}}, qq_low_top_reg
  };
  wire [HIGH_W-1:0] iq_low_top = {
    {(HIGH_W - LOW_TOP_W) {iq_low_top_reg[LOW_TOP_W-1]}}, iq_low_top_reg
  };
  wire [HIGH_W-1:0] qi_low_top = {
    {(HIGH_W - LOW_TOP_W) {qi_low_top_reg[LOW_TOP_W-1]}}, qi_low_top_reg
  };
  wire [HIGH_W-1:0] ii_high_top = {
    {(HIGH_W - HIGH_TOP_W) {ii_high_top_reg[HIGH_TOP_W-1]}}, ii_high_top_reg
  };
  wire [HIGH_W-1:0] qq_high_top = {
    {(HIGH_W - HIGH_TOP_W) {qq_high_top_reg[HIGH_TOP_W-1]}}, qq_high_top_reg
  };
  wire [HIGH_W-1:0] iq_high_top = {
    {(HIGH_W - HIGH_TOP_W) {iq_high_top_reg[HIGH_TOP_W-1]}}, iq_high_top_reg
  };
  wire [HIGH_W-1:0] qi_high_top = {
    {(HIGH_W - HIGH_TOP_W) {qi_high_top_reg[HIGH_TOP_W-1]}}, qi_high_top_reg
  };
  wire [HIGH_W-1:0] sum_high_i = ii_low_top + ii_high_top + qq_low_top + qq_high_top +
      {{(HIGH_W - 2) {1'b0}}, sum_low_i_reg[LOW_W+1:LOW_W]};
  wire [HIGH_W-1:0] sum_high_q = iq_low_top + iq_high_top + ~qi_low_top + ~qi_high_top +
      {{(HIGH_W - 2) {1'b0}}, sum_low_q_reg[LOW_W+1:LOW_W]};
  wire [ACC_W-1:0] add_i = {sum_high_i, sum_low_i_reg[LOW_W-1:0]};
  wire [ACC_W-1:0] add_q = {sum_high_q, sum_low_q_reg[LOW_W-1:0]};
  wire [2*ACC_W-1:0] tail;
  wire [ACC_W-1:0] base_i = s_drain ? s_chain[ACC_W-1:0] : s_clear ? {ACC_W{1'b0}} : tail[ACC_W-1:0];
  wire [ACC_W-1:0] base_q = s_drain ? s_chain[2*ACC_W-1:ACC_W] : s_clear ? {ACC_W{1'b0}} :
      tail[2*ACC_W-1:ACC_W];
  wire [ACC_W-1:0] term_i = (s_drain || s_clear) ? {ACC_W{1'b0}} : add_i;
  wire [ACC_W-1:0] term_q = (s_drain || s_clear) ? {ACC_W{1'b0}} : add_q;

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
