`ifndef HDFE_DEFS_VH
`define HDFE_DEFS_VH

// sample formats
`define HDFE_SAMPLE_W        16
`define HDFE_CPLX_W          32
`define HDFE_DAC_W           64
`define HDFE_OBS_W           64
`define HDFE_TIME_W          64

// sideband bits carried with every sample
`define HDFE_SB_W            5
`define HDFE_SB_SOS          0
`define HDFE_SB_SOT          1
`define HDFE_SB_TOK          2
`define HDFE_SB_FLIP         3
`define HDFE_SB_FORCE        4

// buses
`define HDFE_APB_ADDR_W      16
`define HDFE_APB_DATA_W      32
`define HDFE_AXI_ADDR_W      24
`define HDFE_AXI_DATA_W      128
`define HDFE_AXI_STRB_W      16
`define HDFE_AXI_RESP_OKAY   2'b00
`define HDFE_AXI_RESP_SLVERR 2'b10
`define HDFE_AXI_RESP_DECERR 2'b11
`define HDFE_AXI_BURST_INCR  2'b01
`define HDFE_AXI_SIZE_FULL   3'd4

// window target ports
`define HDFE_TGT_ADDR_W      14
`define HDFE_CAP_WORDS       12288
`define HDFE_PULSE_WORDS     256
`define HDFE_LUT_WORDS       512

// window map, byte addresses
`define HDFE_WIN_CAP_BASE    24'h000000
`define HDFE_WIN_CAP_SIZE    24'h030000
`define HDFE_WIN_CAP_X       24'h000000
`define HDFE_WIN_CAP_U       24'h010000
`define HDFE_WIN_CAP_Y       24'h020000
`define HDFE_WIN_PULSE_BASE  24'h100000
`define HDFE_WIN_PULSE_ANT   24'h001000
`define HDFE_WIN_PULSE_STAGE 24'h000800
`define HDFE_WIN_PULSE_BANK  24'h000400
`define HDFE_WIN_LUT_BASE    24'h200000
`define HDFE_WIN_LUT_ANT     24'h002000
`define HDFE_WIN_LUT_BANK    24'h001000
`define HDFE_WIN_LUT_TABLE   24'h000100

// capture buffer
`define HDFE_CAP_SAMPLES     16384
`define HDFE_CAP_MACRO_WORDS 256
`define HDFE_CAP_MACRO_W     256

// cfr
`define HDFE_CFR_GENS        8
`define HDFE_PULSE_TAPS      256
`define HDFE_PULSE_CENTRE    128
`define HDFE_PULSE_MEM_WORDS 32

// predistortion
`define HDFE_LUT_ENTRIES     64
`define HDFE_LUT_INDEX_W     6
`define HDFE_LUT_FRAC_W      10
`define HDFE_DPD_WINDOW      8
`define HDFE_DPD_CENTRE      4
`define HDFE_DPD_DELAY_W     3

// commit modes
`define HDFE_MODE_W          2
`define HDFE_MODE_TAG        2'd0
`define HDFE_MODE_SYMBOL     2'd1
`define HDFE_MODE_SAMPLE     2'd2
`define HDFE_TAG_LEAD        4

// settings group, one 32-bit word per register
`define HDFE_GRP_WORDS       16
`define HDFE_GRP_W           512
`define HDFE_GRP_CFR1_THRESH 0
`define HDFE_GRP_CFR1_CTRL   1
`define HDFE_GRP_CFR2_THRESH 2
`define HDFE_GRP_CFR2_CTRL   3
`define HDFE_GRP_CLIP_CEIL   4
`define HDFE_GRP_DPD_CTRL    5
`define HDFE_GRP_DPD_DELAY0  6
`define HDFE_GRP_DPD_DELAY1  7
`define HDFE_GRP_DPD_DELAY2  8
`define HDFE_GRP_TRIM        9
`define HDFE_GRP_OUT_CTRL    10
`define HDFE_GRP_OUT_RAMP    11
`define HDFE_GRP_MAPPED      12

// settings fields
`define HDFE_CFR_EN_BIT      0
`define HDFE_CFR_BANK_BIT    1
`define HDFE_CFR_HALF_LSB    8
`define HDFE_CFR_HALF_W      8
`define HDFE_DPD_BYPASS_BIT  0
`define HDFE_DPD_SCALE_LSB   16
`define HDFE_DPD_SCALE_W     16
`define HDFE_OUT_MUTE_BIT    0
`define HDFE_OUT_RAMP_W      16

