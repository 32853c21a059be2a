module gd_solve_store #(
    parameter NUM_BANKS = 8,
    parameter WORD_W    = 122
) (
    input wire clk,
    input wire rst_n,

    // drain from the lanes
    input wire                        s_wr_en,
    input wire [                 6:0] s_wr_addr,
    input wire [NUM_BANKS*WORD_W-1:0] s_wr_data,

    // entry read, three cycles
    input  wire              s_rd_en,
    input  wire [       9:0] s_rd_entry,
    output wire              m_rd_valid,
    output wire [WORD_W-1:0] m_rd_data
);

  localparam DEPTH = 112;
  localparam CHAIN_LEN = 16;

  // entry to bank and drain position: lane = entry[6:0], step = entry[9:7]
  reg       rd_en_reg;
  reg [2:0] rd_bank_reg;
  reg [6:0] rd_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) rd_en_reg <= 1'b0;
    else rd_en_reg <= s_rd_en;
    rd_bank_reg <= s_rd_entry[6:4];
    rd_addr_reg <= 7'd7 * (CHAIN_LEN - 1 - {3'd0, s_rd_entry[3:0]}) + {4'd0, s_rd_entry[9:7]};
  end

  wire [NUM_BANKS*WORD_W-1:0] bank_data;

  // One-port banks, because the drain writes the store only while the factorization, which
  // reads it, is idle.
  genvar bank;
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank
      gd_ram_1rw #(
          .WIDTH (WORD_W),
          .DEPTH (DEPTH),
          .ADDR_W(7)
      ) u_ram (
          .clk    (clk),
          .s_en   (s_wr_en || (rd_en_reg && rd_bank_reg == bank)),
          .s_we   (s_wr_en),
          .s_addr (s_wr_en ? s_wr_addr : rd_addr_reg),
          .s_wdata(s_wr_data[bank*WORD_W+:WORD_W]),
          .m_rdata(bank_data[bank*WORD_W+:WORD_W])
      );
    end
  endgenerate

  // bank select
  reg              data_en_reg;
  reg [       2:0] data_bank_reg;
  reg              out_valid_reg;
  reg [WORD_W-1:0] out_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      data_en_reg   <= 1'b0;
      out_valid_reg <= 1'b0;
    end else begin
      data_en_reg   <= rd_en_reg;
      out_valid_reg <= data_en_reg;
    end
    data_bank_reg <= rd_bank_reg;
    out_data_reg  <= bank_data[data_bank_reg*WORD_W+:WORD_W];
  end

  assign m_rd_valid = out_valid_reg;
  assign m_rd_data  = out_data_reg;

endmodule
