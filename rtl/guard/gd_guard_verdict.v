`include "gd_defs.vh"

module gd_guard_verdict #(
    parameter NUM_CHAINS = `GD_NUM_CHAINS
) (
    input wire       clk,
    input wire       rst_n,
    input wire [7:0] s_margin,
    input wire [4:0] s_floor,

    // request from the aligner
    input  wire                      s_vrd_valid,
    input  wire [   `GD_CHAIN_W-1:0] s_vrd_chain,
    input  wire [`GD_BANK_GEN_W-1:0] s_vrd_gen,
    input  wire [     `GD_ERR_W-1:0] s_vrd_err,
    output wire                      m_vrd_ack,
    output wire                      m_vrd_go,

    // chain state
    input wire [     `GD_ERR_W*NUM_CHAINS-1:0] s_err_stored,
    input wire [`GD_BANK_GEN_W*NUM_CHAINS-1:0] s_gen,
    input wire [               NUM_CHAINS-1:0] s_gen_step,
    input wire [               NUM_CHAINS-1:0] s_probation,

    // outcome to the chain
    output wire                      m_done,
    output wire [   `GD_CHAIN_W-1:0] m_chain,
    output wire                      m_stale,
    output wire                      m_fail,
    output wire [     `GD_ERR_W-1:0] m_err,
    output wire [`GD_BANK_GEN_W-1:0] m_gen
);

  localparam VIEW_W = `GD_ERR_W + `GD_BANK_GEN_W;
  localparam FRAC_W = 11;
  localparam EXP_W = `GD_ERR_W - FRAC_W;
  localparam MANT_W = FRAC_W + 1;
  localparam PRODUCT_W = MANT_W + 8;
  localparam SCALED_W = MANT_W + 6;
  localparam WIDE_W = PRODUCT_W + 6;
  localparam DIFF_W = EXP_W + 1;
  localparam SHIFT_W = 4;

  // value(c) * 64 > value(b) * MARGIN on mantissa products and the exponent difference d:
  // from d = 3 the left side is larger whatever the mantissas, and from d = -7 the right one
  // is, as long as MARGIN is not 0
  localparam signed [DIFF_W-1:0] DIFF_ABOVE = 6'sd3;
  localparam signed [DIFF_W-1:0] DIFF_BELOW = -6'sd7;
  localparam [SHIFT_W-1:0] DIFF_ALIGN = 4'd6;

  function exceeds;
    input [`GD_ERR_W-1:0] code;
    input [PRODUCT_W-1:0] product;
    input [EXP_W-1:0] product_exp;
    reg signed [DIFF_W-1:0] diff;
    reg [SHIFT_W-1:0] shift;
    reg [WIDE_W-1:0] left;
    reg [WIDE_W-1:0] right;
    begin
      diff  = $signed({1'b0, code[`GD_ERR_W-1:FRAC_W]}) - $signed({1'b0, product_exp});
      shift = diff[SHIFT_W-1:0] + DIFF_ALIGN;
      left  = {{(WIDE_W - SCALED_W) {1'b0}}, 1'b1, code[FRAC_W-1:0], 6'd0} << shift;
      right = {product, 6'd0};
      if (product == {PRODUCT_W{1'b0}}) begin
        exceeds = 1'b1;
      end else if (diff >= DIFF_ABOVE) begin
        exceeds = 1'b1;
      end else if (diff <= DIFF_BELOW) begin
        exceeds = 1'b0;
      end else begin
        exceeds = left > right;
      end
    end
  endfunction

  reg                             busy_reg;
  reg                             req_valid_reg;
  reg     [      `GD_CHAIN_W-1:0] chain_reg;
  reg     [   `GD_BANK_GEN_W-1:0] gen_reg;
  reg     [        `GD_ERR_W-1:0] err_reg;
  reg                             moved_reg;
  reg                             compare_valid_reg;
  reg     [        PRODUCT_W-1:0] product_reg;
  reg     [            EXP_W-1:0] product_exp_reg;
  reg     [        PRODUCT_W-1:0] floor_product_reg;
  reg     [            EXP_W-1:0] floor_exp_reg;
  reg                             gen_differs_reg;
  reg                             ack_reg;
  reg                             go_reg;
  reg                             done_reg;
  reg                             stale_reg;
  reg                             fail_reg;

  wire                            accept;
  wire                            view_valid;
  wire    [           VIEW_W-1:0] view;
  wire    [VIEW_W*NUM_CHAINS-1:0] views;
  reg                             step_now;
  reg                             probation_now;
  integer                         index;
  wire                            stale;
  wire                            over;
  wire                            fail;
  wire    [           FRAC_W-1:0] stored_frac = view[VIEW_W-EXP_W-1-:FRAC_W];

  genvar chain;

  generate
    for (chain = 0; chain < NUM_CHAINS; chain = chain + 1) begin : g_view
      assign views[VIEW_W*chain+:VIEW_W] = {
        s_err_stored[`GD_ERR_W*chain+:`GD_ERR_W], s_gen[`GD_BANK_GEN_W*chain+:`GD_BANK_GEN_W]
      };
    end
  endgenerate

  // one request at a time, the aligner holds valid until the ack
  assign accept = s_vrd_valid && !busy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg      <= 1'b0;
      req_valid_reg <= 1'b0;
      chain_reg     <= {`GD_CHAIN_W{1'b0}};
      gen_reg       <= {`GD_BANK_GEN_W{1'b0}};
      err_reg       <= {`GD_ERR_W{1'b0}};
    end else begin
      req_valid_reg <= accept;
      if (accept) begin
        busy_reg  <= 1'b1;
        chain_reg <= s_vrd_chain;
        gen_reg   <= s_vrd_gen;
        err_reg   <= s_vrd_err;
      end else if (ack_reg) begin
        busy_reg <= 1'b0;
      end
    end
  end

  // stored error and generation of the chain
  gd_guard_pick #(
      .ENTRIES   (NUM_CHAINS),
      .WIDTH     (VIEW_W),
      .INDEX_W   (`GD_CHAIN_W),
      .GROUP_SIZE(8),
      .LOW_W     (3)
  ) u_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(req_valid_reg),
      .s_index(chain_reg),
      .s_data (views),
      .m_valid(view_valid),
      .m_data (view)
  );

  // a generation step after the sample makes the capture stale as well
  always @* begin
    step_now      = 1'b0;
    probation_now = 1'b0;
    for (index = 0; index < NUM_CHAINS; index = index + 1) begin
      if (chain_reg == index[`GD_CHAIN_W-1:0]) begin
        step_now      = s_gen_step[index];
        probation_now = s_probation[index];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      moved_reg         <= 1'b0;
      compare_valid_reg <= 1'b0;
      product_reg       <= {PRODUCT_W{1'b0}};
      product_exp_reg   <= {EXP_W{1'b0}};
      floor_product_reg <= {PRODUCT_W{1'b0}};
      floor_exp_reg     <= {EXP_W{1'b0}};
      gen_differs_reg   <= 1'b0;
    end else begin
      if (accept) begin
        moved_reg <= 1'b0;
      end else if (busy_reg && !req_valid_reg) begin
        moved_reg <= moved_reg || step_now;
      end
      compare_valid_reg <= view_valid;
      if (view_valid) begin
        product_reg       <= {1'b1, stored_frac} * s_margin;
        product_exp_reg   <= view[VIEW_W-1-:EXP_W];
        floor_product_reg <= {1'b0, s_margin, {FRAC_W{1'b0}}};
        floor_exp_reg     <= s_floor;
        gen_differs_reg   <= view[`GD_BANK_GEN_W-1:0] != gen_reg;
      end
    end
  end

  // the floor code has a zero fraction, so its product needs no multiplier
  assign over = exceeds(
      err_reg, product_reg, product_exp_reg
  ) && exceeds(
      err_reg, floor_product_reg, floor_exp_reg
  );
  assign stale = gen_differs_reg || moved_reg || step_now;
  assign fail = !stale && over && probation_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_reg   <= 1'b0;
      go_reg    <= 1'b0;
      done_reg  <= 1'b0;
      stale_reg <= 1'b0;
      fail_reg  <= 1'b0;
    end else begin
      ack_reg  <= compare_valid_reg;
      go_reg   <= compare_valid_reg && !stale && !fail;
      done_reg <= compare_valid_reg;
      if (compare_valid_reg) begin
        stale_reg <= stale;
        fail_reg  <= fail;
      end
    end
  end

  assign m_vrd_ack = ack_reg;
  assign m_vrd_go  = go_reg;
  assign m_done    = done_reg;
  assign m_chain   = chain_reg;
  assign m_stale   = stale_reg;
  assign m_fail    = fail_reg;
  assign m_err     = err_reg;
  assign m_gen     = gen_reg;

endmodule
