`include "gd_defs.vh"

module gd_regs_sva #(
    parameter int NUM_CHAINS = 64,
    parameter int HOLD       = 136,
    parameter int SYNTH_HOLD = 272
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     psel,
    input logic                     penable,
    input logic                     pwrite,
    input logic [             15:0] paddr,
    input logic                     pready,
    input logic                     pslverr,
    input logic                     slot_strobe,
    input logic                     requested,
    input logic                     pending,
    input logic                     bnd,
    input logic                     commit,
    input logic                     stat_req,
    input logic                     stat_clear,
    input logic                     init_sent,
    input logic                     init_room,
    input logic [             51:0] cfr_shadow,
    input logic [             27:0] temp_shadow,
    input logic [            527:0] pulse1_shadow,
    input logic [            527:0] pulse2_shadow,
    input logic [19*NUM_CHAINS-1:0] chain_view,
    input logic [             51:0] cfr_active,
    input logic [             27:0] temp_active,
    input logic [           1055:0] cpulse1_active,
    input logic [           1055:0] cpulse2_active,
    input logic [ 5*NUM_CHAINS-1:0] chain_ctrl_active,
    input logic [            232:0] shape_shadow,
    input logic                     shape_en,
    input logic                     stale
);

  localparam logic [15:0] ADDR_COMMIT = 16'h0008;

  logic commit_access;
  int   wait_cycles;

  assign commit_access = psel && pwrite && paddr[15:2] == ADDR_COMMIT[15:2];

  // cycles of the current access phase without PREADY
  always_ff @(posedge clk) begin
    if (!rst_n || !psel || pready) begin
      wait_cycles <= 0;
    end else if (penable) begin
      wait_cycles <= wait_cycles + 1;
    end
  end

  logic [18*NUM_CHAINS-1:0] chain_shadow;

  // drop the active dpd_en bit carried in each chain view
  always_comb begin
    for (int chain = 0; chain < NUM_CHAINS; chain++) begin
      chain_shadow[18*chain+:18] = chain_view[19*chain+:18];
    end
  end

  // In the top the manager drops PSEL in the first cycle of a reset at the pin, while this
  // unit enters reset two cycles later and may still answer. An access dropped before PREADY
  // is therefore left to the port checker of gd_top, which sees PREADY closed.
  logic open_reg;
  logic dropped_reg;
  logic dropped;

  assign dropped = dropped_reg || (open_reg && !psel);

  always_ff @(posedge clk) begin
    if (!rst_n || pready) begin
      open_reg    <= 1'b0;
      dropped_reg <= 1'b0;
    end else begin
      open_reg    <= psel;
      dropped_reg <= dropped;
    end
  end

  // apb handshake, never ready while reset is applied
  a_pready_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  a_pready_access :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) pready && !dropped |-> psel && penable);

  a_pslverr_ready :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) pslverr |-> pready);

  a_pready_pulse :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n && pready |=> !pready);

  // an init handed to the builder finds room in its queue, because nothing waits for it there
  a_init_room :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) init_sent |-> init_room);

  // shadow copies hold while a commit is pending
  a_shadow_stable :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n && pending |=> $stable(
      cfr_shadow
  ) && $stable(
      pulse1_shadow
  ) && $stable(
      pulse2_shadow
  ) && $stable(
      chain_shadow
  ) && $stable(
      temp_shadow
  ) && $stable(
      shape_shadow
  ));

  // the pulse is stale only while shaping is on, and no COMMIT write completes over it
  a_stale_en :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) stale |-> shape_en);

  a_commit_not_stale :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) commit_access && pready |-> !stale);

  // a COMMIT write waits at most the length of one synthesis
  a_commit_hold_bound :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      commit_access && penable |-> wait_cycles <= SYNTH_HOLD);

  // commit applied at the strobe after the request, pending held for the hold time
  a_commit_apply :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n && slot_strobe && requested |=> commit && bnd);

  a_commit_only_requested :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      rst_n
  ) && commit |-> $past(
      slot_strobe && requested
  ));

  a_pending_hold :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rst_n && slot_strobe && requested |=> pending [* (HOLD - 1)] ##1 !pending);

  // the cycle after a reset compares with reset values, so it is left out
  a_active_only_at_commit :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !commit && $past(
      rst_n
  ) |-> $stable(
      cfr_active
  ) && $stable(
      cpulse1_active
  ) && $stable(
      cpulse2_active
  ) && $stable(
      chain_ctrl_active
  ) && $stable(
      temp_active
  ));

  // status port requests are single pulses
  a_stat_req_pulse :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n && (stat_req || stat_clear) |=> !stat_req && !stat_clear);

  a_stat_req_clear :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !(stat_req && stat_clear));

endmodule

bind gd_regs gd_regs_sva #(
    .NUM_CHAINS(NUM_CHAINS),
    .HOLD      (`GD_COMMIT_HOLD),
    .SYNTH_HOLD(`GD_SHAPE_CYCLES)
) u_gd_regs_sva (
    .clk(clk),
    .rst_n(rst_n),
    .psel(s_apb_psel),
    .penable(s_apb_penable),
    .pwrite(s_apb_pwrite),
    .paddr(s_apb_paddr),
    .pready(s_apb_pready),
    .pslverr(s_apb_pslverr),
    .slot_strobe(slot_strobe),
    .requested(u_global.requested_reg),
    .pending(m_commit_pending),
    .bnd(m_bnd),
    .commit(m_commit),
    .stat_req(m_stat_req),
    .stat_clear(m_stat_clear),
    .init_sent(m_cmd_valid && m_cmd_bits[`GD_CMD_INIT]),
    .init_room(s_cmd_init_ready),
    .cfr_shadow({
      u_global.thr1_shadow_reg,
      u_global.thr2_shadow_reg,
      u_global.win_shadow_reg,
      u_global.clip_shadow_reg
    }),
    .temp_shadow({
      u_global.temp_base_shadow_reg, u_global.temp_step_shadow_reg, u_global.temp_hyst_shadow_reg
    }),
    .pulse1_shadow(u_global.u_pulse1.shadow_reg),
    .pulse2_shadow(u_global.u_pulse2.shadow_reg),
    .chain_view(u_chains.chain_view),
    .cfr_active({m_cfr_thr1, m_cfr_thr2, m_cfr_win2, m_cfr_win1, m_clip_level}),
    .temp_active({m_temp_base, m_temp_step, m_temp_hyst}),
    .cpulse1_active(m_cpulse1),
    .cpulse2_active(m_cpulse2),
    .chain_ctrl_active({m_ch_enable, m_ch_cfr_en, m_ch_dpd_en, m_ch_adapt_en, m_ch_temp_en}),
    .shape_shadow({u_shape.shape_en_reg, u_shape.carriers}),
    .shape_en(u_shape.shape_en_reg),
    .stale(u_shape.stale_reg)
);
