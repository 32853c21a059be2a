`include "gd_defs.vh"
`include "regs/gd_regs_map.vh"

module gd_regs_decode #(
    parameter NUM_CHAINS = `GD_NUM_CHAINS,
    parameter NUM_OBS    = `GD_NUM_OBS
) (
    // access in its setup cycle
    input wire                      s_write,
    // byte address bits 1:0 are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`GD_APB_ADDR_W-1:0] s_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [              31:0] s_wdata,
    input wire [               3:0] s_strb,

    // conditions for refusal
    input wire s_pending_next,
    input wire s_dma_inflight,
    input wire s_init_ready,
    input wire [2:0] s_init_level,
    input wire s_init_inflight,
    input wire s_save_blocked,
    input wire [NUM_CHAINS-1:0] s_save_ok,

    // global register values
    input wire [                 `GD_GEN_W-1:0] s_commit_gen,
    input wire [                 `GD_GEN_W-1:0] s_active_gen,
    input wire                                  s_commit_pending,
    input wire [                          15:0] s_thr1_shadow,
    input wire [                          15:0] s_thr2_shadow,
    input wire [                           3:0] s_win_shadow,
    input wire [                          15:0] s_clip_shadow,
    input wire [                `GD_TEMP_W-1:0] s_temp_base_shadow,
    input wire [           `GD_TEMP_STEP_W-1:0] s_temp_step_shadow,
    input wire [                `GD_TEMP_W-1:0] s_temp_hyst_shadow,
    input wire [               `GD_PULSE_W-1:0] s_pulse1_rd,
    input wire [               `GD_PULSE_W-1:0] s_pulse2_rd,
    input wire                                  s_shape_en,
    input wire [`GD_CAR_W*`GD_NUM_CARRIERS-1:0] s_carriers,
    input wire                                  s_pulse_stale,
    input wire [                          31:0] s_cpulse1_rd,
    input wire [                          31:0] s_cpulse2_rd,
    input wire                                  s_obs_enable,
    input wire [                           4:0] s_obs_share,
    input wire [                           3:0] s_obs_ovr_limit,
    input wire [                          15:0] s_obs_settle,
    input wire [                           7:0] s_obs_cdelay,
    input wire [                           1:0] s_solve_mu,
    input wire [                           4:0] s_solve_tikh,
    input wire [                           4:0] s_solve_pivot,
    input wire [                 `GD_ACQ_W-1:0] s_solve_acq,
    input wire [                          31:0] s_solve_min_drive,
    input wire [                          31:0] s_solve_coef_bound,
    input wire [                           7:0] s_guard_margin,
    input wire [                           7:0] s_guard_floor,
    input wire [                          31:0] s_guard_pwr_limit,
    input wire [                          15:0] s_guard_sat_limit,
    input wire [                          15:0] s_guard_clip_limit,
    input wire [                          31:0] s_dma_addr,
    input wire [                          23:0] s_dma_len,
    input wire [                           2:0] s_dma_level,
    input wire                                  s_dma_busy,
    input wire                                  s_dma_error,
    input wire [                           7:0] s_dma_done_count,
    input wire [                 `GD_IRQ_W-1:0] s_irq_status,
    input wire [                 `GD_IRQ_W-1:0] s_irq_enable,
    input wire [                 `GD_IRQ_W-1:0] s_irq_raw,
    input wire [                NUM_CHAINS-1:0] s_fault_vec,

    // decision
    output wire [`GD_CLASS_W-1:0] m_class,
    output wire [           31:0] m_read,
    output wire                   m_mapped,
    output wire [   `GD_WR_W-1:0] m_kind,
    output wire [            5:0] m_index,
    output wire                   m_refuse,
    output wire [           31:0] m_value,
    output wire [            5:0] m_chain,
    output wire [            3:0] m_word,
    output wire                   m_env_word,
    output wire [            5:0] m_tap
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
  localparam [11:0] ADDR_TEMP_GRID = 12'h050;
  localparam [11:0] ADDR_TEMP_HYST = 12'h054;
  localparam [11:0] ADDR_CFR_SHAPE = 12'h058;
  localparam [11:0] ADDR_CAR_FIRST = 12'h0a0;
  localparam [11:0] ADDR_CAR_END = 12'h0e0;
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
  localparam [3:0] PAGE_CPULSE1 = 4'h6;
  localparam [3:0] PAGE_CPULSE2 = 4'h7;

  // words of a carrier block
  localparam [1:0] CAR_WORD_CTRL = 2'd0;
  localparam [1:0] CAR_WORD_FREQ = 2'd1;
  localparam [1:0] CAR_WORD_WEIGHT = 2'd2;

  // address pages
  localparam [3:0] SPACE_GLOBAL = 4'h0;
  localparam [3:0] SPACE_CHAIN = 4'h1;

  localparam [31:0] ID_VALUE = 32'h47440001;
  localparam IRQ_PAD = 32 - `GD_IRQ_W;
  localparam integer CHAINS_INT = NUM_CHAINS;
  localparam integer OBS_INT = NUM_OBS;
  localparam [7:0] NUM_CHAINS_FIELD = CHAINS_INT[7:0];
  localparam [1:0] NUM_OBS_FIELD = OBS_INT[1:0];

  // entries of the dma command queue and of the builder's init queue
  localparam [3:0] DMA_QUEUE_DEPTH = 4'd4;
  localparam [3:0] INIT_QUEUE_DEPTH = 4'd4;

  reg  [   `GD_CLASS_W-1:0] dec_class;
  reg  [              31:0] dec_read;
  reg                       dec_mapped;
  reg                       dec_read_only;
  reg                       dec_shadow;
  reg  [      `GD_WR_W-1:0] dec_kind;
  reg  [               5:0] dec_index;
  reg                       dec_refuse;

  wire [               3:0] space;
  wire [              11:0] offset;
  wire [               5:0] addr_chain;
  wire [               3:0] addr_word;
  wire [               5:0] addr_tap;
  wire                      addr_chain_valid;
  wire [              31:0] byte_mask;
  wire [              31:0] merged;
  wire [              31:0] strobed;
  wire [              63:0] fault_all;
  wire                      dma_queue_full;
  wire                      init_queue_full;
  wire [              63:0] save_ok_all;
  wire [`GD_DMA_KIND_W-1:0] dma_kind;
  wire                      dma_kind_bad;
  wire                      save_refused;
  wire                      car_hit;
  wire [               1:0] car_index;
  wire [               1:0] car_word;
  wire [     `GD_CAR_W-1:0] car_sel;

  genvar chain;

  assign space = s_addr[15:12];
  assign offset = {s_addr[11:2], 2'b00};
  assign addr_chain = s_addr[11:6];
  assign addr_word = s_addr[5:2];
  assign addr_tap = s_addr[7:2];
  assign addr_chain_valid = ({26'd0, addr_chain} < CHAINS_INT);

  assign byte_mask = {{8{s_strb[3]}}, {8{s_strb[2]}}, {8{s_strb[1]}}, {8{s_strb[0]}}};
  assign merged = (dec_read & ~byte_mask) | (s_wdata & byte_mask);
  assign strobed = s_wdata & byte_mask;

  // The queue is counted here rather than taken from the dma's ready, which
  // is low in the first cycle after reset. A command still on its way to the
  // queue counts as an entry.
  assign dma_queue_full = ({1'b0, s_dma_level} + {3'd0, s_dma_inflight}) >= DMA_QUEUE_DEPTH;

  // The builder's init queue is counted the same way, because its ready does not see an init on
  // its way, and an INIT written right behind it would be dropped at a full queue.
  assign init_queue_full = !s_init_ready ||
      ({1'b0, s_init_level} + {3'd0, s_init_inflight}) >= INIT_QUEUE_DEPTH;

  generate
    for (chain = 0; chain < 64; chain = chain + 1) begin : g_fault
      if (chain < NUM_CHAINS) begin : g_live
        assign fault_all[chain]   = s_fault_vec[chain];
        assign save_ok_all[chain] = s_save_ok[chain];
      end else begin : g_none
        assign fault_all[chain]   = 1'b0;
        assign save_ok_all[chain] = 1'b0;
      end
    end
  endgenerate

  // kinds 0, 6 and 7 are refused
  assign dma_kind = strobed[`GD_DMA_KIND_W-1:0];
  assign dma_kind_bad = (dma_kind == {`GD_DMA_KIND_W{1'b0}}) || (dma_kind > `GD_DMA_TABLE_EXPORT);

  assign save_refused = strobed[`GD_CMD_SAVE] && (s_save_blocked || !save_ok_all[addr_chain]);

  // carrier k has its block at 0x0a0 + 0x10 k
  assign car_hit = offset >= ADDR_CAR_FIRST && offset < ADDR_CAR_END;
  assign car_index = {~offset[5], offset[4]};
  assign car_word = offset[3:2];
  assign car_sel = s_carriers[car_index*`GD_CAR_W+:`GD_CAR_W];

  // read mux and write target of every global and chain address
  always @* begin
    dec_class     = `GD_CLASS_NOW;
    dec_read      = 32'd0;
    dec_mapped    = 1'b1;
    dec_read_only = 1'b0;
    dec_shadow    = 1'b0;
    dec_kind      = `GD_WR_NONE;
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
          dec_read = {16'd0, s_commit_gen};
          dec_kind = `GD_WR_COMMIT;
        end
        ADDR_COMMIT_STATUS: begin
          dec_read      = {14'd0, s_pulse_stale, s_commit_pending, s_active_gen};
          dec_read_only = 1'b1;
        end
        ADDR_CFR_THR1: begin
          dec_read   = {16'd0, s_thr1_shadow};
          dec_kind   = `GD_WR_CFR_THR1;
          dec_shadow = 1'b1;
        end
        ADDR_CFR_THR2: begin
          dec_read   = {16'd0, s_thr2_shadow};
          dec_kind   = `GD_WR_CFR_THR2;
          dec_shadow = 1'b1;
        end
        ADDR_CFR_WIN: begin
          dec_read   = {28'd0, s_win_shadow};
          dec_kind   = `GD_WR_CFR_WIN;
          dec_shadow = 1'b1;
        end
        ADDR_CLIP_LEVEL: begin
          dec_read   = {16'd0, s_clip_shadow};
          dec_kind   = `GD_WR_CLIP_LEVEL;
          dec_shadow = 1'b1;
        end
        ADDR_OBS_CTRL: begin
          dec_read = {12'd0, s_obs_ovr_limit, 3'd0, s_obs_share, 7'd0, s_obs_enable};
          dec_kind = `GD_WR_OBS_CTRL;
        end
        ADDR_OBS_SETTLE: begin
          dec_read = {16'd0, s_obs_settle};
          dec_kind = `GD_WR_OBS_SETTLE;
        end
        ADDR_OBS_CDELAY: begin
          dec_read = {24'd0, s_obs_cdelay};
          dec_kind = `GD_WR_OBS_CDELAY;
        end
        ADDR_SOLVE_CTRL: begin
          dec_read = {5'd0, s_solve_acq, 3'd0, s_solve_pivot, 3'd0, s_solve_tikh, 6'd0, s_solve_mu};
          dec_kind = `GD_WR_SOLVE_CTRL;
        end
        ADDR_SOLVE_MIN_DRIVE: begin
          dec_read = s_solve_min_drive;
          dec_kind = `GD_WR_SOLVE_MIN_DRIVE;
        end
        ADDR_SOLVE_COEF_BOUND: begin
          dec_read = s_solve_coef_bound;
          dec_kind = `GD_WR_SOLVE_COEF_BOUND;
        end
        ADDR_GUARD_MARGIN: begin
          dec_read = {16'd0, s_guard_floor, s_guard_margin};
          dec_kind = `GD_WR_GUARD_MARGIN;
        end
        ADDR_GUARD_PWR_LIMIT: begin
          dec_read = s_guard_pwr_limit;
          dec_kind = `GD_WR_GUARD_PWR_LIMIT;
        end
        ADDR_GUARD_SAT_LIMIT: begin
          dec_read = {16'd0, s_guard_sat_limit};
          dec_kind = `GD_WR_GUARD_SAT_LIMIT;
        end
        ADDR_GUARD_CLIP_LIMIT: begin
          dec_read = {16'd0, s_guard_clip_limit};
          dec_kind = `GD_WR_GUARD_CLIP_LIMIT;
        end
        ADDR_TEMP_GRID: begin
          dec_read   = {12'd0, s_temp_step_shadow, 4'd0, s_temp_base_shadow};
          dec_kind   = `GD_WR_TEMP_GRID;
          dec_shadow = 1'b1;
        end
        ADDR_TEMP_HYST: begin
          dec_read   = {20'd0, s_temp_hyst_shadow};
          dec_kind   = `GD_WR_TEMP_HYST;
          dec_shadow = 1'b1;
        end
        ADDR_CFR_SHAPE: begin
          dec_read   = {31'd0, s_shape_en};
          dec_kind   = `GD_WR_CFR_SHAPE;
          dec_shadow = 1'b1;
        end
        ADDR_DMA_ADDR: begin
          dec_read = s_dma_addr;
          dec_kind = `GD_WR_DMA_ADDR;
        end
        ADDR_DMA_LEN: begin
          dec_read = {8'd0, s_dma_len};
          dec_kind = `GD_WR_DMA_LEN;
        end
        ADDR_DMA_CMD: begin
          dec_kind = `GD_WR_DMA_CMD;
        end
        ADDR_DMA_STATUS: begin
          dec_read = {s_dma_done_count, 7'd0, s_dma_error, 7'd0, s_dma_busy, 5'd0, s_dma_level};
          dec_read_only = 1'b1;
        end
        ADDR_IRQ_STATUS: begin
          dec_read = {{IRQ_PAD{1'b0}}, s_irq_status};
          dec_kind = `GD_WR_IRQ_STATUS;
        end
        ADDR_IRQ_ENABLE: begin
          dec_read = {{IRQ_PAD{1'b0}}, s_irq_enable};
          dec_kind = `GD_WR_IRQ_ENABLE;
        end
        ADDR_IRQ_RAW: begin
          dec_read      = {{IRQ_PAD{1'b0}}, s_irq_raw};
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
            dec_read   = {16'd0, s_pulse1_rd};
            dec_kind   = `GD_WR_PULSE1;
            dec_index  = addr_tap;
            dec_shadow = 1'b1;
          end else if (offset[11:8] == PAGE_PULSE2 && addr_tap < `GD_PULSE_STORED) begin
            dec_read   = {16'd0, s_pulse2_rd};
            dec_kind   = `GD_WR_PULSE2;
            dec_index  = addr_tap;
            dec_shadow = 1'b1;
          end else if (offset[11:8] == PAGE_CPULSE1 && addr_tap < `GD_PULSE_STORED) begin
            dec_read      = s_cpulse1_rd;
            dec_read_only = 1'b1;
          end else if (offset[11:8] == PAGE_CPULSE2 && addr_tap < `GD_PULSE_STORED) begin
            dec_read      = s_cpulse2_rd;
            dec_read_only = 1'b1;
          end else if (car_hit) begin
            dec_index  = {4'd0, car_index};
            dec_shadow = 1'b1;
            case (car_word)
              CAR_WORD_CTRL: begin
                dec_read = {27'd0, car_sel[`GD_CAR_PROTO], 3'd0, car_sel[`GD_CAR_ENABLE]};
                dec_kind = `GD_WR_CAR_CTRL;
              end
              CAR_WORD_FREQ: begin
                dec_read = {8'd0, car_sel[`GD_CAR_FREQ+:`GD_CAR_FREQ_W]};
                dec_kind = `GD_WR_CAR_FREQ;
              end
              CAR_WORD_WEIGHT: begin
                dec_read = car_sel[`GD_CAR_WEIGHT+:32];
                dec_kind = `GD_WR_CAR_WEIGHT;
              end
              default: begin
                dec_mapped = 1'b0;
              end
            endcase
          end else begin
            dec_mapped = 1'b0;
          end
        end
      endcase
    end else if (space == SPACE_CHAIN && addr_chain_valid) begin
      dec_index = addr_chain;
      case (addr_word)
        `GD_WORD_CH_CTRL, `GD_WORD_CH_ENV: begin
          dec_class = `GD_CLASS_CHAIN;
        end
        `GD_WORD_CH_CMD: begin
          dec_kind = `GD_WR_CH_CMD;
        end
        `GD_WORD_CH_STATUS, `GD_WORD_CH_ERR, `GD_WORD_CH_POWER: begin
          dec_read_only = 1'b1;
          dec_class     = s_write ? `GD_CLASS_NOW : `GD_CLASS_STAT;
        end
        `GD_WORD_CH_CLIP, `GD_WORD_CH_SAT, `GD_WORD_CH_OVF, `GD_WORD_CH_UPDATES,
            `GD_WORD_CH_OBS: begin
          dec_class = `GD_CLASS_STAT;
        end
        `GD_WORD_CH_TEMP, `GD_WORD_CH_TSTAT: begin
          dec_read_only = 1'b1;
          dec_class     = s_write ? `GD_CLASS_NOW : `GD_CLASS_TEMP;
        end
        `GD_WORD_CH_CANCEL1, `GD_WORD_CH_CANCEL2: begin
          dec_read_only = 1'b1;
          dec_class     = s_write ? `GD_CLASS_NOW : `GD_CLASS_CANCEL;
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
    end else if (s_write) begin
      if (dec_read_only) begin
        dec_refuse = 1'b1;
      end else if ((dec_shadow || dec_kind == `GD_WR_COMMIT) && s_pending_next) begin
        dec_refuse = 1'b1;
      end else begin
        case (dec_kind)
          `GD_WR_CFR_WIN: dec_refuse = (merged[1:0] == 2'd3) || (merged[3:2] == 2'd3);
          `GD_WR_SOLVE_CTRL: dec_refuse = (merged[1:0] == 2'd0);
          `GD_WR_TEMP_GRID: dec_refuse = merged[16+:`GD_TEMP_STEP_W] > `GD_TEMP_STEP_MAX;
          `GD_WR_DMA_CMD: dec_refuse = dma_queue_full || dma_kind_bad;
          `GD_WR_CH_CMD: dec_refuse = (strobed[`GD_CMD_INIT] && init_queue_full) || save_refused;
          default: dec_refuse = 1'b0;
        endcase
      end
    end
  end

  assign m_class    = dec_class;
  assign m_read     = dec_read;
  assign m_mapped   = dec_mapped;
  assign m_kind     = dec_kind;
  assign m_index    = dec_index;
  assign m_refuse   = dec_refuse;
  assign m_value    = (dec_kind == `GD_WR_IRQ_STATUS) ? strobed : merged;
  assign m_chain    = addr_chain;
  assign m_word     = addr_word;
  assign m_env_word = (addr_word == `GD_WORD_CH_ENV);
  assign m_tap      = addr_tap;

endmodule
