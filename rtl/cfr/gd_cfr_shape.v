`include "gd_defs.vh"

module gd_cfr_shape (
    input wire clk,
    input wire rst_n,

    // run control from the register file
    input wire                       s_enable,
    input wire                       s_start,
    input wire [`GD_SHAPE_TAG_W-1:0] s_tag,

    // settings read, answered in the following cycle
    output wire [ `GD_CARRIER_W-1:0] m_rd_carrier,
    output wire [               5:0] m_rd_tap,
    input  wire                      s_rd_enable,
    input  wire                      s_rd_proto,
    input  wire [`GD_CAR_FREQ_W-1:0] s_rd_freq,
    input  wire [              31:0] s_rd_weight,
    input  wire [   `GD_PULSE_W-1:0] s_rd_pulse1,
    input  wire [   `GD_PULSE_W-1:0] s_rd_pulse2,

    // finished taps, {imaginary, real}
    output wire                       m_tap_valid,
    output wire                       m_tap_stage,
    output wire [                5:0] m_tap_index,
    output wire [               31:0] m_tap_data,
    output wire [`GD_SHAPE_TAG_W-1:0] m_tap_tag,
    output wire                       m_done,
    output wire [`GD_SHAPE_TAG_W-1:0] m_done_tag
);

  localparam TAG_W = `GD_SHAPE_TAG_W;
  localparam CAR_W = `GD_CARRIER_W;
  localparam FREQ_W = `GD_CAR_FREQ_W;
  localparam TAP_W = `GD_PULSE_W;
  localparam CARRIERS = `GD_NUM_CARRIERS;
  localparam [5:0] LAST_TAP = `GD_PULSE_STORED - 1;
  localparam [CAR_W-1:0] LAST_CARRIER = {CAR_W{1'b1}};

  // scaled prototype tap, |w| < 2^16
  localparam W_W = 18;
  // one product w * Q, and the split halves of the 34-bit sum
  localparam PROD_W = 34;
  localparam HALF_W = 17;
  localparam PHASE_W = 10;
  localparam [HALF_W-1:0] ROUND_HALF = 17'd16384;

  // issue
  reg                   running_reg;
  reg                   issue_stage_reg;
  reg     [        5:0] issue_tap_reg;
  reg     [  CAR_W-1:0] issue_carrier_reg;
  reg     [  TAG_W-1:0] tag_reg;

  // item flags, one set per pipeline step
  reg     [        5:0] valid_reg;
  reg     [        4:0] first_reg;
  reg     [        5:0] last_reg;
  reg     [        5:0] final_reg;
  reg     [        5:0] stage_reg;
  reg     [        5:0] tap_reg           [         0:5];
  reg     [  CAR_W-1:0] carrier_reg;

  // phase and prototype
  reg     [ FREQ_W-1:0] phase_reg         [0:CARRIERS-1];
  reg     [PHASE_W-1:0] index_reg;
  reg     [  TAP_W-1:0] proto_reg;
  reg     [       15:0] weight_reg;

  // scaled tap and quarter-wave values
  reg     [    W_W-1:0] scaled_reg;
  reg     [       15:0] mag_re_reg;
  reg     [       15:0] mag_im_reg;
  reg                   neg_re_b_reg;
  reg                   neg_im_b_reg;

  // products
  reg     [ PROD_W-1:0] prod_re_reg;
  reg     [ PROD_W-1:0] prod_im_reg;
  reg                   neg_re_c_reg;
  reg                   neg_im_c_reg;

  // split accumulators
  reg     [ HALF_W-1:0] acc_re_lo_reg;
  reg     [ HALF_W-1:0] acc_im_lo_reg;
  reg                   carry_re_reg;
  reg                   carry_im_reg;
  reg     [ HALF_W-1:0] term_re_hi_reg;
  reg     [ HALF_W-1:0] term_im_hi_reg;
  reg     [ HALF_W-1:0] acc_re_hi_reg;
  reg     [ HALF_W-1:0] acc_im_hi_reg;
  reg     [        1:0] hold_re_lo_reg;
  reg     [        1:0] hold_im_lo_reg;

  // outputs
  reg                   tap_valid_reg;
  reg                   tap_stage_reg;
  reg     [        5:0] tap_index_reg;
  reg     [       31:0] tap_data_reg;
  reg                   done_reg;

  wire                  flush;
  wire                  issue_last;
  wire    [ FREQ_W-1:0] phase_now;
  // the low bits fall to the rounding and flooring shifts
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [  PHASE_W:0] phase_round;
  wire    [       32:0] scaled_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [       15:0] weight_sel;
  wire    [        1:0] quadrant;
  wire    [        7:0] offset;
  wire    [        8:0] mirror;
  wire    [       15:0] sine_direct;
  wire    [       15:0] sine_mirror;
  wire    [ PROD_W-1:0] term_re;
  wire    [ PROD_W-1:0] term_im;
  wire    [   HALF_W:0] sum_re_lo;
  wire    [   HALF_W:0] sum_im_lo;
  wire    [ HALF_W-1:0] sum_re_hi;
  wire    [ HALF_W-1:0] sum_im_hi;
  wire    [       18:0] result_re;
  wire    [       18:0] result_im;
  wire    [  TAP_W-1:0] sat_re;
  wire    [  TAP_W-1:0] sat_im;

  integer               carrier;
  integer               step;

  function [TAP_W-1:0] sat16;
    input [18:0] value;
    begin
      if (value[18:15] == 4'b0000 || value[18:15] == 4'b1111) begin
        sat16 = value[TAP_W-1:0];
      end else if (value[18]) begin
        sat16 = 16'h8000;
      end else begin
        sat16 = 16'h7fff;
      end
    end
  endfunction

  // a new start or a cleared enable drops every item in flight
  assign flush = s_start || !s_enable;
  assign issue_last = issue_stage_reg && issue_tap_reg == LAST_TAP &&
      issue_carrier_reg == LAST_CARRIER;

  // issue, one carrier of one tap per cycle, stage 1 first
  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg       <= 1'b0;
      issue_stage_reg   <= 1'b0;
      issue_tap_reg     <= 6'd0;
      issue_carrier_reg <= {CAR_W{1'b0}};
      tag_reg           <= {TAG_W{1'b0}};
    end else if (flush) begin
      running_reg       <= s_start && s_enable;
      issue_stage_reg   <= 1'b0;
      issue_tap_reg     <= 6'd0;
      issue_carrier_reg <= {CAR_W{1'b0}};
      if (s_start) begin
        tag_reg <= s_tag;
      end
    end else if (running_reg) begin
      issue_carrier_reg <= issue_carrier_reg + 1'b1;
      if (issue_carrier_reg == LAST_CARRIER) begin
        issue_tap_reg <= issue_tap_reg + 6'd1;
        if (issue_tap_reg == LAST_TAP) begin
          issue_tap_reg   <= 6'd0;
          issue_stage_reg <= 1'b1;
        end
      end
      if (issue_last) begin
        running_reg <= 1'b0;
      end
    end
  end

  // item flags
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 6'd0;
    end else if (flush) begin
      valid_reg <= 6'd0;
    end else begin
      valid_reg <= {valid_reg[4:0], running_reg};
    end
  end

  always @(posedge clk) begin
    first_reg   <= {first_reg[3:0], issue_carrier_reg == {CAR_W{1'b0}}};
    last_reg    <= {last_reg[4:0], issue_carrier_reg == LAST_CARRIER};
    final_reg   <= {final_reg[4:0], issue_last};
    stage_reg   <= {stage_reg[4:0], issue_stage_reg};
    carrier_reg <= issue_carrier_reg;
    tap_reg[0]  <= issue_tap_reg;
    for (step = 1; step < 6; step = step + 1) begin
      tap_reg[step] <= tap_reg[step-1];
    end
  end

  // step 1: carrier phase and prototype tap
  assign phase_now   = (tap_reg[0] == 6'd0) ? {FREQ_W{1'b0}} : phase_reg[carrier_reg];
  assign phase_round = phase_now[FREQ_W-1:FREQ_W-PHASE_W-1] + 1'b1;
  assign weight_sel  = stage_reg[0] ? s_rd_weight[31:16] : s_rd_weight[15:0];

  always @(posedge clk) begin
    if (valid_reg[0]) begin
      for (carrier = 0; carrier < CARRIERS; carrier = carrier + 1) begin
        if (carrier_reg == carrier[CAR_W-1:0]) begin
          phase_reg[carrier] <= phase_now + s_rd_freq;
        end
      end
    end
    index_reg  <= phase_round[PHASE_W:1];
    proto_reg  <= s_rd_proto ? s_rd_pulse2 : s_rd_pulse1;
    weight_reg <= s_rd_enable ? weight_sel : 16'd0;
  end

  // step 2: weighted prototype and quarter-wave lookup
  assign scaled_full = $signed({1'b0, weight_reg}) * $signed(proto_reg);
  assign quadrant = index_reg[9:8];
  assign offset = index_reg[7:0];
  assign mirror = 9'd256 - {1'b0, offset};

  gd_cfr_shape_sine u_sine_direct (
      .s_index({1'b0, offset}),
      .m_value(sine_direct)
  );

  gd_cfr_shape_sine u_sine_mirror (
      .s_index(mirror),
      .m_value(sine_mirror)
  );

  // S(n) takes Q[r] in even quadrants, C(n) the mirrored entry
  always @(posedge clk) begin
    scaled_reg   <= scaled_full[32:15];
    mag_re_reg   <= quadrant[0] ? sine_direct : sine_mirror;
    mag_im_reg   <= quadrant[0] ? sine_mirror : sine_direct;
    neg_re_b_reg <= quadrant == 2'd1 || quadrant == 2'd2;
    neg_im_b_reg <= quadrant[1];
  end

  // step 3: products
  always @(posedge clk) begin
    prod_re_reg  <= $signed(scaled_reg) * $signed({1'b0, mag_re_reg});
    prod_im_reg  <= $signed(scaled_reg) * $signed({1'b0, mag_im_reg});
    neg_re_c_reg <= neg_re_b_reg;
    neg_im_c_reg <= neg_im_b_reg;
  end

  // step 4: low halves, the rounding term seeds the sum of every tap
  assign term_re = neg_re_c_reg ? ~prod_re_reg : prod_re_reg;
  assign term_im = neg_im_c_reg ? ~prod_im_reg : prod_im_reg;
  assign sum_re_lo = {1'b0, first_reg[3] ? ROUND_HALF : acc_re_lo_reg} + term_re[HALF_W-1:0] +
      {{HALF_W{1'b0}}, neg_re_c_reg};
  assign sum_im_lo = {1'b0, first_reg[3] ? ROUND_HALF : acc_im_lo_reg} + term_im[HALF_W-1:0] +
      {{HALF_W{1'b0}}, neg_im_c_reg};

  always @(posedge clk) begin
    acc_re_lo_reg  <= sum_re_lo[HALF_W-1:0];
    acc_im_lo_reg  <= sum_im_lo[HALF_W-1:0];
    carry_re_reg   <= sum_re_lo[HALF_W];
    carry_im_reg   <= sum_im_lo[HALF_W];
    term_re_hi_reg <= term_re[PROD_W-1:HALF_W];
    term_im_hi_reg <= term_im[PROD_W-1:HALF_W];
  end

  // step 5: high halves, one cycle behind
  assign sum_re_hi = (first_reg[4] ? {HALF_W{1'b0}} : acc_re_hi_reg) + term_re_hi_reg +
      {{(HALF_W - 1) {1'b0}}, carry_re_reg};
  assign sum_im_hi = (first_reg[4] ? {HALF_W{1'b0}} : acc_im_hi_reg) + term_im_hi_reg +
      {{(HALF_W - 1) {1'b0}}, carry_im_reg};

  always @(posedge clk) begin
    acc_re_hi_reg <= sum_re_hi;
    acc_im_hi_reg <= sum_im_hi;
    if (last_reg[4]) begin
      hold_re_lo_reg <= acc_re_lo_reg[HALF_W-1:HALF_W-2];
      hold_im_lo_reg <= acc_im_lo_reg[HALF_W-1:HALF_W-2];
    end
  end

  // step 6: scale and saturate
  assign result_re = {acc_re_hi_reg, hold_re_lo_reg};
  assign result_im = {acc_im_hi_reg, hold_im_lo_reg};

  assign sat_re = sat16(result_re);
  assign sat_im = sat16(result_im);

  always @(posedge clk) begin
    if (!rst_n) begin
      tap_valid_reg <= 1'b0;
      done_reg      <= 1'b0;
    end else begin
      tap_valid_reg <= valid_reg[5] && last_reg[5] && !flush;
      done_reg      <= valid_reg[5] && final_reg[5] && !flush;
    end
  end

  always @(posedge clk) begin
    tap_stage_reg <= stage_reg[5];
    tap_index_reg <= tap_reg[5];
    tap_data_reg  <= {sat_im, sat_re};
  end

  assign m_rd_carrier = issue_carrier_reg;
  assign m_rd_tap     = issue_tap_reg;
  assign m_tap_valid  = tap_valid_reg;
  assign m_tap_stage  = tap_stage_reg;
  assign m_tap_index  = tap_index_reg;
  assign m_tap_data   = tap_data_reg;
  assign m_tap_tag    = tag_reg;
  assign m_done       = done_reg;
  assign m_done_tag   = tag_reg;

endmodule
