`include "gd_defs.vh"

package gd_tb_pkg;

  localparam int Chains = `GD_NUM_CHAINS;
  localparam int Obs = `GD_NUM_OBS;
  localparam int Latency = 96;
  localparam int BoundaryAdvance = 32;
  localparam int CommitHold = 136;
  localparam int ResetDelay = `GD_RESET_DELAY;

  // reference model
  import "DPI-C" function void gd_model_init(
    input int num_chains,
    input int num_obs
  );
  import "DPI-C" function void gd_model_set_input(
    input int chain,
    input int data
  );
  import "DPI-C" function int gd_model_cycle(
    input  int rst,
    input  int strobe,
    input  int valid,
    input  int apb_done,
    input  int apb_setup_cycle,
    input  int apb_write,
    input  int apb_addr,
    input  int apb_wdata,
    input  int apb_strb,
    input  int apb_err_seen,
    output int apb_err_expected,
    output int apb_rdata_expected,
    output int apb_rdata_mask
  );
  import "DPI-C" function int gd_model_output(input int chain);
  import "DPI-C" function int gd_model_cycle_count();
  import "DPI-C" function int gd_model_apb_wait(output int most);
  import "DPI-C" function int gd_model_cpulse(
    input int stage,
    input int tap
  );
  import "DPI-C" function int gd_model_active_cpulse(
    input int stage,
    input int tap
  );
  import "DPI-C" function int gd_model_cancel(
    input int chain,
    input int stage
  );
  import "DPI-C" function int gd_model_build_ready(input int chain);
  import "DPI-C" function void gd_model_coef(
    input int index,
    input int coef_i,
    input int coef_q
  );
  import "DPI-C" function int gd_model_image(input int chain);
  import "DPI-C" function void gd_model_set_judged(input int chain);
  import "DPI-C" function void gd_model_obs_running(input int running);
  import "DPI-C" function void gd_model_obs_switch(
    input int select,
    input int enable
  );
  import "DPI-C" function int gd_model_update_ready(input int chain);
  import "DPI-C" function int gd_model_window_temp(
    input int chain,
    input int offset
  );
  import "DPI-C" function void gd_model_temp_checks(input int on);
  import "DPI-C" function void gd_model_boundary_now(input int chain);
  import "DPI-C" function int gd_model_guard_rollback(input int chain);
  import "DPI-C" function void gd_model_settle_active(input int chain);
  import "DPI-C" function int gd_model_verdict_fails(
    input int e_stored,
    input int e
  );
  import "DPI-C" function int gd_model_error_code(
    input longint sxx,
    input longint syy,
    input longint syx_re,
    input longint syx_im
  );
  import "DPI-C" function int gd_model_ch_status(
    input  int chain,
    output int mask
  );
  import "DPI-C" function int gd_model_counter(
    input int chain,
    input int which
  );
  import "DPI-C" function int gd_model_pending();
  import "DPI-C" function int gd_model_active_gen();
  import "DPI-C" function void gd_model_guard_checks(input int flags);
  import "DPI-C" function int gd_model_guard_count(
    input int chain,
    input int which
  );
  import "DPI-C" function int gd_model_muted(input int chain);
  import "DPI-C" function void gd_model_defer_rollback(
    input int chain,
    input int on
  );
  import "DPI-C" function int gd_model_rollback_deferred(input int chain);
  import "DPI-C" function int gd_model_resolve_rollback(
    input int chain,
    input int outcome
  );

  import "DPI-C" function void gd_model_temp_input(
    input int valid,
    input int chain,
    input int value
  );
  import "DPI-C" function int gd_model_step_start(input int chain);
  import "DPI-C" function int gd_model_step_due(input int chain);
  import "DPI-C" function void gd_model_step_result(
    input int chain,
    input int result
  );
  import "DPI-C" function void gd_model_table_pending(
    input int chain,
    input int point,
    input int on
  );
  import "DPI-C" function void gd_model_table_load(
    input int chain,
    input int point
  );
  import "DPI-C" function int gd_model_table_word(
    input int chain,
    input int point,
    input int index,
    input int half
  );
  import "DPI-C" function int gd_model_point_valid(
    input  int chain,
    output int mask
  );
  import "DPI-C" function int gd_model_ch_temp(
    input  int chain,
    output int mask
  );
  import "DPI-C" function int gd_model_ch_tstat(
    input  int chain,
    output int mask
  );
  import "DPI-C" function int gd_model_set_temp(
    input int chain,
    input int role
  );
  import "DPI-C" function int gd_model_set_coef(
    input int chain,
    input int role,
    input int index,
    input int half
  );

  import "DPI-C" function void gd_model_settle_set_temp(
    input int chain,
    input int temp
  );

  localparam int SlotPower = 0;
  localparam int SlotClip = 1;
  localparam int SlotSat = 2;

  localparam int GuardFaults = 1;
  localparam int GuardPower = 2;

  localparam int RollbackBefore = 0;
  localparam int RollbackStale = 1;
  localparam int RollbackAfter = 2;

  localparam int CountClip = 0;
  localparam int CountSat = 1;
  localparam int CountOverflow = 2;
  localparam int CountUpdates = 3;

  // global registers
  localparam bit [15:0] RegId = 16'h000;
  localparam bit [15:0] RegConfig = 16'h004;
  localparam bit [15:0] RegCommit = 16'h008;
  localparam bit [15:0] RegCommitStatus = 16'h00c;
  localparam bit [15:0] RegCfrThr1 = 16'h010;
  localparam bit [15:0] RegCfrThr2 = 16'h014;
  localparam bit [15:0] RegCfrWin = 16'h018;
  localparam bit [15:0] RegClipLevel = 16'h01c;
  localparam bit [15:0] RegObsCtrl = 16'h020;
  localparam bit [15:0] RegObsSettle = 16'h024;
  localparam bit [15:0] RegObsCdelay = 16'h028;
  localparam bit [15:0] RegSolveCtrl = 16'h030;
  localparam bit [15:0] RegSolveMinDrive = 16'h034;
  localparam bit [15:0] RegSolveCoefBound = 16'h038;
  localparam bit [15:0] RegGuardMargin = 16'h040;
  localparam bit [15:0] RegGuardPwrLimit = 16'h044;
  localparam bit [15:0] RegGuardSatLimit = 16'h048;
  localparam bit [15:0] RegGuardClipLimit = 16'h04c;
  localparam bit [15:0] RegDmaAddr = 16'h060;
  localparam bit [15:0] RegDmaLen = 16'h064;
  localparam bit [15:0] RegDmaCmd = 16'h068;
  localparam bit [15:0] RegDmaStatus = 16'h06c;
  localparam bit [15:0] RegIrqStatus = 16'h070;
  localparam bit [15:0] RegIrqEnable = 16'h074;
  localparam bit [15:0] RegIrqRaw = 16'h078;
  localparam bit [15:0] RegFaultLo = 16'h080;
  localparam bit [15:0] RegFaultHi = 16'h084;
  localparam bit [15:0] RegTempGrid = 16'h050;
  localparam bit [15:0] RegTempHyst = 16'h054;
  localparam bit [15:0] RegPulse1 = 16'h400;
  localparam bit [15:0] RegPulse2 = 16'h500;
  localparam bit [15:0] RegCfrShape = 16'h058;
  localparam bit [15:0] RegCarCtrl = 16'h0a0;
  localparam bit [15:0] RegCarFreq = 16'h0a4;
  localparam bit [15:0] RegCarWeight = 16'h0a8;
  localparam bit [15:0] RegCpulse1 = 16'h600;
  localparam bit [15:0] RegCpulse2 = 16'h700;
  localparam int CarStride = 16'h10;
  localparam int CommitStale = 17;

  // chain registers
  localparam bit [15:0] ChCtrl = 16'h00;
  localparam bit [15:0] ChEnv = 16'h04;
  localparam bit [15:0] ChCmd = 16'h08;
  localparam bit [15:0] ChStatus = 16'h0c;
  localparam bit [15:0] ChErr = 16'h10;
  localparam bit [15:0] ChClip = 16'h14;
  localparam bit [15:0] ChSat = 16'h18;
  localparam bit [15:0] ChOvf = 16'h1c;
  localparam bit [15:0] ChPower = 16'h20;
  localparam bit [15:0] ChUpdates = 16'h24;
  localparam bit [15:0] ChObs = 16'h28;
  localparam bit [15:0] ChTemp = 16'h2c;
  localparam bit [15:0] ChTstat = 16'h30;
  localparam bit [15:0] ChCancel1 = 16'h34;
  localparam bit [15:0] ChCancel2 = 16'h38;

  localparam bit [31:0] CtrlEnable = 32'h1;
  localparam bit [31:0] CtrlCfrEn = 32'h2;
  localparam bit [31:0] CtrlDpdEn = 32'h4;
  localparam bit [31:0] CtrlAdaptEn = 32'h8;
  localparam bit [31:0] CtrlTempEn = 32'h10;

  localparam bit [31:0] CmdInit = 32'h1;
  localparam bit [31:0] CmdRollback = 32'h2;
  localparam bit [31:0] CmdForce = 32'h4;
  localparam bit [31:0] CmdClearFault = 32'h8;
  localparam bit [31:0] CmdSave = 32'h10;
  localparam bit [31:0] CmdTempClear = 32'h20;

  localparam int IrqFault = 0;
  localparam int IrqDmaDone = 1;
  localparam int IrqDmaError = 2;
  localparam int IrqRollback = 3;
  localparam int IrqCommit = 4;
  localparam int IrqSwap = 5;
  localparam int IrqWithheld = 6;
  localparam int IrqRenewed = 7;
  localparam int IrqTempHold = 8;

  localparam int StepNone = 0;
  localparam int StepBuilt = 1;
  localparam int StepBound = 2;
  localparam int StepStale = 3;
  localparam int StepDropped = 4;
  localparam int StepAborted = 5;
  localparam int StepComputeLongest = 530;

  int error_count;

  function automatic void report_error(string text);
    error_count++;
    $error("%s", text);
  endfunction

  // value of a CH_ERR error code
  // Halving in a loop keeps the value exact and avoids a real power, on which the coverage
  // build stopped with an internal error.
  function automatic real error_value(bit [15:0] code);
    real value = real'(2048 + int'(code[10:0]));
    repeat (43 - int'(code[15:11])) value = value / 2.0;
    return value;
  endfunction

  function automatic bit [15:0] chain_reg(int chain, bit [15:0] offset);
    return 16'h1000 + 16'(chain * 64) + offset;
  endfunction

  function automatic bit [31:0] pack_iq(int i, int q);
    return {q[15:0], i[15:0]};
  endfunction

  function automatic int sample_i(bit [31:0] word);
    return int'($signed(word[15:0]));
  endfunction

  function automatic int sample_q(bit [31:0] word);
    return int'($signed(word[31:16]));
  endfunction

  class gd_apb_item;
    rand bit [15:0] addr;
    rand bit [31:0] data;
    rand bit [3:0] strb;
    rand bit write;
    bit [31:0] rdata;
    bit slverr;
    longint start_cycle = -1;
    longint setup_cycle;
    longint done_cycle;

    constraint aligned_c {addr[1:0] == 2'b00;}

    function string describe();
      return $sformatf(
          "%s 0x%04h data 0x%08h strb %b, slverr %0b, cycles %0d..%0d",
          write ? "write" : "read",
          addr,
          write ? data : rdata,
          strb,
          slverr,
          setup_cycle,
          done_cycle
      );
    endfunction
  endclass

  class gd_apb_driver;
    virtual gd_tb_if vif;
    semaphore lock;
    int timeout = 32;
    int commit_timeout = 2000;
    realtime last_sync = -1;

    function new(virtual gd_tb_if vif);
      this.vif = vif;
      lock = new(1);
    endfunction

    function void idle();
      vif.psel = 0;
      vif.penable = 0;
      vif.pwrite = 0;
      vif.paddr = 0;
      vif.pwdata = 0;
      vif.pstrb = 0;
      vif.pprot = 0;
    endfunction

    task sync();
      @(negedge vif.clk);
      last_sync = $realtime;
    endtask

    task transfer(gd_apb_item item);
      int waited;
      int limit = item.addr == RegCommit && item.write ? commit_timeout : timeout;
      lock.get();
      if ($realtime != last_sync) sync();
      if (item.start_cycle >= 0) begin
        while (vif.cycle + 1 < item.start_cycle) sync();
        if (vif.cycle + 1 != item.start_cycle)
          report_error($sformatf(
                       "apb: setup wanted in cycle %0d, now %0d", item.start_cycle, vif.cycle + 1));
      end

      // setup
      vif.psel = 1;
      vif.penable = 0;
      vif.pwrite = item.write;
      vif.paddr = item.addr;
      vif.pwdata = item.write ? item.data : $urandom;
      vif.pstrb = item.write ? item.strb : 4'h0;
      vif.pprot = 3'($urandom);
      item.setup_cycle = vif.cycle + 1;
      sync();

      // access
      vif.penable = 1;
      waited = 0;
      do begin
        sync();
        waited++;
      end while (!(vif.psel_s && vif.penable_s && vif.pready_s) && waited < limit);
      if (waited >= limit) report_error($sformatf("apb: no PREADY for %s", item.describe()));
      item.rdata = vif.prdata_s;
      item.slverr = vif.pslverr_s;
      item.done_cycle = vif.cycle;
      idle();
      lock.put();
    endtask
  endclass

  class gd_radio;
    virtual gd_tb_if vif;
    int period = 184320;
    bit running;
    longint next_strobe = -1;
    longint last_strobe = -1;
    longint strobes[$];
    int dl_mode;  // 0 downlink always, 1 downlink for dl_length cycles of each slot, 2 never
    int dl_length = 150000;

    function new(virtual gd_tb_if vif);
      this.vif = vif;
    endfunction

    function void start(int delay);
      next_strobe = vif.cycle + 1 + delay;
      running = 1;
    endfunction

    function void hold();
      running = 0;
    endfunction

    function void set_tdd(int length);
      dl_mode   = 1;
      dl_length = length;
    endfunction

    task run();
      forever begin
        longint k;
        bit strobe;
        @(negedge vif.clk);
        k = vif.cycle + 1;
        strobe = running && k == next_strobe;
        if (running && next_strobe >= 0 && next_strobe < k) next_strobe = k;
        if (strobe) begin
          last_strobe = k;
          strobes.push_back(k);
          next_strobe = k + period;
        end
        vif.slot_strobe = strobe;
        case (dl_mode)
          0: vif.dl_gate = 1;
          1: vif.dl_gate = last_strobe >= 0 && (k - last_strobe) < dl_length;
          default: vif.dl_gate = 0;
        endcase
      end
    endtask
  endclass

  class gd_tx_source;
    typedef enum int {
      SrcZero,
      SrcRandom,
      SrcFullScale,
      SrcOfdm,
      SrcPeaky
    } kind_e;

    virtual gd_tb_if vif;
    kind_e kind = SrcZero;
    int amplitude = 6000;
    bit bursts;
    int peak_per_mille = 4;
    int peak_low = 16000;
    int peak_high = 32000;
    int noise = 200;
    int table_length = 1024;
    int ofdm_i[$];
    int ofdm_q[$];
    bit [32*Chains-1:0] inject_data[longint];
    bit [Chains-1:0] inject_mask[longint];
    int burst_left;
    bit burst_on = 1;
    gd_radio radio;
    int gap_before;
    int gap_after;

    function new(virtual gd_tb_if vif);
      this.vif = vif;
    endfunction

    // zero samples around every strobe, so the slot counts of the guard do not depend on
    // where the design closes a slot
    function bit in_gap(longint k);
      if (radio == null || gap_before + gap_after == 0) return 0;
      if (radio.running && k >= radio.next_strobe - gap_before && k <= radio.next_strobe) return 1;
      return radio.last_strobe >= 0 && k >= radio.last_strobe && k < radio.last_strobe + gap_after;
    endfunction

    // sum of tones at random bins of a 1024-point grid, scaled to the rms given
    function void make_ofdm(int tones, real rms);
      real sum_i [$];
      real sum_q [$];
      real power;
      real scale;
      ofdm_i.delete();
      ofdm_q.delete();
      for (int n = 0; n < table_length; n++) begin
        sum_i.push_back(0.0);
        sum_q.push_back(0.0);
      end
      for (int k = 0; k < tones; k++) begin
        int  bin = int'($urandom_range(0, 200)) - 100;
        real phase = 6.283185307 * real'($urandom_range(0, 9999)) / 10000.0;
        for (int n = 0; n < table_length; n++) begin
          real angle = 6.283185307 * real'(bin * n) / real'(table_length) + phase;
          sum_i[n] += $cos(angle);
          sum_q[n] += $sin(angle);
        end
      end
      power = 0.0;
      for (int n = 0; n < table_length; n++) power += sum_i[n] * sum_i[n] + sum_q[n] * sum_q[n];
      scale = rms / $sqrt(power / real'(table_length) + 1.0e-9);
      for (int n = 0; n < table_length; n++) begin
        ofdm_i.push_back(clip16(int'(sum_i[n] * scale)));
        ofdm_q.push_back(clip16(int'(sum_q[n] * scale)));
      end
    endfunction

    static function int clip16(int value);
      if (value > 32767) return 32767;
      if (value < -32768) return -32768;
      return value;
    endfunction

    function void inject(longint cycle, int chain, bit [31:0] sample);
      if (!inject_mask.exists(cycle)) begin
        inject_mask[cycle] = '0;
        inject_data[cycle] = '0;
      end
      inject_mask[cycle][chain] = 1'b1;
      inject_data[cycle][32*chain+:32] = sample;
    endfunction

    function bit [31:0] next_sample(longint k, int chain);
      int i, q;
      case (kind)
        SrcRandom: begin
          i = int'($urandom_range(0, 2 * amplitude)) - amplitude;
          q = int'($urandom_range(0, 2 * amplitude)) - amplitude;
        end
        SrcFullScale: begin
          i = ($urandom_range(0, 3) == 0) ?
              int'($urandom_range(0, 65535)) - 32768 : ($urandom_range(0, 1) ? 32767 : -32768);
          q = ($urandom_range(0, 3) == 0) ?
              int'($urandom_range(0, 65535)) - 32768 : ($urandom_range(0, 1) ? 32767 : -32768);
        end
        SrcOfdm, SrcPeaky: begin
          int index = int'((k + 131 * chain) % table_length);
          i = ofdm_i[index];
          q = ofdm_q[index];
          if (chain % 2 == 1) q = -q;
          if (kind == SrcPeaky) begin
            i += int'($urandom_range(0, 2 * noise)) - noise;
            q += int'($urandom_range(0, 2 * noise)) - noise;
            if ($urandom_range(0, 999) < peak_per_mille) begin
              int  magnitude = int'($urandom_range(peak_low, peak_high));
              real angle = 6.283185307 * real'($urandom_range(0, 999)) / 1000.0;
              i = int'(magnitude * $cos(angle));
              q = int'(magnitude * $sin(angle));
            end
          end
          i = clip16(i);
          q = clip16(q);
        end
        default: begin
          i = 0;
          q = 0;
        end
      endcase
      return pack_iq(i, q);
    endfunction

    task run();
      forever begin
        longint k;
        bit valid;
        bit [32*Chains-1:0] data;
        @(negedge vif.clk);
        k = vif.cycle + 1;
        valid = kind != SrcZero;
        if (bursts) begin
          if (burst_left == 0) begin
            burst_on   = !burst_on;
            burst_left = burst_on ? int'($urandom_range(20, 300)) : int'($urandom_range(1, 40));
          end
          burst_left--;
          valid = valid && burst_on;
        end
        for (int c = 0; c < Chains; c++) data[32*c+:32] = valid ? next_sample(k, c) : 32'($urandom);
        if (in_gap(k)) begin
          valid = 1;
          data  = '0;
        end
        if (inject_mask.exists(k)) begin
          valid = 1;
          for (int c = 0; c < Chains; c++)
          data[32*c+:32] = inject_mask[k][c] ? inject_data[k][32*c+:32] : 32'h0;
          inject_mask.delete(k);
          inject_data.delete(k);
        end
        vif.s_tx_valid = valid;
        vif.s_tx_data  = data;
      end
    endtask
  endclass

  class gd_temp_reading;
    longint cycle;
    int chain;
    bit [11:0] value;
  endclass

  // temperature port: one reading per cycle, either at once or at a chosen cycle
  class gd_temp_driver;
    virtual gd_tb_if vif;
    gd_temp_reading planned[$];
    gd_temp_reading waiting[$];
    longint sent;

    function new(virtual gd_tb_if vif);
      this.vif = vif;
    endfunction

    function void idle();
      vif.s_temp_valid = 0;
      vif.s_temp_chain = 6'($urandom);
      vif.s_temp_value = 12'($urandom);
    endfunction

    function void offer(int chain, bit [11:0] value);
      gd_temp_reading reading = new;
      reading.cycle = -1;
      reading.chain = chain;
      reading.value = value;
      waiting.push_back(reading);
    endfunction

    function void offer_at(longint cycle, int chain, bit [11:0] value);
      gd_temp_reading reading = new;
      reading.cycle = cycle;
      reading.chain = chain;
      reading.value = value;
      planned.push_back(reading);
    endfunction

    function bit busy();
      return planned.size() != 0 || waiting.size() != 0;
    endfunction

    task run();
      forever begin
        longint k;
        gd_temp_reading reading;
        @(negedge vif.clk);
        k = vif.cycle + 1;
        reading = null;
        foreach (planned[i])
        if (planned[i].cycle == k) begin
          reading = planned[i];
          planned.delete(i);
          break;
        end
        if (reading == null && waiting.size() > 0) reading = waiting.pop_front();
        if (reading == null) begin
          idle();
          continue;
        end
        vif.s_temp_valid = 1;
        vif.s_temp_chain = 6'(reading.chain);
        vif.s_temp_value = reading.value;
        sent++;
      end
    endtask
  endclass

  class gd_dac_monitor;
    virtual gd_tb_if vif;
    bit [32*Chains-1:0] history[longint];
    longint valid_samples;
    int keep = 20000;

    function new(virtual gd_tb_if vif);
      this.vif = vif;
    endfunction

    function void sample ();
      history[vif.cycle] = vif.m_tx_data_s;
      if (history.exists(vif.cycle - keep)) history.delete(vif.cycle - keep);
      if (vif.m_tx_valid_s === 1'b1) valid_samples++;
    endfunction

    // first cycle in from..to at which the chain shows the word, or -1
    function longint find(int chain, bit [31:0] word, longint from, longint to);
      for (longint k = from; k <= to; k++)
      if (history.exists(k) && history[k][32*chain+:32] === word) return k;
      return -1;
    endfunction
  endclass

  class gd_obs_receiver;
    virtual gd_tb_if vif;
    int mode;  // 0 zero, 1 copy of the selected chain's output
    int delay = 6;
    int shift;
    bit [32*Chains-1:0] ring[256];

    function new(virtual gd_tb_if vif);
      this.vif = vif;
    endfunction

    function bit [31:0] scaled(bit [31:0] word);
      int i = sample_i(word) >>> shift;
      int q = sample_q(word) >>> shift;
      if (i > 32766) i = 32766;
      if (i < -32767) i = -32767;
      if (q > 32766) q = 32766;
      if (q < -32767) q = -32767;
      return pack_iq(i, q);
    endfunction

    task run();
      forever begin
        bit [32*Obs-1:0] data;
        @(negedge vif.clk);
        ring[vif.cycle[7:0]] = vif.m_tx_data_s;
        data = '0;
        for (int input_index = 0; input_index < Obs; input_index++) begin
          int chain = int'(vif.m_obs_sel_s[6*input_index+:6]) % Chains;
          if (mode == 1 && vif.m_obs_en_s[input_index] === 1'b1)
            // the ring index is taken unsigned, because a signed cast read past the ring
            // and gave zero in every second block of 128 cycles
            data[32*input_index+:32] = scaled(
                ring[(vif.cycle-delay+1)&255][32*chain+:32]
            );
        end
        vif.s_obs_data = data;
      end
    endtask
  endclass

  class gd_axi_burst;
    bit [31:0] addr;
    int beats;
    int beat;
    longint ready_cycle;
    bit [1:0] resp;
  endclass

  class gd_axi_memory;
    virtual gd_tb_if vif;
    bit [127:0] mem[longint];
    bit [1:0] read_error[longint];
    bit [1:0] write_error[longint];
    int ready_percent = 70;
    int min_latency = 1;
    int max_latency = 24;
    bit stall;
    int max_outstanding_reads = 4;
    gd_axi_burst read_queue[$];
    gd_axi_burst aw_queue[$];
    gd_axi_burst b_queue[$];
    bit [127:0] w_data[$];
    bit [15:0] w_strb[$];
    bit w_last[$];
    bit r_busy;
    bit b_busy;
    int read_bursts;
    int write_bursts;
    int errors_given;
    int outstanding_peak;
    longint offer_cycle = -1;

    function new(virtual gd_tb_if vif);
      this.vif = vif;
    endfunction

    function void clear();
      read_queue.delete();
      aw_queue.delete();
      b_queue.delete();
      w_data.delete();
      w_strb.delete();
      w_last.delete();
      r_busy = 0;
      b_busy = 0;
      vif.arready = 0;
      vif.awready = 0;
      vif.wready = 0;
      vif.rvalid = 0;
      vif.rlast = 0;
      vif.rresp = 0;
      vif.rid = 0;
      vif.rdata = 0;
      vif.bvalid = 0;
      vif.bresp = 0;
      vif.bid = 0;
    endfunction

    function bit chance();
      return !stall && $urandom_range(0, 99) < ready_percent;
    endfunction

    function void write_image(bit [31:0] addr, int coef_i[40], int coef_q[40]);
      for (int beat = 0; beat < 20; beat++)
      mem[(addr>>4)+beat] = {coef_q[2*beat+1], coef_i[2*beat+1], coef_q[2*beat], coef_i[2*beat]};
    endfunction

    function void check_burst(string channel, bit [31:0] addr, int beats, int limit);
      if (addr[3:0] != 0)
        report_error($sformatf("axi %s: address 0x%08h not 16-byte aligned", channel, addr));
      if (int'(addr[11:0]) + 16 * beats > 4096)
        report_error($sformatf(
                     "axi %s: burst at 0x%08h of %0d beats crosses 4 KiB", channel, addr, beats));
      if (beats > limit)
        report_error($sformatf("axi %s: burst at 0x%08h has %0d beats", channel, addr, beats));
    endfunction

    task run();
      forever begin
        longint k;
        @(negedge vif.clk);
        k = vif.cycle;

        // read data and a write response offered whatever the state, for the first cycle of a reset
        if (k + 1 == offer_cycle) begin
          vif.rvalid  = 1;
          vif.rlast   = 1;
          vif.rdata   = {$urandom, $urandom, $urandom, $urandom};
          vif.rresp   = 0;
          vif.bvalid  = 1;
          vif.bresp   = 0;
          vif.arready = 1;
          vif.awready = 1;
          vif.wready  = 1;
          continue;
        end
        if (vif.rst_n_s !== 1'b1) begin
          clear();
          continue;
        end
        read_address(k);
        read_data(k);
        write_address(k);
        write_data(k);
        write_response(k);
      end
    endtask

    function void read_address(longint k);
      if (vif.arvalid_s === 1'b1 && vif.arready_s === 1'b1) begin
        gd_axi_burst burst = new;
        burst.addr = vif.araddr_s;
        burst.beats = int'(vif.arlen_s) + 1;
        burst.ready_cycle = k + $urandom_range(min_latency, max_latency);
        check_burst("read", burst.addr, burst.beats, 16);
        read_queue.push_back(burst);
        read_bursts++;
        if (read_queue.size() > outstanding_peak) outstanding_peak = read_queue.size();
        if (read_queue.size() > max_outstanding_reads)
          report_error($sformatf("axi read: %0d bursts outstanding", read_queue.size()));
      end
      vif.arready = chance();
    endfunction

    function void read_data(longint k);
      if (vif.rvalid_s === 1'b1 && vif.rready_s === 1'b1) begin
        gd_axi_burst head = read_queue[0];
        head.beat++;
        if (head.beat == head.beats) void'(read_queue.pop_front());
        r_busy = 0;
      end
      if (r_busy) return;
      if (read_queue.size() > 0 && read_queue[0].ready_cycle <= k && chance()) begin
        gd_axi_burst head = read_queue[0];
        longint line = longint'((head.addr >> 4) + head.beat);
        vif.rvalid = 1;
        vif.rid = 0;
        vif.rdata = mem.exists(line) ? mem[line] : {$urandom, $urandom, $urandom, $urandom};
        vif.rresp = read_error.exists(line) ? read_error[line] : 2'b00;
        if (vif.rresp != 0) errors_given++;
        vif.rlast = head.beat == head.beats - 1;
        r_busy = 1;
      end else begin
        vif.rvalid = 0;
        vif.rlast  = $urandom_range(0, 1);
        vif.rdata  = {$urandom, $urandom, $urandom, $urandom};
      end
    endfunction

    function void write_address(longint k);
      if (vif.awvalid_s === 1'b1 && vif.awready_s === 1'b1) begin
        gd_axi_burst burst = new;
        burst.addr  = vif.awaddr_s;
        burst.beats = int'(vif.awlen_s) + 1;
        check_burst("write", burst.addr, burst.beats, 256);
        aw_queue.push_back(burst);
        write_bursts++;
      end
      vif.awready = chance();
    endfunction

    function void write_data(longint k);
      if (vif.wvalid_s === 1'b1 && vif.wready_s === 1'b1) begin
        w_data.push_back(vif.wdata_s);
        w_strb.push_back(vif.wstrb_s);
        w_last.push_back(vif.wlast_s);
      end
      vif.wready = chance();
      while (aw_queue.size() > 0 && w_data.size() >= aw_queue[0].beats) begin
        gd_axi_burst burst = aw_queue.pop_front();
        burst.resp = 2'b00;
        for (int beat = 0; beat < burst.beats; beat++) begin
          longint line = longint'((burst.addr >> 4) + beat);
          bit [127:0] data = w_data.pop_front();
          bit [15:0] strb = w_strb.pop_front();
          bit last = w_last.pop_front();
          if (last != (beat == burst.beats - 1))
            report_error($sformatf(
                         "axi write: WLAST %0b on beat %0d of %0d at 0x%08h",
                         last,
                         beat,
                         burst.beats,
                         burst.addr
                         ));
          if (write_error.exists(line)) burst.resp = write_error[line];
          if (!mem.exists(line)) mem[line] = '0;
          for (int lane = 0; lane < 16; lane++)
          if (strb[lane]) mem[line][8*lane+:8] = data[8*lane+:8];
        end
        burst.ready_cycle = k + $urandom_range(min_latency, max_latency);
        b_queue.push_back(burst);
      end
    endfunction

    function void write_response(longint k);
      if (vif.bvalid_s === 1'b1 && vif.bready_s === 1'b1) begin
        void'(b_queue.pop_front());
        b_busy = 0;
      end
      if (b_busy) return;
      if (b_queue.size() > 0 && b_queue[0].ready_cycle <= k && chance()) begin
        vif.bvalid = 1;
        vif.bid = 0;
        vif.bresp = b_queue[0].resp;
        if (vif.bresp != 0) errors_given++;
        b_busy = 1;
      end else begin
        vif.bvalid = 0;
        vif.bresp  = 2'($urandom);
      end
    endfunction
  endclass

  class gd_scoreboard;
    virtual gd_tb_if vif;
    gd_dac_monitor dac;
    bit armed;
    bit check_outputs = 1;
    longint apb_setup_cycle;
    longint release_cycle;
    longint compared;
    longint mismatches;
    int max_reports = 12;
    longint apb_checked;
    int last_err_expected;
    longint first_mismatch = -1;
    int runs;
    longint run_starts[$];
    longint run_ends[$];
    longint last_mismatch = -1;

    // Plant tests count up around accesses to registers whose state the model cannot follow there
    // (the temperature steps of a loop that the model does not run), and those are not checked.
    int apb_unchecked;

    function new(virtual gd_tb_if vif, gd_dac_monitor dac);
      this.vif = vif;
      this.dac = dac;
    endfunction

    // the first mismatches, then the first of each later run of mismatching cycles
    function void mismatch(string text);
      bit new_run = last_mismatch >= 0 && vif.cycle > last_mismatch + 1;
      if (first_mismatch < 0) first_mismatch = vif.cycle;
      if (last_mismatch < 0 || new_run) run_starts.push_back(vif.cycle);
      if (new_run) begin
        runs++;
        run_ends.push_back(last_mismatch);
      end
      mismatches++;
      if (mismatches <= max_reports || (new_run && runs <= max_reports)) report_error(text);
      last_mismatch = vif.cycle;
    endfunction

    // An access set up while the registers were still in reset starts when they leave it.
    function longint access_start();
      return apb_setup_cycle > release_cycle ? apb_setup_cycle : release_cycle;
    endfunction

    function void step();
      longint k = vif.cycle;
      bit in_reset = vif.rst_n_s !== 1'b1;
      bit logic_in_reset = vif.rst_n_past_s[ResetDelay] !== 1'b1;
      bit port_open = vif.rst_n_past_s === '1;
      bit apb_done;
      int err_expected, rdata_expected, rdata_mask;
      int expected_valid;
      int wait_least, wait_most;

      if (logic_in_reset) release_cycle = k + 1;
      if (vif.psel_s === 1'b1 && vif.penable_s !== 1'b1) apb_setup_cycle = k;
      apb_done = !in_reset && vif.psel_s === 1'b1 && vif.penable_s === 1'b1 && vif.pready_s === 1'b1;
      for (int c = 0; c < Chains; c++) gd_model_set_input(c, int'(vif.s_tx_data_s[32*c+:32]));
      gd_model_temp_input(int'(vif.s_temp_valid_s === 1'b1), int'(vif.s_temp_chain_s),
                          int'(vif.s_temp_value_s));
      gd_model_obs_switch(int'(vif.m_obs_sel_s), int'(vif.m_obs_en_s));
      expected_valid = gd_model_cycle(
          int'(logic_in_reset),
          int'(vif.slot_strobe_s === 1'b1),
          int'(vif.s_tx_valid_s === 1'b1),
          int'(apb_done),
          int'(access_start()),
          int'(vif.pwrite_s),
          int'(vif.paddr_s),
          int'(vif.pwdata_s),
          int'(vif.pstrb_s),
          int'(vif.pslverr_s),
          err_expected,
          rdata_expected,
          rdata_mask
      );
      wait_least = gd_model_apb_wait(wait_most);
      dac.sample();

      if (apb_done) check_apb(k, err_expected, rdata_expected, rdata_mask, wait_least, wait_most);

      if (armed && check_outputs) begin
        compared++;
        if (vif.m_tx_valid_s !== (expected_valid[0] & port_open))
          mismatch($sformatf(
                   "cycle %0d: m_tx_valid %b, expected %0d",
                   k,
                   vif.m_tx_valid_s,
                   expected_valid[0] & port_open
                   ));
        for (int c = 0; c < Chains; c++) begin
          bit [31:0] expected = gd_model_output(c);
          if (vif.m_tx_data_s[32*c+:32] !== expected)
            mismatch($sformatf(
                     "cycle %0d chain %0d: m_tx_data (%0d, %0d), expected (%0d, %0d), m_tx_valid %b, input cycle %0d",
                     k,
                     c,
                     sample_i(
                         vif.m_tx_data_s[32*c+:32]
                     ),
                     sample_q(
                         vif.m_tx_data_s[32*c+:32]
                     ),
                     sample_i(
                         expected
                     ),
                     sample_q(
                         expected
                     ),
                     vif.m_tx_valid_s,
                     k - Latency
                     ));
        end
      end
      if (vif.rst_n_past_s[ResetDelay] === 1'b0) armed = 1;
    endfunction

    // a COMMIT held by a running pulse synthesis may wait as long as the model allows
    function void check_apb(longint k, int err_expected, int rdata_expected, int rdata_mask,
                            int wait_least = 0, int wait_most = 0);
      bit [15:0] addr = vif.paddr_s & 16'hfffc;
      longint wait_states = k - access_start() - 1;
      if (apb_unchecked > 0) return;
      apb_checked++;
      last_err_expected = err_expected;
      if (err_expected >= 0 && vif.pslverr_s !== err_expected[0])
        report_error($sformatf(
                     "cycle %0d: %s 0x%04h data 0x%08h strb %b: PSLVERR %b, expected %0d",
                     k,
                     vif.pwrite_s ? "write" : "read",
                     addr,
                     vif.pwdata_s,
                     vif.pstrb_s,
                     vif.pslverr_s,
                     err_expected
                     ));
      if (!vif.pwrite_s && ((vif.prdata_s ^ rdata_expected) & rdata_mask) != 0)
        report_error($sformatf(
                     "cycle %0d: read 0x%04h: 0x%08h, expected 0x%08h under mask 0x%08h",
                     k,
                     addr,
                     vif.prdata_s,
                     rdata_expected,
                     rdata_mask
                     ));
      if (addr < 16'h1000 && (wait_states < wait_least || wait_states > wait_most))
        report_error($sformatf(
                     "cycle %0d: global register 0x%04h took %0d wait states, expected %0d to %0d",
                     k,
                     addr,
                     wait_states,
                     wait_least,
                     wait_most
                     ));
      if (addr >= 16'h1000 && wait_states > 8)
        report_error($sformatf(
                     "cycle %0d: register 0x%04h took %0d wait states", k, addr, wait_states));
    endfunction

    function void report();
      $display("scoreboard: %0d cycles compared on %0d chains, %0d mismatches, %0d apb transfers",
               compared, Chains, mismatches, apb_checked);
      if (last_mismatch >= 0) run_ends.push_back(last_mismatch);
      foreach (run_starts[k])
      if (k < 40) $display("scoreboard: mismatching cycles %0d to %0d", run_starts[k], run_ends[k]);
      if (mismatches > max_reports)
        report_error($sformatf(
                     "scoreboard: %0d mismatches in all, in cycles %0d to %0d",
                     mismatches,
                     first_mismatch,
                     last_mismatch
                     ));
    endfunction
  endclass

  class gd_env;
    virtual gd_tb_if vif;
    gd_apb_driver apb;
    gd_radio radio;
    gd_tx_source source;
    gd_dac_monitor dac;
    gd_obs_receiver obs;
    gd_axi_memory axi;
    gd_scoreboard scoreboard;

    // made and started only by the tests that drive readings, so that the random sequences
    // of the other tests stay as they were
    gd_temp_driver temp;

    function new(virtual gd_tb_if vif);
      this.vif = vif;
      apb = new(vif);
      radio = new(vif);
      source = new(vif);
      dac = new(vif);
      obs = new(vif);
      axi = new(vif);
      scoreboard = new(vif, dac);
      source.radio = radio;
      gd_model_init(Chains, Obs);
    endfunction

    // reset is asserted from time zero, as at power-on, until the first reset task ends it
    task start();
      vif.rst_n = 0;
      vif.slot_strobe = 0;
      vif.dl_gate = 1;
      vif.s_tx_valid = 0;
      vif.s_tx_data = '0;
      vif.s_obs_data = '0;
      apb.idle();
      axi.clear();
      fork
        radio.run();
        source.run();
        obs.run();
        axi.run();
        forever begin
          @(negedge vif.clk);
          scoreboard.step();
        end
      join_none
    endtask

    // reset held for the number of rising edges given
    task reset(int cycles);
      @(negedge vif.clk);
      $display("reset low in cycles %0d to %0d", vif.cycle + 1, vif.cycle + cycles);
      vif.rst_n = 0;
      repeat (cycles) @(negedge vif.clk);
      vif.rst_n = 1;
      apb.last_sync = $realtime;
    endtask

    // reset with transfers offered in its first cycle: an APB write of the value given whose
    // setup (apb_phase 1) or access phase (apb_phase 2) falls in that cycle, and read data and
    // a write response from the memory
    task reset_offered(int cycles, int apb_phase, bit [15:0] addr, bit [31:0] data, bit axi_offer);
      apb.lock.get();
      @(negedge vif.clk);
      if (axi_offer) axi.offer_cycle = vif.cycle + 2;
      if (apb_phase == 2) begin
        vif.psel = 1;
        vif.penable = 0;
        vif.pwrite = 1;
        vif.paddr = addr;
        vif.pwdata = data;
        vif.pstrb = 4'hf;
      end
      @(negedge vif.clk);
      $display("reset low in cycles %0d to %0d, offered apb phase %0d, axi %0d", vif.cycle + 1,
               vif.cycle + cycles, apb_phase, axi_offer);
      vif.rst_n = 0;
      if (apb_phase == 1) begin
        vif.psel = 1;
        vif.penable = 0;
        vif.pwrite = 1;
        vif.paddr = addr;
        vif.pwdata = data;
        vif.pstrb = 4'hf;
      end
      if (apb_phase == 2) vif.penable = 1;
      repeat (cycles) begin
        @(negedge vif.clk);
        if (apb_phase == 1) vif.penable = 1;
      end
      vif.rst_n = 1;
      apb.idle();
      axi.offer_cycle = -1;
      apb.last_sync   = $realtime;
      apb.lock.put();
    endtask

    task wait_cycles(int cycles);
      repeat (cycles) @(negedge vif.clk);
    endtask

    task write(bit [15:0] addr, bit [31:0] data, output bit slverr, input bit [3:0] strb = 4'hf);
      gd_apb_item item = new;
      item.write = 1;
      item.addr  = addr;
      item.data  = data;
      item.strb  = strb;
      apb.transfer(item);
      slverr = item.slverr;
    endtask

    task read(bit [15:0] addr, output bit [31:0] data, output bit slverr);
      gd_apb_item item = new;
      item.write = 0;
      item.addr  = addr;
      apb.transfer(item);
      data   = item.rdata;
      slverr = item.slverr;
    endtask
  endclass

endpackage
