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
  reg                           valid_reg;
  reg     [        INDEX_W-1:0] index_reg;
  wire    [        NUM_OBS-1:0] arrival = s_request & ~waiting_reg & ~serving_reg;

  reg     [        NUM_OBS-1:0] waiting_next;
  reg     [        NUM_OBS-1:0] serving_next;
  reg     [NUM_OBS*NUM_OBS-1:0] older_next;
  reg     [        NUM_OBS-1:0] oldest_next;
  reg                           valid_next;
  reg     [        INDEX_W-1:0] index_next;
  integer                       req;
  integer                       other;

  // the pick is made from the next state, so that it leaves a register in the cycle the
  // state shows it
  always @(*) begin
    waiting_next = waiting_reg;
    serving_next = serving_reg;
    older_next   = older_reg;
    for (req = 0; req < NUM_OBS; req = req + 1) begin
      if (arrival[req]) begin
        waiting_next[req] = 1'b1;
        for (other = 0; other < NUM_OBS; other = other + 1) begin
          if (waiting_reg[other]) begin
            older_next[req*NUM_OBS+other] = 1'b0;
            older_next[other*NUM_OBS+req] = 1'b1;
          end else if (arrival[other]) begin
            older_next[req*NUM_OBS+other] = (req < other);
          end
        end
      end
      if (s_take && valid_reg && index_reg == req[INDEX_W-1:0]) begin
        waiting_next[req] = 1'b0;
        serving_next[req] = 1'b1;
      end
      if (s_release && serving_reg[req]) serving_next[req] = 1'b0;
    end

    for (req = 0; req < NUM_OBS; req = req + 1) begin
      oldest_next[req] = waiting_next[req];
      for (other = 0; other < NUM_OBS; other = other + 1) begin
        if (other != req && waiting_next[other] && !older_next[req*NUM_OBS+other]) begin
          oldest_next[req] = 1'b0;
        end
      end
    end
    valid_next = 1'b0;
    index_next = {INDEX_W{1'b0}};
    for (req = NUM_OBS - 1; req >= 0; req = req - 1) begin
      if (oldest_next[req]) begin
        valid_next = 1'b1;
        index_next = req[INDEX_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting_reg <= {NUM_OBS{1'b0}};
      serving_reg <= {NUM_OBS{1'b0}};
      older_reg   <= {(NUM_OBS * NUM_OBS) {1'b0}};
      valid_reg   <= 1'b0;
      index_reg   <= {INDEX_W{1'b0}};
    end else begin
      waiting_reg <= waiting_next;
      serving_reg <= serving_next;
      older_reg   <= older_next;
      valid_reg   <= valid_next;
      index_reg   <= index_next;
    end
  end

  assign m_valid = valid_reg;
  assign m_index = index_reg;

endmodule
