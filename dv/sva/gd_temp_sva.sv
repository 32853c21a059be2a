module gd_temp_sva #(
    parameter int NUM_CHAINS = 64
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [NUM_CHAINS-1:0] s_ch_adapt_en,
    input logic                  m_step_valid,
    input logic                  m_step_ready,
    input logic [           5:0] m_step_chain,
    input logic [           7:0] m_step_gen,
    input logic                  s_go,
    input logic [           5:0] s_go_chain,
    input logic                  m_store_req,
    input logic                  s_store_grant,
    input logic                  m_store_rd_en,
    input logic                  m_store_wr_en,
    input logic                  m_done,
    input logic                  s_save_valid,
    input logic                  m_save_busy,
    input logic                  m_tex_valid,
    input logic                  m_tex_last,
    input logic                  s_tld_valid,
    input logic                  s_tld_ready,
    input logic [NUM_CHAINS-1:0] m_step_block
);

  localparam int STEP_LIMIT = 530;

  logic [5:0] tex_words_reg;
  logic       datapath_busy_reg;
  int         step_cycles_reg;

  // cycles from the start of a step, without those in which a running load is offered no word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_cycles_reg <= 0;
    end else if (s_go) begin
      step_cycles_reg <= 1;
    end else if (datapath_busy_reg && !(s_tld_ready && !s_tld_valid)) begin
      step_cycles_reg <= step_cycles_reg + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tex_words_reg     <= '0;
      datapath_busy_reg <= 1'b0;
    end else begin
      if (m_tex_valid) tex_words_reg <= m_tex_last ? '0 : tex_words_reg + 1'b1;
      if (s_go) datapath_busy_reg <= 1'b1;
      else if (m_done) datapath_busy_reg <= 1'b0;
    end
  end

  // the handover is decided a cycle before the job shows
  logic step_chain_adapting;
  assign step_chain_adapting = (m_step_chain < NUM_CHAINS) ? s_ch_adapt_en[m_step_chain] : 1'b0;

  a_no_step_for_adapting :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      rst_n
  ) && $rose(
      m_step_valid
  ) |-> m_step_chain < NUM_CHAINS && !$past(
      step_chain_adapting
  ));

  a_step_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rst_n && m_step_valid && !m_step_ready |=> m_step_valid && $stable(
      m_step_chain
  ) && $stable(
      m_step_gen
  ));

  a_one_step_datapath :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) s_go |-> !datapath_busy_reg);

  a_started_blocks :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rst_n && s_go && s_go_chain < NUM_CHAINS |=> m_step_block[$past(
      s_go_chain
  )]);

  a_step_compute_bound :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      datapath_busy_reg |-> step_cycles_reg <= STEP_LIMIT);

  a_store_granted :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      (m_store_rd_en || m_store_wr_en) |-> m_store_req && s_store_grant);

  a_store_one_access :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !(m_store_rd_en && m_store_wr_en));

  a_save_refused_while_busy :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) s_save_valid |-> !m_save_busy);

  a_export_words :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      m_tex_valid |-> m_tex_last == (tex_words_reg == 6'd39));

  a_export_burst :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rst_n && m_tex_valid && !m_tex_last |=> m_tex_valid);

endmodule

bind gd_temp gd_temp_sva #(
    .NUM_CHAINS(NUM_CHAINS)
) u_gd_temp_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_ch_adapt_en(s_ch_adapt_en),
    .m_step_valid (m_step_valid),
    .m_step_ready (m_step_ready),
    .m_step_chain (m_step_chain),
    .m_step_gen   (m_step_gen),
    .s_go         (s_go),
    .s_go_chain   (s_go_chain),
    .m_store_req  (m_store_req),
    .s_store_grant(s_store_grant),
    .m_store_rd_en(m_store_rd_en),
    .m_store_wr_en(m_store_wr_en),
    .m_done       (m_done),
    .s_save_valid (s_save_valid),
    .m_save_busy  (m_save_busy),
    .m_tex_valid  (m_tex_valid),
    .m_tex_last   (m_tex_last),
    .s_tld_valid  (s_tld_valid),
    .s_tld_ready  (s_tld_ready),
    .m_step_block (m_step_block)
);
