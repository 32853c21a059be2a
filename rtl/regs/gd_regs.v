`include "gd_defs.vh"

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
    // byte address bits 1:0 are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`GD_APB_ADDR_W-1:0] s_apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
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
    output wire [              15:0] m_cfr_thr1,
    output wire [              15:0] m_cfr_thr2,
    output wire [               1:0] m_cfr_win1,
    output wire [               1:0] m_cfr_win2,
    output wire [              15:0] m_clip_level,
    output wire [`GD_PULSE_BITS-1:0] m_pulse1,
    output wire [`GD_PULSE_BITS-1:0] m_pulse2,

    // active chain settings
    output wire [  NUM_CHAINS-1:0] m_ch_enable,
    output wire [  NUM_CHAINS-1:0] m_ch_cfr_en,
    output wire [  NUM_CHAINS-1:0] m_ch_dpd_en,
    output wire [  NUM_CHAINS-1:0] m_ch_adapt_en,
    output wire [3*NUM_CHAINS-1:0] m_ch_shift,
    output wire [6*NUM_CHAINS-1:0] m_ch_nbr_a,
    output wire [6*NUM_CHAINS-1:0] m_ch_nbr_b,
    output wire [  NUM_CHAINS-1:0] m_ch_env_changed,

    // plain settings
    output wire        m_obs_enable,
    output wire [ 4:0] m_obs_share,
    output wire [ 3:0] m_obs_ovr_limit,
    output wire [15:0] m_obs_settle,
    output wire [ 7:0] m_obs_cdelay,
    output wire [ 1:0] m_solve_mu,
    output wire [ 4:0] m_solve_tikh,
    output wire [ 4:0] m_solve_pivot,
    output wire        m_solve_full_first,
    output wire [31:0] m_solve_min_drive,
    output wire [31:0] m_solve_coef_bound,
    output wire [ 7:0] m_guard_margin,
    output wire [31:0] m_guard_pwr_limit,
    output wire [15:0] m_guard_sat_limit,
    output wire [15:0] m_guard_clip_limit,

    // chain commands, one per write
    output wire       m_cmd_valid,
    output wire [5:0] m_cmd_chain,
    output wire [3:0] m_cmd_bits,
    input  wire       s_cmd_init_ready,

    // dma command queue
    output wire        m_dma_valid,
    input  wire        m_dma_ready,
    output wire [ 1:0] m_dma_kind,
    output wire [ 5:0] m_dma_chain,
    output wire [31:0] m_dma_addr,
    output wire [23:0] m_dma_len,
    input  wire [ 2:0] s_dma_level,
    input  wire        s_dma_busy,
    input  wire        s_dma_error,
    input  wire [ 7:0] s_dma_done_count,

    // chain status read
    output wire        m_stat_req,
    output wire        m_stat_clear,
    output wire [ 5:0] m_stat_chain,
    output wire [ 3:0] m_stat_word,
    input  wire        s_stat_ack,
    input  wire [31:0] s_stat_data,

    // interrupt, the commit bit of s_irq_event is made here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [           6:0] s_irq_event,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [NUM_CHAINS-1:0] s_fault_vec,
    output wire                  irq
);

  // global offsets
  localparam [11:0] ADDR_ID = 12'h000;
  localparam [11:0] ADDR_CONFIG = 12'h004;
  localparam [11:0] ADDR_COMMIT = 12'h008;
  localparam [11:0] ADDR_COMMIT_STATUS = 12'h00c;
  localparam [11:0] ADDR_CFR_THR1 = 12'h010;
  localparam [11:0] ADDR_CFR_THR2 = 12'h014;
  localparam [11:0] ADDR_CFR_WIN = 12'h018;
  localparam [11:0] ADDR_CLIP_LEVEL = 12'h01c;
  localparam [11:0] ADDR_OBS_CTRL = 12'h020;
  localparam [11:0] ADDR_OBS_SETTLE = 12'h024;
  localparam [11:0] ADDR_OBS_CDELAY = 12'h028;
  localparam [11:0] ADDR_SOLVE_CTRL = 12'h030;
  localparam [11:0] ADDR_SOLVE_MIN_DRIVE = 12'h034;
  localparam [11:0] ADDR_SOLVE_COEF_BOUND = 12'h038;
  localparam [11:0] ADDR_GUARD_MARGIN = 12'h040;
  localparam [11:0] ADDR_GUARD_PWR_LIMIT = 12'h044;
  localparam [11:0] ADDR_GUARD_SAT_LIMIT = 12'h048;
  localparam [11:0] ADDR_GUARD_CLIP_LIMIT = 12'h04c;
  localparam [11:0] ADDR_DMA_ADDR = 12'h060;
  localparam [11:0] ADDR_DMA_LEN = 12'h064;
  localparam [11:0] ADDR_DMA_CMD = 12'h068;
  localparam [11:0] ADDR_DMA_STATUS = 12'h06c;
  localparam [11:0] ADDR_IRQ_STATUS = 12'h070;
  localparam [11:0] ADDR_IRQ_ENABLE = 12'h074;
  localparam [11:0] ADDR_IRQ_RAW = 12'h078;
  localparam [11:0] ADDR_FAULT_LO = 12'h080;
  localparam [11:0] ADDR_FAULT_HI = 12'h084;
  localparam [3:0] PAGE_PULSE1 = 4'h4;
  localparam [3:0] PAGE_PULSE2 = 4'h5;

  // address pages
  localparam [3:0] SPACE_GLOBAL = 4'h0;
  localparam [3:0] SPACE_CHAIN = 4'h1;

  // chain words
  localparam [3:0] WORD_CH_CTRL = 4'd0;
  localparam [3:0] WORD_CH_ENV = 4'd1;
  localparam [3:0] WORD_CH_CMD = 4'd2;
  localparam [3:0] WORD_CH_STATUS = 4'd3;
  localparam [3:0] WORD_CH_ERR = 4'd4;
  localparam [3:0] WORD_CH_CLIP = 4'd5;
  localparam [3:0] WORD_CH_SAT = 4'd6;
  localparam [3:0] WORD_CH_OVF = 4'd7;
  localparam [3:0] WORD_CH_POWER = 4'd8;
  localparam [3:0] WORD_CH_UPDATES = 4'd9;
  localparam [3:0] WORD_CH_OBS = 4'd10;

  // reset values
  localparam [31:0] ID_VALUE = 32'h47440001;
  localparam [15:0] CFR_THR_RESET = 16'h7fff;
  localparam [3:0] CFR_WIN_RESET = 4'h5;
  localparam [15:0] CLIP_LEVEL_RESET = 16'h7fff;
  localparam [4:0] OBS_SHARE_RESET = 5'd16;
  localparam [3:0] OBS_OVR_LIMIT_RESET = 4'd4;
  localparam [15:0] OBS_SETTLE_RESET = 16'd1024;
  localparam [1:0] SOLVE_MU_RESET = 2'd1;
  localparam [4:0] SOLVE_TIKH_RESET = 5'h10;
  localparam [4:0] SOLVE_PIVOT_RESET = 5'd24;
  localparam [31:0] SOLVE_MIN_DRIVE_RESET = 32'h00100000;
  localparam [31:0] SOLVE_COEF_BOUND_RESET = 32'h08000000;
  localparam [7:0] GUARD_MARGIN_RESET = 8'h60;

  // interrupt bits
  localparam IRQ_W = 7;
  localparam IRQ_COMMIT = 4;

  // chain command bits
  localparam CMD_INIT = 0;

  // how an access is answered
  localparam [1:0] CLASS_NOW = 2'd0;
  localparam [1:0] CLASS_CHAIN = 2'd1;
  localparam [1:0] CLASS_STAT = 2'd2;

  // write targets
  localparam [4:0] WR_NONE = 5'd0;
  localparam [4:0] WR_COMMIT = 5'd1;
  localparam [4:0] WR_CFR_THR1 = 5'd2;
  localparam [4:0] WR_CFR_THR2 = 5'd3;
  localparam [4:0] WR_CFR_WIN = 5'd4;
  localparam [4:0] WR_CLIP_LEVEL = 5'd5;
  localparam [4:0] WR_OBS_CTRL = 5'd6;
  localparam [4:0] WR_OBS_SETTLE = 5'd7;
  localparam [4:0] WR_OBS_CDELAY = 5'd8;
  localparam [4:0] WR_SOLVE_CTRL = 5'd9;
  localparam [4:0] WR_SOLVE_MIN_DRIVE = 5'd10;
  localparam [4:0] WR_SOLVE_COEF_BOUND = 5'd11;
  localparam [4:0] WR_GUARD_MARGIN = 5'd12;
  localparam [4:0] WR_GUARD_PWR_LIMIT = 5'd13;
  localparam [4:0] WR_GUARD_SAT_LIMIT = 5'd14;
  localparam [4:0] WR_GUARD_CLIP_LIMIT = 5'd15;
  localparam [4:0] WR_DMA_ADDR = 5'd16;
  localparam [4:0] WR_DMA_LEN = 5'd17;
  localparam [4:0] WR_DMA_CMD = 5'd18;
  localparam [4:0] WR_IRQ_STATUS = 5'd19;
  localparam [4:0] WR_IRQ_ENABLE = 5'd20;
  localparam [4:0] WR_PULSE1 = 5'd21;
  localparam [4:0] WR_PULSE2 = 5'd22;
  localparam [4:0] WR_CH_CTRL = 5'd23;
  localparam [4:0] WR_CH_ENV = 5'd24;
  localparam [4:0] WR_CH_CMD = 5'd25;

  // chain read pipeline, groups of eight chains
  localparam GROUP_SIZE = 8;
  localparam GROUPS = (NUM_CHAINS + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam VIEW_W = 18;
  localparam integer CHAINS_INT = NUM_CHAINS;
  localparam integer OBS_INT = NUM_OBS;
  localparam [7:0] NUM_CHAINS_FIELD = CHAINS_INT[7:0];
  localparam [1:0] NUM_OBS_FIELD = OBS_INT[1:0];
  localparam [7:0] HOLD_START = `GD_COMMIT_HOLD - 1;

  integer index;
  integer slot;
  genvar chain;

  // apb transfer state
  reg                          busy_reg;
  reg                          pready_reg;
  reg                          pslverr_reg;
  reg  [                 31:0] prdata_reg;
  reg  [                  4:0] wr_kind_reg;
  reg  [                  5:0] wr_index_reg;
  reg  [                 31:0] wr_value_reg;

  // chain control access
  reg                          chain_stage1_reg;
  reg                          chain_stage2_reg;
  reg                          chain_write_reg;
  reg                          chain_env_reg;
  reg  [                  5:0] chain_index_reg;
  reg  [                 31:0] chain_wdata_reg;
  reg  [                  3:0] chain_strb_reg;
  reg  [           VIEW_W-1:0] group_reg            [0:GROUPS-1];

  // chain status access
  reg                          stat_wait_reg;
  reg                          stat_read_reg;
  reg                          stat_req_reg;
  reg                          stat_clear_reg;
  reg  [                  5:0] stat_chain_reg;
  reg  [                  3:0] stat_word_reg;

  // commit
  reg                          requested_reg;
  reg                          holding_reg;
  reg                          pending_reg;
  reg  [                  7:0] hold_count_reg;
  reg  [        `GD_GEN_W-1:0] commit_gen_reg;
  reg  [        `GD_GEN_W-1:0] active_gen_reg;
  reg                          bnd_reg;
  reg                          commit_reg;

  // cfr shadow and active
  reg  [                 15:0] thr1_shadow_reg;
  reg  [                 15:0] thr2_shadow_reg;
  reg  [                  3:0] win_shadow_reg;
  reg  [                 15:0] clip_shadow_reg;
  reg  [                 15:0] thr1_active_reg;
  reg  [                 15:0] thr2_active_reg;
  reg  [                  3:0] win_active_reg;
  reg  [                 15:0] clip_active_reg;

  // plain settings
  reg                          obs_enable_reg;
  reg  [                  4:0] obs_share_reg;
  reg  [                  3:0] obs_ovr_limit_reg;
  reg  [                 15:0] obs_settle_reg;
  reg  [                  7:0] obs_cdelay_reg;
  reg  [                  1:0] solve_mu_reg;
  reg  [                  4:0] solve_tikh_reg;
  reg  [                  4:0] solve_pivot_reg;
  reg                          solve_full_first_reg;
  reg  [                 31:0] solve_min_drive_reg;
  reg  [                 31:0] solve_coef_bound_reg;
  reg  [                  7:0] guard_margin_reg;
  reg  [                 31:0] guard_pwr_limit_reg;
  reg  [                 15:0] guard_sat_limit_reg;
  reg  [                 15:0] guard_clip_limit_reg;

  // dma and chain commands
  reg  [                 27:0] dma_addr_reg;
  reg  [                 19:0] dma_len_reg;
  reg                          dma_valid_reg;
  reg  [                  1:0] dma_kind_reg;
  reg  [                  5:0] dma_chain_reg;
  reg                          cmd_valid_reg;
  reg  [                  5:0] cmd_chain_reg;
  reg  [                  3:0] cmd_bits_reg;

  // interrupt
  reg  [            IRQ_W-1:0] irq_status_reg;
  reg  [            IRQ_W-1:0] irq_enable_reg;
  reg                          irq_reg;

  // setup decode
  reg  [                  1:0] dec_class;
  reg  [                 31:0] dec_read;
  reg                          dec_mapped;
  reg                          dec_read_only;
  reg                          dec_shadow;
  reg  [                  4:0] dec_kind;
  reg  [                  5:0] dec_index;
  reg                          dec_refuse;

  // chain control decision
  reg  [           VIEW_W-1:0] chain_view_sel;
  reg  [                 31:0] chain_read;
  reg                          chain_refuse;

  wire                         start;
  wire                         complete;
  wire                         pending_next;
  wire                         commit_apply;
  wire                         hold_last;
  reg  [            IRQ_W-1:0] irq_raw;
  wire [                 31:0] byte_mask;
  wire [                 31:0] merged;
  wire [                 31:0] strobed;
  wire [                  3:0] space;
  wire [                 11:0] offset;
  wire [                  5:0] addr_chain;
  wire [                  3:0] addr_word;
  wire [                  5:0] addr_tap;
  wire                         addr_chain_valid;
  wire [                 15:0] pulse1_rd;
  wire [                 15:0] pulse2_rd;
  wire [                 63:0] fault_all;
  wire [                 31:0] chain_mask;
  wire [                 31:0] chain_merged;
  wire                         env_ok;

  wire [       NUM_CHAINS-1:0] ctrl_wr;
  wire [       NUM_CHAINS-1:0] env_wr;
  wire [VIEW_W*NUM_CHAINS-1:0] chain_view;

  // a transfer is decoded once, in its first cycle
  assign start = s_apb_psel && !busy_reg;
  assign complete = pready_reg;

  assign space = s_apb_paddr[15:12];
  assign offset = {s_apb_paddr[11:2], 2'b00};
  assign addr_chain = s_apb_paddr[11:6];
  assign addr_word = s_apb_paddr[5:2];
  assign addr_tap = s_apb_paddr[7:2];
  assign addr_chain_valid = ({26'd0, addr_chain} < CHAINS_INT);

  assign byte_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };
  assign merged = (dec_read & ~byte_mask) | (s_apb_pwdata & byte_mask);
  assign strobed = s_apb_pwdata & byte_mask;

  // commit timing
  assign commit_apply = slot_strobe && requested_reg;
  assign hold_last = holding_reg && (hold_count_reg == 8'd1);
  assign pending_next = requested_reg || (holding_reg && !hold_last);

  // events of this cycle
  always @* begin
    irq_raw             = s_irq_event;
    irq_raw[IRQ_COMMIT] = hold_last;
  end

  generate
    for (chain = 0; chain < 64; chain = chain + 1) begin : g_fault
      if (chain < NUM_CHAINS) begin : g_live
        assign fault_all[chain] = s_fault_vec[chain];
      end else begin : g_none
        assign fault_all[chain] = 1'b0;
      end
    end
  endgenerate

  // setup decode of every global and chain address
  always @* begin
    dec_class     = CLASS_NOW;
    dec_read      = 32'd0;
    dec_mapped    = 1'b1;
    dec_read_only = 1'b0;
    dec_shadow    = 1'b0;
    dec_kind      = WR_NONE;
    dec_index     = 6'd0;

    if (space == SPACE_GLOBAL) begin
      case (offset)
        ADDR_ID: begin
          dec_read      = ID_VALUE;
          dec_read_only = 1'b1;
        end
        ADDR_CONFIG: begin
          dec_read      = {22'd0, NUM_OBS_FIELD, NUM_CHAINS_FIELD};
          dec_read_only = 1'b1;
        end
        ADDR_COMMIT: begin
          dec_read = {16'd0, commit_gen_reg};
          dec_kind = WR_COMMIT;
        end
        ADDR_COMMIT_STATUS: begin
          dec_read      = {15'd0, pending_reg, active_gen_reg};
          dec_read_only = 1'b1;
        end
        ADDR_CFR_THR1: begin
          dec_read   = {16'd0, thr1_shadow_reg};
          dec_kind   = WR_CFR_THR1;
          dec_shadow = 1'b1;
        end
        ADDR_CFR_THR2: begin
          dec_read   = {16'd0, thr2_shadow_reg};
          dec_kind   = WR_CFR_THR2;
          dec_shadow = 1'b1;
        end
        ADDR_CFR_WIN: begin
          dec_read   = {28'd0, win_shadow_reg};
          dec_kind   = WR_CFR_WIN;
          dec_shadow = 1'b1;
        end
        ADDR_CLIP_LEVEL: begin
          dec_read   = {16'd0, clip_shadow_reg};
          dec_kind   = WR_CLIP_LEVEL;
          dec_shadow = 1'b1;
        end
        ADDR_OBS_CTRL: begin
          dec_read = {12'd0, obs_ovr_limit_reg, 3'd0, obs_share_reg, 7'd0, obs_enable_reg};
          dec_kind = WR_OBS_CTRL;
        end
        ADDR_OBS_SETTLE: begin
          dec_read = {16'd0, obs_settle_reg};
          dec_kind = WR_OBS_SETTLE;
        end
        ADDR_OBS_CDELAY: begin
          dec_read = {24'd0, obs_cdelay_reg};
          dec_kind = WR_OBS_CDELAY;
        end
        ADDR_SOLVE_CTRL: begin
          dec_read = {
            7'd0,
            solve_full_first_reg,
            3'd0,
            solve_pivot_reg,
            3'd0,
            solve_tikh_reg,
            6'd0,
            solve_mu_reg
          };
          dec_kind = WR_SOLVE_CTRL;
        end
        ADDR_SOLVE_MIN_DRIVE: begin
          dec_read = solve_min_drive_reg;
          dec_kind = WR_SOLVE_MIN_DRIVE;
        end
        ADDR_SOLVE_COEF_BOUND: begin
          dec_read = solve_coef_bound_reg;
          dec_kind = WR_SOLVE_COEF_BOUND;
        end
        ADDR_GUARD_MARGIN: begin
          dec_read = {24'd0, guard_margin_reg};
          dec_kind = WR_GUARD_MARGIN;
        end
        ADDR_GUARD_PWR_LIMIT: begin
          dec_read = guard_pwr_limit_reg;
          dec_kind = WR_GUARD_PWR_LIMIT;
        end
        ADDR_GUARD_SAT_LIMIT: begin
          dec_read = {16'd0, guard_sat_limit_reg};
          dec_kind = WR_GUARD_SAT_LIMIT;
        end
        ADDR_GUARD_CLIP_LIMIT: begin
          dec_read = {16'd0, guard_clip_limit_reg};
          dec_kind = WR_GUARD_CLIP_LIMIT;
        end
        ADDR_DMA_ADDR: begin
          dec_read = {dma_addr_reg, 4'd0};
          dec_kind = WR_DMA_ADDR;
        end
        ADDR_DMA_LEN: begin
          dec_read = {8'd0, dma_len_reg, 4'd0};
          dec_kind = WR_DMA_LEN;
        end
        ADDR_DMA_CMD: begin
          dec_kind = WR_DMA_CMD;
        end
        ADDR_DMA_STATUS: begin
          dec_read = {s_dma_done_count, 7'd0, s_dma_error, 7'd0, s_dma_busy, 5'd0, s_dma_level};
          dec_read_only = 1'b1;
        end
        ADDR_IRQ_STATUS: begin
          dec_read = {25'd0, irq_status_reg};
          dec_kind = WR_IRQ_STATUS;
        end
        ADDR_IRQ_ENABLE: begin
          dec_read = {25'd0, irq_enable_reg};
          dec_kind = WR_IRQ_ENABLE;
        end
        ADDR_IRQ_RAW: begin
          dec_read      = {25'd0, irq_raw};
          dec_read_only = 1'b1;
        end
        ADDR_FAULT_LO: begin
          dec_read      = fault_all[31:0];
          dec_read_only = 1'b1;
        end
        ADDR_FAULT_HI: begin
          dec_read      = fault_all[63:32];
          dec_read_only = 1'b1;
        end
        default: begin
          if (offset[11:8] == PAGE_PULSE1 && addr_tap < `GD_PULSE_STORED) begin
            dec_read   = {16'd0, pulse1_rd};
            dec_kind   = WR_PULSE1;
            dec_index  = addr_tap;
            dec_shadow = 1'b1;
          end else if (offset[11:8] == PAGE_PULSE2 && addr_tap < `GD_PULSE_STORED) begin
            dec_read   = {16'd0, pulse2_rd};
            dec_kind   = WR_PULSE2;
            dec_index  = addr_tap;
            dec_shadow = 1'b1;
          end else begin
            dec_mapped = 1'b0;
          end
        end
      endcase
    end else if (space == SPACE_CHAIN && addr_chain_valid) begin
      dec_index = addr_chain;
      case (addr_word)
        WORD_CH_CTRL, WORD_CH_ENV: begin
          dec_class = CLASS_CHAIN;
        end
        WORD_CH_CMD: begin
          dec_kind = WR_CH_CMD;
        end
        WORD_CH_STATUS, WORD_CH_ERR, WORD_CH_POWER: begin
          dec_read_only = 1'b1;
          dec_class     = s_apb_pwrite ? CLASS_NOW : CLASS_STAT;
        end
        WORD_CH_CLIP, WORD_CH_SAT, WORD_CH_OVF, WORD_CH_UPDATES, WORD_CH_OBS: begin
          dec_class = CLASS_STAT;
        end
        default: begin
          dec_mapped = 1'b0;
        end
      endcase
    end else begin
      dec_mapped = 1'b0;
    end
  end

  // refusal of an access answered at once
  always @* begin
    dec_refuse = 1'b0;
    if (!dec_mapped) begin
      dec_refuse = 1'b1;
    end else if (s_apb_pwrite) begin
      if (dec_read_only) begin
        dec_refuse = 1'b1;
      end else if ((dec_shadow || dec_kind == WR_COMMIT) && pending_next) begin
        dec_refuse = 1'b1;
      end else begin
        case (dec_kind)
          WR_CFR_WIN: dec_refuse = (merged[1:0] == 2'd3) || (merged[3:2] == 2'd3);
          WR_SOLVE_CTRL: dec_refuse = (merged[1:0] == 2'd0);
          WR_DMA_CMD: dec_refuse = !m_dma_ready || (strobed[1:0] == 2'd0);
          WR_CH_CMD: dec_refuse = strobed[CMD_INIT] && !s_cmd_init_ready;
          default: dec_refuse = 1'b0;
        endcase
      end
    end
  end

  // chain control view, selected in two steps across the chain array
  always @(posedge clk) begin
    for (slot = 0; slot < GROUPS; slot = slot + 1) begin
      group_reg[slot] <= {VIEW_W{1'b0}};
      for (index = 0; index < GROUP_SIZE; index = index + 1) begin
        if (slot * GROUP_SIZE + index < NUM_CHAINS && chain_index_reg[2:0] == index[2:0]) begin
          group_reg[slot] <= chain_view[(slot*GROUP_SIZE+index)*VIEW_W+:VIEW_W];
        end
      end
    end
  end

  always @* begin
    chain_view_sel = {VIEW_W{1'b0}};
    for (slot = 0; slot < GROUPS; slot = slot + 1) begin
      if (chain_index_reg[5:3] == slot[2:0]) begin
        chain_view_sel = group_reg[slot];
      end
    end
  end

  // view layout {active dpd_en, nbr_b, nbr_a, shift, ctrl}
  always @* begin
    if (chain_env_reg) begin
      chain_read = {
        11'd0, chain_view_sel[16:12], 3'd0, chain_view_sel[11:7], 5'd0, chain_view_sel[6:4]
      };
    end else begin
      chain_read = {28'd0, chain_view_sel[3:0]};
    end
  end

  assign chain_mask = {
    {8{chain_strb_reg[3]}}, {8{chain_strb_reg[2]}}, {8{chain_strb_reg[1]}}, {8{chain_strb_reg[0]}}
  };
  assign chain_merged = (chain_read & ~chain_mask) | (chain_wdata_reg & chain_mask);

  gd_regs_env_check #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_env_check (
      .s_nbr_a(chain_merged[12:8]),
      .s_nbr_b(chain_merged[20:16]),
      .m_ok   (env_ok)
  );

  always @* begin
    chain_refuse = 1'b0;
    if (chain_write_reg) begin
      if (pending_next) begin
        chain_refuse = 1'b1;
      end else if (chain_env_reg) begin
        chain_refuse = chain_view_sel[2] || chain_view_sel[17] || !env_ok;
      end
    end
  end

  // apb transfer
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg         <= 1'b0;
      pready_reg       <= 1'b0;
      pslverr_reg      <= 1'b0;
      prdata_reg       <= 32'd0;
      wr_kind_reg      <= WR_NONE;
      wr_index_reg     <= 6'd0;
      wr_value_reg     <= 32'd0;
      chain_stage1_reg <= 1'b0;
      chain_stage2_reg <= 1'b0;
      chain_write_reg  <= 1'b0;
      chain_env_reg    <= 1'b0;
      chain_index_reg  <= 6'd0;
      chain_wdata_reg  <= 32'd0;
      chain_strb_reg   <= 4'd0;
      stat_wait_reg    <= 1'b0;
      stat_read_reg    <= 1'b0;
      stat_req_reg     <= 1'b0;
      stat_clear_reg   <= 1'b0;
      stat_chain_reg   <= 6'd0;
      stat_word_reg    <= 4'd0;
    end else begin
      pready_reg       <= 1'b0;
      pslverr_reg      <= 1'b0;
      stat_req_reg     <= 1'b0;
      stat_clear_reg   <= 1'b0;
      chain_stage2_reg <= chain_stage1_reg;
      chain_stage1_reg <= 1'b0;

      if (complete) begin
        busy_reg    <= 1'b0;
        wr_kind_reg <= WR_NONE;
      end

      if (start) begin
        busy_reg     <= 1'b1;
        wr_index_reg <= dec_index;
        case (dec_class)
          CLASS_CHAIN: begin
            chain_stage1_reg <= 1'b1;
            chain_write_reg  <= s_apb_pwrite;
            chain_env_reg    <= (addr_word == WORD_CH_ENV);
            chain_index_reg  <= addr_chain;
            chain_wdata_reg  <= s_apb_pwdata;
            chain_strb_reg   <= s_apb_pstrb;
          end
          CLASS_STAT: begin
            stat_wait_reg  <= 1'b1;
            stat_read_reg  <= !s_apb_pwrite;
            stat_req_reg   <= !s_apb_pwrite;
            stat_clear_reg <= s_apb_pwrite;
            stat_chain_reg <= addr_chain;
            stat_word_reg  <= addr_word;
          end
          default: begin
            pready_reg   <= 1'b1;
            pslverr_reg  <= dec_refuse;
            prdata_reg   <= (s_apb_pwrite || !dec_mapped) ? 32'd0 : dec_read;
            wr_kind_reg  <= (s_apb_pwrite && !dec_refuse) ? dec_kind : WR_NONE;
            wr_value_reg <= (dec_kind == WR_IRQ_STATUS) ? strobed : merged;
          end
        endcase
      end

      if (chain_stage2_reg) begin
        pready_reg   <= 1'b1;
        pslverr_reg  <= chain_refuse;
        prdata_reg   <= chain_write_reg ? 32'd0 : chain_read;
        wr_value_reg <= chain_merged;
        if (chain_write_reg && !chain_refuse) begin
          wr_kind_reg <= chain_env_reg ? WR_CH_ENV : WR_CH_CTRL;
        end
      end

      if (stat_wait_reg && s_stat_ack) begin
        stat_wait_reg <= 1'b0;
        pready_reg    <= 1'b1;
        prdata_reg    <= stat_read_reg ? s_stat_data : 32'd0;
      end
    end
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

      if (complete && wr_kind_reg == WR_COMMIT) begin
        requested_reg  <= 1'b1;
        pending_reg    <= 1'b1;
        commit_gen_reg <= wr_value_reg[`GD_GEN_W-1:0];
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
      if (complete) begin
        case (wr_kind_reg)
          WR_CFR_THR1: thr1_shadow_reg <= wr_value_reg[15:0];
          WR_CFR_THR2: thr2_shadow_reg <= wr_value_reg[15:0];
          WR_CFR_WIN: win_shadow_reg <= wr_value_reg[3:0];
          WR_CLIP_LEVEL: clip_shadow_reg <= wr_value_reg[15:0];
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
      solve_full_first_reg <= 1'b1;
      solve_min_drive_reg  <= SOLVE_MIN_DRIVE_RESET;
      solve_coef_bound_reg <= SOLVE_COEF_BOUND_RESET;
      guard_margin_reg     <= GUARD_MARGIN_RESET;
      guard_pwr_limit_reg  <= 32'hffffffff;
      guard_sat_limit_reg  <= 16'hffff;
      guard_clip_limit_reg <= 16'hffff;
      dma_addr_reg         <= 28'd0;
      dma_len_reg          <= 20'd0;
    end else if (complete) begin
      case (wr_kind_reg)
        WR_OBS_CTRL: begin
          obs_enable_reg    <= wr_value_reg[0];
          obs_share_reg     <= wr_value_reg[12:8];
          obs_ovr_limit_reg <= wr_value_reg[19:16];
        end
        WR_OBS_SETTLE:       obs_settle_reg <= wr_value_reg[15:0];
        WR_OBS_CDELAY:       obs_cdelay_reg <= wr_value_reg[7:0];
        WR_SOLVE_CTRL: begin
          solve_mu_reg         <= wr_value_reg[1:0];
          solve_tikh_reg       <= wr_value_reg[12:8];
          solve_pivot_reg      <= wr_value_reg[20:16];
          solve_full_first_reg <= wr_value_reg[24];
        end
        WR_SOLVE_MIN_DRIVE:  solve_min_drive_reg <= wr_value_reg;
        WR_SOLVE_COEF_BOUND: solve_coef_bound_reg <= wr_value_reg;
        WR_GUARD_MARGIN:     guard_margin_reg <= wr_value_reg[7:0];
        WR_GUARD_PWR_LIMIT:  guard_pwr_limit_reg <= wr_value_reg;
        WR_GUARD_SAT_LIMIT:  guard_sat_limit_reg <= wr_value_reg[15:0];
        WR_GUARD_CLIP_LIMIT: guard_clip_limit_reg <= wr_value_reg[15:0];
        WR_DMA_ADDR:         dma_addr_reg <= wr_value_reg[31:4];
        WR_DMA_LEN:          dma_len_reg <= wr_value_reg[23:4];
        default: begin
        end
      endcase
    end
  end

  // command pulses
  always @(posedge clk) begin
    if (!rst_n) begin
      dma_valid_reg <= 1'b0;
      dma_kind_reg  <= 2'd0;
      dma_chain_reg <= 6'd0;
      cmd_valid_reg <= 1'b0;
      cmd_chain_reg <= 6'd0;
      cmd_bits_reg  <= 4'd0;
    end else begin
      dma_valid_reg <= complete && (wr_kind_reg == WR_DMA_CMD);
      cmd_valid_reg <= complete && (wr_kind_reg == WR_CH_CMD);
      if (complete && wr_kind_reg == WR_DMA_CMD) begin
        dma_kind_reg  <= wr_value_reg[1:0];
        dma_chain_reg <= wr_value_reg[13:8];
      end
      if (complete && wr_kind_reg == WR_CH_CMD) begin
        cmd_chain_reg <= wr_index_reg;
        cmd_bits_reg  <= wr_value_reg[3:0];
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
      if (complete && wr_kind_reg == WR_IRQ_STATUS) begin
        irq_status_reg <= (irq_status_reg & ~wr_value_reg[IRQ_W-1:0]) | irq_raw;
      end else begin
        irq_status_reg <= irq_status_reg | irq_raw;
      end
      if (complete && wr_kind_reg == WR_IRQ_ENABLE) begin
        irq_enable_reg <= wr_value_reg[IRQ_W-1:0];
      end
      irq_reg <= |(irq_status_reg & irq_enable_reg);
    end
  end

  // pulse tables
  gd_regs_pulse u_pulse1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_wr_en  (complete && wr_kind_reg == WR_PULSE1),
      .s_wr_tap (wr_index_reg),
      .s_wr_data(wr_value_reg[15:0]),
      .s_rd_tap (addr_tap),
      .m_rd_data(pulse1_rd),
      .s_load   (commit_apply),
      .m_active (m_pulse1)
  );

  gd_regs_pulse u_pulse2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_wr_en  (complete && wr_kind_reg == WR_PULSE2),
      .s_wr_tap (wr_index_reg),
      .s_wr_data(wr_value_reg[15:0]),
      .s_rd_tap (addr_tap),
      .m_rd_data(pulse2_rd),
      .s_load   (commit_apply),
      .m_active (m_pulse2)
  );

  // chain blocks
  generate
    for (chain = 0; chain < NUM_CHAINS; chain = chain + 1) begin : g_chain
      wire [              3:0] ctrl_shadow;
      wire [  `GD_SHIFT_W-1:0] shift_shadow;
      wire [`GD_NBR_OFS_W-1:0] nbr_a_shadow;
      wire [`GD_NBR_OFS_W-1:0] nbr_b_shadow;

      assign ctrl_wr[chain] = complete && (wr_kind_reg == WR_CH_CTRL) && (wr_index_reg == chain);
      assign env_wr[chain]  = complete && (wr_kind_reg == WR_CH_ENV) && (wr_index_reg == chain);

      gd_regs_chain #(
          .NUM_CHAINS(NUM_CHAINS),
          .CHAIN     (chain)
      ) u_chain (
          .clk           (clk),
          .rst_n         (rst_n),
          .s_ctrl_wr     (ctrl_wr[chain]),
          .s_ctrl_data   (wr_value_reg[3:0]),
          .s_env_wr      (env_wr[chain]),
          .s_shift_data  (wr_value_reg[2:0]),
          .s_nbr_a_data  (wr_value_reg[12:8]),
          .s_nbr_b_data  (wr_value_reg[20:16]),
          .s_load        (commit_apply),
          .m_ctrl_shadow (ctrl_shadow),
          .m_shift_shadow(shift_shadow),
          .m_nbr_a_shadow(nbr_a_shadow),
          .m_nbr_b_shadow(nbr_b_shadow),
          .m_enable      (m_ch_enable[chain]),
          .m_cfr_en      (m_ch_cfr_en[chain]),
          .m_dpd_en      (m_ch_dpd_en[chain]),
          .m_adapt_en    (m_ch_adapt_en[chain]),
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

  // outputs
  assign s_apb_prdata       = prdata_reg;
  assign s_apb_pready       = pready_reg;
  assign s_apb_pslverr      = pslverr_reg;

  assign m_bnd              = bnd_reg;
  assign m_commit           = commit_reg;
  assign m_commit_pending   = pending_reg;

  assign m_cfr_thr1         = thr1_active_reg;
  assign m_cfr_thr2         = thr2_active_reg;
  assign m_cfr_win1         = win_active_reg[1:0];
  assign m_cfr_win2         = win_active_reg[3:2];
  assign m_clip_level       = clip_active_reg;

  assign m_obs_enable       = obs_enable_reg;
  assign m_obs_share        = obs_share_reg;
  assign m_obs_ovr_limit    = obs_ovr_limit_reg;
  assign m_obs_settle       = obs_settle_reg;
  assign m_obs_cdelay       = obs_cdelay_reg;
  assign m_solve_mu         = solve_mu_reg;
  assign m_solve_tikh       = solve_tikh_reg;
  assign m_solve_pivot      = solve_pivot_reg;
  assign m_solve_full_first = solve_full_first_reg;
  assign m_solve_min_drive  = solve_min_drive_reg;
  assign m_solve_coef_bound = solve_coef_bound_reg;
  assign m_guard_margin     = guard_margin_reg;
  assign m_guard_pwr_limit  = guard_pwr_limit_reg;
  assign m_guard_sat_limit  = guard_sat_limit_reg;
  assign m_guard_clip_limit = guard_clip_limit_reg;

  assign m_cmd_valid        = cmd_valid_reg;
  assign m_cmd_chain        = cmd_chain_reg;
  assign m_cmd_bits         = cmd_bits_reg;

  assign m_dma_valid        = dma_valid_reg;
  assign m_dma_kind         = dma_kind_reg;
  assign m_dma_chain        = dma_chain_reg;
  assign m_dma_addr         = {dma_addr_reg, 4'd0};
  assign m_dma_len          = {dma_len_reg, 4'd0};

  assign m_stat_req         = stat_req_reg;
  assign m_stat_clear       = stat_clear_reg;
  assign m_stat_chain       = stat_chain_reg;
  assign m_stat_word        = stat_word_reg;

  assign irq                = irq_reg;

endmodule
