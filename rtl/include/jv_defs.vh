// Jacinth-VENC shared definitions
`ifndef JV_DEFS_VH
`define JV_DEFS_VH

// Sample and coefficient widths
`define JV_SAMPLE_W       10
`define JV_COEF_W         16
`define JV_QP_W           7

// Transform beat
`define JV_XFM_LANES      32
`define JV_XFM_BEAT_W     512
`define JV_XFM_SIZE_W     2
`define JV_XFM_SIZE_4     2'd0
`define JV_XFM_SIZE_8     2'd1
`define JV_XFM_SIZE_16    2'd2
`define JV_XFM_SIZE_32    2'd3

// TU estimates
`define JV_RATE_W         16
`define JV_DIST_W         32


// Picture limits
`define JV_CTU_SIZE        64
`define JV_MAX_WIDTH       3840
`define JV_MAX_HEIGHT      2160
`define JV_DIM_W           12
`define JV_CTU_ADDR_W      16
`define JV_CTU_COL_W       6
`define JV_CTU_ROW_W       6
`define JV_PIC_INDEX_W     8
`define JV_ADDR_W          40
`define JV_STRIDE_W        16
`define JV_STAGE_BOUND     3000
`define JV_CYCLE_COUNT_W   16
`define JV_MD_BUDGET_MAX   2900
`define JV_MD_BUDGET_MIN   1872

// Time counter of mode decision: engine cycles of a pass 1 or pass 3 evaluation, and the prediction fetch
// charged to an inter one, per CU size
`define JV_MD_CYCLES_8     13'd6
`define JV_MD_CYCLES_16    13'd24
`define JV_MD_CYCLES_32    13'd96
`define JV_MD_CYCLES_64    13'd384
`define JV_MD_FETCH_8      13'd11
`define JV_MD_FETCH_16     13'd11
`define JV_MD_FETCH_32     13'd14
`define JV_MD_FETCH_64     13'd48

// Stage numbers
`define JV_STAGE_LOAD      0
`define JV_STAGE_SEARCH    1
`define JV_STAGE_REFINE    2
`define JV_STAGE_DECIDE    3
`define JV_STAGE_RECON     4
`define JV_STAGES          5

// CTU descriptor
`define JV_DESC_W          64
`define JV_DESC_ADDR       15:0
`define JV_DESC_COL        21:16
`define JV_DESC_ROW        27:22
`define JV_DESC_QP         34:28
`define JV_DESC_WIDTH      41:35
`define JV_DESC_HEIGHT     48:42
`define JV_DESC_PIC        56:49
`define JV_DESC_FIRST      57
`define JV_DESC_LAST       58
`define JV_DESC_INTRA      59
`define JV_DESC_REFRESH    60
`define JV_DESC_ROW_FIRST  61
`define JV_DESC_ROW_LAST   62

// AXI4 master
`define JV_AXI_DATA_W      256
`define JV_AXI_STRB_W      32
`define JV_AXI_ID_W        4
`define JV_AXI_LEN_W       8
`define JV_AXI_ID_REF      4'd0
`define JV_AXI_ID_SRC      4'd1
`define JV_AXI_ID_REC      4'd2
`define JV_AXI_ID_SIDE     4'd3
`define JV_AXI_RESP_OKAY   2'b00
`define JV_AXI_BURST_INCR  2'b01
`define JV_AXI_SIZE_32B    3'b101
`define JV_AXI_MAX_BEATS   16

