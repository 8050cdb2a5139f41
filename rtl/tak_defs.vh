// Tacking-AM shared widths, fields and item formats
`ifndef TAK_DEFS_VH
`define TAK_DEFS_VH

// Sizes fixed by the port formats
`define TAK_LAYERS 8
`define TAK_LAYER_W 3
`define TAK_COORD_W 16
`define TAK_MODULE_W 8
`define TAK_TAG_W 8
`define TAK_GEN_W 8
`define TAK_SS_W 16
`define TAK_DC_W 2
`define TAK_LWORD_W 18
`define TAK_PATTERN_W 144
`define TAK_ROAD_W 12
`define TAK_SECTOR_W 8
`define TAK_HIDX_W 8
`define TAK_BITMAP_W 8
`define TAK_FIFO_DEPTH 512
`define TAK_HITS_PER_LAYER 256
`define TAK_BUCKETS 512
`define TAK_BUCKET_W 9
`define TAK_SECTORS 256
`define TAK_SECTOR_TABLE 4096
`define TAK_ROAD_HITS_LAYER 8
`define TAK_ROAD_HITS 16
`define TAK_ROAD_HPOS_W 4
`define TAK_RW_WINDOW 64
`define TAK_DEDUP_WINDOW 32
`define TAK_TAG_AHEAD_LIMIT 4

// s_hit word
`define TAK_HIT_COORD 15:0
`define TAK_HIT_MODULE 23:16
`define TAK_HIT_RSVD 30:24
`define TAK_HIT_PARITY 31
`define TAK_HIT_LOW 23:0
`define TAK_HIT_HIGH 31:24
// s_hit end-event word (tlast set)
`define TAK_IEE_UPFLAGS 7:0

// Mode word 0 (shadow, pending and active)
`define TAK_M0_THRESHOLD 3:0
`define TAK_M0_REQUIRED 11:4
`define TAK_M0_EIGHT 12
`define TAK_M0_BITMAP_EN 13
`define TAK_M0_RECOVERY_EN 14
`define TAK_M0_MON_EN 15
`define TAK_M0_CAP 23:16
`define TAK_M0_SHARE 27:24
`define TAK_M0_RESET 32'h0010_9008
// Mode word 1
`define TAK_M1_DCW 15:0
`define TAK_M1_HIT_CAP 24:16
`define TAK_M1_RESET 32'h0100_0000

// Event descriptor, carried by every header item
`define TAK_DESC_W 72
`define TAK_D_TAG 7:0
`define TAK_D_GEN 15:8
`define TAK_D_CTX 16
`define TAK_D_EIGHT 17
`define TAK_D_THRESHOLD 21:18
`define TAK_D_REQUIRED 29:22
`define TAK_D_DCW 45:30
`define TAK_D_BITMAP_EN 46
`define TAK_D_RECOVERY_EN 47
`define TAK_D_MON_EN 48
`define TAK_D_CAP 56:49
`define TAK_D_SHARE 60:57
`define TAK_D_CHECK 61
`define TAK_D_SELFTEST 62
`define TAK_D_CHAIN_ID 66:63
`define TAK_D_CHAIN_UP 67
`define TAK_D_CHAIN_DOWN 68
`define TAK_D_SPARE_LSB 69

// Event flags (trailer, end-event word, sticky register)
`define TAK_FLAGS_W 32
`define TAK_F_PARITY 0
`define TAK_F_TAG_AHEAD 1
`define TAK_F_TAG_BAD 2
`define TAK_F_TAG_BEHIND 3
`define TAK_F_TIMEOUT 4
`define TAK_F_HIT_CAP 5
`define TAK_F_UPSTREAM 6
`define TAK_F_JOIN_DROP 7
`define TAK_F_SS_RANGE 8
`define TAK_F_ROAD_HITS 9
`define TAK_F_COMB_CAP 10
`define TAK_F_FIT_SAT 11
`define TAK_F_FLUSHED 12
`define TAK_EVENT_FLAGS 13
// Sticky only
`define TAK_F_LOAD_HOLE 16
`define TAK_F_LOAD_FORMAT 17
`define TAK_F_CHECK_OVF 18
`define TAK_F_SELFTEST_ERR 19
`define TAK_F_CHAIN_LSB 20
`define TAK_F_CHAIN 24:20

// Trailer record, carried by every trailer item
`define TAK_TRL_W 144
`define TAK_T_FLAGS 31:0
`define TAK_T_DROPPED 47:32
`define TAK_T_HITS 59:48
`define TAK_T_OUT_SECTOR 71:60
`define TAK_T_ROADS_FIRED 84:72
`define TAK_T_ROADS_KEPT 97:85
`define TAK_T_ROADS_UNFIT 110:98
`define TAK_T_COMBS 126:111
`define TAK_T_TRACKS 142:127
`define TAK_T_COUNTS 142:32
`define TAK_T_HITS_LSB 48

// Info field width of framed streams (holds a descriptor or a trailer)
`define TAK_INFO_W 144

