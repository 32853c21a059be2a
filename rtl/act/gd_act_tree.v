module gd_act_tree #(
    parameter NUM_IN = 33,
    parameter WIDTH  = 39
) (
    input  wire [NUM_IN*WIDTH-1:0] s_operands,
    output wire [       WIDTH-1:0] m_sum,
    output wire [       WIDTH-1:0] m_carry
);

  // rows left after a number of 3:2 levels
  function integer level_rows;
    input integer level;
    integer rows;
    integer step;
    begin
      rows = NUM_IN;
      for (step = 0; step < level; step = step + 1) begin
        rows = rows - rows / 3;
      end
      level_rows = rows;
    end
  endfunction

  // first row of a level in the flat row bus
  function integer level_base;
    input integer level;
    integer base;
    integer step;
    begin
      base = 0;
      for (step = 0; step < level; step = step + 1) begin
        base = base + level_rows(step);
      end
      level_base = base;
    end
  endfunction

  function integer num_levels;
    input integer rows_in;
    integer rows;
    integer count;
    begin
      rows  = rows_in;
      count = 0;
      while (rows > 2) begin
        rows  = rows - rows / 3;
        count = count + 1;
      end
      num_levels = count;
    end
  endfunction

  localparam LEVELS = num_levels(NUM_IN);
  localparam LAST_BASE = level_base(LEVELS);
  localparam LAST_ROWS = level_rows(LEVELS);
  localparam TOTAL_ROWS = LAST_BASE + LAST_ROWS;

  wire [TOTAL_ROWS*WIDTH-1:0] rows;

  assign rows[NUM_IN*WIDTH-1:0] = s_operands;

  genvar level;
  genvar group;
  genvar pass;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam IN_ROWS = level_rows(level);
      localparam IN_BASE = level_base(level);
      localparam OUT_BASE = level_base(level + 1);
      localparam GROUPS = IN_ROWS / 3;
      localparam PASSED = IN_ROWS - 3 * GROUPS;

      // full adders
      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        wire [WIDTH-1:0] a;
        wire [WIDTH-1:0] b;
        wire [WIDTH-1:0] c;
        wire [WIDTH-2:0] majority;

        assign a = rows[(IN_BASE+3*group)*WIDTH+:WIDTH];
        assign b = rows[(IN_BASE+3*group+1)*WIDTH+:WIDTH];
        assign c = rows[(IN_BASE+3*group+2)*WIDTH+:WIDTH];
        assign majority = (a[WIDTH-2:0] & b[WIDTH-2:0]) | (a[WIDTH-2:0] & c[WIDTH-2:0]) |
            (b[WIDTH-2:0] & c[WIDTH-2:0]);

        assign rows[(OUT_BASE+2*group)*WIDTH+:WIDTH] = a ^ b ^ c;
        assign rows[(OUT_BASE+2*group+1)*WIDTH+:WIDTH] = {majority, 1'b0};
      end

      // rows left over from the groups of three
      for (pass = 0; pass < PASSED; pass = pass + 1) begin : g_pass
        assign rows[(OUT_BASE+2*GROUPS+pass)*WIDTH+:WIDTH] =
            rows[(IN_BASE+3*GROUPS+pass)*WIDTH+:WIDTH];
      end
    end

    if (LAST_ROWS == 1) begin : g_single
      assign m_sum   = rows[LAST_BASE*WIDTH+:WIDTH];
      assign m_carry = {WIDTH{1'b0}};
    end else begin : g_pair
      assign m_sum   = rows[LAST_BASE*WIDTH+:WIDTH];
      assign m_carry = rows[(LAST_BASE+1)*WIDTH+:WIDTH];
    end
  endgenerate

endmodule