// APB register offsets
`define JV_APB_ADDR_W      12
`define JV_REG_ID          12'h000
`define JV_REG_BUILD       12'h004
`define JV_REG_CTRL        12'h008
`define JV_REG_STATUS      12'h00C
`define JV_REG_IRQ_STATUS  12'h010
`define JV_REG_IRQ_ENABLE  12'h014
`define JV_REG_ERR_CAUSE   12'h018
`define JV_REG_ERR_ADDR_LO 12'h01C
`define JV_REG_ERR_ADDR_HI 12'h020
`define JV_REG_MD_BUDGET   12'h030
`define JV_REG_RC_LIMITS   12'h034
`define JV_REG_PIC_SIZE    12'h040
`define JV_REG_PIC_CTRL    12'h044
`define JV_REG_PIC_QP      12'h048
`define JV_REG_PIC_BITS    12'h04C
`define JV_REG_SRC_LUMA_LO 12'h050
`define JV_REG_SRC_LUMA_HI 12'h054
`define JV_REG_SRC_CHROMA_LO 12'h058
`define JV_REG_SRC_CHROMA_HI 12'h05C
`define JV_REG_REF_LUMA_LO 12'h060
`define JV_REG_REF_LUMA_HI 12'h064
`define JV_REG_REF_CHROMA_LO 12'h068
`define JV_REG_REF_CHROMA_HI 12'h06C
`define JV_REG_REC_LUMA_LO 12'h070
`define JV_REG_REC_LUMA_HI 12'h074
`define JV_REG_REC_CHROMA_LO 12'h078
`define JV_REG_REC_CHROMA_HI 12'h07C
`define JV_REG_SIDE_LO     12'h080
`define JV_REG_SIDE_HI     12'h084
`define JV_REG_SRC_STRIDE  12'h088
`define JV_REG_REF_STRIDE  12'h08C
`define JV_REG_REC_STRIDE  12'h090
`define JV_REG_CMD         12'h0A0
`define JV_REG_STAGE_LAST0 12'h0C0
`define JV_REG_STAGE_MAX0  12'h0E0
`define JV_REG_MD_PASSES   12'h100
`define JV_REG_PIC_DONE_COUNT 12'h108
`define JV_REG_CTU_DONE_COUNT 12'h10C
`define JV_ID_VALUE        32'h4A56_0001
`define JV_QUEUE_DEPTH     4

// Register fields
`define JV_BUILD_STREAM         0
`define JV_BUILD_QUEUE_DEPTH    15:8
`define JV_CTRL_ABORT           0
`define JV_CTRL_STATS_CLEAR     1
`define JV_STATUS_BUSY          0
`define JV_STATUS_ABORTING      1
`define JV_STATUS_REF_VALID     2
`define JV_STATUS_FORCED_INTRA  3
`define JV_STATUS_QUEUE_LEVEL   6:4
`define JV_STATUS_PIC_INDEX     15:8
`define JV_MD_BUDGET_CYCLES     11:0
`define JV_RC_LIMITS_QP_MIN     6:0
`define JV_RC_LIMITS_QP_MAX     14:8
`define JV_RC_LIMITS_QP_STEP    19:16
`define JV_PIC_SIZE_WIDTH       11:0
`define JV_PIC_SIZE_HEIGHT      27:16
`define JV_PIC_CTRL_TYPE        0
`define JV_PIC_CTRL_TEN_BIT     1
`define JV_PIC_CTRL_REF_COMPLETE 2
`define JV_PIC_CTRL_REFRESH     3
`define JV_PIC_CTRL_RATE_CONTROL 4
`define JV_PIC_CTRL_REF_COLUMN  21:16
`define JV_PIC_CTRL_REF_WIDTH   27:24
`define JV_STRIDE_LUMA          15:0
`define JV_STRIDE_CHROMA        31:16
`define JV_CMD_PUSH             0

// Interrupt and error bits
`define JV_IRQ_FRAME_DONE  0
`define JV_IRQ_ERROR       1
`define JV_IRQ_ABORT_DONE  2
`define JV_ERR_AXI_READ    0
`define JV_ERR_AXI_WRITE   1
`define JV_ERR_LINE_LENGTH 2
`define JV_ERR_EARLY_SOF   3
`define JV_ERR_BITS        4

// Syntax-element records
`define JV_SE_DATA_W       128
`define JV_SE_TYPE_W       4
`define JV_SE_PIC_START    4'd0
`define JV_SE_CTU_START    4'd1
`define JV_SE_CQT          4'd2
`define JV_SE_CU           4'd3
`define JV_SE_TT           4'd4
`define JV_SE_RESIDUAL     4'd5
`define JV_SE_CG_LOW       4'd6
`define JV_SE_CG_HIGH      4'd7
`define JV_SE_CG_ZERO      4'd8
`define JV_SE_PIC_END      4'd9

// Syntax-element record fields: PIC_START
`define JV_SE_START_WIDTH       11:0
`define JV_SE_START_HEIGHT      23:12
`define JV_SE_START_TEN_BIT     24
`define JV_SE_START_INTER       25
`define JV_SE_START_FORCED      26
`define JV_SE_START_CONSTRAINED 27
`define JV_SE_START_PIC         35:28
`define JV_SE_START_QP          42:36
`define JV_SE_START_REFRESH     43
`define JV_SE_START_REF_COLUMN  49:44
`define JV_SE_START_REF_WIDTH   53:50
`define JV_SE_START_DISTANCE    61:54

// Syntax-element record fields: CTU_START
`define JV_SE_CTU_ADDR          15:0
`define JV_SE_CTU_COL           21:16
`define JV_SE_CTU_ROW           27:22
`define JV_SE_CTU_QP            34:28
`define JV_SE_CTU_QP_PRED       41:35
`define JV_SE_CTU_REFRESH       42
`define JV_SE_CTU_LAST          43
`define JV_SE_CTU_PIC           51:44

// Syntax-element record fields: PIC_END
`define JV_SE_END_PIC           7:0
`define JV_SE_END_ABORT         8
`define JV_SE_END_PACKETS       24:9

