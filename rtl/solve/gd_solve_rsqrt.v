module gd_solve_rsqrt #(
    parameter FX_W  = 34,
    parameter TAG_W = 8
) (
    input wire clk,
    input wire rst_n,

    // pivot, positive, 30 fraction bits
    input wire             s_valid,
    input wire [ FX_W-1:0] s_value,
    input wire [TAG_W-1:0] s_tag,

    // 1/sqrt(value) = m_mant * 2^(m_exp - 31)
    output wire             m_valid,
    output wire [     31:0] m_mant,
    output wire [      7:0] m_exp,
    output wire [TAG_W-1:0] m_tag
);

  localparam SEED_DELAY = 2;
  localparam MUL_DELAY = 3;
  localparam STEP_DELAY = 3 * MUL_DELAY + 1;
  localparam LATENCY = SEED_DELAY + 1 + 2 * STEP_DELAY + 1;

  // seed from the table
  wire [31:0] clamped = (s_value[FX_W-1:32] != 0) ? 32'hffffffff :
      (s_value[31:0] == 32'd0) ? 32'd1 : s_value[31:0];
  wire [17:0] seed_mant;
  wire [3:0] seed_exp;

  gd_rsqrt u_seed (
      .clk   (clk),
      .s_value(clamped),
      .m_mant(seed_mant),
      .m_exp (seed_exp)
  );

  reg [31:0] value_delay_reg[0:SEED_DELAY-1];
  integer    stage;

  always @(posedge clk) begin
    value_delay_reg[0] <= clamped;
    for (stage = 1; stage < SEED_DELAY; stage = stage + 1) begin
      value_delay_reg[stage] <= value_delay_reg[stage-1];
    end
  end

  // normalized argument in [1/4, 1) and the seed in [1, 2]
  reg [31:0] mu_reg;
  reg [31:0] t0_reg;
  reg [ 3:0] exp_reg;

  always @(posedge clk) begin
    mu_reg  <= value_delay_reg[SEED_DELAY-1] << {seed_exp, 1'b0};
    t0_reg  <= {seed_mant, 14'd0};
    exp_reg <= seed_exp;
  end

  // two newton steps t = t * (3 - mu * t * t) / 2
  wire [31:0] t1;
  wire [31:0] t2;
  wire [31:0] mu1;

  gd_solve_rsqrt_step u_step_1 (
      .clk (clk),
      .s_mu(mu_reg),
      .s_t (t0_reg),
      .m_mu(mu1),
      .m_t (t1)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  gd_solve_rsqrt_step u_step_2 (
      .clk (clk),
      .s_mu(mu1),
      .s_t (t1),
      .m_mu(),
      .m_t (t2)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // side band
  reg [  TAG_W-1:0] tag_reg     [           0:LATENCY-1];
  reg [        3:0] side_exp_reg[SEED_DELAY+1:LATENCY-1];
  reg [LATENCY-1:0] valid_reg;

  always @(posedge clk) begin
    tag_reg[0] <= s_tag;
    for (stage = 1; stage < LATENCY; stage = stage + 1) tag_reg[stage] <= tag_reg[stage-1];
    side_exp_reg[SEED_DELAY+1] <= exp_reg;
    for (stage = SEED_DELAY + 2; stage < LATENCY; stage = stage + 1) begin
      side_exp_reg[stage] <= side_exp_reg[stage-1];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) valid_reg <= {LATENCY{1'b0}};
    else valid_reg <= {valid_reg[LATENCY-2:0], s_valid};
  end

  // 1/sqrt(value) = t * 2^(e - 1), t in [1, 2]
  reg  [31:0] out_mant_reg;
  reg  [ 7:0] out_exp_reg;
  wire [ 3:0] final_exp = side_exp_reg[LATENCY-2];

  always @(posedge clk) begin
    if (t2[31]) begin
      out_mant_reg <= t2;
      out_exp_reg  <= {4'd0, final_exp};
    end else begin
      out_mant_reg <= {t2[30:0], 1'b0};
      out_exp_reg  <= {4'd0, final_exp} - 8'd1;
    end
  end

  assign m_valid = valid_reg[LATENCY-1];
  assign m_mant  = out_mant_reg;
  assign m_exp   = out_exp_reg;
  assign m_tag   = tag_reg[LATENCY-1];

endmodule
