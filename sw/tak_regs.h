/* Tacking-AM registers and word formats for software */
#ifndef TAK_REGS_H
#define TAK_REGS_H

/* Register offsets (bytes) */
#define TAK_REG_ID           0x000u
#define TAK_REG_BUILD        0x004u
#define TAK_REG_CTRL         0x008u
#define TAK_REG_STATUS       0x00Cu
#define TAK_REG_STICKY       0x010u
#define TAK_REG_IRQ_MASK     0x014u
#define TAK_REG_FREEZE_MASK  0x018u
#define TAK_REG_TIMEOUT      0x01Cu
#define TAK_REG_MODE0        0x020u
#define TAK_REG_MODE1        0x024u
#define TAK_REG_COMMIT       0x028u
#define TAK_REG_SIZES        0x02Cu
#define TAK_REG_PEND_MODE0   0x030u
#define TAK_REG_PEND_MODE1   0x034u
#define TAK_REG_ACT_MODE0    0x038u
#define TAK_REG_ACT_MODE1    0x03Cu
#define TAK_REG_CHAIN        0x040u
#define TAK_REG_CHAIN_TIMEOUT 0x044u
#define TAK_REG_CHAIN_STATUS 0x048u
#define TAK_REG_CHAIN_LEVEL  0x04Cu
#define TAK_REG_CHECK_WORD(k) (0x080u + 4u * (unsigned)(k))
#define TAK_REG_CHECK_CTRL   0x0A0u
#define TAK_REG_CHECK_STATUS 0x0A4u
#define TAK_REG_CHECK_RESULT 0x0A8u
#define TAK_REG_SPY_CTRL     0x0C0u
#define TAK_REG_SPY_STATUS   0x0C4u
#define TAK_REG_SPY_ADDR     0x0C8u
#define TAK_REG_SPY_DATA     0x0CCu
#define TAK_REG_SELFTEST_CTRL   0x0E0u
#define TAK_REG_SELFTEST_STATUS 0x0E4u
#define TAK_REG_SELFTEST_ERRORS 0x0E8u
#define TAK_REG_SELFTEST_RECORD 0x0ECu
#define TAK_REG_COUNTER(k)   (0x100u + 4u * (unsigned)(k))

/* Reset and fixed values */
#define TAK_ID_VALUE         0x54414B12u
#define TAK_ID_CODE_SHIFT    8
#define TAK_ID_MAJOR_SHIFT   4
#define TAK_ID_MINOR_SHIFT   0
#define TAK_MODE0_RESET      0x00109008u
#define TAK_MODE1_RESET      0x01000000u
#define TAK_TIMEOUT_RESET    1024u
#define TAK_CHAIN_TIMEOUT_RESET 4096u

/* BUILD */
#define TAK_BUILD_BANKS_SHIFT     0
#define TAK_BUILD_BANKS_MASK      0x000000FFu
#define TAK_BUILD_PATTERNS_SHIFT  8
#define TAK_BUILD_PATTERNS_MASK   0x00FFFF00u

/* SIZES */
#define TAK_SIZES_LAYERS_SHIFT    0
#define TAK_SIZES_LAYERS_MASK     0x000000FFu
#define TAK_SIZES_SECTORS_SHIFT   8
#define TAK_SIZES_SECTORS_MASK    0x000FFF00u
#define TAK_SIZES_HITS_SHIFT      20
#define TAK_SIZES_HITS_MASK       0xFFF00000u

/* CTRL; every write also writes run */
#define TAK_CTRL_RUN             0x00000001u
#define TAK_CTRL_FLUSH           0x00000002u
#define TAK_CTRL_COUNTER_CLEAR   0x00000004u