// Syntax-element record fields: CQT
`define JV_SE_CQT_X0            8:0
`define JV_SE_CQT_Y0            17:9
`define JV_SE_CQT_LOG2          20:18
`define JV_SE_CQT_SPLIT         21
`define JV_SE_CQT_CODED         22

// Syntax-element record fields: CU
`define JV_SE_CU_X0             8:0
`define JV_SE_CU_Y0             17:9
`define JV_SE_CU_LOG2           20:18
`define JV_SE_CU_SKIP           21
`define JV_SE_CU_INTRA          22
`define JV_SE_CU_PART           23
`define JV_SE_CU_MERGE          24
`define JV_SE_CU_MERGE_IDX      26:25
`define JV_SE_CU_PREV           30:27
`define JV_SE_CU_MPM_IDX        38:31
`define JV_SE_CU_REM            58:39
`define JV_SE_CU_CHROMA_MODE    61:59
`define JV_SE_CU_MVP            62
`define JV_SE_CU_MVD_X          78:63
`define JV_SE_CU_MVD_Y          94:79
`define JV_SE_CU_ROOT_CBF       95
`define JV_SE_CU_QP             102:96
`define JV_SE_CU_MODES          126:103

// Syntax-element record fields: TT
`define JV_SE_TT_X0             9:0
`define JV_SE_TT_Y0             19:10
`define JV_SE_TT_LOG2           22:20
`define JV_SE_TT_DEPTH          25:23
`define JV_SE_TT_SPLIT          26
`define JV_SE_TT_SPLIT_CODED    27
`define JV_SE_TT_CBF_CB         28
`define JV_SE_TT_CB_CODED       29
`define JV_SE_TT_CBF_CR         30
`define JV_SE_TT_CR_CODED       31
`define JV_SE_TT_CBF_LUMA       32
`define JV_SE_TT_LUMA_CODED     33
`define JV_SE_TT_DELTA_CODED    34
`define JV_SE_TT_DELTA          41:35
`define JV_SE_TT_LEAF           42
`define JV_SE_TT_CHROMA_HERE    43

// Syntax-element record fields: RESIDUAL and CG_ZERO
`define JV_SE_RES_CIDX          1:0
`define JV_SE_RES_LOG2          4:2
`define JV_SE_RES_SCAN          6:5
`define JV_SE_RES_LAST_X        11:7
`define JV_SE_RES_LAST_Y        16:12
`define JV_SE_RES_GROUPS        23:17
`define JV_SE_ZERO_X            3:0
`define JV_SE_ZERO_Y            7:4

// Side-band records
`define JV_BITS_DATA_W     64
`define JV_BITS_COUNT      31:0
`define JV_BITS_ADDR       47:32
`define JV_BITS_PIC        55:48
`define JV_DONE_DATA_W     64
`define JV_DONE_ADDR       15:0
`define JV_DONE_COL        21:16
`define JV_DONE_ROW        27:22
`define JV_DONE_PIC        35:28
`define JV_DONE_LAST       36
`define JV_DONE_ABORT      37
`define JV_DONE_ERROR      38
`define JV_REF_DATA_W      32
`define JV_REF_ROW         5:0
`define JV_REF_PIC         15:8
`define JV_REF_LAST        16

// Stream input
`define JV_AXIS_DATA_W     64
`define JV_SIDE_BYTES      128

// Intra candidates, one word per PU
`define JV_PU_W            7
`define JV_PU_64           7'd0
`define JV_PU_32_BASE      7'd1
`define JV_PU_16_BASE      7'd5
`define JV_PU_8_BASE       7'd21
`define JV_PU_COUNT        85
`define JV_MODE_W          6
`define JV_SATD_W          28
`define JV_CAND_W          155
`define JV_CAND_MODE1      5:0
`define JV_CAND_COST1      33:6
`define JV_CAND_MODE2      39:34
`define JV_CAND_COST2      67:40
`define JV_CAND_MODE3      73:68
`define JV_CAND_COST3      101:74
`define JV_CAND_NXN_MODE0  107:102
`define JV_CAND_NXN_MODE1  113:108
`define JV_CAND_NXN_MODE2  119:114
`define JV_CAND_NXN_MODE3  125:120
`define JV_CAND_NXN_SATD   153:126
`define JV_CAND_VALID      154

