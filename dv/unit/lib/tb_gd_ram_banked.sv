module ram_banked_case #(
    parameter int WIDTH       = 64,
    parameter int BANKS       = 3,
    parameter int BANK_W      = 2,
    parameter int WORD_ADDR_W = 6,
    parameter int CYCLES      = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int WORDS = 1 << WORD_ADDR_W;

  logic                   wr_en;
  logic [     BANK_W-1:0] wr_bank;
  logic [WORD_ADDR_W-1:0] wr_addr;
  logic [      WIDTH-1:0] wr_data;
  logic                   rd_en;
  logic [     BANK_W-1:0] rd_bank;
  logic [WORD_ADDR_W-1:0] rd_addr;
  logic [      WIDTH-1:0] rd_data;

  logic [      WIDTH-1:0] model       [BANKS][WORDS];
  logic [      WIDTH-1:0] expected;
  bit                     read_done;
  bit                     holding;
  int                     checks;
  int                     hold_checks;
  int                     meets;
  logic [           31:0] draw;

  gd_ram_banked #(
      .WIDTH      (WIDTH),
      .BANKS      (BANKS),
      .BANK_W     (BANK_W),
      .WORD_ADDR_W(WORD_ADDR_W)
  ) u_dut (
      .clk      (clk),
      .s_wr_en  (wr_en),
      .s_wr_bank(wr_bank),
      .s_wr_addr(wr_addr),
      .s_wr_data(wr_data),
      .s_rd_en  (rd_en),
      .s_rd_bank(rd_bank),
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
    if (read_done && rd_data !== expected) begin
      $error("%m: read data %h, expected %h", rd_data, expected);
      errors++;
    end
    if (read_done) begin
      checks++;
      if (holding) hold_checks++;
    end
  endtask

  initial begin
    done        = 1'b0;
    errors      = 0;
    checks      = 0;
    hold_checks = 0;
    meets       = 0;
    wr_en       = 1'b0;
    rd_en       = 1'b0;
    wr_bank     = '0;
    wr_addr     = '0;
    rd_bank     = '0;
    rd_addr     = '0;
    wr_data     = '0;
    read_done   = 1'b0;
    holding     = 1'b0;

    // fill every word of every bank once, so that every read is known
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int addr = 0; addr < WORDS; addr++) begin
        @(negedge clk);
        wr_en = 1'b1;
        wr_bank = BANK_W'(bank);
        wr_addr = WORD_ADDR_W'(addr);
        wr_data = random_word();
        model[bank][addr] = wr_data;
      end
    end

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      check_read();

      // control fields from one draw, because successive draws can correlate
      draw    = $urandom;
      wr_en   = draw[31];
      wr_bank = BANK_W'(draw[7:0] % BANKS);
      wr_addr = WORD_ADDR_W'(draw[15:8]);
      wr_data = random_word();
      rd_en   = draw[30:29] != 2'b00;
      // a quarter of the reads meet the write, in bank and word
      if (draw[28:27] == 2'b00) begin
        rd_bank = wr_bank;
        rd_addr = wr_addr;
      end else begin
        rd_bank = BANK_W'(draw[26:19] % BANKS);
        rd_addr = WORD_ADDR_W'(draw[18:16] * 9 + cycle);
      end

      // the read sees the word as it was before this cycle's write, and its data holds
      // while no read is issued, also over writes to its bank
      holding = !rd_en;
      if (rd_en) begin
        expected  = model[rd_bank][rd_addr];
        read_done = 1'b1;
        if (wr_en && wr_bank == rd_bank && wr_addr == rd_addr) meets++;
      end
      if (wr_en) begin
        model[wr_bank][wr_addr] = wr_data;
      end
    end

    @(negedge clk);
    check_read();
    wr_en = 1'b0;
    rd_en = 1'b0;

    // every word once more, bank by bank
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int addr = 0; addr < WORDS; addr++) begin
        @(negedge clk);
        holding = 1'b0;
        check_read();
        rd_en     = 1'b1;
        rd_bank   = BANK_W'(bank);
        rd_addr   = WORD_ADDR_W'(addr);
        expected  = model[bank][addr];
        read_done = 1'b1;
      end
    end
    @(negedge clk);
    check_read();
    rd_en = 1'b0;

    if (checks < CYCLES / 2 || hold_checks < CYCLES / 10 || meets < CYCLES / 40) begin
      $error("%m: only %0d reads, %0d held outputs and %0d reads of a word being written checked",
             checks, hold_checks, meets);
      errors++;
    end
    done = 1'b1;
  end

endmodule

module tb_gd_ram_banked;

  localparam int CASES = 3;

  logic             clk = 1'b0;
  logic [CASES-1:0] done;
  int               errors     [CASES];

  always #5 clk = ~clk;

  // the LUT bank of one branch: three banks of 64 words of 64 bits
  ram_banked_case #(
      .WIDTH      (64),
      .BANKS      (3),
      .BANK_W     (2),
      .WORD_ADDR_W(6)
  ) u_lut (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  // four banks, two 64x64 macros each, the second one part unused
  ram_banked_case #(
      .WIDTH      (100),
      .BANKS      (4),
      .BANK_W     (2),
      .WORD_ADDR_W(6)
  ) u_wide (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  // two small banks in 32x46 macros
  ram_banked_case #(
      .WIDTH      (40),
      .BANKS      (2),
      .BANK_W     (1),
      .WORD_ADDR_W(5)
  ) u_pair (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  // macro kinds as seen from the hierarchy
  initial begin
    #1;
    if (u_lut.u_dut.KIND != u_lut.u_dut.KIND_64X64 || u_wide.u_dut.KIND != u_wide.u_dut.KIND_64X64 ||
        u_pair.u_dut.KIND != u_pair.u_dut.KIND_32X46) begin
      $error("the banks are not in 64x64, 64x64 and 32x46 macros");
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