/* STATUS */
#define TAK_STATUS_IDLE           0x00000001u
#define TAK_STATUS_COMMIT_PENDING 0x00000002u
#define TAK_STATUS_FLUSH_BUSY     0x00000004u
#define TAK_STATUS_LOAD_OPEN      0x00000008u
#define TAK_STATUS_CHECK_BUSY     0x00000010u
#define TAK_STATUS_SPY_FROZEN     0x00000020u
#define TAK_STATUS_COPY_WALK      0x00000040u
#define TAK_STATUS_SELFTEST_BUSY  0x00000080u
#define TAK_STATUS_ACT_GEN_SHIFT  8
#define TAK_STATUS_ACT_GEN_MASK   0x0000FF00u
#define TAK_STATUS_PEND_GEN_SHIFT 16
#define TAK_STATUS_PEND_GEN_MASK  0x00FF0000u
#define TAK_STATUS_TAG_SHIFT      24
#define TAK_STATUS_TAG_MASK       0xFF000000u

/* Flags: event flags 0..12, sticky-only flags 16..24 */
#define TAK_FLAG_PARITY       0
#define TAK_FLAG_TAG_AHEAD    1
#define TAK_FLAG_TAG_BAD      2
#define TAK_FLAG_TAG_BEHIND   3
#define TAK_FLAG_TIMEOUT      4
#define TAK_FLAG_HIT_CAP      5
#define TAK_FLAG_UPSTREAM     6
#define TAK_FLAG_JOIN_DROP    7
#define TAK_FLAG_SS_RANGE     8
#define TAK_FLAG_ROAD_HITS    9
#define TAK_FLAG_COMB_CAP     10
#define TAK_FLAG_FIT_SAT      11
#define TAK_FLAG_FLUSHED      12
#define TAK_FLAG_LOAD_HOLE    16
#define TAK_FLAG_LOAD_FORMAT  17
#define TAK_FLAG_CHECK_OVF    18
#define TAK_FLAG_SELFTEST_ERR 19
#define TAK_FLAG_CHAIN_FORM   20
#define TAK_FLAG_CHAIN_TAG    21
#define TAK_FLAG_CHAIN_TIMEOUT 22
#define TAK_FLAG_CHAIN_COUNT  23
#define TAK_FLAG_CHAIN_LOST   24
#define TAK_EVENT_FLAGS       13
#define TAK_EVENT_FLAG_MASK   0x00001FFFu
#define TAK_STICKY_MASK       0x01FF1FFFu
/* monitor error bit covers flags PARITY..SS_RANGE */
#define TAK_MON_ERROR_FLAGS   0x000001FFu

/* MODE0 */
#define TAK_MODE0_THRESHOLD_SHIFT 0
#define TAK_MODE0_THRESHOLD_MASK  0x0000000Fu
#define TAK_MODE0_REQUIRED_SHIFT  4
#define TAK_MODE0_REQUIRED_MASK   0x00000FF0u
#define TAK_MODE0_EIGHT           0x00001000u
#define TAK_MODE0_BITMAP_EN       0x00002000u
#define TAK_MODE0_RECOVERY_EN     0x00004000u
#define TAK_MODE0_MON_EN          0x00008000u
#define TAK_MODE0_CAP_SHIFT       16
#define TAK_MODE0_CAP_MASK        0x00FF0000u
#define TAK_MODE0_SHARE_SHIFT     24
#define TAK_MODE0_SHARE_MASK      0x0F000000u

/* MODE1 */
#define TAK_MODE1_DCW_SHIFT(l)    (2u * (unsigned)(l))
#define TAK_MODE1_DCW_MASK(l)     (0x3u << TAK_MODE1_DCW_SHIFT(l))
#define TAK_MODE1_HIT_CAP_SHIFT   16
#define TAK_MODE1_HIT_CAP_MASK    0x01FF0000u

