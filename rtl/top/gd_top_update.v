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

    // bank roles and builder writes
    input  wire [`GD_ROLES_W*NUM_CHAINS-1:0] s_roles,
    input  wire [            NUM_CHAINS-1:0] s_swap,
    output wire                              m_bld_start,
    output wire [           `GD_CHAIN_W-1:0] m_bld_chain,
    input  wire                              s_bld_started,
    input  wire                              s_bld_refused,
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
    input  wire                        s_xfer_valid,
    input  wire [     `GD_CHAIN_W-1:0] s_xfer_chain,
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
      .m_res_valid  (m_res_valid),
      .m_res_chain  (m_res_chain),
      .m_res_code   (m_res_code),
      .m_busy_acc   (busy_acc),
      .m_busy_fact  (busy_fact)
  );

  gd_lutb #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_lutb (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_upd_valid  (upd_valid),
      .s_upd_ready  (upd_ready),
      .s_upd_chain  (upd_chain),
      .s_upd_coef   (upd_coef),
      .s_upd_last   (upd_last),
      .s_upd_count  (upd_count),
      .s_img_valid  (s_img_valid),
      .s_img_ready  (s_img_ready),
      .s_img_chain  (s_img_chain),
      .s_img_coef   (s_img_coef),
      .s_img_last   (s_img_last),
      .s_init_valid (s_init_valid),
      .s_init_ready (s_init_ready),
      .s_init_chain (s_init_chain),
      .s_crd_req    (crd_req),
      .s_crd_chain  (crd_chain),
      .m_crd_valid  (crd_valid),
      .m_crd_coef   (crd_coef),
      .m_crd_last   (crd_last),
      .m_crd_count  (crd_count),
      .s_roles      (s_roles),
      .s_swap       (s_swap),
      .m_bld_start  (m_bld_start),
      .m_bld_chain  (m_bld_chain),
      .s_bld_started(s_bld_started),
      .s_bld_refused(s_bld_refused),
      .s_bld_abort  (s_bld_abort),
      .m_wr_en      (m_wr_en),
      .m_wr_branch  (m_wr_branch),
      .m_wr_entry   (m_wr_entry),
      .m_wr_data    (m_wr_data),
      .m_bld_done   (m_bld_done),
      .m_job_valid  (m_job_valid),
      .m_job_chain  (m_job_chain),
      .m_job_kind   (m_job_kind),
      .m_job_ok     (m_job_ok)
  );

  gd_temp #(
      .NUM_CHAINS(NUM_CHAINS),
      .NUM_OBS   (NUM_OBS)
  ) u_temp (
      .clk              (clk),
      .rst_n            (rst_n),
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
      .s_cap_start      (s_cap_start),
      .s_cap_chain      (s_cap_chain),
      .s_save_valid     (s_save_valid),
      .s_save_chain     (s_save_chain),
      .s_save_point     (s_save_point),
      .m_save_busy      (m_save_busy),
      .s_clear_valid    (s_clear_valid),
      .s_clear_chain    (s_clear_chain),
      .s_xfer_valid     (s_xfer_valid),
      .s_xfer_chain     (s_xfer_chain),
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
      .m_step_block     (m_step_block)
  );

endmodule
