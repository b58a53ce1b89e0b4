/* =============================================================================
 * hmb_regs.h : Haast-MBISR register map for software
 * =============================================================================
 */

#ifndef HMB_REGS_H
#define HMB_REGS_H

/* =============================================================================
 * Register offsets (bytes from the block base)
 * =============================================================================
 */
#define HMB_ID_OFFSET          0x000u
#define HMB_CONFIG_OFFSET      0x004u
#define HMB_CMD_OFFSET         0x008u
#define HMB_CTRL_OFFSET        0x00Cu
#define HMB_STATUS_OFFSET      0x010u
#define HMB_ERROR_OFFSET       0x014u
#define HMB_IRQ_OFFSET         0x018u
#define HMB_BUDGET_OFFSET      0x01Cu
#define HMB_CNT_PASS_OFFSET    0x020u
#define HMB_CNT_FAIL_OFFSET    0x024u
#define HMB_CNT_REPAIR_OFFSET  0x028u
#define HMB_CNT_IRREP_OFFSET   0x02Cu
#define HMB_CNT_TAGERR_OFFSET  0x030u
#define HMB_RUN_CYCLES_OFFSET  0x034u
#define HMB_ENABLE_OFFSET(i)   (0x040u + 4u * (unsigned)(i))
#define HMB_MEM_STATUS_OFFSET(i) (0x080u + 4u * (unsigned)(i))
#define HMB_UC_OPS_OFFSET(e)   (0x100u + 8u * (unsigned)(e))
#define HMB_UC_CTRL_OFFSET(e)  (0x104u + 8u * (unsigned)(e))
#define HMB_RRF_ADDR_OFFSET    0x180u
#define HMB_RRF_CMD_OFFSET     0x184u
#define HMB_RRF_DATA_OFFSET(i) (0x190u + 4u * (unsigned)(i))
#define HMB_RRF_FLAGS_OFFSET   0x1A0u
#define HMB_FLOG_CTRL_OFFSET   0x1B0u
#define HMB_FLOG_STATUS_OFFSET 0x1B4u
#define HMB_FLOG_PTR_OFFSET    0x1B8u
#define HMB_FLOG_DATA_OFFSET(w) (0x1C0u + 4u * (unsigned)(w))
#define HMB_FUSE_STATUS_OFFSET 0x1E0u

/* register array sizes */
#define HMB_ENABLE_COUNT       8u
#define HMB_MEM_STATUS_COUNT   32u
#define HMB_UC_ELEMS           16u
#define HMB_RRF_DATA_COUNT     4u
#define HMB_FLOG_DATA_COUNT    7u

/* =============================================================================
 * ID and CONFIG
 * =============================================================================
 */
#define HMB_ID_VALUE           0x484D4210u  /* release 1.0 */

#define HMB_ID_MINOR_SHIFT     0u
#define HMB_ID_MINOR_MASK      (0xFu << HMB_ID_MINOR_SHIFT)
#define HMB_ID_MAJOR_SHIFT     4u
#define HMB_ID_MAJOR_MASK      (0xFu << HMB_ID_MAJOR_SHIFT)
#define HMB_ID_PREFIX_SHIFT    8u
#define HMB_ID_PREFIX_MASK     (0xFFFFFFu << HMB_ID_PREFIX_SHIFT)
#define HMB_VERSION_MAJOR      1u
#define HMB_VERSION_MINOR      0u

#define HMB_CONFIG_COLLARS_SHIFT  0u
#define HMB_CONFIG_COLLARS_MASK   (0x1FFu << HMB_CONFIG_COLLARS_SHIFT)
#define HMB_CONFIG_SLOTS_SHIFT    9u
#define HMB_CONFIG_SLOTS_MASK     (0xFu << HMB_CONFIG_SLOTS_SHIFT)
#define HMB_CONFIG_FAIL_LOG_EN    (1u << 16)
#define HMB_CONFIG_FUSE_EN        (1u << 17)
#define HMB_CONFIG_TAP_EN         (1u << 18)

/* =============================================================================
 * CMD opcodes
 * =============================================================================
 */
#define HMB_CMD_OPCODE_MASK    0xFu
#define HMB_CMD_TEST           1u
#define HMB_CMD_REPAIR         2u
#define HMB_CMD_DIAG           3u
#define HMB_CMD_LOAD           4u
#define HMB_CMD_FUSE_SENSE     5u
#define HMB_CMD_FUSE_PROG      6u
#define HMB_CMD_RESUME         7u
#define HMB_CMD_ABORT          8u

/* =============================================================================
 * CTRL, STATUS, ERROR and IRQ bits
 * =============================================================================
 */
#define HMB_CTRL_ABORT_STOP    (1u << 0)
#define HMB_CTRL_IRQ_EN        (1u << 1)

