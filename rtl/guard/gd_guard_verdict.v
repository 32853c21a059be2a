`include "gd_defs.vh"

module gd_guard_verdict #(
    parameter NUM_CHAINS = `GD_NUM_CHAINS
) (
    input wire       clk,
    input wire       rst_n,
    input wire [7:0] s_margin,
    input wire [7:0] s_floor,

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
  localparam PRODUCT_W = `GD_ERR_W + 8;

  reg                             busy_reg;
  reg                             req_valid_reg;
  reg     [      `GD_CHAIN_W-1:0] chain_reg;
  reg     [   `GD_BANK_GEN_W-1:0] gen_reg;
  reg     [        `GD_ERR_W-1:0] err_reg;
  reg                             moved_reg;
  reg                             compare_valid_reg;
  reg     [        PRODUCT_W-1:0] product_reg;
  reg     [                 15:0] floor_product_reg;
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
      floor_product_reg <= 16'd0;
      gen_differs_reg   <= 1'b0;
    end else begin
      if (accept) begin
        moved_reg <= 1'b0;
      end else if (busy_reg && !req_valid_reg) begin
        moved_reg <= moved_reg || step_now;
      end
      compare_valid_reg <= view_valid;
      if (view_valid) begin
        product_reg       <= view[VIEW_W-1-:`GD_ERR_W] * s_margin;
        floor_product_reg <= s_floor * s_margin;
        gen_differs_reg   <= view[`GD_BANK_GEN_W-1:0] != gen_reg;
      end
    end
  end

  // Margin is unsigned Q2.6, so E is scaled by 64 before the compare. E above max(stored,
  // floor) * margin is taken as E above both products, which keeps the max off the multiply.
  assign over  = ({2'b00, err_reg, 6'd0} > product_reg) &&
      ({2'b00, err_reg, 6'd0} > {{(PRODUCT_W - 16) {1'b0}}, floor_product_reg});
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
