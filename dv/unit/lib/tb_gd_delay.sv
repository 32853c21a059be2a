module delay_case #(
    parameter int WIDTH  = 8,
    parameter int DELAY  = 1,
    parameter int RESET  = 0,
    parameter int CYCLES = 2000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  logic             rst_n;
  logic [WIDTH-1:0] d;
  logic [WIDTH-1:0] q;
  logic [WIDTH-1:0] history     [$];
  int               since_reset;

  gd_delay #(
      .WIDTH(WIDTH),
      .DELAY(DELAY),
      .RESET(RESET)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (d),
      .q    (q)
  );

  // q against d of DELAY edges ago; reset stages read zero until refilled
  task automatic check();
    logic [WIDTH-1:0] expected;
    if (DELAY == 0) begin
      expected = d;
    end else if (history.size() >= DELAY) begin
      expected = history[history.size()-DELAY];
    end else if (RESET != 0 && since_reset > 0) begin
      expected = '0;
    end else begin
      return;
    end
    if (q !== expected) begin
      $error("%m: q %h, expected %h", q, expected);
      errors++;
    end
  endtask

  initial begin
    done        = 1'b0;
    errors      = 0;
    rst_n       = 1'b0;
    d           = '0;
    since_reset = 0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      check();
      if (cycle % 500 == 0) begin
        rst_n = 1'b0;
      end else if (cycle % 500 == 3) begin
        rst_n = 1'b1;
      end
      d = WIDTH'($urandom);
      @(posedge clk);
      if (!rst_n) begin
        history.delete();
        since_reset = 1;
      end else begin
        history.push_back(d);
      end
    end
    done = 1'b1;
  end

endmodule

module tb_gd_delay;

  localparam int CASES = 5;

  logic             clk = 1'b0;
  logic [CASES-1:0] done;
  int               errors     [CASES];

  always #5 clk = ~clk;

  delay_case #(
      .WIDTH(8),
      .DELAY(0),
      .RESET(0)
  ) u_wire (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  delay_case #(
      .WIDTH(8),
      .DELAY(1),
      .RESET(0)
  ) u_one (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  delay_case #(
      .WIDTH(12),
      .DELAY(5),
      .RESET(0)
  ) u_data (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  delay_case #(
      .WIDTH(1),
      .DELAY(4),
      .RESET(1)
  ) u_control (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  delay_case #(
      .WIDTH(3),
      .DELAY(1),
      .RESET(1)
  ) u_control_one (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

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

endmodule