/* COMMIT (write: tag, by tag; read adds pending and the event that took it) */
#define TAK_COMMIT_TAG_SHIFT  0
#define TAK_COMMIT_TAG_MASK   0x000000FFu
#define TAK_COMMIT_BY_TAG     0x00000100u
#define TAK_COMMIT_PENDING    0x00000200u
#define TAK_COMMIT_TAKEN      0x00000400u
#define TAK_COMMIT_TAKEN_TAG_SHIFT 24
#define TAK_COMMIT_TAKEN_TAG_MASK  0xFF000000u

/* TIMEOUT */
#define TAK_TIMEOUT_MASK      0x0000FFFFu

/* Road chaining: CHAIN, CHAIN_TIMEOUT, CHAIN_STATUS and CHAIN_LEVEL */
#define TAK_CHAIN_ID_SHIFT            0
#define TAK_CHAIN_ID_MASK             0x0000000Fu
#define TAK_CHAIN_UP                  0x00000100u
#define TAK_CHAIN_DOWN                0x00000200u
#define TAK_CHAIN_TIMEOUT_MASK        0x000FFFFFu
#define TAK_CHAIN_STATUS_ACTIVE_SHIFT 0
#define TAK_CHAIN_STATUS_ACTIVE_MASK  0x000003FFu
#define TAK_CHAIN_STATUS_LOST         0x00010000u
#define TAK_CHAIN_STATUS_JOINED       0x00020000u
#define TAK_CHAIN_STATUS_OPEN         0x00040000u
#define TAK_CHAIN_LEVEL_LOCAL_SHIFT   0
#define TAK_CHAIN_LEVEL_LOCAL_MASK    0x0000FFFFu
#define TAK_CHAIN_LEVEL_UP_SHIFT      16
#define TAK_CHAIN_LEVEL_UP_MASK       0xFFFF0000u
#define TAK_CHAIN_LOCAL_DEPTH         2048u
#define TAK_CHAIN_UP_DEPTH            2048u
/* chain fault c is end-event word bit 24 + c and sticky flag 20 + c */
#define TAK_CHAIN_FAULT_FORM          0
#define TAK_CHAIN_FAULT_TAG           1
#define TAK_CHAIN_FAULT_TIMEOUT       2
#define TAK_CHAIN_FAULT_COUNT         3
#define TAK_CHAIN_FAULT_LOST          4
#define TAK_CHAIN_FAULTS              5

/* Check-pattern */
#define TAK_CHECK_WORD_MASK        0x0003FFFFu
#define TAK_CHECK_CTRL_MASK_SHIFT  0
#define TAK_CHECK_CTRL_MASK_MASK   0x000000FFu
#define TAK_CHECK_CTRL_START       0x00000100u
#define TAK_CHECK_STATUS_COUNT_MASK 0x00001FFFu
#define TAK_CHECK_STATUS_BUSY      0x00010000u
#define TAK_CHECK_STATUS_DONE      0x00020000u
#define TAK_CHECK_STATUS_REFUSED   0x00040000u
#define TAK_CHECK_RESULT_ADDR_MASK 0x00000FFFu
#define TAK_CHECK_RESULT_VALID     0x80000000u
#define TAK_CHECK_RESULTS          256u

/* Bank self-test */
#define TAK_SELFTEST_CTRL_FIRST_SHIFT   0
#define TAK_SELFTEST_CTRL_FIRST_MASK    0x00000FFFu
#define TAK_SELFTEST_CTRL_COUNT_SHIFT   16
#define TAK_SELFTEST_CTRL_COUNT_MASK    0x1FFF0000u
#define TAK_SELFTEST_CTRL_START         0x80000000u
#define TAK_SELFTEST_STATUS_CURRENT_MASK 0x00001FFFu
#define TAK_SELFTEST_STATUS_BUSY        0x00010000u
#define TAK_SELFTEST_STATUS_DONE        0x00020000u
#define TAK_SELFTEST_STATUS_PASS        0x00040000u
#define TAK_SELFTEST_STATUS_REFUSED     0x00080000u
#define TAK_SELFTEST_STATUS_ABORTED     0x00100000u
#define TAK_SELFTEST_STATUS_LOST        0x00200000u
#define TAK_SELFTEST_ERRORS_MASK        0x0000FFFFu
#define TAK_SELFTEST_RECORD_A_MASK      0x00000FFFu
#define TAK_SELFTEST_RECORD_B_SHIFT     12
#define TAK_SELFTEST_RECORD_B_MASK      0x00FFF000u
#define TAK_SELFTEST_RECORD_KIND_SHIFT  24
#define TAK_SELFTEST_RECORD_KIND_MASK   0x03000000u
#define TAK_SELFTEST_RECORD_VALID       0x80000000u
#define TAK_SELFTEST_KIND_MISSING       1u
#define TAK_SELFTEST_KIND_EXTRA         2u
#define TAK_SELFTEST_RECORDS            16u

