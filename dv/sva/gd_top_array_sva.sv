// every chain of the array: each output sample uses one bank generation
module gd_top_array_sva #(
    parameter int NUM_CHAINS = `GD_NUM_CHAINS
) (
    input logic                                 clk,
    input logic [               NUM_CHAINS-1:0] chain_rst_n,
    input logic [   `GD_ROLES_W*NUM_CHAINS-1:0] roles,
    input logic [`GD_BANK_GEN_W*NUM_CHAINS-1:0] bank_gen
);

  // the signals of each chain are reached through the array's own generate scopes
  for (genvar chain = 0; chain < NUM_CHAINS; chain++) begin : g_check
    gd_chain_gen_sva u_chain_gen (
        .clk             (clk),
        .rst_n           (chain_rst_n[chain]),
        .rd_en           (g_chain[chain].rd_en),
        .rd_addr         (g_chain[chain].u_bank.ram_rd_addr),
        .invalidate_taken(g_chain[chain].u_bank.invalidate_in_reg),
        .rd_valid        (g_chain[chain].rd_valid),
        .bank_gen        (bank_gen[`GD_BANK_GEN_W*chain+:`GD_BANK_GEN_W]),
        .active          (roles[`GD_ROLES_W*chain+:`GD_BANK_W]),
        .out_gen         (g_chain[chain].out_gen)
    );
  end

endmodule

bind gd_top_array gd_top_array_sva #(
    .NUM_CHAINS(NUM_CHAINS)
) u_gd_top_array_sva (
    .clk        (clk),
    .chain_rst_n(chain_reset_n),
    .roles      (m_roles),
    .bank_gen   (m_bank_gen)
);
