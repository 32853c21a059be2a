`include "gd_defs.vh"

module gd_top_control #(
    parameter NUM_CHAINS = `GD_NUM_CHAINS,
    parameter NUM_OBS    = `GD_NUM_OBS
) (
    input wire clk,
    input wire rst_n,

    // apb4 completer
    input  wire                      s_apb_psel,
    input  wire                      s_apb_penable,
    input  wire                      s_apb_pwrite,
    input  wire [`GD_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [              31:0] s_apb_pwdata,
    input  wire [               3:0] s_apb_pstrb,
    input  wire [               2:0] s_apb_pprot,
    output wire [              31:0] s_apb_prdata,
    output wire                      s_apb_pready,
    output wire                      s_apb_pslverr,

    // axi4 manager
    output wire [    `GD_AXI_ID_W-1:0] m_axi_awid,
    output wire [  `GD_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [                 7:0] m_axi_awlen,
    output wire [                 2:0] m_axi_awsize,
    output wire [                 1:0] m_axi_awburst,
    output wire                        m_axi_awlock,
    output wire [                 3:0] m_axi_awcache,
    output wire [                 2:0] m_axi_awprot,
    output wire [                 3:0] m_axi_awqos,
    output wire                        m_axi_awvalid,
    input  wire                        m_axi_awready,
    output wire [  `GD_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`GD_AXI_DATA_W/8-1:0] m_axi_wstrb,
    output wire                        m_axi_wlast,
    output wire                        m_axi_wvalid,
    input  wire                        m_axi_wready,
    input  wire [    `GD_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                 1:0] m_axi_bresp,
    input  wire                        m_axi_bvalid,
    output wire                        m_axi_bready,
    output wire [    `GD_AXI_ID_W-1:0] m_axi_arid,
    output wire [  `GD_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                 7:0] m_axi_arlen,
    output wire [                 2:0] m_axi_arsize,
    output wire [                 1:0] m_axi_arburst,
    output wire                        m_axi_arlock,
    output wire [                 3:0] m_axi_arcache,
    output wire [                 2:0] m_axi_arprot,
    output wire [                 3:0] m_axi_arqos,
    output wire                        m_axi_arvalid,
    input  wire                        m_axi_arready,
    input  wire [    `GD_AXI_ID_W-1:0] m_axi_rid,
    input  wire [  `GD_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                 1:0] m_axi_rresp,
    input  wire                        m_axi_rlast,
    input  wire                        m_axi_rvalid,
    output wire                        m_axi_rready,

    // interrupt
    output wire irq,

    // slot timing
    input  wire slot_strobe,
    output wire m_bnd,
    output wire m_commit,

    // active cfr settings
    output wire [               15:0] m_cfr_thr1,
    output wire [               15:0] m_cfr_thr2,
    output wire [                1:0] m_cfr_win1,
    output wire [                1:0] m_cfr_win2,
    output wire [               15:0] m_clip_level,
    output wire [`GD_CPULSE_BITS-1:0] m_cpulse1,
    output wire [`GD_CPULSE_BITS-1:0] m_cpulse2,

    // cancellation energy of one chain, {stage 2, stage 1}
    output wire [`GD_CHAIN_W-1:0] m_cancel_chain,
    input  wire [           63:0] s_cancel,

    // active temperature settings
    output wire [     `GD_TEMP_W-1:0] m_temp_base,
    output wire [`GD_TEMP_STEP_W-1:0] m_temp_step,
    output wire [     `GD_TEMP_W-1:0] m_temp_hyst,

    // active chain settings
    output wire [  NUM_CHAINS-1:0] m_ch_enable,
    output wire [  NUM_CHAINS-1:0] m_ch_cfr_en,
    output wire [  NUM_CHAINS-1:0] m_ch_dpd_en,
    output wire [  NUM_CHAINS-1:0] m_ch_adapt_en,
    output wire [  NUM_CHAINS-1:0] m_ch_temp_en,
    output wire [3*NUM_CHAINS-1:0] m_ch_shift,
    output wire [6*NUM_CHAINS-1:0] m_ch_nbr_a,
    output wire [6*NUM_CHAINS-1:0] m_ch_nbr_b,
    output wire [  NUM_CHAINS-1:0] m_ch_env_changed,

    // plain settings
    output wire                 m_obs_enable,
    output wire [          4:0] m_obs_share,
    output wire [          3:0] m_obs_ovr_limit,
    output wire [         15:0] m_obs_settle,
    output wire [          7:0] m_obs_cdelay,
    output wire [          1:0] m_solve_mu,
    output wire [          4:0] m_solve_tikh,
    output wire [          4:0] m_solve_pivot,
    output wire [`GD_ACQ_W-1:0] m_solve_acq,
    output wire [         31:0] m_solve_min_drive,
    output wire [         31:0] m_solve_coef_bound,

    // chain commands
    output wire                        m_cmd_valid,
    output wire [     `GD_CHAIN_W-1:0] m_cmd_chain,
    output wire [       `GD_CMD_W-1:0] m_cmd_bits,
    output wire [`GD_TEMP_POINT_W-1:0] m_cmd_point,
    input  wire                        s_cmd_init_ready,
    input  wire [                 2:0] s_cmd_init_level,

    // temperature table state
    input wire                     s_save_busy,
    input wire [32*NUM_CHAINS-1:0] s_ch_temp,
    input wire [32*NUM_CHAINS-1:0] s_ch_tstat,
    input wire                     s_hold_event,

    // image loads to the builder
    output wire                       m_img_valid,
    input  wire                       m_img_ready,
    output wire [    `GD_CHAIN_W-1:0] m_img_chain,
    output wire [`GD_COEF_CPLX_W-1:0] m_img_coef,
    output wire                       m_img_last,

    // table loads and exports
    output wire [      NUM_CHAINS-1:0] m_xfer,
    output wire                        m_tld_valid,
    input  wire                        m_tld_ready,
    output wire [     `GD_CHAIN_W-1:0] m_tld_chain,
    output wire [`GD_TEMP_POINT_W-1:0] m_tld_point,
    output wire [ `GD_COEF_CPLX_W-1:0] m_tld_coef,
    output wire                        m_tld_last,
    output wire                        m_tex_valid,
    input  wire                        m_tex_ready,
    output wire [     `GD_CHAIN_W-1:0] m_tex_chain,
    output wire [`GD_TEMP_POINT_W-1:0] m_tex_point,
    input  wire                        s_tex_valid,
    input  wire [ `GD_COEF_CPLX_W-1:0] s_tex_coef,
    input  wire                        s_tex_last,
    input  wire                        s_tex_point_valid,

    // capture export
    output wire [           NUM_OBS-1:0] m_exp_lock,
    input  wire [           NUM_OBS-1:0] s_exp_granted,
    output wire                          m_exp_rd_en,
    output wire [      `GD_CAP_ADDR_W:0] m_exp_addr,
    input  wire [4*`GD_IQ_W*NUM_OBS-1:0] s_exp_data,

    // datapath events
    input wire [   NUM_CHAINS-1:0] s_clip_hit,
    input wire [   NUM_CHAINS-1:0] s_sat_hit,
    input wire [ 2*NUM_CHAINS-1:0] s_ovf,
    input wire [16*NUM_CHAINS-1:0] s_pwr,

    // verdict requests
    input  wire [               NUM_OBS-1:0] s_vrd_valid,
    input  wire [   `GD_CHAIN_W*NUM_OBS-1:0] s_vrd_chain,
    input  wire [`GD_BANK_GEN_W*NUM_OBS-1:0] s_vrd_gen,
    input  wire [     `GD_ERR_W*NUM_OBS-1:0] s_vrd_err,
    output wire [               NUM_OBS-1:0] m_vrd_ack,
    output wire [               NUM_OBS-1:0] m_vrd_go,

    // bank state
    input wire [`GD_BANK_GEN_W*NUM_CHAINS-1:0] s_ch_gen,
    input wire [   `GD_ROLES_W*NUM_CHAINS-1:0] s_roles,
    input wire [             3*NUM_CHAINS-1:0] s_role_valid,
    input wire [               NUM_CHAINS-1:0] s_judged,
    input wire [             2*NUM_CHAINS-1:0] s_shadow_state,
    input wire [               NUM_CHAINS-1:0] s_bld_replaced,
    input wire [               NUM_CHAINS-1:0] s_rb_pending,
    input wire [               NUM_CHAINS-1:0] s_swap,
    input wire [               NUM_CHAINS-1:0] s_rollback_done,
    input wire [               NUM_CHAINS-1:0] s_rb_ack,
    input wire [               NUM_CHAINS-1:0] s_rb_refused,
    input wire [               NUM_CHAINS-1:0] s_stale,
    input wire [               NUM_CHAINS-1:0] s_dpd_live,

    // scheduler state and events
    input wire [         NUM_CHAINS-1:0] s_in_flight,
    input wire [         NUM_CHAINS-1:0] s_faulted,
    input wire [            NUM_OBS-1:0] s_obs_done,
    input wire [            NUM_OBS-1:0] s_obs_abort,
    input wire [            NUM_OBS-1:0] s_ovr_fault,
    input wire [            NUM_OBS-1:0] s_renew,
    input wire [            NUM_OBS-1:0] s_renew_ovr,
    input wire [`GD_CHAIN_W*NUM_OBS-1:0] s_obs_chain,

    // solver and builder results
    input wire                   s_res_valid,
    input wire [`GD_CHAIN_W-1:0] s_res_chain,
    input wire [            2:0] s_res_code,
    input wire                   s_job_valid,
    input wire [`GD_CHAIN_W-1:0] s_job_chain,
    input wire [            1:0] s_job_kind,
    input wire                   s_job_ok,

    // guard decisions
    output wire [               NUM_CHAINS-1:0] m_mute,
    output wire [               NUM_CHAINS-1:0] m_rollback_req,
    output wire [`GD_BANK_GEN_W*NUM_CHAINS-1:0] m_rollback_gen,
    output wire [               NUM_CHAINS-1:0] m_judge,
    output wire [`GD_BANK_GEN_W*NUM_CHAINS-1:0] m_judge_gen,
    output wire [               NUM_CHAINS-1:0] m_flag,
    output wire [               NUM_CHAINS-1:0] m_release,
    output wire [               NUM_CHAINS-1:0] m_fault_clear,
    output wire [               NUM_CHAINS-1:0] m_fault_vec
);

  localparam CHAIN_W = `GD_CHAIN_W;

  // last stage of the reset tree, one per unit
  wire regs_reset_n;
  wire guard_reset_n;
  wire dma_reset_n;

  gd_reset_stage u_reset_regs (
      .clk    (clk),
      .rst_n  (rst_n),
      .m_rst_n(regs_reset_n)
  );

  gd_reset_stage u_reset_guard (
      .clk    (clk),
      .rst_n  (rst_n),
      .m_rst_n(guard_reset_n)
  );

  gd_reset_stage u_reset_dma (
      .clk    (clk),
      .rst_n  (rst_n),
      .m_rst_n(dma_reset_n)
  );

  // register file to pulse synthesizer
  wire synth_enable;
  wire synth_start;
  wire [`GD_SHAPE_TAG_W-1:0] synth_tag;
  wire [`GD_CARRIER_W-1:0] synth_rd_carrier;
  wire [5:0] synth_rd_tap;
  wire synth_rd_enable;
  wire synth_rd_proto;
  wire [`GD_CAR_FREQ_W-1:0] synth_rd_freq;
  wire [31:0] synth_rd_weight;
  wire [`GD_PULSE_W-1:0] synth_rd_pulse1;
  wire [`GD_PULSE_W-1:0] synth_rd_pulse2;
  wire synth_tap_valid;
  wire synth_tap_stage;
  wire [5:0] synth_tap_index;
  wire [31:0] synth_tap_data;
  wire [`GD_SHAPE_TAG_W-1:0] synth_tap_tag;
  wire synth_done;
  wire [`GD_SHAPE_TAG_W-1:0] synth_done_tag;

  // outputs that no logic reads
  wire commit_pending;
  wire [NUM_CHAINS-1:0] probation;

  // The register file counts the dma command queue itself, because the queue's ready is
  // low in the first cycle after reset.
  wire dma_cmd_ready;

  // register file to dma and guard
  wire [7:0] guard_margin;
  wire [7:0] guard_floor;
  wire [31:0] guard_pwr_limit;
  wire [15:0] guard_sat_limit;
  wire [15:0] guard_clip_limit;
  wire dma_cmd_valid;
  wire [`GD_DMA_KIND_W-1:0] dma_cmd_kind;
  wire [CHAIN_W-1:0] dma_cmd_chain;
  wire [`GD_TEMP_POINT_W-1:0] dma_cmd_point;
  wire [31:0] dma_cmd_addr;
  wire [23:0] dma_cmd_len;
  wire dma_load_accept;
  wire [CHAIN_W-1:0] dma_load_chain;
  wire [2:0] dma_level;
  wire dma_busy;
  wire dma_error;
  wire [7:0] dma_done_count;
  wire dma_irq_done;
  wire dma_irq_error;
  wire stat_req;
  wire stat_clear;
  wire [CHAIN_W-1:0] stat_chain;
  wire [3:0] stat_word;
  wire stat_ack;
  wire [31:0] stat_data;
  wire met_req;
  wire [CHAIN_W-1:0] met_chain;
  wire met_ack;
  wire [127:0] met_data;
  wire [`GD_IRQ_W-1:0] guard_irq_event;
  wire [`GD_IRQ_W-1:0] irq_event;
  reg [`GD_IRQ_W-1:0] local_irq_event;
  reg [NUM_CHAINS-1:0] ch_active_valid;
  integer chain;

  always @* begin
    local_irq_event                    = {`GD_IRQ_W{1'b0}};
    local_irq_event[`GD_IRQ_DMA_DONE]  = dma_irq_done;
    local_irq_event[`GD_IRQ_DMA_ERROR] = dma_irq_error;
    local_irq_event[`GD_IRQ_TEMP_HOLD] = s_hold_event;
  end

  assign irq_event = guard_irq_event | local_irq_event;

  // valid bit of each chain's active bank
  always @* begin
    for (chain = 0; chain < NUM_CHAINS; chain = chain + 1) begin
      ch_active_valid[chain] = s_role_valid[3*chain];
    end
  end

  // register file
  gd_regs #(
      .NUM_CHAINS(NUM_CHAINS),
      .NUM_OBS   (NUM_OBS)
  ) u_regs (
      .clk               (clk),
      .rst_n             (regs_reset_n),
      .s_apb_psel        (s_apb_psel),
      .s_apb_penable     (s_apb_penable),
      .s_apb_pwrite      (s_apb_pwrite),
      .s_apb_paddr       (s_apb_paddr),
      .s_apb_pwdata      (s_apb_pwdata),
      .s_apb_pstrb       (s_apb_pstrb),
      .s_apb_pprot       (s_apb_pprot),
      .s_apb_prdata      (s_apb_prdata),
      .s_apb_pready      (s_apb_pready),
      .s_apb_pslverr     (s_apb_pslverr),
      .slot_strobe       (slot_strobe),
      .m_bnd             (m_bnd),
      .m_commit          (m_commit),
      .m_commit_pending  (commit_pending),
      .m_cfr_thr1        (m_cfr_thr1),
      .m_cfr_thr2        (m_cfr_thr2),
      .m_cfr_win1        (m_cfr_win1),
      .m_cfr_win2        (m_cfr_win2),
      .m_clip_level      (m_clip_level),
      .m_cpulse1         (m_cpulse1),
      .m_cpulse2         (m_cpulse2),
      .m_synth_enable    (synth_enable),
      .m_synth_start     (synth_start),
      .m_synth_tag       (synth_tag),
      .s_synth_rd_carrier(synth_rd_carrier),
      .s_synth_rd_tap    (synth_rd_tap),
      .m_synth_rd_enable (synth_rd_enable),
      .m_synth_rd_proto  (synth_rd_proto),
      .m_synth_rd_freq   (synth_rd_freq),
      .m_synth_rd_weight (synth_rd_weight),
      .m_synth_rd_pulse1 (synth_rd_pulse1),
      .m_synth_rd_pulse2 (synth_rd_pulse2),
      .s_synth_tap_valid (synth_tap_valid),
      .s_synth_tap_stage (synth_tap_stage),
      .s_synth_tap_index (synth_tap_index),
      .s_synth_tap_data  (synth_tap_data),
      .s_synth_tap_tag   (synth_tap_tag),
      .s_synth_done      (synth_done),
      .s_synth_done_tag  (synth_done_tag),
      .m_cancel_chain    (m_cancel_chain),
      .s_cancel          (s_cancel),
      .m_temp_base       (m_temp_base),
      .m_temp_step       (m_temp_step),
      .m_temp_hyst       (m_temp_hyst),
      .m_ch_enable       (m_ch_enable),
      .m_ch_cfr_en       (m_ch_cfr_en),
      .m_ch_dpd_en       (m_ch_dpd_en),
      .m_ch_adapt_en     (m_ch_adapt_en),
      .m_ch_temp_en      (m_ch_temp_en),
      .m_ch_shift        (m_ch_shift),
      .m_ch_nbr_a        (m_ch_nbr_a),
      .m_ch_nbr_b        (m_ch_nbr_b),
      .m_ch_env_changed  (m_ch_env_changed),
      .m_obs_enable      (m_obs_enable),
      .m_obs_share       (m_obs_share),
      .m_obs_ovr_limit   (m_obs_ovr_limit),
      .m_obs_settle      (m_obs_settle),
      .m_obs_cdelay      (m_obs_cdelay),
      .m_solve_mu        (m_solve_mu),
      .m_solve_tikh      (m_solve_tikh),
      .m_solve_pivot     (m_solve_pivot),
      .m_solve_acq       (m_solve_acq),
      .m_solve_min_drive (m_solve_min_drive),
      .m_solve_coef_bound(m_solve_coef_bound),
      .m_guard_margin    (guard_margin),
      .m_guard_floor     (guard_floor),
      .m_guard_pwr_limit (guard_pwr_limit),
      .m_guard_sat_limit (guard_sat_limit),
      .m_guard_clip_limit(guard_clip_limit),
      .m_cmd_valid       (m_cmd_valid),
      .m_cmd_chain       (m_cmd_chain),
      .m_cmd_bits        (m_cmd_bits),
      .m_cmd_point       (m_cmd_point),
      .s_cmd_init_ready  (s_cmd_init_ready),
      .s_cmd_init_level  (s_cmd_init_level),
      .s_save_busy       (s_save_busy),
      .s_ch_active_valid (ch_active_valid),
      .s_ch_judged       (s_judged),
      .m_dma_valid       (dma_cmd_valid),
      .m_dma_kind        (dma_cmd_kind),
      .m_dma_chain       (dma_cmd_chain),
      .m_dma_point       (dma_cmd_point),
      .m_dma_addr        (dma_cmd_addr),
      .m_dma_len         (dma_cmd_len),
      .m_dma_load_accept (dma_load_accept),
      .m_dma_load_chain  (dma_load_chain),
      .s_dma_level       (dma_level),
      .s_dma_busy        (dma_busy),
      .s_dma_error       (dma_error),
      .s_dma_done_count  (dma_done_count),
      .m_stat_req        (stat_req),
      .m_stat_clear      (stat_clear),
      .m_stat_chain      (stat_chain),
      .m_stat_word       (stat_word),
      .s_stat_ack        (stat_ack),
      .s_stat_data       (stat_data),
      .s_ch_temp         (s_ch_temp),
      .s_ch_tstat        (s_ch_tstat),
      .s_irq_event       (irq_event),
      .s_fault_vec       (m_fault_vec),
      .irq               (irq)
  );

  // pulse synthesizer, on the reset of the register file
  gd_cfr_shape u_shape (
      .clk         (clk),
      .rst_n       (regs_reset_n),
      .s_enable    (synth_enable),
      .s_start     (synth_start),
      .s_tag       (synth_tag),
      .m_rd_carrier(synth_rd_carrier),
      .m_rd_tap    (synth_rd_tap),
      .s_rd_enable (synth_rd_enable),
      .s_rd_proto  (synth_rd_proto),
      .s_rd_freq   (synth_rd_freq),
      .s_rd_weight (synth_rd_weight),
      .s_rd_pulse1 (synth_rd_pulse1),
      .s_rd_pulse2 (synth_rd_pulse2),
      .m_tap_valid (synth_tap_valid),
      .m_tap_stage (synth_tap_stage),
      .m_tap_index (synth_tap_index),
      .m_tap_data  (synth_tap_data),
      .m_tap_tag   (synth_tap_tag),
      .m_done      (synth_done),
      .m_done_tag  (synth_done_tag)
  );

  // guard
  gd_guard #(
      .NUM_CHAINS(NUM_CHAINS),
      .NUM_OBS   (NUM_OBS)
  ) u_guard (
      .clk            (clk),
      .rst_n          (guard_reset_n),
      .s_bnd          (m_bnd),
      .s_margin       (guard_margin),
      .s_floor        (guard_floor),
      .s_pwr_limit    (guard_pwr_limit),
      .s_sat_limit    (guard_sat_limit),
      .s_clip_limit   (guard_clip_limit),
      .s_clip_hit     (s_clip_hit),
      .s_sat_hit      (s_sat_hit),
      .s_ovf          (s_ovf),
      .s_pwr          (s_pwr),
      .s_vrd_valid    (s_vrd_valid),
      .s_vrd_chain    (s_vrd_chain),
      .s_vrd_gen      (s_vrd_gen),
      .s_vrd_err      (s_vrd_err),
      .m_vrd_ack      (m_vrd_ack),
      .m_vrd_go       (m_vrd_go),
      .s_ch_gen       (s_ch_gen),
      .s_roles        (s_roles),
      .s_role_valid   (s_role_valid),
      .s_judged       (s_judged),
      .s_shadow_state (s_shadow_state),
      .s_bld_replaced (s_bld_replaced),
      .s_rb_pending   (s_rb_pending),
      .s_swap         (s_swap),
      .s_rollback_done(s_rollback_done),
      .s_rb_ack       (s_rb_ack),
      .s_rb_refused   (s_rb_refused),
      .s_stale        (s_stale),
      .s_dpd_live     (s_dpd_live),
      .s_in_flight    (s_in_flight),
      .s_faulted      (s_faulted),
      .s_obs_done     (s_obs_done),
      .s_obs_abort    (s_obs_abort),
      .s_ovr_fault    (s_ovr_fault),
      .s_renew        (s_renew),
      .s_renew_ovr    (s_renew_ovr),
      .s_obs_chain    (s_obs_chain),
      .s_res_valid    (s_res_valid),
      .s_res_chain    (s_res_chain),
      .s_res_code     (s_res_code),
      .s_job_valid    (s_job_valid),
      .s_job_chain    (s_job_chain),
      .s_job_kind     (s_job_kind),
      .s_job_ok       (s_job_ok),
      .s_cmd_valid    (m_cmd_valid),
      .s_cmd_chain    (m_cmd_chain),
      .s_cmd_bits     (m_cmd_bits[3:0]),
      .m_mute         (m_mute),
      .m_rollback_req (m_rollback_req),
      .m_judge        (m_judge),
      .m_rollback_gen (m_rollback_gen),
      .m_judge_gen    (m_judge_gen),
      .m_flag         (m_flag),
      .m_release      (m_release),
      .m_fault_clear  (m_fault_clear),
      .m_probation    (probation),
      .m_irq_event    (guard_irq_event),
      .m_fault_vec    (m_fault_vec),
      .s_stat_req     (stat_req),
      .s_stat_clear   (stat_clear),
      .s_stat_chain   (stat_chain),
      .s_stat_word    (stat_word),
      .m_stat_ack     (stat_ack),
      .m_stat_data    (stat_data),
      .s_met_req      (met_req),
      .s_met_chain    (met_chain),
      .m_met_ack      (met_ack),
      .m_met_data     (met_data)
  );

  // dma
  gd_dma #(
      .NUM_CHAINS(NUM_CHAINS),
      .NUM_OBS   (NUM_OBS),
      .EXP_RD_LAT(1)
  ) u_dma (
      .clk              (clk),
      .rst_n            (dma_reset_n),
      .s_cmd_valid      (dma_cmd_valid),
      .s_cmd_ready      (dma_cmd_ready),
      .s_cmd_kind       (dma_cmd_kind),
      .s_cmd_chain      (dma_cmd_chain),
      .s_cmd_point      (dma_cmd_point),
      .s_cmd_addr       (dma_cmd_addr),
      .s_cmd_len        (dma_cmd_len),
      .s_load_accept    (dma_load_accept),
      .s_load_chain     (dma_load_chain),
      .m_level          (dma_level),
      .m_busy           (dma_busy),
      .m_error          (dma_error),
      .m_done_count     (dma_done_count),
      .m_irq_done       (dma_irq_done),
      .m_irq_error      (dma_irq_error),
      .m_img_valid      (m_img_valid),
      .m_img_ready      (m_img_ready),
      .m_img_chain      (m_img_chain),
      .m_img_coef       (m_img_coef),
      .m_img_last       (m_img_last),
      .m_xfer           (m_xfer),
      .m_tld_valid      (m_tld_valid),
      .m_tld_ready      (m_tld_ready),
      .m_tld_chain      (m_tld_chain),
      .m_tld_point      (m_tld_point),
      .m_tld_coef       (m_tld_coef),
      .m_tld_last       (m_tld_last),
      .m_tex_valid      (m_tex_valid),
      .m_tex_ready      (m_tex_ready),
      .m_tex_chain      (m_tex_chain),
      .m_tex_point      (m_tex_point),
      .s_tex_valid      (s_tex_valid),
      .s_tex_coef       (s_tex_coef),
      .s_tex_last       (s_tex_last),
      .s_tex_point_valid(s_tex_point_valid),
      .m_exp_lock       (m_exp_lock),
      .s_exp_granted    (s_exp_granted),
      .m_exp_rd_en      (m_exp_rd_en),
      .m_exp_addr       (m_exp_addr),
      .s_exp_data       (s_exp_data),
      .m_met_req        (met_req),
      .m_met_chain      (met_chain),
      .s_met_ack        (met_ack),
      .s_met_data       (met_data),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awlock     (m_axi_awlock),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_awqos      (m_axi_awqos),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arlock     (m_axi_arlock),
      .m_axi_arcache    (m_axi_arcache),
      .m_axi_arprot     (m_axi_arprot),
      .m_axi_arqos      (m_axi_arqos),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready)
  );

endmodule
