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
    input logic [             5:0] m_job_chain,
    input logic [             1:0] m_job_kind,
    input logic                    m_job_ok,
    input logic                    cancel_take,
    input logic [  NUM_CHAINS-1:0] s_ch_rb_pending,
    input logic [  NUM_CHAINS-1:0] s_swap,
    input logic [  NUM_CHAINS-1:0] s_ch_rollback,
    input logic [  NUM_CHAINS-1:0] s_ch_env_changed,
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
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      rst_n
  ) && (asked_reg || building_reg) |-> $stable(
      m_bld_chain
  ));

  a_answer_expected :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      (s_bld_started || s_bld_refused || s_bld_stale) |-> asked_reg);

  // a report of a job comes after its build, and a cancelled result can be reported meanwhile
  logic cancel_report_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) cancel_report_reg <= 1'b0;
    else cancel_report_reg <= cancel_take;
  end

  a_report_after_build :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      m_job_valid && !cancel_report_reg |-> !building_reg);

  // Results that wait for a boundary, and the ones that a rollback accepted over them cancels.
  // Each cancel of a result of the loop is reported once, as a failed job of its kind.
  logic [  NUM_CHAINS-1:0] ready_reg;
  logic [  NUM_CHAINS-1:0] rb_last_reg;
  logic [  NUM_CHAINS-1:0] due_reg;
  logic [2*NUM_CHAINS-1:0] kind_reg;
  logic [  NUM_CHAINS-1:0] due_rise;

  always_comb begin
    for (int chain = 0; chain < NUM_CHAINS; chain++) begin
      due_rise[chain] = s_ch_rb_pending[chain] && !rb_last_reg[chain] && ready_reg[chain] &&
          !s_swap[chain] && kind_reg[2*chain+:2] != 2'd3;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_reg   <= '0;
      rb_last_reg <= '0;
      due_reg     <= '0;
      kind_reg    <= '0;
    end else begin
      rb_last_reg <= s_ch_rb_pending;
      for (int chain = 0; chain < NUM_CHAINS; chain++) begin
        if (m_bld_done && m_bld_chain == 6'(chain)) begin
          ready_reg[chain] <= 1'b1;
          kind_reg[2*chain+:2] <= job_kind_reg;
        end else if (s_swap[chain] || s_bld_abort[chain] || s_ch_rollback[chain] ||
                     s_ch_env_changed[chain] || (s_bld_started && m_bld_chain == 6'(chain))) begin
          ready_reg[chain] <= 1'b0;
        end
        if (due_rise[chain]) begin
          due_reg[chain] <= 1'b1;
        end else if (cancel_report_reg && m_job_valid && m_job_chain == 6'(chain)) begin
          due_reg[chain] <= 1'b0;
        end
      end
    end
  end

  a_cancel_reported :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) cancel_report_reg |->
      m_job_valid && !m_job_ok && m_job_chain < NUM_CHAINS && due_reg[m_job_chain] &&
      m_job_kind == kind_reg[2*m_job_chain+:2]);

  // every due report comes within the chains ahead of it and one report of a job
  logic [7:0] due_wait_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || due_reg == '0) due_wait_reg <= '0;
    else if (due_wait_reg != 8'hff) due_wait_reg <= due_wait_reg + 1'b1;
  end

  a_cancel_soon :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) due_wait_reg <= 8'(NUM_CHAINS + 2));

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
    .clk             (clk),
    .rst_n           (rst_n),
    .m_bld_start     (m_bld_start),
    .m_bld_chain     (m_bld_chain),
    .m_bld_gen       (m_bld_gen),
    .m_bld_check     (m_bld_check),
    .s_bld_started   (s_bld_started),
    .s_bld_refused   (s_bld_refused),
    .s_bld_stale     (s_bld_stale),
    .s_bld_abort     (s_bld_abort),
    .m_wr_en         (m_wr_en),
    .m_bld_done      (m_bld_done),
    .m_job_valid     (m_job_valid),
    .m_job_chain     (m_job_chain),
    .m_job_kind      (m_job_kind),
    .m_job_ok        (m_job_ok),
    .cancel_take     (cancel_take),
    .s_ch_rb_pending (s_ch_rb_pending),
    .s_swap          (s_swap),
    .s_ch_rollback   (s_ch_rollback),
    .s_ch_env_changed(s_ch_env_changed),
    .s_crd_req       (s_crd_req),
    .crd_fifo_ready  (crd_fifo_ready),
    .m_crd_valid     (m_crd_valid),
    .m_crd_last      (m_crd_last),
    .m_crd_count     (m_crd_count),
    .job_kind_reg    (job_kind_reg),
    .job_gen_reg     (job_gen_reg),
    .s_ch_gen        (s_ch_gen)
);
