`include "gd_defs.vh"

module gd_dma_exp #(
    parameter NUM_OBS = `GD_NUM_OBS,
    parameter COUNT_W = 13,
    parameter RD_LAT  = 1
) (
    input wire clk,
    input wire rst_n,

    // command
    input wire               s_start,
    input wire               s_metrics,
    input wire [        0:0] s_input,
    input wire [COUNT_W-1:0] s_beats,
    input wire [COUNT_W-1:0] s_granted,

    // capture read port
    output wire                          m_exp_rd_en,
    output wire [      `GD_CAP_ADDR_W:0] m_exp_addr,
    input  wire [4*`GD_IQ_W*NUM_OBS-1:0] s_exp_data,

    // metrics port
    output wire                      m_met_req,
    output wire [   `GD_CHAIN_W-1:0] m_met_chain,
    input  wire                      s_met_ack,
    input  wire [`GD_AXI_DATA_W-1:0] s_met_data,

    // beats to the write engine
    output wire                      m_beat_valid,
    input  wire                      m_beat_ready,
    output wire [`GD_AXI_DATA_W-1:0] m_beat_data
);

  localparam WORD_W = 4 * `GD_IQ_W;
  localparam ADDR_W = `GD_CAP_ADDR_W + 2;
  localparam FIFO_DEPTH = 4;
  localparam LEVEL_W = 3;
  localparam SLOT_W = 2;
  localparam CLIP_SLOT_W = 7;
  localparam CLIPS = 1 << CLIP_SLOT_W;

  localparam [LEVEL_W-1:0] CREDIT = FIFO_DEPTH;

  // export passes, the top two bits of the read counter
  localparam PASS_W = 2;
  localparam [PASS_W-1:0] PASS_REF = 2'd0;
  localparam [PASS_W-1:0] PASS_OBS = 2'd1;
  localparam [PASS_W-1:0] PASS_CLIP = 2'd2;
  localparam [PASS_W-1:0] PASS_TRAILER = 2'd3;

  // fields of an observation read, see gd_cap
  localparam CLIP_BIT = `GD_IQ_W;
  localparam METADATA_LSB = 64;

  reg active_reg;
  reg metrics_reg;
  reg [0:0] input_reg;
  reg [COUNT_W-1:0] total_reg;
  reg [COUNT_W-1:0] reserved_reg;
  reg [ADDR_W-1:0] addr_reg;
  reg [LEVEL_W-1:0] inflight_reg;
  reg met_wait_reg;
  reg met_req_reg;
  reg [`GD_CHAIN_W-1:0] met_chain_reg;
  reg [`GD_CHAIN_W-1:0] met_req_chain_reg;

  wire [LEVEL_W-1:0] fifo_level;
  wire fifo_ready;
  wire fifo_push;
  wire [WORD_W-1:0] fifo_data;

  // a beat is reserved when its first read goes out
  wire [PASS_W-1:0] pass = addr_reg[ADDR_W-1-:PASS_W];
  wire [CLIP_SLOT_W-1:0] slot = addr_reg[CLIP_SLOT_W-1:0];
  wire obs_first = slot[SLOT_W-1:0] == {SLOT_W{1'b0}};
  wire obs_last = slot[SLOT_W-1:0] == {SLOT_W{1'b1}};
  wire clip_first = slot == {CLIP_SLOT_W{1'b0}};
  wire clip_last = slot == {CLIP_SLOT_W{1'b1}};
  wire beat_first = (pass == PASS_OBS) ? obs_first : (pass == PASS_CLIP) ? clip_first : 1'b1;
  wire beat_last = (pass == PASS_OBS) ? obs_last : (pass == PASS_CLIP) ? clip_last : 1'b1;

  wire room = fifo_level + inflight_reg < CREDIT;
  wire beat_open = reserved_reg != total_reg && reserved_reg != s_granted;
  wire cap_read = active_reg && !metrics_reg && (!beat_first || (beat_open && room));
  wire cap_reserve = cap_read && beat_first;
  wire met_issue = active_reg && metrics_reg && !met_wait_reg && beat_open && room;
  wire reserve = cap_reserve || met_issue;

  // the clip pass reads the observation region again, and the trailer reads its first word
  wire in_obs = pass != PASS_REF;

  // read tags follow the capture read latency
  localparam TAG_W = 2 + PASS_W + SLOT_W;

  wire [ TAG_W-1:0] tag_out;
  wire              cap_land = tag_out[TAG_W-1];
  wire              cap_beat_end = cap_land && tag_out[TAG_W-2];
  wire [PASS_W-1:0] pass_out = tag_out[SLOT_W+:PASS_W];
  wire [SLOT_W-1:0] slot_out = tag_out[SLOT_W-1:0];

  gd_delay #(
      .WIDTH(TAG_W),
      .DELAY(RD_LAT),
      .RESET(1)
  ) u_tag_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({cap_read, beat_last, pass, slot[SLOT_W-1:0]}),
      .q    (tag_out)
  );

  // chosen input
  reg     [WORD_W-1:0] cap_word;
  integer              input_index;

  always @(*) begin
    cap_word = s_exp_data[WORD_W-1:0];
    for (input_index = 0; input_index < NUM_OBS; input_index = input_index + 1) begin
      if (input_reg == input_index[0:0]) begin
        cap_word = s_exp_data[input_index*WORD_W+:WORD_W];
      end
    end
  end

  // observation samples pack four to a beat, the first in the low word
  reg [3*`GD_IQ_W-1:0] pack_reg;

  always @(posedge clk) begin
    if (cap_land && pass_out == PASS_OBS && !cap_beat_end) begin
      pack_reg[slot_out*`GD_IQ_W+:`GD_IQ_W] <= cap_word[`GD_IQ_W-1:0];
    end
  end

  // clip hits shift in from the top, so the first of a beat ends in bit 0
  reg [CLIPS-2:0] clip_pack_reg;

  always @(posedge clk) begin
    if (cap_land && pass_out == PASS_CLIP && !cap_beat_end) begin
      clip_pack_reg <= {cap_word[CLIP_BIT], clip_pack_reg[CLIPS-2:1]};
    end
  end

  wire [WORD_W-1:0] obs_word = {cap_word[`GD_IQ_W-1:0], pack_reg};
  wire [WORD_W-1:0] clip_word = {cap_word[CLIP_BIT], clip_pack_reg};
  wire [WORD_W-1:0] trailer_word = {
    {(WORD_W - METADATA_LSB) {1'b0}}, cap_word[WORD_W-1:METADATA_LSB]
  };

  reg [WORD_W-1:0] beat_word;

  always @(*) begin
    case (pass_out)
      PASS_REF: beat_word = cap_word;
      PASS_OBS: beat_word = obs_word;
      PASS_CLIP: beat_word = clip_word;
      PASS_TRAILER: beat_word = trailer_word;
    endcase
  end

  assign fifo_push = cap_beat_end || (met_wait_reg && s_met_ack);
  assign fifo_data = !cap_beat_end ? s_met_data : beat_word;

  gd_fifo #(
      .WIDTH  (WORD_W),
      .DEPTH  (FIFO_DEPTH),
      .LEVEL_W(LEVEL_W)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fifo_push),
      .s_ready(fifo_ready),
      .s_data (fifo_data),
      .m_valid(m_beat_valid),
      .m_ready(m_beat_ready),
      .m_data (m_beat_data),
      .level  (fifo_level)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg        <= 1'b0;
      metrics_reg       <= 1'b0;
      input_reg         <= 1'b0;
      total_reg         <= {COUNT_W{1'b0}};
      reserved_reg      <= {COUNT_W{1'b0}};
      addr_reg          <= {ADDR_W{1'b0}};
      inflight_reg      <= {LEVEL_W{1'b0}};
      met_wait_reg      <= 1'b0;
      met_req_reg       <= 1'b0;
      met_chain_reg     <= {`GD_CHAIN_W{1'b0}};
      met_req_chain_reg <= {`GD_CHAIN_W{1'b0}};
    end else begin
      met_req_reg <= met_issue;
      if (met_issue) begin
        met_req_chain_reg <= met_chain_reg;
      end

      if (s_start) begin
        active_reg    <= 1'b1;
        metrics_reg   <= s_metrics;
        input_reg     <= s_input;
        total_reg     <= s_beats;
        reserved_reg  <= {COUNT_W{1'b0}};
        addr_reg      <= {ADDR_W{1'b0}};
        met_chain_reg <= {`GD_CHAIN_W{1'b0}};
      end else begin
        if (reserve) begin
          reserved_reg <= reserved_reg + 1'b1;
        end
        if (cap_read) begin
          addr_reg <= addr_reg + 1'b1;
        end
        if (met_issue) begin
          met_chain_reg <= met_chain_reg + 1'b1;
        end
        if (reserved_reg == total_reg && inflight_reg == {LEVEL_W{1'b0}} && !m_beat_valid) begin
          active_reg <= 1'b0;
        end
      end

      if (met_issue) begin
        met_wait_reg <= 1'b1;
      end else if (s_met_ack) begin
        met_wait_reg <= 1'b0;
      end

      inflight_reg <= inflight_reg + {{(LEVEL_W - 1) {1'b0}}, reserve} -
          {{(LEVEL_W - 1) {1'b0}}, fifo_push};
    end
  end

  // credit keeps the queue from filling
  wire unused_fifo = &{1'b0, fifo_ready};

  assign m_exp_rd_en = cap_read;
  assign m_exp_addr  = {in_obs, addr_reg[`GD_CAP_ADDR_W-1:0]};
  assign m_met_req   = met_req_reg;
  assign m_met_chain = met_req_chain_reg;

endmodule