/* Spy */
#define TAK_SPY_TAPS               11u
#define TAK_SPY_TAP_MON            8u
#define TAK_SPY_TAP_TRACK          9u
#define TAK_SPY_TAP_CHAIN          10u
#define TAK_SPY_CTRL_TAP_MASK      0x0000000Fu
#define TAK_SPY_CTRL_RELEASE       0x00000100u
#define TAK_SPY_CTRL_WRAPPED       0x00000200u
#define TAK_SPY_CTRL_WRPOS_SHIFT   16
#define TAK_SPY_CTRL_WRPOS_MASK    0xFFFF0000u
#define TAK_SPY_STATUS_FROZEN      0x00000001u
#define TAK_SPY_STATUS_OVERWRITTEN 0x00000002u
#define TAK_SPY_STATUS_MISSING     0x00000004u
#define TAK_SPY_STATUS_TAG_SHIFT   8
#define TAK_SPY_STATUS_TAG_MASK    0x0000FF00u
#define TAK_SPY_STATUS_START_SHIFT 16
#define TAK_SPY_STATUS_START_MASK  0xFFFF0000u
#define TAK_SPY_ADDR_ENTRY_MASK    0x0000FFFFu
#define TAK_SPY_ADDR_WORD_SHIFT    16
#define TAK_SPY_ADDR_WORD_MASK     0x000F0000u
#define TAK_SPY_LAST               0x00000100u
#define TAK_SPY_TAG_MASK           0x000000FFu

/* Counters */
#define TAK_CNT_EVENTS       0
#define TAK_CNT_DROPPED      1
#define TAK_CNT_HITS         2
#define TAK_CNT_OUT_SECTOR   3
#define TAK_CNT_ROADS_FIRED  4
#define TAK_CNT_ROADS_KEPT   5
#define TAK_CNT_ROADS_UNFIT  6
#define TAK_CNT_COMBS        7
#define TAK_CNT_TRACKS       8
#define TAK_CNT_IDLE_DROPS   9
#define TAK_CNT_FLAG(f)      (10 + (f))
#define TAK_CNT_CHAIN_DROPPED    23
#define TAK_CNT_CHAIN_IDLE_DROPS 24
#define TAK_CNT_CHAIN_ROADS      25
#define TAK_CNT_FLAG_CHAIN(c)    (26 + (c))
#define TAK_COUNTERS         31

/* s_hit words */
#define TAK_HIT_COORD_MASK    0x0000FFFFu
#define TAK_HIT_MODULE_SHIFT  16
#define TAK_HIT_MODULE_MASK   0x00FF0000u
#define TAK_HIT_PARITY        0x80000000u
#define TAK_IEE_UPFLAGS_MASK  0x000000FFu
#define TAK_TAG_AHEAD_LIMIT   4

