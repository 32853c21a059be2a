module gd_solve_rsqrt_step (
    input  wire        clk,
    input  wire [31:0] s_mu,
    input  wire [31:0] s_t,
    output wire [31:0] m_mu,
    output wire [31:0] m_t
);

  localparam MUL_DELAY = 3;
  localparam T_DELAY = 2 * MUL_DELAY + 1;
  localparam [33:0] THREE = 34'h300000000;

  // t and mu wait for the square and its product with mu
  reg [31:0] t_delay_reg[0:T_DELAY-1];
  reg [31:0] mu_delay_reg[0:3*MUL_DELAY];
  integer stage;

  always @(posedge clk) begin
    t_delay_reg[0] <= s_t;
    for (stage = 1; stage < T_DELAY; stage = stage + 1) t_delay_reg[stage] <= t_delay_reg[stage-1];
    mu_delay_reg[0] <= s_mu;
    for (stage = 1; stage <= 3 * MUL_DELAY; stage = stage + 1) begin
      mu_delay_reg[stage] <= mu_delay_reg[stage-1];
    end
  end

  // t * t, 32 fraction bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [65:0] square;
  wire [67:0] scaled;
  wire [67:0] next;
  /* verilator lint_on UNUSEDSIGNAL */

  gd_solve_mul #(
      .A_W(33),
      .B_W(33)
  ) u_square (
      .clk      (clk),
      .s_a      ({1'b0, s_t}),
      .s_b      ({1'b0, s_t}),
      .m_product(square)
  );

  // mu * t * t
  gd_solve_mul #(
      .A_W(33),
      .B_W(35)
  ) u_scale (
      .clk      (clk),
      .s_a      ({1'b0, mu_delay_reg[MUL_DELAY-1]}),
      .s_b      ({1'b0, square[61:28]}),
      .m_product(scaled)
  );

  reg [33:0] half_reg;

  always @(posedge clk) begin
    half_reg <= THREE - scaled[65:32];
  end

  // t * (3 - mu * t * t) / 2
  gd_solve_mul #(
      .A_W(33),
      .B_W(35)
  ) u_next (
      .clk      (clk),
      .s_a      ({1'b0, t_delay_reg[T_DELAY-1]}),
      .s_b      ({1'b0, half_reg}),
      .m_product(next)
  );

  assign m_t  = next[64:33];
  assign m_mu = mu_delay_reg[3*MUL_DELAY];

endmodule
