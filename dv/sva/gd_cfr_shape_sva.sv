`include "gd_defs.vh"

module gd_cfr_shape_sva #(
    parameter int TAG_W = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             enable,
    input logic             start,
    input logic [TAG_W-1:0] tag,
    input logic             tap_valid,
    input logic             tap_stage,
    input logic [      5:0] tap_index,
    input logic [TAG_W-1:0] tap_tag,
    input logic             done,
    input logic [TAG_W-1:0] done_tag,
    input logic [      5:0] rd_tap
);

  // the done comes with the last tap of stage 2
  a_done_last_tap :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      done |-> tap_valid && tap_stage && tap_index == `GD_PULSE_STORED - 1 && done_tag == tap_tag);

  a_tap_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      tap_valid |-> tap_index < `GD_PULSE_STORED);

  a_rd_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rd_tap < `GD_PULSE_STORED);

  // nothing of an abandoned run leaves after its start or a cleared enable
  a_flush :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rst_n && (start || !enable) |=> !tap_valid && !done);

  // a write after a start carries the tag of that start
  a_tag_taken :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n && start |=> tap_tag == $past(
      tag
  ));

endmodule

bind gd_cfr_shape gd_cfr_shape_sva #(
    .TAG_W(`GD_SHAPE_TAG_W)
) u_gd_cfr_shape_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .enable   (s_enable),
    .start    (s_start),
    .tag      (s_tag),
    .tap_valid(m_tap_valid),
    .tap_stage(m_tap_stage),
    .tap_index(m_tap_index),
    .tap_tag  (m_tap_tag),
    .done     (m_done),
    .done_tag (m_done_tag),
    .rd_tap   (m_rd_tap)
);