/* Load packets */
#define TAK_LOAD_TARGET_SHIFT  0
#define TAK_LOAD_TARGET_MASK   0x00000000000000FFull
#define TAK_LOAD_ADDR_SHIFT    16
#define TAK_LOAD_ADDR_MASK     0x00000000FFFF0000ull
#define TAK_LOAD_COUNT_SHIFT   32
#define TAK_LOAD_COUNT_MASK    0x0000FFFF00000000ull
#define TAK_LOAD_HEADER(target, addr, count) \
  (((unsigned long long)((target) & 0xFFu)) | \
   ((unsigned long long)((addr) & 0xFFFFu) << TAK_LOAD_ADDR_SHIFT) | \
   ((unsigned long long)((count) & 0xFFFFu) << TAK_LOAD_COUNT_SHIFT))
#define TAK_LT_PATTERN         0u
#define TAK_LT_MODULE          1u
#define TAK_LT_SECTOR          2u
#define TAK_LT_CONST           3u
#define TAK_PATTERN_BEATS      3u
#define TAK_CONST_BEATS        24u
#define TAK_MODULE_ENTRIES     2048u
#define TAK_SECTOR_ENTRIES     4096u
#define TAK_SECTORS            256u
#define TAK_PATTERNS_MAX       4096u
#define TAK_BANK_STRIDE        512u

/* Pattern layer word, layer l at bit 18l of the 144-bit pattern */
#define TAK_PW_BITS            18
#define TAK_PW_SS_MASK         0x0FFFFu
#define TAK_PW_DC_SHIFT        16
#define TAK_PW_DC_MASK         0x30000u

/* Module-table entry (64-bit load beat) */
#define TAK_MT_ORIGIN_SHIFT    0
#define TAK_MT_ORIGIN_MASK     0x000000000000FFFFull
#define TAK_MT_SHIFT_SHIFT     16
#define TAK_MT_SHIFT_MASK      0x00000000000F0000ull
#define TAK_MT_BASE_SHIFT      20
#define TAK_MT_BASE_MASK       0x0000000FFFF00000ull
#define TAK_MT_COUNT_SHIFT     36
#define TAK_MT_COUNT_MASK      0x000FFFF000000000ull
#define TAK_MT_IN_SECTOR       (1ull << 52)
#define TAK_MT_VALID           (1ull << 53)
#define TAK_MT_ADDR(layer, module) (256u * (unsigned)(layer) + (unsigned)(module))

/* Constant set, bit positions in the 1536-bit set (beat i = bits 64i+63..64i) */
#define TAK_CS_C_LSB(row, layer) (18u * (8u * (unsigned)(row) + (unsigned)(layer)))
#define TAK_CS_E_LSB(row)        (1152u + 5u * (unsigned)(row))
#define TAK_CS_O_LSB(row)        (1192u + 18u * (unsigned)(row))
#define TAK_CS_R_LSB(layer)      (1336u + 18u * (unsigned)(layer))
#define TAK_CS_Q_LSB(layer)      (1480u + 6u * (unsigned)(layer))
#define TAK_CS_C_BITS            18
#define TAK_CS_E_BITS            5
#define TAK_CS_O_BITS            18
#define TAK_CS_R_BITS            18
#define TAK_CS_Q_BITS            6

/*
 * Track and end-event words are 256 bits, read as eight 32-bit words with word 0 = bits 31..0.
 * Fields are given as bit positions; TAK_WORD and TAK_SHIFT turn a position into a word index
 * and a shift. Fields that cross a word boundary must be assembled from two words.
 */
#define TAK_WORD(bit)   ((unsigned)(bit) / 32u)
#define TAK_SHIFT(bit)  ((unsigned)(bit) % 32u)

