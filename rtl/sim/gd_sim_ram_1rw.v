module gd_sim_ram_1rw #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 128,
    parameter ADDR_W = 7
) (
    input                   clk,
    input                   ce_in,
    input                   we_in,
    input      [ADDR_W-1:0] addr_in,
    input      [ WIDTH-1:0] wd_in,
    output reg [ WIDTH-1:0] rd_out
);

  reg     [WIDTH-1:0] mem_reg[0:DEPTH-1];
  integer             word;

  // the output after a write is not defined, so it goes to x
  always @(posedge clk) begin
    if (ce_in === 1'b1) begin
      if (we_in === 1'b1 && ^addr_in !== 1'bx) begin
        mem_reg[addr_in] <= wd_in;
        rd_out <= {WIDTH{1'bx}};
      end else if (we_in === 1'b0 && ^addr_in !== 1'bx) begin
        rd_out <= mem_reg[addr_in];
      end else begin
        for (word = 0; word < DEPTH; word = word + 1) begin
          mem_reg[word] <= {WIDTH{1'bx}};
        end
        rd_out <= {WIDTH{1'bx}};
      end
    end else if (ce_in !== 1'b0) begin
      for (word = 0; word < DEPTH; word = word + 1) begin
        mem_reg[word] <= {WIDTH{1'bx}};
      end
      rd_out <= {WIDTH{1'bx}};
    end
  end

endmodule
