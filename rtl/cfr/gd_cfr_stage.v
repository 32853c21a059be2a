`include "gd_defs.vh"

module gd_cfr_stage (
    input wire clk,
    input wire rst_n,

    // stage input, with B-31 and B of a commit boundary and B of every boundary marked
    input wire [`GD_IQ_W-1:0] s_data,
    input wire                s_notice,
    input wire                s_commit,
    input wire                s_bnd,

    // active settings of this stage
    input wire        s_cfr_en,
    input wire [15:0] s_thr,
    input wire [ 1:0] s_win,

    // working pulse table
    input wire [`GD_CPULSE_BITS-1:0] s_pulse,

    // stage output GD_LAT_CFR_STAGE cycles later, with the marks moved along
    output wire [`GD_IQ_W-1:0] m_data,
    output wire                m_notice,
    output wire                m_commit,
    output wire                m_bnd,

    // overflow of the peak at depth 5, one cycle later
    output wire m_ovf,

    // cancellation energy of the last slot that has ended
    output wire [31:0] m_cancel
);

  localparam SAMPLE_W = `GD_SAMPLE_W;
  localparam NUM_ALLOC = `GD_NUM_ALLOC;
  localparam FILL_W = 6;
  localparam PHASE_W = 7;

  // cycles since reset
  localparam [FILL_W-1:0] FILL_FULL = 6'd63;
  localparam [FILL_W-1:0] FILL_LOADED = 6'd4;
  localparam [FILL_W-1:0] FILL_FLUSHED = 6'd2;

  // cycles after s_data at which each step sees its sample
  localparam [FILL_W-1:0] DEPTH_MAIN = 6'd39;
  localparam MAIN_DELAY = 34;
  localparam CLAIM_DEPTH = 5;

  // commit phases, counted from the marked sample at s_data
  localparam [PHASE_W-1:0] PHASE_SETTINGS = 7'd3;
  localparam [PHASE_W-1:0] PHASE_OUTPUT = `GD_LAT_CFR_STAGE;
  localparam [PHASE_W-1:0] PHASE_BLACKOUT_FIRST = 7'd5;
  localparam [PHASE_W-1:0] PHASE_BLACKOUT_LAST = 7'd67;

  reg  [              FILL_W-1:0] fill_reg;
  reg  [             PHASE_W-1:0] commit_phase_reg;
  reg  [             PHASE_W-1:0] notice_phase_reg;
  reg  [                    31:0] thr_sq_active_reg;
  reg                             cfr_en_reg;
  reg  [                    15:0] thr_reg;
  reg  [                    31:0] thr_sq_reg;
  reg  [                     1:0] win_reg;
  reg                             ovf_reg;

  wire                            peak;
  wire [            `GD_IQ_W-1:0] peak_data;
  wire [            `GD_IQ_W-1:0] amp;
  wire [            `GD_IQ_W-1:0] main_data;
  wire [           NUM_ALLOC-1:0] busy;
  wire [4*`GD_IQ_W*NUM_ALLOC-1:0] product;
  wire [4*SAMPLE_W*NUM_ALLOC-1:0] product_i;
  wire [4*SAMPLE_W*NUM_ALLOC-1:0] product_q;
  wire                            bnd_claim;

  // cycles since reset, saturating
  always @(posedge clk) begin
    if (!rst_n) begin
      fill_reg <= {FILL_W{1'b0}};
    end else if (fill_reg != FILL_FULL) begin
      fill_reg <= fill_reg + 1'b1;
    end
  end

  // commit phases
  always @(posedge clk) begin
    if (!rst_n) begin
      commit_phase_reg <= {PHASE_W{1'b0}};
    end else if (s_commit) begin
      commit_phase_reg <= 7'd1;
    end else if (commit_phase_reg == PHASE_OUTPUT) begin
      commit_phase_reg <= {PHASE_W{1'b0}};
    end else if (commit_phase_reg != {PHASE_W{1'b0}}) begin
      commit_phase_reg <= commit_phase_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      notice_phase_reg <= {PHASE_W{1'b0}};
    end else if (s_notice) begin
      notice_phase_reg <= 7'd1;
    end else if (notice_phase_reg == PHASE_BLACKOUT_LAST) begin
      notice_phase_reg <= {PHASE_W{1'b0}};
    end else if (notice_phase_reg != {PHASE_W{1'b0}}) begin
      notice_phase_reg <= notice_phase_reg + 1'b1;
    end
  end

  // Working copies load from the active copies while reset is applied and in
  // the four cycles after it. This covers a registered copy of the settings
  // upstream and the squared threshold, and ends before the first peak
  // decision. The pulse table arrives as a working copy of the chain's group.
  wire initial_load = !rst_n || (fill_reg < FILL_LOADED);
  wire settings_load = initial_load || (commit_phase_reg == PHASE_SETTINGS);

  always @(posedge clk) begin
    thr_sq_active_reg <= s_thr * s_thr;
  end

  always @(posedge clk) begin
    if (settings_load) begin
      cfr_en_reg <= s_cfr_en;
      thr_reg    <= s_thr;
      thr_sq_reg <= thr_sq_active_reg;
      win_reg    <= s_win;
    end
  end

  // peak detection and amplitude
  gd_cfr_peak #(
      .FILL_W(FILL_W)
  ) u_peak (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_data  (s_data),
      .s_fill  (fill_reg),
      .s_cfr_en(cfr_en_reg),
      .s_thr   (thr_reg),
      .s_thr_sq(thr_sq_reg),
      .s_win   (win_reg),
      .m_peak  (peak),
      .m_data  (peak_data),
      .m_amp   (amp)
  );

  // Peaks from B-31 to B+31 of a commit claim nothing and do not overflow.
  wire blackout = (notice_phase_reg >= PHASE_BLACKOUT_FIRST) &&
                  (notice_phase_reg <= PHASE_BLACKOUT_LAST);
  wire request = peak && !blackout;

  // lowest free allocator
  wire [NUM_ALLOC-1:0] free = ~busy;
  wire [NUM_ALLOC-1:0] lowest_free = free & (~free + 1'b1);
  wire [NUM_ALLOC-1:0] claim = request ? lowest_free : {NUM_ALLOC{1'b0}};
  wire overflow = request && (busy == {NUM_ALLOC{1'b1}});

  always @(posedge clk) begin
    if (!rst_n) begin
      ovf_reg <= 1'b0;
    end else begin
      ovf_reg <= overflow;
    end
  end

  genvar alloc;
  generate
    for (alloc = 0; alloc < NUM_ALLOC; alloc = alloc + 1) begin : g_alloc
      gd_cfr_alloc u_alloc (
          .clk      (clk),
          .rst_n    (rst_n),
          .s_claim  (claim[alloc]),
          .s_amp    (amp),
          .s_pulse  (s_pulse),
          .m_busy   (busy[alloc]),
          .m_product(product[alloc*4*`GD_IQ_W+:4*`GD_IQ_W])
      );

      // c_i t_re and c_q t_im for I, c_i t_im and c_q t_re for Q
      assign product_i[alloc*4*SAMPLE_W+:4*SAMPLE_W] = product[alloc*4*`GD_IQ_W+:2*`GD_IQ_W];
      assign product_q[alloc*4*SAMPLE_W+:4*SAMPLE_W] = product[alloc*4*`GD_IQ_W+2*`GD_IQ_W+:2*`GD_IQ_W];
    end
  endgenerate

  // boundary mark beside the samples
  gd_delay #(
      .WIDTH(1),
      .DELAY(CLAIM_DEPTH),
      .RESET(1)
  ) u_bnd_claim (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (s_bnd),
      .q    (bnd_claim)
  );

  gd_delay #(
      .WIDTH(1),
      .DELAY(`GD_LAT_CFR_STAGE - CLAIM_DEPTH),
      .RESET(1)
  ) u_bnd_out (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (bnd_claim),
      .q    (m_bnd)
  );

  // cancellation energy of the claimed peaks
  gd_cfr_energy u_energy (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_claim(|claim),
      .s_bnd  (bnd_claim),
      .s_amp  (amp),
      .m_sum  (m_cancel)
  );

  // main path, long enough to cover the pulse precursor and the lookahead
  gd_delay #(
      .WIDTH(`GD_IQ_W),
      .DELAY(MAIN_DELAY),
      .RESET(0)
  ) u_main_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (peak_data),
      .q    (main_data)
  );

  // Samples that entered before reset are read as zero. The output stays zero
  // for two more cycles while the product registers flush, which only covers
  // samples that no pulse reaches yet.
  wire main_live = fill_reg >= DEPTH_MAIN;
  wire output_live = fill_reg >= FILL_FLUSHED;
  wire [`GD_IQ_W-1:0] main_gated = main_live ? main_data : {`GD_IQ_W{1'b0}};

  gd_cfr_sum #(
      .ADD_SECOND(1)
  ) u_sum_i (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_live   (output_live),
      .s_main   (main_gated[SAMPLE_W-1:0]),
      .s_product(product_i),
      .m_data   (m_data[SAMPLE_W-1:0])
  );

  gd_cfr_sum #(
      .ADD_SECOND(0)
  ) u_sum_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_live   (output_live),
      .s_main   (main_gated[2*SAMPLE_W-1:SAMPLE_W]),
      .s_product(product_q),
      .m_data   (m_data[2*SAMPLE_W-1:SAMPLE_W])
  );

  assign m_notice = notice_phase_reg == PHASE_OUTPUT;
  assign m_commit = commit_phase_reg == PHASE_OUTPUT;
  assign m_ovf    = ovf_reg;

endmodule
