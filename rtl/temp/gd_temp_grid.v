`include "gd_defs.vh"

module gd_temp_grid (
    input wire clk,
    input wire rst_n,

    input wire                       s_valid,
    input wire [`GD_TEMP_POINTS-1:0] s_points,
    input wire [     `GD_TEMP_W-1:0] s_base,
    input wire [`GD_TEMP_STEP_W-1:0] s_step,
    input wire [     `GD_TEMP_W-1:0] s_temp,

    output wire                        m_valid,
    output wire                        m_found,
    output wire [`GD_TEMP_POINT_W-1:0] m_lo,
    output wire [`GD_TEMP_POINT_W-1:0] m_hi,
    output wire [ `GD_TEMP_FRAC_W-1:0] m_frac
);

  localparam POINTS = `GD_TEMP_POINTS;
  localparam POINT_W = `GD_TEMP_POINT_W;
  localparam TEMP_W = `GD_TEMP_W;
  localparam GRID_W = TEMP_W + 1;
  localparam DIST_W = 11;
  localparam RECIP_W = 17;
  localparam PROD_W = DIST_W + RECIP_W;
  localparam FRAC_W = `GD_TEMP_FRAC_W;
  localparam [FRAC_W-1:0] FRAC_ONE = 17'h10000;

  integer k;

  // reciprocal of the point distance, round(65536 / n)
  function [RECIP_W-1:0] recip;
    input [POINT_W-1:0] n;
    begin
      case (n)
        3'd1: recip = 17'd65536;
        3'd2: recip = 17'd32768;
        3'd3: recip = 17'd21845;
        3'd4: recip = 17'd16384;
        3'd5: recip = 17'd13107;
        3'd6: recip = 17'd10923;
        3'd7: recip = 17'd9362;
        default: recip = 17'd0;
      endcase
    end
  endfunction

  function signed [GRID_W-1:0] grid_point;
    input [TEMP_W-1:0] base;
    input [`GD_TEMP_STEP_W-1:0] step;
    input [POINT_W-1:0] point;
    begin
      grid_point = $signed({base[TEMP_W-1], base}) + $signed({2'b00, {8'd0, point} << step});
    end
  endfunction

  // stage 1: nearest valid points below and above
  reg                       lo_found;
  reg                       hi_found;
  reg         [POINT_W-1:0] lo_point;
  reg         [POINT_W-1:0] hi_point;
  wire signed [ GRID_W-1:0] temp_wide = {s_temp[TEMP_W-1], s_temp};

  always @(*) begin
    lo_found = 1'b0;
    hi_found = 1'b0;
    lo_point = {POINT_W{1'b0}};
    hi_point = {POINT_W{1'b0}};
    for (k = 0; k < POINTS; k = k + 1) begin
      if (s_points[k] && grid_point(s_base, s_step, k[POINT_W-1:0]) <= temp_wide) begin
        lo_found = 1'b1;
        lo_point = k[POINT_W-1:0];
      end
    end
    for (k = POINTS - 1; k >= 0; k = k - 1) begin
      if (s_points[k] && grid_point(s_base, s_step, k[POINT_W-1:0]) >= temp_wide) begin
        hi_found = 1'b1;
        hi_point = k[POINT_W-1:0];
      end
    end
  end

  reg s1_valid_reg;
  reg s1_lo_found_reg;
  reg s1_hi_found_reg;
  reg [POINT_W-1:0] s1_lo_reg;
  reg [POINT_W-1:0] s1_hi_reg;
  reg [TEMP_W-1:0] s1_temp_reg;
  reg [TEMP_W-1:0] s1_base_reg;
  reg [`GD_TEMP_STEP_W-1:0] s1_step_reg;

  // stage 2: distance and point span
  reg s2_valid_reg;
  reg s2_found_reg;
  reg s2_span_reg;
  reg [POINT_W-1:0] s2_lo_reg;
  reg [POINT_W-1:0] s2_hi_reg;
  reg [DIST_W-1:0] s2_dist_reg;
  reg [RECIP_W-1:0] s2_recip_reg;
  reg [`GD_TEMP_STEP_W-1:0] s2_step_reg;

  wire signed [GRID_W-1:0] lo_grid = grid_point(s1_base_reg, s1_step_reg, s1_lo_reg);
  wire signed [GRID_W-1:0] distance = $signed({s1_temp_reg[TEMP_W-1], s1_temp_reg}) - lo_grid;
  wire span = s1_lo_found_reg && s1_hi_found_reg && s1_lo_reg != s1_hi_reg;

  // stage 3: distance times reciprocal
  reg s3_valid_reg;
  reg s3_found_reg;
  reg s3_span_reg;
  reg [POINT_W-1:0] s3_lo_reg;
  reg [POINT_W-1:0] s3_hi_reg;
  reg [PROD_W-1:0] s3_prod_reg;
  reg [`GD_TEMP_STEP_W-1:0] s3_step_reg;

  // stage 4: scale and clamp
  reg s4_valid_reg;
  reg s4_found_reg;
  reg [POINT_W-1:0] s4_lo_reg;
  reg [POINT_W-1:0] s4_hi_reg;
  reg [FRAC_W-1:0] s4_frac_reg;

  wire [PROD_W-1:0] scaled = s3_prod_reg >> s3_step_reg;

  wire unused_distance = ^distance[GRID_W-1:DIST_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      s4_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= s_valid;
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_valid_reg;
      s4_valid_reg <= s3_valid_reg;
    end
  end

  always @(posedge clk) begin
    s1_lo_found_reg <= lo_found;
    s1_hi_found_reg <= hi_found;
    s1_lo_reg       <= lo_point;
    s1_hi_reg       <= hi_point;
    s1_temp_reg     <= s_temp;
    s1_base_reg     <= s_base;
    s1_step_reg     <= s_step;

    // a single side stands for both ends with no weight
    s2_found_reg    <= s1_lo_found_reg || s1_hi_found_reg;
    s2_span_reg     <= span;
    s2_lo_reg       <= s1_lo_found_reg ? s1_lo_reg : s1_hi_reg;
    s2_hi_reg       <= s1_hi_found_reg ? s1_hi_reg : s1_lo_reg;
    s2_dist_reg     <= span ? distance[DIST_W-1:0] : {DIST_W{1'b0}};
    s2_recip_reg    <= recip(s1_hi_reg - s1_lo_reg);
    s2_step_reg     <= s1_step_reg;

    s3_found_reg    <= s2_found_reg;
    s3_span_reg     <= s2_span_reg;
    s3_lo_reg       <= s2_lo_reg;
    s3_hi_reg       <= s2_hi_reg;
    s3_prod_reg     <= s2_dist_reg * s2_recip_reg;
    s3_step_reg     <= s2_step_reg;

    s4_found_reg    <= s3_found_reg;
    s4_lo_reg       <= s3_lo_reg;
    s4_hi_reg       <= s3_hi_reg;
    if (!s3_span_reg) begin
      s4_frac_reg <= {FRAC_W{1'b0}};
    end else if (scaled >= {{(PROD_W - FRAC_W) {1'b0}}, FRAC_ONE}) begin
      s4_frac_reg <= FRAC_ONE;
    end else begin
      s4_frac_reg <= scaled[FRAC_W-1:0];
    end
  end

  assign m_valid = s4_valid_reg;
  assign m_found = s4_found_reg;
  assign m_lo    = s4_lo_reg;
  assign m_hi    = s4_hi_reg;
  assign m_frac  = s4_frac_reg;

endmodule
