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
    input  wire [      NUM_CHAINS-1:0] s_xfer,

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
    output wire [   NUM_CHAINS-1:0] m_step_block,

    // step jobs to the builder
    output wire                      m_step_valid,
    input  wire                      m_step_ready,
    output wire [   `GD_CHAIN_W-1:0] m_step_chain,
    output wire [`GD_BANK_GEN_W-1:0] m_step_gen,
    output wire [    NUM_CHAINS-1:0] m_elig,
    input  wire                      s_go,
    input  wire [   `GD_CHAIN_W-1:0] s_go_chain,
    input  wire                      s_end,
    input  wire [   `GD_CHAIN_W-1:0] s_end_chain,
    input  wire [               2:0] s_end_result,
    output wire                      m_done,
    output wire                      m_fail,
    output wire                      m_none,
    output wire [    `GD_TEMP_W-1:0] m_step_temp,
    input  wire [              31:0] s_bound,

    // coefficient store of the builder
    output wire                       m_store_req,
    input  wire                       s_store_grant,
    output wire                       m_store_rd_en,
    output wire                       m_store_wr_en,
    output wire [ `GD_COEF_IDX_W-1:0] m_store_col,
    output wire [`GD_COEF_CPLX_W-1:0] m_store_wdata,
    input  wire [`GD_COEF_CPLX_W-1:0] s_store_rdata,
    output wire                       m_crd_hold,
    output wire                       m_save_rd_req,
    output wire [    `GD_CHAIN_W-1:0] m_save_rd_chain,
    input  wire                       s_save_rd_valid,
    input  wire [`GD_COEF_CPLX_W-1:0] s_save_rd_coef,
    input  wire                       s_save_rd_last,

    // sets in the builder
    input  wire [`GD_TEMP_W*NUM_CHAINS-1:0] s_set_temp,
    input  wire [           NUM_CHAINS-1:0] s_lg_step,
    input  wire [`GD_TEMP_W*NUM_CHAINS-1:0] s_lg_temp,
    input  wire [           NUM_CHAINS-1:0] s_ch_busy,
    input  wire [           NUM_CHAINS-1:0] s_ch_ready,
    output wire [`GD_TEMP_W*NUM_CHAINS-1:0] m_temp,
    output wire [`GD_TEMP_W*NUM_CHAINS-1:0] m_cap_temp
);

  localparam TEMP_W = `GD_TEMP_W;

  // active grid copy, a change clears every point
  reg  [     `GD_TEMP_W-1:0] base_reg;
  reg  [`GD_TEMP_STEP_W-1:0] step_reg;

  wire                       grid_change = s_temp_base != base_reg || s_temp_step != step_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      base_reg <= `GD_TEMP_BASE_RESET;
      step_reg <= `GD_TEMP_STEP_RESET;
    end else begin
      base_reg <= s_temp_base;
      step_reg <= s_temp_step;
    end
  end

  // table
  wire [`GD_TEMP_POINTS*NUM_CHAINS-1:0] points;
  wire                                  tab_req;
  wire [               `GD_CHAIN_W-1:0] tab_chain;
  wire                                  tab_grant;
  wire [           `GD_TEMP_POINTS-1:0] tab_points;
  wire                                  tab_rd_en;
  wire [          `GD_TEMP_POINT_W-1:0] tab_point;
  wire [            `GD_COEF_IDX_W-1:0] tab_coef;
  wire                                  tab_end;
  wire [           `GD_COEF_CPLX_W-1:0] tab_rdata;

  gd_temp_table #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_table (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_clear_all      (grid_change),
      .s_clear_chain    (s_ch_env_changed),
      .m_points         (points),
      .s_tld_valid      (s_tld_valid),
      .s_tld_ready      (s_tld_ready),
      .s_tld_chain      (s_tld_chain),
      .s_tld_point      (s_tld_point),
      .s_tld_coef       (s_tld_coef),
      .s_tld_last       (s_tld_last),
      .s_save_valid     (s_save_valid),
      .s_save_chain     (s_save_chain),
      .s_save_point     (s_save_point),
      .m_save_busy      (m_save_busy),
      .m_save_rd_req    (m_save_rd_req),
      .m_save_rd_chain  (m_save_rd_chain),
      .s_save_rd_valid  (s_save_rd_valid),
      .s_save_rd_coef   (s_save_rd_coef),
      .s_save_rd_last   (s_save_rd_last),
      .s_tex_valid      (s_tex_valid),
      .s_tex_ready      (s_tex_ready),
      .s_tex_chain      (s_tex_chain),
      .s_tex_point      (s_tex_point),
      .m_tex_valid      (m_tex_valid),
      .m_tex_coef       (m_tex_coef),
      .m_tex_last       (m_tex_last),
      .m_tex_point_valid(m_tex_point_valid),
      .s_step_req       (tab_req),
      .s_step_chain     (tab_chain),
      .m_step_grant     (tab_grant),
      .m_step_points    (tab_points),
      .s_step_rd_en     (tab_rd_en),
      .s_step_point     (tab_point),
      .s_step_coef      (tab_coef),
      .s_step_end       (tab_end),
      .m_rdata          (tab_rdata)
  );

  assign m_crd_hold = m_save_busy;

  // readings, steps and hold
  wire [TEMP_W*NUM_CHAINS-1:0] tset;

  gd_temp_sched #(
      .NUM_CHAINS(NUM_CHAINS),
      .NUM_OBS   (NUM_OBS)
  ) u_sched (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_temp_valid     (s_temp_valid),
      .s_temp_chain     (s_temp_chain),
      .s_temp_value     (s_temp_value),
      .s_temp_hyst      (s_temp_hyst),
      .s_ch_temp_en     (s_ch_temp_en),
      .s_ch_adapt_en    (s_ch_adapt_en),
      .s_ch_gen         (s_ch_gen),
      .s_ch_active_valid(s_ch_active_valid),
      .s_ch_rb_pending  (s_ch_rb_pending),
      .s_ch_blocked     (s_ch_blocked),
      .s_ch_rollback    (s_ch_rollback),
      .s_cap_start      (s_cap_start),
      .s_cap_chain      (s_cap_chain),
      .s_clear_valid    (s_clear_valid),
      .s_clear_chain    (s_clear_chain),
      .s_xfer           (s_xfer),
      .s_points         (points),
      .s_set_temp       (s_set_temp),
      .s_lg_step        (s_lg_step),
      .s_lg_temp        (s_lg_temp),
      .s_ch_busy        (s_ch_busy),
      .s_ch_ready       (s_ch_ready),
      .m_step_valid     (m_step_valid),
      .m_step_ready     (m_step_ready),
      .m_step_chain     (m_step_chain),
      .m_step_gen       (m_step_gen),
      .s_go             (s_go),
      .s_go_chain       (s_go_chain),
      .s_written        (m_done),
      .s_end            (s_end),
      .s_end_chain      (s_end_chain),
      .s_end_result     (s_end_result),
      .s_end_temp       (m_step_temp),
      .m_elig           (m_elig),
      .m_temp           (m_temp),
      .m_tset           (tset),
      .m_cap_temp       (m_cap_temp),
      .m_ch_temp        (m_ch_temp),
      .m_ch_tstat       (m_ch_tstat),
      .m_hold_event     (m_hold_event),
      .m_step_block     (m_step_block)
  );

  // step datapath
  reg [TEMP_W-1:0] go_temp;
  reg [TEMP_W-1:0] go_tset;
  integer chain_index;

  always @(*) begin
    go_temp = `GD_TEMP_NONE;
    go_tset = `GD_TEMP_NONE;
    for (chain_index = 0; chain_index < NUM_CHAINS; chain_index = chain_index + 1) begin
      if (s_go_chain == chain_index[`GD_CHAIN_W-1:0]) begin
        go_temp = m_temp[chain_index*TEMP_W+:TEMP_W];
        go_tset = tset[chain_index*TEMP_W+:TEMP_W];
      end
    end
  end

  wire unused_busy;

  gd_temp_interp u_interp (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_go         (s_go),
      .s_go_chain   (s_go_chain),
      .s_go_temp    (go_temp),
      .s_go_tset    (go_tset),
      .s_base       (base_reg),
      .s_step       (step_reg),
      .s_bound      (s_bound),
      .m_tab_req    (tab_req),
      .m_tab_chain  (tab_chain),
      .s_tab_grant  (tab_grant),
      .s_tab_points (tab_points),
      .m_tab_rd_en  (tab_rd_en),
      .m_tab_point  (tab_point),
      .m_tab_coef   (tab_coef),
      .m_tab_end    (tab_end),
      .s_tab_rdata  (tab_rdata),
      .m_store_req  (m_store_req),
      .s_store_grant(s_store_grant),
      .m_store_rd_en(m_store_rd_en),
      .m_store_wr_en(m_store_wr_en),
      .m_store_col  (m_store_col),
      .m_store_wdata(m_store_wdata),
      .s_store_rdata(s_store_rdata),
      .m_busy       (unused_busy),
      .m_done       (m_done),
      .m_fail       (m_fail),
      .m_none       (m_none),
      .m_temp       (m_step_temp)
  );

  wire unused_inputs = ^s_ch_judged;

endmodule
