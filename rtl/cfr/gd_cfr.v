`include "gd_defs.vh"

module gd_cfr (
    input wire clk,
    input wire rst_n,

    // chain input, after the top's input register
    input wire                s_valid,
    input wire [`GD_IQ_W-1:0] s_data,
    input wire                s_commit,
    input wire                s_commit_notice,
    input wire                s_bnd,

    // active settings
    input wire        s_cfr_en,
    input wire [15:0] s_thr1,
    input wire [15:0] s_thr2,
    input wire [ 1:0] s_win1,
    input wire [ 1:0] s_win2,
    input wire [15:0] s_clip_level,

    // working complex pulse tables of the chain's group
    input wire [`GD_CPULSE_BITS-1:0] s_pulse1,
    input wire [`GD_CPULSE_BITS-1:0] s_pulse2,

    // clipped sample and its clamped envelope
    output wire [ `GD_IQ_W-1:0] m_data,
    output wire [`GD_ENV_W-1:0] m_env,

    // events
    output wire       m_clip_hit,
    output wire [1:0] m_ovf,

    // cancellation energy of the last ended slot, {stage 2, stage 1}
    output wire [63:0] m_cancel
);

  wire [`GD_IQ_W-1:0] stage1_data;
  wire                stage1_notice;
  wire                stage1_commit;
  wire                stage1_bnd;
  wire [`GD_IQ_W-1:0] stage2_data;
  // nothing after stage 2 needs the notice
  /* verilator lint_off UNUSEDSIGNAL */
  wire                stage2_notice;
  wire                stage2_bnd;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                stage2_commit;

  // samples of cycles without valid are zero
  wire [`GD_IQ_W-1:0] data = s_valid ? s_data : {`GD_IQ_W{1'b0}};

  gd_cfr_stage u_stage1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_data  (data),
      .s_notice(s_commit_notice),
      .s_commit(s_commit),
      .s_bnd   (s_bnd),
      .s_cfr_en(s_cfr_en),
      .s_thr   (s_thr1),
      .s_win   (s_win1),
      .s_pulse (s_pulse1),
      .m_data  (stage1_data),
      .m_notice(stage1_notice),
      .m_commit(stage1_commit),
      .m_bnd   (stage1_bnd),
      .m_ovf   (m_ovf[0]),
      .m_cancel(m_cancel[31:0])
  );

  gd_cfr_stage u_stage2 (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_data  (stage1_data),
      .s_notice(stage1_notice),
      .s_commit(stage1_commit),
      .s_bnd   (stage1_bnd),
      .s_cfr_en(s_cfr_en),
      .s_thr   (s_thr2),
      .s_win   (s_win2),
      .s_pulse (s_pulse2),
      .m_data  (stage2_data),
      .m_notice(stage2_notice),
      .m_commit(stage2_commit),
      .m_bnd   (stage2_bnd),
      .m_ovf   (m_ovf[1]),
      .m_cancel(m_cancel[63:32])
  );

  gd_cfr_clip u_clip (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_data      (stage2_data),
      .s_commit    (stage2_commit),
      .s_cfr_en    (s_cfr_en),
      .s_clip_level(s_clip_level),
      .m_env       (m_env),
      .m_data      (m_data),
      .m_clip_hit  (m_clip_hit)
  );

endmodule
