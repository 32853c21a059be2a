module ram_1r1w_case #(
    parameter int WIDTH       = 64,
    parameter int DEPTH       = 192,
    parameter int ADDR_W      = 8,
    parameter int BLOCK_DEPTH = 128,
    parameter int CYCLES      = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;

  logic [ WIDTH-1:0] model        [DEPTH];
  bit                written      [DEPTH];
  logic [ WIDTH-1:0] expected;
  bit                expect_known;
  bit                read_done;
  int                checks;
  logic [      31:0] draw;

  gd_ram_1r1w #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .ADDR_W     (ADDR_W),
      .BLOCK_DEPTH(BLOCK_DEPTH)
  ) u_dut (
      .clk      (clk),
      .s_wr_en  (wr_en),
      .s_wr_addr(wr_addr),
      .s_wr_data(wr_data),
      .s_rd_en  (rd_en),
      .s_rd_addr(rd_addr),
      .m_rd_data(rd_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [1023:0] word;
    for (int i = 0; i < 32; i++) begin
      word[i*32+:32] = $urandom;
    end
    return word[WIDTH-1:0];
  endfunction

  task automatic check_read();
    if (read_done && expect_known && rd_data !== expected) begin
      $error("%m: read data %h, expected %h", rd_data, expected);
      errors++;
    end
    if (read_done && expect_known) begin
      checks++;
    end
  endtask

  initial begin
    done         = 1'b0;
    errors       = 0;
    checks       = 0;
    wr_en        = 1'b0;
    rd_en        = 1'b0;
    wr_addr      = '0;
    rd_addr      = '0;
    wr_data      = '0;
    read_done    = 1'b0;
    expect_known = 1'b0;
    foreach (written[i]) written[i] = 1'b0;

    // fill every word once so that later reads are all known
    for (int addr = 0; addr < DEPTH; addr++) begin
      @(negedge clk);
      wr_en = 1'b1;
      wr_addr = ADDR_W'(addr);
      wr_data = random_word();
      model[addr] = wr_data;
      written[addr] = 1'b1;
    end

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      check_read();

      // control fields from one draw, because successive draws can correlate
      draw    = $urandom;
      wr_en   = draw[31];
      wr_addr = ADDR_W'(draw[15:0] % DEPTH);
      wr_data = random_word();
      rd_en   = draw[30:29] != 2'b00;
      // a quarter of the reads meet the write address
      rd_addr = (draw[28:27] == 2'b00) ? wr_addr : ADDR_W'(draw[26:16] % DEPTH);

      // the read sees the word as it was before this cycle's write
      if (rd_en) begin
        expected     = model[rd_addr];
        expect_known = written[rd_addr];
        read_done    = 1'b1;
      end
      if (wr_en) begin
        model[wr_addr]   = wr_data;
        written[wr_addr] = 1'b1;
      end
    end

    @(negedge clk);
    check_read();
    wr_en = 1'b0;
    rd_en = 1'b0;

    // output holds while no read is issued
    repeat (5) begin
      @(negedge clk);
      check_read();
    end
    if (checks < CYCLES / 10) begin
      $error("%m: only %0d reads checked", checks);
      errors++;
    end
    done = 1'b1;
  end

endmodule

module tb_gd_ram_1r1w;

  localparam int CASES = 9;

  logic             clk = 1'b0;
  logic [CASES-1:0] done;
  int               errors     [CASES];

  always #5 clk = ~clk;

  // flops
  ram_1r1w_case #(
      .WIDTH (32),
      .DEPTH (64),
      .ADDR_W(6)
  ) u_flop (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  // one 128x64 and one 64x64 macro
  ram_1r1w_case #(
      .WIDTH (64),
      .DEPTH (192),
      .ADDR_W(8)
  ) u_lut (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  // 128 + 32 words, 64- and 46-bit tiles
  ram_1r1w_case #(
      .WIDTH (100),
      .DEPTH (160),
      .ADDR_W(8)
  ) u_mixed (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  // shallow and wide
  ram_1r1w_case #(
      .WIDTH (512),
      .DEPTH (16),
      .ADDR_W(4)
  ) u_wide (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  // part of one 128-word block
  ram_1r1w_case #(
      .WIDTH (64),
      .DEPTH (100),
      .ADDR_W(7)
  ) u_partial (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  // three 128-word blocks and a 32-word one
  ram_1r1w_case #(
      .WIDTH (40),
      .DEPTH (416),
      .ADDR_W(9)
  ) u_deep (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5])
  );

  // 64-word blocks: three of them as in the LUT banks
  ram_1r1w_case #(
      .WIDTH      (64),
      .DEPTH      (192),
      .ADDR_W     (8),
      .BLOCK_DEPTH(64)
  ) u_block64 (
      .clk   (clk),
      .done  (done[6]),
      .errors(errors[6])
  );

  // four 64-word blocks of two tiles, as in the factor banks
  ram_1r1w_case #(
      .WIDTH      (68),
      .DEPTH      (256),
      .ADDR_W     (8),
      .BLOCK_DEPTH(64)
  ) u_factor (
      .clk   (clk),
      .done  (done[7]),
      .errors(errors[7])
  );

  // two 64-word blocks and a 32-word one
  ram_1r1w_case #(
      .WIDTH      (46),
      .DEPTH      (150),
      .ADDR_W     (8),
      .BLOCK_DEPTH(64)
  ) u_block64_rest (
      .clk   (clk),
      .done  (done[8]),
      .errors(errors[8])
  );

  // tiling as seen from the hierarchy
  initial begin
    #1;
    if (u_lut.u_dut.NUM_BLOCKS != 2 || u_lut.u_dut.LAST_KIND != u_lut.u_dut.KIND_64X64) begin
      $error("192x64 is not one 128x64 and one 64x64 macro");
    end
    if (u_mixed.u_dut.NUM_BLOCKS != 2 || u_mixed.u_dut.LAST_KIND != u_mixed.u_dut.KIND_32X46) begin
      $error("160x100 is not one 128-word and one 32-word block");
    end
    if (u_deep.u_dut.NUM_BLOCKS != 4) begin
      $error("416x40 is not four blocks");
    end
    if (u_block64.u_dut.NUM_BLOCKS != 3 || u_block64.u_dut.LAST_KIND != u_block64.u_dut.KIND_64X64
        || u_block64.u_dut.FULL_KIND != u_block64.u_dut.KIND_64X64) begin
      $error("192x64 in 64-word blocks is not three 64x64 macros");
    end
    if (u_factor.u_dut.NUM_BLOCKS != 4 || u_factor.u_dut.LAST_KIND != u_factor.u_dut.KIND_64X64)
    begin
      $error("256x68 in 64-word blocks is not four 64-word blocks");
    end
    if (u_block64_rest.u_dut.NUM_BLOCKS != 3
        || u_block64_rest.u_dut.LAST_KIND != u_block64_rest.u_dut.KIND_32X46) begin
      $error("150x46 in 64-word blocks is not two 64-word blocks and a 32-word one");
    end
  end

  initial begin
    int total;
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total != 0) begin
      $error("%0d mismatches", total);
      $display("FAIL");
    end else begin
      $display("PASS");
    end
    $finish;
  end

  initial begin
    #10_000_000;
    $error("timeout");
    $display("FAIL");
    $finish;
  end

endmodule
