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
  localparam PROD_W = 2 * MANT_W;
  localparam SUM_W = PROD_W + 1;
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

  // operand select
  reg [COL_W-1:0] operand_a_reg;
  reg [COL_W-1:0] operand_b_reg;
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

  // products of conj(a) * b
  wire signed [MANT_W-1:0] a_i = operand_a_reg[MANT_W-1:0];
  wire signed [MANT_W-1:0] a_q = operand_a_reg[COL_W-1:MANT_W];
  wire signed [MANT_W-1:0] b_i = operand_b_reg[MANT_W-1:0];
  wire signed [MANT_W-1:0] b_q = operand_b_reg[COL_W-1:MANT_W];
  reg signed  [PROD_W-1:0] ii_reg;
  reg signed  [PROD_W-1:0] qq_reg;
  reg signed  [PROD_W-1:0] iq_reg;
  reg signed  [PROD_W-1:0] qi_reg;

  always @(posedge clk) begin
    ii_reg <= a_i * b_i;
    qq_reg <= a_q * b_q;
    iq_reg <= a_i * b_q;
    qi_reg <= a_q * b_i;
  end

  reg signed [SUM_W-1:0] sum_i_reg;
  reg signed [SUM_W-1:0] sum_q_reg;

  always @(posedge clk) begin
    sum_i_reg <= {ii_reg[PROD_W-1], ii_reg} + {qq_reg[PROD_W-1], qq_reg};
    sum_q_reg <= {iq_reg[PROD_W-1], iq_reg} - {qi_reg[PROD_W-1], qi_reg};
  end

  // ring of seven accumulators, the add split over its first two places
  wire [ACC_W-1:0] add_i = {{(ACC_W - SUM_W) {sum_i_reg[SUM_W-1]}}, sum_i_reg};
  wire [ACC_W-1:0] add_q = {{(ACC_W - SUM_W) {sum_q_reg[SUM_W-1]}}, sum_q_reg};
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
