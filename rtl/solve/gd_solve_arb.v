module gd_solve_arb #(
    parameter NUM_OBS = 1,
    parameter INDEX_W = 1
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [NUM_OBS-1:0] s_request,
    input  wire               s_take,
    output wire               m_valid,
    output wire [INDEX_W-1:0] m_index,
    input  wire               s_release
);

  // older_reg[i * NUM_OBS + k]: request i arrived before request k
  reg     [        NUM_OBS-1:0] waiting_reg;
  reg     [        NUM_OBS-1:0] serving_reg;
  reg     [NUM_OBS*NUM_OBS-1:0] older_reg;
  wire    [        NUM_OBS-1:0] arrival = s_request & ~waiting_reg & ~serving_reg;

  reg     [        NUM_OBS-1:0] oldest;
  reg                           any;
  reg     [        INDEX_W-1:0] pick;
  integer                       req;
  integer                       other;

  always @(*) begin
    for (req = 0; req < NUM_OBS; req = req + 1) begin
      oldest[req] = waiting_reg[req];
      for (other = 0; other < NUM_OBS; other = other + 1) begin
        if (other != req && waiting_reg[other] && !older_reg[req*NUM_OBS+other]) oldest[req] = 1'b0;
      end
    end
    any  = 1'b0;
    pick = {INDEX_W{1'b0}};
    for (req = NUM_OBS - 1; req >= 0; req = req - 1) begin
      if (oldest[req]) begin
        any  = 1'b1;
        pick = req[INDEX_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting_reg <= {NUM_OBS{1'b0}};
      serving_reg <= {NUM_OBS{1'b0}};
      older_reg   <= {(NUM_OBS * NUM_OBS) {1'b0}};
    end else begin
      for (req = 0; req < NUM_OBS; req = req + 1) begin
        if (arrival[req]) begin
          waiting_reg[req] <= 1'b1;
          for (other = 0; other < NUM_OBS; other = other + 1) begin
            if (waiting_reg[other]) begin
              older_reg[req*NUM_OBS+other] <= 1'b0;
              older_reg[other*NUM_OBS+req] <= 1'b1;
            end else if (arrival[other]) begin
              older_reg[req*NUM_OBS+other] <= (req < other);
            end
          end
        end
        if (s_take && any && pick == req[INDEX_W-1:0]) begin
          waiting_reg[req] <= 1'b0;
          serving_reg[req] <= 1'b1;
        end
        if (s_release && serving_reg[req]) serving_reg[req] <= 1'b0;
      end
    end
  end

  assign m_valid = any;
  assign m_index = pick;

endmodule
