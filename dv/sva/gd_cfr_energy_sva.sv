// slot sum and snapshot of one stage's cancellation energy
module gd_cfr_energy_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        boundary,
    input logic [15:0] energy,
    input logic [31:0] slot_sum,
    input logic [31:0] snapshot
);

  localparam logic [15:0] ENERGY_MAX = 16'h8000;

  a_energy_bound :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) energy <= ENERGY_MAX);

  a_snapshot_hold :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n && !boundary |=> $stable(
      snapshot
  ));

  a_snapshot_load :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rst_n && boundary |=> snapshot == $past(
      slot_sum
  ));

  a_slot_start :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rst_n && boundary |=> slot_sum == 32'($past(
      energy
  )));

  // the sum only grows within a slot, and holds once saturated
  a_slot_grows :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rst_n && !boundary |=> slot_sum >= $past(
      slot_sum
  ));

  a_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(
      {boundary, energy, slot_sum, snapshot}
  ));

  c_snapshot_energy :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) boundary && slot_sum != 0);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) boundary ##1 boundary);

endmodule

bind gd_cfr_energy gd_cfr_energy_sva u_gd_cfr_energy_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .boundary(boundary),
    .energy  (energy_reg),
    .slot_sum(slot_sum_reg),
    .snapshot(snapshot_reg)
);
