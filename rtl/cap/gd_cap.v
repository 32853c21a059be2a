`include "gd_defs.vh"

module gd_cap (
    input wire clk,
    input wire rst_n,

    // settings
    input wire [`GD_CDELAY_W-1:0] s_cdelay,

    // capture control
    input  wire                      s_start,
    input  wire [   `GD_CHAIN_W-1:0] s_chain,
    input  wire [`GD_BANK_GEN_W-1:0] s_gen,
    input  wire [               1:0] s_nbr_live,
    input  wire [     `GD_ENV_W-1:0] s_env_max,
    input  wire                      s_abort,
    output wire                      m_free,
    output wire                      m_done,

    // streams at one sample index
    input wire [`GD_IQ_W-1:0] s_ref_x,
    input wire [`GD_IQ_W-1:0] s_ref_y,
    input wire [`GD_IQ_W-1:0] s_ref_a,
    input wire [`GD_IQ_W-1:0] s_ref_b,
    input wire                s_ref_clip,
    input wire [`GD_IQ_W-1:0] s_obs_data,

    // held capture
    output wire [   `GD_CHAIN_W-1:0] m_chain,
    output wire [`GD_BANK_GEN_W-1:0] m_gen,
    output wire [               1:0] m_nbr_live,
    output wire [     `GD_ENV_W-1:0] m_env_max,

    // aligner read port
    input  wire                      s_rd_en,
    input  wire [`GD_CAP_ADDR_W-1:0] s_rd_ref_addr,
    input  wire [`GD_CAP_ADDR_W-1:0] s_rd_obs_addr,
    output wire [    4*`GD_IQ_W-1:0] m_rd_ref,
    output wire                      m_rd_clip,
    output wire [      `GD_IQ_W-1:0] m_rd_obs,
    input  wire                      s_release,

    // export port
    input  wire                    s_exp_lock,
    output wire                    m_exp_granted,
    input  wire                    s_exp_rd_en,
    input  wire [`GD_CAP_ADDR_W:0] s_exp_addr,
    output wire [  4*`GD_IQ_W-1:0] m_exp_data
);

  localparam ADDR_W = `GD_CAP_ADDR_W;
  localparam COUNT_W = ADDR_W + 1;
  localparam REF_W = 4 * `GD_IQ_W;
  localparam WORD_W = REF_W + 1;
  localparam [COUNT_W-1:0] CAP_LEN = `GD_CAP_LEN;
  localparam [ADDR_W-1:0] ADDR_LAST = {ADDR_W{1'b1}};
  localparam METADATA_W = 64;

  // states
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] STATE_IDLE = 2'd0;
  localparam [STATE_W-1:0] STATE_CAPTURE = 2'd1;
  localparam [STATE_W-1:0] STATE_FINISH = 2'd2;
  localparam [STATE_W-1:0] STATE_HELD = 2'd3;

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;
  reg [`GD_CDELAY_W-1:0] cdelay_reg;
  reg [`GD_CDELAY_W-1:0] cdelay_next;
  reg done_reg;
  reg done_next;
  reg granted_reg;
  reg ready_reg;
  reg exp_obs_reg;

  reg [`GD_CHAIN_W-1:0] chain_reg;
  reg [`GD_BANK_GEN_W-1:0] gen_reg;
  reg [1:0] nbr_live_reg;
  reg [`GD_ENV_W-1:0] env_max_reg;

  // write side, one cycle behind the ports
  reg ref_we_reg;
  reg ref_we_next;
  reg [ADDR_W-1:0] ref_waddr_reg;
  reg [WORD_W-1:0] ref_wdata_reg;
  reg obs_we_reg;
  reg obs_we_next;
  reg [ADDR_W-1:0] obs_waddr_reg;
  reg [`GD_IQ_W-1:0] obs_wdata_reg;

  wire free = ready_reg && (state_reg == STATE_IDLE) && !s_exp_lock;
  wire start = free && s_start;
  wire active = start || (state_reg == STATE_CAPTURE);
  wire [COUNT_W-1:0] cycle = (state_reg == STATE_CAPTURE) ? count_reg : {COUNT_W{1'b0}};
  wire [`GD_CDELAY_W-1:0] delay = (state_reg == STATE_CAPTURE) ? cdelay_reg : s_cdelay;
  wire [ADDR_W-1:0] obs_index = cycle[ADDR_W-1:0] - {{(ADDR_W - `GD_CDELAY_W) {1'b0}}, delay};
  wire obs_started = cycle >= {{(COUNT_W - `GD_CDELAY_W) {1'b0}}, delay};
  wire ref_take = active && (cycle < CAP_LEN);
  wire obs_take = active && obs_started;
  wire obs_last = obs_take && (obs_index == ADDR_LAST);

  always @(*) begin
    state_next  = state_reg;
    count_next  = count_reg;
    cdelay_next = cdelay_reg;
    done_next   = 1'b0;
    ref_we_next = ref_take;
    obs_we_next = obs_take;

    case (state_reg)
      STATE_IDLE: begin
        if (start) begin
          state_next  = STATE_CAPTURE;
          count_next  = {{(COUNT_W - 1) {1'b0}}, 1'b1};
          cdelay_next = s_cdelay;
        end
      end

      STATE_CAPTURE: begin
        count_next = count_reg + 1'b1;
        if (s_abort) begin
          state_next  = STATE_IDLE;
          ref_we_next = 1'b0;
          obs_we_next = 1'b0;
        end else if (obs_last) begin
          state_next = STATE_FINISH;
        end
      end

      // the last observation word is written here, and an abort can still drop it
      STATE_FINISH: begin
        if (s_abort) begin
          state_next = STATE_IDLE;
        end else begin
          state_next = STATE_HELD;
          done_next  = 1'b1;
        end
      end

      default: begin
        if (s_release) begin
          state_next = STATE_IDLE;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg    <= STATE_IDLE;
      count_reg    <= {COUNT_W{1'b0}};
      cdelay_reg   <= {`GD_CDELAY_W{1'b0}};
      done_reg     <= 1'b0;
      granted_reg  <= 1'b0;
      ready_reg    <= 1'b0;
      ref_we_reg   <= 1'b0;
      obs_we_reg   <= 1'b0;
      chain_reg    <= {`GD_CHAIN_W{1'b0}};
      gen_reg      <= {`GD_BANK_GEN_W{1'b0}};
      nbr_live_reg <= 2'b00;
      env_max_reg  <= {`GD_ENV_W{1'b0}};
    end else begin
      state_reg   <= state_next;
      count_reg   <= count_next;
      cdelay_reg  <= cdelay_next;
      done_reg    <= done_next;
      granted_reg <= s_exp_lock && (granted_reg || (state_reg == STATE_IDLE));
      ready_reg   <= 1'b1;
      ref_we_reg  <= ref_we_next;
      obs_we_reg  <= obs_we_next;
      if (start) begin
        chain_reg    <= s_chain;
        gen_reg      <= s_gen;
        nbr_live_reg <= s_nbr_live;
        env_max_reg  <= s_env_max;
      end
    end
  end

  always @(posedge clk) begin
    ref_waddr_reg <= cycle[ADDR_W-1:0];
    ref_wdata_reg <= {s_ref_clip, s_ref_b, s_ref_a, s_ref_y, s_ref_x};
    obs_waddr_reg <= obs_index;
    obs_wdata_reg <= s_obs_data;
  end

  // read side
  wire              held_read = (state_reg == STATE_HELD) && s_rd_en;
  wire              exp_read = granted_reg && s_exp_rd_en;
  wire [ADDR_W-1:0] ref_raddr = held_read ? s_rd_ref_addr : s_exp_addr[ADDR_W-1:0];
  wire [ADDR_W-1:0] obs_raddr = held_read ? s_rd_obs_addr : s_exp_addr[ADDR_W-1:0];
  wire              read = held_read || exp_read;

  always @(posedge clk) begin
    if (!rst_n) begin
      exp_obs_reg <= 1'b0;
    end else if (exp_read) begin
      exp_obs_reg <= s_exp_addr[ADDR_W];
    end
  end

  // marks a buffer whose last capture completed, for the export trailer
  reg complete_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      complete_reg <= 1'b0;
    end else if (start) begin
      complete_reg <= 1'b0;
    end else if (done_reg) begin
      complete_reg <= 1'b1;
    end
  end

  // memories, the clip hit rides above the four reference streams in one word
  wire [  WORD_W-1:0] ref_rdata;
  wire [`GD_IQ_W-1:0] obs_rdata;

  gd_ram_1rw #(
      .WIDTH (WORD_W),
      .DEPTH (`GD_CAP_LEN),
      .ADDR_W(ADDR_W)
  ) u_ref_ram (
      .clk    (clk),
      .s_en   (ref_we_reg || read),
      .s_we   (ref_we_reg),
      .s_addr (ref_we_reg ? ref_waddr_reg : ref_raddr),
      .s_wdata(ref_wdata_reg),
      .m_rdata(ref_rdata)
  );

  gd_ram_1rw #(
      .WIDTH (`GD_IQ_W),
      .DEPTH (`GD_CAP_LEN),
      .ADDR_W(ADDR_W)
  ) u_obs_ram (
      .clk    (clk),
      .s_en   (obs_we_reg || read),
      .s_we   (obs_we_reg),
      .s_addr (obs_we_reg ? obs_waddr_reg : obs_raddr),
      .s_wdata(obs_wdata_reg),
      .m_rdata(obs_rdata)
  );

  // An observation read also returns the clip hit of its index and the capture's metadata, so
  // the export needs no wider read port for its clip and trailer beats.
  wire [METADATA_W-1:0] exp_metadata = {
    1'b0,
    env_max_reg,
    7'd0,
    complete_reg,
    6'd0,
    nbr_live_reg,
    gen_reg,
    {(8 - `GD_CHAIN_W) {1'b0}},
    chain_reg
  };
  wire [REF_W-1:0] exp_obs_word = {
    exp_metadata, {(REF_W - METADATA_W - `GD_IQ_W - 1) {1'b0}}, ref_rdata[REF_W], obs_rdata
  };

  // outputs
  assign m_free = free;
  assign m_done = done_reg;
  assign m_chain = chain_reg;
  assign m_gen = gen_reg;
  assign m_nbr_live = nbr_live_reg;
  assign m_env_max = env_max_reg;
  assign m_rd_ref = ref_rdata[REF_W-1:0];
  assign m_rd_clip = ref_rdata[REF_W];
  assign m_rd_obs = obs_rdata;
  assign m_exp_granted = granted_reg;
  assign m_exp_data = exp_obs_reg ? exp_obs_word : ref_rdata[REF_W-1:0];

endmodule