// settings defaults
`define HDFE_DEF_CFR_THRESH  32'h0000_7fff
`define HDFE_DEF_CFR_CTRL    32'h0000_0000
`define HDFE_DEF_CLIP_CEIL   32'h0000_7fff
`define HDFE_DEF_DPD_CTRL    32'h4000_0001
`define HDFE_DEF_DPD_DELAY0_LARGE 32'h7766_5544
`define HDFE_DEF_DPD_DELAY1_LARGE 32'h7665_5433
`define HDFE_DEF_DPD_DELAY2_LARGE 32'h3467_5645
`define HDFE_DEF_DPD_DELAY0_SMALL 32'h3366_5544
`define HDFE_DEF_DPD_DELAY1_SMALL 32'h5665_4554
`define HDFE_DEF_TRIM        32'h0000_4000
`define HDFE_DEF_OUT_CTRL    32'h0000_0001
`define HDFE_DEF_OUT_RAMP    32'h0000_0040

// settings group bits that are stored, the others read zero
`define HDFE_KEEP_CFR_THRESH 32'h0000_ffff
`define HDFE_KEEP_CFR_CTRL   32'h0000_ff03
`define HDFE_KEEP_CLIP_CEIL  32'h0000_ffff
`define HDFE_KEEP_DPD_CTRL   32'hffff_0001
`define HDFE_KEEP_DPD_DELAY  32'h7777_7777
`define HDFE_KEEP_TRIM       32'hffff_ffff
`define HDFE_KEEP_OUT_CTRL   32'h0000_0001
`define HDFE_KEEP_OUT_RAMP   32'h0000_ffff

// global registers
`define HDFE_REG_ID          16'h0000
`define HDFE_REG_BUILD       16'h0004
`define HDFE_REG_SOFT_RESET  16'h0008
`define HDFE_REG_TIME_LO     16'h000c
`define HDFE_REG_TIME_HI     16'h0010
`define HDFE_REG_IRQ_STATUS  16'h0020
`define HDFE_REG_IRQ_ENABLE  16'h0024
`define HDFE_REG_IRQ_PENDING 16'h0028
`define HDFE_ID_VALUE        32'h4844_4645
`define HDFE_SOFT_ENGINE_BIT 8

// interrupt status bits
`define HDFE_IRQ_REJECT_LSB  0
`define HDFE_IRQ_REFUSE_LSB  4
`define HDFE_IRQ_FLIPREF_LSB 8
`define HDFE_IRQ_LANDED_LSB  12
`define HDFE_IRQ_OVERPWR_LSB 16
`define HDFE_IRQ_CAP_DONE    24
`define HDFE_IRQ_CAP_DISCARD 25
`define HDFE_IRQ_ADAPT_HALT  26
`define HDFE_IRQ_LABEL_OVF   30

// observation registers
`define HDFE_REG_OBS_CTRL    16'h0400
`define HDFE_REG_OBS_SETTLE  16'h0404
`define HDFE_REG_OBS_STATUS  16'h0408
`define HDFE_REG_CAP_TAG     16'h040c
`define HDFE_REG_CAP_TIME_LO 16'h0410
`define HDFE_REG_CAP_TIME_HI 16'h0414
`define HDFE_REG_CAP_REASON  16'h0418
`define HDFE_REG_CAP_DONE    16'h041c
`define HDFE_REG_CAP_DISCARD 16'h0420
`define HDFE_REG_TDD_CTRL    16'h0424
`define HDFE_REG_TDD_T0_LO   16'h0428
`define HDFE_REG_TDD_T0_HI   16'h042c
`define HDFE_REG_DL_PATTERN  16'h0500
`define HDFE_DL_SLOTS        40
`define HDFE_SYMBOLS_PER_SLOT 14
`define HDFE_OBS_CONT_BIT    0
`define HDFE_OBS_SINGLE_BIT  1
`define HDFE_OBS_HOLD_BIT    2
`define HDFE_OBS_LOST_CLEAR_BIT 3
`define HDFE_OBS_ST_LOST_BIT 6

// capture discard reasons
`define HDFE_REASON_W        4
`define HDFE_REASON_NONE     4'd0
`define HDFE_REASON_EPOCH    4'd1
`define HDFE_REASON_MUTE     4'd2
`define HDFE_REASON_STALL    4'd3
`define HDFE_REASON_OBS_GAP  4'd4
`define HDFE_REASON_UPLINK   4'd5
`define HDFE_REASON_RESET    4'd6
`define HDFE_REASON_LABEL    4'd7

