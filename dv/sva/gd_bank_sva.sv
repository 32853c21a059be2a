`include "gd_defs.vh"

module gd_bank_sva #(
    parameter NUM_BRANCH = `GD_NUM_BRANCH,
    parameter ADDR_W     = `GD_BANK_ADDR_W,
    parameter BANK_W     = `GD_BANK_W,
    parameter GEN_W      = `GD_BANK_GEN_W
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [           BANK_W-1:0] active,
    input logic [           BANK_W-1:0] shadow,
    input logic [           BANK_W-1:0] last_good,
    input logic [                  1:0] shadow_state,
    input logic [            GEN_W-1:0] gen,
    input logic [            GEN_W-1:0] rd_gen,
    input logic                         invalidate,
    input logic                         boundary,
    input logic                         rd_en,
    input logic [NUM_BRANCH*ADDR_W-1:0] rd_addr,
    input logic [       NUM_BRANCH-1:0] wr_en,
    input logic [           ADDR_W-1:0] wr_addr
);

  localparam IDX_W = ADDR_W - BANK_W;

  logic [BANK_W-1:0] read_bank;
  logic              one_read_bank;
  logic [BANK_W-1:0] write_bank;
  logic              writing;

  always_comb begin
    read_bank = rd_addr[ADDR_W-1:IDX_W];
    one_read_bank = 1'b1;
    for (int branch = 1; branch < NUM_BRANCH; branch++) begin
      if (rd_addr[branch*ADDR_W+IDX_W+:BANK_W] != read_bank) begin
        one_read_bank = 1'b0;
      end
    end
  end

  assign write_bank = wr_addr[ADDR_W-1:IDX_W];
  assign writing = |wr_en;

  // previous cycle
  logic [3*BANK_W-1:0] roles_last;
  logic [BANK_W-1:0] read_bank_last;
  logic boundary_last;
  logic read_last;
  logic rst_n_last;
  logic [BANK_W-1:0] active_last;
  logic [GEN_W-1:0] gen_last;
  logic invalidate_last;

  always_ff @(posedge clk) begin
    roles_last <= {active, shadow, last_good};
    read_bank_last <= read_bank;
    boundary_last <= boundary;
    read_last <= rd_en;
    rst_n_last <= rst_n;
    active_last <= active;
    gen_last <= gen;
    invalidate_last <= invalidate;
  end

  // role triple
  roles_permutation :
  assert property (@(posedge clk) disable iff (!rst_n)
      active < 3 && shadow < 3 && last_good < 3 &&
      active != shadow && active != last_good && shadow != last_good);

  roles_change_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_last && {active, shadow, last_good} != roles_last |-> boundary_last);

  // reads
  reads_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> one_read_bank);

  reads_active :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en && !boundary |-> read_bank == active);

  boundary_read_new_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_last && read_last && boundary_last |-> active == read_bank_last);

  // generation
  active_moves_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_last && active != active_last |-> boundary_last);

  gen_moves_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_last && gen != gen_last |-> boundary_last || invalidate_last);

  gen_moves_with_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_last |-> (gen != gen_last) == (active != active_last || invalidate_last));

  read_gen_in_force :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_last && read_last && !invalidate_last |-> rd_gen == gen);

  // writes
  write_while_building :
  assert property (@(posedge clk) disable iff (!rst_n)
      writing |-> shadow_state == `GD_SHADOW_BUILDING);

  write_to_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) writing |-> write_bank == shadow);

  write_not_active :
  assert property (@(posedge clk) disable iff (!rst_n) writing |-> write_bank != active);

  write_not_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      writing && rd_en |-> write_bank != read_bank);

endmodule

bind gd_bank gd_bank_sva u_gd_bank_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .active      (active_reg),
    .shadow      (shadow_reg),
    .last_good   (last_good_reg),
    .shadow_state(shadow_state_reg),
    .gen         (gen_reg),
    .rd_gen      (m_rd_gen),
    .invalidate  (s_invalidate),
    .boundary    (boundary),
    .rd_en       (s_rd_en),
    .rd_addr     (ram_rd_addr),
    .wr_en       (ram_wr_en),
    .wr_addr     (ram_wr_addr)
);
