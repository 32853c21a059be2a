`ifndef GD_DEFS_VH
`define GD_DEFS_VH

// build variant
`ifndef GD_NUM_CHAINS
`define GD_NUM_CHAINS 64
`endif
`ifndef GD_NUM_OBS
`define GD_NUM_OBS 1
`endif

// samples
`define GD_SAMPLE_W 16
`define GD_IQ_W 32
`define GD_ENV_W 31
`define GD_ENV_MAX 31'h7fffffff
`define GD_CHAIN_W 6

// pipeline latency, input port to output port
`define GD_LAT_TOTAL 96
`define GD_LAT_IN 1
`define GD_LAT_CFR_STAGE 40
`define GD_LAT_CFR_DATA 86
`define GD_LAT_CFR_ENV 83
`define GD_LAT_NBR 1
`define GD_LAT_ACT 7
`define GD_LAT_OUT 1
`define GD_ACT_ENV_LEAD 3

// reset tree, stages from rst_n to every register
`define GD_RESET_DELAY 2

// slot boundary
`define GD_BND_ADVANCE 32
`define GD_BND_NOTICE 31
`define GD_COMMIT_HOLD 136
`define GD_GEN_W 16

// cfr
`define GD_NUM_ALLOC 8
`define GD_PULSE_TAPS 64
`define GD_PULSE_HALF 32
`define GD_PULSE_STORED 33
`define GD_PULSE_W 16
`define GD_PULSE_BITS 528
`define GD_CPULSE_BITS 1056
`define GD_CANCEL_RD_LAT 4
`define GD_SHAPE_TAG_W 4
`define GD_WIN_1 2'd0
`define GD_WIN_3 2'd1
`define GD_WIN_5 2'd2

// noise-shaped pulse
`define GD_NUM_CARRIERS 4
`define GD_CARRIER_W 2
`define GD_CAR_FREQ_W 24
`define GD_SHAPE_CYCLES 272

// rsqrt table
`define GD_RSQRT_MANT_W 18
`define GD_RSQRT_EXP_W 4

// actuator and banks
`define GD_NUM_BRANCH 16
`define GD_BRANCH_W 4
`define GD_LUT_ENTRIES 64
`define GD_LUT_IDX_W 6
`define GD_LUT_FRAC_W 10
`define GD_LUT_WORD_W 64
`define GD_LUT_VAL_W 16
`define GD_BANK_W 2
`define GD_BANK_ADDR_W 8
`define GD_BANK_DEPTH 192
`define GD_BANK_GEN_W 8
`define GD_ROLES_W 6
`define GD_SHIFT_W 3
`define GD_NBR_OFS_W 5

// shadow states of a chain's bank
`define GD_SHADOW_EMPTY 2'd0
`define GD_SHADOW_BUILDING 2'd1
`define GD_SHADOW_READY 2'd2

// coefficients
`define GD_NUM_COEF 40
`define GD_COEF_IDX_W 6
`define GD_COEF_W 32
`define GD_COEF_CPLX_W 64
`define GD_COEF_ONE 32'h01000000
`define GD_POWER_W 18
`define GD_NUM_ORDER 7

// lut builder job kinds
`define GD_JOB_UPDATE 2'd0
`define GD_JOB_INIT 2'd1
`define GD_JOB_IMAGE 2'd2
`define GD_JOB_STEP 2'd3

// observation and capture
`define GD_CAP_LEN 4096
`define GD_CAP_ADDR_W 12
`define GD_ALIGN_LEN 3840
`define GD_ALIGN_START 128
`define GD_NUM_LAGS 128
`define GD_SETTLE_W 16
`define GD_CDELAY_W 8
`define GD_ERR_W 16
`define GD_EXP_W 5
`define GD_OBS_RETRY 2

// update count of a coefficient set since init, for the acquisition steps
`define GD_ACQ_W 3
`define GD_ACQ_MAX 3'd7

// solver result codes
`define GD_RES_NONE 3'd0
`define GD_RES_UPDATED 3'd1
`define GD_RES_LOW_DRIVE 3'd2
`define GD_RES_RANK 3'd3
`define GD_RES_BOUND 3'd4
`define GD_RES_STALE 3'd5
`define GD_RES_SKIPPED 3'd6
`define GD_RES_SUPERSEDED 3'd7

// interrupt causes
`define GD_IRQ_W 9
`define GD_IRQ_FAULT 0
`define GD_IRQ_DMA_DONE 1
`define GD_IRQ_DMA_ERROR 2
`define GD_IRQ_ROLLBACK 3
`define GD_IRQ_COMMIT 4
`define GD_IRQ_SWAP 5
`define GD_IRQ_WITHHELD 6
`define GD_IRQ_RENEWED 7
`define GD_IRQ_TEMP_HOLD 8

// dma command kinds
`define GD_DMA_KIND_W 3
`define GD_DMA_IMAGE 3'd1
`define GD_DMA_CAPTURE 3'd2
`define GD_DMA_METRICS 3'd3
`define GD_DMA_TABLE_LOAD 3'd4
`define GD_DMA_TABLE_EXPORT 3'd5

// chain command bits
`define GD_CMD_W 6
`define GD_CMD_INIT 0
`define GD_CMD_ROLLBACK 1
`define GD_CMD_FORCE 2
`define GD_CMD_CLEAR_FAULT 3
`define GD_CMD_SAVE 4
`define GD_CMD_TEMP_CLEAR 5

// temperature table and steps
`define GD_TEMP_W 12
`define GD_TEMP_NONE 12'h800
`define GD_TEMP_POINTS 8
`define GD_TEMP_POINT_W 3
`define GD_TEMP_STEP_W 4
`define GD_TEMP_STEP_MAX 4'd8
`define GD_TEMP_FRAC_W 17
`define GD_TEMP_BASE_RESET 12'hec0
`define GD_TEMP_STEP_RESET 4'd7
`define GD_TEMP_HYST_RESET 12'h010
`define GD_TEMP_EXPORT_BEATS 161

// step results
`define GD_STEP_NONE 3'd0
`define GD_STEP_BUILT 3'd1
`define GD_STEP_BOUND 3'd2
`define GD_STEP_STALE 3'd3
`define GD_STEP_DROPPED 3'd4
`define GD_STEP_ABORTED 3'd5

// apb and axi
`define GD_APB_ADDR_W 16
`define GD_AXI_ADDR_W 32
`define GD_AXI_DATA_W 128
`define GD_AXI_ID_W 4

`endif