// Intra preselection: best-three list of a PU, entries by rank from bit 0
`define JV_IPRE_ENTRY_W         34
`define JV_IPRE_ENTRY_MODE      5:0
`define JV_IPRE_ENTRY_COST      33:6
`define JV_IPRE_BEST_W          102

// Intra preselection: NxN part of an 8x8 PU
`define JV_IPRE_NXN_W           52
`define JV_IPRE_NXN_MODES       23:0
`define JV_IPRE_NXN_SATD        51:24

// Intra preselection: prediction class, intraPredAngle and direction of a mode
`define JV_IPRE_INFO_W          10
`define JV_IPRE_INFO_CLASS      1:0
`define JV_IPRE_INFO_ANGLE      8:2
`define JV_IPRE_INFO_HORIZONTAL 9

// Decision record, one word per 8x8 block in z-order
`define JV_DEC_W           64
`define JV_DEC_SIZE        1:0
`define JV_DEC_PRED        4:2
`define JV_DEC_TU_SPLIT    5
`define JV_DEC_MERGE_IDX   7:6
`define JV_DEC_MV_X        23:8
`define JV_DEC_MV_Y        39:24
`define JV_DEC_MODE0       45:40
`define JV_DEC_MODE1       51:46
`define JV_DEC_MODE2       57:52
`define JV_DEC_MODE3       63:58
`define JV_MV_W            16
`define JV_PRED_SKIP       3'd0
`define JV_PRED_MERGE      3'd1
`define JV_PRED_AMVP       3'd2
`define JV_PRED_INTRA      3'd3
`define JV_PRED_INTRA_NXN  3'd4

// Mode decision: ranking of one CU, rank table to pass sequencer
`define JV_MD_RANK_W            18
`define JV_MD_RANK_FIRST        2:0
`define JV_MD_RANK_SECOND       5:3
`define JV_MD_RANK_HDR_FIRST    11:6
`define JV_MD_RANK_HDR_SECOND   17:12

// Mode decision: CUs per size in the pass lists
`define JV_MD_SIZES_W           16
`define JV_MD_SIZES_8           6:0
`define JV_MD_SIZES_16          11:7
`define JV_MD_SIZES_32          14:12
`define JV_MD_SIZES_64          15

// Mode decision: evaluations done in passes 1 to 3
`define JV_MD_PASSES_W          30
`define JV_MD_PASSES_1          9:0
`define JV_MD_PASSES_2          19:10
`define JV_MD_PASSES_3          29:20

// Mode decision: candidate number, merge 0 to 2, AMVP 3, intra ranks 4 to 6, NxN 7
`define JV_MD_CAND_W            3
`define JV_MD_CAND_AMVP         3'd3

