module gd_ram_1rw_tile #(
    parameter KIND   = 8,
    parameter WIDTH  = 39,
    parameter ADDR_W = 11
) (
    input               clk,
    input               s_en,
    input               s_we,
    input  [ADDR_W-1:0] s_addr,
    input  [ WIDTH-1:0] s_wdata,
    output [ WIDTH-1:0] m_rdata
);

  localparam KIND_64X21 = 0;
  localparam KIND_64X25 = 1;
  localparam KIND_64X28 = 2;
  localparam KIND_64X256 = 3;
  localparam KIND_128X64 = 4;
  localparam KIND_256X32 = 5;
  localparam KIND_256X34 = 6;
  localparam KIND_256X256 = 7;
  localparam KIND_2048X39 = 8;

  generate
    case (KIND)
      KIND_64X21: begin : g_64x21
        fakeram7_64x21 u_macro (
            .clk   (clk),
            .ce_in (s_en),
            .we_in (s_we),
            .addr_in(s_addr),
            .wd_in (s_wdata),
            .rd_out(m_rdata)
        );
      end
      KIND_64X25: begin : g_64x25
        fakeram7_64x25 u_macro (
            .clk   (clk),
            .ce_in (s_en),
            .we_in (s_we),
            .addr_in(s_addr),
            .wd_in (s_wdata),
            .rd_out(m_rdata)
        );
      end
      KIND_64X28: begin : g_64x28
        fakeram7_64x28 u_macro (
            .clk   (clk),
            .ce_in (s_en),
            .we_in (s_we),
            .addr_in(s_addr),
            .wd_in (s_wdata),
            .rd_out(m_rdata)
        );
      end
      KIND_64X256: begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk   (clk),
            .ce_in (s_en),
            .we_in (s_we),
            .addr_in(s_addr),
            .wd_in (s_wdata),
            .rd_out(m_rdata)
        );
      end
      KIND_128X64: begin : g_128x64
        fakeram7_128x64 u_macro (
            .clk   (clk),
            .ce_in (s_en),
            .we_in (s_we),
            .addr_in(s_addr),
            .wd_in (s_wdata),
            .rd_out(m_rdata)
        );
      end
      KIND_256X32: begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk   (clk),
            .ce_in (s_en),
            .we_in (s_we),
            .addr_in(s_addr),
            .wd_in (s_wdata),
            .rd_out(m_rdata)
        );
      end
      KIND_256X34: begin : g_256x34
        fakeram7_256x34 u_macro (
            .clk   (clk),
            .ce_in (s_en),
            .we_in (s_we),
            .addr_in(s_addr),
            .wd_in (s_wdata),
            .rd_out(m_rdata)
        );
      end
      KIND_256X256: begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk   (clk),
            .ce_in (s_en),
            .we_in (s_we),
            .addr_in(s_addr),
            .wd_in (s_wdata),
            .rd_out(m_rdata)
        );
      end
      KIND_2048X39: begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk   (clk),
            .ce_in (s_en),
            .we_in (s_we),
            .addr_in(s_addr),
            .wd_in (s_wdata),
            .rd_out(m_rdata)
        );
      end
    endcase
  endgenerate

endmodule
