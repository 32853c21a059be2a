module tb_gd_rsqrt;

  localparam int LATENCY = 2;
  localparam int CYCLES = 20000;

  logic        clk = 1'b0;
  logic [31:0] value;
  logic [17:0] mant;
  logic [ 3:0] exponent;
  logic [31:0] sent        [$];
  int          errors;
  int          checks;
  real         worst_error;

  always #5 clk = ~clk;

  gd_rsqrt u_dut (
      .clk    (clk),
      .s_value(value),
      .m_mant (mant),
      .m_exp  (exponent)
  );

  // reference by shifting in pairs and evaluating the table formula in reals
  task automatic reference(input logic [31:0] p, output int ref_mant, output int ref_exp);
    logic [31:0] m;
    int          e;
    int          index;
    m = p;
    e = 0;
    while (m < 32'h4000_0000 && e < 15) begin
      m = m << 2;
      e++;
    end
    index = (p == 0) ? 32 : int'(m >> 25);
    ref_mant = $rtoi(65536.0 / $sqrt((index + 0.5) / 128.0) + 0.5);
    ref_exp = (p == 0) ? 15 : e;
  endtask

  function automatic logic [31:0] stimulus(int cycle);
    int kind;
    kind = ($urandom >> 8) % 6;
    if (cycle < 96) begin
      // every table index once, with random low bits
      return ((32'(cycle + 32) << 25) | ($urandom & 32'h01ff_ffff)) >> (2 * (($urandom >> 8) % 16));
    end else if (cycle < 96 + 64) begin
      // powers of two and their neighbours
      return (32'd1 << ((cycle - 96) / 2)) - 32'((cycle - 96) % 2);
    end
    case (kind)
      0: return $urandom;
      1: return $urandom >> (($urandom >> 8) % 32);
      2: return ($urandom >> 8) % 16;
      3: return 32'hffff_ffff - ($urandom >> 8) % 4;
      default: return $urandom >> (2 * (($urandom >> 8) % 16));
    endcase
  endfunction

  initial begin
    errors = 0;
    checks = 0;
    worst_error = 0.0;
    value = 32'd0;
    sent.push_back(value);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (sent.size() >= LATENCY) begin
        int          ref_mant;
        int          ref_exp;
        logic [31:0] p;
        p = sent.pop_front();
        reference(p, ref_mant, ref_exp);
        checks++;
        if (mant !== 18'(ref_mant) || exponent !== 4'(ref_exp)) begin
          $error("p %h: got %0d * 2^%0d, expected %0d * 2^%0d", p, mant, exponent, ref_mant,
                 ref_exp);
          errors++;
        end
        if (p != 0) begin
          real approx;
          real exact;
          real relative;
          approx = real'(mant) * $pow(2.0, real'(int'(exponent) - 32));
          exact = 1.0 / $sqrt(real'(p));
          relative = (approx - exact) / exact;
          if (relative < 0.0) relative = -relative;
          if (relative > worst_error) worst_error = relative;
        end
      end
      value = (cycle == 0) ? 32'd0 : stimulus(cycle);
      sent.push_back(value);
    end

    // half a table step at index 32 is 0.77 %
    if (worst_error > 0.0078) begin
      $error("relative error up to %f", worst_error);
      errors++;
    end
    $display("%0d values checked, worst relative error %f", checks, worst_error);
    if (errors != 0) begin
      $error("%0d mismatches", errors);
      $display("FAIL");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
