`include "gd_defs.vh"

module gd_regs_temp_read #(
    parameter NUM_CHAINS = `GD_NUM_CHAINS
) (
    input wire clk,
    input wire rst_n,

    // read of CH_TEMP (word 0) or CH_TSTAT (word 1)
    input  wire                   s_req,
    input  wire [`GD_CHAIN_W-1:0] s_chain,
    input  wire                   s_word,
    output wire                   m_ack,
    output wire [           31:0] m_data,

    // status words of every chain
    input wire [32*NUM_CHAINS-1:0] s_ch_temp,
    input wire [32*NUM_CHAINS-1:0] s_ch_tstat
);

  localparam GROUP_SIZE = 8;
  localparam GROUPS = (NUM_CHAINS + GROUP_SIZE - 1) / GROUP_SIZE;

  reg            ack1_reg;
  reg            ack2_reg;
  reg     [ 2:0] group_sel_reg;
  reg     [31:0] group_reg     [0:GROUPS-1];
  reg     [31:0] data_reg;
  integer        group;
  integer        entry;

  // stage 1 selects the chain and word inside each group of eight
  always @(posedge clk) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_reg[group] <= 32'd0;
      for (entry = 0; entry < GROUP_SIZE; entry = entry + 1) begin
        if (group * GROUP_SIZE + entry < NUM_CHAINS && s_chain[2:0] == entry[2:0]) begin
          group_reg[group] <= s_word ? s_ch_tstat[32*(group*GROUP_SIZE+entry)+:32] :
              s_ch_temp[32*(group*GROUP_SIZE+entry)+:32];
        end
      end
    end
    group_sel_reg <= s_chain[5:3];
  end

  // stage 2 selects the group
  always @(posedge clk) begin
    data_reg <= 32'd0;
    for (group = 0; group < GROUPS; group = group + 1) begin
      if (group_sel_reg == group[2:0]) begin
        data_reg <= group_reg[group];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ack1_reg <= 1'b0;
      ack2_reg <= 1'b0;
    end else begin
      ack1_reg <= s_req;
      ack2_reg <= ack1_reg;
    end
  end

  assign m_ack  = ack2_reg;
  assign m_data = data_reg;

endmodule
