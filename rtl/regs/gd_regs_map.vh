`ifndef GD_REGS_MAP_VH
`define GD_REGS_MAP_VH

// write targets
`define GD_WR_W 5
`define GD_WR_NONE 5'd0
`define GD_WR_COMMIT 5'd1
`define GD_WR_CFR_THR1 5'd2
`define GD_WR_CFR_THR2 5'd3
`define GD_WR_CFR_WIN 5'd4
`define GD_WR_CLIP_LEVEL 5'd5
`define GD_WR_OBS_CTRL 5'd6
`define GD_WR_OBS_SETTLE 5'd7
`define GD_WR_OBS_CDELAY 5'd8
`define GD_WR_SOLVE_CTRL 5'd9
`define GD_WR_SOLVE_MIN_DRIVE 5'd10
`define GD_WR_SOLVE_COEF_BOUND 5'd11
`define GD_WR_GUARD_MARGIN 5'd12
`define GD_WR_GUARD_PWR_LIMIT 5'd13
`define GD_WR_GUARD_SAT_LIMIT 5'd14
`define GD_WR_GUARD_CLIP_LIMIT 5'd15
`define GD_WR_DMA_ADDR 5'd16
`define GD_WR_DMA_LEN 5'd17
`define GD_WR_DMA_CMD 5'd18
`define GD_WR_IRQ_STATUS 5'd19
`define GD_WR_IRQ_ENABLE 5'd20
`define GD_WR_PULSE1 5'd21
`define GD_WR_PULSE2 5'd22
`define GD_WR_CH_CTRL 5'd23
`define GD_WR_CH_ENV 5'd24
`define GD_WR_CH_CMD 5'd25
`define GD_WR_TEMP_GRID 5'd26
`define GD_WR_TEMP_HYST 5'd27
`define GD_WR_CFR_SHAPE 5'd28
`define GD_WR_CAR_CTRL 5'd29
`define GD_WR_CAR_FREQ 5'd30
`define GD_WR_CAR_WEIGHT 5'd31

// how an access is answered
`define GD_CLASS_W 3
`define GD_CLASS_NOW 3'd0
`define GD_CLASS_CHAIN 3'd1
`define GD_CLASS_STAT 3'd2
`define GD_CLASS_TEMP 3'd3
`define GD_CLASS_CANCEL 3'd4

// chain words
`define GD_WORD_CH_CTRL 4'd0
`define GD_WORD_CH_ENV 4'd1
`define GD_WORD_CH_CMD 4'd2
`define GD_WORD_CH_STATUS 4'd3
`define GD_WORD_CH_ERR 4'd4
`define GD_WORD_CH_CLIP 4'd5
`define GD_WORD_CH_SAT 4'd6
`define GD_WORD_CH_OVF 4'd7
`define GD_WORD_CH_POWER 4'd8
`define GD_WORD_CH_UPDATES 4'd9
`define GD_WORD_CH_OBS 4'd10
`define GD_WORD_CH_TEMP 4'd11
`define GD_WORD_CH_TSTAT 4'd12
`define GD_WORD_CH_CANCEL1 4'd13
`define GD_WORD_CH_CANCEL2 4'd14

// CH_CTRL fields
`define GD_CTRL_W 5
`define GD_CTRL_ENABLE 0
`define GD_CTRL_CFR_EN 1
`define GD_CTRL_DPD_EN 2
`define GD_CTRL_ADAPT_EN 3
`define GD_CTRL_TEMP_EN 4

// chain view {active dpd_en, nbr_b, nbr_a, shift, ctrl}
`define GD_VIEW_W 19
`define GD_VIEW_SHIFT 5
`define GD_VIEW_NBR_A 8
`define GD_VIEW_NBR_B 13
`define GD_VIEW_DPD_ACTIVE 18

// carrier settings {weight, freq, proto, enable}, one word per carrier
`define GD_CAR_W 58
`define GD_CAR_ENABLE 0
`define GD_CAR_PROTO 1
`define GD_CAR_FREQ 2
`define GD_CAR_WEIGHT 26

`endif