// Mode decision: vector of a candidate, quarter samples, mvy and mvx signed
`define JV_MD_VEC_W             20
`define JV_MD_VEC_X             10:0
`define JV_MD_VEC_Y             19:11

// Mode decision: one evaluation, pass sequencer to TU generator
`define JV_MD_EVAL_W            55
`define JV_MD_EVAL_PU           6:0
`define JV_MD_EVAL_LEVEL        8:7
`define JV_MD_EVAL_X8           11:9
`define JV_MD_EVAL_Y8           14:12
`define JV_MD_EVAL_NXN          15
`define JV_MD_EVAL_SPLIT        16
`define JV_MD_EVAL_CHROMA       17
`define JV_MD_EVAL_MODES        41:18
`define JV_MD_EVAL_CAND         44:42
`define JV_MD_EVAL_HEADER       50:45
`define JV_MD_EVAL_PASS         52:51
`define JV_MD_EVAL_INTER        53
`define JV_MD_EVAL_KEEP         54

// Mode decision: what the results need of one evaluation
`define JV_MD_INFO_W            19
`define JV_MD_INFO_PU           6:0
`define JV_MD_INFO_PASS         8:7
`define JV_MD_INFO_CAND         11:9
`define JV_MD_INFO_SPLIT        12
`define JV_MD_INFO_HEADER       18:13

// Mode decision: best option key of a CU, candidate and variant
`define JV_MD_KEY_W             5
`define JV_MD_KEY_VARIANT       1:0
`define JV_MD_KEY_CAND          4:2
`define JV_MD_VARIANT_SKIP      2'd0
`define JV_MD_VARIANT_WHOLE     2'd1
`define JV_MD_VARIANT_SPLIT     2'd2
`define JV_MD_CAND_NXN          3'd7

// Mode decision: neighbor lines loaded per plane, counts of 8-sample groups
`define JV_MD_LINES_PLANE_W     10
`define JV_MD_LINES_ABOVE       4:0
`define JV_MD_LINES_LEFT        9:5

// Mode decision: one transform unit, TU generator to reference and prediction
`define JV_MD_TU_W              42
`define JV_MD_TU_PLANE          1:0
`define JV_MD_TU_X              7:2
`define JV_MD_TU_Y              13:8
`define JV_MD_TU_SIZE           15:14
`define JV_MD_TU_MODE           21:16
`define JV_MD_TU_DST            22
`define JV_MD_TU_SECOND         23
`define JV_MD_TU_EVAL_LAST      24
`define JV_MD_TU_INTER          25
`define JV_MD_TU_FREE           26
`define JV_MD_TU_CU_LEVEL       28:27
`define JV_MD_TU_CU_X8          31:29
`define JV_MD_TU_CU_Y8          34:32
`define JV_MD_TU_BASE           41:35

// Mode decision: reference values of one TU, with four partial DC sums
`define JV_MD_SCALARS_W         76
`define JV_MD_SCALARS_TOP_N     9:0
`define JV_MD_SCALARS_LEFT_N    19:10
`define JV_MD_SCALARS_DC        75:20
`define JV_MD_DC_PART_W         14

// Mode decision: engine A user bits of a block
`define JV_MD_USER_W            4
`define JV_MD_USER_CHROMA       0
`define JV_MD_USER_LAST         1
`define JV_MD_USER_PAIR         2
`define JV_MD_USER_INTER        3

// Mode decision: intra modes of a leaf CU, ranks 1 to 3 and the four NxN modes
`define JV_MD_WORD_W            42
`define JV_MD_WORD_RANKS        17:0
`define JV_MD_WORD_NXN          41:18

// Mode decision: final decision of a left 4-row unit and of an above 8-column entry
`define JV_MD_MV_W              32
`define JV_MD_LEFT_W            40
`define JV_MD_LEFT_MODE         5:0
`define JV_MD_LEFT_KIND         7:6
`define JV_MD_LEFT_MV           39:8
`define JV_MD_ABOVE_W           46
`define JV_MD_ABOVE_MODE_RIGHT  5:0
`define JV_MD_ABOVE_MODE_LEFT   11:6
`define JV_MD_ABOVE_KIND        13:12
`define JV_MD_ABOVE_MV          45:14

// Mode decision: {kind, mode} of a left unit for the MPM estimate
`define JV_MD_MPM_W             8
`define JV_MD_MPM_MODE          5:0
`define JV_MD_MPM_KIND          7:6

// RECON: CU table entry, control to TU generators
`define JV_REC_CU_W             40
`define JV_REC_CU_X8            2:0
`define JV_REC_CU_Y8            5:3
`define JV_REC_CU_LOG2          8:6
`define JV_REC_CU_PRED          11:9
`define JV_REC_CU_SPLIT         12
`define JV_REC_CU_TU            15:13
`define JV_REC_CU_MODES         39:16

