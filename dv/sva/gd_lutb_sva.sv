module gd_lutb_sva #(
    parameter int NUM_CHAINS = 64
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    m_bld_start,
    input logic [             5:0] m_bld_chain,
    input logic [             7:0] m_bld_gen,
    input logic                    m_bld_check,
    input logic                    s_bld_started,
    input logic                    s_bld_refused,
    input logic                    s_bld_stale,
    input logic [  NUM_CHAINS-1:0] s_bld_abort,
    input logic                    m_wr_en,
    input logic                    m_bld_done,
    input logic                    m_job_valid,
    input logic                    s_crd_req,
    input logic                    crd_fifo_ready,
    input logic                    m_crd_valid,
    input logic                    m_crd_last,
    input logic [             2:0] m_crd_count,
    input logic [             1:0] job_kind_reg,
    input logic [             7:0] job_gen_reg,
    input logic [8*NUM_CHAINS-1:0] s_ch_gen
);

  logic abort_now;
  logic asked_reg;
  logic building_reg;
  logic aborted_reg;

  assign abort_now = m_bld_chain < NUM_CHAINS && s_bld_abort[m_bld_chain];

  // build window as the bank sees it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      asked_reg    <= 1'b0;
      building_reg <= 1'b0;
      aborted_reg  <= 1'b0;
    end else begin
      if (m_bld_start) begin
        asked_reg   <= 1'b1;
        aborted_reg <= 1'b0;
      end else if (s_bld_started || s_bld_refused || s_bld_stale) begin
        asked_reg <= 1'b0;
      end
      if (s_bld_started && !abort_now && !aborted_reg) begin
        building_reg <= 1'b1;
      end else if (m_bld_done || abort_now) begin
        building_reg <= 1'b0;
      end
      if ((m_bld_start || asked_reg || building_reg) && abort_now) begin
        aborted_reg <= 1'b1;
      end
    end
  end

  a_write_in_build :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) m_wr_en |-> building_reg);

  a_no_write_after_abort :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) m_wr_en |-> !abort_now && !aborted_reg);

  a_done_in_build :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) m_bld_done |-> building_reg && !abort_now);

  a_one_build :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) m_bld_start |-> !asked_reg && !building_reg);

  a_chain_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (asked_reg || building_reg) |-> $stable(
      m_bld_chain
  ));

  a_answer_expected :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      (s_bld_started || s_bld_refused || s_bld_stale) |-> asked_reg);

  a_report_after_build :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) m_job_valid |-> !building_reg);

  // reads have no backpressure, so a request must find room
  a_crd_room :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) s_crd_req |-> crd_fifo_ready);

  // one count for the whole set
  a_crd_count_set :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n && m_crd_valid && !m_crd_last |=> $stable(
      m_crd_count
  ));

  // updates and steps carry a generation, and one that is stale is never built
  logic                    tagged_job;
  logic [             7:0] chain_gen;
  logic [             7:0] decided_gen;
  logic [8*NUM_CHAINS-1:0] gen_before_reg;

  // the start goes out a cycle after the pick, which saw the generations of that cycle
  always_ff @(posedge clk) gen_before_reg <= s_ch_gen;

  assign tagged_job  = job_kind_reg == 2'd0 || job_kind_reg == 2'd3;
  assign chain_gen   = (m_bld_chain < NUM_CHAINS) ? s_ch_gen[8*m_bld_chain+:8] : 8'd0;
  assign decided_gen = (m_bld_chain < NUM_CHAINS) ? gen_before_reg[8*m_bld_chain+:8] : 8'd0;

  a_no_stale_start :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      m_bld_start && tagged_job |-> job_gen_reg == decided_gen);

  a_no_stale_build :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      m_bld_done && tagged_job |-> job_gen_reg == chain_gen);

  // the bank checks the generation again when it takes the start, and only for these jobs
  a_start_tagged :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      m_bld_start |-> m_bld_check == tagged_job && (!tagged_job || m_bld_gen == job_gen_reg));

  a_stale_answer_tagged :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) s_bld_stale |-> tagged_job);

endmodule

bind gd_lutb gd_lutb_sva #(
    .NUM_CHAINS(NUM_CHAINS)
) u_gd_lutb_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .m_bld_start   (m_bld_start),
    .m_bld_chain   (m_bld_chain),
    .m_bld_gen     (m_bld_gen),
    .m_bld_check   (m_bld_check),
    .s_bld_started (s_bld_started),
    .s_bld_refused (s_bld_refused),
    .s_bld_stale   (s_bld_stale),
    .s_bld_abort   (s_bld_abort),
    .m_wr_en       (m_wr_en),
    .m_bld_done    (m_bld_done),
    .m_job_valid   (m_job_valid),
    .s_crd_req     (s_crd_req),
    .crd_fifo_ready(crd_fifo_ready),
    .m_crd_valid   (m_crd_valid),
    .m_crd_last    (m_crd_last),
    .m_crd_count   (m_crd_count),
    .job_kind_reg  (job_kind_reg),
    .job_gen_reg   (job_gen_reg),
    .s_ch_gen      (s_ch_gen)
);
