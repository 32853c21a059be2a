`include "gd_defs.vh"

module gd_top_capmux #(
    parameter NUM_CHAINS = `GD_NUM_CHAINS
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [`GD_CHAIN_W-1:0] s_sel,

    // actuator inputs and outputs of every chain
    input wire [`GD_IQ_W*NUM_CHAINS-1:0] s_x,
    input wire [`GD_IQ_W*NUM_CHAINS-1:0] s_a,
    input wire [`GD_IQ_W*NUM_CHAINS-1:0] s_b,
    input wire [`GD_IQ_W*NUM_CHAINS-1:0] s_y,
    input wire [         NUM_CHAINS-1:0] s_clip,

    // chain state
    input wire [               NUM_CHAINS-1:0] s_live,
    input wire [               NUM_CHAINS-1:0] s_nbr_a_live,
    input wire [               NUM_CHAINS-1:0] s_nbr_b_live,
    input wire [               NUM_CHAINS-1:0] s_roles_change,
    input wire [`GD_BANK_GEN_W*NUM_CHAINS-1:0] s_gen,

    // selected chain
    output wire [      `GD_IQ_W-1:0] m_ref_x,
    output wire [      `GD_IQ_W-1:0] m_ref_y,
    output wire [      `GD_IQ_W-1:0] m_ref_a,
    output wire [      `GD_IQ_W-1:0] m_ref_b,
    output wire                      m_ref_clip,
    output wire                      m_live,
    output wire [               1:0] m_nbr_live,
    output wire                      m_roles_change,
    output wire [`GD_BANK_GEN_W-1:0] m_gen
);

  localparam GROUP_SIZE = 8;
  localparam NUM_GROUPS = (NUM_CHAINS + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam STREAM_W = 4 * `GD_IQ_W;
  localparam STATE_W = 5 + `GD_BANK_GEN_W;
  localparam ROW_W = STREAM_W + STATE_W;
  localparam ACT_DELAY = `GD_LAT_ACT;

  wire [           ROW_W*NUM_CHAINS-1:0] rows;
  wire [ROW_W*NUM_GROUPS*GROUP_SIZE-1:0] rows_padded;
  reg  [           ROW_W*NUM_GROUPS-1:0] group_reg;
  reg  [                      ROW_W-1:0] pick_reg;
  reg  [                `GD_CHAIN_W-1:0] sel_reg;
  reg  [                `GD_CHAIN_W-4:0] sel_hi_reg;


  generate
    if (NUM_GROUPS * GROUP_SIZE > NUM_CHAINS) begin : g_pad
      assign rows_padded = {{(ROW_W * (NUM_GROUPS * GROUP_SIZE - NUM_CHAINS)) {1'b0}}, rows};
    end else begin : g_no_pad
      assign rows_padded = rows;
    end
  endgenerate

  genvar chain;
  generate
    for (chain = 0; chain < NUM_CHAINS; chain = chain + 1) begin : g_row
      assign rows[ROW_W*chain+:ROW_W] = {
        s_gen[`GD_BANK_GEN_W*chain+:`GD_BANK_GEN_W],
        s_clip[chain],
        s_roles_change[chain],
        s_nbr_b_live[chain],
        s_nbr_a_live[chain],
        s_live[chain],
        s_b[`GD_IQ_W*chain+:`GD_IQ_W],
        s_a[`GD_IQ_W*chain+:`GD_IQ_W],
        s_y[`GD_IQ_W*chain+:`GD_IQ_W],
        s_x[`GD_IQ_W*chain+:`GD_IQ_W]
      };
    end
  endgenerate

  // two-level select, eight chains per group
  integer group;
  always @(posedge clk) begin
    if (!rst_n) begin
      sel_reg <= {`GD_CHAIN_W{1'b0}};
      sel_hi_reg <= {(`GD_CHAIN_W - 3) {1'b0}};
    end else begin
      sel_reg <= s_sel;
      sel_hi_reg <= sel_reg[`GD_CHAIN_W-1:3];
    end
  end

  genvar group_gen;
  generate
    for (group_gen = 0; group_gen < NUM_GROUPS; group_gen = group_gen + 1) begin : g_group
      reg [ROW_W-1:0] pick;
      always @(*) begin
        pick = {ROW_W{1'b0}};
        case (sel_reg[2:0])
          3'd0: pick = rows_padded[ROW_W*(group_gen*GROUP_SIZE+0)+:ROW_W];
          3'd1: pick = rows_padded[ROW_W*(group_gen*GROUP_SIZE+1)+:ROW_W];
          3'd2: pick = rows_padded[ROW_W*(group_gen*GROUP_SIZE+2)+:ROW_W];
          3'd3: pick = rows_padded[ROW_W*(group_gen*GROUP_SIZE+3)+:ROW_W];
          3'd4: pick = rows_padded[ROW_W*(group_gen*GROUP_SIZE+4)+:ROW_W];
          3'd5: pick = rows_padded[ROW_W*(group_gen*GROUP_SIZE+5)+:ROW_W];
          3'd6: pick = rows_padded[ROW_W*(group_gen*GROUP_SIZE+6)+:ROW_W];
          default: pick = rows_padded[ROW_W*(group_gen*GROUP_SIZE+7)+:ROW_W];
        endcase
      end
      always @(posedge clk) begin
        group_reg[ROW_W*group_gen+:ROW_W] <= pick;
      end
    end
  endgenerate

  always @(posedge clk) begin
    pick_reg <= {ROW_W{1'b0}};
    for (group = 0; group < NUM_GROUPS; group = group + 1) begin
      if (sel_hi_reg == group[`GD_CHAIN_W-4:0]) begin
        pick_reg <= group_reg[ROW_W*group+:ROW_W];
      end
    end
  end

  // actuator inputs and the clip hit wait for the output of the same sample
  gd_delay #(
      .WIDTH(3 * `GD_IQ_W + 1),
      .DELAY(ACT_DELAY),
      .RESET(0)
  ) u_input_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({pick_reg[STREAM_W+4], pick_reg[4*`GD_IQ_W-1:2*`GD_IQ_W], pick_reg[`GD_IQ_W-1:0]}),
      .q    ({m_ref_clip, m_ref_b, m_ref_a, m_ref_x})
  );

  assign m_ref_y = pick_reg[2*`GD_IQ_W-1:`GD_IQ_W];
  assign m_live = pick_reg[STREAM_W];
  assign m_nbr_live = pick_reg[STREAM_W+2:STREAM_W+1];
  assign m_roles_change = pick_reg[STREAM_W+3];
  assign m_gen = pick_reg[ROW_W-1:STREAM_W+5];

endmodule
