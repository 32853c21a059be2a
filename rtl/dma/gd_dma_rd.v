`include "gd_defs.vh"

module gd_dma_rd (
    input wire clk,
    input wire rst_n,

    // command
    input  wire                      s_start,
    input  wire [`GD_AXI_ADDR_W-1:4] s_addr,
    input  wire [   `GD_CHAIN_W-1:0] s_chain,
    output wire                      m_done,
    output wire                      m_error,

    // image to the builder
    output wire                       m_img_valid,
    input  wire                       m_img_ready,
    output wire [    `GD_CHAIN_W-1:0] m_img_chain,
    output wire [`GD_COEF_CPLX_W-1:0] m_img_coef,
    output wire                       m_img_last,

    // read address and data channels
    output wire                      m_arvalid,
    input  wire                      m_arready,
    output wire [`GD_AXI_ADDR_W-1:0] m_araddr,
    output wire [               7:0] m_arlen,
    input  wire                      m_rvalid,
    output wire                      m_rready,
    input  wire [`GD_AXI_DATA_W-1:0] m_rdata,
    input  wire [               1:0] m_rresp,
    input  wire                      m_rlast
);

  localparam IMAGE_BEATS = 20;
  localparam BEAT_W = 5;
  localparam BEAT_ADDR_W = `GD_AXI_ADDR_W - 4;
  localparam MAX_OUTSTANDING = 4;
  localparam OUT_W = 3;

  localparam [BEAT_W-1:0] LAST_BEAT = IMAGE_BEATS - 1;
  localparam [OUT_W-1:0] OUT_LIMIT = MAX_OUTSTANDING;

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] STATE_IDLE = 3'd0;
  localparam [STATE_W-1:0] STATE_FETCH = 3'd1;
  localparam [STATE_W-1:0] STATE_READ = 3'd2;
  localparam [STATE_W-1:0] STATE_LOAD = 3'd3;
  localparam [STATE_W-1:0] STATE_SEND_LOW = 3'd4;
  localparam [STATE_W-1:0] STATE_SEND_HIGH = 3'd5;
  localparam [STATE_W-1:0] STATE_DONE = 3'd6;

  reg  [       STATE_W-1:0] state_reg;
  reg  [   BEAT_ADDR_W-1:0] next_beat_reg;
  reg  [        BEAT_W-1:0] left_reg;
  reg  [         OUT_W-1:0] outstanding_reg;
  reg  [        BEAT_W-1:0] received_reg;
  reg                       error_reg;
  reg  [   `GD_CHAIN_W-1:0] chain_reg;
  reg                       ar_valid_reg;
  reg  [   BEAT_ADDR_W-1:0] ar_beat_reg;
  reg  [               7:0] ar_len_reg;
  reg                       r_ready_reg;
  reg  [        BEAT_W-1:0] send_beat_reg;
  reg  [`GD_AXI_DATA_W-1:0] beat_reg;
  reg                       done_reg;

  wire [               4:0] burst_beats;

  gd_dma_burst #(
      .COUNT_W(BEAT_W)
  ) u_burst (
      .s_page_beat(next_beat_reg[7:0]),
      .s_remaining(left_reg),
      .m_beats    (burst_beats)
  );

  // read bursts, at most four in flight
  wire ar_free = !ar_valid_reg || m_arready;
  wire ar_issue = state_reg == STATE_FETCH && left_reg != {BEAT_W{1'b0}} && !error_reg &&
      outstanding_reg != OUT_LIMIT && ar_free;
  wire r_take = m_rvalid && r_ready_reg;
  wire burst_end = r_take && m_rlast;
  wire fetch_over = state_reg == STATE_FETCH && !ar_valid_reg && outstanding_reg == {OUT_W{1'b0}} &&
      (left_reg == {BEAT_W{1'b0}} || error_reg);

  // Staging buffer, written by the read data and read back for the builder. The next beat is
  // read while the low word of a beat is offered, so the words leave one per cycle. A stalled
  // low word reads the same beat again, and the read data holds while the high word waits.
  wire send_more = send_beat_reg != LAST_BEAT;
  wire stage_write = r_take && received_reg != IMAGE_BEATS[BEAT_W-1:0];
  wire stage_read = state_reg == STATE_READ || (state_reg == STATE_SEND_LOW && send_more);
  wire [BEAT_W-1:0] stage_read_beat = (state_reg == STATE_READ) ? send_beat_reg :
      send_beat_reg + 1'b1;
  wire [`GD_AXI_DATA_W-1:0] stage_rdata;

  gd_ram_1rw #(
      .WIDTH (`GD_AXI_DATA_W),
      .DEPTH (IMAGE_BEATS),
      .ADDR_W(BEAT_W)
  ) u_stage (
      .clk    (clk),
      .s_en   (stage_write || stage_read),
      .s_we   (stage_write),
      .s_addr (stage_write ? received_reg : stage_read_beat),
      .s_wdata(m_rdata),
      .m_rdata(stage_rdata)
  );

  wire send_take = m_img_ready && (state_reg == STATE_SEND_LOW || state_reg == STATE_SEND_HIGH);
  wire send_final = send_take && state_reg == STATE_SEND_HIGH && send_beat_reg == LAST_BEAT;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= STATE_IDLE;
      next_beat_reg   <= {BEAT_ADDR_W{1'b0}};
      left_reg        <= {BEAT_W{1'b0}};
      outstanding_reg <= {OUT_W{1'b0}};
      received_reg    <= {BEAT_W{1'b0}};
      error_reg       <= 1'b0;
      chain_reg       <= {`GD_CHAIN_W{1'b0}};
      ar_valid_reg    <= 1'b0;
      ar_beat_reg     <= {BEAT_ADDR_W{1'b0}};
      ar_len_reg      <= 8'd0;
      r_ready_reg     <= 1'b0;
      send_beat_reg   <= {BEAT_W{1'b0}};
      done_reg        <= 1'b0;
    end else begin
      r_ready_reg <= 1'b1;
      done_reg    <= 1'b0;

      if (ar_issue) begin
        ar_valid_reg  <= 1'b1;
        ar_beat_reg   <= next_beat_reg;
        ar_len_reg    <= {3'd0, burst_beats - 1'b1};
        next_beat_reg <= next_beat_reg + {{(BEAT_ADDR_W - 5) {1'b0}}, burst_beats};
        left_reg      <= left_reg - burst_beats;
      end else if (m_arready) begin
        ar_valid_reg <= 1'b0;
      end

      outstanding_reg <= outstanding_reg + {{(OUT_W - 1) {1'b0}}, ar_issue} -
          {{(OUT_W - 1) {1'b0}}, burst_end};

      if (stage_write) begin
        received_reg <= received_reg + 1'b1;
      end
      if (r_take && m_rresp != 2'b00) begin
        error_reg <= 1'b1;
      end

      case (state_reg)
        STATE_IDLE: begin
          if (s_start) begin
            next_beat_reg <= s_addr;
            left_reg      <= IMAGE_BEATS[BEAT_W-1:0];
            received_reg  <= {BEAT_W{1'b0}};
            error_reg     <= 1'b0;
            chain_reg     <= s_chain;
            state_reg     <= STATE_FETCH;
          end
        end
        STATE_FETCH: begin
          send_beat_reg <= {BEAT_W{1'b0}};
          if (fetch_over) begin
            state_reg <= error_reg ? STATE_DONE : STATE_READ;
          end
        end
        STATE_READ: begin
          state_reg <= STATE_LOAD;
        end
        STATE_LOAD: begin
          state_reg <= STATE_SEND_LOW;
        end
        STATE_SEND_LOW: begin
          if (send_take) begin
            state_reg <= STATE_SEND_HIGH;
          end
        end
        STATE_SEND_HIGH: begin
          if (send_final) begin
            state_reg <= STATE_DONE;
          end else if (send_take) begin
            send_beat_reg <= send_beat_reg + 1'b1;
            state_reg     <= STATE_SEND_LOW;
          end
        end
        default: begin
          done_reg  <= 1'b1;
          state_reg <= STATE_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (state_reg == STATE_LOAD || (send_take && state_reg == STATE_SEND_HIGH)) begin
      beat_reg <= stage_rdata;
    end
  end

  assign m_done = done_reg;
  assign m_error = error_reg;

  assign m_img_valid = state_reg == STATE_SEND_LOW || state_reg == STATE_SEND_HIGH;
  assign m_img_chain = chain_reg;
  assign m_img_coef  = (state_reg == STATE_SEND_HIGH) ? beat_reg[`GD_AXI_DATA_W-1:`GD_COEF_CPLX_W] :
      beat_reg[`GD_COEF_CPLX_W-1:0];
  assign m_img_last = state_reg == STATE_SEND_HIGH && send_beat_reg == LAST_BEAT;

  assign m_arvalid = ar_valid_reg;
  assign m_araddr = {ar_beat_reg, 4'd0};
  assign m_arlen = ar_len_reg;
  assign m_rready = r_ready_reg;

endmodule
