`include "gd_defs.vh"

module tb_gd_align_metric;

  localparam int POWER_W = 44;
  localparam int CROSS_W = 45;
  localparam int RANDOM_CASES = 3000;
  localparam int LATENCY_MAX = 140;
  localparam real CODE_TOL = 1.0 / 4096.0 + 1.0 / 2097152.0;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  logic                        start;
  logic        [  POWER_W-1:0] sxx;
  logic        [  POWER_W-1:0] syy;
  logic signed [  CROSS_W-1:0] syx_re;
  logic signed [  CROSS_W-1:0] syx_im;
  logic                        done;
  logic        [`GD_ERR_W-1:0] code;

  gd_align_metric #(
      .POWER_W(POWER_W),
      .CROSS_W(CROSS_W)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_start (start),
      .s_sxx   (sxx),
      .s_syy   (syy),
      .s_syx_re(syx_re),
      .s_syx_im(syx_im),
      .m_done  (done),
      .m_code  (code)
  );

  int errors = 0;
  int checked = 0;
  int latency_max = 0;

  function automatic void fail(input string text);
    $error("%s", text);
    errors++;
  endfunction

  `include "gd_err_code_model.svh"

  int path_count  [path_t];
  int carry_count;

  task automatic run(input string name, input logic [POWER_W-1:0] xx, input logic [POWER_W-1:0] yy,
                     input logic signed [CROSS_W-1:0] re, input logic signed [CROSS_W-1:0] im,
                     input int want_path = -1, input bit want_carry = 1'b0);
    expect_t want;
    int cycles;
    real ratio;
    want = code_of_sums(xx, yy, re, im);
    @(posedge clk);
    start <= 1'b1;
    sxx <= xx;
    syy <= yy;
    syx_re <= re;
    syx_im <= im;
    @(posedge clk);
    start <= 1'b0;
    sxx <= 'x;
    syy <= 'x;
    syx_re <= 'x;
    syx_im <= 'x;
    cycles = 1;
    while (!done) begin
      @(posedge clk);
      cycles++;
      if (cycles > LATENCY_MAX) begin
        fail($sformatf("%s: no result after %0d cycles", name, cycles));
        return;
      end
    end
    if (cycles > latency_max) latency_max = cycles;
    checked++;
    path_count[want.path]++;
    if (want.carry) carry_count++;
    if (code !== want.code) begin
      fail($sformatf(
           "%s: code 0x%04h, model 0x%04h (sxx %0d syy %0d re %0d im %0d)",
           name,
           code,
           want.code,
           xx,
           yy,
           re,
           im
           ));
    end
    if (want_path >= 0 && want.path != path_t'(want_path)) begin
      fail($sformatf("%s: the case takes path %s", name, want.path.name()));
    end
    if (want_carry && !want.carry) fail($sformatf("%s: the case has no rounding carry", name));

    // the stated relative error bound, for every E the code covers
    if (want.path == PATH_CODE && want.e >= 2.0 ** -32 && want.e <= 4095.0 / 4096.0) begin
      ratio = value_of(want.code) / want.e - 1.0;
      if (ratio < 0.0) ratio = -ratio;
      if (ratio > CODE_TOL) begin
        fail($sformatf("%s: code 0x%04h is off E %g by %g", name, want.code, want.e, ratio));
      end
    end
    if (name != "random") begin
      $display("%s: code 0x%04h, E %g, %0d cycles", name, code, want.e, cycles);
    end
  endtask

  // consistent random sums around a chosen E
  task automatic random_case();
    logic [POWER_W-1:0] xx, yy;
    longint re, im;
    real p, e, magnitude, angle;
    int xbits, ybits;
    xbits = $urandom_range(POWER_W, 1);
    ybits = $urandom_range(POWER_W, 1);
    xx = {$urandom, $urandom} & ((64'd1 << xbits) - 1);
    yy = {$urandom, $urandom} & ((64'd1 << ybits) - 1);
    if (xx == 0) xx = 1;
    if (yy == 0) yy = 1;
    p = real'(xx) * real'(yy);
    case ($urandom_range(
        3
    ))
      0: e = $pow(2.0, -40.0 * real'($urandom) / 4294967295.0);
      1: e = real'($urandom) / 4294967295.0;
      2: e = $pow(2.0, -20.0 * real'($urandom) / 4294967295.0);
      default: e = 1.0 - $pow(2.0, -30.0 * real'($urandom) / 4294967295.0);
    endcase
    magnitude = $sqrt(p * (1.0 - e));
    angle = 6.283185307179586 * real'($urandom) / 4294967295.0;
    re = longint'(magnitude * $cos(angle));
    im = longint'(magnitude * $sin(angle));
    if ($urandom_range(7) == 0) im = 0;
    if ($urandom_range(7) == 0) re = 0;

    // rounding to integers can push Q past P, so step toward zero until it fits
    while (real'(re) * real'(re) + real'(im) * real'(im) > p * (1.0 - 1.0e-12) && (re != 0 || im != 0))
    begin
      re = re - ((re > 0) ? 1 : (re < 0) ? -1 : 0);
      im = im - ((im > 0) ? 1 : (im < 0) ? -1 : 0);
    end
    run("random", xx, yy, CROSS_W'(re), CROSS_W'(im));
  endtask

  initial begin
    rst_n = 1'b0;
    start = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // zero sums
    run("sxx zero", 0, 1000, 10, 10, PATH_UNDEFINED);
    run("syy zero", 1000, 0, 10, -10, PATH_UNDEFINED);
    run("syx zero", 1000, 1000, 0, 0, PATH_UNDEFINED);
    run("all zero", 0, 0, 0, 0, PATH_UNDEFINED);

    // D = 0, with one and with both components
    run("exact real", 4, 9, -6, 0, PATH_EXACT);
    run("exact complex", 25, 1, -3, 4, PATH_EXACT);
    run("exact wide", 44'hfff_ffff_ffff, 44'hfff_ffff_ffff, 45'sh0fff_ffff_ffff, 0, PATH_EXACT);

    // E just below 1, the largest code, and rounding up to 1
    run("E 4095/4096", 4096, 1, 1, 0, PATH_CODE);
    run("E 8191/8192", 8192, 1, 1, 0, PATH_OVER, 1'b1);
    run("E near 1", 44'hfff_ffff_ffff, 44'h7ff_ffff_ffff, 1, -1, PATH_OVER, 1'b1);
    run("E one half", 2, 1, 1, 0, PATH_CODE);

    // rounding carry inside the range, just under 2^-10 and just under 2^-20
    run("carry 2^-10", 44'd1073742080, 1, 32752, 0, PATH_CODE, 1'b1);
    run("carry 2^-20", 44'd1048577, 1, 45'sd1024, 0, PATH_CODE, 1'b1);
    run("no carry 2^-10", 44'd1073742336, 1, 32752, 0, PATH_CODE);

    // E near 2^-32: at 2^-31, just under 2^-32 and rounded up to it, further under, far under
    run("E 2^-31", 44'd4294967298, 1, 45'sd65536, 0, PATH_CODE);
    run("E under 2^-32", 44'd4294967297, 1, 45'sd65536, 0, PATH_CODE);
    run("E rounded to 2^-32", 44'd8589953126, 1, 45'sd92682, 0, PATH_CODE, 1'b1);
    run("E 2^-32.19", 44'd4900000001, 1, 45'sd70000, 0, PATH_UNDER);
    run("E 2^-34", 44'd17179869185, 1, 45'sd131072, 0, PATH_UNDER);
    run("E 2^-43", 44'hfff_ffff_ffff, 44'hfff_ffff_ffff, 45'sh0fff_ffff_fffe, 45'sd1, PATH_UNDER);

    // both components at the same negative power of two
    run("both -2^20", 44'd2097152, 44'd2097152, -45'sd1048576, -45'sd1048576, PATH_CODE);
    run("both -2^42", 44'h7ff_ffff_ffff, 44'h7ff_ffff_ffff, -(45'sd1 <<< 42), -(45'sd1 <<< 42),
        PATH_CODE);
    run("both -2^0", 3, 1, -1, -1, PATH_CODE);
    run("re -(2^44 - 2^40)", 44'hfff_ffff_ffff, 44'hfff_ffff_ffff, CROSS_W'(-64'sd16492674416640),
        CROSS_W'(-64'sd1099511627776), PATH_CODE);

    for (int index = 0; index < RANDOM_CASES; index++) begin
      random_case();
      repeat ($urandom_range(2)) @(posedge clk);
    end

    $display("%0d cases, longest %0d cycles, %0d with a rounding carry", checked, latency_max,
             carry_count);
    foreach (path_count[path]) $display("path %s: %0d cases", path.name(), path_count[path]);
    if (path_count[PATH_UNDER] == 0 || path_count[PATH_OVER] == 0 || carry_count < 3) begin
      fail("an edge of the code was not reached");
    end
    if (errors != 0) begin
      $error("%0d errors", errors);
    end else begin
      $display("PASS");
    end
    $finish;
  end

  initial begin
    #20_000_000;
    $error("timeout");
    $finish;
  end

endmodule
