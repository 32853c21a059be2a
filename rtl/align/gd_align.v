`include "gd_defs.vh"

module gd_align #(
    parameter NUM_CHAINS = `GD_NUM_CHAINS
) (
    input wire clk,
    input wire rst_n,

    // restarts of the delay estimates
    input wire                   s_cmd_valid,
    input wire [`GD_CHAIN_W-1:0] s_cmd_chain,
    input wire                   s_cmd_init,
    input wire [ NUM_CHAINS-1:0] s_active_valid,

    // held capture
    input  wire                      s_cap_done,
    input  wire [   `GD_CHAIN_W-1:0] s_cap_chain,
    input  wire [`GD_BANK_GEN_W-1:0] s_cap_gen,
    input  wire [               1:0] s_cap_nbr_live,
    input  wire [     `GD_ENV_W-1:0] s_cap_env_max,
    output wire                      m_rd_en,
    output wire [`GD_CAP_ADDR_W-1:0] m_rd_ref_addr,
    output wire [`GD_CAP_ADDR_W-1:0] m_rd_obs_addr,
    input  wire [    4*`GD_IQ_W-1:0] s_rd_ref,
    input  wire                      s_rd_clip,
    input  wire [      `GD_IQ_W-1:0] s_rd_obs,
    output wire                      m_cap_release,

    // verdict request to the guard
    output wire                      m_vrd_valid,
    output wire [   `GD_CHAIN_W-1:0] m_vrd_chain,
    output wire [`GD_BANK_GEN_W-1:0] m_vrd_gen,
    output wire [     `GD_ERR_W-1:0] m_vrd_err,
    input  wire                      s_vrd_ack,
    input  wire                      s_vrd_go,

    // measurements of the last capture
    output wire [ 7:0] m_lag,
    output wire [31:0] m_gain,

    // aligned stream to the solver
    output wire                m_sv_valid,
    input  wire                s_sv_ready,
    output wire [`GD_IQ_W-1:0] m_sv_x,
    output wire                m_sv_clip,
    output wire [`GD_IQ_W-1:0] m_sv_a,
    output wire [`GD_IQ_W-1:0] m_sv_b,
    output wire [`GD_IQ_W-1:0] m_sv_e,
    output wire                m_sv_last,

    // stream header, stable from the first beat to the last
    output wire [   `GD_CHAIN_W-1:0] m_sv_chain,
    output wire [`GD_BANK_GEN_W-1:0] m_sv_gen,
    output wire [               1:0] m_sv_nbr_live,
    output wire [     `GD_ENV_W-1:0] m_sv_env_max,
    output wire [              31:0] m_sv_drive,
    output wire [   4*`GD_EXP_W-1:0] m_sv_exp
);

  localparam ADDR_W = `GD_CAP_ADDR_W;
  localparam IQ_W = `GD_IQ_W;
  localparam EXP_W = `GD_EXP_W;
  localparam LAG_W = 8;
  localparam DELAY_W = 24;
  localparam PEAK_W = 32;
  localparam INV_W = 24;
  localparam [6:0] INV_FRAC = 7'd17;

  // pass 1 streams y 64 samples ahead of the observation and fills the 128 taps before the
  // window starts, and the later passes fill the 8 interpolator taps the same way
  localparam [ADDR_W-1:0] WINDOW_FIRST = `GD_ALIGN_START;
  localparam [ADDR_W-1:0] WINDOW_LAST = `GD_ALIGN_START + `GD_ALIGN_LEN - 1;
  localparam [ADDR_W-1:0] LAG_SPAN = `GD_NUM_LAGS / 2;
  localparam [ADDR_W-1:0] CORR_FIRST = `GD_ALIGN_START + `GD_NUM_LAGS / 2 - `GD_NUM_LAGS + 1;
  localparam [ADDR_W-1:0] CORR_MAC = `GD_ALIGN_START + `GD_NUM_LAGS / 2;
  localparam [ADDR_W-1:0] CORR_LAST = `GD_ALIGN_START + `GD_ALIGN_LEN - 1 + `GD_NUM_LAGS / 2;
  localparam [ADDR_W-1:0] FIR_FIRST = `GD_ALIGN_START - 7;
  localparam [ADDR_W-1:0] FIR_LEAD = 4;

  // pipeline depths after the read data returns
  localparam FIR_LATENCY = 6;
  localparam ERR_LATENCY = 4;
  localparam DRAIN_W = 5;
  localparam [DRAIN_W-1:0] DRAIN_STATS = 5'd14;

  // stream buffer
  localparam FIFO_DEPTH = 32;
  localparam LEVEL_W = 6;
  localparam FIFO_W = 4 * IQ_W + 2;
  localparam [LEVEL_W-1:0] CREDIT_LIMIT = FIFO_DEPTH - 2;

  // states
  localparam STATE_W = 4;
  localparam [STATE_W-1:0] STATE_IDLE = 4'd0;
  localparam [STATE_W-1:0] STATE_CORR = 4'd1;
  localparam [STATE_W-1:0] STATE_CORR_WAIT = 4'd2;
  localparam [STATE_W-1:0] STATE_FRAC_WAIT = 4'd3;
  localparam [STATE_W-1:0] STATE_TAP_WAIT = 4'd4;
  localparam [STATE_W-1:0] STATE_SUMS = 4'd5;
  localparam [STATE_W-1:0] STATE_SUMS_DRAIN = 4'd6;
  localparam [STATE_W-1:0] STATE_GAIN_WAIT = 4'd7;
  localparam [STATE_W-1:0] STATE_VERDICT = 4'd8;
  localparam [STATE_W-1:0] STATE_STREAM = 4'd9;
  localparam [STATE_W-1:0] STATE_STREAM_WAIT = 4'd10;
  localparam [STATE_W-1:0] STATE_RELEASE = 4'd11;

  // left shift that brings a peak magnitude just below full scale
  function [EXP_W-1:0] exponent;
    input [PEAK_W-1:0] peak;
    integer bit_index;
    reg [5:0] length;
    // halving drops the lowest bit
    /* verilator lint_off UNUSEDSIGNAL */
    reg [5:0] room;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      length = 6'd0;
      for (bit_index = 0; bit_index < PEAK_W; bit_index = bit_index + 1) begin
        if (peak[bit_index]) begin
          length = bit_index[5:0] + 6'd1;
        end
      end
      room = 6'd30 - length;
      if (length == 6'd0) begin
        exponent = {EXP_W{1'b1}};
      end else if (length > 6'd30) begin
        exponent = {EXP_W{1'b0}};
      end else begin
        exponent = room[EXP_W:1];
      end
    end
  endfunction

  // the error peak is not known before the gain is, so its shift rests on the bound
  // |e| <= |x| + |y~| |1/G| with |1/G| <= |I| + |Q| < 2^(b - 17), b being the length of the sum
  // of the Q6.17 parts
  function [EXP_W-1:0] error_exponent;
    input [EXP_W-1:0] x_exp;
    input [EXP_W-1:0] y_exp;
    input [2*INV_W-1:0] inverse;
    reg [INV_W-1:0] inv_i;
    reg [INV_W-1:0] inv_q;
    reg [INV_W:0] sum;
    reg [5:0] length;
    reg [6:0] scaled;
    reg [6:0] smaller;
    integer bit_index;
    begin
      inv_i  = inverse[INV_W-1] ? -inverse[INV_W-1:0] : inverse[INV_W-1:0];
      inv_q  = inverse[2*INV_W-1] ? -inverse[2*INV_W-1:INV_W] : inverse[2*INV_W-1:INV_W];
      sum    = {1'b0, inv_i} + {1'b0, inv_q};
      length = 6'd0;
      for (bit_index = 0; bit_index <= INV_W; bit_index = bit_index + 1) begin
        if (sum[bit_index]) begin
          length = bit_index[5:0] + 6'd1;
        end
      end
      scaled = {2'b00, y_exp} + INV_FRAC - {1'b0, length};
      if (scaled[6]) begin
        scaled = 7'd0;
      end
      smaller = (scaled < {2'b00, x_exp}) ? scaled : {2'b00, x_exp};
      if (smaller == 7'd0) begin
        error_exponent = {EXP_W{1'b0}};
      end else begin
        error_exponent = smaller[EXP_W-1:0] - 1'b1;
      end
    end
  endfunction

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg [ADDR_W-1:0] addr_reg;
  reg [ADDR_W-1:0] addr_next;
  reg [DRAIN_W-1:0] drain_reg;
  reg [DRAIN_W-1:0] drain_next;
  reg [LEVEL_W-1:0] inflight_reg;

  // capture and measurement registers
  reg [`GD_CHAIN_W-1:0] chain_reg;
  reg [`GD_BANK_GEN_W-1:0] gen_reg;
  reg [1:0] nbr_live_reg;
  reg [`GD_ENV_W-1:0] env_max_reg;
  reg [LAG_W-1:0] lag_reg;
  reg [LAG_W-1:0] offset_reg;
  reg [3*EXP_W-1:0] exp_reg;
  reg [EXP_W-1:0] y_exp_reg;
  reg [EXP_W-1:0] err_exp_reg;
  reg [`GD_CHAIN_W-1:0] sv_chain_reg;
  reg [`GD_BANK_GEN_W-1:0] sv_gen_reg;
  reg [1:0] sv_nbr_live_reg;
  reg [`GD_ENV_W-1:0] sv_env_max_reg;
  reg [31:0] sv_drive_reg;
  reg [4*EXP_W-1:0] sv_exp_reg;

  // read issue
  wire window_addr = addr_reg >= WINDOW_FIRST;
  wire [ADDR_W-1:0] offset_wide = {{(ADDR_W - LAG_W) {offset_reg[LAG_W-1]}}, offset_reg};
  wire [LEVEL_W-1:0] fifo_level;
  wire [LEVEL_W-1:0] credit_used = fifo_level + inflight_reg;
  wire stream_credit = !window_addr || (credit_used < CREDIT_LIMIT);
  wire fir_pass = (state_reg == STATE_SUMS) || ((state_reg == STATE_STREAM) && stream_credit);
  wire read_issue = (state_reg == STATE_CORR) || fir_pass;
  wire [ADDR_W-1:0] read_ref_addr = addr_reg;
  wire [        ADDR_W-1:0] read_obs_addr = (state_reg == STATE_CORR) ? addr_reg - LAG_SPAN :
                                            addr_reg + offset_wide + FIR_LEAD;
  wire read_last = (state_reg == STATE_CORR) ? (addr_reg == CORR_LAST) : (addr_reg == WINDOW_LAST);

  // flags of the data returned by the capture memories
  reg rd_valid_reg;
  reg rd_corr_reg;
  reg rd_mac_reg;
  reg rd_last_reg;
  reg rd_window_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg  <= 1'b0;
      rd_corr_reg   <= 1'b0;
      rd_mac_reg    <= 1'b0;
      rd_last_reg   <= 1'b0;
      rd_window_reg <= 1'b0;
    end else begin
      rd_valid_reg  <= read_issue;
      rd_corr_reg   <= state_reg == STATE_CORR;
      rd_mac_reg    <= (state_reg == STATE_CORR) && (addr_reg >= CORR_MAC);
      rd_last_reg   <= read_issue && read_last;
      rd_window_reg <= read_issue && fir_pass && window_addr;
    end
  end

  // correlation pass
  wire              corr_clear = (state_reg == STATE_IDLE) && s_cap_done;
  wire              corr_done;
  wire [       6:0] corr_peak;
  wire [PEAK_W-1:0] corr_left;
  wire [PEAK_W-1:0] corr_center;
  wire [PEAK_W-1:0] corr_right;

  gd_align_corr u_corr (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_clear (corr_clear),
      .s_valid (rd_corr_reg),
      .s_mac   (rd_mac_reg),
      .s_last  (rd_corr_reg && rd_last_reg),
      .s_ref_y (s_rd_ref[2*IQ_W-1:IQ_W]),
      .s_obs   (s_rd_obs),
      .m_done  (corr_done),
      .m_peak  (corr_peak),
      .m_left  (corr_left),
      .m_center(corr_center),
      .m_right (corr_right)
  );

  // fractional delay, gain and error metric
  wire                 frac_done;
  wire [  DELAY_W-1:0] math_delay;
  wire                 gain_start = (state_reg == STATE_SUMS_DRAIN) && (drain_reg == 1);
  wire                 gain_done;
  wire [         31:0] math_gain;
  wire [  2*INV_W-1:0] math_inv;
  wire [`GD_ERR_W-1:0] math_err;
  wire [         31:0] math_drive;
  wire [         43:0] stats_syy;
  wire [         43:0] stats_sxx;
  wire [         44:0] stats_syx_re;
  wire [         44:0] stats_syx_im;
  wire [   PEAK_W-1:0] peak_y;
  wire [   PEAK_W-1:0] peak_x;
  wire [   PEAK_W-1:0] peak_a;
  wire [   PEAK_W-1:0] peak_b;

  gd_align_math u_math (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_frac_start(corr_done),
      .s_peak      (corr_peak),
      .s_left      (corr_left),
      .s_center    (corr_center),
      .s_right     (corr_right),
      .m_frac_done (frac_done),
      .m_delay     (math_delay),
      .s_gain_start(gain_start),
      .s_sxx       (stats_sxx),
      .s_syy       (stats_syy),
      .s_syx_re    (stats_syx_re),
      .s_syx_im    (stats_syx_im),
      .m_gain_done (gain_done),
      .m_gain      (math_gain),
      .m_inv       (math_inv),
      .m_err       (math_err),
      .m_drive     (math_drive)
  );

  // delay estimate kept per chain
  wire               track_done;
  // the interpolator takes 14 fraction bits of the delay
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DELAY_W-1:0] track_delay;
  /* verilator lint_on UNUSEDSIGNAL */

  gd_align_track #(
      .NUM_CHAINS(NUM_CHAINS),
      .DELAY_W   (DELAY_W)
  ) u_track (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_cmd_valid   (s_cmd_valid),
      .s_cmd_chain   (s_cmd_chain),
      .s_cmd_init    (s_cmd_init),
      .s_active_valid(s_active_valid),
      .s_valid       (frac_done),
      .s_chain       (chain_reg),
      .s_delay       (math_delay),
      .m_valid       (track_done),
      .m_delay       (track_delay)
  );

  // observation interpolated at the measured delay, for the sums and the stream
  wire            tap_done;
  wire [IQ_W-1:0] fir_data;

  gd_align_farrow u_farrow (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_tap_start(track_done),
      .s_mu       (track_delay[15:2]),
      .m_tap_done (tap_done),
      .s_valid    (rd_valid_reg),
      .s_obs      (s_rd_obs),
      .m_data     (fir_data)
  );

  // references, clip hit and flags follow the interpolator, then the error stage
  wire [3*IQ_W:0] ref_fir;
  wire [     1:0] flags_fir;
  wire [3*IQ_W:0] ref_err;
  wire [     1:0] flags_err;

  gd_delay #(
      .WIDTH(3 * IQ_W + 1),
      .DELAY(FIR_LATENCY),
      .RESET(0)
  ) u_ref_fir (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({s_rd_clip, s_rd_ref[4*IQ_W-1:2*IQ_W], s_rd_ref[IQ_W-1:0]}),
      .q    (ref_fir)
  );

  gd_delay #(
      .WIDTH(2),
      .DELAY(FIR_LATENCY),
      .RESET(1)
  ) u_flags_fir (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({rd_last_reg, rd_window_reg}),
      .q    (flags_fir)
  );

  gd_delay #(
      .WIDTH(3 * IQ_W + 1),
      .DELAY(ERR_LATENCY),
      .RESET(0)
  ) u_ref_err (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (ref_fir),
      .q    (ref_err)
  );

  gd_delay #(
      .WIDTH(2),
      .DELAY(ERR_LATENCY),
      .RESET(1)
  ) u_flags_err (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (flags_fir),
      .q    (flags_err)
  );

  wire [IQ_W-1:0] x_fir = ref_fir[IQ_W-1:0];
  wire [IQ_W-1:0] a_fir = ref_fir[2*IQ_W-1:IQ_W];
  wire [IQ_W-1:0] b_fir = ref_fir[3*IQ_W-1:2*IQ_W];
  wire [IQ_W-1:0] x_err = ref_err[IQ_W-1:0];
  wire [IQ_W-1:0] a_err = ref_err[2*IQ_W-1:IQ_W];
  wire [IQ_W-1:0] b_err = ref_err[3*IQ_W-1:2*IQ_W];
  wire clip_err = ref_err[3*IQ_W];
  wire [IQ_W-1:0] err_data;

  gd_align_err u_err (
      .clk  (clk),
      .s_y  (fir_data),
      .s_x  (x_fir),
      .s_inv(math_inv),
      .m_err(err_data)
  );

  // window sums and peaks
  wire stats_clear = (state_reg == STATE_TAP_WAIT) && tap_done;

  gd_align_stats u_stats (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_clear (stats_clear),
      .s_valid (flags_fir[0]),
      .s_y     (fir_data),
      .s_x     (x_fir),
      .s_a     (a_fir),
      .s_b     (b_fir),
      .m_syy   (stats_syy),
      .m_sxx   (stats_sxx),
      .m_syx_re(stats_syx_re),
      .m_syx_im(stats_syx_im),
      .m_peak_y(peak_y),
      .m_peak_x(peak_x),
      .m_peak_a(peak_a),
      .m_peak_b(peak_b)
  );

  // stream buffer, filled only against credit so the pipeline never stalls
  wire push = (state_reg == STATE_STREAM || state_reg == STATE_STREAM_WAIT) && flags_err[0];
  wire push_ready;
  wire [FIFO_W-1:0] stream_data;
  wire stream_handshake = m_sv_valid && s_sv_ready;

  gd_fifo #(
      .WIDTH  (FIFO_W),
      .DEPTH  (FIFO_DEPTH),
      .LEVEL_W(LEVEL_W)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push),
      .s_ready(push_ready),
      .s_data ({flags_err[1], clip_err, err_data, b_err, a_err, x_err}),
      .m_valid(m_sv_valid),
      .m_ready(s_sv_ready),
      .m_data (stream_data),
      .level  (fifo_level)
  );

  // the credit check leaves room, so the buffer is never full at a push
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ready = push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    state_next = state_reg;
    addr_next  = addr_reg;
    drain_next = drain_reg;

    if (read_issue) begin
      addr_next = addr_reg + 1'b1;
    end

    case (state_reg)
      STATE_IDLE: begin
        if (s_cap_done) begin
          state_next = STATE_CORR;
          addr_next  = CORR_FIRST;
        end
      end

      STATE_CORR: begin
        if (read_last) begin
          state_next = STATE_CORR_WAIT;
        end
      end

      STATE_CORR_WAIT: begin
        if (corr_done) begin
          state_next = STATE_FRAC_WAIT;
        end
      end

      STATE_FRAC_WAIT: begin
        if (track_done) begin
          state_next = STATE_TAP_WAIT;
        end
      end

      STATE_TAP_WAIT: begin
        if (tap_done) begin
          state_next = STATE_SUMS;
          addr_next  = FIR_FIRST;
        end
      end

      STATE_SUMS: begin
        if (read_last) begin
          state_next = STATE_SUMS_DRAIN;
          drain_next = DRAIN_STATS;
        end
      end

      STATE_SUMS_DRAIN: begin
        drain_next = drain_reg - 1'b1;
        if (drain_reg == 1) begin
          state_next = STATE_GAIN_WAIT;
        end
      end

      STATE_GAIN_WAIT: begin
        if (gain_done) begin
          state_next = STATE_VERDICT;
        end
      end

      STATE_VERDICT: begin
        if (s_vrd_ack) begin
          if (s_vrd_go) begin
            state_next = STATE_STREAM;
            addr_next  = FIR_FIRST;
          end else begin
            state_next = STATE_RELEASE;
          end
        end
      end

      STATE_STREAM: begin
        if (read_issue && read_last) begin
          state_next = STATE_STREAM_WAIT;
        end
      end

      STATE_STREAM_WAIT: begin
        if (stream_handshake && stream_data[FIFO_W-1]) begin
          state_next = STATE_RELEASE;
        end
      end

      default: begin
        state_next = STATE_IDLE;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg    <= STATE_IDLE;
      addr_reg     <= {ADDR_W{1'b0}};
      drain_reg    <= {DRAIN_W{1'b0}};
      inflight_reg <= {LEVEL_W{1'b0}};
      lag_reg      <= {LAG_W{1'b0}};
    end else begin
      state_reg <= state_next;
      addr_reg  <= addr_next;
      drain_reg <= drain_next;
      if (state_reg == STATE_CORR_WAIT && corr_done) begin
        lag_reg <= {1'b0, corr_peak} - LAG_SPAN[LAG_W-1:0];
      end
      case ({
        (state_reg == STATE_STREAM) && read_issue && window_addr, push
      })
        2'b10:   inflight_reg <= inflight_reg + 1'b1;
        2'b01:   inflight_reg <= inflight_reg - 1'b1;
        default: inflight_reg <= inflight_reg;
      endcase
    end
  end

  // measurement and header registers
  always @(posedge clk) begin
    if (!rst_n) begin
      chain_reg       <= {`GD_CHAIN_W{1'b0}};
      gen_reg         <= {`GD_BANK_GEN_W{1'b0}};
      nbr_live_reg    <= 2'b00;
      env_max_reg     <= {`GD_ENV_W{1'b0}};
      offset_reg      <= {LAG_W{1'b0}};
      exp_reg         <= {(3 * EXP_W) {1'b0}};
      y_exp_reg       <= {EXP_W{1'b0}};
      err_exp_reg     <= {EXP_W{1'b0}};
      sv_chain_reg    <= {`GD_CHAIN_W{1'b0}};
      sv_gen_reg      <= {`GD_BANK_GEN_W{1'b0}};
      sv_nbr_live_reg <= 2'b00;
      sv_env_max_reg  <= {`GD_ENV_W{1'b0}};
      sv_drive_reg    <= 32'd0;
      sv_exp_reg      <= {(4 * EXP_W) {1'b0}};
    end else begin
      if ((state_reg == STATE_IDLE) && s_cap_done) begin
        chain_reg    <= s_cap_chain;
        gen_reg      <= s_cap_gen;
        nbr_live_reg <= s_cap_nbr_live;
        env_max_reg  <= s_cap_env_max;
      end
      if ((state_reg == STATE_FRAC_WAIT) && track_done) begin
        offset_reg <= track_delay[DELAY_W-1:DELAY_W-LAG_W];
      end
      if ((state_reg == STATE_SUMS_DRAIN) && (drain_reg == 1)) begin
        exp_reg[EXP_W-1:0]         <= exponent(peak_x);
        exp_reg[2*EXP_W-1:EXP_W]   <= exponent(peak_a);
        exp_reg[3*EXP_W-1:2*EXP_W] <= exponent(peak_b);
        y_exp_reg                  <= exponent(peak_y);
      end
      if ((state_reg == STATE_GAIN_WAIT) && gain_done) begin
        err_exp_reg <= error_exponent(exp_reg[EXP_W-1:0], y_exp_reg, math_inv);
      end
      if ((state_reg == STATE_VERDICT) && s_vrd_ack && s_vrd_go) begin
        sv_chain_reg    <= chain_reg;
        sv_gen_reg      <= gen_reg;
        sv_nbr_live_reg <= nbr_live_reg;
        sv_env_max_reg  <= env_max_reg;
        sv_drive_reg    <= math_drive;
        sv_exp_reg      <= {err_exp_reg, exp_reg};
      end
    end
  end

  assign m_rd_en       = read_issue;
  assign m_rd_ref_addr = read_ref_addr;
  assign m_rd_obs_addr = read_obs_addr;
  assign m_cap_release = state_reg == STATE_RELEASE;

  assign m_vrd_valid   = state_reg == STATE_VERDICT;
  assign m_vrd_chain   = chain_reg;
  assign m_vrd_gen     = gen_reg;
  assign m_vrd_err     = math_err;

  assign m_lag         = lag_reg;
  assign m_gain        = math_gain;

  assign m_sv_x        = stream_data[IQ_W-1:0];
  assign m_sv_a        = stream_data[2*IQ_W-1:IQ_W];
  assign m_sv_b        = stream_data[3*IQ_W-1:2*IQ_W];
  assign m_sv_e        = stream_data[4*IQ_W-1:3*IQ_W];
  assign m_sv_clip     = stream_data[4*IQ_W];
  assign m_sv_last     = stream_data[FIFO_W-1];
  assign m_sv_chain    = sv_chain_reg;
  assign m_sv_gen      = sv_gen_reg;
  assign m_sv_nbr_live = sv_nbr_live_reg;
  assign m_sv_env_max  = sv_env_max_reg;
  assign m_sv_drive    = sv_drive_reg;
  assign m_sv_exp      = sv_exp_reg;

endmodule
