`include "gd_defs.vh"
`include "regs/gd_regs_map.vh"

module gd_regs #(
    parameter NUM_CHAINS = `GD_NUM_CHAINS,
    parameter NUM_OBS    = `GD_NUM_OBS
) (
    input wire clk,
    input wire rst_n,

    // apb completer
    input  wire                      s_apb_psel,
    // the access phase always follows the setup phase, so penable is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                      s_apb_penable,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                      s_apb_pwrite,
    input  wire [`GD_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [              31:0] s_apb_pwdata,
    input  wire [               3:0] s_apb_pstrb,
    // protection type is accepted and not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [               2:0] s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [              31:0] s_apb_prdata,
    output wire                      s_apb_pready,
    output wire                      s_apb_pslverr,

    // slot timing
    input  wire slot_strobe,
    output wire m_bnd,
    output wire m_commit,
    output wire m_commit_pending,

    // active cfr settings
    output wire [               15:0] m_cfr_thr1,
    output wire [               15:0] m_cfr_thr2,
    output wire [                1:0] m_cfr_win1,
    output wire [                1:0] m_cfr_win2,
    output wire [               15:0] m_clip_level,
    output wire [`GD_CPULSE_BITS-1:0] m_cpulse1,
    output wire [`GD_CPULSE_BITS-1:0] m_cpulse2,

    // pulse synthesizer
    output wire                       m_synth_enable,
    output wire                       m_synth_start,
    output wire [`GD_SHAPE_TAG_W-1:0] m_synth_tag,
    input  wire [  `GD_CARRIER_W-1:0] s_synth_rd_carrier,
    input  wire [                5:0] s_synth_rd_tap,
    output wire                       m_synth_rd_enable,
    output wire                       m_synth_rd_proto,
    output wire [ `GD_CAR_FREQ_W-1:0] m_synth_rd_freq,
    output wire [               31:0] m_synth_rd_weight,
    output wire [    `GD_PULSE_W-1:0] m_synth_rd_pulse1,
    output wire [    `GD_PULSE_W-1:0] m_synth_rd_pulse2,
    input  wire                       s_synth_tap_valid,
    input  wire                       s_synth_tap_stage,
    input  wire [                5:0] s_synth_tap_index,
    input  wire [               31:0] s_synth_tap_data,
    input  wire [`GD_SHAPE_TAG_W-1:0] s_synth_tap_tag,
    input  wire                       s_synth_done,
    input  wire [`GD_SHAPE_TAG_W-1:0] s_synth_done_tag,

    // cancellation energy read, {stage 2, stage 1} of the chain
    output wire [`GD_CHAIN_W-1:0] m_cancel_chain,
    input  wire [           63:0] s_cancel,

    // active temperature settings, a hysteresis of 0 is given as 1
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
    output wire [          7:0] m_guard_margin,
    output wire [          7:0] m_guard_floor,
    output wire [         31:0] m_guard_pwr_limit,
    output wire [         15:0] m_guard_sat_limit,
    output wire [         15:0] m_guard_clip_limit,

    // chain commands, one per write
    output wire                        m_cmd_valid,
    output wire [                 5:0] m_cmd_chain,
    output wire [       `GD_CMD_W-1:0] m_cmd_bits,
    output wire [`GD_TEMP_POINT_W-1:0] m_cmd_point,
    input  wire                        s_cmd_init_ready,
    input  wire [                 2:0] s_cmd_init_level,

    // conditions of a SAVE
    input wire                  s_save_busy,
    input wire [NUM_CHAINS-1:0] s_ch_active_valid,
    input wire [NUM_CHAINS-1:0] s_ch_judged,

    // dma command queue
    output wire                        m_dma_valid,
    output wire [  `GD_DMA_KIND_W-1:0] m_dma_kind,
    output wire [                 5:0] m_dma_chain,
    output wire [`GD_TEMP_POINT_W-1:0] m_dma_point,
    output wire [                31:0] m_dma_addr,
    output wire [                23:0] m_dma_len,
    output wire                        m_dma_load_accept,
    output wire [                 5:0] m_dma_load_chain,
    input  wire [                 2:0] s_dma_level,
    input  wire                        s_dma_busy,
    input  wire                        s_dma_error,
    input  wire [                 7:0] s_dma_done_count,

    // chain status read
    output wire        m_stat_req,
    output wire        m_stat_clear,
    output wire [ 5:0] m_stat_chain,
    output wire [ 3:0] m_stat_word,
    input  wire        s_stat_ack,
    input  wire [31:0] s_stat_data,

    // temperature status words of every chain
    input wire [32*NUM_CHAINS-1:0] s_ch_temp,
    input wire [32*NUM_CHAINS-1:0] s_ch_tstat,

    // interrupt, the commit bit of s_irq_event is made here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `GD_IRQ_W-1:0] s_irq_event,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [NUM_CHAINS-1:0] s_fault_vec,
    output wire                  irq
);

  localparam CANCEL_LAT = `GD_CANCEL_RD_LAT;

  // apb transfer state
  reg                                   busy_reg;
  reg                                   pready_reg;
  reg                                   pslverr_reg;
  reg  [                          31:0] prdata_reg;
  reg  [                  `GD_WR_W-1:0] wr_kind_reg;
  reg  [                           5:0] wr_index_reg;
  reg  [                          31:0] wr_value_reg;

  // chain control access
  reg                                   chain_stage1_reg;
  reg                                   chain_stage2_reg;
  reg                                   chain_write_reg;
  reg                                   chain_env_reg;
  reg  [                           5:0] chain_index_reg;
  reg  [                          31:0] chain_wdata_reg;
  reg  [                           3:0] chain_strb_reg;

  // chain status access
  reg                                   stat_wait_reg;
  reg                                   stat_read_reg;
  reg                                   stat_req_reg;
  reg                                   stat_clear_reg;
  reg  [                           5:0] stat_chain_reg;
  reg  [                           3:0] stat_word_reg;
  reg                                   temp_req_reg;
  reg                                   temp_word_reg;

  // cancellation energy access
  reg  [                  CANCEL_LAT:0] cancel_pipe_reg;
  reg  [                           5:0] cancel_chain_reg;
  reg                                   cancel_stage2_reg;

  // SAVE conditions, registered near their use
  reg                                   save_busy_reg;
  reg  [                NUM_CHAINS-1:0] save_ok_reg;
  wire                                  save_wait;
  wire                                  temp_ack;
  wire [                          31:0] temp_data;

  wire                                  start;
  wire                                  complete;
  wire                                  commit_held;

  // setup decode
  wire [               `GD_CLASS_W-1:0] dec_class;
  wire [                          31:0] dec_read;
  wire                                  dec_mapped;
  wire [                  `GD_WR_W-1:0] dec_kind;
  wire [                           5:0] dec_index;
  wire                                  dec_refuse;
  wire [                          31:0] dec_value;
  wire [                           5:0] addr_chain;
  wire [                           3:0] addr_word;
  wire                                  addr_env_word;
  wire [                           5:0] addr_tap;

  // chain control answer
  wire [                          31:0] chain_read;
  wire [                          31:0] chain_merged;
  wire                                  chain_refuse;

  // global register values
  wire                                  commit_apply;
  wire                                  pending_next;
  wire [                 `GD_GEN_W-1:0] commit_gen;
  wire [                 `GD_GEN_W-1:0] active_gen;
  wire [                          15:0] thr1_shadow;
  wire [                          15:0] thr2_shadow;
  wire [                           3:0] win_shadow;
  wire [                          15:0] clip_shadow;
  wire [                `GD_TEMP_W-1:0] temp_base_shadow;
  wire [           `GD_TEMP_STEP_W-1:0] temp_step_shadow;
  wire [                `GD_TEMP_W-1:0] temp_hyst_shadow;
  wire [               `GD_PULSE_W-1:0] pulse1_rd;
  wire [               `GD_PULSE_W-1:0] pulse2_rd;
  wire [                 `GD_IRQ_W-1:0] irq_status;
  wire [                 `GD_IRQ_W-1:0] irq_enable;
  wire [                 `GD_IRQ_W-1:0] irq_raw;

  // pulse shaping
  wire [            `GD_PULSE_BITS-1:0] pulse1_shadow;
  wire [            `GD_PULSE_BITS-1:0] pulse2_shadow;
  wire                                  shape_en;
  wire [`GD_CAR_W*`GD_NUM_CARRIERS-1:0] carriers;
  wire                                  pulse_stale;
  wire [           `GD_SHAPE_TAG_W-1:0] shape_tag;
  wire                                  tap_accept;
  wire [                          31:0] cpulse1_rd;
  wire [                          31:0] cpulse2_rd;

  // A COMMIT write is not started while the pulse is stale, so it waits with PREADY low and is
  // decoded again, under the usual rules, in the first cycle after the synthesis.
  assign commit_held = s_apb_pwrite && dec_kind == `GD_WR_COMMIT && pulse_stale;

  // a transfer is decoded once, in its first cycle
  assign start = s_apb_psel && !busy_reg && !commit_held;
  assign complete = pready_reg;

  gd_regs_decode #(
      .NUM_CHAINS(NUM_CHAINS),
      .NUM_OBS   (NUM_OBS)
  ) u_decode (
      .s_write           (s_apb_pwrite),
      .s_addr            (s_apb_paddr),
      .s_wdata           (s_apb_pwdata),
      .s_strb            (s_apb_pstrb),
      .s_pending_next    (pending_next),
      .s_dma_inflight    (m_dma_valid),
      .s_init_ready      (s_cmd_init_ready),
      .s_init_level      (s_cmd_init_level),
      .s_init_inflight   (m_cmd_valid && m_cmd_bits[`GD_CMD_INIT]),
      .s_save_blocked    (save_busy_reg || save_wait),
      .s_save_ok         (save_ok_reg),
      .s_commit_gen      (commit_gen),
      .s_active_gen      (active_gen),
      .s_commit_pending  (m_commit_pending),
      .s_thr1_shadow     (thr1_shadow),
      .s_thr2_shadow     (thr2_shadow),
      .s_win_shadow      (win_shadow),
      .s_clip_shadow     (clip_shadow),
      .s_temp_base_shadow(temp_base_shadow),
      .s_temp_step_shadow(temp_step_shadow),
      .s_temp_hyst_shadow(temp_hyst_shadow),
      .s_pulse1_rd       (pulse1_rd),
      .s_pulse2_rd       (pulse2_rd),
      .s_shape_en        (shape_en),
      .s_carriers        (carriers),
      .s_pulse_stale     (pulse_stale),
      .s_cpulse1_rd      (cpulse1_rd),
      .s_cpulse2_rd      (cpulse2_rd),
      .s_obs_enable      (m_obs_enable),
      .s_obs_share       (m_obs_share),
      .s_obs_ovr_limit   (m_obs_ovr_limit),
      .s_obs_settle      (m_obs_settle),
      .s_obs_cdelay      (m_obs_cdelay),
      .s_solve_mu        (m_solve_mu),
      .s_solve_tikh      (m_solve_tikh),
      .s_solve_pivot     (m_solve_pivot),
      .s_solve_acq       (m_solve_acq),
      .s_solve_min_drive (m_solve_min_drive),
      .s_solve_coef_bound(m_solve_coef_bound),
      .s_guard_margin    (m_guard_margin),
      .s_guard_floor     (m_guard_floor),
      .s_guard_pwr_limit (m_guard_pwr_limit),
      .s_guard_sat_limit (m_guard_sat_limit),
      .s_guard_clip_limit(m_guard_clip_limit),
      .s_dma_addr        (m_dma_addr),
      .s_dma_len         (m_dma_len),
      .s_dma_level       (s_dma_level),
      .s_dma_busy        (s_dma_busy),
      .s_dma_error       (s_dma_error),
      .s_dma_done_count  (s_dma_done_count),
      .s_irq_status      (irq_status),
      .s_irq_enable      (irq_enable),
      .s_irq_raw         (irq_raw),
      .s_fault_vec       (s_fault_vec),
      .m_class           (dec_class),
      .m_read            (dec_read),
      .m_mapped          (dec_mapped),
      .m_kind            (dec_kind),
      .m_index           (dec_index),
      .m_refuse          (dec_refuse),
      .m_value           (dec_value),
      .m_chain           (addr_chain),
      .m_word            (addr_word),
      .m_env_word        (addr_env_word),
      .m_tap             (addr_tap)
  );

  // apb transfer
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg          <= 1'b0;
      pready_reg        <= 1'b0;
      pslverr_reg       <= 1'b0;
      prdata_reg        <= 32'd0;
      wr_kind_reg       <= `GD_WR_NONE;
      wr_index_reg      <= 6'd0;
      wr_value_reg      <= 32'd0;
      chain_stage1_reg  <= 1'b0;
      chain_stage2_reg  <= 1'b0;
      chain_write_reg   <= 1'b0;
      chain_env_reg     <= 1'b0;
      chain_index_reg   <= 6'd0;
      chain_wdata_reg   <= 32'd0;
      chain_strb_reg    <= 4'd0;
      stat_wait_reg     <= 1'b0;
      stat_read_reg     <= 1'b0;
      stat_req_reg      <= 1'b0;
      stat_clear_reg    <= 1'b0;
      stat_chain_reg    <= 6'd0;
      stat_word_reg     <= 4'd0;
      temp_req_reg      <= 1'b0;
      temp_word_reg     <= 1'b0;
      cancel_pipe_reg   <= {(CANCEL_LAT + 1) {1'b0}};
      cancel_chain_reg  <= 6'd0;
      cancel_stage2_reg <= 1'b0;
    end else begin
      pready_reg       <= 1'b0;
      pslverr_reg      <= 1'b0;
      stat_req_reg     <= 1'b0;
      temp_req_reg     <= 1'b0;
      stat_clear_reg   <= 1'b0;
      chain_stage2_reg <= chain_stage1_reg;
      chain_stage1_reg <= 1'b0;
      cancel_pipe_reg  <= {cancel_pipe_reg[CANCEL_LAT-1:0], 1'b0};

      if (complete) begin
        busy_reg    <= 1'b0;
        wr_kind_reg <= `GD_WR_NONE;
      end

      if (start) begin
        busy_reg     <= 1'b1;
        wr_index_reg <= dec_index;
        case (dec_class)
          `GD_CLASS_CHAIN: begin
            chain_stage1_reg <= 1'b1;
            chain_write_reg  <= s_apb_pwrite;
            chain_env_reg    <= addr_env_word;
            chain_index_reg  <= addr_chain;
            chain_wdata_reg  <= s_apb_pwdata;
            chain_strb_reg   <= s_apb_pstrb;
          end
          `GD_CLASS_STAT: begin
            stat_wait_reg  <= 1'b1;
            stat_read_reg  <= !s_apb_pwrite;
            stat_req_reg   <= !s_apb_pwrite;
            stat_clear_reg <= s_apb_pwrite;
            stat_chain_reg <= addr_chain;
            stat_word_reg  <= addr_word;
          end
          `GD_CLASS_TEMP: begin
            stat_wait_reg  <= 1'b1;
            stat_read_reg  <= 1'b1;
            temp_req_reg   <= 1'b1;
            stat_chain_reg <= addr_chain;
            temp_word_reg  <= addr_word == `GD_WORD_CH_TSTAT;
          end
          `GD_CLASS_CANCEL: begin
            cancel_pipe_reg[0] <= 1'b1;
            cancel_chain_reg   <= addr_chain;
            cancel_stage2_reg  <= addr_word == `GD_WORD_CH_CANCEL2;
          end
          default: begin
            pready_reg   <= 1'b1;
            pslverr_reg  <= dec_refuse;
            prdata_reg   <= (s_apb_pwrite || !dec_mapped) ? 32'd0 : dec_read;
            wr_kind_reg  <= (s_apb_pwrite && !dec_refuse) ? dec_kind : `GD_WR_NONE;
            wr_value_reg <= dec_value;
          end
        endcase
      end

      if (chain_stage2_reg) begin
        pready_reg   <= 1'b1;
        pslverr_reg  <= chain_refuse;
        prdata_reg   <= chain_write_reg ? 32'd0 : chain_read;
        wr_value_reg <= chain_merged;
        if (chain_write_reg && !chain_refuse) begin
          wr_kind_reg <= chain_env_reg ? `GD_WR_CH_ENV : `GD_WR_CH_CTRL;
        end
      end

      // the sums arrive a fixed time after the chain index
      if (cancel_pipe_reg[CANCEL_LAT]) begin
        pready_reg <= 1'b1;
        prdata_reg <= cancel_stage2_reg ? s_cancel[63:32] : s_cancel[31:0];
      end

      if (stat_wait_reg && (s_stat_ack || temp_ack)) begin
        stat_wait_reg <= 1'b0;
        pready_reg    <= 1'b1;
        if (!stat_read_reg) begin
          prdata_reg <= 32'd0;
        end else if (temp_ack) begin
          prdata_reg <= temp_data;
        end else begin
          prdata_reg <= s_stat_data;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      save_busy_reg <= 1'b0;
      save_ok_reg   <= {NUM_CHAINS{1'b0}};
    end else begin
      save_busy_reg <= s_save_busy;
      save_ok_reg   <= s_ch_active_valid & s_ch_judged;
    end
  end

  // temperature status words
  gd_regs_temp_read #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_temp_read (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_req     (temp_req_reg),
      .s_chain   (stat_chain_reg),
      .s_word    (temp_word_reg),
      .m_ack     (temp_ack),
      .m_data    (temp_data),
      .s_ch_temp (s_ch_temp),
      .s_ch_tstat(s_ch_tstat)
  );

  // global registers
  gd_regs_global u_global (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_wr_en           (complete),
      .s_wr_kind         (wr_kind_reg),
      .s_wr_index        (wr_index_reg),
      .s_wr_value        (wr_value_reg),
      .slot_strobe       (slot_strobe),
      .m_bnd             (m_bnd),
      .m_commit          (m_commit),
      .m_commit_pending  (m_commit_pending),
      .m_commit_apply    (commit_apply),
      .m_pending_next    (pending_next),
      .m_commit_gen      (commit_gen),
      .m_active_gen      (active_gen),
      .m_thr1_shadow     (thr1_shadow),
      .m_thr2_shadow     (thr2_shadow),
      .m_win_shadow      (win_shadow),
      .m_clip_shadow     (clip_shadow),
      .m_temp_base_shadow(temp_base_shadow),
      .m_temp_step_shadow(temp_step_shadow),
      .m_temp_hyst_shadow(temp_hyst_shadow),
      .m_cfr_thr1        (m_cfr_thr1),
      .m_cfr_thr2        (m_cfr_thr2),
      .m_cfr_win1        (m_cfr_win1),
      .m_cfr_win2        (m_cfr_win2),
      .m_clip_level      (m_clip_level),
      .m_temp_base       (m_temp_base),
      .m_temp_step       (m_temp_step),
      .m_temp_hyst       (m_temp_hyst),
      .s_rd_tap          (addr_tap),
      .m_pulse1_rd       (pulse1_rd),
      .m_pulse2_rd       (pulse2_rd),
      .m_pulse1_shadow   (pulse1_shadow),
      .m_pulse2_shadow   (pulse2_shadow),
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
      .m_guard_margin    (m_guard_margin),
      .m_guard_floor     (m_guard_floor),
      .m_guard_pwr_limit (m_guard_pwr_limit),
      .m_guard_sat_limit (m_guard_sat_limit),
      .m_guard_clip_limit(m_guard_clip_limit),
      .m_cmd_valid       (m_cmd_valid),
      .m_cmd_chain       (m_cmd_chain),
      .m_cmd_bits        (m_cmd_bits),
      .m_cmd_point       (m_cmd_point),
      .m_save_wait       (save_wait),
      .m_dma_valid       (m_dma_valid),
      .m_dma_kind        (m_dma_kind),
      .m_dma_chain       (m_dma_chain),
      .m_dma_point       (m_dma_point),
      .m_dma_addr        (m_dma_addr),
      .m_dma_len         (m_dma_len),
      .m_load_accept     (m_dma_load_accept),
      .m_load_chain      (m_dma_load_chain),
      .s_irq_event       (s_irq_event),
      .m_irq_status      (irq_status),
      .m_irq_enable      (irq_enable),
      .m_irq_raw         (irq_raw),
      .irq               (irq)
  );

  // pulse shaping settings and stale bit
  gd_regs_shape u_shape (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_wr_en         (complete),
      .s_wr_kind       (wr_kind_reg),
      .s_wr_index      (wr_index_reg),
      .s_wr_value      (wr_value_reg),
      .m_shape_en      (shape_en),
      .m_carriers      (carriers),
      .m_stale         (pulse_stale),
      .m_tag           (shape_tag),
      .s_pulse1        (pulse1_shadow),
      .s_pulse2        (pulse2_shadow),
      .m_synth_enable  (m_synth_enable),
      .m_synth_start   (m_synth_start),
      .m_synth_tag     (m_synth_tag),
      .s_synth_done    (s_synth_done),
      .s_synth_done_tag(s_synth_done_tag),
      .s_rd_carrier    (s_synth_rd_carrier),
      .s_rd_tap        (s_synth_rd_tap),
      .m_rd_enable     (m_synth_rd_enable),
      .m_rd_proto      (m_synth_rd_proto),
      .m_rd_freq       (m_synth_rd_freq),
      .m_rd_weight     (m_synth_rd_weight),
      .m_rd_pulse1     (m_synth_rd_pulse1),
      .m_rd_pulse2     (m_synth_rd_pulse2)
  );

  // taps of an abandoned synthesis carry an old tag and are dropped
  assign tap_accept = s_synth_tap_valid && s_synth_tap_tag == shape_tag;

  // complex pulse tables
  gd_regs_cpulse u_cpulse1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_wr_en   (tap_accept && !s_synth_tap_stage),
      .s_wr_tap  (s_synth_tap_index),
      .s_wr_data (s_synth_tap_data),
      .s_rd_tap  (addr_tap),
      .m_rd_data (cpulse1_rd),
      .s_load    (commit_apply),
      .s_shape_en(shape_en),
      .s_real    (pulse1_shadow),
      .m_active  (m_cpulse1)
  );

  gd_regs_cpulse u_cpulse2 (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_wr_en   (tap_accept && s_synth_tap_stage),
      .s_wr_tap  (s_synth_tap_index),
      .s_wr_data (s_synth_tap_data),
      .s_rd_tap  (addr_tap),
      .m_rd_data (cpulse2_rd),
      .s_load    (commit_apply),
      .s_shape_en(shape_en),
      .s_real    (pulse2_shadow),
      .m_active  (m_cpulse2)
  );

  // chain registers
  gd_regs_chains #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_chains (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_wr_en         (complete),
      .s_wr_kind       (wr_kind_reg),
      .s_wr_index      (wr_index_reg),
      .s_wr_value      (wr_value_reg),
      .s_load          (commit_apply),
      .s_write         (chain_write_reg),
      .s_env           (chain_env_reg),
      .s_index         (chain_index_reg),
      .s_wdata         (chain_wdata_reg),
      .s_strb          (chain_strb_reg),
      .s_pending_next  (pending_next),
      .m_read          (chain_read),
      .m_merged        (chain_merged),
      .m_refuse        (chain_refuse),
      .m_ch_enable     (m_ch_enable),
      .m_ch_cfr_en     (m_ch_cfr_en),
      .m_ch_dpd_en     (m_ch_dpd_en),
      .m_ch_adapt_en   (m_ch_adapt_en),
      .m_ch_temp_en    (m_ch_temp_en),
      .m_ch_shift      (m_ch_shift),
      .m_ch_nbr_a      (m_ch_nbr_a),
      .m_ch_nbr_b      (m_ch_nbr_b),
      .m_ch_env_changed(m_ch_env_changed)
  );

  // The ready output is gated by rst_n itself, so no transfer completes in
  // any cycle of reset, the first included.
  assign s_apb_pready  = pready_reg && rst_n;
  assign s_apb_prdata  = prdata_reg;
  assign s_apb_pslverr = pslverr_reg;

  assign m_stat_req    = stat_req_reg;
  assign m_stat_clear  = stat_clear_reg;
  assign m_stat_chain  = stat_chain_reg;
  assign m_stat_word   = stat_word_reg;
  assign m_cancel_chain = cancel_chain_reg;

endmodule
