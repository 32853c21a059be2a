`include "gd_defs.vh"
`include "regs/gd_regs_map.vh"

module gd_regs_chain #(
    parameter NUM_CHAINS = `GD_NUM_CHAINS,
    parameter CHAIN      = 0
) (
    input wire clk,
    input wire rst_n,

    // shadow writes, fields already merged and checked
    input wire                     s_ctrl_wr,
    input wire [   `GD_CTRL_W-1:0] s_ctrl_data,
    input wire                     s_env_wr,
    input wire [  `GD_SHIFT_W-1:0] s_shift_data,
    input wire [`GD_NBR_OFS_W-1:0] s_nbr_a_data,
    input wire [`GD_NBR_OFS_W-1:0] s_nbr_b_data,

    // commit
    input wire s_load,

    // shadow copy for reads
    output wire [   `GD_CTRL_W-1:0] m_ctrl_shadow,
    output wire [  `GD_SHIFT_W-1:0] m_shift_shadow,
    output wire [`GD_NBR_OFS_W-1:0] m_nbr_a_shadow,
    output wire [`GD_NBR_OFS_W-1:0] m_nbr_b_shadow,

    // active copy
    output wire                   m_enable,
    output wire                   m_cfr_en,
    output wire                   m_dpd_en,
    output wire                   m_adapt_en,
    output wire                   m_temp_en,
    output wire [`GD_SHIFT_W-1:0] m_shift,
    output wire [`GD_CHAIN_W-1:0] m_nbr_a,
    output wire [`GD_CHAIN_W-1:0] m_nbr_b,
    output wire                   m_env_changed
);

  localparam [`GD_CTRL_W-1:0] CTRL_RESET = 5'b00001;
  localparam [`GD_NBR_OFS_W-1:0] NBR_A_RESET = 5'h01;
  localparam [`GD_NBR_OFS_W-1:0] NBR_B_RESET = 5'h1f;

  localparam integer MASK_INT = NUM_CHAINS - 1;
  localparam integer NBR_A_INT = (CHAIN + 1) % NUM_CHAINS;
  localparam integer NBR_B_INT = (CHAIN + NUM_CHAINS - 1) % NUM_CHAINS;
  localparam integer CHAIN_INT = CHAIN;
  localparam [6:0] CHAIN_INDEX = CHAIN_INT[6:0];
  localparam [6:0] CHAIN_MASK = MASK_INT[6:0];
  localparam [`GD_CHAIN_W-1:0] NBR_A_INDEX_RESET = NBR_A_INT[`GD_CHAIN_W-1:0];
  localparam [`GD_CHAIN_W-1:0] NBR_B_INDEX_RESET = NBR_B_INT[`GD_CHAIN_W-1:0];

  reg  [   `GD_CTRL_W-1:0] ctrl_shadow_reg;
  reg  [  `GD_SHIFT_W-1:0] shift_shadow_reg;
  reg  [`GD_NBR_OFS_W-1:0] nbr_a_shadow_reg;
  reg  [`GD_NBR_OFS_W-1:0] nbr_b_shadow_reg;

  reg  [   `GD_CTRL_W-1:0] ctrl_active_reg;
  reg  [  `GD_SHIFT_W-1:0] shift_active_reg;
  reg  [`GD_NBR_OFS_W-1:0] nbr_a_active_reg;
  reg  [`GD_NBR_OFS_W-1:0] nbr_b_active_reg;
  reg  [  `GD_CHAIN_W-1:0] nbr_a_index_reg;
  reg  [  `GD_CHAIN_W-1:0] nbr_b_index_reg;
  reg                      env_changed_reg;

  wire                     env_differs;

  // offsets are taken modulo a power-of-two chain count
  function [`GD_CHAIN_W-1:0] resolve;
    input [`GD_NBR_OFS_W-1:0] offset;
    reg [6:0] sum;
    begin
      sum     = CHAIN_INDEX + {{2{offset[`GD_NBR_OFS_W-1]}}, offset};
      sum     = sum & CHAIN_MASK;
      resolve = sum[`GD_CHAIN_W-1:0];
    end
  endfunction

  // shadow copy
  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_shadow_reg  <= CTRL_RESET;
      shift_shadow_reg <= {`GD_SHIFT_W{1'b0}};
      nbr_a_shadow_reg <= NBR_A_RESET;
      nbr_b_shadow_reg <= NBR_B_RESET;
    end else begin
      if (s_ctrl_wr) begin
        ctrl_shadow_reg <= s_ctrl_data;
      end
      if (s_env_wr) begin
        shift_shadow_reg <= s_shift_data;
        nbr_a_shadow_reg <= s_nbr_a_data;
        nbr_b_shadow_reg <= s_nbr_b_data;
      end
    end
  end

  assign env_differs = (shift_shadow_reg != shift_active_reg) ||
                       (nbr_a_shadow_reg != nbr_a_active_reg) ||
                       (nbr_b_shadow_reg != nbr_b_active_reg);

  // active copy
  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_active_reg  <= CTRL_RESET;
      shift_active_reg <= {`GD_SHIFT_W{1'b0}};
      nbr_a_active_reg <= NBR_A_RESET;
      nbr_b_active_reg <= NBR_B_RESET;
      nbr_a_index_reg  <= NBR_A_INDEX_RESET;
      nbr_b_index_reg  <= NBR_B_INDEX_RESET;
      env_changed_reg  <= 1'b0;
    end else begin
      env_changed_reg <= s_load && env_differs;
      if (s_load) begin
        ctrl_active_reg  <= ctrl_shadow_reg;
        shift_active_reg <= shift_shadow_reg;
        nbr_a_active_reg <= nbr_a_shadow_reg;
        nbr_b_active_reg <= nbr_b_shadow_reg;
        nbr_a_index_reg  <= resolve(nbr_a_shadow_reg);
        nbr_b_index_reg  <= resolve(nbr_b_shadow_reg);
      end
    end
  end

  assign m_ctrl_shadow  = ctrl_shadow_reg;
  assign m_shift_shadow = shift_shadow_reg;
  assign m_nbr_a_shadow = nbr_a_shadow_reg;
  assign m_nbr_b_shadow = nbr_b_shadow_reg;

  assign m_enable       = ctrl_active_reg[`GD_CTRL_ENABLE];
  assign m_cfr_en       = ctrl_active_reg[`GD_CTRL_CFR_EN];
  assign m_dpd_en       = ctrl_active_reg[`GD_CTRL_DPD_EN];
  assign m_adapt_en     = ctrl_active_reg[`GD_CTRL_ADAPT_EN];
  assign m_temp_en      = ctrl_active_reg[`GD_CTRL_TEMP_EN];
  assign m_shift        = shift_active_reg;
  assign m_nbr_a        = nbr_a_index_reg;
  assign m_nbr_b        = nbr_b_index_reg;
  assign m_env_changed  = env_changed_reg;

endmodule
