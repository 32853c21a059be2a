`include "gd_defs.vh"

module gd_dma_table (
    input wire clk,
    input wire rst_n,

    // command
    input  wire                   s_start,
    input  wire [`GD_CHAIN_W-1:0] s_chain,
    // the write engine has ended the command, beats are no longer taken
    input  wire                   s_stop,
    output wire                   m_busy,

    // point read request to the table
    output wire                        m_tex_valid,
    input  wire                        m_tex_ready,
    output wire [     `GD_CHAIN_W-1:0] m_tex_chain,
    output wire [`GD_TEMP_POINT_W-1:0] m_tex_point,

    // words of the point, one per cycle and never held back
    input wire                       s_tex_valid,
    input wire [`GD_COEF_CPLX_W-1:0] s_tex_coef,
    input wire                       s_tex_last,
    input wire                       s_tex_point_valid,

    // beats to the write engine
    output wire                      m_beat_valid,
    input  wire                      m_beat_ready,
    output wire [`GD_AXI_DATA_W-1:0] m_beat_data
);

  localparam integer POINT_BEATS = `GD_NUM_COEF / 2;
  localparam integer LAST_BEAT_INT = POINT_BEATS - 1;
  localparam integer LAST_POINT_INT = `GD_TEMP_POINTS - 1;
  localparam BEAT_W = 5;
  localparam [BEAT_W-1:0] LAST_BEAT = LAST_BEAT_INT[BEAT_W-1:0];
  localparam [`GD_TEMP_POINT_W-1:0] LAST_POINT = LAST_POINT_INT[`GD_TEMP_POINT_W-1:0];
  localparam TRAILER_PAD = `GD_AXI_DATA_W - `GD_CHAIN_W - `GD_TEMP_POINTS;

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] STATE_IDLE = 3'd0;
  localparam [STATE_W-1:0] STATE_REQUEST = 3'd1;
  localparam [STATE_W-1:0] STATE_FILL = 3'd2;
  localparam [STATE_W-1:0] STATE_READ = 3'd3;
  localparam [STATE_W-1:0] STATE_SEND = 3'd4;
  localparam [STATE_W-1:0] STATE_TRAILER = 3'd5;

  reg  [         STATE_W-1:0] state_reg;
  reg  [     `GD_CHAIN_W-1:0] chain_reg;
  reg  [`GD_TEMP_POINT_W-1:0] point_reg;
  reg  [ `GD_TEMP_POINTS-1:0] valid_reg;
  reg                         stop_reg;
  reg  [          BEAT_W-1:0] fill_beat_reg;
  reg                         fill_high_reg;
  reg  [ `GD_COEF_CPLX_W-1:0] low_reg;
  reg  [          BEAT_W-1:0] send_beat_reg;

  // one point of 20 beats, written from the table and read back for the write engine
  wire                        stage_write = state_reg == STATE_FILL && s_tex_valid && fill_high_reg;
  wire                        stage_read = state_reg == STATE_READ;
  wire [  `GD_AXI_DATA_W-1:0] stage_rdata;

  gd_ram_1rw #(
      .WIDTH (`GD_AXI_DATA_W),
      .DEPTH (POINT_BEATS),
      .ADDR_W(BEAT_W)
  ) u_stage (
      .clk    (clk),
      .s_en   (stage_write || stage_read),
      .s_we   (stage_write),
      .s_addr (stage_write ? fill_beat_reg : send_beat_reg),
      .s_wdata({s_tex_coef, low_reg}),
      .m_rdata(stage_rdata)
  );

  wire beat_take = m_beat_ready && (state_reg == STATE_SEND || state_reg == STATE_TRAILER);
  wire fill_end = state_reg == STATE_FILL && s_tex_valid && s_tex_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= STATE_IDLE;
      chain_reg     <= {`GD_CHAIN_W{1'b0}};
      point_reg     <= {`GD_TEMP_POINT_W{1'b0}};
      valid_reg     <= {`GD_TEMP_POINTS{1'b0}};
      stop_reg      <= 1'b0;
      fill_beat_reg <= {BEAT_W{1'b0}};
      fill_high_reg <= 1'b0;
      low_reg       <= {`GD_COEF_CPLX_W{1'b0}};
      send_beat_reg <= {BEAT_W{1'b0}};
    end else begin
      if (state_reg == STATE_FILL && s_tex_valid) begin
        fill_high_reg <= !fill_high_reg;
        if (fill_high_reg) begin
          fill_beat_reg <= fill_beat_reg + 1'b1;
        end else begin
          low_reg <= s_tex_coef;
        end
      end

      if (s_stop && state_reg != STATE_IDLE) begin
        stop_reg <= 1'b1;
      end

      case (state_reg)
        STATE_IDLE: begin
          if (s_start) begin
            chain_reg <= s_chain;
            point_reg <= {`GD_TEMP_POINT_W{1'b0}};
            valid_reg <= {`GD_TEMP_POINTS{1'b0}};
            stop_reg  <= 1'b0;
            state_reg <= STATE_REQUEST;
          end
        end

        STATE_REQUEST: begin
          fill_beat_reg <= {BEAT_W{1'b0}};
          fill_high_reg <= 1'b0;
          send_beat_reg <= {BEAT_W{1'b0}};
          if (m_tex_ready) begin
            state_reg <= STATE_FILL;
          end
        end

        // A request is never withdrawn, and its words arrive whatever happens, so a stop
        // waits for the last of them.
        STATE_FILL: begin
          if (fill_end) begin
            valid_reg[point_reg] <= s_tex_point_valid;
            state_reg <= (s_stop || stop_reg) ? STATE_IDLE : STATE_READ;
          end
        end

        STATE_READ: begin
          state_reg <= (s_stop || stop_reg) ? STATE_IDLE : STATE_SEND;
        end

        STATE_SEND: begin
          if (s_stop || stop_reg) begin
            state_reg <= STATE_IDLE;
          end else if (beat_take) begin
            if (send_beat_reg != LAST_BEAT) begin
              send_beat_reg <= send_beat_reg + 1'b1;
              state_reg     <= STATE_READ;
            end else if (point_reg != LAST_POINT) begin
              point_reg <= point_reg + 1'b1;
              state_reg <= STATE_REQUEST;
            end else begin
              state_reg <= STATE_TRAILER;
            end
          end
        end

        STATE_TRAILER: begin
          if (s_stop || stop_reg || beat_take) begin
            state_reg <= STATE_IDLE;
          end
        end

        default: state_reg <= STATE_IDLE;
      endcase
    end
  end

  assign m_busy = state_reg != STATE_IDLE;

  assign m_tex_valid = state_reg == STATE_REQUEST;
  assign m_tex_chain = chain_reg;
  assign m_tex_point = point_reg;

  assign m_beat_valid = state_reg == STATE_SEND || state_reg == STATE_TRAILER;
  assign m_beat_data  = (state_reg == STATE_TRAILER) ?
      {{TRAILER_PAD{1'b0}}, chain_reg, valid_reg} : stage_rdata;

endmodule
