`include "gd_defs.vh"

module gd_tb_dut (
    gd_tb_if tb_if
);
  import gd_tb_pkg::*;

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
      .s_temp_valid(tb_if.s_temp_valid),
      .s_temp_chain(tb_if.s_temp_chain),
      .s_temp_value(tb_if.s_temp_value),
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

  // port rules
  // The registers see rst_n through the stages of the reset tree and take their reset values
  // one edge after that, so every port stays closed until rst_n has been high at that many
  // edges. The checks start one cycle after the first reset has reached the registers, so that
  // the random values before the first clock edge are never judged.
  localparam int ResetDelay = `GD_RESET_DELAY;
  logic [ResetDelay:0] reset_recent = '1;
  logic rst_n_q = 1'b0;
  logic reset_seen = 1'b0;
  logic checking = 1'b0;
  wire ports_closed = !tb_if.rst_n || |reset_recent;
  always @(posedge tb_if.clk) begin
    reset_recent <= {reset_recent[ResetDelay-1:0], !tb_if.rst_n};
    rst_n_q <= tb_if.rst_n;
    if (!tb_if.rst_n) reset_seen <= 1'b1;
    checking <= reset_seen && tb_if.rst_n && !(|reset_recent);
  end

  wire handshakes_low = !tb_if.pready && !tb_if.m_tx_valid && !tb_if.awvalid && !tb_if.wvalid
      && !tb_if.bready && !tb_if.arvalid && !tb_if.rready;
  wire ports_quiet = handshakes_low && tb_if.m_tx_data == '0 && tb_if.m_obs_en == '0 && !tb_if.irq;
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
    checking && waiting |-> valid && payload === payload_q;
  endproperty

  property fixed_fields(valid, fields_ok);
    @(posedge tb_if.clk) disable iff (!tb_if.rst_n) checking && valid |-> fields_ok;
  endproperty

  // handshakes follow rst_n without a clock edge and stay low until the registers have left
  // reset, the other outputs take their reset values one edge after the tree's last stage
  reset_handshake_a :
  assert property (@(posedge tb_if.clk) ports_closed |-> handshakes_low)
  else
    report_error($sformatf(
                 "cycle %0d with the ports closed by reset: pready %b m_tx_valid %b awvalid %b wvalid %b bready %b arvalid %b rready %b",
                 tb_if.cycle,
                 $sampled(
                     tb_if.pready
                 ),
                 $sampled(
                     tb_if.m_tx_valid
                 ),
                 $sampled(
                     tb_if.awvalid
                 ),
                 $sampled(
                     tb_if.wvalid
                 ),
                 $sampled(
                     tb_if.bready
                 ),
                 $sampled(
                     tb_if.arvalid
                 ),
                 $sampled(
                     tb_if.rready
                 )
                 ));

  reset_quiet_a :
  assert property (@(posedge tb_if.clk) !tb_if.rst_n |-> ##(ResetDelay+1) ports_quiet)
  else report_error($sformatf("an output port is active %0d cycles into reset", ResetDelay + 1));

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

  // cover points, from the ports and from the registers as the bus shows them
  localparam int KindIdentity = 0;
  localparam int KindCommit = 1;
  localparam int KindCfr = 2;
  localparam int KindControl = 3;
  localparam int KindDmaCmd = 4;
  localparam int KindIrqStatus = 5;
  localparam int KindStatus = 6;
  localparam int KindPulse = 7;
  localparam int KindChCtrl = 8;
  localparam int KindChEnv = 9;
  localparam int KindChCmd = 10;
  localparam int KindChStatus = 11;
  localparam int KindChCount = 12;
  localparam int KindUnmapped = 13;

  localparam int ResultLowDrive = 2;
  localparam int ResultRank = 3;
  localparam bit [31:0] MinDriveReset = 32'h0010_0000;

  // an event counts as mid-capture only when the switch opens soon after it, as an abort does
  localparam longint UplinkWindow = 256;
  localparam longint DisableWindow = 32 + 96 + 256;
  localparam longint BuildingRecent = 64;

  function automatic int access_kind(bit [15:0] addr);
    bit [15:0] word = addr & 16'hfffc;
    int chain = int'(word - 16'h1000) / 64;
    bit [5:0] offset = word[5:0];
    if (word >= 16'h1000) begin
      if (chain >= `GD_NUM_CHAINS) return KindUnmapped;
      case (offset)
        6'h00: return KindChCtrl;
        6'h04: return KindChEnv;
        6'h08: return KindChCmd;
        6'h0c, 6'h10, 6'h20: return KindChStatus;
        6'h14, 6'h18, 6'h1c, 6'h24, 6'h28: return KindChCount;
        default: return KindUnmapped;
      endcase
    end
    if (word >= 16'h400 && word <= 16'h480) return KindPulse;
    if (word >= 16'h500 && word <= 16'h580) return KindPulse;
    case (word)
      16'h000, 16'h004, 16'h00c, 16'h06c: return KindIdentity;
      16'h008: return KindCommit;
      16'h010, 16'h014, 16'h018, 16'h01c: return KindCfr;
      16'h020, 16'h024, 16'h028, 16'h030, 16'h034, 16'h038, 16'h040, 16'h044, 16'h048, 16'h04c,
          16'h060, 16'h064, 16'h074:
      return KindControl;
      16'h068: return KindDmaCmd;
      16'h070: return KindIrqStatus;
      16'h078, 16'h080, 16'h084: return KindStatus;
      default: return KindUnmapped;
    endcase
  endfunction

  function automatic bit [31:0] merge_lanes(bit [31:0] old_value, bit [31:0] data, bit [3:0] strb);
    for (int lane = 0; lane < 4; lane++) if (strb[lane]) old_value[8*lane+:8] = data[8*lane+:8];
    return old_value;
  endfunction

  wire apb_done = tb_if.rst_n && tb_if.psel && tb_if.penable && tb_if.pready;
  wire [15:0] apb_word = tb_if.paddr & 16'hfffc;
  wire apb_chain_reg = apb_word >= 16'h1000 && int'(apb_word - 16'h1000) / 64 < `GD_NUM_CHAINS;
  wire [5:0] apb_chain = 6'((apb_word - 16'h1000) / 64);
  wire [5:0] apb_offset = apb_word[5:0];
  wire apb_accepted_write = apb_done && tb_if.pwrite && !tb_if.pslverr;

  // register copies kept from the bus
  logic [15:0] settle;
  logic commit_waiting;
  logic [`GD_NUM_CHAINS-1:0] enable_shadow;
  logic [`GD_NUM_CHAINS-1:0] enable_active;
  logic [1:0] shadow_state[`GD_NUM_CHAINS];
  longint building_seen[`GD_NUM_CHAINS];
  logic [31:0] min_drive;
  longint uplink_event[`GD_NUM_OBS];
  longint disable_event[`GD_NUM_OBS];
  longint enabled_cycles[`GD_NUM_OBS];
  longint since_commit;
  logic dl_gate_q;
  logic [31:0] irq_read;
  logic [31:0] status_read;

  // sampled values
  int apb_kind;
  bit apb_write;
  bit apb_error;
  int commit_offset;
  bit commit_applied;
  int reset_length;
  bit reset_traffic;
  bit reset_apb;
  bit reset_axi;
  int read_length;
  bit read_at_page_end;
  bit [1:0] read_resp;
  bit [1:0] write_resp;
  int pick_select;
  bit [2:0] result;
  bit [1:0] shadow;
  bit judged;
  bit active_valid;
  bit last_good_valid;
  bit muted;
  bit faulted;
  bit probation;
  bit stale;
  bit refused;
  bit renewed;
  int corner;

  localparam int CornerCommitInStrobe = 0;
  localparam int CornerDisableMidCapture = 1;
  localparam int CornerUplinkMidCapture = 2;
  localparam int CornerRollbackWhileBuilding = 3;
  localparam int CornerRankNoUpdate = 4;
  localparam int CornerLowDriveNoUpdate = 5;

  covergroup apb_cg;
    kind_cp: coverpoint apb_kind {bins kind[] = {[KindIdentity : KindUnmapped]};}
    write_cp: coverpoint apb_write;
    error_cp: coverpoint apb_error;
    kind_write_error: cross kind_cp, write_cp, error_cp;
  endgroup

  covergroup commit_cg;
    offset_cp: coverpoint commit_offset {
      bins strobe_cycle = {0}; bins cycle_before = {1}; bins earlier = {[2 : $]};
    }
    applied_cp: coverpoint commit_applied;
    offset_applied: cross offset_cp, applied_cp;
  endgroup

  covergroup reset_cg;
    length_cp: coverpoint reset_length {
      bins one = {1};
      bins short_reset = {[2 : 4]};
      bins long_reset = {[5 : 12]};
      bins longer = {[13 : $]};
    }
    traffic_cp: coverpoint reset_traffic;
    apb_cp: coverpoint reset_apb;
    axi_cp: coverpoint reset_axi;
    length_traffic: cross length_cp, traffic_cp;
  endgroup

  covergroup axi_read_cg;
    length_cp: coverpoint read_length {bins beats[] = {[1 : 16]};}
    page_end_cp: coverpoint read_at_page_end;
  endgroup

  covergroup axi_resp_cg;
    read_cp: coverpoint read_resp {bins okay = {0}; bins slverr = {2}; bins decerr = {3};}
  endgroup

  covergroup axi_write_cg;
    write_cp: coverpoint write_resp {bins okay = {0}; bins slverr = {2}; bins decerr = {3};}
  endgroup

  covergroup switch_cg;
    select_cp: coverpoint pick_select {bins chain[] = {[0 : `GD_NUM_CHAINS - 1]};}
  endgroup

  covergroup status_cg;
    shadow_cp: coverpoint shadow {bins empty = {0}; bins building = {1}; bins ready = {2};}
    result_cp: coverpoint result;
    judged_cp: coverpoint judged;
    active_cp: coverpoint active_valid;
    last_good_cp: coverpoint last_good_valid;
    muted_cp: coverpoint muted;
    faulted_cp: coverpoint faulted;
    probation_cp: coverpoint probation;
    stale_cp: coverpoint stale;
    refused_cp: coverpoint refused;
    renewed_cp: coverpoint renewed;
    roles: cross shadow_cp, active_cp, judged_cp, last_good_cp;
    probation_muted: cross probation_cp, muted_cp;
  endgroup

  covergroup irq_cg;
    fault_cp: coverpoint irq_read[0] {bins set = {1};}
    dma_done_cp: coverpoint irq_read[1] {bins set = {1};}
    dma_error_cp: coverpoint irq_read[2] {bins set = {1};}
    rollback_cp: coverpoint irq_read[3] {bins set = {1};}
    commit_cp: coverpoint irq_read[4] {bins set = {1};}
    swap_cp: coverpoint irq_read[5] {bins set = {1};}
    withheld_cp: coverpoint irq_read[6] {bins set = {1};}
    renewed_cp: coverpoint irq_read[7] {bins set = {1};}
    temp_hold_cp: coverpoint irq_read[8] {bins set = {1};}
  endgroup

  covergroup corner_cg;
    corner_cp: coverpoint corner {
      bins commit_in_strobe = {CornerCommitInStrobe};
      bins disable_mid_capture = {CornerDisableMidCapture};
      bins uplink_mid_capture = {CornerUplinkMidCapture};
      bins rollback_while_building = {CornerRollbackWhileBuilding};
      bins rank_no_update = {CornerRankNoUpdate};
      bins low_drive_no_update = {CornerLowDriveNoUpdate};
    }
  endgroup

  // temperature steps, from CH_TSTAT and CH_TEMP reads and the events around them
  localparam int TempStepAbsolute = 0;
  localparam int TempStepDelta = 1;
  localparam int TempHoldRollback = 2;
  localparam int TempHoldBound = 3;
  localparam int TempRollbackWaiting = 4;
  localparam int TempRollbackStarted = 5;
  localparam int TempJobWaiting = 6;
  localparam int TempJobStarted = 7;
  localparam int TempLoadWhileDue = 8;
  localparam int TempTableLoadStep = 9;
  localparam int TempSaveStarted = 10;
  localparam int TempStrobeWaiting = 11;
  localparam int TempStrobeStarted = 12;
  localparam int TempCommitWaiting = 13;
  localparam int TempCommitStarted = 14;
  localparam int TempReadingAtStart = 15;
  localparam int TempClearInWrite = 16;
  localparam longint TempRecent = 256;
  localparam longint PointWriteWindow = 400;
  localparam int ImageBeats = 20;

  bit [2:0] step_result;
  bit step_due;
  bit step_queued;
  bit step_started;
  bit step_hold;
  bit step_held;
  int temp_corner;

  covergroup temp_cg;
    result_cp: coverpoint step_result {bins result[] = {[0 : 5]};}
    due_cp: coverpoint step_due;
    queued_cp: coverpoint step_queued;
    started_cp: coverpoint step_started;
    hold_cp: coverpoint step_hold;
    held_cp: coverpoint step_held;
    hold_result: cross hold_cp, result_cp;
  endgroup

  covergroup temp_corner_cg;
    temp_corner_cp: coverpoint temp_corner {
      bins step_absolute = {TempStepAbsolute};
      bins step_delta = {TempStepDelta};
      bins hold_rollback = {TempHoldRollback};
      bins hold_bound = {TempHoldBound};
      bins rollback_step_waiting = {TempRollbackWaiting};
      bins rollback_step_started = {TempRollbackStarted};
      bins init_or_image_step_waiting = {TempJobWaiting};
      bins init_or_image_step_started = {TempJobStarted};
      bins load_while_due = {TempLoadWhileDue};
      bins table_load_step = {TempTableLoadStep};
      bins save_step_started = {TempSaveStarted};
      bins strobe_step_waiting = {TempStrobeWaiting};
      bins strobe_step_started = {TempStrobeStarted};
      bins commit_step_waiting = {TempCommitWaiting};
      bins commit_step_started = {TempCommitStarted};
      bins reading_at_step_start = {TempReadingAtStart};
      bins clear_in_point_write = {TempClearInWrite};
    }
  endgroup

  apb_cg apb_cov = new;
  commit_cg commit_cov = new;
  reset_cg reset_cov = new;
  axi_read_cg axi_read_cov = new;
  axi_resp_cg axi_resp_cov = new;
  axi_write_cg axi_write_cov = new;
  switch_cg switch_cov = new;
  status_cg status_cov = new;
  irq_cg irq_cov = new;
  corner_cg corner_cov = new;
  temp_cg temp_cov = new;
  temp_corner_cg temp_corner_cov = new;

  task automatic hit_corner(int which);
    corner = which;
    corner_cov.sample();
  endtask

  task automatic hit_temp_corner(int which);
    temp_corner = which;
    temp_corner_cov.sample();
  endtask

  // step state of every chain as the bus last showed it
  logic [31:0] tstat_seen[`GD_NUM_CHAINS];
  longint tstat_cycle[`GD_NUM_CHAINS];
  logic [11:0] set_temp_seen[`GD_NUM_CHAINS];
  logic [`GD_NUM_CHAINS-1:0] load_waiting;
  logic [7:0] dma_done_seen;
  int reading_run[`GD_NUM_CHAINS];
  logic [19:0] grid_shadow;
  logic [19:0] grid_active;
  bit table_beats_counting;
  int table_beats;
  longint point_write_end;

  function automatic bit recent_tstat(int chain, int bit_index);
    return tstat_cycle[chain] >= 0 && tb_if.cycle - tstat_cycle[chain] <= TempRecent
        && tstat_seen[chain][bit_index];
  endfunction

  always @(posedge tb_if.clk) begin
    if (!tb_if.rst_n) begin
      foreach (tstat_seen[c]) begin
        tstat_seen[c] <= '0;
        tstat_cycle[c] <= -1;
        set_temp_seen[c] <= 12'h800;
        reading_run[c] <= 0;
      end
      load_waiting <= '0;
      grid_shadow <= 20'h70ec0;
      grid_active <= 20'h70ec0;
      table_beats_counting <= 1'b0;
      point_write_end <= -1;
    end else begin
      foreach (reading_run[c])
      reading_run[c] <= tb_if.s_temp_valid && int'(tb_if.s_temp_chain) == c ? reading_run[c] + 1 : 0;
      if (apb_accepted_write && apb_word == 16'h050)
        grid_shadow <= 20'(merge_lanes(
            {12'd0, grid_shadow}, tb_if.pwdata, tb_if.pstrb
        ) & 32'h000f0fff);
      if (tb_if.slot_strobe && commit_waiting) grid_active <= grid_shadow;
      if (tb_if.rvalid && tb_if.rready && table_beats_counting) begin
        table_beats <= table_beats + 1;
        if (table_beats + 1 == ImageBeats) begin
          table_beats_counting <= 1'b0;
          point_write_end <= tb_if.cycle + PointWriteWindow;
        end
      end
      if (apb_accepted_write && apb_word == 16'h068) begin
        if ((tb_if.pwdata[2:0] == 3'd1 || tb_if.pwdata[2:0] == 3'd4)
            && int'(tb_if.pwdata[13:8]) < `GD_NUM_CHAINS)
          load_waiting[tb_if.pwdata[13:8]] <= 1'b1;
        if (tb_if.pwdata[2:0] == 3'd4) begin
          table_beats_counting <= 1'b1;
          table_beats <= 0;
        end
      end
      if (apb_done && !tb_if.pwrite && apb_word == 16'h06c) begin
        if (tb_if.prdata[31:24] != dma_done_seen) load_waiting <= '0;
        dma_done_seen <= tb_if.prdata[31:24];
      end
      if (apb_done && !tb_if.pwrite && apb_chain_reg && apb_offset == 6'h2c)
        set_temp_seen[apb_chain] <= tb_if.prdata[23:12];
      if (apb_done && !tb_if.pwrite && apb_chain_reg && apb_offset == 6'h30) begin
        tstat_seen[apb_chain]  <= tb_if.prdata;
        tstat_cycle[apb_chain] <= tb_if.cycle;
      end
    end
  end

  always @(posedge tb_if.clk) begin
    if (apb_done && !tb_if.pwrite && apb_chain_reg && apb_offset == 6'h30) begin
      step_due = tb_if.prdata[0];
      step_queued = tb_if.prdata[1];
      step_started = tb_if.prdata[2];
      step_hold = tb_if.prdata[3];
      step_held = tb_if.prdata[4];
      step_result = tb_if.prdata[7:5];
      temp_cov.sample();
      if (step_started && !tstat_seen[apb_chain][2]) begin
        hit_temp_corner(set_temp_seen[apb_chain] == 12'h800 ? TempStepAbsolute : TempStepDelta);
        if (reading_run[apb_chain] >= 8) hit_temp_corner(TempReadingAtStart);
      end
      if (step_hold && !tstat_seen[apb_chain][3])
        hit_temp_corner(step_result == 3'd2 ? TempHoldBound : TempHoldRollback);
      if (step_due && !step_queued && !step_started && load_waiting[apb_chain])
        hit_temp_corner(TempLoadWhileDue);
    end
    if (apb_accepted_write && apb_chain_reg && apb_offset == 6'h08) begin
      if (tb_if.pwdata[1] && recent_tstat(apb_chain, 1)) hit_temp_corner(TempRollbackWaiting);
      if (tb_if.pwdata[1] && recent_tstat(apb_chain, 2)) hit_temp_corner(TempRollbackStarted);
      if (tb_if.pwdata[0] && recent_tstat(apb_chain, 1)) hit_temp_corner(TempJobWaiting);
      if (tb_if.pwdata[0] && recent_tstat(apb_chain, 2)) hit_temp_corner(TempJobStarted);
      if (tb_if.pwdata[4] && recent_tstat(apb_chain, 2)) hit_temp_corner(TempSaveStarted);
    end
    if (apb_accepted_write && apb_word == 16'h068 && tb_if.pwdata[2:0] inside {3'd1, 3'd4}) begin
      automatic int chain = int'(tb_if.pwdata[13:8]);
      if (chain < `GD_NUM_CHAINS) begin
        if (tb_if.pwdata[2:0] == 3'd4 && (recent_tstat(chain, 1) || recent_tstat(chain, 2)))
          hit_temp_corner(TempTableLoadStep);
        if (tb_if.pwdata[2:0] == 3'd1 && recent_tstat(chain, 1)) hit_temp_corner(TempJobWaiting);
        if (tb_if.pwdata[2:0] == 3'd1 && recent_tstat(chain, 2)) hit_temp_corner(TempJobStarted);
      end
    end
    if (tb_if.rst_n && tb_if.slot_strobe) begin
      for (int c = 0; c < `GD_NUM_CHAINS; c++) begin
        if (recent_tstat(c, 1))
          hit_temp_corner(commit_waiting ? TempCommitWaiting : TempStrobeWaiting);
        if (recent_tstat(c, 2))
          hit_temp_corner(commit_waiting ? TempCommitStarted : TempStrobeStarted);
      end
      if (commit_waiting && grid_shadow != grid_active && point_write_end >= 0
          && tb_if.cycle <= point_write_end)
        hit_temp_corner(TempClearInWrite);
    end
  end

  // registers as written
  always @(posedge tb_if.clk) begin
    dl_gate_q <= tb_if.dl_gate;
    if (!tb_if.rst_n) begin
      settle <= 16'd1024;
      commit_waiting <= 1'b0;
      enable_shadow <= '1;
      enable_active <= '1;
      since_commit <= 1000;
      min_drive <= MinDriveReset;
      foreach (shadow_state[c]) shadow_state[c] <= 2'd0;
      foreach (building_seen[c]) building_seen[c] <= -1;
    end else begin
      since_commit <= since_commit + 1;
      if (apb_accepted_write && apb_word == 16'h024)
        settle <= 16'(merge_lanes({16'd0, settle}, tb_if.pwdata, tb_if.pstrb));
      if (apb_accepted_write && apb_word == 16'h008) begin
        commit_waiting <= 1'b1;
        since_commit   <= 0;
      end
      if (apb_accepted_write && apb_chain_reg && apb_offset == 6'h00 && tb_if.pstrb[0])
        enable_shadow[apb_chain] <= tb_if.pwdata[0];
      if (apb_accepted_write && apb_word == 16'h034)
        min_drive <= merge_lanes(min_drive, tb_if.pwdata, tb_if.pstrb);
      if (apb_done && !tb_if.pwrite && apb_chain_reg && apb_offset == 6'h0c) begin
        shadow_state[apb_chain]  <= tb_if.prdata[7:6];
        building_seen[apb_chain] <= tb_if.prdata[7:6] == 2'd1 ? tb_if.cycle : -1;
      end

      // a commit completing in the strobe cycle waits for the next strobe
      if (tb_if.slot_strobe && commit_waiting) begin
        commit_waiting <= 1'b0;
        enable_active  <= enable_shadow;
      end
    end
  end

  for (genvar input_index = 0; input_index < `GD_NUM_OBS; input_index++) begin : g_enabled
    always @(posedge tb_if.clk)
      if (!tb_if.rst_n || !tb_if.m_obs_en[input_index]) enabled_cycles[input_index] <= 0;
      else enabled_cycles[input_index] <= enabled_cycles[input_index] + 1;

    wire [5:0] observed = tb_if.m_obs_sel[6*input_index+:6];
    wire running = tb_if.m_obs_en[input_index] && enabled_cycles[input_index] > longint'(settle);

    // gate fall or disabling commit inside a capture, then the switch opening
    always @(posedge tb_if.clk) begin
      if (!tb_if.rst_n || !tb_if.m_obs_en[input_index]) begin
        if (tb_if.rst_n && uplink_event[input_index] >= 0
            && tb_if.cycle - uplink_event[input_index] <= UplinkWindow)
          hit_corner(CornerUplinkMidCapture);
        if (tb_if.rst_n && disable_event[input_index] >= 0
            && tb_if.cycle - disable_event[input_index] <= DisableWindow)
          hit_corner(CornerDisableMidCapture);
        uplink_event[input_index]  <= -1;
        disable_event[input_index] <= -1;
      end else begin
        if (dl_gate_q && !tb_if.dl_gate && running) uplink_event[input_index] <= tb_if.cycle;
        if (tb_if.slot_strobe && commit_waiting && running && enable_active[observed]
            && !enable_shadow[observed])
          disable_event[input_index] <= tb_if.cycle;
      end
    end
  end

  // bus transfers
  always @(posedge tb_if.clk) begin
    if (apb_done) begin
      apb_kind  = access_kind(tb_if.paddr);
      apb_write = tb_if.pwrite;
      apb_error = tb_if.pslverr;
      apb_cov.sample();
      if (!tb_if.pwrite && apb_word == 16'h070) begin
        irq_read = tb_if.prdata;
        irq_cov.sample();
      end
      if (!tb_if.pwrite && apb_chain_reg && apb_offset == 6'h0c) begin
        status_read = tb_if.prdata;
        muted = status_read[1];
        faulted = status_read[2];
        probation = status_read[3];
        shadow = status_read[7:6];
        active_valid = status_read[8];
        last_good_valid = status_read[10];
        judged = status_read[11];
        refused = status_read[18];
        stale = status_read[19];
        result = status_read[22:20];
        renewed = status_read[23];
        status_cov.sample();
        // rank counts only at a drive that the reset minimum would have called low
        if (result == 3'(ResultRank) && min_drive < MinDriveReset) hit_corner(CornerRankNoUpdate);
        if (result == 3'(ResultLowDrive)) hit_corner(CornerLowDriveNoUpdate);
      end
      if (apb_accepted_write && apb_chain_reg && apb_offset == 6'h08 && tb_if.pstrb[0]
          && tb_if.pwdata[1] && shadow_state[apb_chain] == 2'd1
          && building_seen[apb_chain] >= 0
          && tb_if.cycle - building_seen[apb_chain] <= BuildingRecent)
        hit_corner(CornerRollbackWhileBuilding);
      if (apb_accepted_write && apb_word == 16'h008 && tb_if.slot_strobe)
        hit_corner(CornerCommitInStrobe);
    end
    if (tb_if.rst_n && tb_if.slot_strobe) begin
      commit_offset  = apb_accepted_write && apb_word == 16'h008 ? 0 : int'(since_commit) + 1;
      commit_applied = commit_waiting;
      if (commit_offset < 1000) commit_cov.sample();
    end
    if (tb_if.rst_n && tb_if.arvalid && tb_if.arready) begin
      read_length = int'(tb_if.arlen) + 1;
      read_at_page_end = int'(tb_if.araddr[11:0]) + 16 * read_length == 4096;
      axi_read_cov.sample();
    end
    if (tb_if.rst_n && tb_if.rvalid && tb_if.rready) begin
      read_resp = tb_if.rresp;
      axi_resp_cov.sample();
    end
    if (tb_if.rst_n && tb_if.bvalid && tb_if.bready) begin
      write_resp = tb_if.bresp;
      axi_write_cov.sample();
    end
  end

  for (genvar input_index = 0; input_index < `GD_NUM_OBS; input_index++) begin : g_pick
    always @(posedge tb_if.clk)
      if (tb_if.rst_n && tb_if.m_obs_en[input_index] && enabled_cycles[input_index] == 0) begin
        pick_select = int'(tb_if.m_obs_sel[6*input_index+:6]);
        switch_cov.sample();
      end
  end

  // resets: length, and what was offered in the first cycle
  int reset_cycles;
  always @(posedge tb_if.clk) begin
    if (!tb_if.rst_n) begin
      if (rst_n_q) begin
        reset_cycles <= 1;
        reset_traffic = tb_if.s_tx_valid;
        reset_apb = tb_if.psel;
        reset_axi = tb_if.rvalid || tb_if.bvalid;
      end else reset_cycles <= reset_cycles + 1;
    end else if (!rst_n_q && reset_seen && reset_cycles > 0) begin
      reset_length = reset_cycles;
      reset_cov.sample();
    end
  end
  // noise-shaped pulse: carriers in use at a commit, and the requests that meet the synthesis
  localparam int SynthCycles = 272;
  localparam int ShapeCommitInStrobe = 0;
  localparam int ShapeCommitHeld = 1;
  localparam int ShapeWritePending = 2;
  localparam int ShapeRestart = 3;

  logic shape_en;
  logic [3:0] carrier_on;
  longint stale_until;
  longint apb_setup;
  int carrier_count;
  int shape_corner;

  covergroup carrier_cg;
    count_cp: coverpoint carrier_count {bins count[] = {[0 : 4]};}
  endgroup

  covergroup shape_corner_cg;
    shape_corner_cp: coverpoint shape_corner {
      bins commit_in_strobe = {ShapeCommitInStrobe};
      bins commit_during_synthesis = {ShapeCommitHeld};
      bins write_while_pending = {ShapeWritePending};
      bins restart = {ShapeRestart};
    }
  endgroup

  carrier_cg carrier_cov = new;
  shape_corner_cg shape_corner_cov = new;

  task automatic hit_shape_corner(int which);
    shape_corner = which;
    shape_corner_cov.sample();
  endtask

  wire shape_word = apb_word == 16'h058 || (apb_word >= 16'h0a0 && apb_word < 16'h0e0
      && apb_word[3:0] != 4'hc) || (apb_word >= 16'h400 && apb_word <= 16'h480)
      || (apb_word >= 16'h500 && apb_word <= 16'h580);
  wire shape_en_after = apb_word == 16'h058 ? (tb_if.pstrb[0] ? tb_if.pwdata[0] : shape_en) : shape_en;

  always @(posedge tb_if.clk) begin
    if (!tb_if.rst_n) begin
      shape_en <= 1'b0;
      carrier_on <= '0;
      stale_until <= -1;
    end else begin
      if (tb_if.psel && !tb_if.penable) apb_setup <= tb_if.cycle;
      if (apb_accepted_write && shape_word) begin
        shape_en <= shape_en_after;
        if (shape_en_after) begin
          if (tb_if.cycle <= stale_until) hit_shape_corner(ShapeRestart);
          stale_until <= tb_if.cycle + SynthCycles;
        end else if (apb_word == 16'h058) begin
          stale_until <= tb_if.cycle;
        end
      end
      if (apb_accepted_write && apb_word >= 16'h0a0 && apb_word < 16'h0e0 && apb_word[3:0] == 4'h0
          && tb_if.pstrb[0])
        carrier_on[apb_word[5:4]] <= tb_if.pwdata[0];
      if (apb_done && tb_if.pwrite && tb_if.pslverr && shape_word && apb_word < 16'h400)
        hit_shape_corner(ShapeWritePending);
      if (apb_accepted_write && apb_word == 16'h008 && shape_en) begin
        carrier_count = $countones(carrier_on);
        carrier_cov.sample();
        if (apb_setup <= stale_until) hit_shape_corner(ShapeCommitHeld);
        if (tb_if.slot_strobe) hit_shape_corner(ShapeCommitInStrobe);
      end
    end
  end
endmodule
