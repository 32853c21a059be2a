module tb_gd_recip_seq;

  localparam int LATENCY = 26;
  localparam int RUNS = 600;

  logic        clk = 1'b0;
  logic        rst_n;
  logic        s_valid;
  logic        s_ready;
  logic [47:0] s_value;
  logic        m_valid;
  logic [ 5:0] m_shift;
  logic [23:0] m_recip;

  logic [47:0] pending     [$];
  int          accept_cycle[$];
  int          cycle;
  int          errors;
  int          results;
  bit          closed;

  always #5 clk = ~clk;

  gd_recip_seq u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_value(s_value),
      .m_valid(m_valid),
      .m_shift(m_shift),
      .m_recip(m_recip)
  );

  // reference: shift up one bit at a time, then a wide division
  task automatic reference(input logic [47:0] v, output int shift, output logic [23:0] recip);
    logic [47:0] normalized;
    logic [71:0] quotient;
    normalized = v;
    shift = 0;
    while (!normalized[47]) begin
      normalized = normalized << 1;
      shift++;
    end
    quotient = (72'd1 << 70) / {24'd0, normalized};
    recip = quotient[23:0];
    if (quotient[71:24] != 0) begin
      $error("reference quotient out of range");
    end
  endtask

  function automatic logic [47:0] random_value(int run);
    logic [47:0] v;
    case (run)
      0: return 48'd1;
      1: return 48'h8000_0000_0000;
      2: return 48'hffff_ffff_ffff;
      3: return 48'h8000_0000_0001;
      4: return 48'h0000_0000_0003;
      default: begin
        v = 48'({$urandom, $urandom} >> (($urandom >> 8) % 48));
        return (v == 0) ? 48'd5 : v;
      end
    endcase
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      pending.delete();
      accept_cycle.delete();
    end else begin
      if (closed && (s_ready !== 1'b0 || m_valid !== 1'b0)) begin
        $error("port open just after reset");
        errors++;
      end
      if (s_valid && s_ready) begin
        pending.push_back(s_value);
        accept_cycle.push_back(cycle);
      end
      if (m_valid) begin
        if (pending.size() == 0) begin
          $error("result with nothing accepted");
          errors++;
        end else begin
          int          ref_shift;
          logic [23:0] ref_recip;
          logic [47:0] v;
          int          started;
          v = pending.pop_front();
          started = accept_cycle.pop_front();
          reference(v, ref_shift, ref_recip);
          results++;
          if (m_shift !== 6'(ref_shift) || m_recip !== ref_recip) begin
            $error("value %h: got shift %0d recip %h, expected %0d %h", v, m_shift, m_recip,
                   ref_shift, ref_recip);
            errors++;
          end
          if (cycle - started != LATENCY) begin
            $error("value %h: latency %0d", v, cycle - started);
            errors++;
          end
        end
      end
    end
    closed <= !rst_n;
  end

  initial begin
    errors  = 0;
    results = 0;
    cycle   = 0;
    rst_n   = 1'b0;
    s_valid = 1'b0;
    s_value = 48'd1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int run = 0; run < RUNS; run++) begin
      // offer in the first cycle after a reset, and keep offering while busy
      s_valid = 1'b1;
      s_value = random_value(run);
      @(negedge clk);
      while (!s_ready) begin
        @(negedge clk);
      end
      @(negedge clk);
      s_valid = (($urandom >> 8) % 2) == 0;
      s_value = 48'({$urandom, $urandom}) | 48'd1;
      repeat (LATENCY - 2) @(negedge clk);
      s_valid = 1'b0;
      repeat (($urandom >> 8) % 3) @(negedge clk);

      // reset in mid-operation now and then
      if (run % 97 == 50) begin
        s_valid = 1'b1;
        s_value = 48'h1234;
        @(negedge clk);
        while (!s_ready) @(negedge clk);
        repeat (1 + ($urandom >> 8) % 20) @(negedge clk);
        rst_n = 1'b0;
        repeat (1 + ($urandom >> 8) % 3) @(negedge clk);
        rst_n = 1'b1;
      end
    end

    repeat (LATENCY + 2) @(negedge clk);
    $display("%0d results checked", results);
    if (results < RUNS) begin
      $error("only %0d results", results);
      errors++;
    end
    if (errors != 0) begin
      $error("%0d mismatches", errors);
      $display("FAIL");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
