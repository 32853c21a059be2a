`include "gd_defs.vh"

module gd_act_addr (
    input  wire [     `GD_ENV_W-1:0] s_env,
    input  wire [   `GD_SHIFT_W-1:0] s_shift,
    output wire [ `GD_LUT_IDX_W-1:0] m_idx,
    output wire [`GD_LUT_FRAC_W-1:0] m_frac
);

  localparam SHIFT_MAX = (1 << `GD_SHIFT_W) - 1;
  localparam WIDE_W = `GD_ENV_W + SHIFT_MAX;
  localparam IDX_LSB = `GD_ENV_W - `GD_LUT_IDX_W;
  localparam FRAC_LSB = IDX_LSB - `GD_LUT_FRAC_W;

  wire [   WIDE_W-1:0] shifted;
  wire                 saturate;
  wire [`GD_ENV_W-1:0] address;
  wire                 unused_address;

  assign shifted = {{SHIFT_MAX{1'b0}}, s_env} << s_shift;
  assign saturate = |shifted[WIDE_W-1:`GD_ENV_W];
  assign address = saturate ? `GD_ENV_MAX : shifted[`GD_ENV_W-1:0];

  assign m_idx = address[`GD_ENV_W-1:IDX_LSB];
  assign m_frac = address[IDX_LSB-1:FRAC_LSB];
  assign unused_address = |address[FRAC_LSB-1:0];

endmodule
