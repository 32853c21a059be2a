module gd_solve_post #(
    parameter NUM_COLS = 41,
    parameter FX_W     = 34
) (
    input wire clk,
    input wire rst_n,
    input wire s_start,

    // rank test
    input  wire [(NUM_COLS-1)*FX_W-1:0] s_threshold,
    input  wire [         NUM_COLS-2:0] s_keep,
    output wire                         m_rank_fail,

    // heads of the result queues of the eight units
    input  wire [              7:0] s_head_valid,
    input  wire [8*(14+2*FX_W)-1:0] s_head_data,
    output reg  [              7:0] m_head_pop,

    // factor entries into the banks
    output wire              m_wr_en,
    output wire [       2:0] m_wr_bank,
    output wire [       7:0] m_wr_addr,
    output wire [2*FX_W-1:0] m_wr_data,

    // right-hand side, solution and completions
    output wire [(NUM_COLS-1)*2*FX_W-1:0] m_z,
    output wire [(NUM_COLS-1)*2*FX_W-1:0] m_y,
    output wire [                   63:0] m_y_valid,
    output wire                           m_y_wr_en,
    output wire [                    5:0] m_y_wr_row,
    output wire [             2*FX_W-1:0] m_y_wr_data,
    output reg  [                    1:0] m_write_done,
    output reg  [                    1:0] m_root_done
);

  localparam NUM_UNITS = 8;
  localparam NUM_FACT = NUM_COLS - 1;
  localparam CPX_W = 2 * FX_W;
  localparam TAG_W = 14;
  localparam OUT_W = TAG_W + CPX_W;
  localparam BANK_ADDR_W = 8;
  localparam [FX_W-1:0] FX_MAX = {1'b0, {(FX_W - 1) {1'b1}}};
  localparam [FX_W-1:0] FX_MIN = {1'b1, {(FX_W - 1) {1'b0}}};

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

  // index space padded to 64 columns
  wire    [        64*FX_W-1:0] threshold_pad = {{((65 - NUM_COLS) * FX_W) {1'b0}}, s_threshold};
  wire    [               63:0] keep_pad = {{(65 - NUM_COLS) {1'b0}}, s_keep};

  integer                       unit;
  integer                       stage;
  wire    [      NUM_UNITS-1:0] o_valid = s_head_valid;
  wire    [NUM_UNITS*OUT_W-1:0] o_data = s_head_data;
  reg     [      NUM_UNITS-1:0] o_pop;

  always @(*) m_head_pop = o_pop;


  reg [         31:0] r_mant_reg [0:1] [0:63];
  reg [          7:0] r_exp_reg  [0:1] [0:63];
  reg [         63:0] r_valid_reg[0:1];

  reg [NUM_UNITS-1:0] head_ready;
  reg                 sel_valid;
  reg [          2:0] sel_unit;

  always @(*) begin
    for (unit = 0; unit < NUM_UNITS; unit = unit + 1) begin
      head_ready[unit] = o_valid[unit] && (o_data[unit*OUT_W+13] ||
          (o_data[unit*OUT_W+6+:6] == o_data[unit*OUT_W+:6]) ||
          r_valid_reg[o_data[unit*OUT_W+12]][o_data[unit*OUT_W+:6]]);
    end
    sel_valid = 1'b0;
    sel_unit  = 3'd0;
    for (unit = NUM_UNITS - 1; unit >= 0; unit = unit - 1) begin
      if (head_ready[unit]) begin
        sel_valid = 1'b1;
        sel_unit  = unit[2:0];
      end
    end
    o_pop = {NUM_UNITS{1'b0}};
    if (sel_valid) o_pop[sel_unit] = 1'b1;
  end

  wire [OUT_W-1:0] sel_data = o_data[sel_unit*OUT_W+:OUT_W];

  reg              p0_valid_reg;
  reg              p0_bsub_reg;
  reg              p0_pass_reg;
  reg  [      5:0] p0_row_reg;
  reg  [      5:0] p0_col_reg;
  reg  [CPX_W-1:0] p0_value_reg;
  reg  [     31:0] p0_r_mant_reg;

  // the scale is read one stage early, because a read after the row select misses the
  // clock; an entry is taken only once its scale is written, and back substitution
  // starts after the last root
  wire [      5:0] sel_r_index = sel_data[13] ? sel_data[11:6] : sel_data[5:0];

  always @(posedge clk) begin
    if (!rst_n) p0_valid_reg <= 1'b0;
    else p0_valid_reg <= sel_valid;
    p0_bsub_reg   <= sel_data[13];
    p0_pass_reg   <= sel_data[12];
    p0_row_reg    <= sel_data[11:6];
    p0_col_reg    <= sel_data[5:0];
    p0_value_reg  <= sel_data[OUT_W-1:TAG_W];
    p0_r_mant_reg <= r_mant_reg[sel_data[12]][sel_r_index];
  end

  wire p0_pivot = !p0_bsub_reg && (p0_row_reg == p0_col_reg);
  wire signed [FX_W-1:0] p0_real = p0_value_reg[FX_W-1:0];
  wire signed [FX_W-1:0] p0_imag = p0_value_reg[CPX_W-1:FX_W];
  wire [FX_W-1:0] p0_threshold = threshold_pad[p0_col_reg*FX_W+:FX_W];
  wire p0_below = (p0_real <= 0) || (!p0_pass_reg && keep_pad[p0_col_reg] && $signed(
      {1'b0, p0_real}
  ) < $signed(
      {1'b0, p0_threshold}
  ));

  reg rank_fail_reg;

  always @(posedge clk) begin
    if (!rst_n) rank_fail_reg <= 1'b0;
    else if (s_start) rank_fail_reg <= 1'b0;
    else if (p0_valid_reg && p0_pivot && p0_below) rank_fail_reg <= 1'b1;
  end

  // reciprocal square root of the pivots
  wire        rs_valid;
  wire [31:0] rs_mant;
  wire [ 7:0] rs_exp;
  wire [ 6:0] rs_tag;

  gd_solve_rsqrt #(
      .FX_W (FX_W),
      .TAG_W(7)
  ) u_rsqrt (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(p0_valid_reg && p0_pivot),
      .s_value(p0_below ? {{(FX_W - 1) {1'b0}}, 1'b1} : p0_real),
      .s_tag  ({p0_pass_reg, p0_col_reg}),
      .m_valid(rs_valid),
      .m_mant (rs_mant),
      .m_exp  (rs_exp),
      .m_tag  (rs_tag)
  );

  // scale by 1/sqrt(pivot), conjugated for the back substitution
  wire [5:0] p0_r_index = p0_bsub_reg ? p0_row_reg : p0_col_reg;
  wire [FX_W-1:0] p0_mul_imag = p0_bsub_reg ? -p0_imag : p0_imag;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FX_W+32:0] scaled_i;
  wire [FX_W+32:0] scaled_q;
  /* verilator lint_on UNUSEDSIGNAL */

  gd_solve_mul #(
      .A_W(FX_W),
      .B_W(33)
  ) u_scale_i (
      .clk      (clk),
      .s_a      (p0_real),
      .s_b      ({1'b0, p0_r_mant_reg}),
      .m_product(scaled_i)
  );

  gd_solve_mul #(
      .A_W(FX_W),
      .B_W(33)
  ) u_scale_q (
      .clk      (clk),
      .s_a      (p0_mul_imag),
      .s_b      ({1'b0, p0_r_mant_reg}),
      .m_product(scaled_q)
  );

  localparam MUL_DELAY = 3;
  reg [MUL_DELAY-1:0] pm_valid_reg;
  reg                 pm_bsub_reg  [0:MUL_DELAY-1];
  reg                 pm_pass_reg  [0:MUL_DELAY-1];
  reg [          5:0] pm_row_reg   [0:MUL_DELAY-1];
  reg [          5:0] pm_col_reg   [0:MUL_DELAY-1];
  reg [          7:0] pm_exp_reg   [0:MUL_DELAY-1];

  always @(posedge clk) begin
    if (!rst_n) pm_valid_reg <= {MUL_DELAY{1'b0}};
    else pm_valid_reg <= {pm_valid_reg[MUL_DELAY-2:0], p0_valid_reg && !p0_pivot};
    pm_bsub_reg[0] <= p0_bsub_reg;
    pm_pass_reg[0] <= p0_pass_reg;
    pm_row_reg[0]  <= p0_row_reg;
    pm_col_reg[0]  <= p0_col_reg;
    pm_exp_reg[0]  <= r_exp_reg[p0_pass_reg][p0_r_index];
    for (stage = 1; stage < MUL_DELAY; stage = stage + 1) begin
      pm_bsub_reg[stage] <= pm_bsub_reg[stage-1];
      pm_pass_reg[stage] <= pm_pass_reg[stage-1];
      pm_row_reg[stage]  <= pm_row_reg[stage-1];
      pm_col_reg[stage]  <= pm_col_reg[stage-1];
      pm_exp_reg[stage]  <= pm_exp_reg[stage-1];
    end
  end

  wire [7:0] pm_shift = 8'd31 - pm_exp_reg[MUL_DELAY-1];
  wire signed [FX_W+32:0] shifted_i = $signed(scaled_i) >>> pm_shift;
  wire signed [FX_W+32:0] shifted_q = $signed(scaled_q) >>> pm_shift;
  wire pm_done = pm_valid_reg[MUL_DELAY-1];
  wire pm_bsub = pm_bsub_reg[MUL_DELAY-1];
  wire pm_pass = pm_pass_reg[MUL_DELAY-1];
  wire [5:0] pm_row = pm_row_reg[MUL_DELAY-1];
  wire [5:0] pm_col = pm_col_reg[MUL_DELAY-1];

  function [FX_W-1:0] sat_scaled;
    input signed [FX_W+32:0] value;
    begin
      if (value > $signed({{33{1'b0}}, FX_MAX})) sat_scaled = FX_MAX;
      else if (value < $signed({{33{1'b1}}, FX_MIN})) sat_scaled = FX_MIN;
      else sat_scaled = value[FX_W-1:0];
    end
  endfunction

  wire [      CPX_W-1:0] pm_value = {sat_scaled(shifted_q), sat_scaled(shifted_i)};

  // writes of factor entries, the right-hand side and the solution
  reg                    wr_en_reg;
  reg  [            2:0] wr_bank_reg;
  reg  [BANK_ADDR_W-1:0] wr_addr_reg;
  reg  [      CPX_W-1:0] wr_data_reg;
  reg  [      CPX_W-1:0] y_reg                                                     [0:NUM_FACT-1];
  reg  [      CPX_W-1:0] z_reg                                                     [0:NUM_FACT-1];
  reg  [           63:0] y_valid_reg;

  reg                    y_wr_en_reg;
  reg  [            5:0] y_wr_row_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_en_reg   <= 1'b0;
      y_wr_en_reg <= 1'b0;
    end else begin
      wr_en_reg   <= pm_done && !pm_bsub;
      y_wr_en_reg <= pm_done && pm_bsub;
    end
    y_wr_row_reg <= pm_row;
    wr_bank_reg  <= pm_row[2:0];
    wr_addr_reg  <= {pm_pass, row_base(pm_row) + {1'b0, pm_col}};
    wr_data_reg  <= pm_value;
    if (pm_done && !pm_bsub && pm_pass && pm_row == NUM_FACT) z_reg[pm_col] <= pm_value;
    if (pm_done && pm_bsub) y_reg[pm_row] <= pm_value;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      y_valid_reg <= 64'd0;
      r_valid_reg[0] <= 64'd0;
      r_valid_reg[1] <= 64'd0;
    end else if (s_start) begin
      y_valid_reg <= 64'd0;
      r_valid_reg[0] <= 64'd0;
      r_valid_reg[1] <= 64'd0;
    end else begin
      if (pm_done && pm_bsub) y_valid_reg[pm_row] <= 1'b1;
      if (rs_valid) r_valid_reg[rs_tag[6]][rs_tag[5:0]] <= 1'b1;
    end
    if (rs_valid) begin
      r_mant_reg[rs_tag[6]][rs_tag[5:0]] <= rs_mant;
      r_exp_reg[rs_tag[6]][rs_tag[5:0]]  <= rs_exp;
    end
  end

  always @(*) begin
    m_write_done[0] = pm_done && !pm_bsub && !pm_pass;
    m_write_done[1] = pm_done && !pm_bsub && pm_pass;
    m_root_done[0]  = rs_valid && !rs_tag[6];
    m_root_done[1]  = rs_valid && rs_tag[6];
  end

  assign m_rank_fail = rank_fail_reg;
  assign m_wr_en = wr_en_reg;
  assign m_wr_bank = wr_bank_reg;
  assign m_wr_addr = wr_addr_reg;
  assign m_wr_data = wr_data_reg;
  assign m_y_valid = y_valid_reg;
  assign m_y_wr_en = y_wr_en_reg;
  assign m_y_wr_row = y_wr_row_reg;
  assign m_y_wr_data = wr_data_reg;

  genvar out;
  generate
    for (out = 0; out < NUM_FACT; out = out + 1) begin : g_out
      assign m_y[out*CPX_W+:CPX_W] = y_reg[out];
      assign m_z[out*CPX_W+:CPX_W] = z_reg[out];
    end
  endgenerate

endmodule
