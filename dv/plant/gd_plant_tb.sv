`timescale 1ns / 1ps
`include "gd_defs.vh"

module gd_plant_tb;
  import gd_tb_pkg::*;
  import gd_top_tests_pkg::*;
  import gd_plant_pkg::*;
  import cfr_target_pkg::*;
  import loop_pkg::*;

  gd_tb_if tb_if ();

  initial tb_if.clk = 1'b0;
  always #1.356 tb_if.clk = ~tb_if.clk;

  gd_top #(
      .NUM_CHAINS(`GD_NUM_CHAINS),
      .NUM_OBS(`GD_NUM_OBS)
  ) dut (
      .clk(tb_if.clk),
      .rst_n(tb_if.rst_n),
      .s_tx_valid(tb_if.s_tx_valid),
      .s_tx_data(tb_if.s_tx_data),
      .m_tx_valid(tb_if.m_tx_valid),
      .m_tx_data(tb_if.m_tx_data),
      .s_obs_data(tb_if.s_obs_data),
      .m_obs_sel(tb_if.m_obs_sel),
      .m_obs_en(tb_if.m_obs_en),
      .slot_strobe(tb_if.slot_strobe),
      .dl_gate(tb_if.dl_gate),
      .s_apb_psel(tb_if.psel),
      .s_apb_penable(tb_if.penable),
      .s_apb_pwrite(tb_if.pwrite),
      .s_apb_paddr(tb_if.paddr),
      .s_apb_pwdata(tb_if.pwdata),
      .s_apb_pstrb(tb_if.pstrb),
      .s_apb_pprot(tb_if.pprot),
      .s_apb_prdata(tb_if.prdata),
      .s_apb_pready(tb_if.pready),
      .s_apb_pslverr(tb_if.pslverr),
      .m_axi_awid(tb_if.awid),
      .m_axi_awaddr(tb_if.awaddr),
      .m_axi_awlen(tb_if.awlen),
      .m_axi_awsize(tb_if.awsize),
      .m_axi_awburst(tb_if.awburst),
      .m_axi_awlock(tb_if.awlock),
      .m_axi_awcache(tb_if.awcache),
      .m_axi_awprot(tb_if.awprot),
      .m_axi_awqos(tb_if.awqos),
      .m_axi_awvalid(tb_if.awvalid),
      .m_axi_awready(tb_if.awready),
      .m_axi_wdata(tb_if.wdata),
      .m_axi_wstrb(tb_if.wstrb),
      .m_axi_wlast(tb_if.wlast),
      .m_axi_wvalid(tb_if.wvalid),
      .m_axi_wready(tb_if.wready),
      .m_axi_bid(tb_if.bid),
      .m_axi_bresp(tb_if.bresp),
      .m_axi_bvalid(tb_if.bvalid),
      .m_axi_bready(tb_if.bready),
      .m_axi_arid(tb_if.arid),
      .m_axi_araddr(tb_if.araddr),
      .m_axi_arlen(tb_if.arlen),
      .m_axi_arsize(tb_if.arsize),
      .m_axi_arburst(tb_if.arburst),
      .m_axi_arlock(tb_if.arlock),
      .m_axi_arcache(tb_if.arcache),
      .m_axi_arprot(tb_if.arprot),
      .m_axi_arqos(tb_if.arqos),
      .m_axi_arvalid(tb_if.arvalid),
      .m_axi_arready(tb_if.arready),
      .m_axi_rid(tb_if.rid),
      .m_axi_rdata(tb_if.rdata),
      .m_axi_rresp(tb_if.rresp),
      .m_axi_rlast(tb_if.rlast),
      .m_axi_rvalid(tb_if.rvalid),
      .m_axi_rready(tb_if.rready),
      .irq(tb_if.irq)
  );

  // the switch holds still while enabled and for the cycle after
  logic rst_n_q;
  always @(posedge tb_if.clk) rst_n_q <= tb_if.rst_n;

  for (genvar input_index = 0; input_index < `GD_NUM_OBS; input_index++) begin : g_switch
    switch_still_a :
    assert property (@(posedge tb_if.clk) disable iff (!tb_if.rst_n || !rst_n_q) !$stable(
        tb_if.m_obs_sel[6*input_index+:6]
    ) |-> !tb_if.m_obs_en[input_index] && !$past(
        tb_if.m_obs_en[input_index]
    ))
    else
      report_error($sformatf("observation select %0d moved with the switch enabled", input_index));
  end

  always @(posedge tb_if.clk)
    if (tb_if.cycle > tb_if.budget)
      $fatal(1, "watchdog: cycle budget of %0d exceeded", tb_if.budget);

  initial begin
    gd_env env;
    gd_sample_source source;
    gd_plant_link plant;
    gd_test test;
    cfr_target_test cfr;
    loop_test loop;
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "cfr_target";
    env = new(tb_if);
    source = new(tb_if);
    plant = new(tb_if, source);
    case (name)
      "cfr_target": begin
        cfr  = new(env, source, plant);
        test = cfr;
      end
      "loop": begin
        loop = new(env, source, plant);
        test = loop;
      end
      default: $fatal(1, "no test named %s", name);
    endcase
    start_env(env, source, plant);
    test.run();
    test.finish();
  end
endmodule