// Item kinds on framed streams
`define TAK_KIND_W 2
`define TAK_K_DATA 2'd0
`define TAK_K_HDR 2'd1
`define TAK_K_TRL 2'd2

// Hit bus lane, ingress to ssmap
`define TAK_IL_W 24
`define TAK_IL_COORD 15:0
`define TAK_IL_MODULE 23:16
// Hit bus lane, ssmap to bank and hitbuf
`define TAK_SL_W 32
`define TAK_SL_COORD 15:0
`define TAK_SL_SS 31:16

// Pattern word, layer l at [18l+17:18l]
`define TAK_PW_SS 15:0
`define TAK_PW_DC 17:16
`define TAK_PW_DC_LSB 16

// Module table entry
`define TAK_MT_W 54
`define TAK_MT_ORIGIN 15:0
`define TAK_MT_SHIFT 19:16
`define TAK_MT_BASE 35:20
`define TAK_MT_COUNT 51:36
`define TAK_MT_IN_SECTOR 52
`define TAK_MT_VALID 53

// Road item, penc to rw, rw to comb and rw to monitor
`define TAK_ROAD_ITEM_W 164
`define TAK_RI_ROAD 11:0
`define TAK_RI_BITMAP 19:12
`define TAK_RI_DROPPED 20
`define TAK_RI_WORDS 163:20

// Hit buffer read data
`define TAK_HB_HEAD_W 18
`define TAK_HB_V0 8
`define TAK_HB_V1 17
`define TAK_HB_HIT_W 41

// Road hits, comb to fit
`define TAK_CH_ROAD_W 39
`define TAK_CH_HIT_W 19
`define TAK_CR_ROAD 11:0
`define TAK_CR_SECTOR 19:12
`define TAK_CR_LAYERS 27:20
`define TAK_CR_MAJORITY 28
`define TAK_CR_MISSING 31:29
`define TAK_CR_ROAD_HITS 32
`define TAK_CR_COMB_CAP 33
`define TAK_CR_NHITS 38:34

// Combinations, comb to fit
`define TAK_CC_DATA_W 211
`define TAK_CC_COMB_W 104
`define TAK_CC_LAYER_W 13

