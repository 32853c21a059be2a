`include "gd_defs.vh"
`include "regs/gd_regs_map.vh"

module gd_regs_shape (
    input wire clk,
    input wire rst_n,

    // completed write
    input wire                s_wr_en,
    input wire [`GD_WR_W-1:0] s_wr_kind,
    input wire [         5:0] s_wr_index,
    input wire [        31:0] s_wr_value,

    // shadow settings
    output wire                                  m_shape_en,
    output wire [`GD_CAR_W*`GD_NUM_CARRIERS-1:0] m_carriers,
    output wire                                  m_stale,
    output wire [           `GD_SHAPE_TAG_W-1:0] m_tag,

    // prototype tables
    input wire [`GD_PULSE_BITS-1:0] s_pulse1,
    input wire [`GD_PULSE_BITS-1:0] s_pulse2,

    // synthesizer control
    output wire                       m_synth_enable,
    output wire                       m_synth_start,
    output wire [`GD_SHAPE_TAG_W-1:0] m_synth_tag,
    input  wire                       s_synth_done,
    input  wire [`GD_SHAPE_TAG_W-1:0] s_synth_done_tag,

    // synthesizer settings read, answered in the next cycle
    input  wire [ `GD_CARRIER_W-1:0] s_rd_carrier,
    input  wire [               5:0] s_rd_tap,
    output wire                      m_rd_enable,
    output wire                      m_rd_proto,
    output wire [`GD_CAR_FREQ_W-1:0] m_rd_freq,
    output wire [              31:0] m_rd_weight,
    output wire [   `GD_PULSE_W-1:0] m_rd_pulse1,
    output wire [   `GD_PULSE_W-1:0] m_rd_pulse2
);

  localparam CARRIERS = `GD_NUM_CARRIERS;
  localparam CAR_W = `GD_CAR_W;
  localparam FREQ_W = `GD_CAR_FREQ_W;
  localparam TAG_W = `GD_SHAPE_TAG_W;
  localparam TAPS = `GD_PULSE_STORED;
  localparam TAP_W = `GD_PULSE_W;
  localparam [31:0] WEIGHT_RESET = 32'h80008000;

  reg                          shape_en_reg;
  reg                          car_enable_reg[0:CARRIERS-1];
  reg                          car_proto_reg [0:CARRIERS-1];
  reg     [        FREQ_W-1:0] car_freq_reg  [0:CARRIERS-1];
  reg     [              31:0] car_weight_reg[0:CARRIERS-1];
  reg                          stale_reg;
  reg     [         TAG_W-1:0] tag_reg;
  reg                          start_reg;

  reg                          rd_enable_reg;
  reg                          rd_proto_reg;
  reg     [        FREQ_W-1:0] rd_freq_reg;
  reg     [              31:0] rd_weight_reg;
  reg     [         TAP_W-1:0] rd_pulse1_reg;
  reg     [         TAP_W-1:0] rd_pulse2_reg;

  reg     [CAR_W*CARRIERS-1:0] carriers;
  wire                         trigger;
  wire                         en_after;
  wire                         done_current;
  integer                      carrier;
  integer                      tap;

  // every write that can change a tap restarts the synthesis under a new tag
  assign trigger = s_wr_en && (s_wr_kind == `GD_WR_CFR_SHAPE || s_wr_kind == `GD_WR_CAR_CTRL ||
      s_wr_kind == `GD_WR_CAR_FREQ || s_wr_kind == `GD_WR_CAR_WEIGHT ||
      s_wr_kind == `GD_WR_PULSE1 || s_wr_kind == `GD_WR_PULSE2);
  assign en_after = (s_wr_kind == `GD_WR_CFR_SHAPE) ? s_wr_value[0] : shape_en_reg;
  assign done_current = s_synth_done && s_synth_done_tag == tag_reg;

  // shadow settings
  always @(posedge clk) begin
    if (!rst_n) begin
      shape_en_reg <= 1'b0;
      for (carrier = 0; carrier < CARRIERS; carrier = carrier + 1) begin
        car_enable_reg[carrier] <= 1'b0;
        car_proto_reg[carrier]  <= 1'b0;
        car_freq_reg[carrier]   <= {FREQ_W{1'b0}};
        car_weight_reg[carrier] <= WEIGHT_RESET;
      end
    end else if (s_wr_en) begin
      if (s_wr_kind == `GD_WR_CFR_SHAPE) begin
        shape_en_reg <= s_wr_value[0];
      end
      for (carrier = 0; carrier < CARRIERS; carrier = carrier + 1) begin
        if (s_wr_index == carrier[5:0]) begin
          case (s_wr_kind)
            `GD_WR_CAR_CTRL: begin
              car_enable_reg[carrier] <= s_wr_value[0];
              car_proto_reg[carrier]  <= s_wr_value[4];
            end
            `GD_WR_CAR_FREQ:   car_freq_reg[carrier] <= s_wr_value[FREQ_W-1:0];
            `GD_WR_CAR_WEIGHT: car_weight_reg[carrier] <= s_wr_value;
            default: begin
            end
          endcase
        end
      end
    end
  end

  // stale bit, set with the write itself and cleared by the done of the latest start
  always @(posedge clk) begin
    if (!rst_n) begin
      stale_reg <= 1'b0;
      tag_reg   <= {TAG_W{1'b0}};
      start_reg <= 1'b0;
    end else begin
      start_reg <= trigger && en_after;
      if (trigger) begin
        tag_reg   <= tag_reg + 1'b1;
        stale_reg <= en_after;
      end else if (done_current) begin
        stale_reg <= 1'b0;
      end
    end
  end

  // settings read of the synthesizer
  always @(posedge clk) begin
    rd_enable_reg <= car_enable_reg[s_rd_carrier];
    rd_proto_reg  <= car_proto_reg[s_rd_carrier];
    rd_freq_reg   <= car_freq_reg[s_rd_carrier];
    rd_weight_reg <= car_weight_reg[s_rd_carrier];
    rd_pulse1_reg <= {TAP_W{1'b0}};
    rd_pulse2_reg <= {TAP_W{1'b0}};
    for (tap = 0; tap < TAPS; tap = tap + 1) begin
      if (s_rd_tap == tap[5:0]) begin
        rd_pulse1_reg <= s_pulse1[tap*TAP_W+:TAP_W];
        rd_pulse2_reg <= s_pulse2[tap*TAP_W+:TAP_W];
      end
    end
  end

  always @* begin
    for (carrier = 0; carrier < CARRIERS; carrier = carrier + 1) begin
      carriers[carrier*CAR_W+:CAR_W] = {
        car_weight_reg[carrier],
        car_freq_reg[carrier],
        car_proto_reg[carrier],
        car_enable_reg[carrier]
      };
    end
  end

  assign m_shape_en = shape_en_reg;
  assign m_carriers = carriers;
  assign m_stale = stale_reg;
  assign m_tag = tag_reg;

  assign m_synth_enable = shape_en_reg;
  assign m_synth_start = start_reg;
  assign m_synth_tag = tag_reg;

  assign m_rd_enable = rd_enable_reg;
  assign m_rd_proto = rd_proto_reg;
  assign m_rd_freq = rd_freq_reg;
  assign m_rd_weight = rd_weight_reg;
  assign m_rd_pulse1 = rd_pulse1_reg;
  assign m_rd_pulse2 = rd_pulse2_reg;

endmodule
