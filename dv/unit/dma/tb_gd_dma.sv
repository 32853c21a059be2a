module tb_gd_dma #(
    parameter int NUM_OBS = 2
);

  localparam int NUM_CHAINS = 8;
  localparam int EXP_RD_LAT = 2;

  localparam int IMAGE_COEFS = 40;
  localparam int REF_BEATS = 4096;
  localparam int OBS_BEATS = 1024;
  localparam int CLIP_BEATS = 32;
  localparam int CAPTURE_BEATS = REF_BEATS + OBS_BEATS + CLIP_BEATS + 1;

  localparam int TABLE_POINTS = 8;
  localparam int POINT_BEATS = IMAGE_COEFS / 2;
  localparam int TABLE_BEATS = TABLE_POINTS * POINT_BEATS + 1;

  localparam logic [2:0] KIND_IMAGE = 3'd1;
  localparam logic [2:0] KIND_CAPTURE = 3'd2;
  localparam logic [2:0] KIND_METRICS = 3'd3;
  localparam logic [2:0] KIND_TABLE_LOAD = 3'd4;
  localparam logic [2:0] KIND_TABLE_EXPORT = 3'd5;

  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [1:0] RESP_DECERR = 2'd3;

  logic                   clk = 1'b0;
  logic                   rst_n;

  logic                   s_cmd_valid;
  logic                   s_cmd_ready;
  logic [            2:0] s_cmd_kind;
  logic [            5:0] s_cmd_chain;
  logic [            2:0] s_cmd_point;
  logic [           31:0] s_cmd_addr;
  logic [           23:0] s_cmd_len;
  logic                   s_load_accept;
  logic [            5:0] s_load_chain;
  logic [            2:0] m_level;
  logic                   m_busy;
  logic                   m_error;
  logic [            7:0] m_done_count;
  logic                   m_irq_done;
  logic                   m_irq_error;
  logic                   m_img_valid;
  logic                   m_img_ready;
  logic [            5:0] m_img_chain;
  logic [           63:0] m_img_coef;
  logic                   m_img_last;
  logic [ NUM_CHAINS-1:0] m_xfer;
  logic                   m_tld_valid;
  logic                   m_tld_ready;
  logic [            5:0] m_tld_chain;
  logic [            2:0] m_tld_point;
  logic [           63:0] m_tld_coef;
  logic                   m_tld_last;
  logic                   m_tex_valid;
  logic                   m_tex_ready;
  logic [            5:0] m_tex_chain;
  logic [            2:0] m_tex_point;
  logic                   s_tex_valid;
  logic [           63:0] s_tex_coef;
  logic                   s_tex_last;
  logic                   s_tex_point_valid;
  logic [    NUM_OBS-1:0] m_exp_lock;
  logic [    NUM_OBS-1:0] s_exp_granted;
  logic                   m_exp_rd_en;
  logic [           12:0] m_exp_addr;
  logic [128*NUM_OBS-1:0] s_exp_data;
  logic                   m_met_req;
  logic [            5:0] m_met_chain;
  logic                   s_met_ack;
  logic [          127:0] s_met_data;
  logic [            3:0] m_axi_awid;
  logic [           31:0] m_axi_awaddr;
  logic [            7:0] m_axi_awlen;
  logic [            2:0] m_axi_awsize;
  logic [            1:0] m_axi_awburst;
  logic                   m_axi_awlock;
  logic [            3:0] m_axi_awcache;
  logic [            2:0] m_axi_awprot;
  logic [            3:0] m_axi_awqos;
  logic                   m_axi_awvalid;
  logic                   m_axi_awready;
  logic [          127:0] m_axi_wdata;
  logic [           15:0] m_axi_wstrb;
  logic                   m_axi_wlast;
  logic                   m_axi_wvalid;
  logic                   m_axi_wready;
  logic [            3:0] m_axi_bid;
  logic [            1:0] m_axi_bresp;
  logic                   m_axi_bvalid;
  logic                   m_axi_bready;
  logic [            3:0] m_axi_arid;
  logic [           31:0] m_axi_araddr;
  logic [            7:0] m_axi_arlen;
  logic [            2:0] m_axi_arsize;
  logic [            1:0] m_axi_arburst;
  logic                   m_axi_arlock;
  logic [            3:0] m_axi_arcache;
  logic [            2:0] m_axi_arprot;
  logic [            3:0] m_axi_arqos;
  logic                   m_axi_arvalid;
  logic                   m_axi_arready;
  logic [            3:0] m_axi_rid;
  logic [          127:0] m_axi_rdata;
  logic [            1:0] m_axi_rresp;
  logic                   m_axi_rlast;
  logic                   m_axi_rvalid;
  logic                   m_axi_rready;

  always #5 clk = ~clk;

  gd_dma #(
      .NUM_OBS   (NUM_OBS),
      .NUM_CHAINS(NUM_CHAINS),
      .EXP_RD_LAT(EXP_RD_LAT)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_cmd_valid      (s_cmd_valid),
      .s_cmd_ready      (s_cmd_ready),
      .s_cmd_kind       (s_cmd_kind),
      .s_cmd_chain      (s_cmd_chain),
      .s_cmd_point      (s_cmd_point),
      .s_cmd_addr       (s_cmd_addr),
      .s_cmd_len        (s_cmd_len),
      .s_load_accept    (s_load_accept),
      .s_load_chain     (s_load_chain),
      .m_level          (m_level),
      .m_busy           (m_busy),
      .m_error          (m_error),
      .m_done_count     (m_done_count),
      .m_irq_done       (m_irq_done),
      .m_irq_error      (m_irq_error),
      .m_img_valid      (m_img_valid),
      .m_img_ready      (m_img_ready),
      .m_img_chain      (m_img_chain),
      .m_img_coef       (m_img_coef),
      .m_img_last       (m_img_last),
      .m_xfer           (m_xfer),
      .m_tld_valid      (m_tld_valid),
      .m_tld_ready      (m_tld_ready),
      .m_tld_chain      (m_tld_chain),
      .m_tld_point      (m_tld_point),
      .m_tld_coef       (m_tld_coef),
      .m_tld_last       (m_tld_last),
      .m_tex_valid      (m_tex_valid),
      .m_tex_ready      (m_tex_ready),
      .m_tex_chain      (m_tex_chain),
      .m_tex_point      (m_tex_point),
      .s_tex_valid      (s_tex_valid),
      .s_tex_coef       (s_tex_coef),
      .s_tex_last       (s_tex_last),
      .s_tex_point_valid(s_tex_point_valid),
      .m_exp_lock       (m_exp_lock),
      .s_exp_granted    (s_exp_granted),
      .m_exp_rd_en      (m_exp_rd_en),
      .m_exp_addr       (m_exp_addr),
      .s_exp_data       (s_exp_data),
      .m_met_req        (m_met_req),
      .m_met_chain      (m_met_chain),
      .s_met_ack        (s_met_ack),
      .s_met_data       (s_met_data),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awlock     (m_axi_awlock),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_awqos      (m_axi_awqos),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arlock     (m_axi_arlock),
      .m_axi_arcache    (m_axi_arcache),
      .m_axi_arprot     (m_axi_arprot),
      .m_axi_arqos      (m_axi_arqos),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready)
  );

  int errors = 0;
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // stimulus words
  function automatic logic [31:0] mix(int a, int b, int c);
    logic [31:0] h = 32'h9e3779b9 ^ a;
    h = (h ^ (h >> 15)) * 32'h2c1b3c6d + b;
    h = (h ^ (h >> 12)) * 32'h297a2d39 + c;
    return h ^ (h >> 15);
  endfunction

  function automatic logic [127:0] ref_word(int input_index, int index);
    return {
      mix(input_index, index, 3),
      mix(input_index, index, 2),
      mix(input_index, index, 1),
      mix(input_index, index, 0)
    };
  endfunction

  function automatic logic [31:0] obs_sample(int input_index, int index);
    return mix(input_index + 16, index, 7);
  endfunction

  function automatic logic clip_hit(int input_index, int index);
    return mix(input_index + 32, index, 5) % 23 == 0;
  endfunction

  // the upper half of an observation read carries the capture's metadata
  function automatic logic [63:0] capture_metadata(int input_index);
    return {mix(input_index, 48, 9), mix(input_index, 49, 9)};
  endfunction

  function automatic logic [127:0] metric_word(int chain);
    return {mix(chain, 0, 11), mix(chain, 1, 11), mix(chain, 2, 11), mix(chain, 3, 11)};
  endfunction

  // export layout: reference beats, observation beats, clip hit beats, trailer
  function automatic logic [127:0] capture_beat(int input_index, int beat);
    logic [127:0] word;
    if (beat < REF_BEATS) return ref_word(input_index, beat);
    beat -= REF_BEATS;
    if (beat < OBS_BEATS) begin
      for (int k = 0; k < 4; k++) word[32*k+:32] = obs_sample(input_index, 4 * beat + k);
      return word;
    end
    beat -= OBS_BEATS;
    if (beat < CLIP_BEATS) begin
      for (int k = 0; k < 128; k++) word[k] = clip_hit(input_index, 128 * beat + k);
      return word;
    end
    return {64'd0, capture_metadata(input_index)};
  endfunction

  // completer memory, one word per 16-byte beat
  logic [127:0] mem                           [int];
  int           read_error_beat = -1;
  logic [  1:0] read_error_resp = RESP_SLVERR;
  int           write_error_burst = -1;
  int           ready_pct = 70;
  int           response_delay_max = 6;
  int           b_delay_max = 8;

  typedef struct {
    int beat;
    int len;
  } burst_t;

  burst_t ar_log         [$];
  burst_t aw_log         [$];

  // read channels
  burst_t read_queue     [$];
  int     read_index;
  int     read_wait;
  int     reads_open;
  int     reads_open_max;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_arready <= 1'b0;
      m_axi_rvalid  <= 1'b0;
      m_axi_rlast   <= 1'b0;
      read_queue.delete();
      read_index = 0;
      read_wait  = 0;
      reads_open = 0;
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        automatic burst_t burst = '{beat: int'(m_axi_araddr >> 4), len: int'(m_axi_arlen) + 1};
        read_queue.push_back(burst);
        ar_log.push_back(burst);
        reads_open++;
        if (reads_open > reads_open_max) reads_open_max = reads_open;
      end
      m_axi_arready <= $urandom_range(0, 99) < ready_pct;

      if (m_axi_rvalid && m_axi_rready) begin
        if (m_axi_rlast) begin
          void'(read_queue.pop_front());
          read_index = 0;
          read_wait  = $urandom_range(0, response_delay_max);
          reads_open--;
        end else begin
          read_index++;
        end
        m_axi_rvalid <= 1'b0;
      end

      if (!(m_axi_rvalid && !m_axi_rready)) begin
        if (read_wait > 0) begin
          read_wait--;
          m_axi_rvalid <= 1'b0;
        end else if (read_queue.size() > 0 && $urandom_range(0, 99) < ready_pct) begin
          automatic int beat = read_queue[0].beat + read_index;
          m_axi_rvalid <= 1'b1;
          m_axi_rdata  <= mem.exists(beat) ? mem[beat] : 128'hx;
          m_axi_rresp  <= (beat == read_error_beat) ? read_error_resp : RESP_OKAY;
          m_axi_rlast  <= read_index == read_queue[0].len - 1;
        end else begin
          m_axi_rvalid <= 1'b0;
        end
      end
    end
  end

  // a waiting write beat holds every bit, unknown ones included
  logic         w_waiting;
  logic [144:0] w_held;
  int           w_changes;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_waiting <= 1'b0;
    end else begin
      if (w_waiting && {m_axi_wvalid, m_axi_wdata, m_axi_wstrb, m_axi_wlast} !== {1'b1, w_held}) begin
        if (w_changes < 4) $error("waiting write beat changed in cycle %0d", cycle);
        w_changes++;
        errors++;
      end
      w_waiting <= m_axi_wvalid && !m_axi_wready;
      w_held    <= {m_axi_wdata, m_axi_wstrb, m_axi_wlast};
    end
  end

  // write channels
  burst_t write_queue     [$];
  int     write_index;
  int     write_bursts;
  int     writes_open;
  int     writes_open_max;
  int     b_queue         [$];
  int     b_wait;
  logic   b_error_queue   [$];
  int     early_beats;

  typedef struct {
    logic [127:0] data;
    logic         last;
  } w_beat_t;

  w_beat_t w_beats[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
      write_queue.delete();
      w_beats.delete();
      b_queue.delete();
      b_error_queue.delete();
      write_index = 0;
      writes_open = 0;
      b_wait = 0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        automatic burst_t burst = '{beat: int'(m_axi_awaddr >> 4), len: int'(m_axi_awlen) + 1};
        write_queue.push_back(burst);
        aw_log.push_back(burst);
        writes_open++;
        if (writes_open > writes_open_max) writes_open_max = writes_open;
      end
      m_axi_awready <= $urandom_range(0, 99) < ready_pct;

      // AXI lets write data come ahead of its address, so such beats wait here for it
      if (m_axi_wvalid && m_axi_wready) begin
        w_beats.push_back('{data: m_axi_wdata, last: m_axi_wlast});
        if (write_queue.size() == 0) early_beats++;
      end
      while (write_queue.size() > 0 && w_beats.size() > 0) begin
        automatic bit failing = write_bursts == write_error_burst;
        automatic w_beat_t w_beat = w_beats.pop_front();
        if (w_beat.last != (write_index == write_queue[0].len - 1)) begin
          $error("wlast %0d at beat %0d of %0d", w_beat.last, write_index, write_queue[0].len);
          errors++;
        end
        if (!failing) mem[write_queue[0].beat+write_index] = w_beat.data;
        if (w_beat.last) begin
          void'(write_queue.pop_front());
          b_error_queue.push_back(failing);
          b_queue.push_back($urandom_range(0, b_delay_max));
          write_bursts++;
          write_index = 0;
        end else begin
          write_index++;
        end
      end
      m_axi_wready <= $urandom_range(0, 99) < ready_pct;

      if (m_axi_bvalid && m_axi_bready) begin
        m_axi_bvalid <= 1'b0;
        writes_open--;
      end else if (!m_axi_bvalid && b_queue.size() > 0) begin
        if (b_queue[0] > 0) begin
          b_queue[0]--;
        end else begin
          void'(b_queue.pop_front());
          m_axi_bvalid <= 1'b1;
          m_axi_bresp  <= b_error_queue.pop_front() ? RESP_SLVERR : RESP_OKAY;
        end
      end
    end
  end

  // capture buffers of both inputs
  logic [       12:0] exp_addr_pipe[EXP_RD_LAT];
  logic [NUM_OBS-1:0] exp_held_pipe[EXP_RD_LAT];
  int                 grant_wait   [   NUM_OBS];
  int                 exp_reads;

  always @(posedge clk) begin
    for (int i = 0; i < NUM_OBS; i++) begin
      if (!rst_n || !m_exp_lock[i]) begin
        s_exp_granted[i] <= 1'b0;
        grant_wait[i] = $urandom_range(0, 20);
      end else if (grant_wait[i] > 0) begin
        grant_wait[i]--;
      end else begin
        s_exp_granted[i] <= 1'b1;
      end
    end
    if (rst_n && m_exp_rd_en) begin
      exp_reads++;
      if (!(|(m_exp_lock & s_exp_granted))) begin
        $error("capture read without a granted lock");
        errors++;
      end
    end
    if (rst_n && $countones(m_exp_lock) > 1) begin
      $error("capture buffers of %0d inputs locked at once", $countones(m_exp_lock));
      errors++;
    end
    exp_addr_pipe[0] <= m_exp_rd_en ? m_exp_addr : 13'hx;
    exp_held_pipe[0] <= m_exp_lock & s_exp_granted;
    for (int stage = 1; stage < EXP_RD_LAT; stage++) begin
      exp_addr_pipe[stage] <= exp_addr_pipe[stage-1];
      exp_held_pipe[stage] <= exp_held_pipe[stage-1];
    end
  end

  // a buffer that has held no capture since reset returns unknown samples and zero metadata
  bit blank_buffer[NUM_OBS];

  // a buffer that the export does not hold can take the next capture at any time, so its
  // data is unknown to the export
  always_comb begin
    for (int i = 0; i < NUM_OBS; i++) begin
      automatic logic [12:0] addr = exp_addr_pipe[EXP_RD_LAT-1];
      if ($isunknown(addr) || !exp_held_pipe[EXP_RD_LAT-1][i]) s_exp_data[128*i+:128] = 'x;
      else if (blank_buffer[i] && addr < REF_BEATS) s_exp_data[128*i+:128] = 'x;
      else if (blank_buffer[i]) s_exp_data[128*i+:128] = {64'd0, 64'hx};
      else if (addr < REF_BEATS) s_exp_data[128*i+:128] = ref_word(i, int'(addr));
      else
        s_exp_data[128*i+:128] = {
          capture_metadata(i),
          31'hx,
          clip_hit(i, int'(addr) - REF_BEATS),
          obs_sample(i, int'(addr) - REF_BEATS)
        };
    end
  end

  // metrics source
  int met_wait;
  int met_chain;
  bit met_open;

  always @(posedge clk) begin
    s_met_ack <= 1'b0;
    if (!rst_n) begin
      met_open = 1'b0;
    end else begin
      if (m_met_req) begin
        if (met_open) begin
          $error("metrics request while one is open");
          errors++;
        end
        met_open  = 1'b1;
        met_chain = m_met_chain;
        met_wait  = $urandom_range(0, 7);
      end else if (met_open) begin
        if (met_wait > 0) begin
          met_wait--;
        end else begin
          s_met_ack  <= 1'b1;
          s_met_data <= metric_word(met_chain);
          met_open = 1'b0;
        end
      end
    end
  end

  // builder sink
  logic [63:0] img_coefs          [$];
  int          img_chain_seen;
  int          img_ready_pct = 60;

  always @(posedge clk) begin
    if (rst_n && m_img_valid && m_img_ready) begin
      img_coefs.push_back(m_img_coef);
      img_chain_seen = m_img_chain;
      if (m_img_last != (img_coefs.size() == IMAGE_COEFS)) begin
        $error("image last %0d at coefficient %0d", m_img_last, img_coefs.size());
        errors++;
      end
    end
    m_img_ready <= $urandom_range(0, 99) < img_ready_pct;
  end

  // table point load sink
  logic [63:0] tld_coefs          [$];
  int          tld_cycles         [$];
  int          tld_chain_seen;
  int          tld_point_seen;
  int          tld_ready_pct = 60;

  always @(posedge clk) begin
    if (rst_n && m_tld_valid && m_tld_ready) begin
      tld_coefs.push_back(m_tld_coef);
      tld_cycles.push_back(cycle);
      tld_chain_seen = m_tld_chain;
      tld_point_seen = m_tld_point;
      if (m_tld_last != (tld_coefs.size() == IMAGE_COEFS)) begin
        $error("table load last %0d at coefficient %0d", m_tld_last, tld_coefs.size());
        errors++;
      end
    end
    m_tld_ready <= tld_ready_pct >= 100 || $urandom_range(0, 99) < tld_ready_pct;
  end

  // a point load never reaches the builder and an image never reaches the table; commands run
  // in order, each until its completion
  logic [2:0] kinds_queued[$];
  logic [2:0] kind_in_service;

  always_comb kind_in_service = kinds_queued.size() > 0 ? kinds_queued[0] : 3'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      kinds_queued.delete();
    end else begin
      if (m_irq_done) void'(kinds_queued.pop_front());
      if (s_cmd_valid && s_cmd_ready) kinds_queued.push_back(s_cmd_kind);
    end
  end

  always @(posedge clk) begin
    if (rst_n && m_img_valid && kind_in_service != KIND_IMAGE) begin
      $error("builder offered a set during kind %0d", kind_in_service);
      errors++;
    end
    if (rst_n && m_tld_valid && kind_in_service != KIND_TABLE_LOAD) begin
      $error("table offered a point during kind %0d", kind_in_service);
      errors++;
    end
  end

  // load in transfer, seen per chain, from the cycle its command arrives
  int xfer_cycles[int];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (m_xfer[c]) begin
          if (!xfer_cycles.exists(c)) xfer_cycles[c] = 0;
          xfer_cycles[c]++;
        end
      end
      if (s_load_accept && s_load_chain < NUM_CHAINS && !m_xfer[s_load_chain]) begin
        $error("load for chain %0d not in transfer in the cycle its write completes", s_load_chain);
        errors++;
      end
      if (s_cmd_valid && s_cmd_ready && (s_cmd_kind == KIND_IMAGE ||
                                         s_cmd_kind == KIND_TABLE_LOAD) &&
          s_cmd_chain < NUM_CHAINS && !m_xfer[s_cmd_chain]) begin
        $error("load for chain %0d not in transfer in the cycle its command arrives", s_cmd_chain);
        errors++;
      end
    end
  end

  // table of every chain, read one point at a time as the table unit does: a request is taken
  // when the port is free, and its 40 words follow without a stall
  logic [63:0] table_word         [int][TABLE_POINTS] [IMAGE_COEFS];
  bit          table_valid        [int][TABLE_POINTS];
  int          tex_ready_pct = 30;
  int          tex_delay_max = 12;
  int          tex_requests;
  bit          tex_busy;
  int          tex_wait;
  int          tex_index;
  int          tex_chain;
  int          tex_point;

  function automatic logic [63:0] table_coef(int chain, int point, int index);
    return {mix(chain, point, index + 100), mix(chain, point, index + 200)};
  endfunction

  function automatic void fill_table(int chain, logic [7:0] valid);
    for (int k = 0; k < TABLE_POINTS; k++) begin
      table_valid[chain][k] = valid[k];
      for (int c = 0; c < IMAGE_COEFS; c++) table_word[chain][k][c] = table_coef(chain, k, c);
    end
  endfunction

  always @(posedge clk) begin
    s_tex_valid <= 1'b0;
    s_tex_last  <= 1'b0;
    if (!rst_n) begin
      m_tex_ready <= 1'b0;
      tex_busy = 1'b0;
    end else begin
      if (m_tex_valid && m_tex_ready) begin
        tex_busy  = 1'b1;
        tex_chain = m_tex_chain;
        tex_point = m_tex_point;
        tex_index = 0;
        tex_wait  = $urandom_range(0, tex_delay_max);
        tex_requests++;
      end else if (tex_busy && tex_wait > 0) begin
        tex_wait--;
      end else if (tex_busy) begin
        s_tex_valid       <= 1'b1;
        s_tex_coef        <= table_word[tex_chain][tex_point][tex_index];
        s_tex_last        <= tex_index == IMAGE_COEFS - 1;
        s_tex_point_valid <= table_valid[tex_chain][tex_point];
        if (tex_index == IMAGE_COEFS - 1) tex_busy = 1'b0;
        tex_index++;
      end
      m_tex_ready <= !tex_busy && !(m_tex_valid && m_tex_ready) && $urandom_range(
          0, 99
      ) < tex_ready_pct;
    end
  end

  // interrupts and completions
  int irq_done_count;
  int irq_error_count;

  always @(posedge clk) begin
    if (rst_n && m_irq_done) irq_done_count++;
    if (rst_n && m_irq_error) irq_error_count++;
  end

  // commands, driven between edges
  // a load is announced in the cycle its register write completes, a cycle ahead of its command
  task automatic send_command(logic [2:0] kind, int chain, logic [31:0] addr, int len,
                              int point = 0);
    @(negedge clk);
    if (kind == KIND_IMAGE || kind == KIND_TABLE_LOAD) begin
      s_load_accept = 1'b1;
      s_load_chain  = 6'(chain);
      @(negedge clk);
      s_load_accept = 1'b0;
    end
    s_cmd_valid = 1'b1;
    s_cmd_kind  = kind;
    s_cmd_chain = 6'(chain);
    s_cmd_point = 3'(point);
    s_cmd_addr  = addr;
    s_cmd_len   = 24'(len);
    #1;
    while (!s_cmd_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    @(negedge clk);
    s_cmd_valid = 1'b0;
  endtask

  task automatic wait_idle(int limit = 200000);
    int waited = 0;
    repeat (3) @(posedge clk);
    while ((m_busy || m_level != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (m_busy || m_level != 0) begin
      $error("dma still busy after %0d cycles", limit);
      errors++;
    end
    repeat (2) @(posedge clk);
  endtask

  function automatic void fill_image(int beat);
    for (int i = 0; i < IMAGE_COEFS / 2; i++) begin
      mem[beat+i] = {mix(beat, i, 21), mix(beat, i, 20), mix(beat, i, 19), mix(beat, i, 18)};
    end
  endfunction

  function automatic void check_image(int beat, int chain, string label);
    if (img_coefs.size() != IMAGE_COEFS) begin
      $error("%s: %0d coefficients handed over", label, img_coefs.size());
      errors++;
      return;
    end
    for (int c = 0; c < IMAGE_COEFS; c++) begin
      logic [63:0] expected = mem[beat+c/2][64*(c%2)+:64];
      if (img_coefs[c] !== expected) begin
        $error("%s: coefficient %0d %h, expected %h", label, c, img_coefs[c], expected);
        errors++;
      end
    end
    if (img_chain_seen != chain) begin
      $error("%s: chain %0d, expected %0d", label, img_chain_seen, chain);
      errors++;
    end
    img_coefs.delete();
  endfunction

  function automatic void check_split(ref burst_t log[$], input int first_beat, input int beats,
                                      input string label);
    int expected_beat = first_beat;
    int left = beats;
    while (left > 0) begin
      int to_page = 256 - (expected_beat % 256);
      int len = (left < 16) ? left : 16;
      if (to_page < len) len = to_page;
      if (log.size() == 0) begin
        $error("%s: burst at beat %0d missing", label, expected_beat);
        errors++;
        return;
      end
      if (log[0].beat != expected_beat || log[0].len != len) begin
        $error("%s: burst at beat %0d of %0d beats, expected beat %0d of %0d", label, log[0].beat,
               log[0].len, expected_beat, len);
        errors++;
      end
      void'(log.pop_front());
      expected_beat += len;
      left -= len;
    end
    if (log.size() != 0) begin
      $error("%s: %0d extra bursts", label, log.size());
      errors++;
      log.delete();
    end
  endfunction

  function automatic void expect_status(bit error, int done_count, string label);
    if (m_error !== error || m_done_count !== 8'(done_count)) begin
      $error("%s: error %0d done %0d, expected %0d and %0d", label, m_error, m_done_count, error,
             done_count);
      errors++;
    end
  endfunction

  int commands_done = 0;

  task automatic test_image(int beat, int chain, string label);
    fill_image(beat);
    send_command(KIND_IMAGE, chain, beat * 16, 0);
    wait_idle();
    commands_done++;
    check_image(beat, chain, label);
    check_split(ar_log, beat, IMAGE_COEFS / 2, label);
    expect_status(1'b0, commands_done, label);
  endtask

  task automatic test_image_error(int beat, int bad_beat, logic [1:0] resp, string label);
    int irq_before = irq_error_count;
    fill_image(beat);
    read_error_beat = bad_beat;
    read_error_resp = resp;
    send_command(KIND_IMAGE, 5, beat * 16, 0);
    wait_idle();
    commands_done++;
    read_error_beat = -1;
    if (img_coefs.size() != 0) begin
      $error("%s: %0d coefficients handed over after an error", label, img_coefs.size());
      errors++;
      img_coefs.delete();
    end
    if (irq_error_count != irq_before + 1) begin
      $error("%s: error interrupt count %0d", label, irq_error_count - irq_before);
      errors++;
    end
    if (reads_open != 0) begin
      $error("%s: %0d reads left open", label, reads_open);
      errors++;
    end
    expect_status(1'b1, commands_done, label);
    ar_log.delete();
  endtask

  // a command naming an input that the build lacks exports input 0
  task automatic check_capture(int input_index, int first_beat, int beats, string label);
    int mismatches = 0;
    int source = (input_index < NUM_OBS) ? input_index : 0;
    for (int b = 0; b < beats; b++) begin
      logic [127:0] expected = capture_beat(source, b);
      if (!mem.exists(first_beat + b) || mem[first_beat+b] !== expected) begin
        if (mismatches < 6) begin
          $error("%s: beat %0d %h, expected %h", label, b, mem.exists(first_beat + b
                 ) ? mem[first_beat+b] : 128'hx, expected);
        end
        mismatches++;
      end
    end
    if (mem.exists(first_beat + beats)) begin
      $error("%s: write past the length", label);
      mismatches++;
    end
    errors += mismatches;
  endtask

  task automatic test_capture(int input_index, int beat, int bytes, string label);
    int beats = bytes / 16;
    if (beats > CAPTURE_BEATS) beats = CAPTURE_BEATS;
    send_command(KIND_CAPTURE, input_index, beat * 16, bytes);
    wait_idle();
    commands_done++;
    check_capture(input_index, beat, beats, label);
    check_split(aw_log, beat, beats, label);
    if (m_exp_lock != 0) begin
      $error("%s: lock held after the export", label);
      errors++;
    end
    expect_status(1'b0, commands_done, label);
  endtask

  // Export of a buffer that has held no capture since reset. The sample beats are RAM
  // contents and may be unknown, the trailer is zero, and unknown data still holds while
  // the completer stalls.
  task automatic test_blank_capture(int input_index, int beat);
    int source = (input_index < NUM_OBS) ? input_index : 0;
    int written = 0;
    int ready_before = ready_pct;
    blank_buffer[source] = 1'b1;
    ready_pct = 30;
    send_command(KIND_CAPTURE, input_index, beat * 16, CAPTURE_BEATS * 16);
    wait_idle();
    commands_done++;
    ready_pct = ready_before;
    blank_buffer[source] = 1'b0;
    for (int b = 0; b < CAPTURE_BEATS; b++) if (mem.exists(beat + b)) written++;
    if (written != CAPTURE_BEATS) begin
      $error("blank capture: %0d beats written, expected %0d", written, CAPTURE_BEATS);
      errors++;
    end
    if (!mem.exists(beat + CAPTURE_BEATS - 1) || mem[beat+CAPTURE_BEATS-1] !== 128'd0) begin
      $error("blank capture: trailer %h, expected zero", mem.exists(beat + CAPTURE_BEATS - 1
             ) ? mem[beat+CAPTURE_BEATS-1] : 128'hx);
      errors++;
    end
    check_split(aw_log, beat, CAPTURE_BEATS, "blank capture");
    expect_status(1'b0, commands_done, "blank capture");
  endtask

  task automatic test_capture_error();
    int irq_before = irq_error_count;
    write_error_burst = write_bursts + 40;
    send_command(KIND_CAPTURE, 0, 32'h0008_0000, 65536);
    wait_idle();
    commands_done++;
    write_error_burst = -1;
    if (irq_error_count != irq_before + 1 || writes_open != 0 || m_exp_lock != 0) begin
      $error("write error: interrupts %0d, writes open %0d, lock %b", irq_error_count - irq_before,
             writes_open, m_exp_lock);
      errors++;
    end
    if (aw_log.size() < 41 || aw_log.size() > 44) begin
      $error("write error: %0d bursts issued, expected 41 to 44", aw_log.size());
      errors++;
    end
    expect_status(1'b1, commands_done, "write error");
    aw_log.delete();
  endtask

  task automatic test_metrics(int beat);
    send_command(KIND_METRICS, 0, beat * 16, 0);
    wait_idle();
    commands_done++;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (!mem.exists(beat + c) || mem[beat+c] !== metric_word(c)) begin
        $error("metrics: chain %0d word wrong", c);
        errors++;
      end
    end
    check_split(aw_log, beat, NUM_CHAINS, "metrics");
    expect_status(1'b0, commands_done, "metrics");
  endtask

  // a point load hands the 40 words over with its chain and point, like an image
  task automatic test_table_load(int beat, int chain, int point, string label);
    xfer_cycles.delete();
    fill_image(beat);
    send_command(KIND_TABLE_LOAD, chain, beat * 16, 12345, point);
    wait_idle();
    commands_done++;
    if (tld_coefs.size() != IMAGE_COEFS) begin
      $error("%s: %0d words handed over", label, tld_coefs.size());
      errors++;
    end else begin
      for (int c = 0; c < IMAGE_COEFS; c++) begin
        logic [63:0] expected = mem[beat+c/2][64*(c%2)+:64];
        if (tld_coefs[c] !== expected) begin
          $error("%s: word %0d %h, expected %h", label, c, tld_coefs[c], expected);
          errors++;
        end
      end
    end
    if (tld_chain_seen != chain || tld_point_seen != point) begin
      $error("%s: chain %0d point %0d, expected %0d and %0d", label, tld_chain_seen,
             tld_point_seen, chain, point);
      errors++;
    end
    if (img_coefs.size() != 0) begin
      $error("%s: words reached the builder", label);
      errors++;
    end
    if (!xfer_cycles.exists(chain) || xfer_cycles.size() != 1 || m_xfer != '0) begin
      $error("%s: load in transfer not shown for chain %0d alone", label, chain);
      errors++;
    end
    tld_coefs.delete();
    check_split(ar_log, beat, IMAGE_COEFS / 2, label);
    expect_status(1'b0, commands_done, label);
  endtask

  // The table holds its port for the whole point, so the words of a point load follow each
  // other in consecutive cycles when the table takes them.
  task automatic test_table_load_gapless();
    int ready_before = tld_ready_pct;
    tld_ready_pct = 100;
    tld_cycles.delete();
    test_table_load(32'hc00, 1, 6, "table load without gaps");
    tld_ready_pct = ready_before;
    if (tld_cycles.size() != IMAGE_COEFS ||
        tld_cycles[IMAGE_COEFS-1] - tld_cycles[0] != IMAGE_COEFS - 1) begin
      $error("table load without gaps: %0d words over %0d cycles", tld_cycles.size(),
             tld_cycles.size() > 0 ? tld_cycles[$] - tld_cycles[0] + 1 : 0);
      errors++;
    end
  endtask

  // an error on a middle beat leaves the point as it was: no word is handed over
  task automatic test_table_load_error(int beat, int bad_beat, string label);
    int irq_before = irq_error_count;
    int done_before = irq_done_count;
    fill_image(beat);
    read_error_beat = bad_beat;
    read_error_resp = RESP_SLVERR;
    send_command(KIND_TABLE_LOAD, 6, beat * 16, 0, 7);
    wait_idle();
    commands_done++;
    read_error_beat = -1;
    if (tld_coefs.size() != 0) begin
      $error("%s: %0d words handed over after an error", label, tld_coefs.size());
      errors++;
      tld_coefs.delete();
    end
    if (irq_error_count != irq_before + 1 || irq_done_count != done_before + 1) begin
      $error("%s: error interrupts %0d, completions %0d", label, irq_error_count - irq_before,
             irq_done_count - done_before);
      errors++;
    end
    if (reads_open != 0 || m_xfer != '0) begin
      $error("%s: %0d reads left open, in transfer %b", label, reads_open, m_xfer);
      errors++;
    end
    expect_status(1'b1, commands_done, label);
    ar_log.delete();
  endtask

  // beat 20k + m holds coefficients 2m and 2m + 1 of point k, beat 160 the valid bits and chain
  task automatic test_table_export(int chain, logic [7:0] valid, int beat, string label);
    int mismatches = 0;
    int requests = tex_requests;
    fill_table(chain, valid);
    send_command(KIND_TABLE_EXPORT, chain, beat * 16, 16);
    wait_idle();
    commands_done++;
    for (int b = 0; b < TABLE_BEATS; b++) begin
      logic [127:0] expected;
      if (b < TABLE_BEATS - 1) begin
        int k = b / POINT_BEATS;
        int m = b % POINT_BEATS;
        expected = {table_coef(chain, k, 2 * m + 1), table_coef(chain, k, 2 * m)};
      end else begin
        expected = {114'd0, 6'(chain), valid};
      end
      if (!mem.exists(beat + b) || mem[beat+b] !== expected) begin
        if (mismatches < 6) begin
          $error("%s: beat %0d %h, expected %h", label, b, mem.exists(beat + b
                 ) ? mem[beat+b] : 128'hx, expected);
        end
        mismatches++;
      end
    end
    if (mem.exists(beat + TABLE_BEATS)) begin
      $error("%s: write past the trailer", label);
      mismatches++;
    end
    if (tex_requests != requests + TABLE_POINTS) begin
      $error("%s: %0d point reads, expected %0d", label, tex_requests - requests, TABLE_POINTS);
      mismatches++;
    end
    errors += mismatches;
    check_split(aw_log, beat, TABLE_BEATS, label);
    expect_status(1'b0, commands_done, label);
  endtask

  // a write error ends the export once the point read in progress has arrived
  task automatic test_table_export_error();
    int irq_before = irq_error_count;
    fill_table(2, 8'h5a);
    write_error_burst = write_bursts + 3;
    send_command(KIND_TABLE_EXPORT, 2, 32'h000c_0000, 0);
    wait_idle();
    commands_done++;
    write_error_burst = -1;
    if (irq_error_count != irq_before + 1 || writes_open != 0 || tex_busy || m_tex_valid) begin
      $error("table export error: interrupts %0d, writes open %0d, table busy %0d",
             irq_error_count - irq_before, writes_open, tex_busy);
      errors++;
    end
    expect_status(1'b1, commands_done, "table export error");
    aw_log.delete();
  endtask

  // every queued or running load shows its own chain, so two loads of different chains queued
  // behind an export are both in transfer, and each leaves at the end of its own command
  task automatic test_xfer_queued();
    int ready_before = ready_pct;
    int waited = 0;
    fill_image(32'hb00);
    fill_image(32'hb40);
    ready_pct = 10;
    send_command(KIND_METRICS, 0, 32'h0005_0000, 0);
    send_command(KIND_TABLE_LOAD, 2, 32'hb00 * 16, 0, 1);
    repeat (2) @(posedge clk);
    #1;
    if (m_xfer != NUM_CHAINS'(1 << 2) || kind_in_service != KIND_METRICS) begin
      $error("queued table load: in transfer %b during kind %0d", m_xfer, kind_in_service);
      errors++;
    end
    send_command(KIND_IMAGE, 5, 32'hb40 * 16, 0);
    repeat (2) @(posedge clk);
    #1;
    if (m_xfer != NUM_CHAINS'((1 << 2) | (1 << 5)) || kind_in_service != KIND_METRICS) begin
      $error("two queued loads: in transfer %b, expected chains 2 and 5", m_xfer);
      errors++;
    end
    ready_pct = ready_before;
    while (m_xfer[2] && waited < 200000) begin
      @(posedge clk);
      #1;
      waited++;
    end
    if (m_xfer != NUM_CHAINS'(1 << 5) || tld_coefs.size() != IMAGE_COEFS) begin
      $error("table load ended: in transfer %b, %0d point words", m_xfer, tld_coefs.size());
      errors++;
    end
    wait_idle();
    commands_done += 3;
    if (m_xfer != '0 || tld_coefs.size() != IMAGE_COEFS) begin
      $error("queued loads: in transfer %b at the end, %0d point words", m_xfer, tld_coefs.size());
      errors++;
    end
    if (!xfer_cycles.exists(5)) begin
      $error("queued loads: image chain never shown in transfer");
      errors++;
    end
    tld_coefs.delete();
    check_image(32'hb40, 5, "image behind a table load");
    ar_log.delete();
    aw_log.delete();
    expect_status(1'b0, commands_done, "queued loads");
  endtask

  // kinds 0, 6 and 7 are refused by the register file; one that reached the queue would move
  // nothing
  task automatic test_other_kinds();
    int done_before = irq_done_count;
    int ar_before = ar_log.size();
    int aw_before = aw_log.size();
    int requests = tex_requests;
    for (int kind = 6; kind < 8; kind++) begin
      send_command(3'(kind), 1, 32'h000d_0000, 320, 2);
      wait_idle();
      commands_done++;
    end
    if (irq_done_count != done_before + 2 || ar_log.size() != ar_before ||
        aw_log.size() != aw_before || tex_requests != requests || img_coefs.size() != 0 ||
        tld_coefs.size() != 0) begin
      $error("kind 6 or 7 moved data");
      errors++;
    end
    expect_status(1'b0, commands_done, "kinds 6 and 7");
  endtask

  task automatic test_queue();
    int refused = 0;
    int done_before = irq_done_count;
    fill_image(32'h3000);
    ready_pct = 20;
    send_command(KIND_METRICS, 0, 32'h2_0000, 0);
    send_command(KIND_IMAGE, 3, 32'h3_0000, 0);
    send_command(KIND_CAPTURE, 1, 32'hC_0000, 2048);
    send_command(KIND_CAPTURE, 0, 32'h5_0000, 0);
    send_command(KIND_METRICS, 0, 32'h6_0000, 0);
    @(negedge clk);
    if (m_level != 4) begin
      $error("queue level %0d, expected 4", m_level);
      errors++;
    end
    s_cmd_valid = 1'b1;
    s_cmd_kind  = KIND_METRICS;
    #1;
    if (s_cmd_ready) begin
      $error("a fifth command is accepted");
      errors++;
    end
    @(negedge clk);
    s_cmd_valid = 1'b0;
    ready_pct   = 70;
    wait_idle();
    commands_done += 5;
    if (irq_done_count != done_before + 5) begin
      $error("queue: %0d completions, expected 5", irq_done_count - done_before);
      errors++;
    end
    check_image(32'h3000, 3, "queued image");
    check_capture(1, 32'hC000, 128, "queued capture");
    ar_log.delete();
    aw_log.delete();
    expect_status(1'b0, commands_done, "queue");
  endtask

  task automatic test_reset_in_traffic();
    send_command(KIND_CAPTURE, 1, 32'h0009_0000, 81920);
    repeat (700) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    if (m_busy || m_level != 0 || m_done_count != 0 || m_exp_lock != 0) begin
      $error("state survives reset");
      errors++;
    end
    ar_log.delete();
    aw_log.delete();
    img_coefs.delete();
    commands_done = 0;
    test_image(32'h7100, 4, "image after reset");
  endtask

  // handshake outputs, which must be low whenever reset is applied
  function automatic bit handshake_quiet();
    return !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready && !m_axi_arvalid && !m_axi_rready;
  endfunction

  // Reset falls while a write burst is offered. No handshake output is high
  // in the first cycle of reset or after, and a command offered from the
  // first cycle after reset runs normally.
  task automatic test_reset_handshake();
    int waited = 0;
    send_command(KIND_CAPTURE, 0, 32'h000a_0000, 4096 * 16);
    @(negedge clk);
    while (!(m_axi_awvalid || m_axi_wvalid) && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    if (!(m_axi_awvalid || m_axi_wvalid)) begin
      $error("no write offered before the reset");
      errors++;
    end
    rst_n = 1'b0;
    #1;
    if (!handshake_quiet()) begin
      $error("handshake output high in the first cycle of reset");
      errors++;
    end
    for (int i = 0; i < 4; i++) begin
      @(posedge clk);
      #1;
      if (!handshake_quiet()) begin
        $error("handshake output high after edge %0d of reset", i + 1);
        errors++;
      end
    end

    // command in the first cycle after reset
    @(negedge clk);
    ar_log.delete();
    aw_log.delete();
    img_coefs.delete();
    commands_done = 0;
    fill_image(32'h7300);
    rst_n       = 1'b1;
    s_cmd_valid = 1'b1;
    s_cmd_kind  = KIND_IMAGE;
    s_cmd_chain = 6'd3;
    s_cmd_addr  = 32'h7300 * 16;
    s_cmd_len   = 24'd0;
    #1;
    while (!s_cmd_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    @(negedge clk);
    s_cmd_valid = 1'b0;
    wait_idle();
    commands_done++;
    check_image(32'h7300, 3, "image given in the first cycle after reset");
    check_split(ar_log, 32'h7300, IMAGE_COEFS / 2, "image given in the first cycle after reset");
    expect_status(1'b0, commands_done, "image given in the first cycle after reset");
  endtask

  initial begin
    rst_n         = 1'b0;
    s_cmd_valid   = 1'b0;
    s_cmd_kind    = '0;
    s_cmd_chain   = '0;
    s_cmd_point   = '0;
    s_cmd_addr    = '0;
    s_cmd_len     = '0;
    s_load_accept = 1'b0;
    s_load_chain  = '0;
    m_axi_bid     = '0;
    m_axi_rid     = '0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    $display("%0d: image loads", cycle);
    test_image(32'h100, 7, "aligned image");
    test_image(32'h2f8, 2, "image across 4 KiB");
    test_image(32'h3ff, 1, "image one beat before 4 KiB");
    test_image(32'hff0, 0, "image ending at 4 KiB");

    $display("%0d: image errors", cycle);
    test_image_error(32'h500, 32'h50a, RESP_SLVERR, "slave error mid-image");
    test_image_error(32'h6f8, 32'h700, RESP_DECERR, "decode error after 4 KiB");
    test_image(32'h800, 6, "image after errors");

    $display("%0d: capture export of a blank buffer", cycle);
    test_blank_capture(1, 32'h1_8000);

    $display("%0d: capture exports", cycle);
    b_delay_max = 40;
    test_capture(1, 32'h1000, CAPTURE_BEATS * 16, "full capture");
    if (writes_open_max != 4) begin
      $error("at most %0d write bursts outstanding, expected 4", writes_open_max);
      errors++;
    end
    b_delay_max = 8;
    test_capture(0, 32'h20f4, 4099 * 16, "capture across the streams");
    test_capture(1, 32'h3001, 100 * 1024 * 16, "length past the capture");
    test_capture(0, 32'he000, (REF_BEATS + OBS_BEATS + 5) * 16, "capture ending in the clip hits");
    test_capture(0, 32'h6000, 0, "empty capture");
    test_capture_error();

    $display("%0d: table loads and exports", cycle);
    test_table_load(32'h900, 3, 5, "table load");
    test_table_load(32'h9f6, 7, 0, "table load across 4 KiB");
    test_table_load_gapless();
    test_table_load_error(32'ha00, 32'ha0a, "table load error on beat 10");
    test_table_load_error(32'ha40, 32'ha40, "table load error on beat 0");
    test_image(32'ha80, 4, "image after a table load error");
    test_table_export(5, 8'hb3, 32'h4_0000, "table export");
    test_table_export(0, 8'h00, 32'h4_10f0, "table export across 4 KiB, no valid point");
    test_table_export_error();
    test_table_export(7, 8'hff, 32'h4_2000, "table export after an error");
    test_other_kinds();
    xfer_cycles.delete();
    test_xfer_queued();

    $display("%0d: metrics and queue", cycle);
    test_metrics(32'h7000);
    test_queue();

    $display("%0d: reset in traffic", cycle);
    test_reset_in_traffic();

    $display("%0d: handshake in reset", cycle);
    test_reset_handshake();

    $display(
        "read bursts outstanding at most %0d, write bursts %0d, %0d write beats ahead of their address",
        reads_open_max, writes_open_max, early_beats);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #20_000_000;
    $error("watchdog");
    $finish;
  end

endmodule
