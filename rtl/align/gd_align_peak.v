module gd_align_peak #(
    parameter LEAVES    = 128,
    parameter LEVELS    = 7,
    parameter KEY_W     = 32,
    parameter INDEX_W   = 7,
    parameter REG_EVERY = 2
) (
    input  wire                    clk,
    input  wire [LEAVES*KEY_W-1:0] s_key,
    output wire [     INDEX_W-1:0] m_index,
    output wire [       KEY_W-1:0] m_key
);

  genvar level;
  genvar node;

  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam NODES = LEAVES >> level;
      localparam REGISTERED = (level % REG_EVERY == 0) || (level == LEVELS);

      wire [  NODES*KEY_W-1:0] key;
      wire [NODES*INDEX_W-1:0] index;

      if (level == 0) begin : g_leaf
        assign key = s_key;
        for (node = 0; node < NODES; node = node + 1) begin : g_index
          localparam [INDEX_W-1:0] LEAF_INDEX = node;
          assign index[node*INDEX_W+:INDEX_W] = LEAF_INDEX;
        end
      end else begin : g_compare
        for (node = 0; node < NODES; node = node + 1) begin : g_node
          wire [  KEY_W-1:0] left_key = g_level[level-1].key[2*node*KEY_W+:KEY_W];
          wire [  KEY_W-1:0] right_key = g_level[level-1].key[(2*node+1)*KEY_W+:KEY_W];
          wire [INDEX_W-1:0] left_index = g_level[level-1].index[2*node*INDEX_W+:INDEX_W];
          wire [INDEX_W-1:0] right_index = g_level[level-1].index[(2*node+1)*INDEX_W+:INDEX_W];

          // ties go to the left, which holds the lower index
          wire               take_right = right_key > left_key;
          wire [  KEY_W-1:0] node_key = take_right ? right_key : left_key;
          wire [INDEX_W-1:0] node_index = take_right ? right_index : left_index;

          if (REGISTERED) begin : g_reg
            reg [  KEY_W-1:0] key_reg;
            reg [INDEX_W-1:0] index_reg;

            always @(posedge clk) begin
              key_reg   <= node_key;
              index_reg <= node_index;
            end

            assign key[node*KEY_W+:KEY_W] = key_reg;
            assign index[node*INDEX_W+:INDEX_W] = index_reg;
          end else begin : g_wire
            assign key[node*KEY_W+:KEY_W] = node_key;
            assign index[node*INDEX_W+:INDEX_W] = node_index;
          end
        end
      end
    end
  endgenerate

  assign m_index = g_level[LEVELS].index[INDEX_W-1:0];
  assign m_key   = g_level[LEVELS].key[KEY_W-1:0];

endmodule