// RECON: prediction job of one TU, with the availability of its neighbors
`define JV_REC_JOB_W            56
`define JV_REC_JOB_X            5:0
`define JV_REC_JOB_Y            11:6
`define JV_REC_JOB_LOG2         14:12
`define JV_REC_JOB_MODE         20:15
`define JV_REC_JOB_INTRA        21
`define JV_REC_JOB_LEFT         37:22
`define JV_REC_JOB_CORNER       38
`define JV_REC_JOB_TOP          54:39
`define JV_REC_JOB_SKIP         55

// RECON: source fetch of one TU
`define JV_REC_FETCH_W          15
`define JV_REC_FETCH_X          5:0
`define JV_REC_FETCH_Y          11:6
`define JV_REC_FETCH_LOG2       14:12

// RECON: engine B and 4x4 path user bits of a block
`define JV_REC_USER_W           3
`define JV_REC_USER_COMP        1:0
`define JV_REC_USER_INTRA       2

// Ring sizes
`define JV_SRC_SLOTS       6
`define JV_CAND_SLOTS      3
`define JV_DEC_SLOTS       2
`define JV_RECOUT_SLOTS    2

// Estimated CTU rate
`define JV_RCTU_W          24

// Reference window
`define JV_WIN_SLOTS        12
`define JV_WIN_GROUPS       3
`define JV_WIN_BANKS        8
`define JV_WIN_PHASE_W      3
`define JV_WIN_PORTS        4
`define JV_WIN_LUMA_ROWS    166
`define JV_WIN_CHROMA_ROWS  82
`define JV_WIN_DEC_ROWS     40
`define JV_WIN_LUMA_TOP     51
`define JV_WIN_CHROMA_TOP   25
`define JV_WIN_DEC_TOP      12
`define JV_WIN_ROW_W        8
`define JV_WIN_COL_W        8
`define JV_WIN_DATA_W       1920
`define JV_WIN_DEC_DATA_W   800
`define JV_WIN_WORD_W       7
`define JV_WIN_LUMA_WORDS   83
`define JV_WIN_CHROMA_WORDS 41
`define JV_WIN_PAIR_W       1280
`define JV_WIN_PAIR_DATA_W  3840
`define JV_WIN_LANES        6
`define JV_WIN_LANE_X_W     10
`define JV_WIN_LANE_DATA_W  1440
`define JV_WIN_PORT_SEARCH  0
`define JV_WIN_PORT_REFINE  1
`define JV_WIN_PORT_DECIDE  2
`define JV_WIN_PORT_RECON   3

// Integer motion, one word per PU and one for the CTU
`define JV_IMV_W           39
`define JV_IMV_VALID       0
`define JV_IMV_X           9:1
`define JV_IMV_Y           16:10
`define JV_IMV_SAD         38:17
`define JV_IMV_CTU         7'd85
`define JV_IMV_SLOTS       2
`define JV_IME_SEARCH_READ 64

// Fractional motion, one word per PU
`define JV_FMV_W           49
`define JV_FMV_VALID       0
`define JV_FMV_X           11:1
`define JV_FMV_Y           20:12
`define JV_FMV_SATD        48:21

// Predictions for mode decision: request fields, result slots and planes
`define JV_PRED_POS_W      3
`define JV_PRED_SIZE_W     2
`define JV_PRED_MVX_W      11
`define JV_PRED_MVY_W      9
`define JV_PRED_SLOTS      2
`define JV_PRED_PLANE_W    2
`define JV_PRED_PLANE_LUMA 2'd0
`define JV_PRED_PLANE_CB   2'd1
`define JV_PRED_PLANE_CR   2'd2
`define JV_PRED_DATA_W     640
`define JV_PRED_SATD_W     28
`define JV_PRED_SSE_W      34
`define JV_PRED_SCORE_DEPTH 16

// Window lanes of the prediction service: lanes 1, 3 and 5 of the six DECIDE lanes
`define JV_PRED_LANES       6
`define JV_PRED_LANE_SET    6'b101010
`define JV_PRED_PHASE_W     3
`define JV_PRED_LANE_X_W    10
`define JV_PRED_LANE_WORD_W 7
`define JV_PRED_LANE_DATA_W 1440

`endif
