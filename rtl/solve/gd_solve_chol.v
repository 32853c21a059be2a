module gd_solve_chol #(
    parameter NUM_COLS = 41,
    parameter ACC_W    = 61,
    parameter FX_W     = 34
) (
    input  wire clk,
    input  wire rst_n,
    input  wire s_start,
    output wire m_done,
    output wire m_rank_fail,

    // scaling from the preparation, one column per cycle
    input wire            s_col_valid,
    input wire [     5:0] s_col_index,
    input wire [     7:0] s_col_shift_u,
    input wire [     7:0] s_col_shift_r,
    input wire [FX_W-1:0] s_col_diag_u,
    input wire [FX_W-1:0] s_col_diag_r,
    input wire [FX_W-1:0] s_col_threshold,
    input wire            s_col_keep,
    input wire [     4:0] s_guard,

    // store read
    output wire               m_rd_en,
    output wire [        9:0] m_rd_entry,
    input  wire               s_rd_valid,
    input  wire [2*ACC_W-1:0] s_rd_data,

    // solution, one row per cycle as it is found, 30 fraction bits, scaled by 2^-guard
    output wire              m_y_valid,
    output wire [       5:0] m_y_index,
    output wire [2*FX_W-1:0] m_y_data
);

  localparam NUM_UNITS = 8;
  localparam NUM_FACT = NUM_COLS - 1;
  localparam CPX_W = 2 * FX_W;
  localparam TAG_W = 14;
  localparam OUT_W = TAG_W + CPX_W;
  localparam FIFO_DEPTH = 8;
  localparam LEVEL_W = 4;
  localparam BANK_DEPTH = 256;
  localparam BANK_ADDR_W = 8;
  localparam SUM_W = 48;
  localparam SUM_FRAC = 8;
  localparam [FX_W-1:0] FX_MAX = {1'b0, {(FX_W - 1) {1'b1}}};
  localparam [FX_W-1:0] FX_MIN = {1'b1, {(FX_W - 1) {1'b0}}};

  localparam SEQ_IDLE = 3'd0;
  localparam SEQ_FACT = 3'd1;
  localparam SEQ_WAIT = 3'd2;
  localparam SEQ_BSUB = 3'd3;
  localparam SEQ_LAST = 3'd4;

  // packed rows of a bank: rows u, u + 8, ... hold i entries each
  function [6:0] row_base;
    input [5:0] row;
    reg [6:0] group;
    reg [6:0] offset;
    begin
      group = {4'd0, row[5:3]};
      offset = {4'd0, row[2:0]};
      row_base = group * offset + (group << 2) * (group - 7'd1);
    end
  endfunction

  function [FX_W-1:0] sat_fx;
    input signed [SUM_W-1:0] value;
    begin
      if (value > $signed({{(SUM_W - FX_W) {1'b0}}, FX_MAX})) sat_fx = FX_MAX;
      else if (value < $signed({{(SUM_W - FX_W) {1'b1}}, FX_MIN})) sat_fx = FX_MIN;
      else sat_fx = value[FX_W-1:0];
    end
  endfunction

  integer                     unit;

  // scaling of the job, kept per column
  wire    [   NUM_COLS*8-1:0] shift_u;
  wire    [   NUM_COLS*8-1:0] shift_r;
  wire    [NUM_COLS*FX_W-1:0] diag_u;
  wire    [NUM_COLS*FX_W-1:0] diag_r;
  wire    [NUM_FACT*FX_W-1:0] threshold;
  wire    [     NUM_FACT-1:0] keep;
  reg     [              4:0] guard_reg;

  always @(posedge clk) begin
    guard_reg <= s_guard;
  end

  genvar col;
  generate
    for (col = 0; col < NUM_COLS; col = col + 1) begin : g_col
      reg [7:0] shift_u_reg;
      reg [7:0] shift_r_reg;
      reg [FX_W-1:0] diag_u_reg;
      reg [FX_W-1:0] diag_r_reg;

      always @(posedge clk) begin
        if (s_col_valid && s_col_index == col) begin
          shift_u_reg <= s_col_shift_u;
          shift_r_reg <= s_col_shift_r;
          diag_u_reg  <= s_col_diag_u;
          diag_r_reg  <= s_col_diag_r;
        end
      end

      assign shift_u[col*8+:8] = shift_u_reg;
      assign shift_r[col*8+:8] = shift_r_reg;
      assign diag_u[col*FX_W+:FX_W] = diag_u_reg;
      assign diag_r[col*FX_W+:FX_W] = diag_r_reg;

      if (col < NUM_FACT) begin : g_fact
        reg [FX_W-1:0] threshold_reg;
        reg keep_reg;

        always @(posedge clk) begin
          if (s_col_valid && s_col_index == col) begin
            threshold_reg <= s_col_threshold;
            keep_reg <= s_col_keep;
          end
        end

        assign threshold[col*FX_W+:FX_W] = threshold_reg;
        assign keep[col] = keep_reg;
      end
    end
  endgenerate

  // results of the post stage
  wire [NUM_FACT*CPX_W-1:0] z_bus;
  wire [NUM_FACT*CPX_W-1:0] y_bus;
  wire [              63:0] y_valid;
  wire [               1:0] write_dec;
  wire [               1:0] root_dec;
  wire                      rank_fail;

  // index space padded to 64 rows
  wire [      64*CPX_W-1:0] y_pad = {{((64 - NUM_FACT) * CPX_W) {1'b0}}, y_bus};
  wire [      64*CPX_W-1:0] z_pad = {{((64 - NUM_FACT) * CPX_W) {1'b0}}, z_bus};

  // prefetch of the scaled sums
  wire                      fetch_rd_en;
  wire [               9:0] fetch_rd_entry;
  reg                       rd_en_reg;
  reg  [               9:0] rd_entry_reg;
  reg                       rd_valid_reg;
  reg  [       2*ACC_W-1:0] rd_data_reg;
  wire                      conv_valid_reg;
  wire [               2:0] conv_unit_reg;
  wire [         CPX_W-1:0] conv_data_reg;
  wire [     NUM_UNITS-1:0] a_pop;

  gd_solve_fetch #(
      .NUM_COLS(NUM_COLS),
      .ACC_W   (ACC_W),
      .FX_W    (FX_W)
  ) u_fetch (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_start    (s_start),
      .s_shift_u  (shift_u),
      .s_shift_r  (shift_r),
      .s_diag_u   (diag_u),
      .s_diag_r   (diag_r),
      .s_keep     (keep),
      .m_rd_en    (fetch_rd_en),
      .m_rd_entry (fetch_rd_entry),
      .s_rd_valid (rd_valid_reg),
      .s_rd_data  (rd_data_reg),
      .s_pop      (a_pop),
      .m_push     (conv_valid_reg),
      .m_push_unit(conv_unit_reg),
      .m_push_data(conv_data_reg)
  );

  // store reads leave through a register and their data enter through one, both counted
  // in the read delay of the fetch

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_en_reg <= 1'b0;
      rd_valid_reg <= 1'b0;
    end else begin
      rd_en_reg <= fetch_rd_en;
      rd_valid_reg <= s_rd_valid;
    end
    rd_entry_reg <= fetch_rd_entry;
    rd_data_reg  <= s_rd_data;
  end

  // sequencer of the dot products

  reg [2:0] seq_state_reg;
  reg [5:0] seq_col_reg;
  reg seq_pass_reg;
  reg [2:0] seq_round_reg;
  reg [5:0] seq_term_reg;
  reg seq_busy_reg;
  reg [NUM_UNITS-1:0] seq_mask_reg;
  reg [5:0] seq_row_reg[0:NUM_UNITS-1];
  reg [6:0] seq_base_reg[0:NUM_UNITS-1];
  reg [3:0] a_avail_reg[0:NUM_UNITS-1];
  reg [3:0] o_credit_reg[0:NUM_UNITS-1];
  reg [5:0] cols_done_reg[0:1];
  reg [6:0] pending_reg[0:1];
  reg [1:0] col_busy_reg;

  wire [5:0] seq_last_row = seq_pass_reg ? 6'd40 : 6'd39;
  wire [5:0] seq_terms = (seq_col_reg == 6'd0) ? 6'd1 : seq_col_reg;
  wire seq_term_last = (seq_term_reg == seq_terms - 6'd1);
  wire [5:0] seq_block = {seq_col_reg[5:3], 3'b000} + {seq_round_reg, 3'b000};
  wire       seq_job_last = ({1'b0, seq_col_reg} + {1'b0, seq_round_reg, 3'b000} + 7'd8 >
                            {1'b0, seq_last_row});

  reg [5:0] start_row[0:NUM_UNITS-1];
  reg [NUM_UNITS-1:0] start_mask;
  reg start_ready;

  always @(*) begin
    start_ready = (seq_round_reg != 3'd0) || (cols_done_reg[seq_pass_reg] >= seq_col_reg);
    for (unit = 0; unit < NUM_UNITS; unit = unit + 1) begin
      start_row[unit]  = seq_block + unit[5:0] + ((unit[2:0] < seq_col_reg[2:0]) ? 6'd8 : 6'd0);
      start_mask[unit] = (start_row[unit] <= seq_last_row);
      if (start_mask[unit] && (a_avail_reg[unit] == 4'd0 || o_credit_reg[unit] >= FIFO_DEPTH)) begin
        start_ready = 1'b0;
      end
    end
  end

  wire round_start = (seq_state_reg == SEQ_FACT) && !seq_busy_reg && start_ready;
  wire fact_issue = (seq_state_reg == SEQ_FACT) && seq_busy_reg;

  // back substitution, unit 0 only, rows 39 down to 0
  reg [5:0] bs_row_reg;
  reg [5:0] bs_term_reg;
  reg bs_busy_reg;
  wire bs_dummy = (bs_row_reg == NUM_FACT - 1);
  wire bs_start = (seq_state_reg == SEQ_BSUB) && !bs_busy_reg && o_credit_reg[0] < FIFO_DEPTH;
  wire bs_issue = (seq_state_reg == SEQ_BSUB) && bs_busy_reg && (bs_dummy || y_valid[bs_term_reg]);
  wire bs_first = bs_dummy || (bs_term_reg == NUM_FACT - 1);
  wire bs_last = bs_dummy || (bs_term_reg == bs_row_reg + 6'd1);

  wire fact_complete = (cols_done_reg[0] == NUM_FACT) && (cols_done_reg[1] == NUM_FACT);
  reg done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_state_reg <= SEQ_IDLE;
      seq_col_reg <= 6'd0;
      seq_pass_reg <= 1'b0;
      seq_round_reg <= 3'd0;
      seq_term_reg <= 6'd0;
      seq_busy_reg <= 1'b0;
      seq_mask_reg <= {NUM_UNITS{1'b0}};
      bs_row_reg <= 6'd0;
      bs_term_reg <= 6'd0;
      bs_busy_reg <= 1'b0;
      done_reg <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      case (seq_state_reg)
        SEQ_IDLE: begin
          if (s_start) begin
            seq_state_reg <= SEQ_FACT;
            seq_col_reg   <= 6'd0;
            seq_pass_reg  <= 1'b0;
            seq_round_reg <= 3'd0;
            seq_busy_reg  <= 1'b0;
          end
        end

        SEQ_FACT: begin
          if (round_start) begin
            seq_busy_reg <= 1'b1;
            seq_term_reg <= 6'd0;
            seq_mask_reg <= start_mask;
            for (unit = 0; unit < NUM_UNITS; unit = unit + 1) begin
              seq_row_reg[unit]  <= start_row[unit];
              seq_base_reg[unit] <= row_base(start_row[unit]);
            end
          end else if (fact_issue) begin
            seq_term_reg <= seq_term_reg + 6'd1;
            if (seq_term_last) begin
              seq_busy_reg <= 1'b0;
              if (seq_job_last) begin
                seq_round_reg <= 3'd0;
                seq_pass_reg  <= !seq_pass_reg;
                if (seq_pass_reg) begin
                  seq_col_reg <= seq_col_reg + 6'd1;
                  if (seq_col_reg == NUM_FACT - 1) seq_state_reg <= SEQ_WAIT;
                end
              end else begin
                seq_round_reg <= seq_round_reg + 3'd1;
              end
            end
          end
        end

        SEQ_WAIT: begin
          if (fact_complete) begin
            if (rank_fail) begin
              seq_state_reg <= SEQ_IDLE;
              done_reg <= 1'b1;
            end else begin
              seq_state_reg <= SEQ_BSUB;
              bs_row_reg <= NUM_FACT - 1;
              bs_busy_reg <= 1'b0;
            end
          end
        end

        SEQ_BSUB: begin
          if (bs_start) begin
            bs_busy_reg <= 1'b1;
            bs_term_reg <= NUM_FACT - 1;
          end else if (bs_issue) begin
            bs_term_reg <= bs_term_reg - 6'd1;
            if (bs_last) begin
              bs_busy_reg <= 1'b0;
              if (bs_row_reg == 6'd0) seq_state_reg <= SEQ_LAST;
              else bs_row_reg <= bs_row_reg - 6'd1;
            end
          end
        end

        SEQ_LAST: begin
          if (y_valid[0]) begin
            seq_state_reg <= SEQ_IDLE;
            done_reg <= 1'b1;
          end
        end

        default: seq_state_reg <= SEQ_IDLE;
      endcase
    end
  end

  // factor banks, rows of L by row mod 8, the pass in the top address bit

  wire [NUM_UNITS*CPX_W-1:0] bank_data;
  reg [NUM_UNITS-1:0] bank_rd_en;
  reg [BANK_ADDR_W-1:0] bank_rd_addr[0:NUM_UNITS-1];
  wire [2:0] bs_bank = bs_term_reg[2:0];
  wire [6:0] bs_base = row_base(bs_term_reg);

  always @(*) begin
    for (unit = 0; unit < NUM_UNITS; unit = unit + 1) begin
      if (seq_state_reg == SEQ_BSUB) begin
        bank_rd_en[unit]   = bs_issue && !bs_dummy && (bs_bank == unit[2:0]);
        bank_rd_addr[unit] = {1'b1, bs_base + {1'b0, bs_row_reg}};
      end else begin
        bank_rd_en[unit]   = fact_issue && seq_mask_reg[unit];
        bank_rd_addr[unit] = {seq_pass_reg, seq_base_reg[unit] + {1'b0, seq_term_reg}};
      end
    end
  end

  wire                   wr_en;
  wire [            2:0] wr_bank;
  wire [BANK_ADDR_W-1:0] wr_addr;
  wire [      CPX_W-1:0] wr_data;

  // 64-word blocks, because the 128-word register file does not route at its pins
  genvar bank;
  generate
    for (bank = 0; bank < NUM_UNITS; bank = bank + 1) begin : g_bank
      gd_ram_1r1w #(
          .WIDTH      (CPX_W),
          .DEPTH      (BANK_DEPTH),
          .ADDR_W     (BANK_ADDR_W),
          .BLOCK_DEPTH(64)
      ) u_ram (
          .clk      (clk),
          .s_wr_en  (wr_en && wr_bank == bank),
          .s_wr_addr(wr_addr),
          .s_wr_data(wr_data),
          .s_rd_en  (bank_rd_en[bank]),
          .s_rd_addr(bank_rd_addr[bank]),
          .m_rd_data(bank_data[bank*CPX_W+:CPX_W])
      );
    end
  endgenerate

  // operands one cycle after the read
  reg                 op_fact_reg;
  reg                 op_bsub_reg;
  reg                 op_first_reg;
  reg                 op_last_reg;
  reg                 op_dummy_reg;
  reg                 op_round0_reg;
  reg [          2:0] op_lead_reg;
  reg [          5:0] op_term_reg;
  reg                 op_pass_reg;
  reg [          5:0] op_col_reg;
  reg [NUM_UNITS-1:0] op_mask_reg;
  reg [          5:0] op_row_reg     [0:NUM_UNITS-1];
  reg [          2:0] op_bs_bank_reg;
  reg [          5:0] op_bs_row_reg;
  reg [    CPX_W-1:0] row_buffer_reg [ 0:NUM_FACT-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      op_fact_reg <= 1'b0;
      op_bsub_reg <= 1'b0;
    end else begin
      op_fact_reg <= fact_issue;
      op_bsub_reg <= bs_issue;
    end
    if (seq_state_reg == SEQ_BSUB) begin
      op_first_reg <= bs_first;
      op_last_reg  <= bs_last;
      op_dummy_reg <= bs_dummy;
      op_term_reg  <= bs_term_reg;
    end else begin
      op_first_reg <= (seq_term_reg == 6'd0);
      op_last_reg  <= seq_term_last;
      op_dummy_reg <= (seq_col_reg == 6'd0);
      op_term_reg  <= seq_term_reg;
    end
    op_round0_reg <= (seq_round_reg == 3'd0);
    op_lead_reg <= seq_col_reg[2:0];
    op_pass_reg <= seq_pass_reg;
    op_col_reg <= seq_col_reg;
    op_mask_reg <= seq_mask_reg;
    for (unit = 0; unit < NUM_UNITS; unit = unit + 1) op_row_reg[unit] <= seq_row_reg[unit];
    op_bs_bank_reg <= bs_bank;
    op_bs_row_reg  <= bs_row_reg;
  end

  wire [CPX_W-1:0] lead_data = bank_data[op_lead_reg*CPX_W+:CPX_W];

  // the row buffer is read through a padded vector, so a term past the last row reads zero
  wire [64*CPX_W-1:0] row_buffer_pad;

  genvar row_index;
  generate
    for (row_index = 0; row_index < 64; row_index = row_index + 1) begin : g_row_pad
      if (row_index < NUM_FACT) begin : g_row
        assign row_buffer_pad[row_index*CPX_W+:CPX_W] = row_buffer_reg[row_index];
      end else begin : g_pad
        assign row_buffer_pad[row_index*CPX_W+:CPX_W] = {CPX_W{1'b0}};
      end
    end
  endgenerate

  wire [CPX_W-1:0] broadcast = op_round0_reg ? lead_data : row_buffer_pad[op_term_reg*CPX_W+:CPX_W];

  always @(posedge clk) begin
    if (op_fact_reg && op_round0_reg && !op_dummy_reg) row_buffer_reg[op_term_reg] <= lead_data;
  end

  // multiply-accumulate units with their queues


  wire [NUM_UNITS-1:0] mac_valid;
  wire [NUM_UNITS*SUM_W-1:0] mac_sum_i;
  wire [NUM_UNITS*SUM_W-1:0] mac_sum_q;
  wire [NUM_UNITS*TAG_W-1:0] mac_tag;
  wire [NUM_UNITS*CPX_W-1:0] a_data;
  wire [NUM_UNITS-1:0] o_valid;
  wire [NUM_UNITS*OUT_W-1:0] o_data;
  wire [NUM_UNITS-1:0] o_pop;
  reg [NUM_UNITS-1:0] out_push_reg;
  reg [OUT_W-1:0] out_data_reg[0:NUM_UNITS-1];

  genvar lane;
  generate
    for (lane = 0; lane < NUM_UNITS; lane = lane + 1) begin : g_unit
      wire             in_valid;
      wire             in_first;
      wire             in_last;
      wire [CPX_W-1:0] in_a;
      wire [CPX_W-1:0] in_b;
      wire [TAG_W-1:0] in_tag;

      if (lane == 0) begin : g_solver
        assign in_valid = op_bsub_reg || (op_fact_reg && op_mask_reg[0]);
        assign in_a = op_dummy_reg ? {CPX_W{1'b0}} :
            op_bsub_reg ? bank_data[op_bs_bank_reg*CPX_W+:CPX_W] : bank_data[0+:CPX_W];
        assign in_b = op_dummy_reg ? {CPX_W{1'b0}} : op_bsub_reg ? y_pad[op_term_reg*CPX_W+:CPX_W] : broadcast;
        assign in_tag = op_bsub_reg ? {2'b11, op_bs_row_reg, op_bs_row_reg} :
            {1'b0, op_pass_reg, op_row_reg[0], op_col_reg};
      end else begin : g_factor
        assign in_valid = op_fact_reg && op_mask_reg[lane];
        assign in_a = op_dummy_reg ? {CPX_W{1'b0}} : bank_data[lane*CPX_W+:CPX_W];
        assign in_b = op_dummy_reg ? {CPX_W{1'b0}} : broadcast;
        assign in_tag = {1'b0, op_pass_reg, op_row_reg[lane], op_col_reg};
      end
      assign in_first = op_first_reg;
      assign in_last  = op_last_reg;

      gd_solve_mac #(
          .FX_W (FX_W),
          .TAG_W(TAG_W)
      ) u_mac (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(in_valid),
          .s_first(in_first),
          .s_last (in_last),
          .s_a    (in_a),
          .s_b    (in_b),
          .s_tag  (in_tag),
          .m_valid(mac_valid[lane]),
          .m_sum_i(mac_sum_i[lane*SUM_W+:SUM_W]),
          .m_sum_q(mac_sum_q[lane*SUM_W+:SUM_W]),
          .m_tag  (mac_tag[lane*TAG_W+:TAG_W])
      );

      // scaled sums wait here for their dot products
      /* verilator lint_off PINCONNECTEMPTY */
      gd_fifo #(
          .WIDTH  (CPX_W),
          .DEPTH  (FIFO_DEPTH),
          .LEVEL_W(LEVEL_W)
      ) u_sum_queue (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(conv_valid_reg && conv_unit_reg == lane),
          .s_ready(),
          .s_data (conv_data_reg),
          .m_valid(),
          .m_ready(a_pop[lane]),
          .m_data (a_data[lane*CPX_W+:CPX_W]),
          .level  ()
      );

      gd_fifo #(
          .WIDTH  (OUT_W),
          .DEPTH  (FIFO_DEPTH),
          .LEVEL_W(LEVEL_W)
      ) u_out_queue (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(out_push_reg[lane]),
          .s_ready(),
          .s_data (out_data_reg[lane]),
          .m_valid(o_valid[lane]),
          .m_ready(o_pop[lane]),
          .m_data (o_data[lane*OUT_W+:OUT_W]),
          .level  ()
      );
      /* verilator lint_on PINCONNECTEMPTY */

      wire bsub_result = mac_tag[lane*TAG_W+TAG_W-1];
      assign a_pop[lane] = mac_valid[lane] && !bsub_result;
    end
  endgenerate

  // minuend minus dot product, rounded back to 30 fraction bits
  reg        [      5:0] bs_result_row;
  reg        [CPX_W-1:0] minuend       [0:NUM_UNITS-1];
  reg signed [SUM_W-1:0] diff_i        [0:NUM_UNITS-1];
  reg signed [SUM_W-1:0] diff_q        [0:NUM_UNITS-1];

  always @(*) begin
    bs_result_row = mac_tag[6+:6];
    for (unit = 0; unit < NUM_UNITS; unit = unit + 1) begin
      if (unit == 0 && mac_tag[TAG_W-1]) begin
        minuend[unit] = {
          $signed(z_pad[bs_result_row*CPX_W+FX_W+:FX_W]) >>> guard_reg,
          $signed(z_pad[bs_result_row*CPX_W+:FX_W]) >>> guard_reg
        };
      end else begin
        minuend[unit] = a_data[unit*CPX_W+:CPX_W];
      end
      diff_i[unit] =
          ($signed({{(SUM_W - FX_W) {minuend[unit][FX_W-1]}}, minuend[unit][FX_W-1:0]}) <<<
           SUM_FRAC) - $signed(mac_sum_i[unit*SUM_W+:SUM_W]) + (1 <<< (SUM_FRAC - 1));
      diff_q[unit] =
          ($signed({{(SUM_W - FX_W) {minuend[unit][CPX_W-1]}}, minuend[unit][CPX_W-1:FX_W]}) <<<
           SUM_FRAC) - $signed(mac_sum_q[unit*SUM_W+:SUM_W]) + (1 <<< (SUM_FRAC - 1));
    end
  end

  // the saturation takes a stage of its own, because the difference and the saturation
  // together miss the clock; the output credits are taken at issue, so the extra cycle
  // needs no other change
  reg        [NUM_UNITS-1:0] diff_valid_reg;
  reg signed [    SUM_W-1:0] diff_i_reg     [0:NUM_UNITS-1];
  reg signed [    SUM_W-1:0] diff_q_reg     [0:NUM_UNITS-1];
  reg        [    TAG_W-1:0] diff_tag_reg   [0:NUM_UNITS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      diff_valid_reg <= {NUM_UNITS{1'b0}};
      out_push_reg   <= {NUM_UNITS{1'b0}};
    end else begin
      diff_valid_reg <= mac_valid;
      out_push_reg   <= diff_valid_reg;
    end
    for (unit = 0; unit < NUM_UNITS; unit = unit + 1) begin
      diff_i_reg[unit] <= diff_i[unit] >>> SUM_FRAC;
      diff_q_reg[unit] <= diff_q[unit] >>> SUM_FRAC;
      diff_tag_reg[unit] <= mac_tag[unit*TAG_W+:TAG_W];
      out_data_reg[unit] <= {
        sat_fx(diff_q_reg[unit]), sat_fx(diff_i_reg[unit]), diff_tag_reg[unit]
      };
    end
  end

  // post stage

  gd_solve_post #(
      .NUM_COLS(NUM_COLS),
      .FX_W    (FX_W)
  ) u_post (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_start     (s_start),
      .s_threshold (threshold),
      .s_keep      (keep),
      .m_rank_fail (rank_fail),
      .s_head_valid(o_valid),
      .s_head_data (o_data),
      .m_head_pop  (o_pop),
      .m_wr_en     (wr_en),
      .m_wr_bank   (wr_bank),
      .m_wr_addr   (wr_addr),
      .m_wr_data   (wr_data),
      .m_z         (z_bus),
      .m_y         (y_bus),
      .m_y_valid   (y_valid),
      .m_y_wr_en   (m_y_valid),
      .m_y_wr_row  (m_y_index),
      .m_y_wr_data (m_y_data),
      .m_write_done(write_dec),
      .m_root_done (root_dec)
  );

  // credits, reservations and column completion

  reg [6:0] pending_next[0:1];
  integer pass;

  always @(*) begin
    for (pass = 0; pass < 2; pass = pass + 1) begin
      pending_next[pass] = pending_reg[pass] - {6'd0, write_dec[pass]} - {6'd0, root_dec[pass]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (unit = 0; unit < NUM_UNITS; unit = unit + 1) begin
        a_avail_reg[unit]  <= 4'd0;
        o_credit_reg[unit] <= 4'd0;
      end
      for (pass = 0; pass < 2; pass = pass + 1) begin
        cols_done_reg[pass] <= 6'd0;
        pending_reg[pass]   <= 7'd0;
      end
      col_busy_reg <= 2'b00;
    end else begin
      for (unit = 0; unit < NUM_UNITS; unit = unit + 1) begin
        a_avail_reg[unit] <= a_avail_reg[unit] +
            {3'd0, conv_valid_reg && conv_unit_reg == unit[2:0]} -
            {3'd0, round_start && start_mask[unit]};
        o_credit_reg[unit] <= o_credit_reg[unit] +
            {3'd0, (round_start && start_mask[unit]) || (bs_start && unit == 0)} -
            {3'd0, o_pop[unit]};
      end
      for (pass = 0; pass < 2; pass = pass + 1) begin
        if (s_start) begin
          cols_done_reg[pass] <= 6'd0;
          col_busy_reg[pass]  <= 1'b0;
        end else if (round_start && seq_round_reg == 3'd0 && seq_pass_reg == pass[0]) begin
          pending_reg[pass]  <= {1'b0, seq_last_row} + 7'd1 - {1'b0, seq_col_reg};
          col_busy_reg[pass] <= 1'b1;
        end else begin
          pending_reg[pass] <= pending_next[pass];
          if (col_busy_reg[pass] && pending_next[pass] == 7'd0) begin
            col_busy_reg[pass]  <= 1'b0;
            cols_done_reg[pass] <= cols_done_reg[pass] + 6'd1;
          end
        end
      end
    end
  end

  assign m_done = done_reg;
  assign m_rank_fail = rank_fail;
  assign m_rd_en = rd_en_reg;
  assign m_rd_entry = rd_entry_reg;


endmodule