#define HMB_STATUS_BUSY        (1u << 0)
#define HMB_STATUS_STOPPED     (1u << 1)
#define HMB_STATUS_REPAIR_DONE (1u << 2)
#define HMB_STATUS_LOAD_ERROR  (1u << 3)
#define HMB_STATUS_RRF_READY   (1u << 4)
#define HMB_STATUS_RESET       0x1u

/* write one to clear */
#define HMB_ERROR_CMD          (1u << 0)
#define HMB_ERROR_WEIGHT       (1u << 1)
#define HMB_ERROR_TAG          (1u << 2)
#define HMB_ERROR_LOAD         (1u << 3)
#define HMB_ERROR_FUSE         (1u << 4)
#define HMB_ERROR_ALL          0x1Fu

/* write one to clear */
#define HMB_IRQ_DONE           (1u << 0)

/* =============================================================================
 * BUDGET and counters
 * =============================================================================
 */
#define HMB_BUDGET_MASK        0xFFFu
#define HMB_BUDGET_RESET       0xFFFu

#define HMB_CNT_MASK           0xFFFFu

/* =============================================================================
 * ENABLE and MEM_STATUS
 * =============================================================================
 */
/* memory m is bit (m % 32) of ENABLE[m / 32] */
#define HMB_ENABLE_INDEX(m)    ((unsigned)(m) >> 5)
#define HMB_ENABLE_BIT(m)      (1u << ((unsigned)(m) & 31u))

/* memory m is nibble (m % 8) of MEM_STATUS[m / 8] */
#define HMB_MEM_STATUS_INDEX(m) ((unsigned)(m) >> 3)
#define HMB_MEM_STATUS_SHIFT(m) (4u * ((unsigned)(m) & 7u))
#define HMB_MEM_STATUS_MASK     0xFu
#define HMB_MEM_STATUS_GET(word, m) \
  (((word) >> HMB_MEM_STATUS_SHIFT(m)) & HMB_MEM_STATUS_MASK)

#define HMB_MEM_NOT_TESTED     0u
#define HMB_MEM_TESTING        1u
#define HMB_MEM_PASS           2u
#define HMB_MEM_FAIL           3u
#define HMB_MEM_REPAIRED       4u
#define HMB_MEM_IRREPARABLE    5u
#define HMB_MEM_SKIPPED        6u

/* =============================================================================
 * Microcode elements
 * =============================================================================
 */
#define HMB_UC_CTRL_DOWN             (1u << 0)
#define HMB_UC_CTRL_COL_FAST         (1u << 1)
#define HMB_UC_CTRL_BG_SHIFT         2u
#define HMB_UC_CTRL_BG_MASK          (0x3u << HMB_UC_CTRL_BG_SHIFT)
#define HMB_UC_CTRL_LAST             (1u << 4)
#define HMB_UC_CTRL_PAUSE            (1u << 5)
#define HMB_UC_CTRL_LOOP_EN          (1u << 6)
#define HMB_UC_CTRL_LOOP_TO_SHIFT    7u
#define HMB_UC_CTRL_LOOP_TO_MASK     (0xFu << HMB_UC_CTRL_LOOP_TO_SHIFT)
#define HMB_UC_CTRL_LOOP_COUNT_SHIFT 16u
#define HMB_UC_CTRL_LOOP_COUNT_MASK  (0xFFu << HMB_UC_CTRL_LOOP_COUNT_SHIFT)

#define HMB_BG_SOLID           0u
#define HMB_BG_CHECKER         1u
#define HMB_BG_ROW_STRIPE      2u
#define HMB_BG_COL_STRIPE      3u

/* operation i is a write when bit i is set, its data is bit 8 + i */
#define HMB_UC_OPS_WRITE_SHIFT   0u
#define HMB_UC_OPS_WRITE_MASK    (0xFFu << HMB_UC_OPS_WRITE_SHIFT)
#define HMB_UC_OPS_DATA_SHIFT    8u
#define HMB_UC_OPS_DATA_MASK     (0xFFu << HMB_UC_OPS_DATA_SHIFT)
#define HMB_UC_OPS_LAST_OP_SHIFT 16u
#define HMB_UC_OPS_LAST_OP_MASK  (0x7u << HMB_UC_OPS_LAST_OP_SHIFT)
#define HMB_UC_MAX_OPS           8u

/* =============================================================================
 * Repair register file access
 * =============================================================================
 */
#define HMB_RRF_ADDR_MASK      0xFFu

#define HMB_RRF_CMD_READ       1u
/* refused with ERROR.CMD when a valid spare is not below the memory's rows or width */
#define HMB_RRF_CMD_WRITE      2u

/* spares 0 to 3 are row spares, 4 to 7 column spares */
#define HMB_SPARE_ROWS         4u
#define HMB_SPARE_COLS         4u
#define HMB_SPARES             8u
#define HMB_SPARE_COL(j)       (HMB_SPARE_ROWS + (unsigned)(j))

