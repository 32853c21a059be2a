`include "gd_defs.vh"
`include "regs/gd_regs_map.vh"

module gd_regs_global (
    input wire clk,
    input wire rst_n,

    // completed write
    input wire                s_wr_en,
    input wire [`GD_WR_W-1:0] s_wr_kind,
    input wire [         5:0] s_wr_index,
    input wire [        31:0] s_wr_value,

    // slot timing
    input  wire                 slot_strobe,
    output wire                 m_bnd,
    output wire                 m_commit,
    output wire                 m_commit_pending,
    output wire                 m_commit_apply,
    output wire                 m_pending_next,
    output wire [`GD_GEN_W-1:0] m_commit_gen,
    output wire [`GD_GEN_W-1:0] m_active_gen,

    // cfr shadow copies
    output wire [15:0] m_thr1_shadow,
    output wire [15:0] m_thr2_shadow,
    output wire [ 3:0] m_win_shadow,
    output wire [15:0] m_clip_shadow,

    // temperature shadow copies
    output wire [     `GD_TEMP_W-1:0] m_temp_base_shadow,
    output wire [`GD_TEMP_STEP_W-1:0] m_temp_step_shadow,
    output wire [     `GD_TEMP_W-1:0] m_temp_hyst_shadow,

    // active cfr settings
    output wire [15:0] m_cfr_thr1,
    output wire [15:0] m_cfr_thr2,
    output wire [ 1:0] m_cfr_win1,
    output wire [ 1:0] m_cfr_win2,
    output wire [15:0] m_clip_level,

    // active temperature settings
    output wire [     `GD_TEMP_W-1:0] m_temp_base,
    output wire [`GD_TEMP_STEP_W-1:0] m_temp_step,
    output wire [     `GD_TEMP_W-1:0] m_temp_hyst,

    // pulse shadow tables
    input  wire [               5:0] s_rd_tap,
    output wire [   `GD_PULSE_W-1:0] m_pulse1_rd,
    output wire [   `GD_PULSE_W-1:0] m_pulse2_rd,
    output wire [`GD_PULSE_BITS-1:0] m_pulse1_shadow,
    output wire [`GD_PULSE_BITS-1:0] m_pulse2_shadow,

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

    // chain commands
    output wire                        m_cmd_valid,
    output wire [                 5:0] m_cmd_chain,
    output wire [       `GD_CMD_W-1:0] m_cmd_bits,
    output wire [`GD_TEMP_POINT_W-1:0] m_cmd_point,
    output wire                        m_save_wait,

    // dma command
    output wire                        m_dma_valid,
    output wire [  `GD_DMA_KIND_W-1:0] m_dma_kind,
    output wire [                 5:0] m_dma_chain,
    output wire [`GD_TEMP_POINT_W-1:0] m_dma_point,
    output wire [                31:0] m_dma_addr,
    output wire [                23:0] m_dma_len,
    output wire                        m_load_accept,
    output wire [                 5:0] m_load_chain,

    // interrupt
    input  wire [`GD_IRQ_W-1:0] s_irq_event,
    output wire [`GD_IRQ_W-1:0] m_irq_status,
    output wire [`GD_IRQ_W-1:0] m_irq_enable,
    output wire [`GD_IRQ_W-1:0] m_irq_raw,
    output wire                 irq
);

  localparam GUARD_FLOOR_W = 5;

  // reset values
  localparam [15:0] CFR_THR_RESET = 16'h7fff;
  localparam [3:0] CFR_WIN_RESET = 4'h5;
  localparam [15:0] CLIP_LEVEL_RESET = 16'h7fff;
  localparam [4:0] OBS_SHARE_RESET = 5'd16;
  localparam [3:0] OBS_OVR_LIMIT_RESET = 4'd4;
  localparam [15:0] OBS_SETTLE_RESET = 16'd1024;
  localparam [1:0] SOLVE_MU_RESET = 2'd1;
  localparam [4:0] SOLVE_TIKH_RESET = 5'h10;
  localparam [4:0] SOLVE_PIVOT_RESET = 5'd24;
  localparam [`GD_ACQ_W-1:0] SOLVE_ACQ_RESET = 3'd2;
  localparam [31:0] SOLVE_MIN_DRIVE_RESET = 32'h00100000;
  localparam [31:0] SOLVE_COEF_BOUND_RESET = 32'h08000000;
  localparam [7:0] GUARD_MARGIN_RESET = 8'h60;
  localparam [7:0] HOLD_START = `GD_COMMIT_HOLD - 1;

  // cycles from an accepted SAVE write until the busy flag of the table is seen here
  localparam [3:0] SAVE_LEAD = 4'd8;

  localparam IRQ_W = `GD_IRQ_W;

  // commit
  reg                         requested_reg;
  reg                         holding_reg;
  reg                         pending_reg;
  reg  [                 7:0] hold_count_reg;
  reg  [       `GD_GEN_W-1:0] commit_gen_reg;
  reg  [       `GD_GEN_W-1:0] active_gen_reg;
  reg                         bnd_reg;
  reg                         commit_reg;

  // cfr shadow and active
  reg  [                15:0] thr1_shadow_reg;
  reg  [                15:0] thr2_shadow_reg;
  reg  [                 3:0] win_shadow_reg;
  reg  [                15:0] clip_shadow_reg;
  reg  [                15:0] thr1_active_reg;
  reg  [                15:0] thr2_active_reg;
  reg  [                 3:0] win_active_reg;
  reg  [                15:0] clip_active_reg;

  // temperature shadow and active
  reg  [      `GD_TEMP_W-1:0] temp_base_shadow_reg;
  reg  [ `GD_TEMP_STEP_W-1:0] temp_step_shadow_reg;
  reg  [      `GD_TEMP_W-1:0] temp_hyst_shadow_reg;
  reg  [      `GD_TEMP_W-1:0] temp_base_active_reg;
  reg  [ `GD_TEMP_STEP_W-1:0] temp_step_active_reg;
  reg  [      `GD_TEMP_W-1:0] temp_hyst_active_reg;

  // plain settings
  reg                         obs_enable_reg;
  reg  [                 4:0] obs_share_reg;
  reg  [                 3:0] obs_ovr_limit_reg;
  reg  [                15:0] obs_settle_reg;
  reg  [                 7:0] obs_cdelay_reg;
  reg  [                 1:0] solve_mu_reg;
  reg  [                 4:0] solve_tikh_reg;
  reg  [                 4:0] solve_pivot_reg;
  reg  [       `GD_ACQ_W-1:0] solve_acq_reg;
  reg  [                31:0] solve_min_drive_reg;
  reg  [                31:0] solve_coef_bound_reg;
  reg  [                 7:0] guard_margin_reg;
  reg  [   GUARD_FLOOR_W-1:0] guard_floor_reg;
  reg  [                31:0] guard_pwr_limit_reg;
  reg  [                15:0] guard_sat_limit_reg;
  reg  [                15:0] guard_clip_limit_reg;

  // dma and chain commands
  reg  [                27:0] dma_addr_reg;
  reg  [                19:0] dma_len_reg;
  reg                         dma_valid_reg;
  reg  [  `GD_DMA_KIND_W-1:0] dma_kind_reg;
  reg  [                 5:0] dma_chain_reg;
  reg  [`GD_TEMP_POINT_W-1:0] dma_point_reg;
  reg                         cmd_valid_reg;
  reg  [                 5:0] cmd_chain_reg;
  reg  [       `GD_CMD_W-1:0] cmd_bits_reg;
  reg  [`GD_TEMP_POINT_W-1:0] cmd_point_reg;
  reg  [                 3:0] save_wait_reg;

  // interrupt
  reg  [           IRQ_W-1:0] irq_status_reg;
  reg  [           IRQ_W-1:0] irq_enable_reg;
  reg                         irq_reg;
  reg  [           IRQ_W-1:0] irq_raw;

  wire                        commit_apply;
  wire                        hold_last;
  wire                        pending_next;

  // commit timing
  assign commit_apply = slot_strobe && requested_reg;
  assign hold_last    = holding_reg && (hold_count_reg == 8'd1);
  assign pending_next = requested_reg || (holding_reg && !hold_last);

  // events of this cycle, the commit bit is made here
  always @* begin
    irq_raw                 = s_irq_event;
    irq_raw[`GD_IRQ_COMMIT] = hold_last;
  end

  // commit and slot boundary
  always @(posedge clk) begin
    if (!rst_n) begin
      requested_reg  <= 1'b0;
      holding_reg    <= 1'b0;
      pending_reg    <= 1'b0;
      hold_count_reg <= 8'd0;
      commit_gen_reg <= {`GD_GEN_W{1'b0}};
      active_gen_reg <= {`GD_GEN_W{1'b0}};
      bnd_reg        <= 1'b0;
      commit_reg     <= 1'b0;
    end else begin
      bnd_reg     <= slot_strobe;
      commit_reg  <= commit_apply;
      pending_reg <= pending_next;

      if (holding_reg) begin
        hold_count_reg <= hold_count_reg - 8'd1;
        if (hold_last) begin
          holding_reg <= 1'b0;
        end
      end

      if (commit_apply) begin
        requested_reg  <= 1'b0;
        holding_reg    <= 1'b1;
        hold_count_reg <= HOLD_START;
        active_gen_reg <= commit_gen_reg;
      end

      if (s_wr_en && s_wr_kind == `GD_WR_COMMIT) begin
        requested_reg  <= 1'b1;
        pending_reg    <= 1'b1;
        commit_gen_reg <= s_wr_value[`GD_GEN_W-1:0];
      end
    end
  end

  // cfr settings
  always @(posedge clk) begin
    if (!rst_n) begin
      thr1_shadow_reg <= CFR_THR_RESET;
      thr2_shadow_reg <= CFR_THR_RESET;
      win_shadow_reg  <= CFR_WIN_RESET;
      clip_shadow_reg <= CLIP_LEVEL_RESET;
      thr1_active_reg <= CFR_THR_RESET;
      thr2_active_reg <= CFR_THR_RESET;
      win_active_reg  <= CFR_WIN_RESET;
      clip_active_reg <= CLIP_LEVEL_RESET;
    end else begin
      if (s_wr_en) begin
        case (s_wr_kind)
          `GD_WR_CFR_THR1: thr1_shadow_reg <= s_wr_value[15:0];
          `GD_WR_CFR_THR2: thr2_shadow_reg <= s_wr_value[15:0];
          `GD_WR_CFR_WIN: win_shadow_reg <= s_wr_value[3:0];
          `GD_WR_CLIP_LEVEL: clip_shadow_reg <= s_wr_value[15:0];
          default: begin
          end
        endcase
      end
      if (commit_apply) begin
        thr1_active_reg <= thr1_shadow_reg;
        thr2_active_reg <= thr2_shadow_reg;
        win_active_reg  <= win_shadow_reg;
        clip_active_reg <= clip_shadow_reg;
      end
    end
  end

  // temperature settings
  always @(posedge clk) begin
    if (!rst_n) begin
      temp_base_shadow_reg <= `GD_TEMP_BASE_RESET;
      temp_step_shadow_reg <= `GD_TEMP_STEP_RESET;
      temp_hyst_shadow_reg <= `GD_TEMP_HYST_RESET;
      temp_base_active_reg <= `GD_TEMP_BASE_RESET;
      temp_step_active_reg <= `GD_TEMP_STEP_RESET;
      temp_hyst_active_reg <= `GD_TEMP_HYST_RESET;
    end else begin
      if (s_wr_en && s_wr_kind == `GD_WR_TEMP_GRID) begin
        temp_base_shadow_reg <= s_wr_value[`GD_TEMP_W-1:0];
        temp_step_shadow_reg <= s_wr_value[16+:`GD_TEMP_STEP_W];
      end
      if (s_wr_en && s_wr_kind == `GD_WR_TEMP_HYST) begin
        temp_hyst_shadow_reg <= s_wr_value[`GD_TEMP_W-1:0];
      end
      if (commit_apply) begin
        temp_base_active_reg <= temp_base_shadow_reg;
        temp_step_active_reg <= temp_step_shadow_reg;
        temp_hyst_active_reg <= temp_hyst_shadow_reg;
      end
    end
  end

  // plain settings
  always @(posedge clk) begin
    if (!rst_n) begin
      obs_enable_reg       <= 1'b0;
      obs_share_reg        <= OBS_SHARE_RESET;
      obs_ovr_limit_reg    <= OBS_OVR_LIMIT_RESET;
      obs_settle_reg       <= OBS_SETTLE_RESET;
      obs_cdelay_reg       <= 8'd0;
      solve_mu_reg         <= SOLVE_MU_RESET;
      solve_tikh_reg       <= SOLVE_TIKH_RESET;
      solve_pivot_reg      <= SOLVE_PIVOT_RESET;
      solve_acq_reg        <= SOLVE_ACQ_RESET;
      solve_min_drive_reg  <= SOLVE_MIN_DRIVE_RESET;
      solve_coef_bound_reg <= SOLVE_COEF_BOUND_RESET;
      guard_margin_reg     <= GUARD_MARGIN_RESET;
      guard_floor_reg      <= {GUARD_FLOOR_W{1'b0}};
      guard_pwr_limit_reg  <= 32'hffffffff;
      guard_sat_limit_reg  <= 16'hffff;
      guard_clip_limit_reg <= 16'hffff;
      dma_addr_reg         <= 28'd0;
      dma_len_reg          <= 20'd0;
    end else if (s_wr_en) begin
      case (s_wr_kind)
        `GD_WR_OBS_CTRL: begin
          obs_enable_reg    <= s_wr_value[0];
          obs_share_reg     <= s_wr_value[12:8];
          obs_ovr_limit_reg <= s_wr_value[19:16];
        end
        `GD_WR_OBS_SETTLE:       obs_settle_reg <= s_wr_value[15:0];
        `GD_WR_OBS_CDELAY:       obs_cdelay_reg <= s_wr_value[7:0];
        `GD_WR_SOLVE_CTRL: begin
          solve_mu_reg    <= s_wr_value[1:0];
          solve_tikh_reg  <= s_wr_value[12:8];
          solve_pivot_reg <= s_wr_value[20:16];
          solve_acq_reg   <= s_wr_value[26:24];
        end
        `GD_WR_SOLVE_MIN_DRIVE:  solve_min_drive_reg <= s_wr_value;
        `GD_WR_SOLVE_COEF_BOUND: solve_coef_bound_reg <= s_wr_value;
        `GD_WR_GUARD_MARGIN: begin
          guard_margin_reg <= s_wr_value[7:0];
          guard_floor_reg  <= s_wr_value[12:8];
        end
        `GD_WR_GUARD_PWR_LIMIT:  guard_pwr_limit_reg <= s_wr_value;
        `GD_WR_GUARD_SAT_LIMIT:  guard_sat_limit_reg <= s_wr_value[15:0];
        `GD_WR_GUARD_CLIP_LIMIT: guard_clip_limit_reg <= s_wr_value[15:0];
        `GD_WR_DMA_ADDR:         dma_addr_reg <= s_wr_value[31:4];
        `GD_WR_DMA_LEN:          dma_len_reg <= s_wr_value[23:4];
        default: begin
        end
      endcase
    end
  end

  // command pulses
  always @(posedge clk) begin
    if (!rst_n) begin
      dma_valid_reg <= 1'b0;
      dma_kind_reg  <= {`GD_DMA_KIND_W{1'b0}};
      dma_chain_reg <= 6'd0;
      dma_point_reg <= {`GD_TEMP_POINT_W{1'b0}};
      cmd_valid_reg <= 1'b0;
      cmd_chain_reg <= 6'd0;
      cmd_bits_reg  <= {`GD_CMD_W{1'b0}};
      cmd_point_reg <= {`GD_TEMP_POINT_W{1'b0}};
      save_wait_reg <= 4'd0;
    end else begin
      dma_valid_reg <= s_wr_en && (s_wr_kind == `GD_WR_DMA_CMD);
      cmd_valid_reg <= s_wr_en && (s_wr_kind == `GD_WR_CH_CMD);
      if (s_wr_en && s_wr_kind == `GD_WR_DMA_CMD) begin
        dma_kind_reg  <= s_wr_value[`GD_DMA_KIND_W-1:0];
        dma_chain_reg <= s_wr_value[13:8];
        dma_point_reg <= s_wr_value[16+:`GD_TEMP_POINT_W];
      end
      if (s_wr_en && s_wr_kind == `GD_WR_CH_CMD) begin
        cmd_chain_reg <= s_wr_index;
        cmd_bits_reg  <= s_wr_value[`GD_CMD_W-1:0];
        cmd_point_reg <= s_wr_value[8+:`GD_TEMP_POINT_W];
      end

      if (s_wr_en && s_wr_kind == `GD_WR_CH_CMD && s_wr_value[`GD_CMD_SAVE]) begin
        save_wait_reg <= SAVE_LEAD;
      end else if (save_wait_reg != 4'd0) begin
        save_wait_reg <= save_wait_reg - 4'd1;
      end
    end
  end

  // interrupt status, a new event wins over a clear in the same cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {IRQ_W{1'b0}};
      irq_enable_reg <= {IRQ_W{1'b0}};
      irq_reg        <= 1'b0;
    end else begin
      if (s_wr_en && s_wr_kind == `GD_WR_IRQ_STATUS) begin
        irq_status_reg <= (irq_status_reg & ~s_wr_value[IRQ_W-1:0]) | irq_raw;
      end else begin
        irq_status_reg <= irq_status_reg | irq_raw;
      end
      if (s_wr_en && s_wr_kind == `GD_WR_IRQ_ENABLE) begin
        irq_enable_reg <= s_wr_value[IRQ_W-1:0];
      end
      irq_reg <= |(irq_status_reg & irq_enable_reg);
    end
  end

  // pulse tables
  gd_regs_pulse u_pulse1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_wr_en  (s_wr_en && s_wr_kind == `GD_WR_PULSE1),
      .s_wr_tap (s_wr_index),
      .s_wr_data(s_wr_value[15:0]),
      .s_rd_tap (s_rd_tap),
      .m_rd_data(m_pulse1_rd),
      .m_shadow (m_pulse1_shadow)
  );

  gd_regs_pulse u_pulse2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_wr_en  (s_wr_en && s_wr_kind == `GD_WR_PULSE2),
      .s_wr_tap (s_wr_index),
      .s_wr_data(s_wr_value[15:0]),
      .s_rd_tap (s_rd_tap),
      .m_rd_data(m_pulse2_rd),
      .m_shadow (m_pulse2_shadow)
  );

  // outputs
  assign m_bnd = bnd_reg;
  assign m_commit = commit_reg;
  assign m_commit_pending = pending_reg;
  assign m_commit_apply = commit_apply;
  assign m_pending_next = pending_next;
  assign m_commit_gen = commit_gen_reg;
  assign m_active_gen = active_gen_reg;

  assign m_thr1_shadow = thr1_shadow_reg;
  assign m_thr2_shadow = thr2_shadow_reg;
  assign m_win_shadow = win_shadow_reg;
  assign m_clip_shadow = clip_shadow_reg;

  assign m_cfr_thr1 = thr1_active_reg;
  assign m_cfr_thr2 = thr2_active_reg;
  assign m_cfr_win1 = win_active_reg[1:0];
  assign m_cfr_win2 = win_active_reg[3:2];
  assign m_clip_level = clip_active_reg;

  assign m_temp_base_shadow = temp_base_shadow_reg;
  assign m_temp_step_shadow = temp_step_shadow_reg;
  assign m_temp_hyst_shadow = temp_hyst_shadow_reg;
  assign m_temp_base = temp_base_active_reg;
  assign m_temp_step = temp_step_active_reg;
  assign m_temp_hyst        = (temp_hyst_active_reg == {`GD_TEMP_W{1'b0}}) ?
      {{(`GD_TEMP_W - 1) {1'b0}}, 1'b1} : temp_hyst_active_reg;

  assign m_obs_enable = obs_enable_reg;
  assign m_obs_share = obs_share_reg;
  assign m_obs_ovr_limit = obs_ovr_limit_reg;
  assign m_obs_settle = obs_settle_reg;
  assign m_obs_cdelay = obs_cdelay_reg;
  assign m_solve_mu = solve_mu_reg;
  assign m_solve_tikh = solve_tikh_reg;
  assign m_solve_pivot = solve_pivot_reg;
  assign m_solve_acq = solve_acq_reg;
  assign m_solve_min_drive = solve_min_drive_reg;
  assign m_solve_coef_bound = solve_coef_bound_reg;
  assign m_guard_margin = guard_margin_reg;
  assign m_guard_floor = {{(8 - GUARD_FLOOR_W) {1'b0}}, guard_floor_reg};
  assign m_guard_pwr_limit = guard_pwr_limit_reg;
  assign m_guard_sat_limit = guard_sat_limit_reg;
  assign m_guard_clip_limit = guard_clip_limit_reg;

  assign m_cmd_valid = cmd_valid_reg;
  assign m_cmd_chain = cmd_chain_reg;
  assign m_cmd_bits = cmd_bits_reg;
  assign m_cmd_point = cmd_point_reg;
  assign m_save_wait = save_wait_reg != 4'd0;

  assign m_dma_valid = dma_valid_reg;

  // an image or table load is in transfer from the cycle its write completes, a cycle ahead of
  // its command
  assign m_load_accept = s_wr_en && (s_wr_kind == `GD_WR_DMA_CMD) &&
      (s_wr_value[`GD_DMA_KIND_W-1:0] == `GD_DMA_IMAGE ||
       s_wr_value[`GD_DMA_KIND_W-1:0] == `GD_DMA_TABLE_LOAD);
  assign m_load_chain = s_wr_value[13:8];
  assign m_dma_kind = dma_kind_reg;
  assign m_dma_chain = dma_chain_reg;
  assign m_dma_point = dma_point_reg;
  assign m_dma_addr = {dma_addr_reg, 4'd0};
  assign m_dma_len = {dma_len_reg, 4'd0};

  assign m_irq_status = irq_status_reg;
  assign m_irq_enable = irq_enable_reg;
  assign m_irq_raw = irq_raw;
  assign irq = irq_reg;

endmodule
