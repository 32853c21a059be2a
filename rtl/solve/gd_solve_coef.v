`include "gd_defs.vh"

module gd_solve_coef (
    input wire clk,
    input wire rst_n,

    // active set of the stream being accumulated
    input  wire                       s_crd_start,
    input  wire                       s_crd_valid,
    input  wire [`GD_COEF_CPLX_W-1:0] s_crd_coef,
    input  wire                       s_crd_last,
    input  wire [      `GD_ACQ_W-1:0] s_crd_count,
    output wire                       m_crd_done,
    output wire [      `GD_ACQ_W-1:0] m_crd_count,

    // the slot of the accumulation side passes to the factorization side
    input wire s_handoff,

    // update of the slot of the factorization side
    input  wire                       s_upd_rd_en,
    input  wire [ `GD_COEF_IDX_W-1:0] s_upd_rd_addr,
    output wire [`GD_COEF_CPLX_W-1:0] m_upd_rd_data,
    input  wire                       s_upd_wr_en,
    input  wire [ `GD_COEF_IDX_W-1:0] s_upd_wr_addr,
    input  wire [`GD_COEF_CPLX_W-1:0] s_upd_wr_data,

    // update job
    input  wire                       s_send,
    output wire                       m_job_valid,
    input  wire                       s_job_ready,
    output wire [`GD_COEF_CPLX_W-1:0] m_job_coef,
    output wire                       m_job_last
);

  localparam NUM_COEF = `GD_NUM_COEF;
  localparam COEF_W = `GD_COEF_CPLX_W;
  localparam IDX_W = `GD_COEF_IDX_W;
  localparam SEND_DEPTH = 4;
  localparam ACQ_W = `GD_ACQ_W;

  reg              acc_slot_reg;
  reg              fact_slot_reg;
  reg  [IDX_W-1:0] crd_count_reg;
  reg  [ACQ_W-1:0] slot_count_reg                                           [0:1];
  reg  [      1:0] crd_done_reg;

  wire             acc_slot_next = s_handoff ? !acc_slot_reg : acc_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_slot_reg  <= 1'b0;
      fact_slot_reg <= 1'b1;
    end else if (s_handoff) begin
      acc_slot_reg  <= !acc_slot_reg;
      fact_slot_reg <= acc_slot_reg;
    end
  end

  // active set of the stream into the slot of the accumulation side

  reg [      1:0] crd_done_next;
  reg [ACQ_W-1:0] slot_count_next   [0:1];
  reg             crd_done_out_reg;
  reg [ACQ_W-1:0] crd_count_out_reg;

  always @(*) begin
    crd_done_next = crd_done_reg;
    slot_count_next[0] = slot_count_reg[0];
    slot_count_next[1] = slot_count_reg[1];
    if (s_crd_start) begin
      crd_done_next[acc_slot_reg] = 1'b0;
    end else if (s_crd_valid && s_crd_last) begin
      slot_count_next[acc_slot_reg] = s_crd_count;
      crd_done_next[acc_slot_reg]   = 1'b1;
    end
  end

  // the flag and count of the accumulation side are kept selected in registers of their own
  always @(posedge clk) begin
    if (!rst_n) begin
      crd_count_reg <= {IDX_W{1'b0}};
      slot_count_reg[0] <= {ACQ_W{1'b0}};
      slot_count_reg[1] <= {ACQ_W{1'b0}};
      crd_done_reg <= 2'b00;
      crd_done_out_reg <= 1'b0;
      crd_count_out_reg <= {ACQ_W{1'b0}};
    end else begin
      if (s_crd_start) crd_count_reg <= {IDX_W{1'b0}};
      else if (s_crd_valid) crd_count_reg <= crd_count_reg + 1'b1;
      slot_count_reg[0] <= slot_count_next[0];
      slot_count_reg[1] <= slot_count_next[1];
      crd_done_reg <= crd_done_next;
      crd_done_out_reg <= crd_done_next[acc_slot_next];
      crd_count_out_reg <= slot_count_next[acc_slot_next];
    end
  end

  assign m_crd_done  = crd_done_out_reg;
  assign m_crd_count = crd_count_out_reg;

  // coefficient slots: the accumulation side fills one, the factorization side owns the other
  reg               send_rd_en;
  reg  [ IDX_W-1:0] send_rd_addr;
  wire [COEF_W-1:0] slot_rd_data [0:1];

  genvar slot;
  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_slot
      wire own = (fact_slot_reg == slot);

      gd_ram_1r1w #(
          .WIDTH (COEF_W),
          .DEPTH (64),
          .ADDR_W(IDX_W)
      ) u_ram (
          .clk      (clk),
          .s_wr_en  (own ? s_upd_wr_en : (s_crd_valid && acc_slot_reg == slot)),
          .s_wr_addr(own ? s_upd_wr_addr : crd_count_reg),
          .s_wr_data(own ? s_upd_wr_data : s_crd_coef),
          .s_rd_en  (own && (s_upd_rd_en || send_rd_en)),
          .s_rd_addr(s_upd_rd_en ? s_upd_rd_addr : send_rd_addr),
          .m_rd_data(slot_rd_data[slot])
      );
    end
  endgenerate

  // update job through a short queue, reads issued against its free space
  reg  [IDX_W-1:0] send_count_reg;
  reg  [      2:0] send_credit_reg;
  reg              send_rd_valid_reg;
  reg              send_rd_last_reg;
  wire             send_valid;
  wire             send_pop = send_valid && s_job_ready;
  wire [ COEF_W:0] send_data;
  wire             send_issue = s_send && send_count_reg < NUM_COEF && send_credit_reg < SEND_DEPTH;

  always @(*) begin
    send_rd_en   = send_issue;
    send_rd_addr = send_count_reg;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  gd_fifo #(
      .WIDTH  (COEF_W + 1),
      .DEPTH  (SEND_DEPTH),
      .LEVEL_W(3)
  ) u_send (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(send_rd_valid_reg),
      .s_ready(),
      .s_data ({send_rd_last_reg, slot_rd_data[fact_slot_reg]}),
      .m_valid(send_valid),
      .m_ready(s_job_ready),
      .m_data (send_data),
      .level  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always @(posedge clk) begin
    if (!rst_n) begin
      send_count_reg <= {IDX_W{1'b0}};
      send_credit_reg <= 3'd0;
      send_rd_valid_reg <= 1'b0;
    end else begin
      send_rd_valid_reg <= send_issue;
      send_rd_last_reg  <= (send_count_reg == NUM_COEF - 1);
      if (!s_send) send_count_reg <= {IDX_W{1'b0}};
      else if (send_issue) send_count_reg <= send_count_reg + 1'b1;
      send_credit_reg <= send_credit_reg + {2'd0, send_issue} - {2'd0, send_pop};
    end
  end

  // the read of the update leaves through a register, one cycle after the slot's own
  reg [COEF_W-1:0] upd_rd_data_reg;

  always @(posedge clk) begin
    upd_rd_data_reg <= slot_rd_data[fact_slot_reg];
  end

  assign m_upd_rd_data = upd_rd_data_reg;
  assign m_job_valid = send_valid;
  assign m_job_coef = send_data[COEF_W-1:0];
  assign m_job_last = send_data[COEF_W];

endmodule
