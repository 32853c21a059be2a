module gd_cap_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] state,
    input logic        s_start,
    input logic        s_abort,
    input logic        m_free,
    input logic        m_done,
    input logic        s_rd_en,
    input logic        s_release,
    input logic        s_exp_lock,
    input logic        m_exp_granted,
    input logic        s_exp_rd_en,
    input logic        ref_we,
    input logic        obs_we,
    input logic        read,
    input logic [63:0] metadata
);

  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_HELD = 2'd3;

  wire capturing = (state != STATE_IDLE) && (state != STATE_HELD);

  // buffer ownership
  free_only_idle :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) m_free |-> state == STATE_IDLE && !s_exp_lock);

  start_takes_buffer :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n && s_start && m_free |=> !m_free);

  grant_only_idle :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) m_exp_granted |-> state == STATE_IDLE);

  grant_excludes_free :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) m_exp_granted && s_exp_lock |-> !m_free);

  grant_needs_lock :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      rst_n
  ) && m_exp_granted |-> $past(
      s_exp_lock
  ));

  // completion
  done_pulse :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n && m_done |=> !m_done);

  done_holds :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) m_done |-> state == STATE_HELD);

  abort_frees :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n && capturing && s_abort |=> state == STATE_IDLE);

  // one port per memory, so writes only while capturing and reads only while held or exported
  write_while_capturing :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      rst_n
  ) && (ref_we || obs_we) |-> capturing || $past(
      capturing
  ));

  // a read in a write cycle would displace the write, since the write takes the port
  read_apart_from_write :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) read |-> !ref_we && !obs_we);

  aligner_reads_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) s_rd_en |-> state == STATE_HELD);

  export_reads_granted :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) s_exp_rd_en |-> m_exp_granted);

  // the export trailer reads the metadata, so it holds while the export owns the buffer
  export_metadata_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $past(
      rst_n
  ) && m_exp_granted && $past(
      m_exp_granted
  ) |-> $stable(
      metadata
  ));

  // every trailer field is zero until the first capture after reset
  logic started;

  always_ff @(posedge clk) begin
    if (!rst_n) started <= 1'b0;
    else if (s_start && m_free) started <= 1'b1;
  end

  blank_metadata_zero :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !started |-> metadata == 64'd0);

  release_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) s_release |-> state == STATE_HELD);

  // reset
  reset_closed :
  assert property (@(posedge clk) !rst_n |=> !m_done && !m_exp_granted && !ref_we && !obs_we);

endmodule

bind gd_cap gd_cap_sva u_gd_cap_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .state        (state_reg),
    .s_start      (s_start),
    .s_abort      (s_abort),
    .m_free       (m_free),
    .m_done       (m_done),
    .s_rd_en      (s_rd_en),
    .s_release    (s_release),
    .s_exp_lock   (s_exp_lock),
    .m_exp_granted(m_exp_granted),
    .s_exp_rd_en  (s_exp_rd_en),
    .ref_we       (ref_we_reg),
    .obs_we       (obs_we_reg),
    .read         (read),
    .metadata     (exp_metadata)
);
