module gd_temp_table_sva #(
    parameter int NUM_CHAINS = 64
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    busy_reg,
    input logic                    grant,
    input logic [             3:0] waiting,
    input logic [             1:0] grant_kind,
    input logic [             1:0] kind_reg,
    input logic [             1:0] last_kind_reg,
    input logic                    s_tld_valid,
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

  localparam int WAIT_LIMIT = 300;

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

  // a load whose source pauses holds the port through its gaps, so those cycles are not counted,
  // and the DMA hands a load over without gaps
  logic load_gap;
  int   wait_count_reg[4];

  assign load_gap = running_load && !s_tld_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_count_reg <= '{default: 0};
    end else begin
      for (int kind = 0; kind < 4; kind++) begin
        if (!waiting[kind] || (grant && grant_kind == 2'(kind)) ||
            (busy_reg && kind_reg == 2'(kind))) begin
          wait_count_reg[kind] <= 0;
        end else if (!load_gap) begin
          wait_count_reg[kind] <= wait_count_reg[kind] + 1;
        end
      end
    end
  end

  // kinds passed over between the last one served and the grant
  logic [1:0] grant_distance;
  logic       skipped_waiting;

  always_comb begin
    grant_distance  = grant_kind - last_kind_reg;
    skipped_waiting = 1'b0;
    for (int offset = 1; offset < 4; offset++) begin
      if (grant_distance == 2'd0 || offset < int'(grant_distance)) begin
        skipped_waiting = skipped_waiting || waiting[2'(last_kind_reg+2'(offset))];
      end
    end
  end

  // port order and waits
  a_cyclic_order :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      grant |-> waiting[grant_kind] && !skipped_waiting);

  a_port_wait :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      wait_count_reg[0] <= WAIT_LIMIT && wait_count_reg[1] <= WAIT_LIMIT &&
      wait_count_reg[2] <= WAIT_LIMIT && wait_count_reg[3] <= WAIT_LIMIT);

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
      rst_n && point_last && !clobbered_reg && !op_cleared |=> op_valid);

  a_clear_within_write :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rst_n && point_last && (clobbered_reg || op_cleared) |=> !op_valid);

  a_grid_clear :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n && s_clear_all |=> points_reg == '0);

endmodule

bind gd_temp_table gd_temp_table_sva #(
    .NUM_CHAINS(NUM_CHAINS)
) u_gd_temp_table_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .busy_reg     (busy_reg),
    .grant        (grant),
    .waiting      (waiting),
    .grant_kind   (grant_kind),
    .kind_reg     (kind_reg),
    .last_kind_reg(last_kind_reg),
    .s_tld_valid  (s_tld_valid),
    .ram_en       (ram_en),
    .point_write  (point_write),
    .point_last   (point_last),
    .running_load (running_load),
    .running_save (running_save),
    .running_step (running_step),
    .s_step_rd_en (s_step_rd_en),
    .op_first_reg (op_first_reg),
    .op_cleared   (op_cleared),
    .op_chain_reg (op_chain_reg),
    .op_point_reg (op_point_reg),
    .s_clear_all  (s_clear_all),
    .points_reg   (points_reg)
);
