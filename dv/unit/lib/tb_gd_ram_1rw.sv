// TILE_KIND >= 0 tests one macro through gd_ram_1rw_tile instead of the wrapper
module ram_1rw_case #(
    parameter int WIDTH     = 32,
    parameter int DEPTH     = 1024,
    parameter int ADDR_W    = 10,
    parameter int TILE_KIND = -1,
    parameter int CYCLES    = 3000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  logic [ WIDTH-1:0] model        [DEPTH];
  bit                written      [DEPTH];
  logic [ WIDTH-1:0] expected;
  bit                expect_known;
  bit                read_done;
  int                checks;
  logic [      31:0] draw;

  generate
    if (TILE_KIND < 0) begin : g_wrapper
      gd_ram_1rw #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_dut (
          .clk    (clk),
          .s_en   (en),
          .s_we   (we),
          .s_addr (addr),
          .s_wdata(wdata),
          .m_rdata(rdata)
      );
    end else begin : g_tile
      gd_ram_1rw_tile #(
          .KIND  (TILE_KIND),
          .WIDTH (WIDTH),
          .ADDR_W(ADDR_W)
      ) u_dut (
          .clk    (clk),
          .s_en   (en),
          .s_we   (we),
          .s_addr (addr),
          .s_wdata(wdata),
          .m_rdata(rdata)
      );
    end
  endgenerate

  function automatic logic [WIDTH-1:0] random_word();
    logic [1023:0] word;
    for (int i = 0; i < 32; i++) begin
      word[i*32+:32] = $urandom;
    end
    return word[WIDTH-1:0];
  endfunction

  task automatic check_read();
    if (read_done && expect_known && rdata !== expected) begin
      $error("%m: read data %h, expected %h", rdata, expected);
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
    en           = 1'b0;
    we           = 1'b0;
    addr         = '0;
    wdata        = '0;
    read_done    = 1'b0;
    expect_known = 1'b0;
    foreach (written[i]) written[i] = 1'b0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      check_read();

      // control fields from one draw, because successive draws can correlate
      draw  = $urandom;
      en    = draw[31:30] != 2'b00;
      we    = draw[29];
      // half of the traffic stays in a small window so that reads find written words
      addr  = draw[28] ? ADDR_W'(draw[2:0]) : ADDR_W'(draw[27:3] % DEPTH);
      wdata = random_word();

      // the output after a write is not defined, and it holds after a read
      if (en && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
        read_done     = 1'b0;
      end else if (en) begin
        expected     = model[addr];
        expect_known = written[addr];
        read_done    = 1'b1;
      end
    end

    @(negedge clk);
    check_read();
    en = 1'b0;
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

module tb_gd_ram_1rw;

  localparam int CASES = 18;

  // macro kinds and sizes in um from the LEF files, in the order of gd_ram_1rw_tile
  localparam int KINDS = 9;
  localparam int KIND_DEPTH[KINDS] = '{64, 64, 64, 64, 128, 256, 256, 256, 2048};
  localparam int KIND_WIDTH[KINDS] = '{21, 25, 28, 256, 64, 32, 34, 256, 39};
  localparam real KIND_X[KINDS] = '{5.51, 13.11, 14.63, 33.25, 16.72, 8.36, 8.93, 33.25, 20.33};
  localparam real KIND_Y[KINDS] = '{11.2, 6.0, 6.0, 46.8, 21.6, 42.0, 42.0, 84.0, 166.6};

  logic             clk = 1'b0;
  logic [CASES-1:0] done;
  int               errors     [CASES];

  always #5 clk = ~clk;

  // expected macro kind: least area with 5 um added on every side, then fewest macros
  function automatic int expected_kind(int width, int depth);
    int  best;
    real best_area;
    int  best_count;
    best = -1;
    best_area = 0.0;
    best_count = 0;
    for (int kind = 0; kind < KINDS; kind++) begin
      int  count;
      real area;
      count = ((depth + KIND_DEPTH[kind] - 1) / KIND_DEPTH[kind]) *
          ((width + KIND_WIDTH[kind] - 1) / KIND_WIDTH[kind]);
      area = count * (KIND_X[kind] + 10.0) * (KIND_Y[kind] + 10.0);
      if (best < 0 || area < best_area - 0.5 * count ||
          (area < best_area + 0.5 * count && count < best_count)) begin
        best = kind;
        best_area = area;
        best_count = count;
      end
    end
    return best;
  endfunction

  // wrapper cases
  ram_1rw_case #(
      .WIDTH (16),
      .DEPTH (64),
      .ADDR_W(6)
  ) u_flop (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  ram_1rw_case #(
      .WIDTH (160),
      .DEPTH (4096),
      .ADDR_W(12)
  ) u_capture (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  ram_1rw_case #(
      .WIDTH (64),
      .DEPTH (7680),
      .ADDR_W(13)
  ) u_coefficient (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  ram_1rw_case #(
      .WIDTH (84),
      .DEPTH (64),
      .ADDR_W(6)
  ) u_narrow (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  ram_1rw_case #(
      .WIDTH (34),
      .DEPTH (1000),
      .ADDR_W(10)
  ) u_odd (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  ram_1rw_case #(
      .WIDTH (512),
      .DEPTH (64),
      .ADDR_W(6)
  ) u_wide (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5])
  );

  ram_1rw_case #(
      .WIDTH (100),
      .DEPTH (100),
      .ADDR_W(7)
  ) u_partial (
      .clk   (clk),
      .done  (done[6]),
      .errors(errors[6])
  );

  ram_1rw_case #(
      .WIDTH (256),
      .DEPTH (256),
      .ADDR_W(8)
  ) u_square (
      .clk   (clk),
      .done  (done[7]),
      .errors(errors[7])
  );

  ram_1rw_case #(
      .WIDTH (75),
      .DEPTH (64),
      .ADDR_W(6)
  ) u_short (
      .clk   (clk),
      .done  (done[8]),
      .errors(errors[8])
  );

  // every macro model on its own
  genvar kind;
  for (kind = 0; kind < KINDS; kind++) begin : g_kind
    ram_1rw_case #(
        .WIDTH    (KIND_WIDTH[kind]),
        .DEPTH    (KIND_DEPTH[kind]),
        .ADDR_W   ($clog2(KIND_DEPTH[kind])),
        .TILE_KIND(kind),
        .CYCLES   (1000)
    ) u_tile (
        .clk   (clk),
        .done  (done[9+kind]),
        .errors(errors[9+kind])
    );
  end

  // macro selection as seen from the hierarchy
  task automatic check_kind(string name, int width, int depth, int kind, int rows, int columns);
    int expected;
    expected = expected_kind(width, depth);
    if (kind != expected) begin
      $error("%s: %0dx%0d maps to kind %0d, expected %0d", name, depth, width, kind, expected);
    end
    if (rows != (depth + KIND_DEPTH[kind] - 1) / KIND_DEPTH[kind] ||
        columns != (width + KIND_WIDTH[kind] - 1) / KIND_WIDTH[kind]) begin
      $error("%s: %0d x %0d tiles do not cover %0dx%0d", name, rows, columns, depth, width);
    end
  endtask

  initial begin
    #1;
    check_kind("capture", 160, 4096, u_capture.g_wrapper.u_dut.KIND, u_capture.g_wrapper.u_dut.ROWS,
               u_capture.g_wrapper.u_dut.COLUMNS);
    check_kind("coefficient", 64, 7680, u_coefficient.g_wrapper.u_dut.KIND,
               u_coefficient.g_wrapper.u_dut.ROWS, u_coefficient.g_wrapper.u_dut.COLUMNS);
    check_kind("narrow", 84, 64, u_narrow.g_wrapper.u_dut.KIND, u_narrow.g_wrapper.u_dut.ROWS,
               u_narrow.g_wrapper.u_dut.COLUMNS);
    check_kind("odd", 34, 1000, u_odd.g_wrapper.u_dut.KIND, u_odd.g_wrapper.u_dut.ROWS,
               u_odd.g_wrapper.u_dut.COLUMNS);
    check_kind("wide", 512, 64, u_wide.g_wrapper.u_dut.KIND, u_wide.g_wrapper.u_dut.ROWS,
               u_wide.g_wrapper.u_dut.COLUMNS);
    check_kind("partial", 100, 100, u_partial.g_wrapper.u_dut.KIND, u_partial.g_wrapper.u_dut.ROWS,
               u_partial.g_wrapper.u_dut.COLUMNS);
    check_kind("square", 256, 256, u_square.g_wrapper.u_dut.KIND, u_square.g_wrapper.u_dut.ROWS,
               u_square.g_wrapper.u_dut.COLUMNS);
    check_kind("short", 75, 64, u_short.g_wrapper.u_dut.KIND, u_short.g_wrapper.u_dut.ROWS,
               u_short.g_wrapper.u_dut.COLUMNS);
    // the two main users
    if (u_capture.g_wrapper.u_dut.KIND != 8 || u_capture.g_wrapper.u_dut.ROWS *
        u_capture.g_wrapper.u_dut.COLUMNS != 10) begin
      $error("capture memory is not ten 2048x39 macros");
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