/* Track word (type bit clear) */
#define TAK_TK_ROAD_LSB       0
#define TAK_TK_ROAD_BITS      12
#define TAK_TK_SECTOR_LSB     12
#define TAK_TK_SECTOR_BITS    8
#define TAK_TK_P_LSB(k)       (20u + 18u * (unsigned)(k))
#define TAK_TK_P_BITS         18
#define TAK_TK_CHI2_LSB       110
#define TAK_TK_CHI2_BITS      24
#define TAK_TK_BITMAP_LSB     134
#define TAK_TK_BITMAP_BITS    8
#define TAK_TK_HIDX_LSB(l)    (142u + 8u * (unsigned)(l))
#define TAK_TK_HIDX_BITS      8
#define TAK_TK_RESTORED_LSB   206
#define TAK_TK_RESTORED_BITS  16
#define TAK_TK_MISSING_LSB    222
#define TAK_TK_MISSING_BITS   3
#define TAK_TK_MAJORITY_BIT   225
#define TAK_TK_TAG_LSB        226
#define TAK_TK_TAG_BITS       8
#define TAK_TK_PSAT_LSB       234
#define TAK_TK_PSAT_BITS      5
#define TAK_TK_CHI2_SAT_BIT   239
#define TAK_TK_REST_SAT_BIT   240
#define TAK_TK_ROAD_HITS_BIT  241
#define TAK_TK_COMB_CAP_BIT   242
#define TAK_TK_TYPE_BIT       255

/* End-event word (type bit set) */
#define TAK_EE_TAG_LSB          0
#define TAK_EE_GEN_LSB          8
#define TAK_EE_FLAGS_LSB        16
#define TAK_EE_STICKY_LSB       48
#define TAK_EE_DROPPED_LSB      80
#define TAK_EE_DROPPED_BITS     16
#define TAK_EE_HITS_LSB         96
#define TAK_EE_HITS_BITS        12
#define TAK_EE_OUT_SECTOR_LSB   108
#define TAK_EE_OUT_SECTOR_BITS  12
#define TAK_EE_ROADS_FIRED_LSB  120
#define TAK_EE_ROADS_FIRED_BITS 13
#define TAK_EE_ROADS_KEPT_LSB   133
#define TAK_EE_ROADS_KEPT_BITS  13
#define TAK_EE_ROADS_UNFIT_LSB  146
#define TAK_EE_ROADS_UNFIT_BITS 13
#define TAK_EE_COMBS_LSB        159
#define TAK_EE_COMBS_BITS       16
#define TAK_EE_TRACKS_LSB       175
#define TAK_EE_TRACKS_BITS      16
#define TAK_EE_TYPE_BIT         255

/* Monitor words (32 bit), even parity over all 32 bits */
#define TAK_MON_TYPE_SHIFT     30
#define TAK_MON_TYPE_MASK      0xC0000000u
#define TAK_MON_TYPE_ROAD      0u
#define TAK_MON_TYPE_BITMAP    1u
#define TAK_MON_TYPE_END       2u
#define TAK_MON_PARITY         0x20000000u
#define TAK_MON_ROAD_MASK      0x00000FFFu
#define TAK_MON_DROPPED        0x00001000u
#define TAK_MON_ROAD_TAG_SHIFT 13
#define TAK_MON_ROAD_TAG_MASK  0x001FE000u
#define TAK_MON_ROAD_CHIP_SHIFT 21
#define TAK_MON_ROAD_CHIP_MASK 0x01E00000u
#define TAK_MON_BITMAP_FOLLOWS 0x02000000u
#define TAK_MON_BITMAP_MASK    0x000000FFu
#define TAK_MON_BITMAP_TAG_SHIFT 13
#define TAK_MON_BITMAP_TAG_MASK 0x001FE000u
#define TAK_MON_END_TAG_MASK   0x000000FFu
#define TAK_MON_END_ROADS_SHIFT 8
#define TAK_MON_END_ROADS_MASK 0x001FFF00u
#define TAK_MON_END_FLUSHED    0x00200000u
#define TAK_MON_END_ERROR      0x00400000u
#define TAK_MON_END_CHAIN_ERROR 0x00800000u
#define TAK_MON_END_FAULTS_SHIFT 24
#define TAK_MON_END_FAULTS_MASK 0x1F000000u

#endif
