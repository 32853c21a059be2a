`include "gd_defs.vh"

module gd_top_loop_sva #(
    parameter int NUM_CHAINS = 64,
    parameter int NUM_OBS    = 1
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic [         NUM_CHAINS-1:0] s_ch_enable,
    input logic [         NUM_CHAINS-1:0] s_ch_dpd_en,
    input logic [         NUM_CHAINS-1:0] s_ch_adapt_en,
    input logic [         NUM_CHAINS-1:0] dpd_live,
    input logic [         NUM_CHAINS-1:0] s_mute,
    input logic [         NUM_CHAINS-1:0] s_fault_vec,
    input logic [         NUM_CHAINS-1:0] s_step_block,
    input logic [         NUM_CHAINS-1:0] elig_reg,
    input logic [            NUM_OBS-1:0] obs_pick,
    input logic [`GD_CHAIN_W*NUM_OBS-1:0] m_obs_chain,
    input logic [            NUM_OBS-1:0] s_vrd_ack,
    input logic [            NUM_OBS-1:0] s_vrd_go,
    input logic [`GD_CHAIN_W*NUM_OBS-1:0] m_vrd_chain,
    input logic [         NUM_CHAINS-1:0] s_rollback_done,
    input logic [         NUM_CHAINS-1:0] s_guard_flag,
    input logic [         NUM_CHAINS-1:0] m_in_flight,
    input logic [         NUM_CHAINS-1:0] verdict_vec,
    input logic [         NUM_CHAINS-1:0] flag_vec
);

  localparam int CHAIN_W = `GD_CHAIN_W;

  wire [NUM_CHAINS-1:0] ready = s_ch_enable & s_ch_dpd_en & s_ch_adapt_en & dpd_live & ~s_mute &
      ~s_fault_vec;

  // a chain whose step is building or ready is not eligible
  elig_with_step_block :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      rst_n
  ) |-> elig_reg == $past(
      ready & ~s_step_block
  ));

  // the scheduler decides a pick on the eligibility registered the cycle before
  logic [NUM_CHAINS-1:0] block_last;
  logic [NUM_CHAINS-1:0] block_before;

  always_ff @(posedge clk) begin
    block_last   <= s_step_block;
    block_before <= block_last;
  end

  for (genvar obs = 0; obs < NUM_OBS; obs++) begin : g_obs
    wire [CHAIN_W-1:0] chain = m_obs_chain[CHAIN_W*obs+:CHAIN_W];

    pick_not_blocked :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) obs_pick[obs] && $past(
        rst_n
    ) && $past(
        rst_n, 2
    ) |-> !block_before[chain])
    else $error("chain %0d picked with its step block high", chain);
  end

  // A verdict recheck is passed on only for a guard flag of a chain in flight whose verdict was
  // answered without a go in the cycle before, and never with a rollback of the chain taking
  // effect. Each guard flag reaches the scheduler in exactly one class, or not at all.
  logic [NUM_CHAINS-1:0] no_go;

  always_comb begin
    no_go = '0;
    for (int obs = 0; obs < NUM_OBS; obs++) begin
      if (s_vrd_ack[obs] && !s_vrd_go[obs]) no_go[int'(m_vrd_chain[CHAIN_W*obs+:CHAIN_W])] = 1'b1;
    end
  end

  verdict_recheck_cause :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      rst_n
  ) |-> (verdict_vec & ~(s_guard_flag & m_in_flight & $past(
      no_go & ~s_rollback_done
  ))) == '0);

  flag_one_class :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (verdict_vec & flag_vec) == '0 &&
      ((verdict_vec | flag_vec) & ~s_guard_flag) == '0);

  rollback_flag_needs_credit :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      rst_n
  ) |-> (s_guard_flag & $past(
      s_rollback_done
  ) & ~flag_vec) == '0);

endmodule

bind gd_top_loop gd_top_loop_sva #(
    .NUM_CHAINS(NUM_CHAINS),
    .NUM_OBS   (NUM_OBS)
) u_gd_top_loop_sva (
    .clk            (clk),
    .rst_n          (reset_n),
    .s_ch_enable    (s_ch_enable),
    .s_ch_dpd_en    (s_ch_dpd_en),
    .s_ch_adapt_en  (s_ch_adapt_en),
    .dpd_live       (dpd_live),
    .s_mute         (s_mute),
    .s_fault_vec    (s_fault_vec),
    .s_step_block   (s_step_block),
    .elig_reg       (elig_reg),
    .obs_pick       (obs_pick),
    .m_obs_chain    (m_obs_chain),
    .s_vrd_ack      (s_vrd_ack),
    .s_vrd_go       (s_vrd_go),
    .m_vrd_chain    (m_vrd_chain),
    .s_rollback_done(s_rollback_done),
    .s_guard_flag   (s_guard_flag),
    .m_in_flight    (m_in_flight),
    .verdict_vec    (verdict_vec),
    .flag_vec       (flag_vec)
);
