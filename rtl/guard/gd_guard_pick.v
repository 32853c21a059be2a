`include "gd_defs.vh"

module gd_guard_pick #(
    parameter ENTRIES    = 64,
    parameter WIDTH      = 32,
    parameter INDEX_W    = 6,
    parameter GROUP_SIZE = 8,
    parameter LOW_W      = 3
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     s_valid,
    input  wire [      INDEX_W-1:0] s_index,
    input  wire [ENTRIES*WIDTH-1:0] s_data,
    output wire                     m_valid,
    output wire [        WIDTH-1:0] m_data
);

  localparam GROUPS = (ENTRIES + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam HIGH_W = INDEX_W - LOW_W;

  reg                  valid1_reg;
  reg                  valid2_reg;
  reg     [HIGH_W-1:0] high_reg;
  reg     [ WIDTH-1:0] group_reg  [0:GROUPS-1];
  reg     [ WIDTH-1:0] data_reg;
  integer              group;
  integer              entry;

  // stage 1 selects inside each group
  always @(posedge clk) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_reg[group] <= {WIDTH{1'b0}};
      for (entry = 0; entry < GROUP_SIZE; entry = entry + 1) begin
        if (group * GROUP_SIZE + entry < ENTRIES && s_index[LOW_W-1:0] == entry[LOW_W-1:0]) begin
          group_reg[group] <= s_data[(group*GROUP_SIZE+entry)*WIDTH+:WIDTH];
        end
      end
    end
    high_reg <= s_index[INDEX_W-1:LOW_W];
  end

  // stage 2 selects the group
  always @(posedge clk) begin
    data_reg <= {WIDTH{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      if (high_reg == group[HIGH_W-1:0]) begin
        data_reg <= group_reg[group];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid1_reg <= 1'b0;
      valid2_reg <= 1'b0;
    end else begin
      valid1_reg <= s_valid;
      valid2_reg <= valid1_reg;
    end
  end

  assign m_valid = valid2_reg;
  assign m_data  = data_reg;

endmodule
