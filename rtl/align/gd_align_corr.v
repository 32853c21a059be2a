`include "gd_defs.vh"

module gd_align_corr #(
    parameter LANE_INDEX_W = 7,
    parameter POWER_W = 32
) (
    input wire clk,
    input wire rst_n,

    // samples of one pass, in capture order
    input wire                s_clear,
    input wire                s_valid,
    input wire                s_mac,
    input wire                s_last,
    input wire [`GD_IQ_W-1:0] s_ref_y,
    input wire [`GD_IQ_W-1:0] s_obs,

    // correlation peak and its neighbors
    output wire                    m_done,
    output wire [LANE_INDEX_W-1:0] m_peak,
    output wire [     POWER_W-1:0] m_left,
    output wire [     POWER_W-1:0] m_center,
    output wire [     POWER_W-1:0] m_right
);

  localparam LANES = `GD_NUM_LAGS;
  localparam ACC_W = 44;
  localparam SAMPLE_W = `GD_SAMPLE_W;
  localparam IQ_W = `GD_IQ_W;
  localparam integer SHIFT_MAX = ACC_W - SAMPLE_W;
  localparam SHIFT_W = 5;
  localparam [SHIFT_W-1:0] SHIFT_LAST = SHIFT_MAX[SHIFT_W-1:0];

  // peak tree
  localparam TREE_LEVELS = 7;
  localparam TREE_REG_EVERY = 2;
  localparam TREE_LATENCY = (TREE_LEVELS + TREE_REG_EVERY - 1) / TREE_REG_EVERY;
  localparam WAIT_W = 3;
  localparam [WAIT_W-1:0] WAIT_LOAD = 5;
  localparam [WAIT_W-1:0] WAIT_TREE = TREE_LATENCY;

  // neighbor select
  localparam GROUP = 8;
  localparam GROUPS = LANES / GROUP;

  // observation broadcast
  localparam BCAST_LANES = 16;
  localparam BCAST_COPIES = LANES / BCAST_LANES;

  // states
  localparam STATE_W = 4;
  localparam [STATE_W-1:0] STATE_RUN = 4'd0;
  localparam [STATE_W-1:0] STATE_CHECK = 4'd1;
  localparam [STATE_W-1:0] STATE_DECIDE = 4'd2;
  localparam [STATE_W-1:0] STATE_SHIFT = 4'd3;
  localparam [STATE_W-1:0] STATE_POWER = 4'd4;
  localparam [STATE_W-1:0] STATE_LOAD = 4'd5;
  localparam [STATE_W-1:0] STATE_TREE = 4'd6;
  localparam [STATE_W-1:0] STATE_SELECT = 4'd7;
  localparam [STATE_W-1:0] STATE_PICK = 4'd8;
  localparam [STATE_W-1:0] STATE_DONE = 4'd9;
  localparam [STATE_W-1:0] STATE_FLUSH = 4'd10;

  reg [   STATE_W-1:0] state_reg;
  reg [   STATE_W-1:0] state_next;
  reg [   SHIFT_W-1:0] shift_count_reg;
  reg [   SHIFT_W-1:0] shift_count_next;
  reg [    WAIT_W-1:0] wait_reg;
  reg [    WAIT_W-1:0] wait_next;
  reg                  shift_next;
  reg                  power_next;
  reg                  power1_reg;
  reg                  power2_reg;
  reg                  power3_reg;
  reg                  done_reg;
  reg                  done_next;

  // input and broadcast registers
  reg                  valid_in_reg;
  reg                  mac_in_reg;
  reg                  last_in_reg;
  reg [      IQ_W-1:0] y_in_reg;
  reg [      IQ_W-1:0] obs_in_reg;
  reg [LANES*IQ_W-1:0] y_line_reg;
  reg                  mac0_reg;
  reg                  mac1_reg;
  reg                  mac2_reg;
  reg                  last0_reg;
  reg                  last1_reg;
  reg                  last2_reg;
  reg                  last3_reg;
  reg                  any_wide_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_in_reg <= 1'b0;
      mac_in_reg   <= 1'b0;
      last_in_reg  <= 1'b0;
      mac0_reg     <= 1'b0;
      mac1_reg     <= 1'b0;
      mac2_reg     <= 1'b0;
      last0_reg    <= 1'b0;
      last1_reg    <= 1'b0;
      last2_reg    <= 1'b0;
      last3_reg    <= 1'b0;
    end else begin
      valid_in_reg <= s_valid;
      mac_in_reg   <= s_valid && s_mac;
      last_in_reg  <= s_valid && s_last;
      mac0_reg     <= valid_in_reg && mac_in_reg;
      mac1_reg     <= mac0_reg;
      mac2_reg     <= mac1_reg;
      last0_reg    <= valid_in_reg && last_in_reg;
      last1_reg    <= last0_reg;
      last2_reg    <= last1_reg;
      last3_reg    <= last2_reg;
    end
  end

  // the newest reference sample enters tap 0, so tap i meets the observation at lag i - 64
  always @(posedge clk) begin
    y_in_reg   <= s_ref_y;
    obs_in_reg <= s_obs;
    if (valid_in_reg) y_line_reg <= {y_line_reg[(LANES-1)*IQ_W-1:0], y_in_reg};
  end

  // one copy of the observation for each sixteen lanes, kept apart from the others, because
  // a single register would drive the multipliers of all lanes and miss the clock
  wire [BCAST_COPIES*IQ_W-1:0] obs_bcast;

  genvar copy;
  generate
    for (copy = 0; copy < BCAST_COPIES; copy = copy + 1) begin : g_bcast
      (* keep *) reg [IQ_W-1:0] obs_reg;

      always @(posedge clk) begin
        if (valid_in_reg) obs_reg <= obs_in_reg;
      end

      assign obs_bcast[copy*IQ_W+:IQ_W] = obs_reg;
    end
  endgenerate

  // lanes
  wire [        LANES-1:0] lane_wide;
  wire [LANES*POWER_W-1:0] lane_power;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire signed [ACC_W-1:0] acc_re;
      wire signed [ACC_W-1:0] acc_im;

      gd_align_lane #(
          .ACC_W(ACC_W)
      ) u_lane (
          .clk         (clk),
          .rst_n       (rst_n),
          .s_obs       (obs_bcast[(lane/BCAST_LANES)*IQ_W+:IQ_W]),
          .s_ref       (y_line_reg[lane*IQ_W+:IQ_W]),
          .s_power     (power_next),
          .s_clear     (s_clear || power1_reg),
          .s_shift     (shift_next),
          .s_accumulate(mac2_reg || power3_reg),
          .m_acc_re    (acc_re),
          .m_acc_im    (acc_im),
          .m_wide      (lane_wide[lane])
      );

      // after the power step the real part holds |R|^2, which fits 32 bits
      assign lane_power[lane*POWER_W+:POWER_W] = acc_re[POWER_W-1:0];

      // the upper bits and the imaginary part are read only through the wide flag
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_acc = ^{acc_re[ACC_W-1:POWER_W], acc_im};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  always @(posedge clk) begin
    any_wide_reg <= |lane_wide;
  end

  // largest |R|^2
  wire [LANE_INDEX_W-1:0] tree_index;
  wire [     POWER_W-1:0] tree_power;

  gd_align_peak #(
      .LEAVES   (LANES),
      .LEVELS   (TREE_LEVELS),
      .KEY_W    (POWER_W),
      .INDEX_W  (LANE_INDEX_W),
      .REG_EVERY(TREE_REG_EVERY)
  ) u_peak (
      .clk    (clk),
      .s_key  (lane_power),
      .m_index(tree_index),
      .m_key  (tree_power)
  );

  reg     [  LANE_INDEX_W-1:0] peak_reg;
  reg     [       POWER_W-1:0] center_reg;
  reg     [       POWER_W-1:0] left_reg;
  reg     [       POWER_W-1:0] right_reg;
  reg     [GROUPS*POWER_W-1:0] left_group_reg;
  reg     [GROUPS*POWER_W-1:0] right_group_reg;

  wire    [  LANE_INDEX_W-1:0] left_index = peak_reg - 1'b1;
  wire    [  LANE_INDEX_W-1:0] right_index = peak_reg + 1'b1;

  integer                      group;
  integer                      member;

  // neighbors in two steps, within a group of eight and then across groups
  always @(posedge clk) begin
    if (state_reg == STATE_TREE) begin
      peak_reg   <= tree_index;
      center_reg <= tree_power;
    end
    for (group = 0; group < GROUPS; group = group + 1) begin
      for (member = 0; member < GROUP; member = member + 1) begin
        if (member[2:0] == left_index[2:0]) begin
          left_group_reg[group*POWER_W+:POWER_W] <=
              lane_power[(group*GROUP+member)*POWER_W+:POWER_W];
        end
        if (member[2:0] == right_index[2:0]) begin
          right_group_reg[group*POWER_W+:POWER_W] <=
              lane_power[(group*GROUP+member)*POWER_W+:POWER_W];
        end
      end
    end
    left_reg  <= left_group_reg[left_index[LANE_INDEX_W-1:3]*POWER_W+:POWER_W];
    right_reg <= right_group_reg[right_index[LANE_INDEX_W-1:3]*POWER_W+:POWER_W];
  end

  // control
  always @(*) begin
    state_next       = state_reg;
    shift_count_next = shift_count_reg;
    wait_next        = wait_reg;
    shift_next       = 1'b0;
    power_next       = 1'b0;
    done_next        = 1'b0;

    case (state_reg)
      STATE_RUN: begin
        shift_count_next = {SHIFT_W{1'b0}};
        if (last3_reg) begin
          state_next = STATE_FLUSH;
        end
      end

      // the upper halves of the sums land one cycle after the last sample
      STATE_FLUSH: begin
        state_next = STATE_CHECK;
      end

      STATE_CHECK: begin
        state_next = STATE_DECIDE;
      end

      // normalize every sum by the same left shift until the largest fills the top bits
      STATE_DECIDE: begin
        if (!any_wide_reg && (shift_count_reg != SHIFT_LAST)) begin
          state_next       = STATE_SHIFT;
          shift_next       = 1'b1;
          shift_count_next = shift_count_reg + 1'b1;
        end else begin
          state_next = STATE_POWER;
          power_next = 1'b1;
        end
      end

      STATE_SHIFT: begin
        state_next = STATE_CHECK;
      end

      STATE_POWER: begin
        state_next = STATE_LOAD;
        wait_next  = WAIT_LOAD;
      end

      STATE_LOAD: begin
        wait_next = wait_reg - 1'b1;
        if (wait_reg == 1) begin
          state_next = STATE_TREE;
          wait_next  = WAIT_TREE;
        end
      end

      STATE_TREE: begin
        wait_next = wait_reg - 1'b1;
        if (wait_reg == 1) begin
          state_next = STATE_SELECT;
        end
      end

      STATE_SELECT: begin
        state_next = STATE_PICK;
      end

      STATE_PICK: begin
        state_next = STATE_DONE;
        done_next  = 1'b1;
      end

      default: begin
        state_next = STATE_DONE;
      end
    endcase

    if (s_clear) begin
      state_next = STATE_RUN;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= STATE_DONE;
      shift_count_reg <= {SHIFT_W{1'b0}};
      wait_reg        <= {WAIT_W{1'b0}};
      power1_reg      <= 1'b0;
      power2_reg      <= 1'b0;
      power3_reg      <= 1'b0;
      done_reg        <= 1'b0;
    end else begin
      state_reg       <= state_next;
      shift_count_reg <= shift_count_next;
      wait_reg        <= wait_next;
      power1_reg      <= power_next;
      power2_reg      <= power1_reg;
      power3_reg      <= power2_reg;
      done_reg        <= done_next;
    end
  end

  assign m_done   = done_reg;
  assign m_peak   = peak_reg;
  assign m_left   = left_reg;
  assign m_center = center_reg;
  assign m_right  = right_reg;

endmodule
