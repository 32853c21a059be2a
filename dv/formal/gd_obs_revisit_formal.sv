`include "gd_defs.vh"

module gd_obs_revisit_formal #(
    parameter int NUM_CHAINS    = 4,
    parameter int BASE          = 0,
    parameter int COUNT         = 4,
    parameter int SHARE         = 1,
    parameter bit COUNT_ABORTED = 1'b0
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_enable,
    input logic [           4:0] s_share,
    input logic [           3:0] s_ovr_limit,
    input logic [          15:0] s_settle,
    input logic [           7:0] s_cdelay,
    input logic [NUM_CHAINS-1:0] s_elig,
    input logic [NUM_CHAINS-1:0] s_flag,
    input logic [NUM_CHAINS-1:0] s_force,
    input logic [NUM_CHAINS-1:0] s_release,
    input logic [NUM_CHAINS-1:0] s_clear_fault,
    input logic                  s_dl_gate,
    input logic [          31:0] s_obs_data,
    input logic                  s_cap_live,
    input logic                  s_cap_commit,
    input logic                  s_cap_roles_change,
    input logic                  s_cap_free,
    input logic                  s_cap_done
);

  localparam int PICK_W = $clog2(2 * COUNT + 1) + 1;
  localparam int NUMBER_W = $clog2(COUNT + 1);
  localparam int CEIL_W = NUMBER_W + 6;

  logic [           5:0] m_obs_sel;
  logic                  m_obs_en;
  logic                  m_cap_start;
  logic [           5:0] m_cap_chain;
  logic                  m_cap_abort;
  logic [NUM_CHAINS-1:0] m_in_flight;
  logic [NUM_CHAINS-1:0] m_faulted;
  logic                  m_pick;
  logic                  m_abort;
  logic                  m_ovr_fault;
  logic [           5:0] m_event_chain;

  gd_obs #(
      .NUM_CHAINS(NUM_CHAINS),
      .BASE      (BASE),
      .COUNT     (COUNT)
  ) u_obs (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_enable          (s_enable),
      .s_share           (s_share),
      .s_ovr_limit       (s_ovr_limit),
      .s_settle          (s_settle),
      .s_cdelay          (s_cdelay),
      .s_elig            (s_elig),
      .s_flag            (s_flag),
      .s_force           (s_force),
      .s_release         (s_release),
      .s_clear_fault     (s_clear_fault),
      .s_dl_gate         (s_dl_gate),
      .s_obs_data        (s_obs_data),
      .s_cap_live        (s_cap_live),
      .s_cap_commit      (s_cap_commit),
      .s_cap_roles_change(s_cap_roles_change),
      .m_obs_sel         (m_obs_sel),
      .m_obs_en          (m_obs_en),
      .m_cap_start       (m_cap_start),
      .m_cap_chain       (m_cap_chain),
      .m_cap_abort       (m_cap_abort),
      .s_cap_free        (s_cap_free),
      .s_cap_done        (s_cap_done),
      .m_in_flight       (m_in_flight),
      .m_faulted         (m_faulted),
      .m_pick            (m_pick),
      .m_abort           (m_abort),
      .m_ovr_fault       (m_ovr_fault),
      .m_event_chain     (m_event_chain)
  );

  // reset in the first cycle
  logic init = 1'b1;

  always_ff @(posedge clk) init <= 1'b0;

  reset_first :
  assume property (@(posedge clk) !init || !rst_n);

  // the bound is stated for one share setting
  share_fixed :
  assume property (@(posedge clk) s_share == SHARE[4:0]);

  function automatic logic [NUMBER_W-1:0] ones(input logic [COUNT-1:0] bits);
    ones = '0;
    for (int index = 0; index < COUNT; index++) ones = ones + bits[index];
  endfunction

  // eligible chains as the ports show them
  wire [COUNT-1:0] eligible = s_elig[BASE+:COUNT] & {COUNT{s_enable}} &
      ~m_in_flight[BASE+:COUNT] & ~m_faulted[BASE+:COUNT];
  wire [4:0] share_limit = (s_share == 5'd0) ? 5'd1 : s_share;

  // one wait per chain, from the cycle it becomes eligible to its pick. A pick shows one cycle
  // after its decision, so it counts against a chain that was eligible in the cycle before.
  logic [COUNT-1:0] waiting_reg;
  logic [COUNT-1:0] aborted_reg;
  logic [COUNT*COUNT-1:0] seen_reg;
  logic [COUNT*PICK_W-1:0] picks_reg;
  logic [COUNT*5-1:0] share_min_reg;

  logic [COUNT-1:0] aborted;
  logic [COUNT*COUNT-1:0] seen;
  logic [COUNT*PICK_W-1:0] picks;
  logic [COUNT*5-1:0] share_min;
  logic [COUNT-1:0] within_bound;

  always_comb begin
    for (int chain = 0; chain < COUNT; chain++) begin
      logic                waiting;
      logic [  PICK_W-1:0] so_far;
      logic [         4:0] share_least;
      logic [NUMBER_W-1:0] number;
      logic [  PICK_W-1:0] bound;

      waiting = waiting_reg[chain];
      aborted[chain] = waiting && (aborted_reg[chain] || m_abort);
      seen[chain*COUNT+:COUNT] = (waiting ? seen_reg[chain*COUNT+:COUNT] : '0) | eligible;

      so_far = waiting ? picks_reg[chain*PICK_W+:PICK_W] : '0;
      if (waiting && m_pick && m_event_chain != 6'(BASE + chain) && so_far != '1) begin
        so_far = so_far + 1'b1;
      end
      picks[chain*PICK_W+:PICK_W] = so_far;

      share_least = share_min_reg[chain*5+:5];
      if (!waiting || share_limit < share_least) share_least = share_limit;
      share_min[chain*5+:5] = share_least;

      // picks of other chains stay below N + ceil(N / SHARE). A wait with an abort is judged
      // only with COUNT_ABORTED set, because the aborted chain keeps its age and is picked again.
      number = ones(seen[chain*COUNT+:COUNT]);
      bound = PICK_W'(number) - 1'b1 +
          PICK_W'((CEIL_W'(number) + CEIL_W'(share_least) - 1'b1) / CEIL_W'(share_least));
      within_bound[chain] = !eligible[chain] || (aborted[chain] && !COUNT_ABORTED) ||
          so_far <= bound;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_reg   <= '0;
      aborted_reg   <= '0;
      seen_reg      <= '0;
      picks_reg     <= '0;
      share_min_reg <= '0;
    end else begin
      waiting_reg   <= eligible;
      aborted_reg   <= aborted;
      seen_reg      <= seen;
      picks_reg     <= picks;
      share_min_reg <= share_min;
    end
  end

  revisit_bound :
  assert property (@(posedge clk) !rst_n || &within_bound);

endmodule
