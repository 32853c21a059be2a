`include "gd_defs.vh"

module gd_align_farrow (
    input wire clk,
    input wire rst_n,

    // tap evaluation for one fractional delay
    input  wire        s_tap_start,
    input  wire [13:0] s_mu,
    output wire        m_tap_done,

    // observation in, interpolated observation out
    input  wire                s_valid,
    input  wire [`GD_IQ_W-1:0] s_obs,
    output wire [`GD_IQ_W-1:0] m_data
);

  localparam TAPS = 8;
  localparam TAP_W = 18;
  localparam TAP_FRAC = 16;
  localparam NODE_W = 18;
  localparam NODE_FRAC = 14;
  localparam PROD_W = 25;
  localparam MUL_W = PROD_W + NODE_W;
  localparam STEP_W = 3;
  localparam INDEX_W = 3;
  localparam [STEP_W-1:0] STEP_WEIGHT = 3'd7;
  localparam SAMPLE_W = `GD_SAMPLE_W;
  localparam IQ_W = `GD_IQ_W;
  localparam FIR_PROD_W = TAP_W + SAMPLE_W;
  localparam SUM1_W = FIR_PROD_W + 1;
  localparam SUM2_W = FIR_PROD_W + 2;
  localparam SUM3_W = FIR_PROD_W + 3;
  localparam OUT_W = SUM3_W - TAP_FRAC;

  // Lagrange weights 2^24 / prod over m != k of (k - m), nodes at -3..+4
  localparam integer WEIGHT_SCALE = 1 << 24;
  localparam integer WEIGHT_0 = -((WEIGHT_SCALE + 2520) / 5040);
  localparam integer WEIGHT_1 = (WEIGHT_SCALE + 360) / 720;
  localparam integer WEIGHT_2 = -((WEIGHT_SCALE + 120) / 240);
  localparam integer WEIGHT_3 = (WEIGHT_SCALE + 72) / 144;
  localparam [8*NODE_W-1:0] WEIGHTS = {
    WEIGHT_0[NODE_W-1:0],
    WEIGHT_1[NODE_W-1:0],
    WEIGHT_2[NODE_W-1:0],
    WEIGHT_3[NODE_W-1:0],
    -WEIGHT_3[NODE_W-1:0],
    -WEIGHT_2[NODE_W-1:0],
    -WEIGHT_1[NODE_W-1:0],
    -WEIGHT_0[NODE_W-1:0]
  };

  // tap evaluation
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] STATE_IDLE = 2'd0;
  localparam [STATE_W-1:0] STATE_ISSUE = 2'd1;
  localparam [STATE_W-1:0] STATE_DRAIN = 2'd2;
  localparam DRAIN_W = 2;
  localparam [DRAIN_W-1:0] DRAIN_CYCLES = 2'd3;

  reg         [    STATE_W-1:0] state_reg;
  reg         [     STEP_W-1:0] step_reg;
  reg         [    INDEX_W-1:0] index_reg;
  reg         [    DRAIN_W-1:0] drain_reg;
  reg                           done_reg;
  reg         [           13:0] mu_reg;
  reg         [TAPS*PROD_W-1:0] prod_reg;

  // issue, multiply, round and write back, with the tap index and step carried along
  reg signed  [     PROD_W-1:0] op_a_reg;
  reg signed  [     NODE_W-1:0] op_b_reg;
  reg                           issue1_reg;
  reg                           issue2_reg;
  reg                           issue3_reg;
  reg         [    INDEX_W-1:0] index1_reg;
  reg         [    INDEX_W-1:0] index2_reg;
  reg         [    INDEX_W-1:0] index3_reg;
  reg                           weight1_reg;
  reg                           weight2_reg;
  reg                           weight3_reg;
  wire signed [      MUL_W-1:0] product;

  gd_align_mul #(
      .A_W(PROD_W),
      .B_W(NODE_W)
  ) u_mul (
      .clk      (clk),
      .s_a      (op_a_reg),
      .s_b      (op_b_reg),
      .m_product(product)
  );

  // node j sits at offset j - 3, so mu - (j - 3) in Q3.14
  function signed [NODE_W-1:0] node;
    input [13:0] mu;
    input [INDEX_W-1:0] index;
    begin
      node = {4'b0000, mu} + (18'sd3 <<< NODE_FRAC) - ({15'd0, index} <<< NODE_FRAC);
    end
  endfunction

  // the s-th factor of tap k skips node k
  wire [INDEX_W-1:0] factor_index = (step_reg < index_reg) ? step_reg : step_reg + 1'b1;
  wire [INDEX_W-1:0] first_index = (index_reg == {INDEX_W{1'b0}}) ? 3'd1 : 3'd0;
  wire signed [NODE_W-1:0] first_node = node(mu_reg, first_index);
  wire signed [NODE_W-1:0] factor_node = node(mu_reg, factor_index);
  wire signed [PROD_W-1:0] first_wide = {{(PROD_W - NODE_W) {first_node[NODE_W-1]}}, first_node};
  wire first_step = step_reg == {{(STEP_W - 1) {1'b0}}, 1'b1};
  wire [INDEX_W-1:0] weight_slot = ~index_reg;
  wire signed [NODE_W-1:0] weight = WEIGHTS[weight_slot*NODE_W+:NODE_W];

  wire signed [MUL_W-1:0] round_node = {
    {(MUL_W - NODE_FRAC) {1'b0}}, 1'b1, {(NODE_FRAC - 1) {1'b0}}
  };
  wire signed [MUL_W-1:0] round_weight = {{(MUL_W - 22) {1'b0}}, 1'b1, {21{1'b0}}};

  // the rounded values fit the product register, so their upper bits are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [MUL_W-1:0] rounded_node = (product + round_node) >>> NODE_FRAC;
  wire signed [MUL_W-1:0] rounded_weight = (product + round_weight) >>> 22;
  /* verilator lint_on UNUSEDSIGNAL */

  integer tap;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg  <= STATE_IDLE;
      step_reg   <= {STEP_W{1'b0}};
      index_reg  <= {INDEX_W{1'b0}};
      drain_reg  <= {DRAIN_W{1'b0}};
      done_reg   <= 1'b0;
      issue1_reg <= 1'b0;
      issue2_reg <= 1'b0;
      issue3_reg <= 1'b0;
    end else begin
      done_reg   <= 1'b0;
      issue1_reg <= 1'b0;
      issue2_reg <= issue1_reg;
      issue3_reg <= issue2_reg;
      case (state_reg)
        STATE_IDLE: begin
          if (s_tap_start) begin
            state_reg <= STATE_ISSUE;
            step_reg  <= {{(STEP_W - 1) {1'b0}}, 1'b1};
            index_reg <= {INDEX_W{1'b0}};
          end
        end

        STATE_ISSUE: begin
          issue1_reg <= 1'b1;
          index_reg  <= index_reg + 1'b1;
          if (index_reg == {INDEX_W{1'b1}}) begin
            step_reg <= step_reg + 1'b1;
            if (step_reg == STEP_WEIGHT) begin
              state_reg <= STATE_DRAIN;
              drain_reg <= DRAIN_CYCLES;
            end
          end
        end

        STATE_DRAIN: begin
          drain_reg <= drain_reg - 1'b1;
          if (drain_reg == 1) begin
            state_reg <= STATE_IDLE;
            done_reg  <= 1'b1;
          end
        end

        default: begin
          state_reg <= STATE_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if ((state_reg == STATE_IDLE) && s_tap_start) begin
      mu_reg <= s_mu;
    end

    // the first factor of each tap enters as the multiplicand of its first step
    if (state_reg == STATE_ISSUE) begin
      op_a_reg <= first_step ? first_wide : prod_reg[index_reg*PROD_W+:PROD_W];
      op_b_reg <= (step_reg == STEP_WEIGHT) ? weight : factor_node;
    end
    index1_reg  <= index_reg;
    index2_reg  <= index1_reg;
    index3_reg  <= index2_reg;
    weight1_reg <= step_reg == STEP_WEIGHT;
    weight2_reg <= weight1_reg;
    weight3_reg <= weight2_reg;

    if (issue3_reg) begin
      prod_reg[index3_reg*PROD_W+:PROD_W] <= weight3_reg ? rounded_weight[PROD_W-1:0] :
                                                           rounded_node[PROD_W-1:0];
    end
  end

  // interpolation filter
  reg        [      TAPS*IQ_W-1:0] line_reg;
  reg        [TAPS*FIR_PROD_W-1:0] prod_i_reg;
  reg        [TAPS*FIR_PROD_W-1:0] prod_q_reg;
  reg        [       4*SUM1_W-1:0] sum1_i_reg;
  reg        [       4*SUM1_W-1:0] sum1_q_reg;
  reg        [       2*SUM2_W-1:0] sum2_i_reg;
  reg        [       2*SUM2_W-1:0] sum2_q_reg;
  reg signed [         SUM3_W-1:0] sum3_i_reg;
  reg signed [         SUM3_W-1:0] sum3_q_reg;
  reg        [           IQ_W-1:0] out_reg;

  always @(posedge clk) begin
    if (s_valid) begin
      line_reg <= {line_reg[(TAPS-1)*IQ_W-1:0], s_obs};
    end
  end

  function signed [FIR_PROD_W-1:0] tap_product;
    input signed [TAP_W-1:0] coefficient;
    input signed [SAMPLE_W-1:0] sample;
    begin
      tap_product = coefficient * sample;
    end
  endfunction

  function signed [SAMPLE_W-1:0] saturate;
    input signed [SUM3_W-1:0] sum;
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [SUM3_W-1:0] rounded;
    /* verilator lint_on UNUSEDSIGNAL */
    reg signed [ OUT_W-1:0] value;
    begin
      rounded = sum + ({{(SUM3_W - 1) {1'b0}}, 1'b1} <<< (TAP_FRAC - 1));
      value   = rounded[SUM3_W-1:TAP_FRAC];
      if (value > $signed({{(OUT_W - SAMPLE_W + 1) {1'b0}}, {(SAMPLE_W - 1) {1'b1}}})) begin
        saturate = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
      end else if (value < $signed(
              {{(OUT_W - SAMPLE_W + 1) {1'b1}}, {(SAMPLE_W - 1) {1'b0}}}
          )) begin
        saturate = {1'b1, {(SAMPLE_W - 1) {1'b0}}};
      end else begin
        saturate = value[SAMPLE_W-1:0];
      end
    end
  endfunction

  integer pair;

  // tap k weighs the sample at offset k - 3, which sits 7 - k places behind the newest
  always @(posedge clk) begin
    for (tap = 0; tap < TAPS; tap = tap + 1) begin
      prod_i_reg[tap*FIR_PROD_W+:FIR_PROD_W] <= tap_product(
          prod_reg[tap*PROD_W+:TAP_W], line_reg[(TAPS-1-tap)*IQ_W+:SAMPLE_W]
      );
      prod_q_reg[tap*FIR_PROD_W+:FIR_PROD_W] <= tap_product(
          prod_reg[tap*PROD_W+:TAP_W], line_reg[(TAPS-1-tap)*IQ_W+SAMPLE_W+:SAMPLE_W]
      );
    end

    for (pair = 0; pair < 4; pair = pair + 1) begin
      sum1_i_reg[pair*SUM1_W+:SUM1_W] <= $signed(
          {prod_i_reg[(2*pair+1)*FIR_PROD_W-1], prod_i_reg[2*pair*FIR_PROD_W+:FIR_PROD_W]}
      ) + $signed(
          {prod_i_reg[(2*pair+2)*FIR_PROD_W-1], prod_i_reg[(2*pair+1)*FIR_PROD_W+:FIR_PROD_W]}
      );
      sum1_q_reg[pair*SUM1_W+:SUM1_W] <= $signed(
          {prod_q_reg[(2*pair+1)*FIR_PROD_W-1], prod_q_reg[2*pair*FIR_PROD_W+:FIR_PROD_W]}
      ) + $signed(
          {prod_q_reg[(2*pair+2)*FIR_PROD_W-1], prod_q_reg[(2*pair+1)*FIR_PROD_W+:FIR_PROD_W]}
      );
    end

    for (pair = 0; pair < 2; pair = pair + 1) begin
      sum2_i_reg[pair*SUM2_W+:SUM2_W] <= $signed(
          {sum1_i_reg[(2*pair+1)*SUM1_W-1], sum1_i_reg[2*pair*SUM1_W+:SUM1_W]}
      ) + $signed(
          {sum1_i_reg[(2*pair+2)*SUM1_W-1], sum1_i_reg[(2*pair+1)*SUM1_W+:SUM1_W]}
      );
      sum2_q_reg[pair*SUM2_W+:SUM2_W] <= $signed(
          {sum1_q_reg[(2*pair+1)*SUM1_W-1], sum1_q_reg[2*pair*SUM1_W+:SUM1_W]}
      ) + $signed(
          {sum1_q_reg[(2*pair+2)*SUM1_W-1], sum1_q_reg[(2*pair+1)*SUM1_W+:SUM1_W]}
      );
    end

    sum3_i_reg <= $signed(
        {sum2_i_reg[SUM2_W-1], sum2_i_reg[SUM2_W-1:0]}
    ) + $signed(
        {sum2_i_reg[2*SUM2_W-1], sum2_i_reg[2*SUM2_W-1:SUM2_W]}
    );
    sum3_q_reg <= $signed(
        {sum2_q_reg[SUM2_W-1], sum2_q_reg[SUM2_W-1:0]}
    ) + $signed(
        {sum2_q_reg[2*SUM2_W-1], sum2_q_reg[2*SUM2_W-1:SUM2_W]}
    );

    out_reg <= {saturate(sum3_q_reg), saturate(sum3_i_reg)};
  end

  assign m_tap_done = done_reg;
  assign m_data     = out_reg;

endmodule
