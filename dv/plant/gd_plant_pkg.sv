`timescale 1ns / 1ps
`include "gd_defs.vh"

package gd_plant_pkg;
  import gd_tb_pkg::*;

  import "DPI-C" function int gd_plant_init(
    input int num_chains,
    input int num_obs,
    input int seed,
    input int latency,
    input int loop_delay,
    input string outdir
  );
  import "DPI-C" function void gd_plant_set_input(
    input int chain,
    input int data
  );
  import "DPI-C" function void gd_plant_set_index(input int index);
  import "DPI-C" function void gd_plant_set_dac(
    input int chain,
    input int data
  );
  import "DPI-C" function void gd_plant_step(
    input int obs_sel,
    input int obs_en
  );
  import "DPI-C" function int gd_plant_obs(input int input_index);
  import "DPI-C" function void gd_plant_set_rx_scale(input real scale);
  import "DPI-C" function void gd_plant_set_temperature(
    input int chain,
    input int value
  );
  import "DPI-C" function int gd_plant_dump(
    input string name,
    input int length,
    input int first_index
  );
  import "DPI-C" function int gd_plant_dump_busy();
  import "DPI-C" function int gd_plant_cycle();
  import "DPI-C" function int gd_plant_finish();

  function automatic string out_dir();
    string dir;
    if (!$value$plusargs("outdir=%s", dir)) dir = ".";
    return dir;
  endfunction

  // runs a script of dv/py with the interpreter that CI names in PYTHON
  function automatic int run_python(string script, string options = "");
    string command = {"${PYTHON:-python3} ", script, options};
    int status;
    $display("run: %s", command);
    status = $system(command);
    if (status != 0) report_error($sformatf("exit status %0d from: %s", status, command));
    return status;
  endfunction

  function automatic int make_ofdm(int seed, int symbols, real rms_dbfs, string path);
    string options;
    options = $sformatf(" --seed %0d --symbols %0d --chains %0d", seed, symbols, Chains);
    options = {options, $sformatf(" --rms-dbfs %.1f --out %s", rms_dbfs, path)};
    return run_python("dv/py/ofdm.py", options);
  endfunction

  // samples of every chain from a text file, one line per sample index: i0 q0 i1 q1 ...
  class gd_sample_source;
    virtual gd_tb_if vif;
    bit [32*Chains-1:0] samples[$];
    bit running;
    bit repeat_samples = 1;
    longint start_cycle;
    int start_index;
    real gain[Chains];

    function new(virtual gd_tb_if vif);
      this.vif = vif;
      foreach (gain[c]) gain[c] = 1.0;
    endfunction

    function bit [32*Chains-1:0] scaled(bit [32*Chains-1:0] word);
      foreach (gain[c]) begin
        if (gain[c] != 1.0) begin
          int i = gd_tx_source::clip16(int'(gain[c] * real'(sample_i(word[32*c+:32]))));
          int q = gd_tx_source::clip16(int'(gain[c] * real'(sample_q(word[32*c+:32]))));
          word[32*c+:32] = pack_iq(i, q);
        end
      end
      return word;
    endfunction

    function int load(string path);
      int fd = $fopen(path, "r");
      int value;
      int values[$];
      if (fd == 0) begin
        report_error($sformatf("cannot open sample file %s", path));
        return -1;
      end
      while ($fscanf(fd, "%d", value) == 1) values.push_back(value);
      if (!$feof(fd)) report_error($sformatf("%s: text after %0d numbers", path, values.size()));
      $fclose(fd);
      if (values.size() == 0 || values.size() % (2 * Chains) != 0) begin
        report_error($sformatf("%s: %0d numbers for %0d chains", path, values.size(), Chains));
        return -1;
      end
      samples.delete();
      for (int n = 0; n < values.size(); n += 2 * Chains) begin
        bit [32*Chains-1:0] word;
        for (int c = 0; c < Chains; c++) word[32*c+:32] = pack_iq(values[n+2*c], values[n+2*c+1]);
        samples.push_back(word);
      end
      $display("%s: %0d samples", path, samples.size());
      return samples.size();
    endfunction

    // first sample index goes out at the next rising edge
    function void start(int index = 0);
      start_cycle = vif.cycle + 1;
      start_index = index;
      running = 1;
    endfunction

    function void stop();
      running = 0;
    endfunction

    // sample index on s_tx_data in cycle k, or -1
    function longint index_at(longint k);
      longint n = k - start_cycle + start_index;
      if (!running || k < start_cycle || samples.size() == 0) return -1;
      if (repeat_samples) return n % samples.size();
      return n < samples.size() ? n : -1;
    endfunction

    task run();
      forever begin
        longint n;
        @(negedge vif.clk);
        n = index_at(vif.cycle + 1);
        vif.s_tx_valid = n >= 0;
        vif.s_tx_data = n >= 0 ? scaled(samples[n]) : '0;
      end
    endtask
  endclass

  // PAs and observation receivers in C, driving s_obs_data
  class gd_plant_link;
    virtual gd_tb_if vif;
    bit enabled;
    longint switch_rise[Obs];
    int switch_chain[Obs];
    int fd_events;

    gd_sample_source source;

    function new(virtual gd_tb_if vif, gd_sample_source source);
      this.vif = vif;
      this.source = source;
      foreach (switch_rise[i]) switch_rise[i] = -1;
    endfunction

    function int init(int seed, int loop_delay, int fd);
      fd_events = fd;
      if (gd_plant_init(Chains, Obs, seed, Latency, loop_delay, out_dir()) != 0) begin
        report_error("plant set-up refused");
        return -1;
      end
      enabled = 1;
      return 0;
    endfunction

    function void note_switch();
      for (int i = 0; i < Obs; i++) begin
        bit en = vif.m_obs_en_s[i] === 1'b1;
        if (en && switch_rise[i] < 0) begin
          switch_rise[i]  = vif.cycle;
          switch_chain[i] = int'(vif.m_obs_sel_s[6*i+:6]);
        end else if (!en && switch_rise[i] >= 0) begin
          if (fd_events != 0)
            $fdisplay(
                fd_events, "switch %0d %0d %0d %0d", i, switch_chain[i], switch_rise[i], vif.cycle
            );
          switch_rise[i] = -1;
        end
      end
    endfunction

    task run();
      forever begin
        bit [32*Obs-1:0] data;
        @(negedge vif.clk);
        if (!enabled) begin
          vif.s_obs_data = '0;
          continue;
        end
        for (int c = 0; c < Chains; c++) begin
          gd_plant_set_input(c, int'(vif.s_tx_data_s[32*c+:32]));
          gd_plant_set_dac(c, int'(vif.m_tx_data_s[32*c+:32]));
        end
        gd_plant_set_index(int'(source.index_at(vif.cycle)));
        gd_plant_step(int'(vif.m_obs_sel_s), int'(vif.m_obs_en_s));
        for (int i = 0; i < Obs; i++) data[32*i+:32] = gd_plant_obs(i);
        vif.s_obs_data = data;
        note_switch();
      end
    endtask
  endclass

  // the parts of gd_env that these tests use, with the plant in place of the receiver model
  task automatic start_env(gd_env env, gd_sample_source source, gd_plant_link plant);
    virtual gd_tb_if vif = env.vif;
    vif.rst_n = 0;
    vif.slot_strobe = 0;
    vif.dl_gate = 1;
    vif.s_tx_valid = 0;
    vif.s_tx_data = '0;
    vif.s_obs_data = '0;
    env.apb.idle();
    env.axi.clear();
    fork
      env.radio.run();
      source.run();
      plant.run();
      env.axi.run();
      forever begin
        @(negedge vif.clk);
        env.scoreboard.step();
      end
    join_none
  endtask

endpackage
