`include "gd_defs.vh"

module gd_dma_wr #(
    parameter COUNT_W = 13
) (
    input wire clk,
    input wire rst_n,

    // command
    input  wire                      s_start,
    input  wire [`GD_AXI_ADDR_W-1:4] s_addr,
    input  wire [       COUNT_W-1:0] s_beats,
    output wire                      m_done,
    output wire                      m_error,
    output wire [       COUNT_W-1:0] m_granted,

    // beats to write
    input  wire                      s_beat_valid,
    output wire                      s_beat_ready,
    input  wire [`GD_AXI_DATA_W-1:0] s_beat_data,

    // write channels
    output wire                      m_awvalid,
    input  wire                      m_awready,
    output wire [`GD_AXI_ADDR_W-1:0] m_awaddr,
    output wire [               7:0] m_awlen,
    output wire                      m_wvalid,
    input  wire                      m_wready,
    output wire [`GD_AXI_DATA_W-1:0] m_wdata,
    output wire                      m_wlast,
    input  wire                      m_bvalid,
    output wire                      m_bready,
    input  wire [               1:0] m_bresp
);

  localparam BEAT_ADDR_W = `GD_AXI_ADDR_W - 4;
  localparam MAX_OUTSTANDING = 4;
  localparam OUT_W = 3;
  localparam LEN_W = 4;
  localparam LEN_LEVEL_W = 3;

  localparam [OUT_W-1:0] OUT_LIMIT = MAX_OUTSTANDING;

  reg                    active_reg;
  reg  [BEAT_ADDR_W-1:0] next_beat_reg;
  reg  [    COUNT_W-1:0] left_reg;
  reg  [    COUNT_W-1:0] granted_reg;
  reg  [      OUT_W-1:0] outstanding_reg;
  reg                    error_reg;
  reg                    done_reg;
  reg                    aw_valid_reg;
  reg  [BEAT_ADDR_W-1:0] aw_beat_reg;
  reg  [      LEN_W-1:0] aw_len_reg;
  reg                    w_valid_reg;
  reg                    w_last_reg;
  reg  [      LEN_W-1:0] w_count_reg;
  reg                    b_ready_reg;

  wire [            4:0] burst_beats;

  gd_dma_burst #(
      .COUNT_W(COUNT_W)
  ) u_burst (
      .s_page_beat(next_beat_reg[7:0]),
      .s_remaining(left_reg),
      .m_beats    (burst_beats)
  );

  // write bursts, at most four without a response
  wire aw_free = !aw_valid_reg || m_awready;
  wire aw_issue = active_reg && left_reg != {COUNT_W{1'b0}} && !error_reg &&
      outstanding_reg != OUT_LIMIT && aw_free;
  wire b_take = m_bvalid && b_ready_reg;

  // burst lengths in the order of their addresses
  wire len_ready;
  wire len_valid;
  wire [LEN_W-1:0] len_head;
  wire [LEN_LEVEL_W-1:0] len_level;
  wire w_free = !w_valid_reg || m_wready;
  wire w_load = w_free && len_valid && s_beat_valid;
  wire w_burst_end = w_load && w_count_reg == len_head;

  gd_fifo #(
      .WIDTH  (LEN_W),
      .DEPTH  (MAX_OUTSTANDING),
      .LEVEL_W(LEN_LEVEL_W)
  ) u_len_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(aw_issue),
      .s_ready(len_ready),
      .s_data (burst_beats[LEN_W-1:0] - 1'b1),
      .m_valid(len_valid),
      .m_ready(w_burst_end),
      .m_data (len_head),
      .level  (len_level)
  );

  wire drained = !aw_valid_reg && outstanding_reg == {OUT_W{1'b0}} && !w_valid_reg && !len_valid;
  wire finish = active_reg && drained && (left_reg == {COUNT_W{1'b0}} || error_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg      <= 1'b0;
      next_beat_reg   <= {BEAT_ADDR_W{1'b0}};
      left_reg        <= {COUNT_W{1'b0}};
      granted_reg     <= {COUNT_W{1'b0}};
      outstanding_reg <= {OUT_W{1'b0}};
      error_reg       <= 1'b0;
      done_reg        <= 1'b0;
      aw_valid_reg    <= 1'b0;
      aw_beat_reg     <= {BEAT_ADDR_W{1'b0}};
      aw_len_reg      <= {LEN_W{1'b0}};
      w_valid_reg     <= 1'b0;
      w_last_reg      <= 1'b0;
      w_count_reg     <= {LEN_W{1'b0}};
      b_ready_reg     <= 1'b0;
    end else begin
      b_ready_reg <= 1'b1;
      done_reg    <= finish;

      if (s_start && !active_reg) begin
        active_reg    <= 1'b1;
        next_beat_reg <= s_addr;
        left_reg      <= s_beats;
        granted_reg   <= {COUNT_W{1'b0}};
        error_reg     <= 1'b0;
      end else if (finish) begin
        active_reg <= 1'b0;
      end

      if (aw_issue) begin
        aw_valid_reg  <= 1'b1;
        aw_beat_reg   <= next_beat_reg;
        aw_len_reg    <= burst_beats[LEN_W-1:0] - 1'b1;
        next_beat_reg <= next_beat_reg + {{(BEAT_ADDR_W - 5) {1'b0}}, burst_beats};
        left_reg      <= left_reg - {{(COUNT_W - 5) {1'b0}}, burst_beats};
        granted_reg   <= granted_reg + {{(COUNT_W - 5) {1'b0}}, burst_beats};
      end else if (m_awready) begin
        aw_valid_reg <= 1'b0;
      end

      outstanding_reg <= outstanding_reg + {{(OUT_W - 1) {1'b0}}, aw_issue} -
          {{(OUT_W - 1) {1'b0}}, b_take};

      if (b_take && m_bresp != 2'b00) begin
        error_reg <= 1'b1;
      end

      if (w_load) begin
        w_valid_reg <= 1'b1;
        w_last_reg  <= w_burst_end;
        w_count_reg <= w_burst_end ? {LEN_W{1'b0}} : w_count_reg + 1'b1;
      end else if (m_wready) begin
        w_valid_reg <= 1'b0;
      end
    end
  end

  reg [`GD_AXI_DATA_W-1:0] w_data_reg;

  always @(posedge clk) begin
    if (w_load) begin
      w_data_reg <= s_beat_data;
    end
  end

  // the length queue has room for every burst in flight
  wire unused_len = &{1'b0, len_ready, len_level};

  assign m_done       = done_reg;
  assign m_error      = error_reg;
  assign m_granted    = granted_reg;
  assign s_beat_ready = w_free && len_valid;

  assign m_awvalid    = aw_valid_reg;
  assign m_awaddr     = {aw_beat_reg, 4'd0};
  assign m_awlen      = {{(8 - LEN_W) {1'b0}}, aw_len_reg};
  assign m_wvalid     = w_valid_reg;
  assign m_wdata      = w_data_reg;
  assign m_wlast      = w_last_reg;
  assign m_bready     = b_ready_reg;

endmodule
