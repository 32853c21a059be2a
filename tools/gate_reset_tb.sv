`include "gd_defs.vh"

// Gate-level reset check: every register starts unknown, the inputs are idle, and the
// control outputs must be known and at their reset values as the specification's reset
// rules give them, and stay known once rst_n is released.
module gate_reset_tb;
  localparam int Chains = `GD_NUM_CHAINS;
  localparam int Obs = `GD_NUM_OBS;
  // four reset edges at the registers, behind the stages of the reset tree
  localparam int ResetCycles = 4 + `GD_RESET_DELAY;
  localparam int RunCycles = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #2 clk = ~clk;

  logic m_tx_valid;
  logic [`GD_IQ_W*Chains-1:0] m_tx_data;
  logic [`GD_CHAIN_W*Obs-1:0] m_obs_sel;
  logic [Obs-1:0] m_obs_en;
  logic [31:0] s_apb_prdata;
  logic s_apb_pready;
  logic s_apb_pslverr;
  logic [`GD_AXI_ID_W-1:0] m_axi_awid;
  logic [`GD_AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awlock;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic [3:0] m_axi_awqos;
  logic m_axi_awvalid;
  logic [`GD_AXI_DATA_W-1:0] m_axi_wdata;
  logic [`GD_AXI_DATA_W/8-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_bready;
  logic [`GD_AXI_ID_W-1:0] m_axi_arid;
  logic [`GD_AXI_ADDR_W-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arlock;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic [3:0] m_axi_arqos;
  logic m_axi_arvalid;
  logic m_axi_rready;
  logic irq;

  gd_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_tx_valid(1'b0),
      .s_tx_data('0),
      .m_tx_valid(m_tx_valid),
      .m_tx_data(m_tx_data),
      .s_obs_data('0),
      .m_obs_sel(m_obs_sel),
      .m_obs_en(m_obs_en),
      .slot_strobe(1'b0),
      .dl_gate(1'b0),
      .s_temp_valid(1'b0),
      .s_temp_chain('0),
      .s_temp_value('0),
      .s_apb_psel(1'b0),
      .s_apb_penable(1'b0),
      .s_apb_pwrite(1'b0),
      .s_apb_paddr('0),
      .s_apb_pwdata('0),
      .s_apb_pstrb('0),
      .s_apb_pprot('0),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(1'b0),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(1'b0),
      .m_axi_bid('0),
      .m_axi_bresp('0),
      .m_axi_bvalid(1'b0),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(1'b0),
      .m_axi_rid('0),
      .m_axi_rdata('0),
      .m_axi_rresp('0),
      .m_axi_rlast(1'b0),
      .m_axi_rvalid(1'b0),
      .m_axi_rready(m_axi_rready),
      .irq(irq)
  );

  int errors = 0;

  task automatic expect_low(input string name, input logic [4095:0] value, input int width);
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      if (value[bit_index] !== 1'b0) begin
        $error("%s[%0d] is %b at %0t", name, bit_index, value[bit_index], $time);
        errors++;
        return;
      end
    end
  endtask

  task automatic expect_known(input string name, input logic [4095:0] value, input int width);
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      if ($isunknown(value[bit_index])) begin
        $error("%s[%0d] is unknown at %0t", name, bit_index, $time);
        errors++;
        return;
      end
    end
  endtask

  task automatic check_handshake(input bit known_only);
    if (known_only) begin
      expect_known("s_apb_pready", 4096'(s_apb_pready), 1);
      expect_known("m_tx_valid", 4096'(m_tx_valid), 1);
      expect_known("m_axi_awvalid", 4096'(m_axi_awvalid), 1);
      expect_known("m_axi_wvalid", 4096'(m_axi_wvalid), 1);
      expect_known("m_axi_arvalid", 4096'(m_axi_arvalid), 1);
      expect_known("m_axi_bready", 4096'(m_axi_bready), 1);
      expect_known("m_axi_rready", 4096'(m_axi_rready), 1);
    end else begin
      expect_low("s_apb_pready", 4096'(s_apb_pready), 1);
      expect_low("m_tx_valid", 4096'(m_tx_valid), 1);
      expect_low("m_axi_awvalid", 4096'(m_axi_awvalid), 1);
      expect_low("m_axi_wvalid", 4096'(m_axi_wvalid), 1);
      expect_low("m_axi_arvalid", 4096'(m_axi_arvalid), 1);
      expect_low("m_axi_bready", 4096'(m_axi_bready), 1);
      expect_low("m_axi_rready", 4096'(m_axi_rready), 1);
    end
  endtask

  initial begin
    // handshake outputs low before the first edge
    #1;
    check_handshake(0);

    // reset values after the first edges with rst_n low
    repeat (ResetCycles) @(negedge clk);
    check_handshake(0);
    expect_low("m_tx_data", 4096'(m_tx_data), $bits(m_tx_data));
    expect_low("m_obs_en", 4096'(m_obs_en), $bits(m_obs_en));
    expect_low("irq", 4096'(irq), 1);

    // known after release
    rst_n = 1'b1;
    repeat (RunCycles) begin
      @(negedge clk);
      check_handshake(1);
      expect_known("m_tx_data", 4096'(m_tx_data), $bits(m_tx_data));
      expect_known("m_obs_sel", 4096'(m_obs_sel), $bits(m_obs_sel));
      expect_known("m_obs_en", 4096'(m_obs_en), $bits(m_obs_en));
      expect_known("irq", 4096'(irq), 1);
      expect_known("s_apb_pslverr", 4096'(s_apb_pslverr), 1);
      expect_known("m_axi_wlast", 4096'(m_axi_wlast), 1);
    end

    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end
endmodule
