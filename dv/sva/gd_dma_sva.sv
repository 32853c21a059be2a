module gd_dma_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         s_cmd_valid,
    input logic         s_cmd_ready,
    input logic         m_img_valid,
    input logic         m_img_ready,
    input logic [ 63:0] m_img_coef,
    input logic         m_img_last,
    input logic         m_tld_valid,
    input logic         m_tld_ready,
    input logic [  5:0] m_tld_chain,
    input logic [  2:0] m_tld_point,
    input logic [ 63:0] m_tld_coef,
    input logic         m_tld_last,
    input logic         m_tex_valid,
    input logic         m_tex_ready,
    input logic [  5:0] m_tex_chain,
    input logic [  2:0] m_tex_point,
    input logic [  3:0] m_axi_awid,
    input logic [ 31:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  1:0] m_axi_awburst,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [127:0] m_axi_wdata,
    input logic [ 15:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [  3:0] m_axi_arid,
    input logic [ 31:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic [  2:0] m_axi_arsize,
    input logic [  1:0] m_axi_arburst,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    input logic         m_axi_rlast
);

  localparam int MAX_OUTSTANDING = 4;
  localparam int MAX_BEATS = 16;
  localparam int PAGE_BYTES = 4096;
  localparam int BEAT_BYTES = 16;

  wire aw_take = m_axi_awvalid && m_axi_awready;
  wire w_take = m_axi_wvalid && m_axi_wready;
  wire b_take = m_axi_bvalid && m_axi_bready;
  wire ar_take = m_axi_arvalid && m_axi_arready;
  wire r_end = m_axi_rvalid && m_axi_rready && m_axi_rlast;

  // nothing valid or ready in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready && !m_axi_arvalid && !m_axi_rready);

  a_reset_ports :
  assert property (@(posedge clk) !rst_n |=> !s_cmd_ready && !m_img_valid);

  a_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(
      {m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready}
  ));

  // valid held with a stable payload until ready
  a_aw_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n && m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ));

  a_w_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n && m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  a_ar_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n && m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ));

  a_img_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n && m_img_valid && !m_img_ready |=>
      m_img_valid && $stable(
      {m_img_coef, m_img_last}
  ));

  a_tld_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n && m_tld_valid && !m_tld_ready |=>
      m_tld_valid && $stable(
      {m_tld_chain, m_tld_point, m_tld_coef, m_tld_last}
  ));

  // a point read request is never withdrawn, because its words come without a stall
  a_tex_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rst_n && m_tex_valid && !m_tex_ready |=>
      m_tex_valid && $stable(
      {m_tex_chain, m_tex_point}
  ));

  a_load_one_target :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !(m_img_valid && m_tld_valid));

  // burst shape
  a_aw_shape :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) m_axi_awvalid |->
      m_axi_awid == 0 && m_axi_awsize == 3'd4 && m_axi_awburst == 2'b01 &&
      m_axi_awlen < MAX_BEATS && m_axi_awaddr[3:0] == 0 &&
      m_axi_awaddr[11:0] + (m_axi_awlen + 1) * BEAT_BYTES <= PAGE_BYTES);

  a_ar_shape :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) m_axi_arvalid |->
      m_axi_arid == 0 && m_axi_arsize == 3'd4 && m_axi_arburst == 2'b01 &&
      m_axi_arlen < MAX_BEATS && m_axi_araddr[3:0] == 0 &&
      m_axi_araddr[11:0] + (m_axi_arlen + 1) * BEAT_BYTES <= PAGE_BYTES);

  a_w_strobes :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) m_axi_wvalid |-> &m_axi_wstrb);

  // outstanding bursts
  int writes_open;
  int reads_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_open <= 0;
      reads_open  <= 0;
    end else begin
      writes_open <= writes_open + int'(aw_take) - int'(b_take);
      reads_open  <= reads_open + int'(ar_take) - int'(r_end);
    end
  end

  a_writes_open :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) writes_open <= MAX_OUTSTANDING);

  a_reads_open :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) reads_open <= MAX_OUTSTANDING);

  a_no_stray_b :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) b_take |-> writes_open > 0);

  // every write burst carries awlen + 1 beats with wlast on the final one
  int aw_lengths[$];
  int w_lengths[$];
  int w_count;
  bit length_mismatch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_lengths.delete();
      w_lengths.delete();
      w_count <= 0;
      length_mismatch <= 1'b0;
    end else begin
      if (aw_take) aw_lengths.push_back(int'(m_axi_awlen) + 1);
      if (w_take) begin
        if (m_axi_wlast) begin
          w_lengths.push_back(w_count + 1);
          w_count <= 0;
        end else begin
          w_count <= w_count + 1;
        end
      end
      length_mismatch <= 1'b0;
      if (aw_lengths.size() > 0 && w_lengths.size() > 0) begin
        length_mismatch <= aw_lengths[0] != w_lengths[0];
        void'(aw_lengths.pop_front());
        void'(w_lengths.pop_front());
      end
    end
  end

  a_w_length :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !length_mismatch);

  a_w_burst_bounded :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) w_count < MAX_BEATS);

endmodule

bind gd_dma gd_dma_sva u_gd_dma_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_cmd_valid  (s_cmd_valid),
    .s_cmd_ready  (s_cmd_ready),
    .m_img_valid  (m_img_valid),
    .m_img_ready  (m_img_ready),
    .m_img_coef   (m_img_coef),
    .m_img_last   (m_img_last),
    .m_tld_valid  (m_tld_valid),
    .m_tld_ready  (m_tld_ready),
    .m_tld_chain  (m_tld_chain),
    .m_tld_point  (m_tld_point),
    .m_tld_coef   (m_tld_coef),
    .m_tld_last   (m_tld_last),
    .m_tex_valid  (m_tex_valid),
    .m_tex_ready  (m_tex_ready),
    .m_tex_chain  (m_tex_chain),
    .m_tex_point  (m_tex_point),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_rlast  (m_axi_rlast)
);
