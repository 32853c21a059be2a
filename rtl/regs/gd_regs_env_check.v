`include "gd_defs.vh"

module gd_regs_env_check #(
    parameter NUM_CHAINS = `GD_NUM_CHAINS
) (
    input  wire [`GD_NBR_OFS_W-1:0] s_nbr_a,
    input  wire [`GD_NBR_OFS_W-1:0] s_nbr_b,
    output wire                     m_ok
);

  localparam integer MASK_INT = NUM_CHAINS - 1;
  localparam [5:0] CHAIN_MASK = MASK_INT[5:0];
  localparam signed [5:0] OFFSET_MIN = -6'sd8;
  localparam signed [5:0] OFFSET_MAX = 6'sd8;

  wire signed [5:0] offset_a;
  wire signed [5:0] offset_b;
  wire        [5:0] distance;
  wire              range_ok;
  wire              self_ok;
  wire              distinct_ok;

  assign offset_a = {s_nbr_a[`GD_NBR_OFS_W-1], s_nbr_a};
  assign offset_b = {s_nbr_b[`GD_NBR_OFS_W-1], s_nbr_b};

  assign range_ok = (offset_a >= OFFSET_MIN) && (offset_a <= OFFSET_MAX) &&
                    (offset_b >= OFFSET_MIN) && (offset_b <= OFFSET_MAX);

  // zero or a multiple of the chain count resolves to the chain itself
  assign self_ok = ((offset_a & CHAIN_MASK) != 6'd0) && ((offset_b & CHAIN_MASK) != 6'd0);

  assign distance = offset_a - offset_b;
  assign distinct_ok = (distance & CHAIN_MASK) != 6'd0;

  assign m_ok = range_ok && self_ok && distinct_ok;

endmodule