// per-antenna registers
`define HDFE_REG_ANT_BASE    16'h1000
`define HDFE_REG_ANT_STRIDE  16'h0400
`define HDFE_ANT_SHADOW      10'h000
`define HDFE_ANT_ACTIVE      10'h080
`define HDFE_ANT_COMMIT_CTRL 10'h100
`define HDFE_ANT_TAG_LO      10'h104
`define HDFE_ANT_TAG_HI      10'h108
`define HDFE_ANT_COMMIT_STAT 10'h10c
`define HDFE_ANT_EPOCH       10'h110
`define HDFE_ANT_ADAPT_CTRL  10'h114
`define HDFE_ANT_OBS_CTRL    10'h118
`define HDFE_ANT_STALL_CNT   10'h120
`define HDFE_ANT_GAP_CNT     10'h124
`define HDFE_ANT_CFR1_MISS   10'h128
`define HDFE_ANT_CFR2_MISS   10'h12c
`define HDFE_ANT_CLIP_CNT    10'h130
`define HDFE_ANT_DPD_SAT     10'h134
`define HDFE_ANT_COUNTERS    6

// commit control fields
`define HDFE_CC_MODE_LSB     0
`define HDFE_CC_FLIP_BIT     4
`define HDFE_CC_REQUEST_BIT  8
`define HDFE_CC_CANCEL_BIT   9

// commit status fields
`define HDFE_CS_PENDING_BIT  0
`define HDFE_CS_FLIGHT_BIT   1
`define HDFE_CS_EPEND_BIT    2
`define HDFE_CS_EFLIGHT_BIT  3
`define HDFE_CS_BANK_BIT     4
`define HDFE_CS_OWNER_BIT    5
`define HDFE_CS_FLIPPEND_BIT 6
`define HDFE_CS_MODE_LSB     8

// observation per-antenna control fields
`define HDFE_OBS_EN_BIT      0
`define HDFE_OBS_DELAY_LSB   16
`define HDFE_OBS_DELAY_W     10
`define HDFE_OBS_TAP_IDLE   1024

