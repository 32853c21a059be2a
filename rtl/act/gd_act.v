`include "gd_defs.vh"

module gd_act (
    input wire clk,
    input wire rst_n,

    // envelope, GD_ACT_ENV_LEAD cycles ahead of its sample, one cycle before its flags
    input wire [`GD_ENV_W-1:0] s_env,
    input wire                 s_env_bnd,
    input wire                 s_env_commit,

    // own and neighbor actuator inputs at one sample index, one cycle before s_commit
    input wire [`GD_IQ_W-1:0] s_data,
    input wire [`GD_IQ_W-1:0] s_nbr_a,
    input wire [`GD_IQ_W-1:0] s_nbr_b,
    input wire                s_commit,

    // active settings
    input wire                   s_dpd_en,
    input wire [`GD_SHIFT_W-1:0] s_shift,

    // lut read port to the chain's banks
    output wire                                     m_rd_en,
    output wire [ `GD_NUM_BRANCH*`GD_LUT_IDX_W-1:0] m_rd_idx,
    output wire                                     m_rd_bnd,
    input  wire [`GD_NUM_BRANCH*`GD_LUT_WORD_W-1:0] s_rd_data,
    input  wire                                     s_rd_valid,
    input  wire [               `GD_BANK_GEN_W-1:0] s_rd_gen,

    // predistorted sample, GD_LAT_ACT after the flags of its sample
    output wire [      `GD_IQ_W-1:0] m_data,
    output wire [`GD_BANK_GEN_W-1:0] m_gen,

    // events
    output wire        m_sat_hit,
    output wire [15:0] m_pwr
);

  localparam SAMPLE_W = `GD_SAMPLE_W;
  localparam IQ_W = `GD_IQ_W;
  localparam ENV_W = `GD_ENV_W;
  localparam IDX_W = `GD_LUT_IDX_W;
  localparam FRAC_W = `GD_LUT_FRAC_W;
  localparam WORD_W = `GD_LUT_WORD_W;
  localparam GEN_W = `GD_BANK_GEN_W;
  localparam NUM_BRANCH = `GD_NUM_BRANCH;
  localparam NUM_GMP = 12;
  localparam NUM_LAGS = 3;
  localparam NUM_ENV_LAGS = 7;
  localparam BRANCH_A = NUM_GMP;
  localparam BRANCH_B = NUM_GMP + 2;

  // stages after the flags: 0 address, 1 read, 2 interpolate, 3 multiply, 4 tree, 5 add, 6 round
  localparam ENV_TAP0 = `GD_ACT_ENV_LEAD - 1;
  localparam ENV_TAPS = ENV_TAP0 + NUM_ENV_LAGS;
  localparam DATA_TAP0 = 2;
  localparam DATA_TAPS = DATA_TAP0 + 4;
  localparam NBR_TAPS = DATA_TAP0 + 2;
  localparam BYPASS_TAP = 5;
  localparam DPD_DELAY = 2;
  localparam USE_DELAY = 4;
  localparam GEN_DELAY = 5;

  // sum
  localparam PROD_W = SAMPLE_W + `GD_LUT_VAL_W + 1;
  localparam NUM_PROD = 2 * NUM_BRANCH;
  localparam NUM_OPERANDS = NUM_PROD + 1;
  localparam SUM_W = PROD_W + 6;
  localparam ROUND_SHIFT = 14;
  localparam ACC_W = SUM_W - ROUND_SHIFT;
  localparam PWR_W = 2 * SAMPLE_W;

  // each product enters the tree with its sign bit flipped, which adds 2^(PROD_W-1). the bias
  // takes that back and adds the rounding half and the +1 of each negated product.
  localparam [SUM_W-1:0] ONE = 1;
  localparam [SUM_W-1:0] PROD_COUNT = NUM_PROD;
  localparam [SUM_W-1:0] NEG_COUNT = NUM_BRANCH;
  localparam [SUM_W-1:0] BIAS_Q = (ONE << (ROUND_SHIFT - 1)) - (PROD_COUNT << (PROD_W - 1));
  localparam [SUM_W-1:0] BIAS_I = BIAS_Q + NEG_COUNT;

  localparam signed [SAMPLE_W-1:0] SAMPLE_MAX = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam signed [SAMPLE_W-1:0] SAMPLE_MIN = {1'b1, {(SAMPLE_W - 1) {1'b0}}};

  // envelope lag of a branch's address
  function integer branch_lag;
    input integer branch;
    begin
      if (branch < NUM_GMP) begin
        branch_lag = branch / NUM_LAGS + branch % NUM_LAGS;
      end else begin
        branch_lag = branch % 2;
      end
    end
  endfunction

  integer             tap;

  // The envelope and the samples are registered as they enter, because the ports are timed as
  // flop to flop. A sample of a cycle without valid is used as the clipper left it, since the
  // clipper output of the zero sample carries the pulse tails of the peaks around it.
  reg     [ENV_W-1:0] env_in_reg;

  always @(posedge clk) begin
    env_in_reg <= s_env;
  end

  // envelope line
  reg  [ENV_W-1:0] env_line_reg[0:ENV_TAPS-1];
  wire [      1:0] env_flags;
  wire             addr_bnd;
  wire             addr_commit;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (tap = 0; tap < ENV_TAPS; tap = tap + 1) begin
        env_line_reg[tap] <= {ENV_W{1'b0}};
      end
    end else begin
      env_line_reg[0] <= env_in_reg;
      for (tap = 1; tap < ENV_TAPS; tap = tap + 1) begin
        env_line_reg[tap] <= env_line_reg[tap-1];
      end
    end
  end

  gd_delay #(
      .WIDTH(2),
      .DELAY(`GD_ACT_ENV_LEAD),
      .RESET(1)
  ) u_env_flags (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({s_env_commit, s_env_bnd}),
      .q    (env_flags)
  );

  assign addr_bnd = env_flags[0];
  assign addr_commit = env_flags[1];

  // settings registered at the unit's edge, far ahead of the boundary
  reg [`GD_SHIFT_W-1:0] shift_in_reg;
  reg                   dpd_en_in_reg;

  always @(posedge clk) begin
    shift_in_reg  <= s_shift;
    dpd_en_in_reg <= s_dpd_en;
  end

  // working shift
  reg  [`GD_SHIFT_W-1:0] shift_work_reg;
  wire [`GD_SHIFT_W-1:0] shift_now;

  assign shift_now = addr_commit ? shift_in_reg : shift_work_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      shift_work_reg <= {`GD_SHIFT_W{1'b0}};
    end else begin
      shift_work_reg <= shift_now;
    end
  end

  // lut addresses, one per envelope lag
  wire [ NUM_ENV_LAGS*IDX_W-1:0] lag_idx;
  wire [NUM_ENV_LAGS*FRAC_W-1:0] lag_frac;
  reg  [ NUM_ENV_LAGS*IDX_W-1:0] lag_idx_reg;
  reg  [NUM_ENV_LAGS*FRAC_W-1:0] lag_frac_reg;
  reg  [NUM_ENV_LAGS*FRAC_W-1:0] interp_frac_reg;
  reg                            rd_en_reg;
  reg                            rd_bnd_reg;

  genvar lag;
  generate
    for (lag = 0; lag < NUM_ENV_LAGS; lag = lag + 1) begin : g_lag
      gd_act_addr u_addr (
          .s_env  (env_line_reg[ENV_TAP0+lag]),
          .s_shift(shift_now),
          .m_idx  (lag_idx[lag*IDX_W+:IDX_W]),
          .m_frac (lag_frac[lag*FRAC_W+:FRAC_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    lag_idx_reg     <= lag_idx;
    lag_frac_reg    <= lag_frac;
    interp_frac_reg <= lag_frac_reg;
  end

  // a read every cycle, because a sample of a cycle without valid still has live taps
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_en_reg  <= 1'b0;
      rd_bnd_reg <= 1'b0;
    end else begin
      rd_en_reg  <= 1'b1;
      rd_bnd_reg <= addr_bnd;
    end
  end

  assign m_rd_en  = rd_en_reg;
  assign m_rd_bnd = rd_bnd_reg;

  genvar branch;
  generate
    for (branch = 0; branch < NUM_BRANCH; branch = branch + 1) begin : g_rd_idx
      assign m_rd_idx[branch*IDX_W+:IDX_W] = lag_idx_reg[branch_lag(branch)*IDX_W+:IDX_W];
    end
  endgenerate

  // sample inputs
  reg [IQ_W-1:0] data_in_reg;
  reg [IQ_W-1:0] nbr_a_in_reg;
  reg [IQ_W-1:0] nbr_b_in_reg;

  // The own sample is reset, or after a one-cycle reset the sample presented in the reset cycle
  // would reach the bypass tap and the output power. The neighbor and envelope inputs feed only
  // the predistortion terms, and no commit can turn those on before the lines have refilled.
  always @(posedge clk) begin
    if (!rst_n) begin
      data_in_reg <= {IQ_W{1'b0}};
    end else begin
      data_in_reg <= s_data;
    end
  end

  always @(posedge clk) begin
    nbr_a_in_reg <= s_nbr_a;
    nbr_b_in_reg <= s_nbr_b;
  end

  // sample tap lines
  reg [IQ_W-1:0] data_line_reg [0:DATA_TAPS-1];
  reg [IQ_W-1:0] nbr_a_line_reg[ 0:NBR_TAPS-1];
  reg [IQ_W-1:0] nbr_b_line_reg[ 0:NBR_TAPS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (tap = 0; tap < DATA_TAPS; tap = tap + 1) begin
        data_line_reg[tap] <= {IQ_W{1'b0}};
      end
      for (tap = 0; tap < NBR_TAPS; tap = tap + 1) begin
        nbr_a_line_reg[tap] <= {IQ_W{1'b0}};
        nbr_b_line_reg[tap] <= {IQ_W{1'b0}};
      end
    end else begin
      data_line_reg[0]  <= data_in_reg;
      nbr_a_line_reg[0] <= nbr_a_in_reg;
      nbr_b_line_reg[0] <= nbr_b_in_reg;
      for (tap = 1; tap < DATA_TAPS; tap = tap + 1) begin
        data_line_reg[tap] <= data_line_reg[tap-1];
      end
      for (tap = 1; tap < NBR_TAPS; tap = tap + 1) begin
        nbr_a_line_reg[tap] <= nbr_a_line_reg[tap-1];
        nbr_b_line_reg[tap] <= nbr_b_line_reg[tap-1];
      end
    end
  end

  // branch data at the multiply stage
  wire [NUM_BRANCH*IQ_W-1:0] branch_data;

  generate
    for (branch = 0; branch < NUM_GMP; branch = branch + 1) begin : g_gmp_data
      assign branch_data[branch*IQ_W+:IQ_W] = data_line_reg[DATA_TAP0+branch/NUM_LAGS];
    end
  endgenerate

  assign branch_data[BRANCH_A*IQ_W+:IQ_W] = nbr_a_line_reg[DATA_TAP0];
  assign branch_data[(BRANCH_A+1)*IQ_W+:IQ_W] = nbr_a_line_reg[DATA_TAP0+1];
  assign branch_data[BRANCH_B*IQ_W+:IQ_W] = nbr_b_line_reg[DATA_TAP0];
  assign branch_data[(BRANCH_B+1)*IQ_W+:IQ_W] = nbr_b_line_reg[DATA_TAP0+1];

  // working dpd enable and the bypass decision
  reg  dpd_work_reg;
  wire dpd_now;
  wire dpd_read;
  wire use_read;
  wire use_round;

  assign dpd_now = s_commit ? dpd_en_in_reg : dpd_work_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dpd_work_reg <= 1'b0;
    end else begin
      dpd_work_reg <= dpd_now;
    end
  end

  gd_delay #(
      .WIDTH(1),
      .DELAY(DPD_DELAY),
      .RESET(1)
  ) u_dpd_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (dpd_now),
      .q    (dpd_read)
  );

  assign use_read = dpd_read && s_rd_valid;

  gd_delay #(
      .WIDTH(1),
      .DELAY(USE_DELAY),
      .RESET(1)
  ) u_use_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (use_read),
      .q    (use_round)
  );

  gd_delay #(
      .WIDTH(GEN_W),
      .DELAY(GEN_DELAY),
      .RESET(1)
  ) u_gen_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (s_rd_gen),
      .q    (m_gen)
  );

  // branches
  wire [SUM_W*NUM_OPERANDS-1:0] operands_i;
  wire [SUM_W*NUM_OPERANDS-1:0] operands_q;

  generate
    for (branch = 0; branch < NUM_BRANCH; branch = branch + 1) begin : g_branch
      wire [PROD_W-1:0] prod_ii;
      wire [PROD_W-1:0] prod_qq;
      wire [PROD_W-1:0] prod_iq;
      wire [PROD_W-1:0] prod_qi;

      gd_act_branch u_branch (
          .clk      (clk),
          .s_word   (s_rd_data[branch*WORD_W+:WORD_W]),
          .s_frac   (interp_frac_reg[branch_lag(branch)*FRAC_W+:FRAC_W]),
          .s_data   (branch_data[branch*IQ_W+:IQ_W]),
          .m_prod_ii(prod_ii),
          .m_prod_qq(prod_qq),
          .m_prod_iq(prod_iq),
          .m_prod_qi(prod_qi)
      );

      // the q-by-q product is subtracted, as its ones' complement plus one in the bias
      assign operands_i[(2*branch)*SUM_W+:SUM_W] = {
        {(SUM_W - PROD_W) {1'b0}}, ~prod_ii[PROD_W-1], prod_ii[PROD_W-2:0]
      };
      assign operands_i[(2*branch+1)*SUM_W+:SUM_W] = {
        {(SUM_W - PROD_W) {1'b0}}, prod_qq[PROD_W-1], ~prod_qq[PROD_W-2:0]
      };
      assign operands_q[(2*branch)*SUM_W+:SUM_W] = {
        {(SUM_W - PROD_W) {1'b0}}, ~prod_iq[PROD_W-1], prod_iq[PROD_W-2:0]
      };
      assign operands_q[(2*branch+1)*SUM_W+:SUM_W] = {
        {(SUM_W - PROD_W) {1'b0}}, ~prod_qi[PROD_W-1], prod_qi[PROD_W-2:0]
      };
    end
  endgenerate

  assign operands_i[NUM_PROD*SUM_W+:SUM_W] = BIAS_I;
  assign operands_q[NUM_PROD*SUM_W+:SUM_W] = BIAS_Q;

  // carry-save trees
  wire [SUM_W-1:0] tree_sum_i;
  wire [SUM_W-1:0] tree_carry_i;
  wire [SUM_W-1:0] tree_sum_q;
  wire [SUM_W-1:0] tree_carry_q;
  reg  [SUM_W-1:0] tree_sum_i_reg;
  reg  [SUM_W-1:0] tree_carry_i_reg;
  reg  [SUM_W-1:0] tree_sum_q_reg;
  reg  [SUM_W-1:0] tree_carry_q_reg;

  gd_act_tree #(
      .NUM_IN(NUM_OPERANDS),
      .WIDTH (SUM_W)
  ) u_tree_i (
      .s_operands(operands_i),
      .m_sum     (tree_sum_i),
      .m_carry   (tree_carry_i)
  );

  gd_act_tree #(
      .NUM_IN(NUM_OPERANDS),
      .WIDTH (SUM_W)
  ) u_tree_q (
      .s_operands(operands_q),
      .m_sum     (tree_sum_q),
      .m_carry   (tree_carry_q)
  );

  always @(posedge clk) begin
    tree_sum_i_reg   <= tree_sum_i;
    tree_carry_i_reg <= tree_carry_i;
    tree_sum_q_reg   <= tree_sum_q;
    tree_carry_q_reg <= tree_carry_q;
  end

  // carry-propagate add, kept alone in its stage
  wire [SUM_W-1:0] total_i;
  wire [SUM_W-1:0] total_q;
  reg  [ACC_W-1:0] acc_i_reg;
  reg  [ACC_W-1:0] acc_q_reg;
  wire             unused_total;

  assign total_i = tree_sum_i_reg + tree_carry_i_reg;
  assign total_q = tree_sum_q_reg + tree_carry_q_reg;
  assign unused_total = |{total_i[ROUND_SHIFT-1:0], total_q[ROUND_SHIFT-1:0]};

  always @(posedge clk) begin
    acc_i_reg <= total_i[SUM_W-1:ROUND_SHIFT];
    acc_q_reg <= total_q[SUM_W-1:ROUND_SHIFT];
  end

  // saturation and bypass
  wire                overflow_i;
  wire                overflow_q;
  wire [SAMPLE_W-1:0] round_i;
  wire [SAMPLE_W-1:0] round_q;
  wire [    IQ_W-1:0] bypass_data;
  reg  [    IQ_W-1:0] data_out_reg;
  reg                 sat_hit_reg;

  assign overflow_i = !(&acc_i_reg[ACC_W-1:SAMPLE_W-1]) && (|acc_i_reg[ACC_W-1:SAMPLE_W-1]);
  assign overflow_q = !(&acc_q_reg[ACC_W-1:SAMPLE_W-1]) && (|acc_q_reg[ACC_W-1:SAMPLE_W-1]);
  assign round_i = !overflow_i ? acc_i_reg[SAMPLE_W-1:0] :
      acc_i_reg[ACC_W-1] ? SAMPLE_MIN : SAMPLE_MAX;
  assign round_q = !overflow_q ? acc_q_reg[SAMPLE_W-1:0] :
      acc_q_reg[ACC_W-1] ? SAMPLE_MIN : SAMPLE_MAX;
  assign bypass_data = data_line_reg[BYPASS_TAP];

  always @(posedge clk) begin
    if (!rst_n) begin
      data_out_reg <= {IQ_W{1'b0}};
      sat_hit_reg  <= 1'b0;
    end else begin
      data_out_reg <= use_round ? {round_q, round_i} : bypass_data;
      sat_hit_reg  <= use_round && (overflow_i || overflow_q);
    end
  end

  assign m_data = data_out_reg;
  assign m_sat_hit = sat_hit_reg;

  // output power
  wire signed [SAMPLE_W-1:0] out_i;
  wire signed [SAMPLE_W-1:0] out_q;
  reg         [   PWR_W-1:0] square_i_reg;
  reg         [   PWR_W-1:0] square_q_reg;
  wire        [   PWR_W-1:0] power;
  reg         [        15:0] pwr_reg;
  wire                       unused_power;

  assign out_i = data_out_reg[SAMPLE_W-1:0];
  assign out_q = data_out_reg[IQ_W-1:SAMPLE_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      square_i_reg <= {PWR_W{1'b0}};
      square_q_reg <= {PWR_W{1'b0}};
    end else begin
      square_i_reg <= out_i * out_i;
      square_q_reg <= out_q * out_q;
    end
  end

  assign power = square_i_reg + square_q_reg;
  assign unused_power = |power[PWR_W-17:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      pwr_reg <= 16'd0;
    end else begin
      pwr_reg <= power[PWR_W-1:PWR_W-16];
    end
  end

  assign m_pwr = pwr_reg;

endmodule
