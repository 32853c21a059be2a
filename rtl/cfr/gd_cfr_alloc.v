`include "gd_defs.vh"

module gd_cfr_alloc (
    input wire clk,
    input wire rst_n,

    // claim by the peak at depth 5 and its amplitude one cycle later
    input wire                      s_claim,
    input wire [      `GD_IQ_W-1:0] s_amp,
    input wire [`GD_PULSE_BITS-1:0] s_pulse,

    // busy flag and the pulse product for the sample at depth 39
    output wire                  m_busy,
    output wire [2*`GD_IQ_W-1:0] m_product
);

  localparam SAMPLE_W = `GD_SAMPLE_W;
  localparam TAP_W = `GD_PULSE_W;
  localparam PRODUCT_W = SAMPLE_W + TAP_W;
  localparam COUNT_W = 6;
  localparam INDEX_W = 6;
  localparam [COUNT_W-1:0] FIRST_COUNT = 6'd1;
  localparam [INDEX_W-1:0] CENTER = `GD_PULSE_HALF;

  reg  [  COUNT_W-1:0] count_reg;
  reg                  first_reg;
  reg  [    TAP_W-1:0] tap_reg;
  reg  [ `GD_IQ_W-1:0] amp_reg;
  reg  [PRODUCT_W-1:0] product_i_reg;
  reg  [PRODUCT_W-1:0] product_q_reg;

  wire [    TAP_W-1:0] pulse_tap     [0:`GD_PULSE_HALF-1];

  genvar tap;
  generate
    for (tap = 0; tap < `GD_PULSE_HALF; tap = tap + 1) begin : g_tap
      assign pulse_tap[tap] = s_pulse[tap*TAP_W+:TAP_W];
    end
  endgenerate

  wire [TAP_W-1:0] pulse_edge = s_pulse[`GD_PULSE_HALF*TAP_W+:TAP_W];

  // The count runs 1..63 over the taps of samples n-31..n+31 and wraps to
  // zero, so the allocator is free again in the claim cycle of peak n+64.
  wire busy = count_reg != {COUNT_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {COUNT_W{1'b0}};
      first_reg <= 1'b0;
    end else begin
      if (s_claim) begin
        count_reg <= FIRST_COUNT;
      end else if (busy) begin
        count_reg <= count_reg + 1'b1;
      end
      first_reg <= s_claim;
    end
  end

  // tap |j| for sample n-32+count, from 31 down to 0 and up again
  wire [INDEX_W-1:0] tap_index = count_reg[COUNT_W-1] ? {1'b0, count_reg[COUNT_W-2:0]} : CENTER - count_reg;
  wire [TAP_W-1:0] tap_next = tap_index[INDEX_W-1] ? pulse_edge : pulse_tap[tap_index[INDEX_W-2:0]];

  // The claim loads the outer tap directly, because the first product is due
  // in the next cycle.
  always @(posedge clk) begin
    if (s_claim) begin
      tap_reg <= pulse_edge;
    end else if (busy) begin
      tap_reg <= tap_next;
    end else begin
      tap_reg <= {TAP_W{1'b0}};
    end
  end

  // The amplitude arrives with the first product and is held from then on.
  wire [`GD_IQ_W-1:0] operand = first_reg ? s_amp : amp_reg;

  always @(posedge clk) begin
    if (first_reg || busy) begin
      amp_reg <= operand;
    end else begin
      amp_reg <= {`GD_IQ_W{1'b0}};
    end
  end

  // products
  wire signed [ SAMPLE_W-1:0] operand_i = $signed(operand[SAMPLE_W-1:0]);
  wire signed [ SAMPLE_W-1:0] operand_q = $signed(operand[2*SAMPLE_W-1:SAMPLE_W]);
  wire signed [    TAP_W-1:0] tap_value = $signed(tap_reg);
  wire signed [PRODUCT_W-1:0] product_i = operand_i * tap_value;
  wire signed [PRODUCT_W-1:0] product_q = operand_q * tap_value;

  always @(posedge clk) begin
    product_i_reg <= $unsigned(product_i);
    product_q_reg <= $unsigned(product_q);
  end

  assign m_busy    = busy;
  assign m_product = {product_q_reg, product_i_reg};

endmodule
