module gd_recip_seq (
    input         clk,
    input         rst_n,
    input         s_valid,
    output        s_ready,
    input  [47:0] s_value,
    output        m_valid,
    output [ 5:0] m_shift,
    output [23:0] m_recip
);

  // m_valid comes 26 cycles after the accepting edge
  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_NORMALIZE = 2'd1;
  localparam [1:0] STATE_DIVIDE = 2'd2;

  localparam [4:0] LAST_BIT = 5'd23;
  localparam [48:0] FIRST_REMAINDER = 49'd1 << 46;

  reg     [ 1:0] state_reg;
  reg     [ 1:0] state_next;
  reg            s_ready_reg;
  reg            m_valid_reg;
  reg     [ 4:0] bit_count_reg;
  reg     [47:0] divisor_reg;
  reg     [48:0] remainder_reg;
  reg     [23:0] quotient_reg;
  reg     [ 5:0] shift_reg;
  reg     [ 5:0] leading_zeros;
  integer        bit_index;

  // count leading zeros; zero in gives a shift of 0 and an all-ones quotient
  always @(*) begin
    leading_zeros = 6'd0;
    for (bit_index = 0; bit_index < 48; bit_index = bit_index + 1) begin
      if (divisor_reg[bit_index]) begin
        leading_zeros = 6'd47 - bit_index[5:0];
      end
    end
  end

  // one restoring step, split at bit 25 with the upper half built for both borrows
  // because a 50-bit borrow chain into the 49-bit select misses the clock
  wire [48:0] doubled = remainder_reg << 1;
  wire [25:0] low_difference = {1'b0, doubled[24:0]} - {1'b0, divisor_reg[24:0]};
  wire [24:0] high_difference = {1'b0, doubled[48:25]} - {2'b00, divisor_reg[47:25]};
  wire [24:0] high_borrowed = {1'b0, doubled[48:25]} + ~{2'b00, divisor_reg[47:25]};
  wire [24:0] high_result = low_difference[25] ? high_borrowed : high_difference;
  wire [49:0] difference = {high_result, low_difference[24:0]};
  wire        quotient_bit = !difference[49];

  wire        accept = s_valid && s_ready_reg;
  wire        last_step = state_reg == STATE_DIVIDE && bit_count_reg == 5'd0;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      STATE_IDLE: begin
        if (accept) begin
          state_next = STATE_NORMALIZE;
        end
      end
      STATE_NORMALIZE: begin
        state_next = STATE_DIVIDE;
      end
      STATE_DIVIDE: begin
        if (bit_count_reg == 5'd0) begin
          state_next = STATE_IDLE;
        end
      end
      default: begin
        state_next = STATE_IDLE;
      end
    endcase
  end

  // control
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= STATE_IDLE;
      s_ready_reg   <= 1'b0;
      m_valid_reg   <= 1'b0;
      bit_count_reg <= 5'd0;
    end else begin
      state_reg   <= state_next;
      s_ready_reg <= state_next == STATE_IDLE;
      m_valid_reg <= last_step;
      if (state_reg == STATE_NORMALIZE) begin
        bit_count_reg <= LAST_BIT;
      end else if (state_reg == STATE_DIVIDE) begin
        bit_count_reg <= bit_count_reg - 5'd1;
      end
    end
  end

  // datapath
  always @(posedge clk) begin
    case (state_reg)
      STATE_IDLE: begin
        if (accept) begin
          divisor_reg <= s_value;
        end
      end
      STATE_NORMALIZE: begin
        divisor_reg   <= divisor_reg << leading_zeros;
        shift_reg     <= leading_zeros;
        remainder_reg <= FIRST_REMAINDER;
      end
      STATE_DIVIDE: begin
        remainder_reg <= quotient_bit ? difference[48:0] : doubled;
        quotient_reg  <= {quotient_reg[22:0], quotient_bit};
      end
      default: begin
      end
    endcase
  end

  assign s_ready = s_ready_reg;
  assign m_valid = m_valid_reg;
  assign m_shift = shift_reg;
  assign m_recip = quotient_reg;

endmodule
