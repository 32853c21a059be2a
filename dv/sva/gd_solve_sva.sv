module gd_solve_sva #(
    parameter int NUM_OBS = 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               acc_take,
    input logic [NUM_OBS-1:0] s_sv_valid,
    input logic [NUM_OBS-1:0] s_sv_ready,
    input logic [NUM_OBS-1:0] s_sv_last,
    input logic               m_crd_req,
    input logic               m_upd_valid,
    input logic               m_upd_ready,
    input logic [        5:0] m_upd_chain,
    input logic [       63:0] m_upd_coef,
    input logic               m_upd_last,
    input logic [        2:0] m_upd_count,
    input logic               m_res_valid,
    input logic [        2:0] m_res_code
);

  // streams granted against results reported
  int granted;
  int reported;
  int beats;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      granted  <= 0;
      reported <= 0;
      beats    <= 0;
    end else begin
      granted  <= granted + int'(acc_take);
      reported <= reported + int'(m_res_valid);
      if (m_upd_valid && m_upd_ready) beats <= m_upd_last ? 0 : beats + 1;
    end
  end

  a_result_has_stream :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) reported <= granted);

  a_results_keep_up :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) granted - reported <= 2);

  a_result_code :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      m_res_valid |-> m_res_code inside {3'd1, 3'd2, 3'd3, 3'd4, 3'd5});

  // one input served at a time
  a_ready_onehot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $onehot0(s_sv_ready));

  a_ready_reset :
  assert property (@(posedge clk) !rst_n |=> s_sv_ready == '0 && !m_upd_valid && !m_res_valid);

  // update job handshake
  a_upd_hold :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      rst_n && m_upd_valid && !m_upd_ready |=> m_upd_valid && $stable(
      m_upd_coef
  ) && $stable(
      m_upd_last
  ) && $stable(
      m_upd_chain
  ) && $stable(
      m_upd_count
  ));

  a_upd_chain_job :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      rst_n
  ) && m_upd_valid && beats != 0 |-> $stable(
      m_upd_chain
  ) && $stable(
      m_upd_count
  ));

  a_upd_length :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      m_upd_valid && m_upd_ready |-> m_upd_last == (beats == 39));

  a_crd_pulse :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n && m_crd_req |=> !m_crd_req);

  c_upd_stall :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) m_upd_valid && !m_upd_ready);

  c_two_inputs :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) s_sv_valid == '1 && s_sv_ready != '0);

endmodule

bind gd_solve gd_solve_sva #(
    .NUM_OBS(NUM_OBS)
) u_gd_solve_sva (
    .clk        (clk),
    .rst_n      (reset_n),
    .acc_take   (acc_take),
    .s_sv_valid (s_sv_valid),
    .s_sv_ready (s_sv_ready),
    .s_sv_last  (s_sv_last),
    .m_crd_req  (m_crd_req),
    .m_upd_valid(m_upd_valid),
    .m_upd_ready(m_upd_ready),
    .m_upd_chain(m_upd_chain),
    .m_upd_coef (m_upd_coef),
    .m_upd_last (m_upd_last),
    .m_upd_count(m_upd_count),
    .m_res_valid(m_res_valid),
    .m_res_code (m_res_code)
);

// factorization store: an answer three cycles after each read, none out of reset
module gd_solve_store_sva (
    input logic clk,
    input logic rst_n,
    input logic s_rd_en,
    input logic s_wr_en,
    input logic m_rd_valid
);

  // the banks are one-port, so a read registered last cycle never meets a write
  no_write_after_read :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      rst_n
  ) |-> !(s_wr_en && $past(
      s_rd_en
  )));

  answer_after_read :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      rst_n
  ) && $past(
      rst_n, 2
  ) && $past(
      rst_n, 3
  ) && m_rd_valid |-> $past(
      s_rd_en, 3
  ));

  reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !m_rd_valid);

endmodule

bind gd_solve_store gd_solve_store_sva u_gd_solve_store_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .s_rd_en   (s_rd_en),
    .s_wr_en   (s_wr_en),
    .m_rd_valid(m_rd_valid)
);

// scaling of the preparation: columns 0 to 40 in order, each once, all before the done
module gd_solve_prep_sva #(
    parameter int NUM_COLS = 41
) (
    input logic       clk,
    input logic       rst_n,
    input logic       s_start,
    input logic       m_done,
    input logic       m_col_valid,
    input logic [5:0] m_col_index
);

  int next_col;

  always_ff @(posedge clk) begin
    if (!rst_n || s_start) next_col <= 0;
    else if (m_col_valid) next_col <= next_col + 1;
  end

  a_col_order :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      m_col_valid |-> !s_start && int'(m_col_index) == next_col);

  a_cols_before_done :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) m_done |-> next_col == NUM_COLS);

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !m_col_valid && !m_done);

endmodule

bind gd_solve_prep gd_solve_prep_sva #(
    .NUM_COLS(NUM_COLS)
) u_gd_solve_prep_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_start    (s_start),
    .m_done     (m_done),
    .m_col_valid(m_col_valid),
    .m_col_index(m_col_index)
);

// solution of the factorization: rows 39 down to 0, each once, all before a done without
// rank failure
module gd_solve_chol_sva #(
    parameter int NUM_COLS = 41
) (
    input logic       clk,
    input logic       rst_n,
    input logic       s_start,
    input logic       m_done,
    input logic       m_rank_fail,
    input logic       m_y_valid,
    input logic [5:0] m_y_index
);

  int rows_sent;

  always_ff @(posedge clk) begin
    if (!rst_n || s_start) rows_sent <= 0;
    else if (m_y_valid) rows_sent <= rows_sent + 1;
  end

  a_row_order :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      m_y_valid |-> !s_start && int'(m_y_index) == NUM_COLS - 2 - rows_sent);

  a_rows_before_done :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      m_done && !m_rank_fail |-> rows_sent == NUM_COLS - 1);

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !m_y_valid && !m_done);

endmodule

bind gd_solve_chol gd_solve_chol_sva #(
    .NUM_COLS(NUM_COLS)
) u_gd_solve_chol_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_start    (s_start),
    .m_done     (m_done),
    .m_rank_fail(m_rank_fail),
    .m_y_valid  (m_y_valid),
    .m_y_index  (m_y_index)
);
