`include "gd_defs.vh"

module gd_dma #(
    parameter NUM_OBS    = `GD_NUM_OBS,
    parameter NUM_CHAINS = `GD_NUM_CHAINS,
    parameter EXP_RD_LAT = 1
) (
    input wire clk,
    input wire rst_n,

    // command queue
    input  wire                        s_cmd_valid,
    output wire                        s_cmd_ready,
    input  wire [  `GD_DMA_KIND_W-1:0] s_cmd_kind,
    input  wire [     `GD_CHAIN_W-1:0] s_cmd_chain,
    input  wire [`GD_TEMP_POINT_W-1:0] s_cmd_point,
    input  wire [                31:0] s_cmd_addr,
    input  wire [                23:0] s_cmd_len,
    input  wire                        s_load_accept,
    input  wire [     `GD_CHAIN_W-1:0] s_load_chain,
    output wire [                 2:0] m_level,
    output wire                        m_busy,
    output wire                        m_error,
    output wire [                 7:0] m_done_count,
    output wire                        m_irq_done,
    output wire                        m_irq_error,

    // image to the builder
    output wire                       m_img_valid,
    input  wire                       m_img_ready,
    output wire [    `GD_CHAIN_W-1:0] m_img_chain,
    output wire [`GD_COEF_CPLX_W-1:0] m_img_coef,
    output wire                       m_img_last,

    // chains with an image or table load in transfer
    output wire [NUM_CHAINS-1:0] m_xfer,

    // table point load
    output wire                        m_tld_valid,
    input  wire                        m_tld_ready,
    output wire [     `GD_CHAIN_W-1:0] m_tld_chain,
    output wire [`GD_TEMP_POINT_W-1:0] m_tld_point,
    output wire [ `GD_COEF_CPLX_W-1:0] m_tld_coef,
    output wire                        m_tld_last,

    // table export, point reads and their words
    output wire                        m_tex_valid,
    input  wire                        m_tex_ready,
    output wire [     `GD_CHAIN_W-1:0] m_tex_chain,
    output wire [`GD_TEMP_POINT_W-1:0] m_tex_point,
    input  wire                        s_tex_valid,
    input  wire [ `GD_COEF_CPLX_W-1:0] s_tex_coef,
    input  wire                        s_tex_last,
    input  wire                        s_tex_point_valid,

    // capture export
    output wire [           NUM_OBS-1:0] m_exp_lock,
    input  wire [           NUM_OBS-1:0] s_exp_granted,
    output wire                          m_exp_rd_en,
    output wire [      `GD_CAP_ADDR_W:0] m_exp_addr,
    input  wire [4*`GD_IQ_W*NUM_OBS-1:0] s_exp_data,

    // metrics
    output wire                   m_met_req,
    output wire [`GD_CHAIN_W-1:0] m_met_chain,
    input  wire                   s_met_ack,
    input  wire [          127:0] s_met_data,

    // axi4 manager
    output wire [    `GD_AXI_ID_W-1:0] m_axi_awid,
    output wire [  `GD_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [                 7:0] m_axi_awlen,
    output wire [                 2:0] m_axi_awsize,
    output wire [                 1:0] m_axi_awburst,
    output wire                        m_axi_awlock,
    output wire [                 3:0] m_axi_awcache,
    output wire [                 2:0] m_axi_awprot,
    output wire [                 3:0] m_axi_awqos,
    output wire                        m_axi_awvalid,
    input  wire                        m_axi_awready,
    output wire [  `GD_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`GD_AXI_DATA_W/8-1:0] m_axi_wstrb,
    output wire                        m_axi_wlast,
    output wire                        m_axi_wvalid,
    input  wire                        m_axi_wready,
    input  wire [    `GD_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                 1:0] m_axi_bresp,
    input  wire                        m_axi_bvalid,
    output wire                        m_axi_bready,
    output wire [    `GD_AXI_ID_W-1:0] m_axi_arid,
    output wire [  `GD_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                 7:0] m_axi_arlen,
    output wire [                 2:0] m_axi_arsize,
    output wire [                 1:0] m_axi_arburst,
    output wire                        m_axi_arlock,
    output wire [                 3:0] m_axi_arcache,
    output wire [                 2:0] m_axi_arprot,
    output wire [                 3:0] m_axi_arqos,
    output wire                        m_axi_arvalid,
    input  wire                        m_axi_arready,
    input  wire [    `GD_AXI_ID_W-1:0] m_axi_rid,
    input  wire [  `GD_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                 1:0] m_axi_rresp,
    input  wire                        m_axi_rlast,
    input  wire                        m_axi_rvalid,
    output wire                        m_axi_rready
);

  localparam COUNT_W = 13;
  localparam BEAT_ADDR_W = `GD_AXI_ADDR_W - 4;
  localparam LEN_BEATS_W = 20;
  localparam KIND_W = `GD_DMA_KIND_W;
  localparam POINT_W = `GD_TEMP_POINT_W;
  localparam CMD_W = KIND_W + POINT_W + `GD_CHAIN_W + BEAT_ADDR_W + LEN_BEATS_W;
  localparam CMD_DEPTH = 4;
  localparam CMD_LEVEL_W = 3;

  // a capture export is 4,096 reference, 1,024 observation, 32 clip and one trailer beat
  localparam [COUNT_W-1:0] CAPTURE_BEATS = 13'd5153;
  localparam integer METRIC_COUNT = NUM_CHAINS;
  localparam [COUNT_W-1:0] METRIC_BEATS = METRIC_COUNT[COUNT_W-1:0];
  localparam integer TABLE_COUNT = `GD_TEMP_EXPORT_BEATS;
  localparam [COUNT_W-1:0] TABLE_BEATS = TABLE_COUNT[COUNT_W-1:0];

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] STATE_IDLE = 3'd0;
  localparam [STATE_W-1:0] STATE_DECODE = 3'd1;
  localparam [STATE_W-1:0] STATE_IMAGE = 3'd2;
  localparam [STATE_W-1:0] STATE_LOCK = 3'd3;
  localparam [STATE_W-1:0] STATE_EXPORT = 3'd4;
  localparam [STATE_W-1:0] STATE_FINISH = 3'd5;
  localparam [STATE_W-1:0] STATE_DRAIN = 3'd6;

  // command queue
  wire                   cmd_valid;
  wire                   cmd_pop;
  wire [      CMD_W-1:0] cmd_data;
  wire [CMD_LEVEL_W-1:0] cmd_level;

  gd_fifo #(
      .WIDTH  (CMD_W),
      .DEPTH  (CMD_DEPTH),
      .LEVEL_W(CMD_LEVEL_W)
  ) u_cmd_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(s_cmd_valid),
      .s_ready(s_cmd_ready),
      .s_data({
        s_cmd_kind, s_cmd_point, s_cmd_chain, s_cmd_addr[`GD_AXI_ADDR_W-1:4], s_cmd_len[23:4]
      }),
      .m_valid(cmd_valid),
      .m_ready(cmd_pop),
      .m_data(cmd_data),
      .level(cmd_level)
  );

  reg [STATE_W-1:0] state_reg;
  reg [KIND_W-1:0] kind_reg;
  reg [POINT_W-1:0] point_reg;
  reg [`GD_CHAIN_W-1:0] chain_reg;
  reg [BEAT_ADDR_W-1:0] addr_reg;
  reg [COUNT_W-1:0] beats_reg;
  reg [NUM_OBS-1:0] lock_reg;
  reg fail_reg;
  reg error_reg;
  reg [7:0] done_count_reg;
  reg irq_done_reg;
  reg irq_error_reg;
  reg rd_start_reg;
  reg wr_start_reg;

  wire [KIND_W-1:0] cmd_kind = cmd_data[CMD_W-1-:KIND_W];
  wire [POINT_W-1:0] cmd_point = cmd_data[CMD_W-KIND_W-1-:POINT_W];
  wire [`GD_CHAIN_W-1:0] cmd_chain = cmd_data[BEAT_ADDR_W+LEN_BEATS_W+:`GD_CHAIN_W];
  wire [BEAT_ADDR_W-1:0] cmd_beat_addr = cmd_data[LEN_BEATS_W+:BEAT_ADDR_W];
  wire [LEN_BEATS_W-1:0] cmd_len_beats = cmd_data[LEN_BEATS_W-1:0];

  wire [       COUNT_W-1:0] capture_beats = (cmd_len_beats > {7'd0, CAPTURE_BEATS}) ?
      CAPTURE_BEATS : cmd_len_beats[COUNT_W-1:0];

  assign cmd_pop = state_reg == STATE_IDLE && cmd_valid;

  wire                       table_load = kind_reg == `GD_DMA_TABLE_LOAD;
  wire                       table_export = kind_reg == `GD_DMA_TABLE_EXPORT;

  // engines
  wire                       rd_done;
  wire                       rd_error;
  wire                       wr_done;
  wire                       wr_error;
  wire [        COUNT_W-1:0] wr_granted;
  wire                       beat_valid;
  wire                       beat_ready;
  wire [ `GD_AXI_DATA_W-1:0] beat_data;
  wire                       ar_valid;
  wire                       r_ready;
  wire                       aw_valid;
  wire                       w_valid;
  wire                       b_ready;
  wire                       load_valid;
  wire                       load_ready;
  wire [    `GD_CHAIN_W-1:0] load_chain;
  wire [`GD_COEF_CPLX_W-1:0] load_coef;
  wire                       load_last;
  wire                       exp_beat_valid;
  wire [ `GD_AXI_DATA_W-1:0] exp_beat_data;
  wire                       table_beat_valid;
  wire [ `GD_AXI_DATA_W-1:0] table_beat_data;
  wire                       table_busy;

  gd_dma_rd u_rd (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_start    (rd_start_reg),
      .s_addr     (addr_reg),
      .s_chain    (chain_reg),
      .m_done     (rd_done),
      .m_error    (rd_error),
      .m_img_valid(load_valid),
      .m_img_ready(load_ready),
      .m_img_chain(load_chain),
      .m_img_coef (load_coef),
      .m_img_last (load_last),
      .m_arvalid  (ar_valid),
      .m_arready  (m_axi_arready),
      .m_araddr   (m_axi_araddr),
      .m_arlen    (m_axi_arlen),
      .m_rvalid   (m_axi_rvalid),
      .m_rready   (r_ready),
      .m_rdata    (m_axi_rdata),
      .m_rresp    (m_axi_rresp),
      .m_rlast    (m_axi_rlast)
  );

  gd_dma_wr #(
      .COUNT_W(COUNT_W)
  ) u_wr (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_start     (wr_start_reg),
      .s_addr      (addr_reg),
      .s_beats     (beats_reg),
      .m_done      (wr_done),
      .m_error     (wr_error),
      .m_granted   (wr_granted),
      .s_beat_valid(beat_valid),
      .s_beat_ready(beat_ready),
      .s_beat_data (beat_data),
      .m_awvalid   (aw_valid),
      .m_awready   (m_axi_awready),
      .m_awaddr    (m_axi_awaddr),
      .m_awlen     (m_axi_awlen),
      .m_wvalid    (w_valid),
      .m_wready    (m_axi_wready),
      .m_wdata     (m_axi_wdata),
      .m_wlast     (m_axi_wlast),
      .m_bvalid    (m_axi_bvalid),
      .m_bready    (b_ready),
      .m_bresp     (m_axi_bresp)
  );

  // A table export starts the capture exporter with no beats, so an export that a write error
  // left unfinished cannot read on while the table's beats are granted.
  wire [COUNT_W-1:0] exp_beats = table_export ? {COUNT_W{1'b0}} : beats_reg;

  gd_dma_exp #(
      .NUM_OBS(NUM_OBS),
      .COUNT_W(COUNT_W),
      .RD_LAT (EXP_RD_LAT)
  ) u_exp (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_start     (wr_start_reg),
      .s_metrics   (kind_reg == `GD_DMA_METRICS),
      .s_input     (chain_reg[0]),
      .s_beats     (exp_beats),
      .s_granted   (wr_granted),
      .m_exp_rd_en (m_exp_rd_en),
      .m_exp_addr  (m_exp_addr),
      .s_exp_data  (s_exp_data),
      .m_met_req   (m_met_req),
      .m_met_chain (m_met_chain),
      .s_met_ack   (s_met_ack),
      .s_met_data  (s_met_data),
      .m_beat_valid(exp_beat_valid),
      .m_beat_ready(beat_ready && !table_export),
      .m_beat_data (exp_beat_data)
  );

  gd_dma_table u_table (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_start          (wr_start_reg && table_export),
      .s_chain          (chain_reg),
      .s_stop           (wr_done),
      .m_busy           (table_busy),
      .m_tex_valid      (m_tex_valid),
      .m_tex_ready      (m_tex_ready),
      .m_tex_chain      (m_tex_chain),
      .m_tex_point      (m_tex_point),
      .s_tex_valid      (s_tex_valid),
      .s_tex_coef       (s_tex_coef),
      .s_tex_last       (s_tex_last),
      .s_tex_point_valid(s_tex_point_valid),
      .m_beat_valid     (table_beat_valid),
      .m_beat_ready     (beat_ready && table_export),
      .m_beat_data      (table_beat_data)
  );

  // a table export has the write engine to itself
  assign beat_valid  = table_export ? table_beat_valid : exp_beat_valid;
  assign beat_data   = table_export ? table_beat_data : exp_beat_data;

  // the staged set goes to the builder, or to the table for a point load
  assign m_img_valid = load_valid && !table_load;
  assign m_img_chain = load_chain;
  assign m_img_coef  = load_coef;
  assign m_img_last  = load_last;
  assign m_tld_valid = load_valid && table_load;
  assign m_tld_chain = load_chain;
  assign m_tld_point = point_reg;
  assign m_tld_coef  = load_coef;
  assign m_tld_last  = load_last;
  assign load_ready  = table_load ? m_tld_ready : m_img_ready;

  wire granted = |(s_exp_granted & lock_reg);

  // Image and table loads of every chain, queued or running, to the end of their command. A
  // load is shown from the cycle the register file completes its write, ahead of its command
  // and its queue entry.
  localparam TRACK = CMD_DEPTH + 1;

  reg [TRACK-1:0] track_load_reg;
  reg [`GD_CHAIN_W*TRACK-1:0] track_chain_reg;
  reg [CMD_LEVEL_W-1:0] track_count_reg;
  reg [TRACK-1:0] track_load_next;
  reg [`GD_CHAIN_W*TRACK-1:0] track_chain_next;
  reg [CMD_LEVEL_W-1:0] track_count_next;
  reg [NUM_CHAINS-1:0] xfer_next;
  reg [NUM_CHAINS-1:0] xfer_reg;
  reg [NUM_CHAINS-1:0] xfer_arrive;
  reg [NUM_CHAINS-1:0] xfer_accept;
  integer slot;
  integer chain_index;

  wire track_push = s_cmd_valid && s_cmd_ready;
  wire track_load = s_cmd_kind == `GD_DMA_IMAGE || s_cmd_kind == `GD_DMA_TABLE_LOAD;

  always @* begin
    track_load_next  = track_load_reg;
    track_chain_next = track_chain_reg;
    track_count_next = track_count_reg;
    if (state_reg == STATE_FINISH) begin
      track_load_next  = track_load_next >> 1;
      track_chain_next = track_chain_next >> `GD_CHAIN_W;
      track_count_next = track_count_next - 1'b1;
    end
    if (track_push) begin
      track_load_next[track_count_next] = track_load;
      track_chain_next[`GD_CHAIN_W*track_count_next+:`GD_CHAIN_W] = s_cmd_chain;
      track_count_next = track_count_next + 1'b1;
    end

    for (chain_index = 0; chain_index < NUM_CHAINS; chain_index = chain_index + 1) begin
      xfer_accept[chain_index] = s_load_accept && s_load_chain == chain_index[`GD_CHAIN_W-1:0];
      xfer_arrive[chain_index] = track_push && track_load &&
          s_cmd_chain == chain_index[`GD_CHAIN_W-1:0];
      xfer_next[chain_index] = 1'b0;
      for (slot = 0; slot < TRACK; slot = slot + 1) begin
        if (track_load_next[slot] &&
            track_chain_next[`GD_CHAIN_W*slot+:`GD_CHAIN_W] == chain_index[`GD_CHAIN_W-1:0]) begin
          xfer_next[chain_index] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      track_load_reg  <= {TRACK{1'b0}};
      track_chain_reg <= {(`GD_CHAIN_W * TRACK) {1'b0}};
      track_count_reg <= {CMD_LEVEL_W{1'b0}};
      xfer_reg        <= {NUM_CHAINS{1'b0}};
    end else begin
      track_load_reg  <= track_load_next;
      track_chain_reg <= track_chain_next;
      track_count_reg <= track_count_next;
      xfer_reg        <= xfer_next;
    end
  end

  // command sequence
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= STATE_IDLE;
      kind_reg       <= {KIND_W{1'b0}};
      point_reg      <= {POINT_W{1'b0}};
      chain_reg      <= {`GD_CHAIN_W{1'b0}};
      addr_reg       <= {BEAT_ADDR_W{1'b0}};
      beats_reg      <= {COUNT_W{1'b0}};
      lock_reg       <= {NUM_OBS{1'b0}};
      fail_reg       <= 1'b0;
      error_reg      <= 1'b0;
      done_count_reg <= 8'd0;
      irq_done_reg   <= 1'b0;
      irq_error_reg  <= 1'b0;
      rd_start_reg   <= 1'b0;
      wr_start_reg   <= 1'b0;
    end else begin
      irq_done_reg  <= 1'b0;
      irq_error_reg <= 1'b0;
      rd_start_reg  <= 1'b0;
      wr_start_reg  <= 1'b0;

      case (state_reg)
        STATE_IDLE: begin
          if (cmd_valid) begin
            kind_reg  <= cmd_kind;
            point_reg <= cmd_point;
            chain_reg <= cmd_chain;
            addr_reg  <= cmd_beat_addr;
            case (cmd_kind)
              `GD_DMA_METRICS: beats_reg <= METRIC_BEATS;
              `GD_DMA_TABLE_EXPORT: beats_reg <= TABLE_BEATS;
              default: beats_reg <= capture_beats;
            endcase
            fail_reg  <= 1'b0;
            state_reg <= STATE_DECODE;
          end
        end

        STATE_DECODE: begin
          case (kind_reg)
            `GD_DMA_IMAGE, `GD_DMA_TABLE_LOAD: begin
              rd_start_reg <= 1'b1;
              state_reg    <= STATE_IMAGE;
            end
            `GD_DMA_CAPTURE: begin
              if (beats_reg == {COUNT_W{1'b0}}) begin
                state_reg <= STATE_FINISH;
              end else begin
                lock_reg  <= (NUM_OBS > 1 && chain_reg[0]) ? {{(NUM_OBS - 1) {1'b0}}, 1'b1} << 1 :
                    {{(NUM_OBS - 1) {1'b0}}, 1'b1};
                state_reg <= STATE_LOCK;
              end
            end
            `GD_DMA_METRICS, `GD_DMA_TABLE_EXPORT: begin
              wr_start_reg <= 1'b1;
              state_reg    <= STATE_EXPORT;
            end
            default: state_reg <= STATE_FINISH;
          endcase
        end

        STATE_IMAGE: begin
          if (rd_done) begin
            fail_reg  <= rd_error;
            state_reg <= STATE_FINISH;
          end
        end

        STATE_LOCK: begin
          if (granted) begin
            wr_start_reg <= 1'b1;
            state_reg    <= STATE_EXPORT;
          end
        end

        STATE_EXPORT: begin
          if (wr_done) begin
            fail_reg  <= wr_error;
            state_reg <= table_export ? STATE_DRAIN : STATE_FINISH;
          end
        end

        // a point read that the table accepted is taken in full before the command ends
        STATE_DRAIN: begin
          if (!table_busy) begin
            state_reg <= STATE_FINISH;
          end
        end

        default: begin
          lock_reg       <= {NUM_OBS{1'b0}};
          error_reg      <= fail_reg;
          irq_done_reg   <= 1'b1;
          irq_error_reg  <= fail_reg;
          done_count_reg <= (done_count_reg == 8'hff) ? done_count_reg : done_count_reg + 1'b1;
          state_reg      <= STATE_IDLE;
        end
      endcase
    end
  end

  assign m_level       = cmd_level;
  assign m_busy        = state_reg != STATE_IDLE;
  assign m_error       = error_reg;
  assign m_done_count  = done_count_reg;
  assign m_irq_done    = irq_done_reg;
  assign m_irq_error   = irq_error_reg;
  assign m_exp_lock    = lock_reg;
  assign m_xfer        = xfer_reg | xfer_arrive | xfer_accept;

  // handshake outputs are held low from the first reset cycle on
  assign m_axi_awvalid = aw_valid && rst_n;
  assign m_axi_wvalid  = w_valid && rst_n;
  assign m_axi_bready  = b_ready && rst_n;
  assign m_axi_arvalid = ar_valid && rst_n;
  assign m_axi_rready  = r_ready && rst_n;

  assign m_axi_awid    = {`GD_AXI_ID_W{1'b0}};
  assign m_axi_awsize  = 3'd4;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = 4'd0;
  assign m_axi_awprot  = 3'd0;
  assign m_axi_awqos   = 4'd0;
  assign m_axi_wstrb   = {(`GD_AXI_DATA_W / 8) {1'b1}};
  assign m_axi_arid    = {`GD_AXI_ID_W{1'b0}};
  assign m_axi_arsize  = 3'd4;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = 4'd0;
  assign m_axi_arprot  = 3'd0;
  assign m_axi_arqos   = 4'd0;

  // responses carry id 0 only, and commands are 16-byte aligned
  wire unused_inputs = &{1'b0, m_axi_bid, m_axi_rid, s_cmd_addr[3:0], s_cmd_len[3:0]};

endmodule
