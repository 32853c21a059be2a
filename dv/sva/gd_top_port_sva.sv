`include "gd_defs.vh"

module gd_top_port_sva (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        m_tx_valid,
    input logic                        s_apb_psel,
    input logic                        s_apb_penable,
    input logic                        s_apb_pready,
    input logic [    `GD_AXI_ID_W-1:0] m_axi_awid,
    input logic [  `GD_AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [                 7:0] m_axi_awlen,
    input logic [                 2:0] m_axi_awsize,
    input logic [                 1:0] m_axi_awburst,
    input logic                        m_axi_awvalid,
    input logic                        m_axi_awready,
    input logic [  `GD_AXI_DATA_W-1:0] m_axi_wdata,
    input logic [`GD_AXI_DATA_W/8-1:0] m_axi_wstrb,
    input logic                        m_axi_wlast,
    input logic                        m_axi_wvalid,
    input logic                        m_axi_wready,
    input logic                        m_axi_bready,
    input logic [    `GD_AXI_ID_W-1:0] m_axi_arid,
    input logic [  `GD_AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [                 7:0] m_axi_arlen,
    input logic [                 2:0] m_axi_arsize,
    input logic [                 1:0] m_axi_arburst,
    input logic                        m_axi_arvalid,
    input logic                        m_axi_arready,
    input logic                        m_axi_rready
);

  // The pin's reset reaches the registers two stages late, so the ports stay closed from the
  // first cycle of a reset to the third cycle after it.
  logic [2:0] rst_n_history;
  logic       ports_closed;
  logic       handshakes_low;

  always_ff @(posedge clk) begin
    rst_n_history <= {rst_n_history[1:0], rst_n};
  end

  assign ports_closed = !rst_n || !(&rst_n_history);
  assign handshakes_low = !s_apb_pready && !m_tx_valid && !m_axi_awvalid && !m_axi_wvalid &&
      !m_axi_bready && !m_axi_arvalid && !m_axi_rready;

  a_ports_closed :
  assert property (@(posedge clk) ports_closed |-> handshakes_low);

  // apb
  a_pready_access :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) s_apb_pready |-> s_apb_psel && s_apb_penable);

  a_pready_pulse :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n && s_apb_pready |=> !s_apb_pready);

  // axi valid held with a stable payload until ready
  a_aw_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n && m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ));

  a_w_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n && m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  a_ar_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n && m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ));

endmodule

bind gd_top gd_top_port_sva u_gd_top_port_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_tx_valid   (m_tx_valid),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pready (s_apb_pready),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bready (m_axi_bready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rready (m_axi_rready)
);
