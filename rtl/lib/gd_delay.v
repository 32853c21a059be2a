module gd_delay #(
    parameter WIDTH = 1,
    parameter DELAY = 1,
    parameter RESET = 0
) (
    input              clk,
    input              rst_n,
    input  [WIDTH-1:0] d,
    output [WIDTH-1:0] q
);

  generate
    if (DELAY == 0) begin : g_wire
      assign q = d;
    end else begin : g_stages
      wire [WIDTH*(DELAY+1)-1:0] chain;

      assign chain[WIDTH-1:0] = d;

      genvar stage;
      for (stage = 0; stage < DELAY; stage = stage + 1) begin : g_stage
        reg [WIDTH-1:0] stage_reg;

        if (RESET != 0) begin : g_reset
          always @(posedge clk) begin
            if (!rst_n) begin
              stage_reg <= {WIDTH{1'b0}};
            end else begin
              stage_reg <= chain[stage*WIDTH+:WIDTH];
            end
          end
        end else begin : g_no_reset
          always @(posedge clk) begin
            stage_reg <= chain[stage*WIDTH+:WIDTH];
          end
        end

        assign chain[(stage+1)*WIDTH+:WIDTH] = stage_reg;
      end

      assign q = chain[DELAY*WIDTH+:WIDTH];
    end
  endgenerate

endmodule
