module gd_temp_table_sva #(
    parameter int NUM_CHAINS = 64
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    busy_reg,
    input logic                    grant,
    input logic                    ram_en,
    input logic                    point_write,
    input logic                    point_last,
    input logic                    running_load,
    input logic                    running_save,
    input logic                    running_step,
    input logic                    s_step_rd_en,
    input logic                    op_first_reg,
    input logic                    op_cleared,
    input logic [             5:0] op_chain_reg,
    input logic [             2:0] op_point_reg,
    input logic                    s_clear_all,
    input logic [8*NUM_CHAINS-1:0] points_reg
);

  logic written_reg;
  logic clobbered_reg;
  logic op_valid;

  assign op_valid = op_chain_reg < NUM_CHAINS && points_reg[8*op_chain_reg+op_point_reg];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_reg   <= 1'b0;
      clobbered_reg <= 1'b0;
    end else if (grant) begin
      written_reg   <= 1'b0;
      clobbered_reg <= 1'b0;
    end else begin
      if (point_write) written_reg <= 1'b1;
      if ((point_write || written_reg) && op_cleared) clobbered_reg <= 1'b1;
    end
  end

  // one operation at a time on the port
  a_grant_when_free :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) grant |-> !busy_reg);

  a_port_in_operation :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) ram_en |-> busy_reg);

  a_write_kind :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      point_write |-> running_load || running_save);

  a_step_reads_own_operation :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) s_step_rd_en |-> running_step);

  // a point is invalid from its first word to its last, and a clear within keeps it invalid
  a_invalid_while_written :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      (running_load || running_save) && written_reg |-> !op_valid);

  a_valid_after_write :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      point_last && !clobbered_reg && !op_cleared |=> op_valid);

  a_clear_within_write :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      point_last && (clobbered_reg || op_cleared) |=> !op_valid);

  a_grid_clear :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) s_clear_all |=> points_reg == '0);

endmodule

bind gd_temp_table gd_temp_table_sva #(
    .NUM_CHAINS(NUM_CHAINS)
) u_gd_temp_table_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .busy_reg    (busy_reg),
    .grant       (grant),
    .ram_en      (ram_en),
    .point_write (point_write),
    .point_last  (point_last),
    .running_load(running_load),
    .running_save(running_save),
    .running_step(running_step),
    .s_step_rd_en(s_step_rd_en),
    .op_first_reg(op_first_reg),
    .op_cleared  (op_cleared),
    .op_chain_reg(op_chain_reg),
    .op_point_reg(op_point_reg),
    .s_clear_all (s_clear_all),
    .points_reg  (points_reg)
);
