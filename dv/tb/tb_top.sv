`include "gd_defs.vh"

module tb_top;
  import gd_tb_pkg::*;
  import gd_top_tests_pkg::*;

  gd_tb_if tb_if ();

  initial tb_if.clk = 1'b0;
  always #1 tb_if.clk = ~tb_if.clk;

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

  // port rules, from the first reset on
  // the checks start one cycle after the first reset ends, from sampled registers, so that
  // the random values before the first clock edge are never judged
  logic rst_n_q = 1'b0;
  logic reset_seen = 1'b0;
  logic checking = 1'b0;
  always @(posedge tb_if.clk) begin
    rst_n_q <= tb_if.rst_n;
    if (!tb_if.rst_n) reset_seen <= 1'b1;
    checking <= reset_seen && rst_n_q && tb_if.rst_n;
  end

  wire ports_quiet = !tb_if.pready && !tb_if.m_tx_valid && tb_if.m_tx_data == '0
      && tb_if.m_obs_en == '0 && !tb_if.irq && !tb_if.awvalid && !tb_if.wvalid && !tb_if.bready
      && !tb_if.arvalid && !tb_if.rready;
  wire aw_fields_ok = tb_if.awid == 0 && tb_if.awsize == 3'd4 && tb_if.awburst == 2'b01
      && !tb_if.awlock && tb_if.awcache == 0 && tb_if.awprot == 0 && tb_if.awqos == 0;
  wire ar_fields_ok = tb_if.arid == 0 && tb_if.arsize == 3'd4 && tb_if.arburst == 2'b01
      && !tb_if.arlock && tb_if.arcache == 0 && tb_if.arprot == 0 && tb_if.arqos == 0;
  wire [39:0] aw_payload = {tb_if.awaddr, tb_if.awlen};
  wire [39:0] ar_payload = {tb_if.araddr, tb_if.arlen};
  wire [144:0] w_payload = {tb_if.wdata, tb_if.wstrb, tb_if.wlast};
  logic aw_waiting;
  logic w_waiting;
  logic ar_waiting;
  logic [39:0] aw_payload_q;
  logic [39:0] ar_payload_q;
  logic [144:0] w_payload_q;

  always @(posedge tb_if.clk) begin
    aw_waiting <= tb_if.awvalid && !tb_if.awready;
    w_waiting <= tb_if.wvalid && !tb_if.wready;
    ar_waiting <= tb_if.arvalid && !tb_if.arready;
    aw_payload_q <= aw_payload;
    ar_payload_q <= ar_payload;
    w_payload_q <= w_payload;
  end

  property held_until_ready(waiting, valid, payload, payload_q);
    @(posedge tb_if.clk) disable iff (!tb_if.rst_n)
    checking && waiting |-> valid && payload == payload_q;
  endproperty

  property fixed_fields(valid, fields_ok);
    @(posedge tb_if.clk) disable iff (!tb_if.rst_n) checking && valid |-> fields_ok;
  endproperty

  reset_quiet_a :
  assert property (@(posedge tb_if.clk) !tb_if.rst_n |=> ports_quiet)
  else report_error("an output port is active one cycle into reset");

  aw_stable_a :
  assert property (held_until_ready(aw_waiting, tb_if.awvalid, aw_payload, aw_payload_q))
  else report_error("AW changed before it was accepted");

  w_stable_a :
  assert property (held_until_ready(w_waiting, tb_if.wvalid, w_payload, w_payload_q))
  else report_error("W changed before it was accepted");

  ar_stable_a :
  assert property (held_until_ready(ar_waiting, tb_if.arvalid, ar_payload, ar_payload_q))
  else report_error("AR changed before it was accepted");

  aw_fields_a :
  assert property (fixed_fields(tb_if.awvalid, aw_fields_ok))
  else report_error("AW fixed fields");

  ar_fields_a :
  assert property (fixed_fields(tb_if.arvalid, ar_fields_ok))
  else report_error("AR fixed fields");

  for (genvar input_index = 0; input_index < `GD_NUM_OBS; input_index++) begin : g_switch
    wire [5:0] select = tb_if.m_obs_sel[6*input_index+:6];
    wire enable = tb_if.m_obs_en[input_index];
    logic [5:0] select_q;
    logic enable_q;

    always @(posedge tb_if.clk) begin
      select_q <= select;
      enable_q <= enable;
    end

    switch_still_a :
    assert property (@(posedge tb_if.clk) disable iff (!tb_if.rst_n)
        checking && select != select_q |-> !enable && !enable_q)
    else
      report_error($sformatf("observation select %0d moved with the switch enabled", input_index));
  end

  // cycle watchdog
  always @(posedge tb_if.clk)
    if (tb_if.cycle > tb_if.budget)
      $fatal(1, "watchdog: cycle budget of %0d exceeded", tb_if.budget);

  initial begin
    gd_env  env;
    gd_test test;
    string  name;
    if (!$value$plusargs("TEST=%s", name)) name = "bypass_datapath";
    env  = new(tb_if);
    test = gd_make_test(name, env);
    if (test == null) $fatal(1, "no test named %s", name);
    env.start();
    test.run();
    test.finish();
  end
endmodule