// engine interrupt and protection status bits
`define HDFE_IRQ_METER_LSB   20
`define HDFE_IRQ_MAT_READY   27
`define HDFE_IRQ_SOLVE_REF   28
`define HDFE_IRQ_ROLLBACK    29
// engine registers
`define HDFE_REG_ENG_BASE    16'h0800
`define HDFE_REG_ENG_LAST    16'h0ffc
`define HDFE_REG_ENG_CTRL    16'h0800
`define HDFE_REG_ADAPT_MU    16'h0804
`define HDFE_REG_ADAPT_DELTA 16'h0808
`define HDFE_REG_ADAPT_PIVOT 16'h080c
`define HDFE_REG_ADAPT_MARGIN 16'h0810
`define HDFE_REG_ADAPT_CEIL  16'h0814
`define HDFE_REG_ADAPT_LIMITS 16'h0818
`define HDFE_REG_ADAPT_MIN_E 16'h081c
`define HDFE_REG_ADAPT_MIN_N 16'h0820
`define HDFE_REG_ENG_STATUS  16'h0840
`define HDFE_REG_ENG_MAT_CYC 16'h0844
`define HDFE_REG_ENG_ACC_CYC 16'h0848
`define HDFE_REG_ENG_PASSES  16'h084c
`define HDFE_REG_ALIGN_LAG   16'h0850
`define HDFE_REG_ALIGN_FRAC  16'h0854
`define HDFE_REG_ALIGN_GAIN_I 16'h0858
`define HDFE_REG_ALIGN_GAIN_Q 16'h085c
`define HDFE_REG_ALIGN_ERR   16'h0860
`define HDFE_REG_ALIGN_PEAK  16'h0864
`define HDFE_REG_ENG_VALID   16'h0868
`define HDFE_REG_ENG_ABORTS  16'h086c
`define HDFE_ENG_MATRIX_ONLY_BIT 0
// per-antenna engine registers
`define HDFE_ANT_COEF_MAP    10'h180
`define HDFE_ANT_COEF_LAST   10'h1bc
`define HDFE_ANT_ADAPT_STAT  10'h1c0
`define HDFE_ANT_ADAPT_ITER  10'h1c4
`define HDFE_ANT_ADAPT_ERR   10'h1c8
`define HDFE_ANT_ADAPT_REFUSE 10'h1cc
`define HDFE_ANT_ADAPT_ROLLBK 10'h1d0
`define HDFE_ANT_ADAPT_LAT   10'h1d4
`define HDFE_ANT_ADAPT_LAT_MAX 10'h1d8
`define HDFE_ANT_ADAPT_SAT   10'h1dc
`define HDFE_ANT_ADAPT_STALE 10'h1e0
`define HDFE_ANT_ADAPT_LAST  10'h1fc
`define HDFE_COEF_LUT_W      4
`define HDFE_COEF_POW_LSB    4
`define HDFE_COEF_POW_W      3
// per-antenna protection and statistics registers
`define HDFE_ANT_METER_BASE  10'h140
`define HDFE_ANT_METER_LAST  10'h17c
`define HDFE_ANT_CCDF_BASE   10'h200
`define HDFE_ANT_CCDF_LAST   10'h23c
// protection
`define HDFE_GRP_OVP_THRESH  12
`define HDFE_GRP_OVP_CTRL    13
`define HDFE_GRP_PROT_MAPPED 14
`define HDFE_OVP_AVG_LSB     0
`define HDFE_OVP_AVG_W       3
`define HDFE_OVP_AVG_MAX     6
`define HDFE_OVP_SHUT_DELAY  10
`define HDFE_OVP_SHUT_STEP   33'h0_0800_0000
`define HDFE_DEF_OVP_THRESH  32'h0000_0000
`define HDFE_DEF_OVP_CTRL    32'h0000_0000
`define HDFE_KEEP_OVP_THRESH 32'hffff_ffff
`define HDFE_KEEP_OVP_CTRL   32'h0000_0007
`define HDFE_ANT_OVP_STATUS  10'h140
`define HDFE_ANT_METER_STATUS 10'h144
`define HDFE_ANT_METER_LEN   10'h148
`define HDFE_ANT_METER_WINDOW 10'h14c
`define HDFE_ANT_POWER_SUM_LO 10'h150
`define HDFE_ANT_POWER_SUM_HI 10'h154
`define HDFE_ANT_POWER_PEAK  10'h158
`define HDFE_ANT_CCDF_THRESH 10'h200
`define HDFE_ANT_CCDF_COUNT  10'h220
`define HDFE_CCDF_BINS       8
`define HDFE_OVP_FAULT_BIT   0
`define HDFE_METER_READY_BIT 0
`define HDFE_METER_OVERRUN_BIT 1
`define HDFE_DEF_METER_LEN   32'h0001_0000
`define HDFE_POWER_W         32
`define HDFE_POWER_SUM_W     64
`define HDFE_METER_SNAP_W    384
// engine window map and formats
`define HDFE_WIN_MAT_BASE    24'h300000
`define HDFE_WIN_COEF_BASE   24'h302000
`define HDFE_WIN_ENG_SIZE    24'h002200
`define HDFE_MAT_WORDS       1024
`define HDFE_MAT_ADDR_W      11
`define HDFE_COEF_WORDS      64
`define HDFE_MAT_ENTRY_W     64
`define HDFE_MAT_MANT_W      28
`define HDFE_MAT_EXP_LSB     56
`define HDFE_MAT_IM_LSB      28
`define HDFE_MAT_EXP_OFFSET  153
`define HDFE_WIN_COEF_STATUS 24'h3021f8
`define HDFE_COEF_STATUS     63
`define HDFE_COEF_SEQ_W      16
`define HDFE_COEF_VALID_BIT  16
`define HDFE_FP_W            32
`define HDFE_Z_W             18
`define HDFE_Z_FRAC          15
`define HDFE_STREAM_SAMPLES  16256
`define HDFE_STREAM_OFFSET   64
`define HDFE_LAG_SPAN        64
`define HDFE_CORR_SAMPLES    2048
`define HDFE_CAP_RD_W        11
`define HDFE_FP_ADD_LAT      4
`define HDFE_FP_MUL_LAT      4
// adaptation controller
`define HDFE_PHASE_W         4
`define HDFE_PHASE_IDLE      4'd0
`define HDFE_PHASE_ALIGN     4'd1
`define HDFE_PHASE_ACCUM     4'd2
`define HDFE_PHASE_SOLVE     4'd3
`define HDFE_PHASE_BUILD     4'd4
`define HDFE_PHASE_EVAL      4'd6
`define HDFE_ES_PROC_BIT     0
`define HDFE_ES_MATRIX_BIT   1
`define HDFE_ES_ALIGN_FAIL_BIT 2
`define HDFE_ES_ANT_LSB      4
`define HDFE_ES_PHASE_LSB    8
`define HDFE_ES_REASON_LSB   12
`define HDFE_ITER_W          3
`define HDFE_ITER_IDLE       3'd0
`define HDFE_ITER_WAIT       3'd1
`define HDFE_ITER_EVAL       3'd2
`define HDFE_ITER_RETRY      3'd3
`define HDFE_ITER_UNDO       3'd4
`define HDFE_HALT_W          4
`define HDFE_HALT_NONE       4'd0
`define HDFE_HALT_ROLLBACKS  4'd1
`define HDFE_HALT_REFUSALS   4'd2
`define HDFE_HALT_SATURATION 4'd3
`define HDFE_HALT_CEILING    4'd4
`define HDFE_HALT_TARGET     4'd5
`define HDFE_AS_STATE_LSB    0
`define HDFE_AS_HALT_BIT     4
`define HDFE_AS_CLAIM_BIT    5
`define HDFE_AS_REASON_LSB   8
`define HDFE_AS_ROLLBK_LSB   16
`define HDFE_AS_REFUSE_LSB   20
`define HDFE_EV_HALT         0
`define HDFE_EV_MATRIX       1
`define HDFE_EV_REFUSED      2
`define HDFE_EV_ROLLBACK     3
`define HDFE_EV_W            4
`define HDFE_ADAPT_STAT_REGS 9
`define HDFE_COEF_MAP_W      7
`define HDFE_DELAY_PAIR_W    6
`define HDFE_MU_W            16
`define HDFE_MIN_N_W         16
`define HDFE_LIM_ROLLBK_LSB  0
`define HDFE_LIM_REFUSE_LSB  4
`define HDFE_LIM_COUNT_W     4
`define HDFE_LIM_SAT_LSB     16
`define HDFE_LIM_SAT_W       16
`define HDFE_DEF_ADAPT_MU    32'h0000_4000
`define HDFE_DEF_ADAPT_DELTA 32'h3586_37bd
`define HDFE_DEF_ADAPT_PIVOT 32'h3649_539c
`define HDFE_DEF_ADAPT_MARGIN 32'h4080_0000
`define HDFE_DEF_ADAPT_CEIL  32'h3dcc_cccd
`define HDFE_DEF_ADAPT_LIMITS 32'h0040_0043
`define HDFE_DEF_ADAPT_MIN_E 32'h3f80_0000
`define HDFE_DEF_ADAPT_MIN_N 32'h0000_2000
// coefficient tables after reset
`define HDFE_DEF_COEF_MAP0_LARGE 32'h3020_1000
`define HDFE_DEF_COEF_MAP1_LARGE 32'h0160_5040
`define HDFE_DEF_COEF_MAP2_LARGE 32'h4131_2111
`define HDFE_DEF_COEF_MAP3_LARGE 32'h3222_1202
`define HDFE_DEF_COEF_MAP4_LARGE 32'h0423_1303
`define HDFE_DEF_COEF_MAP5_LARGE 32'h2515_2414
`define HDFE_DEF_COEF_MAP6_LARGE 32'h3626_1635
`define HDFE_DEF_COEF_MAP7_LARGE 32'h2818_2717
`define HDFE_DEF_COEF_MAP8_LARGE 32'h3929_1938
`define HDFE_DEF_COEF_MAP9_LARGE 32'h2b1b_2a1a
`define HDFE_DEF_COEF_MAP0_SMALL 32'h3020_1000
`define HDFE_DEF_COEF_MAP1_SMALL 32'h0160_5040
`define HDFE_DEF_COEF_MAP2_SMALL 32'h0231_2111
`define HDFE_DEF_COEF_MAP3_SMALL 32'h1303_2212
`define HDFE_DEF_COEF_MAP4_SMALL 32'h2515_2414
`define HDFE_DEF_COEF_MAP5_SMALL 32'h2717_2616
// accumulator
`define HDFE_NE_POW_W        17
`define HDFE_NE_SLOT_W       36
`define HDFE_NE_ACC_W        52
`define HDFE_NE_EXP_W        10
`define HDFE_NE_CROSS_LANES  4
// solver
`define HDFE_SOLVE_REASON_W  4
`define HDFE_SOLVE_OK        4'd0
`define HDFE_SOLVE_FEW       4'd1
`define HDFE_SOLVE_EMPTY     4'd2
`define HDFE_SOLVE_SINGULAR  4'd3
`define HDFE_SOLVE_NONFINITE 4'd4
// alignment
`define HDFE_ALIGN_LANES     16
`define HDFE_ALIGN_CORR_W    44
`define HDFE_ALIGN_KEY_W     30
`define HDFE_ALIGN_KEY_EXP_W 7
`define HDFE_ALIGN_WIDE_W    56
`define HDFE_ALIGN_MANT_W    16
`define HDFE_ALIGN_EXP_W     10
`define HDFE_ALIGN_PEAK_W    36
`define HDFE_ALIGN_OP_NORM   2'd0
`define HDFE_ALIGN_OP_MUL    2'd1
`define HDFE_ALIGN_OP_MAG    2'd2
`define HDFE_ALIGN_OP_RECIP  2'd3
`define HDFE_ALIGN_CORR_U0   48
`define HDFE_ALIGN_CORR_Y0   31
`define HDFE_ALIGN_CORR_ADV  2064
`define HDFE_ALIGN_CORR_SKIP 16
`define HDFE_ALIGN_BEATS     8128
// lut builder
`define HDFE_LUT_POWERS      8
`define HDFE_LUT_FRAC        14
`define HDFE_LUT_TABLE_WORDS 16
`define HDFE_MAT_COEF_BASE   11'h400
`endif