/* spare s sits in RRF_DATA[s / 2], in the low half for even s */
#define HMB_RRF_DATA_INDEX(s)  ((unsigned)(s) >> 1)
#define HMB_RRF_DATA_SHIFT(s)  (16u * ((unsigned)(s) & 1u))

/* spare field, before the shift above */
#define HMB_SPARE_VALID        (1u << 15)
#define HMB_SPARE_FUSED        (1u << 14)
#define HMB_SPARE_ADDR_MASK    0x3FFFu
#define HMB_SPARE_FIELD_MASK   0xFFFFu

/* fresh flag of spare s */
#define HMB_RRF_FLAGS_FRESH(s) (1u << (unsigned)(s))
#define HMB_RRF_FLAGS_MASK     0xFFu

/* =============================================================================
 * Fail log
 * =============================================================================
 */
#define HMB_FLOG_CTRL_STOP_N_MASK     0xFFu
#define HMB_FLOG_STOP_N_MAX           96u

#define HMB_FLOG_STATUS_COUNT_SHIFT   0u
#define HMB_FLOG_STATUS_COUNT_MASK    (0xFFu << HMB_FLOG_STATUS_COUNT_SHIFT)
#define HMB_FLOG_STATUS_DROPPED_SHIFT 16u
#define HMB_FLOG_STATUS_DROPPED_MASK  (0xFFFFu << HMB_FLOG_STATUS_DROPPED_SHIFT)

#define HMB_FLOG_PTR_MASK             0x7Fu
#define HMB_FLOG_DEPTH                128u

/* FLOG_DATA[0] */
#define HMB_FLOG_COLLAR_SHIFT         0u
#define HMB_FLOG_COLLAR_MASK          (0xFFu << HMB_FLOG_COLLAR_SHIFT)
#define HMB_FLOG_ELEM_SHIFT           8u
#define HMB_FLOG_ELEM_MASK            (0xFu << HMB_FLOG_ELEM_SHIFT)
#define HMB_FLOG_OP_SHIFT             12u
#define HMB_FLOG_OP_MASK              (0x7u << HMB_FLOG_OP_SHIFT)
#define HMB_FLOG_LOOP_SHIFT           16u
#define HMB_FLOG_LOOP_MASK            (0xFFu << HMB_FLOG_LOOP_SHIFT)

/* FLOG_DATA[1] */
#define HMB_FLOG_ROW_SHIFT            0u
#define HMB_FLOG_ROW_MASK             (0x3FFFu << HMB_FLOG_ROW_SHIFT)
#define HMB_FLOG_COL_SHIFT            16u
#define HMB_FLOG_COL_MASK             (0xFu << HMB_FLOG_COL_SHIFT)

/* FLOG_DATA[2 + k] holds fail bits 32k to 32k + 31, FLOG_DATA[6] bits 128 to 143 */
#define HMB_FLOG_BITS_WORD(b)         (2u + ((unsigned)(b) >> 5))
#define HMB_FLOG_BITS_SHIFT(b)        ((unsigned)(b) & 31u)
#define HMB_FLOG_LAST_MASK            0xFFFFu

/* =============================================================================
 * Fuses
 * =============================================================================
 */
#define HMB_FUSE_STATUS_NEXT_SHIFT    0u
#define HMB_FUSE_STATUS_NEXT_MASK     (0x7FFu << HMB_FUSE_STATUS_NEXT_SHIFT)
#define HMB_FUSE_STATUS_BAD_SHIFT     16u
#define HMB_FUSE_STATUS_BAD_MASK      (0x7FFu << HMB_FUSE_STATUS_BAD_SHIFT)

/* 256 in the test and pnr builds, 1,024 in the load, sweep and full builds */
#define HMB_FUSE_RECORDS              256u

/* =============================================================================
 * TAP instructions and the REG_ACCESS data register
 * =============================================================================
 */
#define HMB_TAP_IR_LEN                4u
#define HMB_TAP_IR_CAPTURE            0x5u
#define HMB_TAP_IR_IDCODE             0x1u
#define HMB_TAP_IR_REG_ACCESS         0x4u
#define HMB_TAP_IR_BYPASS             0xFu

#define HMB_TAP_IDCODE                0x1484D001u

/* 46 bits, shifted in LSB first */
#define HMB_TAP_REG_LEN               46u
#define HMB_TAP_REG_DATA_SHIFT        0u
#define HMB_TAP_REG_DATA_MASK         0xFFFFFFFFull
#define HMB_TAP_REG_ADDR_SHIFT        32u
#define HMB_TAP_REG_ADDR_MASK         (0xFFFull << HMB_TAP_REG_ADDR_SHIFT)
#define HMB_TAP_REG_WRITE             (1ull << 44)
#define HMB_TAP_REG_START             (1ull << 45)

/* captured fields */
#define HMB_TAP_REG_READY             (1ull << 32)
#define HMB_TAP_REG_ERROR             (1ull << 33)

#endif /* HMB_REGS_H */
