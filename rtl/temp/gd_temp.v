`include "gd_defs.vh"

module gd_temp #(
    parameter NUM_CHAINS = `GD_NUM_CHAINS,
    parameter NUM_OBS    = `GD_NUM_OBS
) (
    input wire clk,
    input wire rst_n,

    // temperature port and grid
    input wire                       s_temp_valid,
    input wire [    `GD_CHAIN_W-1:0] s_temp_chain,
    input wire [     `GD_TEMP_W-1:0] s_temp_value,
    input wire [     `GD_TEMP_W-1:0] s_temp_base,
    input wire [`GD_TEMP_STEP_W-1:0] s_temp_step,
    input wire [     `GD_TEMP_W-1:0] s_temp_hyst,

    // chain state
    input wire [               NUM_CHAINS-1:0] s_ch_temp_en,
    input wire [               NUM_CHAINS-1:0] s_ch_adapt_en,
    input wire [               NUM_CHAINS-1:0] s_ch_env_changed,
    input wire [`GD_BANK_GEN_W*NUM_CHAINS-1:0] s_ch_gen,
    input wire [               NUM_CHAINS-1:0] s_ch_active_valid,
    input wire [               NUM_CHAINS-1:0] s_ch_judged,
    input wire [               NUM_CHAINS-1:0] s_ch_rb_pending,
    input wire [               NUM_CHAINS-1:0] s_ch_blocked,
    input wire [               NUM_CHAINS-1:0] s_ch_rollback,
    input wire [                  NUM_OBS-1:0] s_cap_start,
    input wire [      `GD_CHAIN_W*NUM_OBS-1:0] s_cap_chain,

    // save and clear commands
    input  wire                        s_save_valid,
    input  wire [     `GD_CHAIN_W-1:0] s_save_chain,
    input  wire [`GD_TEMP_POINT_W-1:0] s_save_point,
    output wire                        m_save_busy,
    input  wire                        s_clear_valid,
    input  wire [     `GD_CHAIN_W-1:0] s_clear_chain,
    input  wire                        s_xfer_valid,
    input  wire [     `GD_CHAIN_W-1:0] s_xfer_chain,

    // table load
    input  wire                        s_tld_valid,
    output wire                        s_tld_ready,
    input  wire [     `GD_CHAIN_W-1:0] s_tld_chain,
    input  wire [`GD_TEMP_POINT_W-1:0] s_tld_point,
    input  wire [ `GD_COEF_CPLX_W-1:0] s_tld_coef,
    input  wire                        s_tld_last,

    // table export
    input  wire                        s_tex_valid,
    output wire                        s_tex_ready,
    input  wire [     `GD_CHAIN_W-1:0] s_tex_chain,
    input  wire [`GD_TEMP_POINT_W-1:0] s_tex_point,
    output wire                        m_tex_valid,
    output wire [ `GD_COEF_CPLX_W-1:0] m_tex_coef,
    output wire                        m_tex_last,
    output wire                        m_tex_point_valid,

    // status
    output wire [32*NUM_CHAINS-1:0] m_ch_temp,
    output wire [32*NUM_CHAINS-1:0] m_ch_tstat,
    output wire                     m_hold_event,
    output wire [   NUM_CHAINS-1:0] m_step_block
);

  reg save_busy_reg;
  reg tld_ready_reg;
  reg tex_ready_reg;
  reg tex_valid_reg;
  reg [`GD_COEF_CPLX_W-1:0] tex_coef_reg;
  reg tex_last_reg;
  reg tex_point_valid_reg;
  reg [32*NUM_CHAINS-1:0] ch_temp_reg;
  reg [32*NUM_CHAINS-1:0] ch_tstat_reg;
  reg hold_event_reg;
  reg [NUM_CHAINS-1:0] step_block_reg;

  wire unused_inputs = ^{
    s_temp_valid,
    s_temp_chain,
    s_temp_value,
    s_temp_base,
    s_temp_step,
    s_temp_hyst,
    s_ch_temp_en,
    s_ch_adapt_en,
    s_ch_env_changed,
    s_ch_gen,
    s_ch_active_valid,
    s_ch_judged,
    s_ch_rb_pending,
    s_ch_blocked,
    s_ch_rollback,
    s_cap_start,
    s_cap_chain,
    s_save_valid,
    s_save_chain,
    s_save_point,
    s_clear_valid,
    s_clear_chain,
    s_xfer_valid,
    s_xfer_chain,
    s_tld_valid,
    s_tld_chain,
    s_tld_point,
    s_tld_coef,
    s_tld_last,
    s_tex_valid,
    s_tex_chain,
    s_tex_point
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      save_busy_reg       <= 1'b0;
      tld_ready_reg       <= 1'b0;
      tex_ready_reg       <= 1'b0;
      tex_valid_reg       <= 1'b0;
      tex_coef_reg        <= {`GD_COEF_CPLX_W{1'b0}};
      tex_last_reg        <= 1'b0;
      tex_point_valid_reg <= 1'b0;
      ch_temp_reg         <= {NUM_CHAINS{32'h00800800}};
      ch_tstat_reg        <= {32 * NUM_CHAINS{1'b0}};
      hold_event_reg      <= 1'b0;
      step_block_reg      <= {NUM_CHAINS{1'b0}};
    end
  end

  assign m_save_busy       = save_busy_reg;
  assign s_tld_ready       = tld_ready_reg;
  assign s_tex_ready       = tex_ready_reg;
  assign m_tex_valid       = tex_valid_reg;
  assign m_tex_coef        = tex_coef_reg;
  assign m_tex_last        = tex_last_reg;
  assign m_tex_point_valid = tex_point_valid_reg;
  assign m_ch_temp         = ch_temp_reg;
  assign m_ch_tstat        = ch_tstat_reg;
  assign m_hold_event      = hold_event_reg;
  assign m_step_block      = step_block_reg;

endmodule
