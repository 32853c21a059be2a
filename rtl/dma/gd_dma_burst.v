module gd_dma_burst #(
    parameter COUNT_W = 13
) (
    input  wire [        7:0] s_page_beat,
    input  wire [COUNT_W-1:0] s_remaining,
    output wire [        4:0] m_beats
);

  localparam [8:0] PAGE_BEATS = 9'd256;
  localparam [4:0] MAX_BEATS = 5'd16;

  // beats left before the 4 KiB boundary, 1 to 256
  wire [8:0] to_boundary = PAGE_BEATS - {1'b0, s_page_beat};

  wire remaining_small = s_remaining < {{(COUNT_W - 5) {1'b0}}, MAX_BEATS};
  wire [4:0] capped = remaining_small ? s_remaining[4:0] : MAX_BEATS;

  assign m_beats = (to_boundary < {4'd0, capped}) ? to_boundary[4:0] : capped;

endmodule
