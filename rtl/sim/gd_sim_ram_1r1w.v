module gd_sim_ram_1r1w #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 128,
    parameter ADDR_W = 7
) (
    input                   rclk,
    input                   ren_in,
    input      [ADDR_W-1:0] raddr_in,
    output reg [ WIDTH-1:0] rdata_out,
    input                   wclk,
    input                   wen_in,
    input      [ADDR_W-1:0] waddr_in,
    input      [ WIDTH-1:0] wdata_in,
    input      [ WIDTH-1:0] wmask_in
);

  reg     [WIDTH-1:0] mem_reg[0:DEPTH-1];
  integer             word;

  // read port
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx) begin
      rdata_out <= mem_reg[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {WIDTH{1'bx}};
    end
  end

  // write port, masked per bit
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem_reg[waddr_in] <= (mem_reg[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (word = 0; word < DEPTH; word = word + 1) begin
        mem_reg[word] <= {WIDTH{1'bx}};
      end
    end
  end

endmodule
