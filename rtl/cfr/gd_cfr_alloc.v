`include "gd_defs.vh"

module gd_cfr_alloc (
    input wire clk,
    input wire rst_n,

    // claim by the peak at depth 5 and its amplitude one cycle later
    input wire                       s_claim,
    input wire [       `GD_IQ_W-1:0] s_amp,
    input wire [`GD_CPULSE_BITS-1:0] s_pulse,

    // busy flag and the four products for the sample at depth 39
    output wire                  m_busy,
    output wire [4*`GD_IQ_W-1:0] m_product
);

  localparam SAMPLE_W = `GD_SAMPLE_W;
  localparam TAP_W = `GD_PULSE_W;
  localparam CTAP_W = 2 * TAP_W;
  localparam IMAG_W = TAP_W + 1;
  localparam PRODUCT_W = SAMPLE_W + TAP_W;
  localparam WIDE_PRODUCT_W = SAMPLE_W + IMAG_W;
  localparam COUNT_W = 6;
  localparam INDEX_W = 6;
  localparam [COUNT_W-1:0] FIRST_COUNT = 6'd1;
  localparam [INDEX_W-1:0] CENTER = `GD_PULSE_HALF;

  reg  [  COUNT_W-1:0] count_reg;
  reg                  first_reg;
  reg  [    TAP_W-1:0] tap_re_reg;
  reg  [   IMAG_W-1:0] tap_im_reg;
  reg  [ `GD_IQ_W-1:0] amp_reg;
  reg  [PRODUCT_W-1:0] product_ii_reg;
  reg  [PRODUCT_W-1:0] product_qi_reg;
  reg  [PRODUCT_W-1:0] product_iq_reg;
  reg  [PRODUCT_W-1:0] product_qq_reg;

  wire [   CTAP_W-1:0] pulse_tap      [0:`GD_PULSE_HALF-1];

  genvar tap;
  generate
    for (tap = 0; tap < `GD_PULSE_HALF; tap = tap + 1) begin : g_tap
      assign pulse_tap[tap] = s_pulse[tap*CTAP_W+:CTAP_W];
    end
  endgenerate

  wire [CTAP_W-1:0] pulse_edge = s_pulse[`GD_PULSE_HALF*CTAP_W+:CTAP_W];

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
  wire [CTAP_W-1:0] tap_next = tap_index[INDEX_W-1] ? pulse_edge : pulse_tap[tap_index[INDEX_W-2:0]];

  // The claim loads the outer tap directly, because the first product is due
  // in the next cycle.
  wire [CTAP_W-1:0] tap_select = s_claim ? pulse_edge : tap_next;

  // Taps before the peak take the conjugate. The imaginary part is kept one
  // bit wider, because the negation of -32768 is +32768.
  wire conjugate = s_claim || !count_reg[COUNT_W-1];
  wire signed [IMAG_W-1:0] tap_im_plain = $signed(
      {tap_select[CTAP_W-1], tap_select[CTAP_W-1:TAP_W]}
  );
  wire signed [IMAG_W-1:0] tap_im_next = conjugate ? -tap_im_plain : tap_im_plain;

  always @(posedge clk) begin
    if (s_claim || busy) begin
      tap_re_reg <= tap_select[TAP_W-1:0];
      tap_im_reg <= $unsigned(tap_im_next);
    end else begin
      tap_re_reg <= {TAP_W{1'b0}};
      tap_im_reg <= {IMAG_W{1'b0}};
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

  // four products side by side
  wire signed [SAMPLE_W-1:0] operand_i = $signed(operand[SAMPLE_W-1:0]);
  wire signed [SAMPLE_W-1:0] operand_q = $signed(operand[2*SAMPLE_W-1:SAMPLE_W]);
  wire signed [TAP_W-1:0] tap_re = $signed(tap_re_reg);
  wire signed [IMAG_W-1:0] tap_im = $signed(tap_im_reg);
  wire signed [PRODUCT_W-1:0] product_ii = operand_i * tap_re;
  wire signed [PRODUCT_W-1:0] product_qq = operand_q * tap_re;

  // |c * t_im| <= 2^30, so the top bit of the wide products is a copy of the
  // sign and is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [WIDE_PRODUCT_W-1:0] product_qi = operand_q * tap_im;
  wire signed [WIDE_PRODUCT_W-1:0] product_iq = operand_i * tap_im;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    product_ii_reg <= $unsigned(product_ii);
    product_qi_reg <= $unsigned(product_qi[PRODUCT_W-1:0]);
    product_iq_reg <= $unsigned(product_iq[PRODUCT_W-1:0]);
    product_qq_reg <= $unsigned(product_qq);
  end

  assign m_busy    = busy;
  assign m_product = {product_qq_reg, product_iq_reg, product_qi_reg, product_ii_reg};

endmodule
