`include "gd_defs.vh"

module gd_top #(
    parameter NUM_CHAINS = `GD_NUM_CHAINS,
    parameter NUM_OBS    = `GD_NUM_OBS
) (
    input wire clk,
    input wire rst_n,

    // transmit streams
    input  wire                           s_tx_valid,
    input  wire [`GD_IQ_W*NUM_CHAINS-1:0] s_tx_data,
    output wire                           m_tx_valid,
    output wire [`GD_IQ_W*NUM_CHAINS-1:0] m_tx_data,

    // observation receivers and switches
    input  wire [   `GD_IQ_W*NUM_OBS-1:0] s_obs_data,
    output wire [`GD_CHAIN_W*NUM_OBS-1:0] m_obs_sel,
    output wire [            NUM_OBS-1:0] m_obs_en,

    // radio timing
    input wire slot_strobe,
    input wire dl_gate,

    // temperature readings
    input wire                   s_temp_valid,
    input wire [`GD_CHAIN_W-1:0] s_temp_chain,
    input wire [ `GD_TEMP_W-1:0] s_temp_value,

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
    output wire irq
);

  localparam N = NUM_CHAINS;
  localparam IQ = `GD_IQ_W;
  localparam GEN_W = `GD_BANK_GEN_W;
  localparam CHAIN_W = `GD_CHAIN_W;

  // reset tree, first stage near the pin, then the last stage of the glue
  wire reset_top_n;
  wire reset_n;

  gd_reset_stage u_reset_top (
      .clk    (clk),
      .rst_n  (rst_n),
      .m_rst_n(reset_top_n)
  );

  gd_reset_stage u_reset (
      .clk    (clk),
      .rst_n  (reset_top_n),
      .m_rst_n(reset_n)
  );

  // rst_n pulls the handshake outputs low at once, and the stages hold them low until the
  // registers' own reset values take over. The DMA's AXI inputs are closed over the same cycles,
  // so it counts no transfer that the memory did not see. The APB select stays open, because the
  // register file must see it held through an access.
  wire port_open = rst_n && reset_top_n && reset_n;

  wire array_tx_valid;
  wire control_pready;
  wire dma_awvalid;
  wire dma_wvalid;
  wire dma_bready;
  wire dma_arvalid;
  wire dma_rready;

  assign m_tx_valid = array_tx_valid && port_open;
  assign s_apb_pready = control_pready && port_open;
  assign m_axi_awvalid = dma_awvalid && port_open;
  assign m_axi_wvalid = dma_wvalid && port_open;
  assign m_axi_bready = dma_bready && port_open;
  assign m_axi_arvalid = dma_arvalid && port_open;
  assign m_axi_rready = dma_rready && port_open;

  // control outputs
  wire regs_bnd;
  wire regs_commit;
  wire [15:0] cfr_thr1;
  wire [15:0] cfr_thr2;
  wire [1:0] cfr_win1;
  wire [1:0] cfr_win2;
  wire [15:0] clip_level;
  wire [`GD_CPULSE_BITS-1:0] cpulse1;
  wire [`GD_CPULSE_BITS-1:0] cpulse2;
  wire [CHAIN_W-1:0] cancel_chain;
  wire [63:0] cancel;
  wire [N-1:0] ch_enable;
  wire [N-1:0] ch_cfr_en;
  wire [N-1:0] ch_dpd_en;
  wire [N-1:0] ch_adapt_en;
  wire [N-1:0] ch_temp_en;
  wire [`GD_TEMP_W-1:0] temp_base;
  wire [`GD_TEMP_STEP_W-1:0] temp_step;
  wire [`GD_TEMP_W-1:0] temp_hyst;
  wire [3*N-1:0] ch_shift;
  wire [6*N-1:0] ch_nbr_a;
  wire [6*N-1:0] ch_nbr_b;
  wire [N-1:0] ch_env_changed;
  wire obs_enable;
  wire [4:0] obs_share;
  wire [3:0] obs_ovr_limit;
  wire [15:0] obs_settle;
  wire [7:0] obs_cdelay;
  wire [1:0] solve_mu;
  wire [4:0] solve_tikh;
  wire [4:0] solve_pivot;
  wire [`GD_ACQ_W-1:0] solve_acq;
  wire [31:0] solve_min_drive;
  wire [31:0] solve_coef_bound;
  wire cmd_valid;
  wire [CHAIN_W-1:0] cmd_chain;
  wire [`GD_CMD_W-1:0] cmd_bits;
  wire [`GD_TEMP_POINT_W-1:0] cmd_point;
  wire init_ready;
  wire [2:0] init_level;
  wire [N-1:0] fault_vec;
  wire [N-1:0] fault_clear;

  // chain array
  wire [IQ*N-1:0] act_x;
  wire [IQ*N-1:0] act_a;
  wire [IQ*N-1:0] act_b;
  wire [IQ*N-1:0] act_y;
  wire commit_env;
  wire [N-1:0] enable_out;
  wire [N-1:0] cfr_en;
  wire [N-1:0] clip_hit;
  wire [2*N-1:0] ovf;
  wire [N-1:0] sat_hit;
  wire [16*N-1:0] pwr;
  wire [N-1:0] mute;
  wire bld_start;
  wire [CHAIN_W-1:0] bld_chain;
  wire [`GD_BANK_GEN_W-1:0] bld_gen;
  wire bld_check;
  wire bld_wr_en;
  wire [`GD_BRANCH_W-1:0] bld_wr_branch;
  wire [`GD_LUT_IDX_W-1:0] bld_wr_entry;
  wire [`GD_LUT_WORD_W-1:0] bld_wr_data;
  wire bld_done;
  wire bld_started;
  wire bld_refused;
  wire bld_stale;
  wire [N-1:0] bank_abort;
  wire [N-1:0] rollback_req;
  wire [N-1:0] rb_ack;
  wire [N-1:0] rb_refused;
  wire [N-1:0] judge;
  wire [GEN_W*N-1:0] rollback_gen;
  wire [GEN_W*N-1:0] judge_gen;
  wire [N-1:0] bank_stale;
  wire [N-1:0] act_clip;
  wire [N-1:0] swap;
  wire [N-1:0] rollback_done;
  wire [`GD_ROLES_W*N-1:0] roles;
  wire [3*N-1:0] role_valid;
  wire [N-1:0] judged;
  wire [2*N-1:0] shadow_state;
  wire [N-1:0] bld_replaced;
  wire [N-1:0] rb_pending;
  wire [GEN_W*N-1:0] bank_gen;

  gd_top_array #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_array (
      .clk             (clk),
      .rst_n           (reset_top_n),
      .s_tx_valid      (s_tx_valid),
      .s_tx_data       (s_tx_data),
      .m_tx_valid      (array_tx_valid),
      .m_tx_data       (m_tx_data),
      .s_bnd           (regs_bnd),
      .s_commit        (regs_commit),
      .s_cfr_thr1      (cfr_thr1),
      .s_cfr_thr2      (cfr_thr2),
      .s_cfr_win1      (cfr_win1),
      .s_cfr_win2      (cfr_win2),
      .s_clip_level    (clip_level),
      .s_cpulse1       (cpulse1),
      .s_cpulse2       (cpulse2),
      .s_ch_enable     (ch_enable),
      .s_ch_cfr_en     (ch_cfr_en),
      .s_ch_dpd_en     (ch_dpd_en),
      .s_ch_shift      (ch_shift),
      .s_ch_nbr_a      (ch_nbr_a),
      .s_ch_nbr_b      (ch_nbr_b),
      .s_ch_env_changed(ch_env_changed),
      .s_mute          (mute),
      .s_bld_start     (bld_start),
      .s_bld_chain     (bld_chain),
      .s_bld_gen       (bld_gen),
      .s_bld_check     (bld_check),
      .s_bld_wr_en     (bld_wr_en),
      .s_bld_wr_branch (bld_wr_branch),
      .s_bld_wr_entry  (bld_wr_entry),
      .s_bld_wr_data   (bld_wr_data),
      .s_bld_done      (bld_done),
      .m_bld_started   (bld_started),
      .m_bld_refused   (bld_refused),
      .m_bld_stale     (bld_stale),
      .m_bld_abort     (bank_abort),
      .s_rollback_req  (rollback_req),
      .s_judge         (judge),
      .s_rollback_gen  (rollback_gen),
      .s_judge_gen     (judge_gen),
      .m_stale         (bank_stale),
      .m_rb_ack        (rb_ack),
      .m_rb_refused    (rb_refused),
      .m_swap          (swap),
      .m_rollback_done (rollback_done),
      .m_roles         (roles),
      .m_role_valid    (role_valid),
      .m_judged        (judged),
      .m_shadow_state  (shadow_state),
      .m_bld_replaced  (bld_replaced),
      .m_rb_pending    (rb_pending),
      .m_bank_gen      (bank_gen),
      .m_commit_env    (commit_env),
      .m_enable_out    (enable_out),
      .m_cfr_en        (cfr_en),
      .m_act_x         (act_x),
      .m_act_a         (act_a),
      .m_act_b         (act_b),
      .m_act_y         (act_y),
      .m_act_clip      (act_clip),
      .m_clip_hit      (clip_hit),
      .m_ovf           (ovf),
      .m_sat_hit       (sat_hit),
      .m_pwr           (pwr),
      .s_cancel_chain  (cancel_chain),
      .m_cancel        (cancel)
  );

  // observation loop
  wire res_valid;
  wire [CHAIN_W-1:0] res_chain;
  wire [2:0] res_code;
  wire job_valid;
  wire [CHAIN_W-1:0] job_chain;
  wire [1:0] job_kind;
  wire job_ok;
  wire [N-1:0] in_flight;
  wire [N-1:0] obs_faulted;
  wire [N-1:0] guard_release;
  wire [N-1:0] guard_flag;
  wire [N-1:0] dpd_live;
  wire [NUM_OBS-1:0] obs_abort;
  wire [NUM_OBS-1:0] obs_ovr_fault;
  wire [NUM_OBS-1:0] obs_renew;
  wire [NUM_OBS-1:0] obs_renew_ovr;
  wire [CHAIN_W*NUM_OBS-1:0] obs_event_chain;
  wire [NUM_OBS-1:0] cap_start;
  wire [CHAIN_W*NUM_OBS-1:0] cap_chain;
  wire [NUM_OBS-1:0] cap_done;
  wire [N-1:0] step_block;
  wire [NUM_OBS-1:0] vrd_valid;
  wire [CHAIN_W*NUM_OBS-1:0] vrd_chain;
  wire [GEN_W*NUM_OBS-1:0] vrd_gen;
  wire [`GD_ERR_W*NUM_OBS-1:0] vrd_err;
  wire [NUM_OBS-1:0] vrd_ack;
  wire [NUM_OBS-1:0] vrd_go;
  wire [NUM_OBS-1:0] sv_valid;
  wire [NUM_OBS-1:0] sv_ready;
  wire [IQ*NUM_OBS-1:0] sv_x;
  wire [NUM_OBS-1:0] sv_clip;
  wire [IQ*NUM_OBS-1:0] sv_a;
  wire [IQ*NUM_OBS-1:0] sv_b;
  wire [IQ*NUM_OBS-1:0] sv_e;
  wire [NUM_OBS-1:0] sv_last;
  wire [CHAIN_W*NUM_OBS-1:0] sv_chain;
  wire [GEN_W*NUM_OBS-1:0] sv_gen;
  wire [2*NUM_OBS-1:0] sv_nbr_live;
  wire [`GD_ENV_W*NUM_OBS-1:0] sv_env_max;
  wire [32*NUM_OBS-1:0] sv_drive;
  wire [4*`GD_EXP_W*NUM_OBS-1:0] sv_exp;
  wire [NUM_OBS-1:0] exp_lock;
  wire [NUM_OBS-1:0] exp_granted;
  wire exp_rd_en;
  wire [`GD_CAP_ADDR_W:0] exp_addr;
  wire [4*IQ*NUM_OBS-1:0] exp_data;

  gd_top_loop #(
      .NUM_CHAINS(NUM_CHAINS),
      .NUM_OBS   (NUM_OBS)
  ) u_loop (
      .clk            (clk),
      .rst_n          (reset_top_n),
      .s_obs_data     (s_obs_data),
      .m_obs_sel      (m_obs_sel),
      .m_obs_en       (m_obs_en),
      .s_dl_gate      (dl_gate),
      .s_obs_enable   (obs_enable),
      .s_obs_share    (obs_share),
      .s_obs_ovr_limit(obs_ovr_limit),
      .s_obs_settle   (obs_settle),
      .s_obs_cdelay   (obs_cdelay),
      .s_clip_level   (clip_level),
      .s_ch_enable    (ch_enable),
      .s_ch_dpd_en    (ch_dpd_en),
      .s_ch_adapt_en  (ch_adapt_en),
      .s_ch_nbr_a     (ch_nbr_a),
      .s_ch_nbr_b     (ch_nbr_b),
      .s_cfr_en       (cfr_en),
      .s_enable_out   (enable_out),
      .s_commit_env   (commit_env),
      .s_act_x        (act_x),
      .s_act_a        (act_a),
      .s_act_b        (act_b),
      .s_act_y        (act_y),
      .s_act_clip     (act_clip),
      .s_swap         (swap),
      .s_rollback_done(rollback_done),
      .s_role_valid   (role_valid),
      .s_bank_gen     (bank_gen),
      .s_mute         (mute),
      .s_fault_vec    (fault_vec),
      .s_guard_flag   (guard_flag),
      .s_guard_release(guard_release),
      .s_fault_clear  (fault_clear),
      .m_dpd_live     (dpd_live),
      .m_in_flight    (in_flight),
      .m_faulted      (obs_faulted),
      .s_step_block   (step_block),
      .s_cmd_valid    (cmd_valid),
      .s_cmd_chain    (cmd_chain),
      .s_cmd_bits     (cmd_bits[3:0]),
      .s_res_valid    (res_valid),
      .s_res_chain    (res_chain),
      .s_res_code     (res_code),
      .s_job_valid    (job_valid),
      .s_job_chain    (job_chain),
      .s_job_kind     (job_kind),
      .s_job_ok       (job_ok),
      .m_cap_start    (cap_start),
      .m_cap_chain    (cap_chain),
      .m_cap_done     (cap_done),
      .m_obs_abort    (obs_abort),
      .m_obs_ovr_fault(obs_ovr_fault),
      .m_obs_renew    (obs_renew),
      .m_obs_renew_ovr(obs_renew_ovr),
      .m_obs_chain    (obs_event_chain),
      .m_vrd_valid    (vrd_valid),
      .m_vrd_chain    (vrd_chain),
      .m_vrd_gen      (vrd_gen),
      .m_vrd_err      (vrd_err),
      .s_vrd_ack      (vrd_ack),
      .s_vrd_go       (vrd_go),
      .m_sv_valid     (sv_valid),
      .s_sv_ready     (sv_ready),
      .m_sv_x         (sv_x),
      .m_sv_clip      (sv_clip),
      .m_sv_a         (sv_a),
      .m_sv_b         (sv_b),
      .m_sv_e         (sv_e),
      .m_sv_last      (sv_last),
      .m_sv_chain     (sv_chain),
      .m_sv_gen       (sv_gen),
      .m_sv_nbr_live  (sv_nbr_live),
      .m_sv_env_max   (sv_env_max),
      .m_sv_drive     (sv_drive),
      .m_sv_exp       (sv_exp),
      .s_exp_lock     (exp_lock),
      .m_exp_granted  (exp_granted),
      .s_exp_rd_en    (exp_rd_en),
      .s_exp_addr     (exp_addr),
      .m_exp_data     (exp_data)
  );

  // solver and lut builder
  wire                        img_valid;
  wire                        img_ready;
  wire [         CHAIN_W-1:0] img_chain;
  wire [ `GD_COEF_CPLX_W-1:0] img_coef;
  wire                        img_last;

  // temperature table
  wire                        save_busy;
  wire [               N-1:0] xfer;
  wire                        tld_valid;
  wire                        tld_ready;
  wire [         CHAIN_W-1:0] tld_chain;
  wire [`GD_TEMP_POINT_W-1:0] tld_point;
  wire [ `GD_COEF_CPLX_W-1:0] tld_coef;
  wire                        tld_last;
  wire                        tex_req_valid;
  wire                        tex_req_ready;
  wire [         CHAIN_W-1:0] tex_req_chain;
  wire [`GD_TEMP_POINT_W-1:0] tex_req_point;
  wire                        tex_valid;
  wire [ `GD_COEF_CPLX_W-1:0] tex_coef;
  wire                        tex_last;
  wire                        tex_point_valid;
  wire [   32*NUM_CHAINS-1:0] ch_temp;
  wire [   32*NUM_CHAINS-1:0] ch_tstat;
  wire                        hold_event;

  // temperature port, registered once, nothing taken in reset
  reg                         temp_valid_reg;
  reg  [         CHAIN_W-1:0] temp_chain_reg;
  reg  [      `GD_TEMP_W-1:0] temp_value_reg;

  always @(posedge clk) begin
    if (!reset_n) begin
      temp_valid_reg <= 1'b0;
    end else begin
      temp_valid_reg <= s_temp_valid;
    end
    temp_chain_reg <= s_temp_chain;
    temp_value_reg <= s_temp_value;
  end

  // settings for the table, registered once on their way because they fan out to every chain
  reg     [     `GD_TEMP_W-1:0] temp_base_reg;
  reg     [`GD_TEMP_STEP_W-1:0] temp_step_reg;
  reg     [     `GD_TEMP_W-1:0] temp_hyst_reg;
  reg     [              N-1:0] temp_en_reg;
  reg     [              N-1:0] adapt_en_reg;
  reg     [              N-1:0] active_valid;
  integer                       state_chain;

  always @(posedge clk) begin
    if (!reset_n) begin
      temp_base_reg <= `GD_TEMP_BASE_RESET;
      temp_step_reg <= `GD_TEMP_STEP_RESET;
      temp_hyst_reg <= `GD_TEMP_HYST_RESET;
      temp_en_reg   <= {N{1'b0}};
      adapt_en_reg  <= {N{1'b0}};
    end else begin
      temp_base_reg <= temp_base;
      temp_step_reg <= temp_step;
      temp_hyst_reg <= temp_hyst;
      temp_en_reg   <= ch_temp_en;
      adapt_en_reg  <= ch_adapt_en;
    end
  end

  // bank state arrives unregistered, at the timing of the generation that the solver takes
  always @* begin
    for (state_chain = 0; state_chain < N; state_chain = state_chain + 1) begin
      active_valid[state_chain] = role_valid[3*state_chain];
    end
  end

  gd_top_update #(
      .NUM_CHAINS(NUM_CHAINS),
      .NUM_OBS   (NUM_OBS)
  ) u_update (
      .clk              (clk),
      .rst_n            (reset_top_n),
      .s_mu             (solve_mu),
      .s_tikh           (solve_tikh),
      .s_pivot          (solve_pivot),
      .s_acq            (solve_acq),
      .s_min_drive      (solve_min_drive),
      .s_coef_bound     (solve_coef_bound),
      .s_ch_shift       (ch_shift),
      .s_ch_gen         (bank_gen),
      .s_sv_valid       (sv_valid),
      .s_sv_ready       (sv_ready),
      .s_sv_x           (sv_x),
      .s_sv_clip        (sv_clip),
      .s_sv_a           (sv_a),
      .s_sv_b           (sv_b),
      .s_sv_e           (sv_e),
      .s_sv_last        (sv_last),
      .s_sv_chain       (sv_chain),
      .s_sv_gen         (sv_gen),
      .s_sv_nbr_live    (sv_nbr_live),
      .s_sv_env_max     (sv_env_max),
      .s_sv_drive       (sv_drive),
      .s_sv_exp         (sv_exp),
      .s_img_valid      (img_valid),
      .s_img_ready      (img_ready),
      .s_img_chain      (img_chain),
      .s_img_coef       (img_coef),
      .s_img_last       (img_last),
      .s_init_valid     (cmd_valid & cmd_bits[`GD_CMD_INIT]),
      .s_init_ready     (init_ready),
      .s_init_chain     (cmd_chain),
      .m_init_level     (init_level),
      .s_roles          (roles),
      .s_swap           (swap),
      .m_bld_start      (bld_start),
      .m_bld_chain      (bld_chain),
      .m_bld_gen        (bld_gen),
      .m_bld_check      (bld_check),
      .s_bld_started    (bld_started),
      .s_bld_refused    (bld_refused),
      .s_bld_stale      (bld_stale),
      .s_bld_abort      (bank_abort),
      .m_wr_en          (bld_wr_en),
      .m_wr_branch      (bld_wr_branch),
      .m_wr_entry       (bld_wr_entry),
      .m_wr_data        (bld_wr_data),
      .m_bld_done       (bld_done),
      .s_temp_valid     (temp_valid_reg),
      .s_temp_chain     (temp_chain_reg),
      .s_temp_value     (temp_value_reg),
      .s_temp_base      (temp_base_reg),
      .s_temp_step      (temp_step_reg),
      .s_temp_hyst      (temp_hyst_reg),
      .s_ch_temp_en     (temp_en_reg),
      .s_ch_adapt_en    (adapt_en_reg),
      .s_ch_env_changed (ch_env_changed),
      .s_ch_active_valid(active_valid),
      .s_ch_judged      (judged),
      .s_ch_rb_pending  (rb_pending),
      .s_ch_blocked     (fault_vec),
      .s_ch_rollback    (rollback_done),
      .s_cap_start      (cap_start),
      .s_cap_chain      (cap_chain),
      .s_save_valid     (cmd_valid & cmd_bits[`GD_CMD_SAVE]),
      .s_save_chain     (cmd_chain),
      .s_save_point     (cmd_point),
      .m_save_busy      (save_busy),
      .s_clear_valid    (cmd_valid & cmd_bits[`GD_CMD_TEMP_CLEAR]),
      .s_clear_chain    (cmd_chain),
      .s_xfer           (xfer),
      .s_tld_valid      (tld_valid),
      .s_tld_ready      (tld_ready),
      .s_tld_chain      (tld_chain),
      .s_tld_point      (tld_point),
      .s_tld_coef       (tld_coef),
      .s_tld_last       (tld_last),
      .s_tex_valid      (tex_req_valid),
      .s_tex_ready      (tex_req_ready),
      .s_tex_chain      (tex_req_chain),
      .s_tex_point      (tex_req_point),
      .m_tex_valid      (tex_valid),
      .m_tex_coef       (tex_coef),
      .m_tex_last       (tex_last),
      .m_tex_point_valid(tex_point_valid),
      .m_ch_temp        (ch_temp),
      .m_ch_tstat       (ch_tstat),
      .m_hold_event     (hold_event),
      .m_step_block     (step_block),
      .m_res_valid      (res_valid),
      .m_res_chain      (res_chain),
      .m_res_code       (res_code),
      .m_job_valid      (job_valid),
      .m_job_chain      (job_chain),
      .m_job_kind       (job_kind),
      .m_job_ok         (job_ok)
  );

  // register file, dma and guard
  gd_top_control #(
      .NUM_CHAINS(NUM_CHAINS),
      .NUM_OBS   (NUM_OBS)
  ) u_control (
      .clk               (clk),
      .rst_n             (reset_top_n),
      .s_apb_psel        (s_apb_psel),
      .s_apb_penable     (s_apb_penable),
      .s_apb_pwrite      (s_apb_pwrite),
      .s_apb_paddr       (s_apb_paddr),
      .s_apb_pwdata      (s_apb_pwdata),
      .s_apb_pstrb       (s_apb_pstrb),
      .s_apb_pprot       (s_apb_pprot),
      .s_apb_prdata      (s_apb_prdata),
      .s_apb_pready      (control_pready),
      .s_apb_pslverr     (s_apb_pslverr),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awlock      (m_axi_awlock),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_awqos       (m_axi_awqos),
      .m_axi_awvalid     (dma_awvalid),
      .m_axi_awready     (m_axi_awready && port_open),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wvalid      (dma_wvalid),
      .m_axi_wready      (m_axi_wready && port_open),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_bvalid      (m_axi_bvalid && port_open),
      .m_axi_bready      (dma_bready),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arlock      (m_axi_arlock),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .m_axi_arqos       (m_axi_arqos),
      .m_axi_arvalid     (dma_arvalid),
      .m_axi_arready     (m_axi_arready && port_open),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .m_axi_rvalid      (m_axi_rvalid && port_open),
      .m_axi_rready      (dma_rready),
      .irq               (irq),
      .slot_strobe       (slot_strobe),
      .m_bnd             (regs_bnd),
      .m_commit          (regs_commit),
      .m_cfr_thr1        (cfr_thr1),
      .m_cfr_thr2        (cfr_thr2),
      .m_cfr_win1        (cfr_win1),
      .m_cfr_win2        (cfr_win2),
      .m_clip_level      (clip_level),
      .m_cpulse1         (cpulse1),
      .m_cpulse2         (cpulse2),
      .m_cancel_chain    (cancel_chain),
      .s_cancel          (cancel),
      .m_temp_base       (temp_base),
      .m_temp_step       (temp_step),
      .m_temp_hyst       (temp_hyst),
      .m_ch_enable       (ch_enable),
      .m_ch_cfr_en       (ch_cfr_en),
      .m_ch_dpd_en       (ch_dpd_en),
      .m_ch_adapt_en     (ch_adapt_en),
      .m_ch_temp_en      (ch_temp_en),
      .m_ch_shift        (ch_shift),
      .m_ch_nbr_a        (ch_nbr_a),
      .m_ch_nbr_b        (ch_nbr_b),
      .m_ch_env_changed  (ch_env_changed),
      .m_obs_enable      (obs_enable),
      .m_obs_share       (obs_share),
      .m_obs_ovr_limit   (obs_ovr_limit),
      .m_obs_settle      (obs_settle),
      .m_obs_cdelay      (obs_cdelay),
      .m_solve_mu        (solve_mu),
      .m_solve_tikh      (solve_tikh),
      .m_solve_pivot     (solve_pivot),
      .m_solve_acq       (solve_acq),
      .m_solve_min_drive (solve_min_drive),
      .m_solve_coef_bound(solve_coef_bound),
      .m_cmd_valid       (cmd_valid),
      .m_cmd_chain       (cmd_chain),
      .m_cmd_bits        (cmd_bits),
      .m_cmd_point       (cmd_point),
      .s_cmd_init_ready  (init_ready),
      .s_cmd_init_level  (init_level),
      .s_save_busy       (save_busy),
      .s_ch_temp         (ch_temp),
      .s_ch_tstat        (ch_tstat),
      .s_hold_event      (hold_event),
      .m_img_valid       (img_valid),
      .m_img_ready       (img_ready),
      .m_img_chain       (img_chain),
      .m_img_coef        (img_coef),
      .m_img_last        (img_last),
      .m_xfer            (xfer),
      .m_tld_valid       (tld_valid),
      .m_tld_ready       (tld_ready),
      .m_tld_chain       (tld_chain),
      .m_tld_point       (tld_point),
      .m_tld_coef        (tld_coef),
      .m_tld_last        (tld_last),
      .m_tex_valid       (tex_req_valid),
      .m_tex_ready       (tex_req_ready),
      .m_tex_chain       (tex_req_chain),
      .m_tex_point       (tex_req_point),
      .s_tex_valid       (tex_valid),
      .s_tex_coef        (tex_coef),
      .s_tex_last        (tex_last),
      .s_tex_point_valid (tex_point_valid),
      .m_exp_lock        (exp_lock),
      .s_exp_granted     (exp_granted),
      .m_exp_rd_en       (exp_rd_en),
      .m_exp_addr        (exp_addr),
      .s_exp_data        (exp_data),
      .s_clip_hit        (clip_hit),
      .s_sat_hit         (sat_hit),
      .s_ovf             (ovf),
      .s_pwr             (pwr),
      .s_vrd_valid       (vrd_valid),
      .s_vrd_chain       (vrd_chain),
      .s_vrd_gen         (vrd_gen),
      .s_vrd_err         (vrd_err),
      .m_vrd_ack         (vrd_ack),
      .m_vrd_go          (vrd_go),
      .s_ch_gen          (bank_gen),
      .s_roles           (roles),
      .s_role_valid      (role_valid),
      .s_judged          (judged),
      .s_shadow_state    (shadow_state),
      .s_bld_replaced    (bld_replaced),
      .s_rb_pending      (rb_pending),
      .s_swap            (swap),
      .s_rollback_done   (rollback_done),
      .s_rb_ack          (rb_ack),
      .s_rb_refused      (rb_refused),
      .s_stale           (bank_stale),
      .s_dpd_live        (dpd_live),
      .s_in_flight       (in_flight),
      .s_faulted         (obs_faulted),
      .s_obs_done        (cap_done),
      .s_obs_abort       (obs_abort),
      .s_ovr_fault       (obs_ovr_fault),
      .s_renew           (obs_renew),
      .s_renew_ovr       (obs_renew_ovr),
      .s_obs_chain       (obs_event_chain),
      .s_res_valid       (res_valid),
      .s_res_chain       (res_chain),
      .s_res_code        (res_code),
      .s_job_valid       (job_valid),
      .s_job_chain       (job_chain),
      .s_job_kind        (job_kind),
      .s_job_ok          (job_ok),
      .m_mute            (mute),
      .m_rollback_req    (rollback_req),
      .m_rollback_gen    (rollback_gen),
      .m_judge           (judge),
      .m_judge_gen       (judge_gen),
      .m_flag            (guard_flag),
      .m_release         (guard_release),
      .m_fault_clear     (fault_clear),
      .m_fault_vec       (fault_vec)
  );

endmodule
