`include "gd_defs.vh"

module tb_gd_cap;

  localparam int CAP_LEN = `GD_CAP_LEN;
  localparam int LOG_LEN = 1 << 17;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  logic [  `GD_CDELAY_W-1:0] cdelay;
  logic                      start;
  logic [   `GD_CHAIN_W-1:0] chain;
  logic [`GD_BANK_GEN_W-1:0] gen;
  logic [               1:0] nbr_live;
  logic [     `GD_ENV_W-1:0] env_max;
  logic                      abort;
  logic                      free;
  logic                      done;
  logic [      `GD_IQ_W-1:0] ref_x;
  logic [      `GD_IQ_W-1:0] ref_y;
  logic [      `GD_IQ_W-1:0] ref_a;
  logic [      `GD_IQ_W-1:0] ref_b;
  logic                      ref_clip;
  logic [      `GD_IQ_W-1:0] obs_data;
  logic [   `GD_CHAIN_W-1:0] held_chain;
  logic [`GD_BANK_GEN_W-1:0] held_gen;
  logic [               1:0] held_nbr_live;
  logic [     `GD_ENV_W-1:0] held_env_max;
  logic                      rd_en;
  logic [`GD_CAP_ADDR_W-1:0] rd_ref_addr;
  logic [`GD_CAP_ADDR_W-1:0] rd_obs_addr;
  logic [    4*`GD_IQ_W-1:0] rd_ref;
  logic                      rd_clip;
  logic [      `GD_IQ_W-1:0] rd_obs;
  logic                      release_cap;
  logic                      exp_lock;
  logic                      exp_granted;
  logic                      exp_rd_en;
  logic [  `GD_CAP_ADDR_W:0] exp_addr;
  logic [    4*`GD_IQ_W-1:0] exp_data;

  gd_cap u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_cdelay     (cdelay),
      .s_start      (start),
      .s_chain      (chain),
      .s_gen        (gen),
      .s_nbr_live   (nbr_live),
      .s_env_max    (env_max),
      .s_abort      (abort),
      .m_free       (free),
      .m_done       (done),
      .s_ref_x      (ref_x),
      .s_ref_y      (ref_y),
      .s_ref_a      (ref_a),
      .s_ref_b      (ref_b),
      .s_ref_clip   (ref_clip),
      .s_obs_data   (obs_data),
      .m_chain      (held_chain),
      .m_gen        (held_gen),
      .m_nbr_live   (held_nbr_live),
      .m_env_max    (held_env_max),
      .s_rd_en      (rd_en),
      .s_rd_ref_addr(rd_ref_addr),
      .s_rd_obs_addr(rd_obs_addr),
      .m_rd_ref     (rd_ref),
      .m_rd_clip    (rd_clip),
      .m_rd_obs     (rd_obs),
      .s_release    (release_cap),
      .s_exp_lock   (exp_lock),
      .m_exp_granted(exp_granted),
      .s_exp_rd_en  (exp_rd_en),
      .s_exp_addr   (exp_addr),
      .m_exp_data   (exp_data)
  );

  int errors;
  int cycle = 0;

  task automatic fail(input string text);
    errors++;
    $error("%s", text);
  endtask

  // every stream carries new random data each cycle, logged by cycle, clip hit on top
  logic [128:0] ref_log[LOG_LEN];
  logic [ 31:0] obs_log[LOG_LEN];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    ref_x <= $urandom;
    ref_y <= $urandom;
    ref_a <= $urandom;
    ref_b <= $urandom;
    ref_clip <= 1'($urandom);
    obs_data <= $urandom;
  end

  always @(negedge clk) begin
    ref_log[cycle%LOG_LEN] = {ref_clip, ref_b, ref_a, ref_y, ref_x};
    obs_log[cycle%LOG_LEN] = obs_data;
  end

  // what a completed capture holds
  logic [128:0] model_ref[CAP_LEN];
  logic [31:0] model_obs[CAP_LEN];
  int start_cycle;
  int start_delay;
  int done_count;
  int done_cycle;

  always @(posedge clk) begin
    if (rst_n && done) begin
      done_count++;
      done_cycle = cycle;
    end
  end

  // inputs change just after an edge and outputs are read there, so both belong to one cycle
  task automatic step(input int count = 1);
    repeat (count) begin
      @(posedge clk);
      #1;
    end
  endtask

  // start a capture in the next cycle and record what it must hold
  task automatic begin_capture(input int delay, input int id);
    cdelay = 8'(delay);
    chain = 6'(id);
    gen = 8'(id * 3);
    nbr_live = 2'(id);
    env_max = 31'(id * 12345);
    start = 1'b1;
    if (!free) fail("start while the buffer is not free");
    start_cycle = cycle;
    start_delay = delay;
    step();
    start = 1'b0;
    chain = '1;
    gen = '1;
    nbr_live = '1;
    env_max = '1;
    cdelay = ~8'(delay);
  endtask

  task automatic expect_model();
    for (int i = 0; i < CAP_LEN; i++) begin
      model_ref[i] = ref_log[(start_cycle+i)%LOG_LEN];
      model_obs[i] = obs_log[(start_cycle+start_delay+i)%LOG_LEN];
    end
  endtask

  task automatic finish_capture(input int id);
    int done_before;
    done_before = done_count;
    while (done_count == done_before) begin
      if (free) fail("buffer free during a capture");
      if (cycle > start_cycle + start_delay + CAP_LEN + 10) begin
        fail("no done");
        return;
      end
      step();
    end
    if (done_cycle != start_cycle + start_delay + CAP_LEN + 1) begin
      fail($sformatf(
           "done at +%0d, expected +%0d", done_cycle - start_cycle, start_delay + CAP_LEN + 1));
    end
    expect_model();
    if (held_chain != 6'(id) || held_gen != 8'(id * 3) || held_nbr_live != 2'(id) ||
        held_env_max != 31'(id * 12345)) begin
      fail("metadata not the values of the start cycle");
    end
  endtask

  bit clip_seen[2];

  // the aligner reads both memories in one cycle, in a scrambled order
  task automatic check_contents();
    int ref_index;
    int obs_index;
    for (int i = 0; i < CAP_LEN; i++) begin
      ref_index = (i * 1237) % CAP_LEN;
      obs_index = (i * 2903 + 11) % CAP_LEN;
      rd_en = 1'b1;
      rd_ref_addr = 12'(ref_index);
      rd_obs_addr = 12'(obs_index);
      step();
      rd_en = 1'b0;
      if (rd_ref !== model_ref[ref_index][127:0]) begin
        fail($sformatf("reference word %0d differs", ref_index));
      end
      if (rd_clip !== model_ref[ref_index][128]) begin
        fail($sformatf("clip hit %0d differs", ref_index));
      end
      clip_seen[rd_clip] = 1'b1;
      if (rd_obs !== model_obs[obs_index]) fail($sformatf("observation %0d differs", obs_index));
      if (free) fail("buffer free while held");
    end
  endtask

  task automatic release_now();
    release_cap = 1'b1;
    step();
    release_cap = 1'b0;
    step();
    if (!free && !exp_lock) fail("buffer not free after the release");
  endtask

  // trailer fields of the export, in the upper half of an observation read
  function automatic logic [63:0] metadata(input int id, input bit complete);
    return {1'b0, 31'(id * 12345), 7'd0, complete, 6'd0, 2'(id), 8'(id * 3), 2'd0, 6'(id)};
  endfunction

  task automatic export_all(input int id);
    int index;
    for (int i = 0; i < 2 * CAP_LEN; i++) begin
      index = (i * 3001) % (2 * CAP_LEN);
      if (!exp_granted) fail("export read without the grant");
      exp_rd_en = 1'b1;
      exp_addr  = 13'(index);
      step();
      exp_rd_en = 1'b0;
      if (index < CAP_LEN) begin
        if (exp_data !== model_ref[index][127:0]) begin
          fail($sformatf("export word %0d differs", index));
        end
      end else if (exp_data !== {metadata(
              id, 1'b1
          ), 31'd0, model_ref[index-CAP_LEN][128], model_obs[index-CAP_LEN]}) begin
        fail($sformatf("export observation %0d differs", index - CAP_LEN));
      end
    end
  endtask

  // an aborted capture leaves its metadata with the complete bit low
  task automatic export_metadata(input int id, input bit complete);
    exp_lock = 1'b1;
    step(2);
    if (!exp_granted) fail("lock not granted while idle");
    for (int i = 0; i < 8; i++) begin
      exp_rd_en = 1'b1;
      exp_addr  = 13'(CAP_LEN + 517 * i);
      step();
      exp_rd_en = 1'b0;
      if (exp_data[127:64] !== metadata(id, complete) || exp_data[63:33] !== 31'd0) begin
        fail($sformatf("export metadata %h, expected %h", exp_data[127:64], metadata(id, complete)
             ));
      end
    end
    exp_lock = 1'b0;
    step(2);
  endtask

  // abort points after the start, from the first cycles to the last observation sample and the
  // cycle of its write
  int abort_at[5] = '{1, 100, 4110, 4125, 4126};

  initial begin
    int done_before;
    rst_n = 1'b0;
    start = 1'b0;
    abort = 1'b0;
    cdelay = '0;
    chain = '0;
    gen = '0;
    nbr_live = '0;
    env_max = '0;
    rd_en = 1'b0;
    rd_ref_addr = '0;
    rd_obs_addr = '0;
    release_cap = 1'b0;
    exp_lock = 1'b0;
    exp_rd_en = 1'b0;
    exp_addr = '0;
    step(5);
    if (free || done || exp_granted) fail("outputs active in reset");
    rst_n = 1'b1;
    step(3);
    if (!free) fail("buffer not free after reset");

    // a buffer that has held no capture exports a zero trailer
    export_metadata(0, 1'b0);

    // delays 0 and 255, contents through the aligner port
    begin_capture(0, 5);
    finish_capture(5);
    check_contents();
    release_now();

    begin_capture(255, 9);
    finish_capture(9);
    check_contents();
    release_now();

    begin_capture(77, 17);
    finish_capture(17);
    check_contents();
    release_now();

    // aborts drop the capture and free the buffer at once
    foreach (abort_at[trial]) begin
      int wait_cycles;
      wait_cycles = abort_at[trial];
      done_before = done_count;
      begin_capture(30, 20 + trial);
      step(wait_cycles - 1);
      abort = 1'b1;
      step();
      abort = 1'b0;
      step();
      if (!free) fail($sformatf("buffer not free after an abort at +%0d", wait_cycles));
      step(CAP_LEN + 300);
      if (done_count != done_before) fail($sformatf("done after an abort at +%0d", wait_cycles));
    end

    export_metadata(20 + $size(abort_at) - 1, 1'b0);

    // the capture after aborts is whole
    begin_capture(3, 30);
    finish_capture(30);
    check_contents();
    release_now();

    // an export lock while free is granted, the buffer reads as taken and a start is refused
    exp_lock = 1'b1;
    if (!free) fail("buffer not free done_before the lock");
    step();
    if (free) fail("free while the export asks for the lock");
    step();
    if (!exp_granted) fail("lock not granted while idle");
    done_before = done_count;
    start = 1'b1;
    step();
    start = 1'b0;
    step(10);
    export_all(30);
    exp_lock = 1'b0;
    step(2);
    if (exp_granted) fail("grant held after the lock dropped");
    if (!free) fail("buffer not free after the export, so a start got through the lock");
    step(CAP_LEN + 300);
    if (done_count != done_before) fail("a capture started under the export lock");

    // lock requested during a capture waits for the capture and its release
    begin_capture(12, 40);
    step(100);
    exp_lock = 1'b1;
    finish_capture(40);
    if (exp_granted) fail("lock granted during a capture");
    check_contents();
    if (exp_granted) fail("lock granted while held");
    release_cap = 1'b1;
    step();
    release_cap = 1'b0;
    step(2);
    if (!exp_granted) fail("lock not granted after the release");
    if (free) fail("free while the export holds the lock");
    export_all(40);
    exp_lock = 1'b0;
    step(2);

    // the export wins over a start in the same cycle
    exp_lock = 1'b1;
    start = 1'b1;
    step();
    start = 1'b0;
    step(2);
    if (!exp_granted) fail("export lost to a start in the same cycle");
    exp_lock = 1'b0;
    step(3);
    if (!free) fail("buffer not free at the end");

    if (!clip_seen[0] || !clip_seen[1]) fail("clip hit not read back both ways");

    if (errors != 0) begin
      $error("%0d errors", errors);
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
