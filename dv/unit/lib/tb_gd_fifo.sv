module fifo_case #(
    parameter int WIDTH   = 8,
    parameter int DEPTH   = 4,
    parameter int LEVEL_W = 3,
    parameter int CYCLES  = 6000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  logic               rst_n;
  logic               s_valid;
  logic               s_ready;
  logic [  WIDTH-1:0] s_data;
  logic               m_valid;
  logic               m_ready;
  logic [  WIDTH-1:0] m_data;
  logic [LEVEL_W-1:0] level;

  logic [  WIDTH-1:0] queue         [$];
  int                 closed_edges;
  int                 valid_percent;
  int                 ready_percent;
  int                 transfers;

  gd_fifo #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .LEVEL_W(LEVEL_W)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .level  (level)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [127:0] word;
    for (int i = 0; i < 4; i++) begin
      word[i*32+:32] = $urandom;
    end
    return word[WIDTH-1:0];
  endfunction

  // scoreboard and port checks, sampled at the clock edge
  always @(posedge clk) begin
    if (!rst_n || closed_edges > 0) begin
      if (closed_edges > 0 && (s_ready !== 1'b0 || m_valid !== 1'b0 || level !== '0)) begin
        $error("%m: port open during or just after reset");
        errors++;
      end
      queue.delete();
      closed_edges = rst_n ? 0 : closed_edges + 1;
    end else begin
      closed_edges = 0;
      if (level !== LEVEL_W'(queue.size())) begin
        $error("%m: level %0d, expected %0d", level, queue.size());
        errors++;
      end
      if (s_ready !== (queue.size() < DEPTH)) begin
        $error("%m: s_ready %b with %0d queued", s_ready, queue.size());
        errors++;
      end
      if (s_valid && s_ready) begin
        queue.push_back(s_data);
      end
      if (m_valid && m_ready) begin
        transfers++;
        if (queue.size() == 0) begin
          $error("%m: output with nothing queued");
          errors++;
        end else begin
          if (m_data !== queue[0]) begin
            $error("%m: output %h, expected %h", m_data, queue[0]);
            errors++;
          end
          void'(queue.pop_front());
        end
      end
    end
  end

  // drive on the falling edge
  task automatic drive(int cycles);
    logic [31:0] draw;
    repeat (cycles) begin
      @(negedge clk);
      // both rates from one draw, because successive draws can correlate
      draw = $urandom;
      if (!s_valid || s_ready) begin
        s_valid = (32'(draw[15:0]) % 100) < valid_percent;
        s_data  = random_word();
      end
      m_ready = (32'(draw[31:16]) % 100) < ready_percent;
    end
  endtask

  // reset for a few cycles, then offer data in the first cycle after it
  task automatic pulse_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n   = 1'b1;
    s_valid = 1'b1;
    s_data  = random_word();
  endtask

  initial begin
    done          = 1'b0;
    errors        = 0;
    transfers     = 0;
    rst_n         = 1'b0;
    closed_edges  = 0;
    s_valid       = 1'b0;
    s_data        = '0;
    m_ready       = 1'b0;
    valid_percent = 50;
    ready_percent = 50;
    pulse_reset(3);

    // fill to full, then drain
    valid_percent = 100;
    ready_percent = 0;
    drive(DEPTH + 10);
    if (queue.size() != DEPTH) begin
      $error("%m: filled to %0d, expected %0d", queue.size(), DEPTH);
      errors++;
    end
    valid_percent = 0;
    ready_percent = 100;
    drive(DEPTH + 10);

    // full rate both ways
    valid_percent = 100;
    ready_percent = 100;
    transfers = 0;
    drive(200);
    if (transfers < 195) begin
      $error("%m: %0d transfers in 200 cycles at full rate", transfers);
      errors++;
    end

    // random rates with resets in mid-traffic
    for (int phase = 0; phase < 6; phase++) begin
      valid_percent = 20 + ($urandom >> 8) % 81;
      ready_percent = 20 + ($urandom >> 8) % 81;
      drive(CYCLES / 6);
      if (phase % 2 == 1) begin
        pulse_reset(1 + ($urandom >> 8) % 4);
      end
    end

    // drain
    s_valid = 1'b0;
    valid_percent = 0;
    ready_percent = 100;
    drive(DEPTH + 10);
    if (queue.size() != 0) begin
      $error("%m: %0d words never came out", queue.size());
      errors++;
    end
    done = 1'b1;
  end

endmodule

module tb_gd_fifo;

  localparam int CASES = 5;

  logic             clk = 1'b0;
  logic [CASES-1:0] done;
  int               errors     [CASES];

  always #5 clk = ~clk;

  fifo_case #(
      .WIDTH  (8),
      .DEPTH  (2),
      .LEVEL_W(2)
  ) u_two (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  fifo_case #(
      .WIDTH  (8),
      .DEPTH  (4),
      .LEVEL_W(3)
  ) u_four (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  fifo_case #(
      .WIDTH  (16),
      .DEPTH  (5),
      .LEVEL_W(4)
  ) u_five (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  // RAM of one 128x64 and one 64x64 macro behind the wrapper
  fifo_case #(
      .WIDTH  (64),
      .DEPTH  (192),
      .LEVEL_W(8)
  ) u_macro (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  fifo_case #(
      .WIDTH  (33),
      .DEPTH  (64),
      .LEVEL_W(7)
  ) u_flop (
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

  initial begin
    #10_000_000;
    $error("timeout");
    $display("FAIL");
    $finish;
  end

endmodule
