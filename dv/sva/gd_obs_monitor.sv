`include "gd_defs.vh"

module gd_obs_monitor (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [            15:0] s_settle,
    input  logic [             7:0] s_cdelay,
    input  logic                    s_cap_done,
    input  logic [             5:0] m_obs_sel,
    input  logic                    m_obs_en,
    input  logic                    m_cap_start,
    input  logic                    m_cap_abort,
    output logic                    en_last,
    output logic [            15:0] settle_last,
    output logic                    rising,
    output logic [            15:0] settle_left,
    output logic                    armed,
    output logic                    span_reg,
    output logic [`GD_CAP_ADDR_W:0] span_count_reg,
    output logic [             7:0] span_delay_reg,
    output logic                    tail,
    output logic                    busy,
    output logic                    capturing,
    output logic [             5:0] cap_sel,
    output logic [             5:0] cap_sel_reg
);

  localparam int SPAN_W = `GD_CAP_ADDR_W + 1;
  localparam logic [SPAN_W-1:0] SPAN_LAST = `GD_CAP_LEN - 1;

  // previous cycle
  always_ff @(posedge clk) begin
    en_last     <= m_obs_en;
    settle_last <= s_settle;
  end

  assign rising = m_obs_en && !en_last;

  // settle time left, loaded at the rise with the value the switch saw before it, and a switch
  // waiting for its start
  logic [15:0] settle_left_reg;
  logic        armed_reg;

  assign settle_left = rising ? settle_last : settle_left_reg;
  assign armed = m_obs_en && (rising || armed_reg);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle_left_reg <= 16'd0;
      armed_reg       <= 1'b0;
    end else begin
      settle_left_reg <= (settle_left == 16'd0) ? 16'd0 : settle_left - 16'd1;
      armed_reg       <= armed && !m_cap_start;
    end
  end

  // capture span, from the start to the last observation sample at cdelay + 4095, then the wait
  // for done
  logic              tail_reg;
  logic              in_span;
  logic [SPAN_W-1:0] span_count;
  logic [       7:0] span_delay;
  logic              span_end;

  assign in_span = m_cap_start || (span_reg && !m_cap_abort);
  assign span_count = m_cap_start ? {SPAN_W{1'b0}} : span_count_reg;
  assign span_delay = m_cap_start ? s_cdelay : span_delay_reg;
  assign span_end = span_count == {{(SPAN_W - 8) {1'b0}}, span_delay} + SPAN_LAST;
  assign tail = tail_reg && !m_cap_abort;
  assign busy = (span_reg || tail_reg) && !m_cap_abort;
  assign capturing = in_span || tail;
  assign cap_sel = m_cap_start ? m_obs_sel : cap_sel_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      span_reg       <= 1'b0;
      span_count_reg <= {SPAN_W{1'b0}};
      span_delay_reg <= 8'd0;
      tail_reg       <= 1'b0;
      cap_sel_reg    <= 6'd0;
    end else begin
      span_reg       <= in_span && !span_end;
      span_count_reg <= span_count + 1'b1;
      span_delay_reg <= span_delay;
      tail_reg       <= (in_span && span_end) || (tail && !s_cap_done);
      cap_sel_reg    <= cap_sel;
    end
  end

endmodule
