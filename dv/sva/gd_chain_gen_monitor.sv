`include "gd_defs.vh"

module gd_chain_gen_monitor #(
    parameter int BANK_W = `GD_BANK_W,
    parameter int GEN_W  = `GD_BANK_GEN_W
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              answer_valid,
    input  logic              answer_used,
    input  logic              answer_one_bank,
    input  logic [BANK_W-1:0] answer_bank,
    input  logic [BANK_W-1:0] active,
    input  logic [ GEN_W-1:0] answer_gen,
    input  logic [ GEN_W-1:0] out_gen,
    output logic              out_valid,
    output logic              out_used,
    output logic              out_one_bank,
    output logic [BANK_W-1:0] out_bank,
    output logic [BANK_W-1:0] out_active,
    output logic [ GEN_W-1:0] out_read_gen,
    output logic              sample_valid,
    output logic              sample_used,
    output logic [BANK_W-1:0] sample_bank,
    output logic [ GEN_W-1:0] sample_gen
);

  // the actuator's generation leaves this many cycles after the banks answer a read
  localparam int DEPTH = `GD_LAT_ACT - 2;

  // per output sample, from the answer of its read to the actuator output
  logic [DEPTH-1:0]             line_valid;
  logic [DEPTH-1:0]             line_used;
  logic [DEPTH-1:0]             line_one_bank;
  logic [DEPTH-1:0][BANK_W-1:0] line_bank;
  logic [DEPTH-1:0][BANK_W-1:0] line_active;
  logic [DEPTH-1:0][ GEN_W-1:0] line_gen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_valid <= '0;
    end else begin
      line_valid <= {line_valid[DEPTH-2:0], answer_valid};
    end
    line_used[0] <= answer_used;
    line_one_bank[0] <= answer_one_bank;
    line_bank[0] <= answer_bank;
    line_active[0] <= active;
    line_gen[0] <= answer_gen;
    for (int k = 1; k < DEPTH; k++) begin
      line_used[k] <= line_used[k-1];
      line_one_bank[k] <= line_one_bank[k-1];
      line_bank[k] <= line_bank[k-1];
      line_active[k] <= line_active[k-1];
      line_gen[k] <= line_gen[k-1];
    end
  end

  assign out_valid    = line_valid[DEPTH-1];
  assign out_used     = line_used[DEPTH-1];
  assign out_one_bank = line_one_bank[DEPTH-1];
  assign out_bank     = line_bank[DEPTH-1];
  assign out_active   = line_active[DEPTH-1];
  assign out_read_gen = line_gen[DEPTH-1];

  // the last sample that left, to compare generations across samples
  always_ff @(posedge clk) begin
    sample_valid <= rst_n && out_valid;
    sample_used  <= out_used;
    sample_bank  <= out_bank;
    sample_gen   <= out_gen;
  end

endmodule
