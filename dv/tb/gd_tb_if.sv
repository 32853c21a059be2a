`include "gd_defs.vh"

interface gd_tb_if;
  localparam int Chains = `GD_NUM_CHAINS;
  localparam int Obs = `GD_NUM_OBS;

  logic clk;
  logic rst_n;

  // transmit and observation
  logic s_tx_valid;
  logic [32*Chains-1:0] s_tx_data;
  logic m_tx_valid;
  logic [32*Chains-1:0] m_tx_data;
  logic [32*Obs-1:0] s_obs_data;
  logic [6*Obs-1:0] m_obs_sel;
  logic [Obs-1:0] m_obs_en;
  logic slot_strobe;
  logic dl_gate;

  // temperature readings, none unless a test drives them
  logic s_temp_valid = 1'b0;
  logic [5:0] s_temp_chain = '0;
  logic [11:0] s_temp_value = '0;

  // apb
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  // axi write
  logic [3:0] awid;
  logic [31:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic awvalid;
  logic awready;
  logic [127:0] wdata;
  logic [15:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [3:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;

  // axi read
  logic [3:0] arid;
  logic [31:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [3:0] arqos;
  logic arvalid;
  logic arready;
  logic [3:0] rid;
  logic [127:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  logic irq;

  // values at the last rising edge, read by the classes at the falling edge
  longint cycle = -1;
  longint budget = 1000000;
  logic rst_n_s;

  // rst_n at the last edges, newest in bit 0: the registers see the oldest, and every port is
  // closed while any of them is low. The edges before time zero are unknown.
  logic [`GD_RESET_DELAY:0] rst_n_past_s = 'x;
  logic s_tx_valid_s;
  logic [32*Chains-1:0] s_tx_data_s;
  logic m_tx_valid_s;
  logic [32*Chains-1:0] m_tx_data_s;
  logic [32*Obs-1:0] s_obs_data_s;
  logic [6*Obs-1:0] m_obs_sel_s;
  logic [Obs-1:0] m_obs_en_s;
  logic slot_strobe_s;
  logic dl_gate_s;
  logic s_temp_valid_s;
  logic [5:0] s_temp_chain_s;
  logic [11:0] s_temp_value_s;
  logic psel_s;
  logic penable_s;
  logic pwrite_s;
  logic [15:0] paddr_s;
  logic [31:0] pwdata_s;
  logic [3:0] pstrb_s;
  logic [31:0] prdata_s;
  logic pready_s;
  logic pslverr_s;
  logic [31:0] awaddr_s;
  logic [7:0] awlen_s;
  logic awvalid_s;
  logic awready_s;
  logic [127:0] wdata_s;
  logic [15:0] wstrb_s;
  logic wlast_s;
  logic wvalid_s;
  logic wready_s;
  logic bvalid_s;
  logic bready_s;
  logic [31:0] araddr_s;
  logic [7:0] arlen_s;
  logic arvalid_s;
  logic arready_s;
  logic rvalid_s;
  logic rready_s;
  logic irq_s;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_n_s <= rst_n;
    rst_n_past_s <= {rst_n_past_s[`GD_RESET_DELAY-1:0], rst_n};
    s_tx_valid_s <= s_tx_valid;
    s_tx_data_s <= s_tx_data;
    m_tx_valid_s <= m_tx_valid;
    m_tx_data_s <= m_tx_data;
    s_obs_data_s <= s_obs_data;
    m_obs_sel_s <= m_obs_sel;
    m_obs_en_s <= m_obs_en;
    slot_strobe_s <= slot_strobe;
    dl_gate_s <= dl_gate;
    s_temp_valid_s <= s_temp_valid;
    s_temp_chain_s <= s_temp_chain;
    s_temp_value_s <= s_temp_value;
    psel_s <= psel;
    penable_s <= penable;
    pwrite_s <= pwrite;
    paddr_s <= paddr;
    pwdata_s <= pwdata;
    pstrb_s <= pstrb;
    prdata_s <= prdata;
    pready_s <= pready;
    pslverr_s <= pslverr;
    awaddr_s <= awaddr;
    awlen_s <= awlen;
    awvalid_s <= awvalid;
    awready_s <= awready;
    wdata_s <= wdata;
    wstrb_s <= wstrb;
    wlast_s <= wlast;
    wvalid_s <= wvalid;
    wready_s <= wready;
    bvalid_s <= bvalid;
    bready_s <= bready;
    araddr_s <= araddr;
    arlen_s <= arlen;
    arvalid_s <= arvalid;
    arready_s <= arready;
    rvalid_s <= rvalid;
    rready_s <= rready;
    irq_s <= irq;
  end
endinterface
