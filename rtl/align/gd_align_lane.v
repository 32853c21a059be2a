`include "gd_defs.vh"

module gd_align_lane #(
    parameter ACC_W = 44
) (
    input wire clk,
    input wire rst_n,

    // operands, observation broadcast and one tap of the reference shift register
    input wire [`GD_IQ_W-1:0] s_obs,
    input wire [`GD_IQ_W-1:0] s_ref,

    // controls shared by all lanes, one cycle ahead so each lane keeps its own copy
    input wire s_power,
    input wire s_clear,
    input wire s_shift,
    input wire s_accumulate,

    output wire signed [ACC_W-1:0] m_acc_re,
    output wire signed [ACC_W-1:0] m_acc_im,
    output wire                    m_wide
);

  localparam SAMPLE_W = `GD_SAMPLE_W;
  localparam PRODUCT_W = 2 * SAMPLE_W;
  localparam SUM_W = PRODUCT_W + 1;
  localparam TOP = ACC_W - SAMPLE_W;

  (* keep *)reg                        power_obs_i_reg;
  (* keep *)reg                        power_obs_q_reg;
  (* keep *)reg                        power_ref_i_reg;
  (* keep *)reg                        power_ref_q_reg;
  (* keep *)reg                        clear_reg;
  (* keep *)reg                        shift_reg;
  (* keep *)reg                        accumulate_reg;
  wire       [    ACC_W-1:0] acc_re;
  wire       [    ACC_W-1:0] acc_im;
  reg signed [ SAMPLE_W-1:0] obs_i_reg;
  reg signed [ SAMPLE_W-1:0] obs_q_reg;
  reg signed [ SAMPLE_W-1:0] ref_i_reg;
  reg signed [ SAMPLE_W-1:0] ref_q_reg;
  reg signed [PRODUCT_W-1:0] ii_reg;
  reg signed [PRODUCT_W-1:0] qq_reg;
  reg signed [PRODUCT_W-1:0] qi_reg;
  reg signed [PRODUCT_W-1:0] iq_reg;
  reg signed [    SUM_W-1:0] re_reg;
  reg signed [    SUM_W-1:0] im_reg;

  // local controls keep the fanout of the shared ones to one register per lane; they are
  // kept apart from the equal registers of the other lanes, which would undo that
  always @(posedge clk) begin
    if (!rst_n) begin
      clear_reg      <= 1'b0;
      shift_reg      <= 1'b0;
      accumulate_reg <= 1'b0;
    end else begin
      clear_reg      <= s_clear;
      shift_reg      <= s_shift;
      accumulate_reg <= s_accumulate;
    end
  end

  // the power select has one copy for each operand
  always @(posedge clk) begin
    if (!rst_n) begin
      power_obs_i_reg <= 1'b0;
      power_obs_q_reg <= 1'b0;
      power_ref_i_reg <= 1'b0;
      power_ref_q_reg <= 1'b0;
    end else begin
      power_obs_i_reg <= s_power;
      power_obs_q_reg <= s_power;
      power_ref_i_reg <= s_power;
      power_ref_q_reg <= s_power;
    end
  end

  // in power mode both operands are the lane's own normalized sum, so re becomes |R|^2
  wire signed [SAMPLE_W-1:0] own_i = acc_re[ACC_W-1:TOP];
  wire signed [SAMPLE_W-1:0] own_q = acc_im[ACC_W-1:TOP];
  // The selected operands are registered ahead of the multiply, so the select and the
  // multiply sit in stages of their own. The corr delays the add by that one cycle.
  always @(posedge clk) begin
    obs_i_reg <= power_obs_i_reg ? own_i : s_obs[SAMPLE_W-1:0];
    obs_q_reg <= power_obs_q_reg ? own_q : s_obs[`GD_IQ_W-1:SAMPLE_W];
    ref_i_reg <= power_ref_i_reg ? own_i : s_ref[SAMPLE_W-1:0];
    ref_q_reg <= power_ref_q_reg ? own_q : s_ref[`GD_IQ_W-1:SAMPLE_W];
  end

  // products
  always @(posedge clk) begin
    ii_reg <= obs_i_reg * ref_i_reg;
    qq_reg <= obs_q_reg * ref_q_reg;
    qi_reg <= obs_q_reg * ref_i_reg;
    iq_reg <= obs_i_reg * ref_q_reg;
  end

  // obs times the conjugate of ref
  wire signed [SUM_W-1:0] ii_wide = {ii_reg[PRODUCT_W-1], ii_reg};
  wire signed [SUM_W-1:0] qq_wide = {qq_reg[PRODUCT_W-1], qq_reg};
  wire signed [SUM_W-1:0] qi_wide = {qi_reg[PRODUCT_W-1], qi_reg};
  wire signed [SUM_W-1:0] iq_wide = {iq_reg[PRODUCT_W-1], iq_reg};

  always @(posedge clk) begin
    re_reg <= ii_wide + qq_wide;
    im_reg <= qi_wide - iq_wide;
  end

  // accumulate
  wire [ACC_W-1:0] re_acc = {{(ACC_W - SUM_W) {re_reg[SUM_W-1]}}, re_reg};
  wire [ACC_W-1:0] im_acc = {{(ACC_W - SUM_W) {im_reg[SUM_W-1]}}, im_reg};

  gd_align_acc #(
      .WIDTH(ACC_W),
      .LOW_W(ACC_W / 2)
  ) u_acc_re (
      .clk    (clk),
      .s_clear(clear_reg),
      .s_shift(shift_reg),
      .s_add  (accumulate_reg),
      .s_value(re_acc),
      .m_sum  (acc_re)
  );

  gd_align_acc #(
      .WIDTH(ACC_W),
      .LOW_W(ACC_W / 2)
  ) u_acc_im (
      .clk    (clk),
      .s_clear(clear_reg),
      .s_shift(shift_reg),
      .s_add  (accumulate_reg),
      .s_value(im_acc),
      .m_sum  (acc_im)
  );

  assign m_acc_re = acc_re;
  assign m_acc_im = acc_im;
  assign m_wide   = (acc_re[ACC_W-1] ^ acc_re[ACC_W-2]) | (acc_im[ACC_W-1] ^ acc_im[ACC_W-2]);

endmodule
