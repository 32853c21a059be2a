module gd_solve_lanes #(
    parameter NUM_LANES  = 128,
    parameter NUM_CHAINS = 8,
    parameter NUM_COLS   = 41,
    parameter MANT_W     = 24,
    parameter ACC_W      = 61
) (
    input wire clk,
    input wire rst_n,

    // column values and lane timing from the basis
    input wire [NUM_COLS*2*MANT_W-1:0] s_col,
    input wire [                  2:0] s_step,
    input wire                         s_valid,
    input wire                         s_clear,

    // drain into the factorization store
    input  wire                          s_drain_start,
    output wire                          m_drain_busy,
    output wire                          m_wr_en,
    output wire [                   6:0] m_wr_addr,
    output wire [NUM_CHAINS*2*ACC_W-1:0] m_wr_data
);

  localparam CHAIN_LEN = NUM_LANES / NUM_CHAINS;
  localparam NUM_STEPS = 7;
  localparam NUM_ENTRIES = NUM_COLS * (NUM_COLS + 1) / 2;
  localparam DRAIN_LEN = CHAIN_LEN * NUM_STEPS;
  localparam CLEAR_DELAY = 2;
  localparam COL_W = 2 * MANT_W;
  localparam TAIL_W = 2 * ACC_W;
  localparam DRAIN_LAST = DRAIN_LEN - 1;

  // packed lower triangle, row-major
  function integer entry_row;
    input integer entry;
    integer row;
    begin
      entry_row = 0;
      for (row = 0; row <= NUM_COLS; row = row + 1) begin
        if (row * (row + 1) / 2 <= entry) entry_row = row;
      end
    end
  endfunction

  function integer entry_col;
    input integer entry;
    begin
      entry_col = entry - entry_row(entry) * (entry_row(entry) + 1) / 2;
    end
  endfunction

  // column read by some lane of a chain, as a row or a column of one of its entries
  function integer chain_reads;
    input integer chain;
    input integer column;
    integer lane;
    integer slot;
    integer entry;
    integer row;
    begin
      chain_reads = 0;
      for (lane = chain * CHAIN_LEN; lane < (chain + 1) * CHAIN_LEN; lane = lane + 1) begin
        for (slot = 0; slot < NUM_STEPS; slot = slot + 1) begin
          entry = slot * NUM_LANES + lane;
          row   = entry_row(entry);
          if (entry < NUM_ENTRIES && (row == column || entry - row * (row + 1) / 2 == column)) begin
            chain_reads = 1;
          end
        end
      end
    end
  endfunction

  // last stage of the reset tree for the shared registers, each lane chain has its own
  wire reset_n;

  gd_reset_stage u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .m_rst_n(reset_n)
  );

  // clear delay shared by all chains, its last stage in the chains and the lanes
  reg [CLEAR_DELAY-1:0] clear_delay_reg;

  always @(posedge clk) begin
    if (!reset_n) clear_delay_reg <= {CLEAR_DELAY{1'b0}};
    else clear_delay_reg <= {clear_delay_reg[CLEAR_DELAY-2:0], s_clear};
  end

  // drain counter, one cycle behind the start to match the broadcast stage
  reg drain_start_reg;
  reg drain_reg;
  reg [6:0] drain_count_reg;
  wire drain = drain_start_reg || drain_reg;
  wire       drain_next = s_drain_start || drain_start_reg ||
      (drain_reg && {25'd0, drain_count_reg} != DRAIN_LAST);

  always @(posedge clk) begin
    if (!reset_n) begin
      drain_start_reg <= 1'b0;
      drain_reg <= 1'b0;
      drain_count_reg <= 7'd0;
    end else begin
      drain_start_reg <= s_drain_start;
      if (drain_start_reg) begin
        drain_reg <= 1'b1;
        drain_count_reg <= 7'd1;
      end else if (drain_reg) begin
        if ({25'd0, drain_count_reg} == DRAIN_LAST) drain_reg <= 1'b0;
        drain_count_reg <= drain_count_reg + 7'd1;
      end
    end
  end

  wire [NUM_LANES*TAIL_W-1:0] tails;

  genvar chain;
  genvar lane;
  genvar column;
  generate
    for (chain = 0; chain < NUM_CHAINS; chain = chain + 1) begin : g_chain

      // broadcast copies, one per chain, so that no register drives the lanes of two chains;
      // columns no lane of the chain reads are left out, because a kept register stays
      (* keep *) reg [NUM_STEPS-1:0] select_reg;
      (* keep *) reg clear_reg;
      (* keep *) reg drain_copy_reg;
      wire [NUM_COLS*COL_W-1:0] col;
      integer slot;
      wire chain_reset_n;

      gd_reset_stage u_reset (
          .clk    (clk),
          .rst_n  (rst_n),
          .m_rst_n(chain_reset_n)
      );

      always @(posedge clk) begin
        if (!chain_reset_n) begin
          select_reg <= {NUM_STEPS{1'b0}};
          clear_reg <= 1'b0;
          drain_copy_reg <= 1'b0;
        end else begin
          for (slot = 0; slot < NUM_STEPS; slot = slot + 1) begin
            select_reg[slot] <= s_valid && ({29'd0, s_step} == slot);
          end
          clear_reg <= clear_delay_reg[CLEAR_DELAY-1];
          drain_copy_reg <= drain_next;
        end
      end

      for (column = 0; column < NUM_COLS; column = column + 1) begin : g_col
        if (chain_reads(chain, column) != 0) begin : g_read
          (* keep *) reg [COL_W-1:0] col_reg;

          always @(posedge clk) begin
            col_reg <= s_col[column*COL_W+:COL_W];
          end

          assign col[column*COL_W+:COL_W] = col_reg;
        end else begin : g_unread
          assign col[column*COL_W+:COL_W] = {COL_W{1'b0}};
        end
      end

      for (lane = chain * CHAIN_LEN; lane < (chain + 1) * CHAIN_LEN; lane = lane + 1) begin : g_lane
        wire    [TAIL_W-1:0] chain_in;
        reg     [ COL_W-1:0] operand_a;
        reg     [ COL_W-1:0] operand_b;
        integer              step;

        if (lane == chain * CHAIN_LEN) begin : g_head
          assign chain_in = {TAIL_W{1'b0}};
        end else begin : g_link
          assign chain_in = tails[(lane-1)*TAIL_W+:TAIL_W];
        end

        // The operands of entry step * NUM_LANES + lane are chosen here and not in the lane,
        // so that every lane is the same module and one lane layout serves all of them.
        always @(*) begin
          operand_a = {COL_W{1'b0}};
          operand_b = {COL_W{1'b0}};
          for (step = 0; step < NUM_STEPS; step = step + 1) begin
            if (step * NUM_LANES + lane < NUM_ENTRIES && select_reg[step]) begin
              operand_a = col[entry_row(step*NUM_LANES+lane)*COL_W+:COL_W];
              operand_b = col[entry_col(step*NUM_LANES+lane)*COL_W+:COL_W];
            end
          end
        end

        gd_solve_lane #(
            .MANT_W(MANT_W),
            .ACC_W (ACC_W)
        ) u_lane (
            .clk        (clk),
            .s_operand_a(operand_a),
            .s_operand_b(operand_b),
            .s_clear    (clear_reg),
            .s_drain    (drain_copy_reg),
            .s_chain    (chain_in),
            .m_tail     (tails[lane*TAIL_W+:TAIL_W])
        );
      end
    end
  endgenerate

  // store write, one word per chain per cycle
  reg                             wr_en_reg;
  reg     [                  6:0] wr_addr_reg;
  reg     [NUM_CHAINS*TAIL_W-1:0] wr_data_reg;
  integer                         chain_index;

  always @(posedge clk) begin
    if (!reset_n) wr_en_reg <= 1'b0;
    else wr_en_reg <= drain;
  end

  always @(posedge clk) begin
    wr_addr_reg <= drain_start_reg ? 7'd0 : drain_count_reg;
    for (chain_index = 0; chain_index < NUM_CHAINS; chain_index = chain_index + 1) begin
      wr_data_reg[chain_index*TAIL_W+:TAIL_W] <=
          tails[((chain_index+1)*CHAIN_LEN-1)*TAIL_W+:TAIL_W];
    end
  end

  assign m_drain_busy = s_drain_start || drain || wr_en_reg;
  assign m_wr_en = wr_en_reg;
  assign m_wr_addr = wr_addr_reg;
  assign m_wr_data = wr_data_reg;

endmodule
