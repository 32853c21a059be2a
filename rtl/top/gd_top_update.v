`include "gd_defs.vh"

module gd_top_update #(
    parameter NUM_CHAINS = `GD_NUM_CHAINS,
    parameter NUM_OBS    = `GD_NUM_OBS
) (
    input wire clk,
    input wire rst_n,

    // solver settings and chain state
    input wire [                          1:0] s_mu,
    input wire [                          4:0] s_tikh,
    input wire [                          4:0] s_pivot,
    input wire [                `GD_ACQ_W-1:0] s_acq,
    input wire [                         31:0] s_min_drive,
    input wire [                         31:0] s_coef_bound,
    input wire [   `GD_SHIFT_W*NUM_CHAINS-1:0] s_ch_shift,
    input wire [`GD_BANK_GEN_W*NUM_CHAINS-1:0] s_ch_gen,

    // aligned streams, one per observation input
    input  wire [               NUM_OBS-1:0] s_sv_valid,
    output wire [               NUM_OBS-1:0] s_sv_ready,
    input  wire [      `GD_IQ_W*NUM_OBS-1:0] s_sv_x,
    input  wire [               NUM_OBS-1:0] s_sv_clip,
    input  wire [      `GD_IQ_W*NUM_OBS-1:0] s_sv_a,
    input  wire [      `GD_IQ_W*NUM_OBS-1:0] s_sv_b,
    input  wire [      `GD_IQ_W*NUM_OBS-1:0] s_sv_e,
    input  wire [               NUM_OBS-1:0] s_sv_last,
    input  wire [   `GD_CHAIN_W*NUM_OBS-1:0] s_sv_chain,
    input  wire [`GD_BANK_GEN_W*NUM_OBS-1:0] s_sv_gen,
    input  wire [             2*NUM_OBS-1:0] s_sv_nbr_live,
    input  wire [     `GD_ENV_W*NUM_OBS-1:0] s_sv_env_max,
    input  wire [            32*NUM_OBS-1:0] s_sv_drive,
    input  wire [   4*`GD_EXP_W*NUM_OBS-1:0] s_sv_exp,

    // image loads and init commands
    input  wire                       s_img_valid,
    output wire                       s_img_ready,
    input  wire [    `GD_CHAIN_W-1:0] s_img_chain,
    input  wire [`GD_COEF_CPLX_W-1:0] s_img_coef,
    input  wire                       s_img_last,
    input  wire                       s_init_valid,
    output wire                       s_init_ready,
    input  wire [    `GD_CHAIN_W-1:0] s_init_chain,
    output wire [                2:0] m_init_level,

    // bank roles and builder writes
    input  wire [`GD_ROLES_W*NUM_CHAINS-1:0] s_roles,
    input  wire [            NUM_CHAINS-1:0] s_swap,
    output wire                              m_bld_start,
    output wire [           `GD_CHAIN_W-1:0] m_bld_chain,
    output wire [        `GD_BANK_GEN_W-1:0] m_bld_gen,
    output wire                              m_bld_check,
    input  wire                              s_bld_started,
    input  wire                              s_bld_refused,
    input  wire                              s_bld_stale,
    input  wire [            NUM_CHAINS-1:0] s_bld_abort,
    output wire                              m_wr_en,
    output wire [          `GD_BRANCH_W-1:0] m_wr_branch,
    output wire [         `GD_LUT_IDX_W-1:0] m_wr_entry,
    output wire [        `GD_LUT_WORD_W-1:0] m_wr_data,
    output wire                              m_bld_done,

    // temperature port, grid and chain state
    input wire                           s_temp_valid,
    input wire [        `GD_CHAIN_W-1:0] s_temp_chain,
    input wire [         `GD_TEMP_W-1:0] s_temp_value,
    input wire [         `GD_TEMP_W-1:0] s_temp_base,
    input wire [    `GD_TEMP_STEP_W-1:0] s_temp_step,
    input wire [         `GD_TEMP_W-1:0] s_temp_hyst,
    input wire [         NUM_CHAINS-1:0] s_ch_temp_en,
    input wire [         NUM_CHAINS-1:0] s_ch_adapt_en,
    input wire [         NUM_CHAINS-1:0] s_ch_env_changed,
    input wire [         NUM_CHAINS-1:0] s_ch_active_valid,
    input wire [         NUM_CHAINS-1:0] s_ch_judged,
    input wire [         NUM_CHAINS-1:0] s_ch_rb_pending,
    input wire [         NUM_CHAINS-1:0] s_ch_blocked,
    input wire [         NUM_CHAINS-1:0] s_ch_rollback,
    input wire [            NUM_OBS-1:0] s_cap_start,
    input wire [`GD_CHAIN_W*NUM_OBS-1:0] s_cap_chain,

    // save, clear, table load and export
    input  wire                        s_save_valid,
    input  wire [     `GD_CHAIN_W-1:0] s_save_chain,
    input  wire [`GD_TEMP_POINT_W-1:0] s_save_point,
    output wire                        m_save_busy,
    input  wire                        s_clear_valid,
    input  wire [     `GD_CHAIN_W-1:0] s_clear_chain,
    input  wire [      NUM_CHAINS-1:0] s_xfer,
    input  wire                        s_tld_valid,
    output wire                        s_tld_ready,
    input  wire [     `GD_CHAIN_W-1:0] s_tld_chain,
    input  wire [`GD_TEMP_POINT_W-1:0] s_tld_point,
    input  wire [ `GD_COEF_CPLX_W-1:0] s_tld_coef,
    input  wire                        s_tld_last,
    input  wire                        s_tex_valid,
    output wire                        s_tex_ready,
    input  wire [     `GD_CHAIN_W-1:0] s_tex_chain,
    input  wire [`GD_TEMP_POINT_W-1:0] s_tex_point,
    output wire                        m_tex_valid,
    output wire [ `GD_COEF_CPLX_W-1:0] m_tex_coef,
    output wire                        m_tex_last,
    output wire                        m_tex_point_valid,

    // temperature status
    output wire [32*NUM_CHAINS-1:0] m_ch_temp,
    output wire [32*NUM_CHAINS-1:0] m_ch_tstat,
    output wire                     m_hold_event,
    output wire [   NUM_CHAINS-1:0] m_step_block,

    // outcomes
    output wire                   m_res_valid,
    output wire [`GD_CHAIN_W-1:0] m_res_chain,
    output wire [            2:0] m_res_code,
    output wire                   m_job_valid,
    output wire [`GD_CHAIN_W-1:0] m_job_chain,
    output wire [            1:0] m_job_kind,
    output wire                   m_job_ok
);

  // last stage of the reset tree for the glue, the builder and the table
  wire reset_n;
  wire lutb_reset_n;
  wire temp_reset_n;

  gd_reset_stage u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .m_rst_n(reset_n)
  );

  gd_reset_stage u_reset_lutb (
      .clk    (clk),
      .rst_n  (rst_n),
      .m_rst_n(lutb_reset_n)
  );

  gd_reset_stage u_reset_temp (
      .clk    (clk),
      .rst_n  (rst_n),
      .m_rst_n(temp_reset_n)
  );

  // solver activity, read by no logic
  wire                       busy_acc;
  wire                       busy_fact;

  // coefficient reads and updates between the solver and the builder
  wire                       crd_req;
  wire [    `GD_CHAIN_W-1:0] crd_chain;
  wire                       crd_valid;
  wire [`GD_COEF_CPLX_W-1:0] crd_coef;
  wire                       crd_last;
  wire [      `GD_ACQ_W-1:0] crd_count;
  wire                       upd_valid;
  wire                       upd_ready;
  wire [    `GD_CHAIN_W-1:0] upd_chain;
  wire [`GD_COEF_CPLX_W-1:0] upd_coef;
  wire                       upd_last;
  wire [      `GD_ACQ_W-1:0] upd_count;
  wire [ `GD_BANK_GEN_W-1:0] upd_gen;
  wire                       solve_res_valid;
  wire [    `GD_CHAIN_W-1:0] solve_res_chain;
  wire [                2:0] solve_res_code;

  // the solver places the last stages of its reset itself
  gd_solve #(
      .NUM_CHAINS(NUM_CHAINS),
      .NUM_OBS   (NUM_OBS)
  ) u_solve (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_mu         (s_mu),
      .s_tikh       (s_tikh),
      .s_pivot      (s_pivot),
      .s_acq        (s_acq),
      .s_min_drive  (s_min_drive),
      .s_coef_bound (s_coef_bound),
      .s_ch_shift   (s_ch_shift),
      .s_ch_gen     (s_ch_gen),
      .s_sv_valid   (s_sv_valid),
      .s_sv_ready   (s_sv_ready),
      .s_sv_x       (s_sv_x),
      .s_sv_clip    (s_sv_clip),
      .s_sv_a       (s_sv_a),
      .s_sv_b       (s_sv_b),
      .s_sv_e       (s_sv_e),
      .s_sv_last    (s_sv_last),
      .s_sv_chain   (s_sv_chain),
      .s_sv_gen     (s_sv_gen),
      .s_sv_nbr_live(s_sv_nbr_live),
      .s_sv_env_max (s_sv_env_max),
      .s_sv_drive   (s_sv_drive),
      .s_sv_exp     (s_sv_exp),
      .m_crd_req    (crd_req),
      .m_crd_chain  (crd_chain),
      .s_crd_valid  (crd_valid),
      .s_crd_coef   (crd_coef),
      .s_crd_last   (crd_last),
      .s_crd_count  (crd_count),
      .m_upd_valid  (upd_valid),
      .m_upd_ready  (upd_ready),
      .m_upd_chain  (upd_chain),
      .m_upd_coef   (upd_coef),
      .m_upd_last   (upd_last),
      .m_upd_count  (upd_count),
      .m_upd_gen    (upd_gen),
      .m_res_valid  (solve_res_valid),
      .m_res_chain  (solve_res_chain),
      .m_res_code   (solve_res_code),
      .m_busy_acc   (busy_acc),
      .m_busy_fact  (busy_fact)
  );

  // step jobs, the step's store accesses and the sets' temperatures
  wire                             step_valid;
  wire                             step_ready;
  wire [          `GD_CHAIN_W-1:0] step_chain;
  wire [       `GD_BANK_GEN_W-1:0] step_gen;
  wire [           NUM_CHAINS-1:0] step_elig;
  wire                             step_go;
  wire [          `GD_CHAIN_W-1:0] step_go_chain;
  wire                             step_done;
  wire                             step_fail;
  wire                             step_none;
  wire [           `GD_TEMP_W-1:0] step_temp;
  wire                             step_end;
  wire [          `GD_CHAIN_W-1:0] step_end_chain;
  wire [                      2:0] step_result;
  wire                             sst_req;
  wire                             sst_grant;
  wire                             sst_rd_en;
  wire                             sst_wr_en;
  wire [       `GD_COEF_IDX_W-1:0] sst_col;
  wire [      `GD_COEF_CPLX_W-1:0] sst_wdata;
  wire [      `GD_COEF_CPLX_W-1:0] sst_rdata;
  wire                             crd_hold;
  wire                             save_req;
  wire [          `GD_CHAIN_W-1:0] save_chain;
  wire                             save_valid;
  wire [      `GD_COEF_CPLX_W-1:0] save_coef;
  wire                             save_last;
  wire [`GD_TEMP_W*NUM_CHAINS-1:0] ch_temp;
  wire [`GD_TEMP_W*NUM_CHAINS-1:0] cap_temp;
  wire [`GD_TEMP_W*NUM_CHAINS-1:0] set_temp;
  wire [           NUM_CHAINS-1:0] lg_step;
  wire [`GD_TEMP_W*NUM_CHAINS-1:0] lg_temp;
  wire [           NUM_CHAINS-1:0] ch_busy;
  wire [           NUM_CHAINS-1:0] ch_ready;
  wire                             stale_valid;
  wire [          `GD_CHAIN_W-1:0] stale_chain;

  gd_lutb #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_lutb (
      .clk              (clk),
      .rst_n            (lutb_reset_n),
      .s_upd_valid      (upd_valid),
      .s_upd_ready      (upd_ready),
      .s_upd_chain      (upd_chain),
      .s_upd_coef       (upd_coef),
      .s_upd_last       (upd_last),
      .s_upd_count      (upd_count),
      .s_upd_gen        (upd_gen),
      .s_img_valid      (s_img_valid),
      .s_img_ready      (s_img_ready),
      .s_img_chain      (s_img_chain),
      .s_img_coef       (s_img_coef),
      .s_img_last       (s_img_last),
      .s_init_valid     (s_init_valid),
      .s_init_ready     (s_init_ready),
      .s_init_chain     (s_init_chain),
      .m_init_level     (m_init_level),
      .s_step_valid     (step_valid),
      .s_step_ready     (step_ready),
      .s_step_chain     (step_chain),
      .s_step_gen       (step_gen),
      .s_step_elig      (step_elig),
      .m_step_go        (step_go),
      .m_step_go_chain  (step_go_chain),
      .s_step_done      (step_done),
      .s_step_fail      (step_fail),
      .s_step_none      (step_none),
      .s_step_temp      (step_temp),
      .m_step_end       (step_end),
      .m_step_end_chain (step_end_chain),
      .m_step_result    (step_result),
      .s_sst_req        (sst_req),
      .m_sst_grant      (sst_grant),
      .s_sst_rd_en      (sst_rd_en),
      .s_sst_wr_en      (sst_wr_en),
      .s_sst_col        (sst_col),
      .s_sst_wdata      (sst_wdata),
      .m_sst_rdata      (sst_rdata),
      .s_crd_hold       (crd_hold),
      .s_save_req       (save_req),
      .s_save_chain     (save_chain),
      .m_save_valid     (save_valid),
      .m_save_coef      (save_coef),
      .m_save_last      (save_last),
      .s_ch_gen         (s_ch_gen),
      .s_ch_rb_pending  (s_ch_rb_pending),
      .s_ch_active_valid(s_ch_active_valid),
      .s_ch_rollback    (s_ch_rollback),
      .s_ch_env_changed (s_ch_env_changed),
      .s_ch_temp        (ch_temp),
      .s_cap_temp       (cap_temp),
      .m_set_temp       (set_temp),
      .m_lg_step        (lg_step),
      .m_lg_temp        (lg_temp),
      .m_ch_busy        (ch_busy),
      .m_ch_ready       (ch_ready),
      .s_crd_req        (crd_req),
      .s_crd_chain      (crd_chain),
      .m_crd_valid      (crd_valid),
      .m_crd_coef       (crd_coef),
      .m_crd_last       (crd_last),
      .m_crd_count      (crd_count),
      .s_roles          (s_roles),
      .s_swap           (s_swap),
      .m_bld_start      (m_bld_start),
      .m_bld_chain      (m_bld_chain),
      .m_bld_gen        (m_bld_gen),
      .m_bld_check      (m_bld_check),
      .s_bld_started    (s_bld_started),
      .s_bld_refused    (s_bld_refused),
      .s_bld_stale      (s_bld_stale),
      .s_bld_abort      (s_bld_abort),
      .m_wr_en          (m_wr_en),
      .m_wr_branch      (m_wr_branch),
      .m_wr_entry       (m_wr_entry),
      .m_wr_data        (m_wr_data),
      .m_bld_done       (m_bld_done),
      .m_job_valid      (m_job_valid),
      .m_job_chain      (m_job_chain),
      .m_job_kind       (m_job_kind),
      .m_job_ok         (m_job_ok),
      .m_stale_valid    (stale_valid),
      .m_stale_chain    (stale_chain)
  );

  // a stale update dropped by the builder joins the solver's results, one cycle later if both meet
  reg                   stale_wait_reg;
  reg [`GD_CHAIN_W-1:0] stale_wait_chain_reg;

  always @(posedge clk) begin
    if (!reset_n) begin
      stale_wait_reg       <= 1'b0;
      stale_wait_chain_reg <= {`GD_CHAIN_W{1'b0}};
    end else if (stale_valid && (solve_res_valid || stale_wait_reg)) begin
      stale_wait_reg       <= 1'b1;
      stale_wait_chain_reg <= stale_chain;
    end else if (!solve_res_valid) begin
      stale_wait_reg <= 1'b0;
    end
  end

  wire stale_now = stale_valid && !solve_res_valid && !stale_wait_reg;
  wire stale_late = stale_wait_reg && !solve_res_valid;

  assign m_res_valid = solve_res_valid || stale_now || stale_late;
  assign m_res_chain = solve_res_valid ? solve_res_chain : stale_late ? stale_wait_chain_reg :
      stale_chain;
  assign m_res_code = solve_res_valid ? solve_res_code : `GD_RES_STALE;

  // the capture start crosses from the capture side and is registered before gd_temp only
  reg [            NUM_OBS-1:0] cap_start_reg;
  reg [`GD_CHAIN_W*NUM_OBS-1:0] cap_chain_reg;

  always @(posedge clk) begin
    if (!temp_reset_n) begin
      cap_start_reg <= {NUM_OBS{1'b0}};
      cap_chain_reg <= {(`GD_CHAIN_W * NUM_OBS) {1'b0}};
    end else begin
      cap_start_reg <= s_cap_start;
      cap_chain_reg <= s_cap_chain;
    end
  end

  gd_temp #(
      .NUM_CHAINS(NUM_CHAINS),
      .NUM_OBS   (NUM_OBS)
  ) u_temp (
      .clk              (clk),
      .rst_n            (temp_reset_n),
      .s_temp_valid     (s_temp_valid),
      .s_temp_chain     (s_temp_chain),
      .s_temp_value     (s_temp_value),
      .s_temp_base      (s_temp_base),
      .s_temp_step      (s_temp_step),
      .s_temp_hyst      (s_temp_hyst),
      .s_ch_temp_en     (s_ch_temp_en),
      .s_ch_adapt_en    (s_ch_adapt_en),
      .s_ch_env_changed (s_ch_env_changed),
      .s_ch_gen         (s_ch_gen),
      .s_ch_active_valid(s_ch_active_valid),
      .s_ch_judged      (s_ch_judged),
      .s_ch_rb_pending  (s_ch_rb_pending),
      .s_ch_blocked     (s_ch_blocked),
      .s_ch_rollback    (s_ch_rollback),
      .s_cap_start      (cap_start_reg),
      .s_cap_chain      (cap_chain_reg),
      .s_save_valid     (s_save_valid),
      .s_save_chain     (s_save_chain),
      .s_save_point     (s_save_point),
      .m_save_busy      (m_save_busy),
      .s_clear_valid    (s_clear_valid),
      .s_clear_chain    (s_clear_chain),
      .s_xfer           (s_xfer),
      .s_tld_valid      (s_tld_valid),
      .s_tld_ready      (s_tld_ready),
      .s_tld_chain      (s_tld_chain),
      .s_tld_point      (s_tld_point),
      .s_tld_coef       (s_tld_coef),
      .s_tld_last       (s_tld_last),
      .s_tex_valid      (s_tex_valid),
      .s_tex_ready      (s_tex_ready),
      .s_tex_chain      (s_tex_chain),
      .s_tex_point      (s_tex_point),
      .m_tex_valid      (m_tex_valid),
      .m_tex_coef       (m_tex_coef),
      .m_tex_last       (m_tex_last),
      .m_tex_point_valid(m_tex_point_valid),
      .m_ch_temp        (m_ch_temp),
      .m_ch_tstat       (m_ch_tstat),
      .m_hold_event     (m_hold_event),
      .m_step_block     (m_step_block),
      .m_step_valid     (step_valid),
      .m_step_ready     (step_ready),
      .m_step_chain     (step_chain),
      .m_step_gen       (step_gen),
      .m_elig           (step_elig),
      .s_go             (step_go),
      .s_go_chain       (step_go_chain),
      .s_end            (step_end),
      .s_end_chain      (step_end_chain),
      .s_end_result     (step_result),
      .m_done           (step_done),
      .m_fail           (step_fail),
      .m_none           (step_none),
      .m_step_temp      (step_temp),
      .s_bound          (s_coef_bound),
      .m_store_req      (sst_req),
      .s_store_grant    (sst_grant),
      .m_store_rd_en    (sst_rd_en),
      .m_store_wr_en    (sst_wr_en),
      .m_store_col      (sst_col),
      .m_store_wdata    (sst_wdata),
      .s_store_rdata    (sst_rdata),
      .m_crd_hold       (crd_hold),
      .m_save_rd_req    (save_req),
      .m_save_rd_chain  (save_chain),
      .s_save_rd_valid  (save_valid),
      .s_save_rd_coef   (save_coef),
      .s_save_rd_last   (save_last),
      .s_set_temp       (set_temp),
      .s_lg_step        (lg_step),
      .s_lg_temp        (lg_temp),
      .s_ch_busy        (ch_busy),
      .s_ch_ready       (ch_ready),
      .m_temp           (ch_temp),
      .m_cap_temp       (cap_temp)
  );

endmodule
