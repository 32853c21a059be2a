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
  localparam OBS_SPAN = NUM_CHAINS / NUM_OBS;
  localparam GROUP_SIZE = 8;
  localparam NUM_GROUPS = (NUM_CHAINS + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam CFR_SET_W = 16 + 16 + 2 + 2 + 16 + 2 * `GD_PULSE_BITS;

  // flag delays from the registered strobe (cycle t+1)
  localparam DLY_NOTICE = 1;
  localparam DLY_CFR = `GD_BND_ADVANCE;
  localparam DLY_ENV = `GD_BND_ADVANCE + `GD_LAT_CFR_ENV + `GD_LAT_NBR;
  localparam DLY_ACT = `GD_BND_ADVANCE + `GD_LAT_CFR_DATA + `GD_LAT_NBR;
  localparam DLY_NBR = DLY_ACT - 1;
  localparam DLY_OUT = DLY_ACT + `GD_LAT_ACT;

  // register file outputs
  wire regs_bnd;
  wire regs_commit;
  wire regs_pending;
  wire [15:0] cfr_thr1;
  wire [15:0] cfr_thr2;
  wire [1:0] cfr_win1;
  wire [1:0] cfr_win2;
  wire [15:0] clip_level;
  wire [`GD_PULSE_BITS-1:0] pulse1;
  wire [`GD_PULSE_BITS-1:0] pulse2;
  wire [N-1:0] ch_enable;
  wire [N-1:0] ch_cfr_en;
  wire [N-1:0] ch_dpd_en;
  wire [N-1:0] ch_adapt_en;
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
  wire solve_full_first;
  wire [31:0] solve_min_drive;
  wire [31:0] solve_coef_bound;
  wire [7:0] guard_margin;
  wire [31:0] guard_pwr_limit;
  wire [15:0] guard_sat_limit;
  wire [15:0] guard_clip_limit;
  wire cmd_valid;
  wire [CHAIN_W-1:0] cmd_chain;
  wire [3:0] cmd_bits;
  wire init_ready;
  wire dma_cmd_valid;
  wire dma_cmd_ready;
  wire [1:0] dma_cmd_kind;
  wire [CHAIN_W-1:0] dma_cmd_chain;
  wire [31:0] dma_cmd_addr;
  wire [23:0] dma_cmd_len;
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
  wire [6:0] guard_irq_event;
  wire [N-1:0] fault_vec;

  gd_regs #(
      .NUM_CHAINS(NUM_CHAINS),
      .NUM_OBS   (NUM_OBS)
  ) u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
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
      .m_bnd             (regs_bnd),
      .m_commit          (regs_commit),
      .m_commit_pending  (regs_pending),
      .m_cfr_thr1        (cfr_thr1),
      .m_cfr_thr2        (cfr_thr2),
      .m_cfr_win1        (cfr_win1),
      .m_cfr_win2        (cfr_win2),
      .m_clip_level      (clip_level),
      .m_pulse1          (pulse1),
      .m_pulse2          (pulse2),
      .m_ch_enable       (ch_enable),
      .m_ch_cfr_en       (ch_cfr_en),
      .m_ch_dpd_en       (ch_dpd_en),
      .m_ch_adapt_en     (ch_adapt_en),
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
      .m_solve_full_first(solve_full_first),
      .m_solve_min_drive (solve_min_drive),
      .m_solve_coef_bound(solve_coef_bound),
      .m_guard_margin    (guard_margin),
      .m_guard_pwr_limit (guard_pwr_limit),
      .m_guard_sat_limit (guard_sat_limit),
      .m_guard_clip_limit(guard_clip_limit),
      .m_cmd_valid       (cmd_valid),
      .m_cmd_chain       (cmd_chain),
      .m_cmd_bits        (cmd_bits),
      .s_cmd_init_ready  (init_ready),
      .m_dma_valid       (dma_cmd_valid),
      .m_dma_ready       (dma_cmd_ready),
      .m_dma_kind        (dma_cmd_kind),
      .m_dma_chain       (dma_cmd_chain),
      .m_dma_addr        (dma_cmd_addr),
      .m_dma_len         (dma_cmd_len),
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
      .s_irq_event       (guard_irq_event | {4'd0, dma_irq_error, dma_irq_done, 1'b0}),
      .s_fault_vec       (fault_vec),
      .irq               (irq)
  );

  // input register, invalid cycles carry zero samples
  reg in_valid_reg;
  reg [IQ*N-1:0] in_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
      in_data_reg  <= {IQ * N{1'b0}};
    end else begin
      in_valid_reg <= s_tx_valid;
      in_data_reg  <= s_tx_valid ? s_tx_data : {IQ * N{1'b0}};
    end
  end

  // boundary and valid flags beside the samples
  wire commit_notice;
  wire commit_cfr;
  wire bnd_cfr;
  wire bnd_env;
  wire commit_env;
  wire commit_act;
  wire commit_nbr;
  wire commit_out;
  wire valid_env;
  wire valid_act;
  wire valid_out;

  gd_delay #(
      .WIDTH(1),
      .DELAY(DLY_NOTICE),
      .RESET(1)
  ) u_dly_notice (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (regs_commit),
      .q    (commit_notice)
  );

  gd_delay #(
      .WIDTH(1),
      .DELAY(DLY_CFR),
      .RESET(1)
  ) u_dly_commit_cfr (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (regs_commit),
      .q    (commit_cfr)
  );

  gd_delay #(
      .WIDTH(2),
      .DELAY(DLY_ENV - DLY_CFR),
      .RESET(1)
  ) u_dly_env (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({bnd_cfr, commit_cfr}),
      .q    ({bnd_env, commit_env})
  );

  gd_delay #(
      .WIDTH(1),
      .DELAY(DLY_CFR),
      .RESET(1)
  ) u_dly_bnd_cfr (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (regs_bnd),
      .q    (bnd_cfr)
  );

  gd_delay #(
      .WIDTH(1),
      .DELAY(DLY_NBR - DLY_ENV),
      .RESET(1)
  ) u_dly_nbr (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (commit_env),
      .q    (commit_nbr)
  );

  gd_delay #(
      .WIDTH(1),
      .DELAY(1),
      .RESET(1)
  ) u_dly_act (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (commit_nbr),
      .q    (commit_act)
  );

  gd_delay #(
      .WIDTH(1),
      .DELAY(DLY_OUT - DLY_ACT),
      .RESET(1)
  ) u_dly_out (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (commit_act),
      .q    (commit_out)
  );

  gd_delay #(
      .WIDTH(1),
      .DELAY(`GD_LAT_CFR_ENV + `GD_LAT_NBR),
      .RESET(1)
  ) u_dly_valid_env (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (in_valid_reg),
      .q    (valid_env)
  );

  gd_delay #(
      .WIDTH(1),
      .DELAY(`GD_LAT_CFR_DATA - `GD_LAT_CFR_ENV),
      .RESET(1)
  ) u_dly_valid_act (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (valid_env),
      .q    (valid_act)
  );

  gd_delay #(
      .WIDTH(1),
      .DELAY(`GD_LAT_ACT),
      .RESET(1)
  ) u_dly_valid_out (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (valid_act),
      .q    (valid_out)
  );

  // cfr settings, one registered copy per group of eight chains
  reg [CFR_SET_W*NUM_GROUPS-1:0] cfr_set_reg;
  integer group_index;

  always @(posedge clk) begin
    for (group_index = 0; group_index < NUM_GROUPS; group_index = group_index + 1) begin
      cfr_set_reg[CFR_SET_W*group_index+:CFR_SET_W] <= {
        pulse2, pulse1, clip_level, cfr_win2, cfr_win1, cfr_thr2, cfr_thr1
      };
    end
  end

  // chain settings registered near use, working copies start from the reset values
  reg [  N-1:0] enable_reg;
  reg [  N-1:0] cfr_en_reg;
  reg [  N-1:0] dpd_en_reg;
  reg [3*N-1:0] shift_reg;

  always @(posedge clk) begin
    enable_reg <= ch_enable;
    cfr_en_reg <= ch_cfr_en;
    dpd_en_reg <= ch_dpd_en;
    shift_reg  <= ch_shift;
  end

  // working enable at the neighbor tap and at the output
  reg  [N-1:0] enable_nbr_reg;
  reg  [N-1:0] enable_out_reg;
  wire [N-1:0] enable_nbr = commit_nbr ? enable_reg : enable_nbr_reg;
  wire [N-1:0] enable_out = commit_out ? enable_reg : enable_out_reg;

  // reset value of CH_CTRL.ENABLE
  localparam ENABLE_RESET = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_nbr_reg <= {N{ENABLE_RESET}};
      enable_out_reg <= {N{ENABLE_RESET}};
    end else begin
      enable_nbr_reg <= enable_nbr;
      enable_out_reg <= enable_out;
    end
  end

  // chain array
  wire [IQ*N-1:0] cfr_data;
  wire [`GD_ENV_W*N-1:0] cfr_env;
  wire [N-1:0] clip_hit;
  wire [2*N-1:0] ovf;
  wire [N-1:0] mute;
  wire [N-1:0] live_nbr = enable_nbr & ~mute;

  reg [IQ*N-1:0] own_reg;
  reg [IQ*N-1:0] nbr_a_reg;
  reg [IQ*N-1:0] nbr_b_reg;
  reg [`GD_ENV_W*N-1:0] env_reg;

  wire [IQ*N-1:0] act_data;
  wire [N-1:0] sat_hit;
  wire [16*N-1:0] pwr;

  // lut builder broadcast, registered once
  wire bld_start;
  wire [CHAIN_W-1:0] bld_chain;
  wire bld_wr_en;
  wire [`GD_BRANCH_W-1:0] bld_wr_branch;
  wire [`GD_LUT_IDX_W-1:0] bld_wr_entry;
  wire [`GD_LUT_WORD_W-1:0] bld_wr_data;
  wire bld_done;
  reg bld_start_reg;
  reg [CHAIN_W-1:0] bld_chain_reg;
  reg bld_wr_en_reg;
  reg [`GD_BRANCH_W-1:0] bld_wr_branch_reg;
  reg [`GD_LUT_IDX_W-1:0] bld_wr_entry_reg;
  reg [`GD_LUT_WORD_W-1:0] bld_wr_data_reg;
  reg bld_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bld_start_reg <= 1'b0;
      bld_wr_en_reg <= 1'b0;
      bld_done_reg  <= 1'b0;
      bld_chain_reg <= {CHAIN_W{1'b0}};
    end else begin
      bld_start_reg <= bld_start;
      bld_wr_en_reg <= bld_wr_en;
      bld_done_reg  <= bld_done;
      bld_chain_reg <= bld_chain;
    end
    bld_wr_branch_reg <= bld_wr_branch;
    bld_wr_entry_reg  <= bld_wr_entry;
    bld_wr_data_reg   <= bld_wr_data;
  end

  wire [N-1:0] bank_started;
  wire [N-1:0] bank_refused;
  wire [N-1:0] bank_abort;
  wire [N-1:0] rollback_req;
  wire [N-1:0] rb_ack;
  wire [N-1:0] rb_refused;
  wire [N-1:0] judge;
  wire [N-1:0] swap;
  wire [N-1:0] rollback_done;
  wire [`GD_ROLES_W*N-1:0] roles;
  wire [3*N-1:0] role_valid;
  wire [N-1:0] judged;
  wire [2*N-1:0] shadow_state;
  wire [N-1:0] rb_pending;
  wire [GEN_W*N-1:0] bank_gen;

  genvar chain;
  generate
    for (chain = 0; chain < N; chain = chain + 1) begin : g_chain
      localparam GROUP = chain / GROUP_SIZE;

      wire [CFR_SET_W-1:0] cfr_set = cfr_set_reg[CFR_SET_W*GROUP+:CFR_SET_W];

      gd_cfr u_cfr (
          .clk            (clk),
          .rst_n          (rst_n),
          .s_valid        (in_valid_reg),
          .s_data         (in_data_reg[IQ*chain+:IQ]),
          .s_commit       (commit_cfr),
          .s_commit_notice(commit_notice),
          .s_cfr_en       (cfr_en_reg[chain]),
          .s_thr1         (cfr_set[15:0]),
          .s_thr2         (cfr_set[31:16]),
          .s_win1         (cfr_set[33:32]),
          .s_win2         (cfr_set[35:34]),
          .s_clip_level   (cfr_set[51:36]),
          .s_pulse1       (cfr_set[52+:`GD_PULSE_BITS]),
          .s_pulse2       (cfr_set[52+`GD_PULSE_BITS+:`GD_PULSE_BITS]),
          .m_data         (cfr_data[IQ*chain+:IQ]),
          .m_env          (cfr_env[`GD_ENV_W*chain+:`GD_ENV_W]),
          .m_clip_hit     (clip_hit[chain]),
          .m_ovf          (ovf[2*chain+:2])
      );

      // neighbor transport, one-hot select over the chains within reach
      wire    [CHAIN_W-1:0] index_a = ch_nbr_a[6*chain+:6];
      wire    [CHAIN_W-1:0] index_b = ch_nbr_b[6*chain+:6];
      reg     [     IQ-1:0] pick_a;
      reg     [     IQ-1:0] pick_b;
      integer               offset;
      integer               target;

      always @(*) begin
        pick_a = {IQ{1'b0}};
        pick_b = {IQ{1'b0}};
        for (offset = -8; offset <= 8; offset = offset + 1) begin
          target = (chain + offset + 8 * N) % N;
          if (offset != 0 && index_a == target[CHAIN_W-1:0]) begin
            pick_a = pick_a | (live_nbr[target] ? cfr_data[IQ*target+:IQ] : {IQ{1'b0}});
          end
          if (offset != 0 && index_b == target[CHAIN_W-1:0]) begin
            pick_b = pick_b | (live_nbr[target] ? cfr_data[IQ*target+:IQ] : {IQ{1'b0}});
          end
        end
      end

      always @(posedge clk) begin
        own_reg[IQ*chain+:IQ] <= cfr_data[IQ*chain+:IQ];
        nbr_a_reg[IQ*chain+:IQ] <= pick_a;
        nbr_b_reg[IQ*chain+:IQ] <= pick_b;
        env_reg[`GD_ENV_W*chain+:`GD_ENV_W] <= cfr_env[`GD_ENV_W*chain+:`GD_ENV_W];
      end

      wire rd_en;
      wire [`GD_NUM_BRANCH*`GD_LUT_IDX_W-1:0] rd_idx;
      wire rd_bnd;
      wire [`GD_NUM_BRANCH*`GD_LUT_WORD_W-1:0] rd_data;
      wire rd_valid;
      wire [GEN_W-1:0] rd_gen;
      wire [GEN_W-1:0] out_gen;

      gd_act u_act (
          .clk         (clk),
          .rst_n       (rst_n),
          .s_env       (env_reg[`GD_ENV_W*chain+:`GD_ENV_W]),
          .s_env_valid (valid_env),
          .s_env_bnd   (bnd_env),
          .s_env_commit(commit_env),
          .s_valid     (valid_act),
          .s_data      (own_reg[IQ*chain+:IQ]),
          .s_nbr_a     (nbr_a_reg[IQ*chain+:IQ]),
          .s_nbr_b     (nbr_b_reg[IQ*chain+:IQ]),
          .s_commit    (commit_act),
          .s_dpd_en    (dpd_en_reg[chain]),
          .s_shift     (shift_reg[3*chain+:3]),
          .m_rd_en     (rd_en),
          .m_rd_idx    (rd_idx),
          .m_rd_bnd    (rd_bnd),
          .s_rd_data   (rd_data),
          .s_rd_valid  (rd_valid),
          .s_rd_gen    (rd_gen),
          .m_data      (act_data[IQ*chain+:IQ]),
          .m_gen       (out_gen),
          .m_sat_hit   (sat_hit[chain]),
          .m_pwr       (pwr[16*chain+:16])
      );

      wire selected = bld_chain_reg == chain[CHAIN_W-1:0];

      gd_bank u_bank (
          .clk               (clk),
          .rst_n             (rst_n),
          .s_rd_en           (rd_en),
          .s_rd_idx          (rd_idx),
          .s_rd_bnd          (rd_bnd),
          .m_rd_data         (rd_data),
          .m_rd_valid        (rd_valid),
          .m_rd_gen          (rd_gen),
          .s_build_start     (bld_start_reg & selected),
          .m_build_started   (bank_started[chain]),
          .m_build_refused   (bank_refused[chain]),
          .s_wr_en           (bld_wr_en_reg & selected),
          .s_wr_branch       (bld_wr_branch_reg),
          .s_wr_entry        (bld_wr_entry_reg),
          .s_wr_data         (bld_wr_data_reg),
          .s_build_done      (bld_done_reg & selected),
          .m_build_abort     (bank_abort[chain]),
          .s_rollback_req    (rollback_req[chain]),
          .m_rollback_ack    (rb_ack[chain]),
          .m_rollback_refused(rb_refused[chain]),
          .s_judge           (judge[chain]),
          .s_invalidate      (ch_env_changed[chain]),
          .m_swap            (swap[chain]),
          .m_rollback_done   (rollback_done[chain]),
          .m_roles           (roles[`GD_ROLES_W*chain+:`GD_ROLES_W]),
          .m_role_valid      (role_valid[3*chain+:3]),
          .m_judged          (judged[chain]),
          .m_shadow_state    (shadow_state[2*chain+:2]),
          .m_rb_pending      (rb_pending[chain]),
          .m_gen             (bank_gen[GEN_W*chain+:GEN_W])
      );
    end
  endgenerate

  // output gating
  reg out_valid_reg;
  reg [IQ*N-1:0] out_data_reg;
  integer out_chain;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_data_reg  <= {IQ * N{1'b0}};
    end else begin
      out_valid_reg <= valid_out;
      for (out_chain = 0; out_chain < N; out_chain = out_chain + 1) begin
        out_data_reg[IQ*out_chain+:IQ] <= (valid_out && enable_out[out_chain] && !mute[out_chain]) ?
            act_data[IQ*out_chain+:IQ] : {IQ{1'b0}};
      end
    end
  end

  assign m_tx_valid = out_valid_reg;
  assign m_tx_data  = out_data_reg;

  // bank answers to the builder, returned one cycle later
  reg bld_started_reg;
  reg bld_refused_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bld_started_reg <= 1'b0;
      bld_refused_reg <= 1'b0;
    end else begin
      bld_started_reg <= |bank_started;
      bld_refused_reg <= |bank_refused;
    end
  end

  // per chain state for the loop
  reg [N-1:0] live_all_reg;
  reg [N-1:0] nbr_a_live_reg;
  reg [N-1:0] nbr_b_live_reg;
  reg [N-1:0] elig_reg;
  wire [N-1:0] in_flight;
  wire [N-1:0] obs_faulted;
  wire [N-1:0] probation;
  wire [N-1:0] guard_release;
  wire [N-1:0] guard_flag;
  wire [N-1:0] dpd_live;
  integer state_chain;

  genvar live_chain;
  generate
    for (live_chain = 0; live_chain < N; live_chain = live_chain + 1) begin : g_live
      assign dpd_live[live_chain] = role_valid[3*live_chain] & ch_dpd_en[live_chain];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      live_all_reg   <= {N{1'b0}};
      nbr_a_live_reg <= {N{1'b0}};
      nbr_b_live_reg <= {N{1'b0}};
      elig_reg       <= {N{1'b0}};
    end else begin
      live_all_reg <= enable_out & ~mute;
      for (state_chain = 0; state_chain < N; state_chain = state_chain + 1) begin
        nbr_a_live_reg[state_chain] <= live_all_reg[ch_nbr_a[6*state_chain+:IDX_W]];
        nbr_b_live_reg[state_chain] <= live_all_reg[ch_nbr_b[6*state_chain+:IDX_W]];
      end
      elig_reg <= ch_enable & ch_dpd_en & ch_adapt_en & dpd_live & ~mute & ~fault_vec;
    end
  end

  // software commands decoded per chain
  reg [N-1:0] force_vec;
  reg [N-1:0] clear_fault_vec;
  integer cmd_index;

  always @(*) begin
    force_vec = {N{1'b0}};
    clear_fault_vec = {N{1'b0}};
    for (cmd_index = 0; cmd_index < N; cmd_index = cmd_index + 1) begin
      if (cmd_valid && cmd_chain == cmd_index[CHAIN_W-1:0]) begin
        force_vec[cmd_index] = cmd_bits[2];
        clear_fault_vec[cmd_index] = cmd_bits[3];
      end
    end
  end

  // solver and builder outcomes that end in-flight
  wire res_valid;
  wire [CHAIN_W-1:0] res_chain;
  wire [2:0] res_code;
  wire job_valid;
  wire [CHAIN_W-1:0] job_chain;
  wire [1:0] job_kind;
  wire job_ok;
  reg [N-1:0] loop_release_reg;
  integer rel_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      loop_release_reg <= {N{1'b0}};
    end else begin
      for (rel_index = 0; rel_index < N; rel_index = rel_index + 1) begin
        loop_release_reg[rel_index] <= swap[rel_index] | rollback_done[rel_index] |
            guard_release[rel_index] |
            (res_valid && res_chain == rel_index[CHAIN_W-1:0] && res_code != `GD_RES_UPDATED) |
            (job_valid && job_chain == rel_index[CHAIN_W-1:0] && !job_ok &&
             job_kind == `GD_JOB_UPDATE);
      end
    end
  end

  // observation pipelines
  wire [NUM_OBS-1:0] obs_pick;
  wire [NUM_OBS-1:0] obs_abort;
  wire [NUM_OBS-1:0] obs_ovr_fault;
  wire [CHAIN_W*NUM_OBS-1:0] obs_event_chain;
  wire [N*NUM_OBS-1:0] in_flight_part;
  wire [N*NUM_OBS-1:0] faulted_part;
  wire [NUM_OBS-1:0] cap_done;
  wire [NUM_OBS-1:0] vrd_valid;
  wire [CHAIN_W*NUM_OBS-1:0] vrd_chain;
  wire [GEN_W*NUM_OBS-1:0] vrd_gen;
  wire [`GD_ERR_W*NUM_OBS-1:0] vrd_err;
  wire [NUM_OBS-1:0] vrd_ack;
  wire [NUM_OBS-1:0] vrd_go;
  wire [NUM_OBS-1:0] sv_valid;
  wire [NUM_OBS-1:0] sv_ready;
  wire [IQ*NUM_OBS-1:0] sv_x;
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

  // envelope limit of the solver basis
  reg [31:0] clip_square_reg;
  always @(posedge clk) begin
    clip_square_reg <= clip_level * clip_level;
  end

  genvar obs;
  generate
    for (obs = 0; obs < NUM_OBS; obs = obs + 1) begin : g_obs
      wire [CHAIN_W-1:0] sel;
      wire cap_start;
      wire [CHAIN_W-1:0] cap_chain;
      wire cap_abort;
      wire cap_free;
      wire [IQ-1:0] ref_x;
      wire [IQ-1:0] ref_y;
      wire [IQ-1:0] ref_a;
      wire [IQ-1:0] ref_b;
      wire sel_live;
      wire [1:0] sel_nbr_live;
      wire sel_roles_change;
      wire [GEN_W-1:0] sel_gen;
      reg [1:0] start_nbr_live_reg;
      reg cap_running_reg;
      reg cap_live_reg;
      reg cap_commit_reg;
      reg cap_roles_reg;

      gd_top_capmux #(
          .NUM_CHAINS(NUM_CHAINS)
      ) u_capmux (
          .clk           (clk),
          .rst_n         (rst_n),
          .s_sel         (sel),
          .s_x           (own_reg),
          .s_a           (nbr_a_reg),
          .s_b           (nbr_b_reg),
          .s_y           (act_data),
          .s_live        (live_all_reg),
          .s_nbr_a_live  (nbr_a_live_reg),
          .s_nbr_b_live  (nbr_b_live_reg),
          .s_roles_change(swap | rollback_done),
          .s_gen         (bank_gen),
          .m_ref_x       (ref_x),
          .m_ref_y       (ref_y),
          .m_ref_a       (ref_a),
          .m_ref_b       (ref_b),
          .m_live        (sel_live),
          .m_nbr_live    (sel_nbr_live),
          .m_roles_change(sel_roles_change),
          .m_gen         (sel_gen)
      );

      // a neighbor that changes state mid-capture ends it
      always @(posedge clk) begin
        if (!rst_n) begin
          start_nbr_live_reg <= 2'b00;
          cap_running_reg <= 1'b0;
          cap_live_reg <= 1'b0;
          cap_commit_reg <= 1'b0;
          cap_roles_reg <= 1'b0;
        end else begin
          if (cap_start) begin
            start_nbr_live_reg <= sel_nbr_live;
          end
          if (cap_start) begin
            cap_running_reg <= 1'b1;
          end else if (cap_done[obs] || cap_abort) begin
            cap_running_reg <= 1'b0;
          end
          cap_live_reg <= sel_live &&
              (cap_start || !cap_running_reg || sel_nbr_live == start_nbr_live_reg);
          cap_commit_reg <= commit_env;
          cap_roles_reg <= sel_roles_change;
        end
      end

      gd_obs #(
          .NUM_CHAINS(NUM_CHAINS),
          .BASE      (obs * OBS_SPAN),
          .COUNT     (OBS_SPAN)
      ) u_obs (
          .clk               (clk),
          .rst_n             (rst_n),
          .s_enable          (obs_enable),
          .s_share           (obs_share),
          .s_ovr_limit       (obs_ovr_limit),
          .s_settle          (obs_settle),
          .s_cdelay          (obs_cdelay),
          .s_elig            (elig_reg),
          .s_flag            (guard_flag),
          .s_force           (force_vec),
          .s_release         (loop_release_reg),
          .s_clear_fault     (clear_fault_vec),
          .s_dl_gate         (dl_gate),
          .s_obs_data        (s_obs_data[IQ*obs+:IQ]),
          .s_cap_live        (cap_live_reg),
          .s_cap_commit      (cap_commit_reg),
          .s_cap_roles_change(cap_roles_reg),
          .m_obs_sel         (sel),
          .m_obs_en          (m_obs_en[obs]),
          .m_cap_start       (cap_start),
          .m_cap_chain       (cap_chain),
          .m_cap_abort       (cap_abort),
          .s_cap_free        (cap_free),
          .s_cap_done        (cap_done[obs]),
          .m_in_flight       (in_flight_part[N*obs+:N]),
          .m_faulted         (faulted_part[N*obs+:N]),
          .m_pick            (obs_pick[obs]),
          .m_abort           (obs_abort[obs]),
          .m_ovr_fault       (obs_ovr_fault[obs]),
          .m_event_chain     (obs_event_chain[CHAIN_W*obs+:CHAIN_W])
      );

      assign m_obs_sel[CHAIN_W*obs+:CHAIN_W] = sel;

      wire [CHAIN_W-1:0] held_chain;
      wire [GEN_W-1:0] held_gen;
      wire [1:0] held_nbr_live;
      wire [`GD_ENV_W-1:0] held_env_max;
      wire rd_en;
      wire [`GD_CAP_ADDR_W-1:0] rd_ref_addr;
      wire [`GD_CAP_ADDR_W-1:0] rd_obs_addr;
      wire [4*IQ-1:0] rd_ref;
      wire [IQ-1:0] rd_obs;
      wire cap_release;
      wire [7:0] lag;
      wire [31:0] gain;
      wire sel_cfr_en = cfr_en_reg[sel[IDX_W-1:0]];
      wire [`GD_ENV_W-1:0] env_max = (sel_cfr_en && !clip_square_reg[31]) ?
          clip_square_reg[`GD_ENV_W-1:0] : `GD_ENV_MAX;

      gd_cap u_cap (
          .clk          (clk),
          .rst_n        (rst_n),
          .s_cdelay     (obs_cdelay),
          .s_start      (cap_start),
          .s_chain      (cap_chain),
          .s_gen        (sel_gen),
          .s_nbr_live   (sel_nbr_live),
          .s_env_max    (env_max),
          .s_abort      (cap_abort),
          .m_free       (cap_free),
          .m_done       (cap_done[obs]),
          .s_ref_x      (ref_x),
          .s_ref_y      (ref_y),
          .s_ref_a      (ref_a),
          .s_ref_b      (ref_b),
          .s_obs_data   (s_obs_data[IQ*obs+:IQ]),
          .m_chain      (held_chain),
          .m_gen        (held_gen),
          .m_nbr_live   (held_nbr_live),
          .m_env_max    (held_env_max),
          .s_rd_en      (rd_en),
          .s_rd_ref_addr(rd_ref_addr),
          .s_rd_obs_addr(rd_obs_addr),
          .m_rd_ref     (rd_ref),
          .m_rd_obs     (rd_obs),
          .s_release    (cap_release),
          .s_exp_lock   (exp_lock[obs]),
          .m_exp_granted(exp_granted[obs]),
          .s_exp_rd_en  (exp_rd_en),
          .s_exp_addr   (exp_addr),
          .m_exp_data   (exp_data[4*IQ*obs+:4*IQ])
      );

      gd_align u_align (
          .clk           (clk),
          .rst_n         (rst_n),
          .s_cap_done    (cap_done[obs]),
          .s_cap_chain   (held_chain),
          .s_cap_gen     (held_gen),
          .s_cap_nbr_live(held_nbr_live),
          .s_cap_env_max (held_env_max),
          .m_rd_en       (rd_en),
          .m_rd_ref_addr (rd_ref_addr),
          .m_rd_obs_addr (rd_obs_addr),
          .s_rd_ref      (rd_ref),
          .s_rd_obs      (rd_obs),
          .m_cap_release (cap_release),
          .m_vrd_valid   (vrd_valid[obs]),
          .m_vrd_chain   (vrd_chain[CHAIN_W*obs+:CHAIN_W]),
          .m_vrd_gen     (vrd_gen[GEN_W*obs+:GEN_W]),
          .m_vrd_err     (vrd_err[`GD_ERR_W*obs+:`GD_ERR_W]),
          .s_vrd_ack     (vrd_ack[obs]),
          .s_vrd_go      (vrd_go[obs]),
          .m_lag         (lag),
          .m_gain        (gain),
          .m_sv_valid    (sv_valid[obs]),
          .s_sv_ready    (sv_ready[obs]),
          .m_sv_x        (sv_x[IQ*obs+:IQ]),
          .m_sv_a        (sv_a[IQ*obs+:IQ]),
          .m_sv_b        (sv_b[IQ*obs+:IQ]),
          .m_sv_e        (sv_e[IQ*obs+:IQ]),
          .m_sv_last     (sv_last[obs]),
          .m_sv_chain    (sv_chain[CHAIN_W*obs+:CHAIN_W]),
          .m_sv_gen      (sv_gen[GEN_W*obs+:GEN_W]),
          .m_sv_nbr_live (sv_nbr_live[2*obs+:2]),
          .m_sv_env_max  (sv_env_max[`GD_ENV_W*obs+:`GD_ENV_W]),
          .m_sv_drive    (sv_drive[32*obs+:32]),
          .m_sv_exp      (sv_exp[4*`GD_EXP_W*obs+:4*`GD_EXP_W])
      );
    end
  endgenerate

  // partitions of the chain vectors are disjoint
  reg [N-1:0] in_flight_or;
  reg [N-1:0] faulted_or;
  integer part;
  always @(*) begin
    in_flight_or = {N{1'b0}};
    faulted_or   = {N{1'b0}};
    for (part = 0; part < NUM_OBS; part = part + 1) begin
      in_flight_or = in_flight_or | in_flight_part[N*part+:N];
      faulted_or   = faulted_or | faulted_part[N*part+:N];
    end
  end
  assign in_flight   = in_flight_or;
  assign obs_faulted = faulted_or;

  // solver
  wire crd_req;
  wire [CHAIN_W-1:0] crd_chain;
  wire crd_valid;
  wire [`GD_COEF_CPLX_W-1:0] crd_coef;
  wire crd_last;
  wire crd_init;
  wire upd_valid;
  wire upd_ready;
  wire [CHAIN_W-1:0] upd_chain;
  wire [`GD_COEF_CPLX_W-1:0] upd_coef;
  wire upd_last;
  wire busy_acc;
  wire busy_fact;

  gd_solve #(
      .NUM_CHAINS(NUM_CHAINS),
      .NUM_OBS   (NUM_OBS)
  ) u_solve (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_mu         (solve_mu),
      .s_tikh       (solve_tikh),
      .s_pivot      (solve_pivot),
      .s_full_first (solve_full_first),
      .s_min_drive  (solve_min_drive),
      .s_coef_bound (solve_coef_bound),
      .s_ch_shift   (ch_shift),
      .s_ch_gen     (bank_gen),
      .s_sv_valid   (sv_valid),
      .s_sv_ready   (sv_ready),
      .s_sv_x       (sv_x),
      .s_sv_a       (sv_a),
      .s_sv_b       (sv_b),
      .s_sv_e       (sv_e),
      .s_sv_last    (sv_last),
      .s_sv_chain   (sv_chain),
      .s_sv_gen     (sv_gen),
      .s_sv_nbr_live(sv_nbr_live),
      .s_sv_env_max (sv_env_max),
      .s_sv_drive   (sv_drive),
      .s_sv_exp     (sv_exp),
      .m_crd_req    (crd_req),
      .m_crd_chain  (crd_chain),
      .s_crd_valid  (crd_valid),
      .s_crd_coef   (crd_coef),
      .s_crd_last   (crd_last),
      .s_crd_init   (crd_init),
      .m_upd_valid  (upd_valid),
      .m_upd_ready  (upd_ready),
      .m_upd_chain  (upd_chain),
      .m_upd_coef   (upd_coef),
      .m_upd_last   (upd_last),
      .m_res_valid  (res_valid),
      .m_res_chain  (res_chain),
      .m_res_code   (res_code),
      .m_busy_acc   (busy_acc),
      .m_busy_fact  (busy_fact)
  );

  // lut builder
  wire img_valid;
  wire img_ready;
  wire [CHAIN_W-1:0] img_chain;
  wire [`GD_COEF_CPLX_W-1:0] img_coef;
  wire img_last;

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
      .s_img_valid  (img_valid),
      .s_img_ready  (img_ready),
      .s_img_chain  (img_chain),
      .s_img_coef   (img_coef),
      .s_img_last   (img_last),
      .s_init_valid (cmd_valid & cmd_bits[0]),
      .s_init_ready (init_ready),
      .s_init_chain (cmd_chain),
      .s_crd_req    (crd_req),
      .s_crd_chain  (crd_chain),
      .m_crd_valid  (crd_valid),
      .m_crd_coef   (crd_coef),
      .m_crd_last   (crd_last),
      .m_crd_init   (crd_init),
      .s_roles      (roles),
      .s_swap       (swap),
      .m_bld_start  (bld_start),
      .m_bld_chain  (bld_chain),
      .s_bld_started(bld_started_reg),
      .s_bld_refused(bld_refused_reg),
      .s_bld_abort  (bank_abort),
      .m_wr_en      (bld_wr_en),
      .m_wr_branch  (bld_wr_branch),
      .m_wr_entry   (bld_wr_entry),
      .m_wr_data    (bld_wr_data),
      .m_bld_done   (bld_done),
      .m_job_valid  (job_valid),
      .m_job_chain  (job_chain),
      .m_job_kind   (job_kind),
      .m_job_ok     (job_ok)
  );

  // guard
  wire met_req;
  wire [CHAIN_W-1:0] met_chain;
  wire met_ack;
  wire [127:0] met_data;

  gd_guard #(
      .NUM_CHAINS(NUM_CHAINS),
      .NUM_OBS   (NUM_OBS)
  ) u_guard (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_bnd          (regs_bnd),
      .s_margin       (guard_margin),
      .s_pwr_limit    (guard_pwr_limit),
      .s_sat_limit    (guard_sat_limit),
      .s_clip_limit   (guard_clip_limit),
      .s_clip_hit     (clip_hit),
      .s_sat_hit      (sat_hit),
      .s_ovf          (ovf),
      .s_pwr          (pwr),
      .s_vrd_valid    (vrd_valid),
      .s_vrd_chain    (vrd_chain),
      .s_vrd_gen      (vrd_gen),
      .s_vrd_err      (vrd_err),
      .m_vrd_ack      (vrd_ack),
      .m_vrd_go       (vrd_go),
      .s_ch_gen       (bank_gen),
      .s_roles        (roles),
      .s_role_valid   (role_valid),
      .s_judged       (judged),
      .s_shadow_state (shadow_state),
      .s_rb_pending   (rb_pending),
      .s_swap         (swap),
      .s_rollback_done(rollback_done),
      .s_rb_ack       (rb_ack),
      .s_rb_refused   (rb_refused),
      .s_dpd_live     (dpd_live),
      .s_in_flight    (in_flight),
      .s_faulted      (obs_faulted),
      .s_obs_done     (cap_done),
      .s_obs_abort    (obs_abort),
      .s_ovr_fault    (obs_ovr_fault),
      .s_obs_chain    (obs_event_chain),
      .s_res_valid    (res_valid),
      .s_res_chain    (res_chain),
      .s_res_code     (res_code),
      .s_job_valid    (job_valid),
      .s_job_chain    (job_chain),
      .s_job_kind     (job_kind),
      .s_job_ok       (job_ok),
      .s_cmd_valid    (cmd_valid),
      .s_cmd_chain    (cmd_chain),
      .s_cmd_bits     (cmd_bits),
      .m_mute         (mute),
      .m_rollback_req (rollback_req),
      .m_judge        (judge),
      .m_flag         (guard_flag),
      .m_release      (guard_release),
      .m_probation    (probation),
      .m_irq_event    (guard_irq_event),
      .m_fault_vec    (fault_vec),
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
      .clk          (clk),
      .rst_n        (rst_n),
      .s_cmd_valid  (dma_cmd_valid),
      .s_cmd_ready  (dma_cmd_ready),
      .s_cmd_kind   (dma_cmd_kind),
      .s_cmd_chain  (dma_cmd_chain),
      .s_cmd_addr   (dma_cmd_addr),
      .s_cmd_len    (dma_cmd_len),
      .m_level      (dma_level),
      .m_busy       (dma_busy),
      .m_error      (dma_error),
      .m_done_count (dma_done_count),
      .m_irq_done   (dma_irq_done),
      .m_irq_error  (dma_irq_error),
      .m_img_valid  (img_valid),
      .m_img_ready  (img_ready),
      .m_img_chain  (img_chain),
      .m_img_coef   (img_coef),
      .m_img_last   (img_last),
      .m_exp_lock   (exp_lock),
      .s_exp_granted(exp_granted),
      .m_exp_rd_en  (exp_rd_en),
      .m_exp_addr   (exp_addr),
      .s_exp_data   (exp_data),
      .m_met_req    (met_req),
      .m_met_chain  (met_chain),
      .s_met_ack    (met_ack),
      .s_met_data   (met_data),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awqos  (m_axi_awqos),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arqos  (m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

endmodule