// Queue entries inside comb
`define TAK_COMB_COUNT_W 9
`define TAK_CI_KIND 1:0
`define TAK_CI_ROAD 13:2
`define TAK_CI_SECTOR 21:14
`define TAK_CI_LAYERS 29:22
`define TAK_CI_MAJORITY 30
`define TAK_CI_MISSING 33:31
`define TAK_CI_CAP 42:34
`define TAK_CI_SPARE 47:43
`define TAK_KEEP_W 4
`define TAK_FETCH_HITS_W (`TAK_ROAD_HITS_LAYER * (`TAK_HIDX_W + `TAK_COORD_W))
`define TAK_COMB_CHQ_W      (`TAK_ROAD_W + `TAK_SECTOR_W + `TAK_BITMAP_W + 1 + `TAK_LAYER_W + 1 \
                             + 2 * `TAK_COMB_COUNT_W + `TAK_ROAD_HPOS_W + 1 \
                             + `TAK_ROAD_HITS * `TAK_CH_HIT_W)
`define TAK_COMB_CCQ_W      (`TAK_KIND_W + `TAK_ROAD_HITS * `TAK_HIDX_W \
                             + `TAK_LAYERS * (`TAK_ROAD_HPOS_W + `TAK_KEEP_W) \
                             + 2 * `TAK_COMB_COUNT_W + 1)

// Sector constant set (24 words of 64 bits)
`define TAK_CSET_W 1536
`define TAK_CSET_WORDS 24
`define TAK_CONST_W 18
`define TAK_EXP_W 5
`define TAK_REC_W 18
`define TAK_REC_EXP_W 6
`define TAK_CS_C_LSB 0
`define TAK_CS_E_LSB 1152
`define TAK_CS_O_LSB 1192
`define TAK_CS_R_LSB 1336
`define TAK_CS_Q_LSB 1480
`define TAK_ROWS 8
`define TAK_RES_ROWS 3
`define TAK_PARAMS 5
`define TAK_ACC_W 42
`define TAK_RES_FRAC 6
`define TAK_REST_FRAC 4
`define TAK_RES_W 18
`define TAK_REST_W 22
`define TAK_PARAM_W 18
`define TAK_CHI2_W 24

// Track word (m_track, type bit clear)
`define TAK_TRACK_W 256
`define TAK_TK_ROAD 11:0
`define TAK_TK_SECTOR 19:12
`define TAK_TK_P0_LSB 20
`define TAK_TK_PARAMS 109:20
`define TAK_TK_CHI2 133:110
`define TAK_TK_BITMAP 141:134
`define TAK_TK_HIDX_LSB 142
`define TAK_TK_HIDX 205:142
`define TAK_TK_RESTORED 221:206
`define TAK_TK_MISSING 224:222
`define TAK_TK_MAJORITY 225
`define TAK_TK_TAG 233:226
`define TAK_TK_PSAT 238:234
`define TAK_TK_CHI2_SAT 239
`define TAK_TK_REST_SAT 240
`define TAK_TK_ROAD_HITS 241
`define TAK_TK_COMB_CAP 242
`define TAK_TK_TYPE 255

// End-event word (m_track, type bit set)
`define TAK_EE_TAG 7:0
`define TAK_EE_GEN 15:8
`define TAK_EE_FLAGS 47:16
`define TAK_EE_STICKY 79:48
`define TAK_EE_COUNTS 190:80
`define TAK_EE_TYPE 255

// Monitor words (m_mon)
`define TAK_MON_TYPE 31:30
`define TAK_MON_T_ROAD 2'd0
`define TAK_MON_T_BITMAP 2'd1
`define TAK_MON_T_END 2'd2
`define TAK_MR_ROAD 11:0
`define TAK_MR_DROPPED 12
`define TAK_MR_TAG 20:13
`define TAK_MB_BITMAP 7:0
`define TAK_ME_TAG 7:0
`define TAK_ME_ROADS 20:8
`define TAK_ME_FLUSHED 21
`define TAK_ME_ERROR 22
`define TAK_MON_PARITY 29
`define TAK_MR_CHIP 24:21
`define TAK_MR_BITMAP_FOLLOWS 25
`define TAK_MB_TAG 20:13
`define TAK_ME_CHAIN_ERROR 23
`define TAK_ME_FAULTS 28:24
`define TAK_ME_ROADS_W 13

// Chain faults, in end-event word bits [28:24] and sticky bits [24:20]
`define TAK_CHAIN_FAULTS 5
`define TAK_CF_FORM 0
`define TAK_CF_TAG 1
`define TAK_CF_TIMEOUT 2
`define TAK_CF_COUNT 3
`define TAK_CF_LOST 4

// Chain queues
`define TAK_CHAIN_LOCAL_DEPTH 2048
`define TAK_CHAIN_UP_DEPTH 2048

// Load packet header (s_load, first beat)
`define TAK_LH_TARGET 7:0
`define TAK_LH_ADDR 31:16
`define TAK_LH_COUNT 47:32
`define TAK_LT_PATTERN 8'd0
`define TAK_LT_MODULE 8'd1
`define TAK_LT_SECTOR 8'd2
`define TAK_LT_CONST 8'd3

// Load data beats
`define TAK_LOAD_W 64
`define TAK_LP_HIGH 15:0
`define TAK_LOAD_BANK_LSB 9
`define TAK_MT_ADDR_W 11
`define TAK_CSET_WORD_W 5

// Register offsets (bytes)
`define TAK_R_ID 12'h000
`define TAK_R_BUILD 12'h004
`define TAK_R_CTRL 12'h008
`define TAK_R_STATUS 12'h00C
`define TAK_R_STICKY 12'h010
`define TAK_R_IRQ_MASK 12'h014
`define TAK_R_FREEZE_MASK 12'h018
`define TAK_R_TIMEOUT 12'h01C
`define TAK_R_MODE0 12'h020
`define TAK_R_MODE1 12'h024
`define TAK_R_COMMIT 12'h028
`define TAK_R_SIZES 12'h02C
`define TAK_R_PEND_MODE0 12'h030
`define TAK_R_PEND_MODE1 12'h034
`define TAK_R_ACT_MODE0 12'h038
`define TAK_R_ACT_MODE1 12'h03C
`define TAK_R_CHECK_WORD0 12'h080
`define TAK_R_CHECK_CTRL 12'h0A0
`define TAK_R_CHECK_STATUS 12'h0A4
`define TAK_R_CHECK_RESULT 12'h0A8
`define TAK_R_SPY_CTRL 12'h0C0
`define TAK_R_SPY_STATUS 12'h0C4
`define TAK_R_SPY_ADDR 12'h0C8
`define TAK_R_SPY_DATA 12'h0CC
`define TAK_R_SELFTEST_CTRL 12'h0E0
`define TAK_R_SELFTEST_STATUS 12'h0E4
`define TAK_R_SELFTEST_ERRORS 12'h0E8
`define TAK_R_SELFTEST_RECORD 12'h0EC
`define TAK_R_CHAIN 12'h040
`define TAK_R_CHAIN_TIMEOUT 12'h044
`define TAK_R_CHAIN_STATUS 12'h048
`define TAK_R_CHAIN_LEVEL 12'h04C
`define TAK_R_COUNTER0 12'h100
`define TAK_ID_VALUE 32'h5441_4B12
`define TAK_TIMEOUT_RESET 16'd1024
`define TAK_CHAIN_TIMEOUT_W 20
`define TAK_CHAIN_TIMEOUT_RESET 20'd4096

// Register fields
`define TAK_CTRL_RUN 0
`define TAK_CTRL_FLUSH 1
`define TAK_CTRL_CLEAR 2
`define TAK_CMT_TAG 7:0
`define TAK_CMT_BY_TAG 8
`define TAK_CHK_MASK 7:0
`define TAK_CHK_START 8
`define TAK_SPYC_TAP 3:0
`define TAK_SPYC_RELEASE 8
`define TAK_SPYA_W 20
`define TAK_SPYA_POS 15:0
`define TAK_SPYA_WORD 19:16
`define TAK_STC_FIRST 11:0
`define TAK_STC_COUNT 28:16
`define TAK_STC_START 31
`define TAK_STS_CURRENT 12:0
`define TAK_STS_BUSY 16
`define TAK_STS_DONE 17
`define TAK_STS_PASS 18
`define TAK_STS_REFUSED 19
`define TAK_STS_ABORTED 20
`define TAK_STS_LOST 21
`define TAK_STE_COUNT 15:0
`define TAK_STR_A 11:0
`define TAK_STR_B 23:12
`define TAK_STR_KIND 25:24
`define TAK_STR_VALID 31
`define TAK_STK_W 2
`define TAK_STK_MISSING 2'd1
`define TAK_STK_EXTRA 2'd2
`define TAK_ST_RECORDS 16
`define TAK_ST_RECORD_PTR_W ($clog2(`TAK_ST_RECORDS) + 1)
`define TAK_ST_ERRORS_W 16
// Counts of pattern addresses, up to the whole address space
`define TAK_ST_COUNT_W (`TAK_ROAD_W + 1)
`define TAK_CH_W 10
`define TAK_CH_ID 3:0
`define TAK_CH_UP 8
`define TAK_CH_DOWN 9
`define TAK_CHS_ACTIVE 9:0
`define TAK_CHS_LOST 16
`define TAK_CHS_JOINED 17
`define TAK_CHS_OPEN 18
`define TAK_CHL_LOCAL 15:0
`define TAK_CHL_UP 31:16

// Counters
`define TAK_COUNTERS 31
`define TAK_C_CHAIN_DROPPED 23
`define TAK_C_CHAIN_IDLE_DROPS 24
`define TAK_C_CHAIN_ROADS 25
`define TAK_C_CHAIN_FLAG0 26

// SIZES register
`define TAK_SZ_LAYERS 7:0
`define TAK_SZ_SECTORS 19:8
`define TAK_SZ_HITS 31:20

`endif
