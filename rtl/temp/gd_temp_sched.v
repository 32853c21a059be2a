`include "gd_defs.vh"

module gd_temp_sched #(
    parameter NUM_CHAINS = `GD_NUM_CHAINS,
    parameter NUM_OBS    = `GD_NUM_OBS
) (
    input wire clk,
    input wire rst_n,

    // readings and settings
    input wire                   s_temp_valid,
    input wire [`GD_CHAIN_W-1:0] s_temp_chain,
    input wire [ `GD_TEMP_W-1:0] s_temp_value,
    input wire [ `GD_TEMP_W-1:0] s_temp_hyst,

    // chain state
    input wire [                NUM_CHAINS-1:0] s_ch_temp_en,
    input wire [                NUM_CHAINS-1:0] s_ch_adapt_en,
    input wire [ `GD_BANK_GEN_W*NUM_CHAINS-1:0] s_ch_gen,
    input wire [                NUM_CHAINS-1:0] s_ch_active_valid,
    input wire [                NUM_CHAINS-1:0] s_ch_rb_pending,
    input wire [                NUM_CHAINS-1:0] s_ch_blocked,
    input wire [                NUM_CHAINS-1:0] s_ch_rollback,
    input wire [                   NUM_OBS-1:0] s_cap_start,
    input wire [       `GD_CHAIN_W*NUM_OBS-1:0] s_cap_chain,
    input wire                                  s_clear_valid,
    input wire [               `GD_CHAIN_W-1:0] s_clear_chain,
    input wire [                NUM_CHAINS-1:0] s_xfer,
    input wire [`GD_TEMP_POINTS*NUM_CHAINS-1:0] s_points,

    // sets in the builder
    input wire [`GD_TEMP_W*NUM_CHAINS-1:0] s_set_temp,
    input wire [           NUM_CHAINS-1:0] s_lg_step,
    input wire [`GD_TEMP_W*NUM_CHAINS-1:0] s_lg_temp,
    input wire [           NUM_CHAINS-1:0] s_ch_busy,
    input wire [           NUM_CHAINS-1:0] s_ch_ready,

    // step jobs
    output wire                      m_step_valid,
    input  wire                      m_step_ready,
    output wire [   `GD_CHAIN_W-1:0] m_step_chain,
    output wire [`GD_BANK_GEN_W-1:0] m_step_gen,
    input  wire                      s_go,
    input  wire [   `GD_CHAIN_W-1:0] s_go_chain,
    input  wire                      s_written,
    input  wire                      s_end,
    input  wire [   `GD_CHAIN_W-1:0] s_end_chain,
    input  wire [               2:0] s_end_result,
    input  wire [    `GD_TEMP_W-1:0] s_end_temp,

    // per-chain values
    output wire [           NUM_CHAINS-1:0] m_elig,
    output wire [`GD_TEMP_W*NUM_CHAINS-1:0] m_temp,
    output wire [`GD_TEMP_W*NUM_CHAINS-1:0] m_tset,
    output wire [`GD_TEMP_W*NUM_CHAINS-1:0] m_cap_temp,
    output wire [        32*NUM_CHAINS-1:0] m_ch_temp,
    output wire [        32*NUM_CHAINS-1:0] m_ch_tstat,
    output wire                             m_hold_event,
    output wire [           NUM_CHAINS-1:0] m_step_block
);

  localparam TEMP_W = `GD_TEMP_W;
  localparam CHAIN_W = `GD_CHAIN_W;
  localparam GEN_W = `GD_BANK_GEN_W;
  localparam POINTS = `GD_TEMP_POINTS;
  localparam [TEMP_W-1:0] TEMP_NONE = `GD_TEMP_NONE;

  integer chain_index;
  integer obs_index;

  // |a - b| >= limit on signed temperatures
  function far_apart;
    input [TEMP_W-1:0] a;
    input [TEMP_W-1:0] b;
    input [TEMP_W-1:0] limit;
    reg signed [TEMP_W:0] difference;
    reg [TEMP_W:0] magnitude;
    begin
      difference = $signed({a[TEMP_W-1], a}) - $signed({b[TEMP_W-1], b});
      magnitude  = difference[TEMP_W] ? -difference : difference;
      far_apart  = magnitude >= {1'b0, limit};
    end
  endfunction

  wire [TEMP_W-1:0] hyst = (s_temp_hyst == {TEMP_W{1'b0}}) ? {{(TEMP_W - 1) {1'b0}}, 1'b1} :
      s_temp_hyst;

  // per-chain state
  reg [TEMP_W*NUM_CHAINS-1:0] temp_reg;
  reg [TEMP_W*NUM_CHAINS-1:0] cap_temp_reg;
  reg [TEMP_W*NUM_CHAINS-1:0] tset_reg;
  reg [TEMP_W*NUM_CHAINS-1:0] hold_temp_reg;
  reg [3*NUM_CHAINS-1:0] result_reg;
  reg [NUM_CHAINS-1:0] hold_reg;
  reg [NUM_CHAINS-1:0] held_reg;
  reg [NUM_CHAINS-1:0] due_reg;
  reg [NUM_CHAINS-1:0] elig_reg;
  reg [NUM_CHAINS-1:0] queued_reg;
  reg [NUM_CHAINS-1:0] started_reg;
  reg [NUM_CHAINS-1:0] built_reg;
  reg hold_event_reg;

  // eligibility
  reg [NUM_CHAINS-1:0] elig;
  reg [NUM_CHAINS-1:0] hold_over;
  reg [TEMP_W-1:0] chain_temp;
  reg [TEMP_W-1:0] chain_tset;

  always @(*) begin
    for (chain_index = 0; chain_index < NUM_CHAINS; chain_index = chain_index + 1) begin
      chain_temp = temp_reg[chain_index*TEMP_W+:TEMP_W];
      chain_tset = tset_reg[chain_index*TEMP_W+:TEMP_W];
      elig[chain_index] = s_ch_temp_en[chain_index] && !s_ch_adapt_en[chain_index] &&
          chain_temp != TEMP_NONE && |s_points[chain_index*POINTS+:POINTS] &&
          !hold_reg[chain_index] && !s_ch_blocked[chain_index] &&
          (chain_tset == TEMP_NONE || far_apart(chain_temp, chain_tset, hyst));
      hold_over[chain_index] = chain_temp != TEMP_NONE &&
          far_apart(chain_temp, hold_temp_reg[chain_index*TEMP_W+:TEMP_W], hyst);
    end
  end

  // round-robin pick from the chain after the last one picked
  reg               pick_valid_reg;
  reg [CHAIN_W-1:0] pick_chain_reg;
  reg [CHAIN_W-1:0] last_pick_reg;
  reg               step_busy_reg;
  reg               step_valid_reg;
  reg [CHAIN_W-1:0] step_chain_reg;
  reg [  GEN_W-1:0] step_gen_reg;

  reg               next_found;
  reg [CHAIN_W-1:0] next_chain;
  reg               wrap_found;
  reg [CHAIN_W-1:0] wrap_chain;

  always @(*) begin
    next_found = 1'b0;
    next_chain = {CHAIN_W{1'b0}};
    wrap_found = 1'b0;
    wrap_chain = {CHAIN_W{1'b0}};
    for (chain_index = NUM_CHAINS - 1; chain_index >= 0; chain_index = chain_index - 1) begin
      if (due_reg[chain_index]) begin
        wrap_found = 1'b1;
        wrap_chain = chain_index[CHAIN_W-1:0];
        if (chain_index[CHAIN_W-1:0] > last_pick_reg) begin
          next_found = 1'b1;
          next_chain = chain_index[CHAIN_W-1:0];
        end
      end
    end
  end

  reg pick_due;
  reg pick_free;
  reg [GEN_W-1:0] pick_gen;

  always @(*) begin
    pick_due  = 1'b0;
    pick_free = 1'b0;
    pick_gen  = {GEN_W{1'b0}};
    for (chain_index = 0; chain_index < NUM_CHAINS; chain_index = chain_index + 1) begin
      if (pick_chain_reg == chain_index[CHAIN_W-1:0]) begin
        pick_due = due_reg[chain_index] && s_ch_temp_en[chain_index] && !s_ch_adapt_en[chain_index];
        pick_free = !s_ch_busy[chain_index] && !s_ch_rb_pending[chain_index] &&
            !s_xfer[chain_index];
        pick_gen = s_ch_gen[chain_index*GEN_W+:GEN_W];
      end
    end
  end

  wire handover = pick_valid_reg && pick_due && pick_free && !step_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg <= 1'b0;
      pick_chain_reg <= {CHAIN_W{1'b0}};
      last_pick_reg  <= {CHAIN_W{1'b1}};
      step_busy_reg  <= 1'b0;
      step_valid_reg <= 1'b0;
      step_chain_reg <= {CHAIN_W{1'b0}};
      step_gen_reg   <= {GEN_W{1'b0}};
    end else begin
      if (step_valid_reg && m_step_ready) begin
        step_valid_reg <= 1'b0;
      end

      if (!step_busy_reg && !pick_valid_reg) begin
        if (next_found || wrap_found) begin
          pick_valid_reg <= 1'b1;
          pick_chain_reg <= next_found ? next_chain : wrap_chain;
        end
      end else if (pick_valid_reg && !pick_due) begin
        pick_valid_reg <= 1'b0;
      end else if (handover) begin
        pick_valid_reg <= 1'b0;
        last_pick_reg  <= pick_chain_reg;
        step_busy_reg  <= 1'b1;
        step_valid_reg <= 1'b1;
        step_chain_reg <= pick_chain_reg;
        step_gen_reg   <= pick_gen;
      end

      // the next step waits until this one is dropped, failed or has written its set
      if (step_busy_reg && (s_written || (s_end && s_end_chain == step_chain_reg &&
                                          s_end_result != `GD_STEP_BUILT &&
                                          s_end_result != `GD_STEP_ABORTED))) begin
        step_busy_reg <= 1'b0;
      end
    end
  end

  // value a reading replaces
  reg              reading_hit;
  reg [TEMP_W-1:0] reading_old;

  always @(*) begin
    reading_hit = 1'b0;
    reading_old = TEMP_NONE;
    for (chain_index = 0; chain_index < NUM_CHAINS; chain_index = chain_index + 1) begin
      if (s_temp_chain == chain_index[CHAIN_W-1:0]) begin
        reading_hit = s_temp_valid && s_temp_value != TEMP_NONE;
        reading_old = temp_reg[chain_index*TEMP_W+:TEMP_W];
      end
    end
  end

  // the capture start arrives one cycle after the capture started, so a reading of that chain
  // in the start cycle has already replaced T and the value it replaced is recorded instead
  reg               replaced_valid_reg;
  reg [CHAIN_W-1:0] replaced_chain_reg;
  reg [ TEMP_W-1:0] replaced_temp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      replaced_valid_reg <= 1'b0;
      replaced_chain_reg <= {CHAIN_W{1'b0}};
      replaced_temp_reg  <= TEMP_NONE;
    end else begin
      replaced_valid_reg <= reading_hit;
      if (reading_hit) begin
        replaced_chain_reg <= s_temp_chain;
        replaced_temp_reg  <= reading_old;
      end
    end
  end

  reg [TEMP_W*NUM_CHAINS-1:0] start_temp;

  always @(*) begin
    for (chain_index = 0; chain_index < NUM_CHAINS; chain_index = chain_index + 1) begin
      start_temp[chain_index*TEMP_W+:TEMP_W] =
          (replaced_valid_reg && replaced_chain_reg == chain_index[CHAIN_W-1:0]) ?
          replaced_temp_reg : temp_reg[chain_index*TEMP_W+:TEMP_W];
    end
  end

  // per-chain records
  always @(posedge clk) begin
    if (!rst_n) begin
      temp_reg       <= {NUM_CHAINS{TEMP_NONE}};
      cap_temp_reg   <= {NUM_CHAINS{TEMP_NONE}};
      tset_reg       <= {NUM_CHAINS{TEMP_NONE}};
      hold_temp_reg  <= {(TEMP_W * NUM_CHAINS) {1'b0}};
      result_reg     <= {(3 * NUM_CHAINS) {1'b0}};
      hold_reg       <= {NUM_CHAINS{1'b0}};
      held_reg       <= {NUM_CHAINS{1'b0}};
      due_reg        <= {NUM_CHAINS{1'b0}};
      elig_reg       <= {NUM_CHAINS{1'b0}};
      queued_reg     <= {NUM_CHAINS{1'b0}};
      started_reg    <= {NUM_CHAINS{1'b0}};
      built_reg      <= {NUM_CHAINS{1'b0}};
      hold_event_reg <= 1'b0;
    end else begin
      hold_event_reg <= 1'b0;
      for (chain_index = 0; chain_index < NUM_CHAINS; chain_index = chain_index + 1) begin
        if (s_temp_valid && s_temp_chain == chain_index[CHAIN_W-1:0] &&
            s_temp_value != TEMP_NONE) begin
          temp_reg[chain_index*TEMP_W+:TEMP_W] <= s_temp_value;
        end
        for (obs_index = 0; obs_index < NUM_OBS; obs_index = obs_index + 1) begin
          if (s_cap_start[obs_index] &&
              s_cap_chain[obs_index*CHAIN_W+:CHAIN_W] == chain_index[CHAIN_W-1:0]) begin
            cap_temp_reg[chain_index*TEMP_W+:TEMP_W] <= start_temp[chain_index*TEMP_W+:TEMP_W];
          end
        end
        tset_reg[chain_index*TEMP_W+:TEMP_W] <= s_ch_active_valid[chain_index] ?
            s_set_temp[chain_index*TEMP_W+:TEMP_W] : TEMP_NONE;

        elig_reg[chain_index] <= elig[chain_index];
        due_reg[chain_index] <= elig[chain_index] && !queued_reg[chain_index] &&
            !started_reg[chain_index] &&
            !(handover && pick_chain_reg == chain_index[CHAIN_W-1:0]);

        // step job of the chain in the builder
        if (handover && pick_chain_reg == chain_index[CHAIN_W-1:0]) begin
          queued_reg[chain_index] <= 1'b1;
        end else if ((s_go && s_go_chain == chain_index[CHAIN_W-1:0]) ||
                     (s_end && s_end_chain == chain_index[CHAIN_W-1:0])) begin
          queued_reg[chain_index] <= 1'b0;
        end

        if (s_go && s_go_chain == chain_index[CHAIN_W-1:0]) begin
          started_reg[chain_index] <= 1'b1;
          built_reg[chain_index]   <= 1'b0;
        end else if (s_end && s_end_chain == chain_index[CHAIN_W-1:0]) begin
          started_reg[chain_index] <= s_end_result == `GD_STEP_BUILT && s_ch_ready[chain_index];
          built_reg[chain_index]   <= s_end_result == `GD_STEP_BUILT;
        end else if (built_reg[chain_index] && !s_ch_ready[chain_index]) begin
          started_reg[chain_index] <= 1'b0;
          built_reg[chain_index]   <= 1'b0;
        end

        if (s_end && s_end_chain == chain_index[CHAIN_W-1:0]) begin
          result_reg[chain_index*3+:3] <= s_end_result;
        end

        // hold
        if (s_end && s_end_chain == chain_index[CHAIN_W-1:0] &&
            s_end_result == `GD_STEP_BOUND) begin
          hold_reg[chain_index] <= 1'b1;
          held_reg[chain_index] <= 1'b1;
          hold_temp_reg[chain_index*TEMP_W+:TEMP_W] <= s_end_temp;
          hold_event_reg <= 1'b1;
        end else if (s_ch_rollback[chain_index] && s_lg_step[chain_index]) begin
          hold_reg[chain_index] <= 1'b1;
          held_reg[chain_index] <= 1'b1;
          hold_temp_reg[chain_index*TEMP_W+:TEMP_W] <= s_lg_temp[chain_index*TEMP_W+:TEMP_W];
          hold_event_reg <= 1'b1;
        end else if (s_clear_valid && s_clear_chain == chain_index[CHAIN_W-1:0]) begin
          hold_reg[chain_index] <= 1'b0;
          held_reg[chain_index] <= 1'b0;
        end else if (hold_reg[chain_index] && hold_over[chain_index]) begin
          hold_reg[chain_index] <= 1'b0;
        end
      end
    end
  end

  // register words
  genvar chain;
  generate
    for (chain = 0; chain < NUM_CHAINS; chain = chain + 1) begin : g_word
      assign m_ch_temp[chain*32+:32] = {
        s_points[chain*POINTS+:POINTS],
        tset_reg[chain*TEMP_W+:TEMP_W],
        temp_reg[chain*TEMP_W+:TEMP_W]
      };
      assign m_ch_tstat[chain*32+:32] = {
        12'd0,
        hold_temp_reg[chain*TEMP_W+:TEMP_W],
        result_reg[chain*3+:3],
        held_reg[chain],
        hold_reg[chain],
        started_reg[chain],
        queued_reg[chain],
        due_reg[chain]
      };
    end
  endgenerate

  assign m_step_valid = step_valid_reg;
  assign m_step_chain = step_chain_reg;
  assign m_step_gen   = step_gen_reg;
  // the registered check is a cycle old, so the settings that drop a step are also taken live
  assign m_elig       = elig_reg & s_ch_temp_en & ~s_ch_adapt_en;
  assign m_temp       = temp_reg;
  assign m_tset       = tset_reg;
  assign m_cap_temp   = cap_temp_reg;
  assign m_hold_event = hold_event_reg;
  assign m_step_block = started_reg;

endmodule
