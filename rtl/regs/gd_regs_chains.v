`include "gd_defs.vh"
`include "regs/gd_regs_map.vh"

module gd_regs_chains #(
    parameter NUM_CHAINS = `GD_NUM_CHAINS
) (
    input wire clk,
    input wire rst_n,

    // completed write
    input wire                s_wr_en,
    input wire [`GD_WR_W-1:0] s_wr_kind,
    input wire [         5:0] s_wr_index,
    // only the chain fields are taken
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [        31:0] s_wr_value,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                s_load,

    // access in progress, from its setup cycle
    input wire        s_write,
    input wire        s_env,
    input wire [ 5:0] s_index,
    input wire [31:0] s_wdata,
    input wire [ 3:0] s_strb,
    input wire        s_pending_next,

    // answer, two cycles after the setup cycle
    output wire [31:0] m_read,
    output wire [31:0] m_merged,
    output wire        m_refuse,

    // active chain settings
    output wire [  NUM_CHAINS-1:0] m_ch_enable,
    output wire [  NUM_CHAINS-1:0] m_ch_cfr_en,
    output wire [  NUM_CHAINS-1:0] m_ch_dpd_en,
    output wire [  NUM_CHAINS-1:0] m_ch_adapt_en,
    output wire [  NUM_CHAINS-1:0] m_ch_temp_en,
    output wire [3*NUM_CHAINS-1:0] m_ch_shift,
    output wire [6*NUM_CHAINS-1:0] m_ch_nbr_a,
    output wire [6*NUM_CHAINS-1:0] m_ch_nbr_b,
    output wire [  NUM_CHAINS-1:0] m_ch_env_changed
);

  localparam GROUP_SIZE = 8;
  localparam GROUPS = (NUM_CHAINS + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam VIEW_W = `GD_VIEW_W;

  integer index;
  integer slot;
  genvar chain;

  reg  [           VIEW_W-1:0] group_reg      [0:GROUPS-1];
  reg  [           VIEW_W-1:0] chain_view_sel;
  reg  [                 31:0] chain_read;
  reg                          chain_refuse;
  wire [                 31:0] chain_mask;
  wire [                 31:0] chain_merged;
  wire                         env_ok;

  wire [       NUM_CHAINS-1:0] ctrl_wr;
  wire [       NUM_CHAINS-1:0] env_wr;
  wire [VIEW_W*NUM_CHAINS-1:0] chain_view;

  // chain control view, selected in two steps across the chain array
  always @(posedge clk) begin
    for (slot = 0; slot < GROUPS; slot = slot + 1) begin
      group_reg[slot] <= {VIEW_W{1'b0}};
      for (index = 0; index < GROUP_SIZE; index = index + 1) begin
        if (slot * GROUP_SIZE + index < NUM_CHAINS && s_index[2:0] == index[2:0]) begin
          group_reg[slot] <= chain_view[(slot*GROUP_SIZE+index)*VIEW_W+:VIEW_W];
        end
      end
    end
  end

  always @* begin
    chain_view_sel = {VIEW_W{1'b0}};
    for (slot = 0; slot < GROUPS; slot = slot + 1) begin
      if (s_index[5:3] == slot[2:0]) begin
        chain_view_sel = group_reg[slot];
      end
    end
  end

  wire [  `GD_SHIFT_W-1:0] view_shift = chain_view_sel[`GD_VIEW_SHIFT+:`GD_SHIFT_W];
  wire [`GD_NBR_OFS_W-1:0] view_nbr_a = chain_view_sel[`GD_VIEW_NBR_A+:`GD_NBR_OFS_W];
  wire [`GD_NBR_OFS_W-1:0] view_nbr_b = chain_view_sel[`GD_VIEW_NBR_B+:`GD_NBR_OFS_W];
  wire [   `GD_CTRL_W-1:0] view_ctrl = chain_view_sel[`GD_CTRL_W-1:0];

  always @* begin
    if (s_env) begin
      chain_read = {11'd0, view_nbr_b, 3'd0, view_nbr_a, 5'd0, view_shift};
    end else begin
      chain_read = {{(32 - `GD_CTRL_W) {1'b0}}, view_ctrl};
    end
  end

  assign chain_mask   = {{8{s_strb[3]}}, {8{s_strb[2]}}, {8{s_strb[1]}}, {8{s_strb[0]}}};
  assign chain_merged = (chain_read & ~chain_mask) | (s_wdata & chain_mask);

  gd_regs_env_check #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_env_check (
      .s_nbr_a(chain_merged[12:8]),
      .s_nbr_b(chain_merged[20:16]),
      .m_ok   (env_ok)
  );

  always @* begin
    chain_refuse = 1'b0;
    if (s_write) begin
      if (s_pending_next) begin
        chain_refuse = 1'b1;
      end else if (s_env) begin
        chain_refuse = view_ctrl[`GD_CTRL_DPD_EN] || chain_view_sel[`GD_VIEW_DPD_ACTIVE] || !env_ok;
      end
    end
  end

  // chain blocks
  generate
    for (chain = 0; chain < NUM_CHAINS; chain = chain + 1) begin : g_chain
      wire [   `GD_CTRL_W-1:0] ctrl_shadow;
      wire [  `GD_SHIFT_W-1:0] shift_shadow;
      wire [`GD_NBR_OFS_W-1:0] nbr_a_shadow;
      wire [`GD_NBR_OFS_W-1:0] nbr_b_shadow;

      assign ctrl_wr[chain] = s_wr_en && (s_wr_kind == `GD_WR_CH_CTRL) && (s_wr_index == chain);
      assign env_wr[chain]  = s_wr_en && (s_wr_kind == `GD_WR_CH_ENV) && (s_wr_index == chain);

      gd_regs_chain #(
          .NUM_CHAINS(NUM_CHAINS),
          .CHAIN     (chain)
      ) u_chain (
          .clk           (clk),
          .rst_n         (rst_n),
          .s_ctrl_wr     (ctrl_wr[chain]),
          .s_ctrl_data   (s_wr_value[`GD_CTRL_W-1:0]),
          .s_env_wr      (env_wr[chain]),
          .s_shift_data  (s_wr_value[2:0]),
          .s_nbr_a_data  (s_wr_value[12:8]),
          .s_nbr_b_data  (s_wr_value[20:16]),
          .s_load        (s_load),
          .m_ctrl_shadow (ctrl_shadow),
          .m_shift_shadow(shift_shadow),
          .m_nbr_a_shadow(nbr_a_shadow),
          .m_nbr_b_shadow(nbr_b_shadow),
          .m_enable      (m_ch_enable[chain]),
          .m_cfr_en      (m_ch_cfr_en[chain]),
          .m_dpd_en      (m_ch_dpd_en[chain]),
          .m_adapt_en    (m_ch_adapt_en[chain]),
          .m_temp_en     (m_ch_temp_en[chain]),
          .m_shift       (m_ch_shift[3*chain+:3]),
          .m_nbr_a       (m_ch_nbr_a[6*chain+:6]),
          .m_nbr_b       (m_ch_nbr_b[6*chain+:6]),
          .m_env_changed (m_ch_env_changed[chain])
      );

      assign chain_view[VIEW_W*chain+:VIEW_W] = {
        m_ch_dpd_en[chain], nbr_b_shadow, nbr_a_shadow, shift_shadow, ctrl_shadow
      };
    end
  endgenerate

  assign m_read   = chain_read;
  assign m_merged = chain_merged;
  assign m_refuse = chain_refuse;

endmodule
