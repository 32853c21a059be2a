`include "gd_defs.vh"

module gd_cfr_clip (
    input wire clk,
    input wire rst_n,

    // stage 2 output, with B of a commit boundary marked
    input wire [`GD_IQ_W-1:0] s_data,
    input wire                s_commit,

    // active settings
    input wire        s_cfr_en,
    input wire [15:0] s_clip_level,

    // clamped envelope at depth 3, clipped sample and hit at depth 6
    output wire [`GD_ENV_W-1:0] m_env,
    output wire [ `GD_IQ_W-1:0] m_data,
    output wire                 m_clip_hit
);

  localparam SAMPLE_W = `GD_SAMPLE_W;
  localparam POWER_W = 32;
  localparam MANT_W = `GD_RSQRT_MANT_W;
  localparam EXP_W = `GD_RSQRT_EXP_W;
  localparam SCALE_W = 16 + MANT_W;
  localparam UNITY_SHIFT = 15;
  localparam FILL_W = 3;
  localparam [4:0] SCALE_SHIFT = 5'd17;
  localparam [UNITY_SHIFT-1:0] SCALE_MAX = 15'h7fff;
  localparam [POWER_W-1:0] ENV_MAX = {1'b0, `GD_ENV_MAX};

  // cycles since reset
  localparam [FILL_W-1:0] FILL_FULL = 3'd7;
  localparam [FILL_W-1:0] FILL_LOADED = 3'd4;

  // cycles after s_data at which each step sees its sample
  localparam [FILL_W-1:0] DEPTH_POWER = 3'd2;
  localparam [FILL_W-1:0] DEPTH_SCALE = 3'd5;
  localparam DATA_DELAY = 5;
  localparam HIT_DELAY = 3;

  reg  [     FILL_W-1:0] fill_reg;
  reg  [            3:1] commit_reg;
  reg  [    POWER_W-1:0] level_sq_active_reg;
  reg                    cfr_en_reg;
  reg  [    POWER_W-1:0] level_sq_reg;
  reg  [           15:0] level_reg;
  reg  [    POWER_W-2:0] square_i_reg;
  reg  [    POWER_W-2:0] square_q_reg;
  reg  [    POWER_W-1:0] power_reg;
  reg  [  `GD_ENV_W-1:0] env_reg;
  reg  [UNITY_SHIFT-1:0] scale_low_reg;
  reg                    scale_full_reg;
  reg  [   `GD_IQ_W-1:0] data_reg;
  reg                    hit_reg;

  wire [     MANT_W-1:0] rsqrt_mant;
  wire [      EXP_W-1:0] rsqrt_exp;
  wire [   `GD_IQ_W-1:0] data_late;
  wire                   hit_late;

  // cycles since reset, saturating
  always @(posedge clk) begin
    if (!rst_n) begin
      fill_reg <= {FILL_W{1'b0}};
    end else if (fill_reg != FILL_FULL) begin
      fill_reg <= fill_reg + 1'b1;
    end
  end

  // commit mark at depths 1 to 3
  always @(posedge clk) begin
    if (!rst_n) begin
      commit_reg <= 3'b000;
    end else begin
      commit_reg <= {commit_reg[2:1], s_commit};
    end
  end

  // working copies, switched when B reaches the envelope compare at depth 2
  // and the scale multiply at depth 4
  wire initial_load = !rst_n || (fill_reg < FILL_LOADED);

  always @(posedge clk) begin
    level_sq_active_reg <= s_clip_level * s_clip_level;
  end

  always @(posedge clk) begin
    if (initial_load || commit_reg[1]) begin
      cfr_en_reg   <= s_cfr_en;
      level_sq_reg <= level_sq_active_reg;
    end
  end

  always @(posedge clk) begin
    if (initial_load || commit_reg[3]) begin
      level_reg <= s_clip_level;
    end
  end

  // power
  wire signed [  SAMPLE_W-1:0] in_i = $signed(s_data[SAMPLE_W-1:0]);
  wire signed [  SAMPLE_W-1:0] in_q = $signed(s_data[2*SAMPLE_W-1:SAMPLE_W]);
  // a square fits 31 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [2*SAMPLE_W-1:0] square_i = in_i * in_i;
  wire signed [2*SAMPLE_W-1:0] square_q = in_q * in_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    square_i_reg <= square_i[POWER_W-2:0];
    square_q_reg <= square_q[POWER_W-2:0];
    power_reg    <= {1'b0, square_i_reg} + {1'b0, square_q_reg};
  end

  // envelope and clip decision
  wire [POWER_W-1:0] power = (fill_reg >= DEPTH_POWER) ? power_reg : {POWER_W{1'b0}};
  wire over = power > level_sq_reg;
  wire hit = cfr_en_reg && over;
  // The clip level squared can pass the largest 31-bit envelope, so the cap
  // is held to it.
  wire [POWER_W-1:0] envelope_cap = (cfr_en_reg && level_sq_reg < ENV_MAX) ? level_sq_reg : ENV_MAX;
  wire [`GD_ENV_W-1:0] envelope = (power > envelope_cap) ? envelope_cap[`GD_ENV_W-1:0] :
                                   power[`GD_ENV_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      env_reg <= {`GD_ENV_W{1'b0}};
    end else begin
      env_reg <= envelope;
    end
  end

  gd_delay #(
      .WIDTH(1),
      .DELAY(HIT_DELAY),
      .RESET(1)
  ) u_hit_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (hit),
      .q    (hit_late)
  );

  // scale
  gd_rsqrt u_rsqrt (
      .clk    (clk),
      .s_value(power_reg),
      .m_mant (rsqrt_mant),
      .m_exp  (rsqrt_exp)
  );

  // the overflow test masks the product instead of reading the shifted one, because the
  // multiply, the shift and the test miss the clock in a row
  wire [5:0] scale_shift = {1'b0, SCALE_SHIFT} - {2'b00, rsqrt_exp};
  wire [SCALE_W-1:0] full_mask = {SCALE_W{1'b1}} << (UNITY_SHIFT + scale_shift);
  wire [SCALE_W-1:0] scale = level_reg * rsqrt_mant;
  // only the low bits of the shifted product are used, the overflow test reads the mask
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SCALE_W-1:0] scale_down = scale >> scale_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [UNITY_SHIFT-1:0] scale_low = scale_down[UNITY_SHIFT-1:0];
  wire scale_full = |(scale & full_mask);

  // the saturation is applied after the register, because the multiply and the overflow
  // test leave no room for the select in front of it
  always @(posedge clk) begin
    scale_low_reg  <= scale_low;
    scale_full_reg <= scale_full;
  end

  wire [UNITY_SHIFT-1:0] scale_sat = scale_full_reg ? SCALE_MAX : scale_low_reg;

  // clipped sample
  gd_delay #(
      .WIDTH(`GD_IQ_W),
      .DELAY(DATA_DELAY),
      .RESET(0)
  ) u_data_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (s_data),
      .q    (data_late)
  );

  wire [`GD_IQ_W-1:0] data_live = (fill_reg >= DEPTH_SCALE) ? data_late : {`GD_IQ_W{1'b0}};
  wire signed [SAMPLE_W-1:0] late_i = $signed(data_live[SAMPLE_W-1:0]);
  wire signed [SAMPLE_W-1:0] late_q = $signed(data_live[2*SAMPLE_W-1:SAMPLE_W]);
  wire signed [UNITY_SHIFT:0] scale_signed = $signed({1'b0, scale_sat});
  // the scale is below one, so the fraction and the top bit are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SAMPLE_W+UNITY_SHIFT:0] clip_i = late_i * scale_signed;
  wire signed [SAMPLE_W+UNITY_SHIFT:0] clip_q = late_q * scale_signed;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`GD_IQ_W-1:0] clipped = {
    clip_q[UNITY_SHIFT+SAMPLE_W-1:UNITY_SHIFT], clip_i[UNITY_SHIFT+SAMPLE_W-1:UNITY_SHIFT]
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      data_reg <= {`GD_IQ_W{1'b0}};
      hit_reg  <= 1'b0;
    end else begin
      data_reg <= hit_late ? clipped : data_live;
      hit_reg  <= hit_late;
    end
  end

  assign m_env      = env_reg;
  assign m_data     = data_reg;
  assign m_clip_hit = hit_reg;

endmodule
