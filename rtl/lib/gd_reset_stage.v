module gd_reset_stage (
    input  wire clk,
    input  wire rst_n,
    output wire m_rst_n
);

  // Every stage of the tree loads the same value. The register is kept so that synthesis does
  // not join the stages back into one register with the fan-out of the whole die.
  (* keep *) reg rst_n_reg;

  // a plain copy, so that an unknown reset stays unknown in simulation
  always @(posedge clk) begin
    rst_n_reg <= rst_n;
  end

  assign m_rst_n = rst_n_reg;

endmodule
