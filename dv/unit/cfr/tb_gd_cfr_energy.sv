`include "gd_defs.vh"

module tb_gd_cfr_energy;

  localparam int DEPTH = 4;
  localparam longint SUM_MAX = 64'hffff_ffff;
  localparam int SATURATE_CLAIMS = 140000;
  localparam int MAX_REPORTS = 20;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  logic rst_n;
  logic s_claim;
  logic s_bnd;
  logic [`GD_IQ_W-1:0] s_amp;
  logic [31:0] m_sum;

  gd_cfr_energy u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_claim(s_claim),
      .s_bnd  (s_bnd),
      .s_amp  (s_amp),
      .m_sum  (m_sum)
  );

  // stimulus per cycle: the amplitude of a claim in cycle t is driven in cycle t+1
  bit tl_rst_n[$];
  bit tl_claim[$];
  bit tl_bnd[$];
  logic [31:0] tl_amp[$];
  logic [31:0] exp_sum[];

  int errors;
  int checks;
  int reports;
  int saturated_slots;
  int busy_slots;
  int unsigned state;

  function automatic int unsigned next();
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic int range(int low, int high);
    return low + int'(next() % (high - low + 1));
  endfunction

  function automatic void append(bit reset_n, bit claim, bit bnd, logic [31:0] amp);
    tl_rst_n.push_back(reset_n);
    tl_claim.push_back(claim);
    tl_bnd.push_back(bnd);
    tl_amp.push_back(amp);
  endfunction

  function automatic int component();
    case (range(
        0, 5
    ))
      0: return -32768;
      1: return 32767;
      2: return 0;
      default: return range(-32768, 32767);
    endcase
  endfunction

  function automatic void build();
    for (int i = 0; i < 3; i++) append(1'b0, 1'(range(0, 1)), 1'(range(0, 1)), next());

    // random claims and boundaries, some on consecutive cycles
    for (int block = 0; block < 40; block++) begin
      int length = range(1, 400);
      int claim_rate = range(0, 100);
      int bnd_rate = (range(0, 3) == 0) ? 50 : 1;
      for (int i = 0; i < length; i++) begin
        append(1'b1, range(0, 99) < claim_rate, range(0, 99) < bnd_rate, {
               16'(component()), 16'(component())});
      end
      if (range(0, 9) == 0) append(1'b0, 1'b1, 1'b1, next());
    end

    // a slot long enough to saturate, then one more boundary
    append(1'b1, 1'b0, 1'b1, 32'd0);
    for (int i = 0; i < SATURATE_CLAIMS; i++) append(1'b1, 1'b1, 1'b0, 32'h8000_8000);
    append(1'b1, 1'b1, 1'b1, 32'h8000_8000);
    for (int i = 0; i < 20; i++) append(1'b1, 1'b0, 1'b0, 32'd0);
    append(1'b1, 1'b0, 1'b1, 32'd0);
    for (int i = 0; i < 20; i++) append(1'b1, 1'b0, 1'b0, 32'd0);
  endfunction

  // The snapshot of a boundary in cycle b shows in cycle b+4 the claims
  // made from the boundary before it up to cycle b-1.
  function automatic void expect_all();
    int cycles = tl_claim.size();
    longint slot = 0;
    longint pending[$];
    int pending_at[$];
    longint shown = 0;
    exp_sum = new[cycles];
    for (int t = 0; t < cycles; t++) begin
      if (!tl_rst_n[t]) begin
        slot  = 0;
        shown = 0;
        pending.delete();
        pending_at.delete();
      end else begin
        if (tl_bnd[t]) begin
          pending.push_back(slot);
          pending_at.push_back(t + DEPTH);
          slot = 0;
        end
        if (tl_claim[t] && (t + 1 >= cycles || tl_rst_n[t+1])) begin
          longint amp_i = longint'($signed(tl_amp[t+1][15:0]));
          longint amp_q = longint'($signed(tl_amp[t+1][31:16]));
          slot += (amp_i * amp_i + amp_q * amp_q) >> 16;
          if (slot > SUM_MAX) slot = SUM_MAX;
        end
      end
      // outputs of cycle t+1 reflect the inputs up to cycle t
      if (t + 1 < cycles) begin
        if (!tl_rst_n[t]) begin
          exp_sum[t+1] = 32'd0;
        end else begin
          while (pending_at.size() > 0 && pending_at[0] <= t + 1) begin
            shown = pending[0];
            if (shown == SUM_MAX) saturated_slots++;
            if (shown != 0) busy_slots++;
            void'(pending.pop_front());
            void'(pending_at.pop_front());
          end
          exp_sum[t+1] = 32'(shown);
        end
      end
    end
  endfunction

  initial begin
    int cycles;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    state = 32'h9e37_79b9 ^ seed;
    void'(next());

    build();
    expect_all();
    cycles  = tl_claim.size();

    rst_n   = 1'b0;
    s_claim = 1'b0;
    s_bnd   = 1'b0;
    s_amp   = '0;

    for (int t = 0; t < cycles; t++) begin
      @(negedge clk);
      // the first cycles after a reset edge and the reset itself hold zero
      if (t > 0) begin
        checks++;
        if (m_sum !== exp_sum[t]) begin
          errors++;
          if (reports < MAX_REPORTS) begin
            $error("cycle %0d: sum %h, expected %h", t, m_sum, exp_sum[t]);
            reports++;
          end
        end
      end
      rst_n   = tl_rst_n[t];
      s_claim = tl_claim[t];
      s_bnd   = tl_bnd[t];
      s_amp   = tl_amp[t];
    end

    if (saturated_slots == 0 || busy_slots < 10) begin
      $error("%0d saturated slots and %0d slots with energy", saturated_slots, busy_slots);
      errors++;
    end
    $display("cycles %0d, checks %0d, slots with energy %0d, saturated %0d", cycles, checks,
             busy_slots, saturated_slots);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $error("FAIL: %0d mismatches", errors);
    end
    $finish;
  end

endmodule
