module gd_align_acc #(
    parameter WIDTH = 44,
    parameter LOW_W = 22
) (
    input  wire             clk,
    input  wire             s_clear,
    input  wire             s_shift,
    input  wire             s_add,
    input  wire [WIDTH-1:0] s_value,
    output wire [WIDTH-1:0] m_sum
);

  // the sum is split in two halves with a registered carry, so the upper half lands one cycle
  // after the lower and m_sum is whole one cycle after the last add
  localparam HIGH_W = WIDTH - LOW_W;

  reg  [ LOW_W-1:0] low_reg;
  reg  [HIGH_W-1:0] high_reg;
  reg  [HIGH_W-1:0] high_add_reg;
  reg               carry_reg;
  reg               pending_reg;

  wire [   LOW_W:0] low_sum = {1'b0, low_reg} + {1'b0, s_value[LOW_W-1:0]};
  wire [HIGH_W-1:0] high_carry = {{(HIGH_W - 1) {1'b0}}, carry_reg};

  always @(posedge clk) begin
    if (s_clear) begin
      low_reg      <= {LOW_W{1'b0}};
      high_reg     <= {HIGH_W{1'b0}};
      high_add_reg <= {HIGH_W{1'b0}};
      carry_reg    <= 1'b0;
      pending_reg  <= 1'b0;
    end else if (s_shift) begin
      low_reg  <= {low_reg[LOW_W-2:0], 1'b0};
      high_reg <= {high_reg[HIGH_W-2:0], low_reg[LOW_W-1]};
    end else begin
      if (s_add) begin
        low_reg      <= low_sum[LOW_W-1:0];
        carry_reg    <= low_sum[LOW_W];
        high_add_reg <= s_value[WIDTH-1:LOW_W];
        pending_reg  <= 1'b1;
      end else begin
        carry_reg   <= 1'b0;
        pending_reg <= 1'b0;
      end
      if (pending_reg) begin
        high_reg <= high_reg + high_add_reg + high_carry;
      end
    end
  end

  assign m_sum = {high_reg, low_reg};

endmodule
