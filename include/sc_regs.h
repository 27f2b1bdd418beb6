/* Sciacca-LBIST register map */
#ifndef SC_REGS_H
#define SC_REGS_H

/* TAP instructions, 8-bit IR */
#define SC_IR_WIDTH           8u
#define SC_IR_CAPTURE         0x01u
#define SC_IR_EXTEST          0x00u
#define SC_IR_SAMPLE_PRELOAD  0x01u
#define SC_IR_IDCODE          0x02u
#define SC_IR_CWDATA          0x10u
#define SC_IR_CONFIG          0x11u
#define SC_IR_LBIST           0x12u
#define SC_IR_STATUS          0x13u
#define SC_IR_IJTAG           0x14u
#define SC_IR_BYPASS          0xFFu
#define SC_IDCODE_DEFAULT     0x1A5CC54Bu

/* Data register lengths */
#define SC_DR_IDCODE_BITS     32u
#define SC_DR_CWDATA_BITS     4u
#define SC_DR_ACCESS_BITS     40u
#define SC_DR_STATUS_BITS     192u

/* Instrument network behind IJTAG: SIB indices, the bit of each SIB in
   u_ijtag.update_r and u_ijtag.shift_r */
#define SC_IJTAG_SIB_COUNT    10u
#define SC_IJTAG_PORT_COUNT   8u
#define SC_IJTAG_SIB_EXT      0u
#define SC_IJTAG_SIB_INST0    1u
#define SC_IJTAG_SIB_INST1    2u
#define SC_IJTAG_SIB_INST2    3u
#define SC_IJTAG_SIB_INST3    4u
#define SC_IJTAG_SIB_INST4    5u
#define SC_IJTAG_SIB_INST5    6u
#define SC_IJTAG_SIB_INST6    7u
#define SC_IJTAG_SIB_INST7    8u
#define SC_IJTAG_SIB_MBIST    9u

/* Internal segments: the memory BIST register-access TDR behind SIB_MBIST,
   its length, the bit of its tag, and the TCK cycles in Run-Test/Idle to
   allow after the Update-DR of an access before its capture */
#define SC_IJTAG_INT_COUNT        1u
#define SC_IJTAG_INT_MBIST        0u
#define SC_IJTAG_MBIST_TDR_BITS   48u
#define SC_IJTAG_MBIST_TAG_BIT    39u
#define SC_IJTAG_MBIST_SETTLE_TCK 16u

/* Instrument network scan lengths: after a TAP reset, with SIB_EXT open and
   every other SIB closed, and with SIB_MBIST open and every other SIB
   closed. An open SIB_INSTk adds the length of instrument k. */
#define SC_IJTAG_RESET_BITS       2u
#define SC_IJTAG_EXT_OPEN_BITS    10u
#define SC_IJTAG_MBIST_OPEN_BITS  50u

/* Bit of each SIB in the scan with SIB_EXT open and every other SIB closed,
   bit 0 nearest TDO and shifted first */
#define SC_IJTAG_POS_SIB_EXT    1u
#define SC_IJTAG_POS_SIB_INST0  9u
#define SC_IJTAG_POS_SIB_INST1  8u
#define SC_IJTAG_POS_SIB_INST2  7u
#define SC_IJTAG_POS_SIB_INST3  6u
#define SC_IJTAG_POS_SIB_INST4  5u
#define SC_IJTAG_POS_SIB_INST5  4u
#define SC_IJTAG_POS_SIB_INST6  3u
#define SC_IJTAG_POS_SIB_INST7  2u
#define SC_IJTAG_POS_SIB_MBIST  0u

/* Bit 0 of the memory BIST TDR in the scan with SIB_MBIST open and every
   other SIB closed */
#define SC_IJTAG_POS_MBIST_TDR  1u

/* CONFIG and LBIST access register, shifted in */
#define SC_ACC_WDATA_SHIFT    0u
#define SC_ACC_ADDR_SHIFT     32u
#define SC_ACC_ADDR_MASK      0x3Fu
#define SC_ACC_WRITE_BIT      38u
#define SC_ACC_NOP_BIT        39u

/* CONFIG and LBIST access register, captured */
#define SC_ACC_RDATA_SHIFT    0u
#define SC_ACC_DONE_BIT       32u
#define SC_ACC_ERROR_BIT      33u
#define SC_ACC_READY_BIT      34u
#define SC_ACC_DROPPED_BIT    35u

/* CWDATA capture bits */
#define SC_CW_READY_BIT       0u
#define SC_CW_OWNED_BIT       1u
#define SC_CW_OVERRUN_BIT     2u
#define SC_CW_FULL_BIT        3u

/* Configuration registers */
#define SC_CFG_CTRL           0x00u
#define SC_CFG_CHAIN_LEN      0x01u
#define SC_CFG_WARMUP         0x02u
#define SC_CFG_CAPTURE        0x03u
#define SC_CFG_DIAG           0x04u
#define SC_CFG_MASK           0x05u
#define SC_CFG_VERSION        0x3Fu

#define SC_CTRL_ATE_EN        (1u << 0)
#define SC_CTRL_CHAN_EN       (1u << 1)
#define SC_CTRL_DIAG_EN       (1u << 2)
#define SC_CTRL_CLEAR         (1u << 3)

#define SC_CHAIN_LEN_MASK     0x7FFu
#define SC_CHAIN_LEN_MAX      1200u
#define SC_WARMUP_MASK        0xFu

#define SC_CAPTURE_FALL_SHIFT 0u
#define SC_CAPTURE_FALL_MASK  0xFu
#define SC_CAPTURE_RISE_SHIFT 4u
#define SC_CAPTURE_RISE_MASK  0xFu
#define SC_CAPTURE_DOUBLE     (1u << 8)

#define SC_DIAG_SEL0_SHIFT    0u
#define SC_DIAG_SEL1_SHIFT    4u
#define SC_DIAG_SEL_MASK      0x7u

#define SC_VERSION_VALUE      0x00010000u

/* STATUS register bit positions. REFUSED is also set by a CONFIG write of
   CTRL.CLEAR or MASK, and by channel data, while an LBIST run holds the path. */
#define SC_ST_CORE_READY      0u
#define SC_ST_OWNED           1u
#define SC_ST_COMPARE_DONE    2u
#define SC_ST_FAIL            3u
#define SC_ST_LOAD_ERROR      4u
#define SC_ST_FRAME_ERROR     5u
#define SC_ST_CONTROL_ERROR   6u
#define SC_ST_RESUME_WAIT     7u
#define SC_ST_OVERRUN         8u
#define SC_ST_ALARM           9u
#define SC_ST_REFUSED         10u
#define SC_ST_CAPTURE_COUNT   16u
#define SC_ST_FIRST_FAIL      32u
#define SC_ST_MISMATCH_COUNT  48u
#define SC_ST_LOAD_ERRORS     64u
#define SC_ST_FRAME_ERRORS    80u
#define SC_ST_CONTROL_COMMITS 96u
#define SC_ST_CONTROL_ERRORS  104u
#define SC_ST_SNAPSHOT_SEQ    112u
#define SC_ST_SIGNATURE       128u

/* Stream nibbles */
#define SC_NIB_IDLE           0x0u
#define SC_NIB_LINEAR_HOLD    0x3u
#define SC_NIB_LINEAR_NEW     0x5u
#define SC_NIB_LINEAR_FULL    0x6u
#define SC_NIB_CODEWORD       0x9u
#define SC_NIB_CONTROL        0xAu
#define SC_NIB_RESUME         0xCu
#define SC_HEADER_CHECK_SALT  0x5u

/* Control codeword opcodes, after the prefix 1010 */
#define SC_CTL_MASK           0x1u
#define SC_CTL_EXPECT_LO      0x2u
#define SC_CTL_EXPECT_HI      0x3u
#define SC_CTL_MISR_RESET     0x4u
#define SC_CTL_DICT_WRITE     0x5u
#define SC_CTL_CRC            0x6u

/* APB4 timing, the same on every page and for an address without a
   register file: a read takes exactly one wait state and a write none, and
   a transfer in core reset ends at once with PSLVERR. A write to a register
   that a run guards is checked in its setup phase, where a start event
   already counts as a run in progress. */

/* LBIST register file: word addresses for the LBIST instruction of the TAP,
   byte offsets for APB */
#define SC_LB_CTRL                    0x00u
#define SC_LB_STATUS                  0x01u
#define SC_LB_IRQ                     0x02u
#define SC_LB_TIMING                  0x03u
#define SC_LB_QUIESCE_TIMEOUT         0x04u
#define SC_LB_WATCHDOG                0x05u
#define SC_LB_TABLE_TAG               0x06u
#define SC_LB_TABLE_INDEX             0x07u
#define SC_LB_TABLE_DATA_LO           0x08u
#define SC_LB_TABLE_DATA_HI           0x09u
#define SC_LB_CHECKPOINT_LO           0x0Au
#define SC_LB_CHECKPOINT_HI           0x0Bu
#define SC_LB_SIGNATURE_LO            0x0Cu
#define SC_LB_SIGNATURE_HI            0x0Du
#define SC_LB_PROGRESS                0x0Eu
#define SC_LB_VERSION                 0x0Fu

#define SC_LB_CTRL_OFFSET             0x000u
#define SC_LB_STATUS_OFFSET           0x004u
#define SC_LB_IRQ_OFFSET              0x008u
#define SC_LB_TIMING_OFFSET           0x00Cu
#define SC_LB_QUIESCE_TIMEOUT_OFFSET  0x010u
#define SC_LB_WATCHDOG_OFFSET         0x014u
#define SC_LB_TABLE_TAG_OFFSET        0x018u
#define SC_LB_TABLE_INDEX_OFFSET      0x01Cu
#define SC_LB_TABLE_DATA_LO_OFFSET    0x020u
#define SC_LB_TABLE_DATA_HI_OFFSET    0x024u
#define SC_LB_CHECKPOINT_LO_OFFSET    0x028u
#define SC_LB_CHECKPOINT_HI_OFFSET    0x02Cu
#define SC_LB_SIGNATURE_LO_OFFSET     0x030u
#define SC_LB_SIGNATURE_HI_OFFSET     0x034u
#define SC_LB_PROGRESS_OFFSET         0x038u
#define SC_LB_VERSION_OFFSET          0x03Cu

/* Session descriptors: word SC_LB_SESSION_BASE + SC_LB_SESSION_STRIDE * s + w */
#define SC_LB_NUM_SESSIONS            4u
#define SC_LB_SESSION_BASE            0x10u
#define SC_LB_SESSION_STRIDE          8u
#define SC_LB_SEED_LO                 0u
#define SC_LB_SEED_HI                 1u
#define SC_LB_PATTERNS                2u
#define SC_LB_MODE                    3u
#define SC_LB_MASK                    4u
#define SC_LB_EXPECT_LO               5u
#define SC_LB_EXPECT_HI               6u
#define SC_LB_RESULT                  7u
#define SC_LB_SESSION_WORD(s, w)      (SC_LB_SESSION_BASE + SC_LB_SESSION_STRIDE * (s) + (w))
#define SC_LB_SESSION_OFFSET(s, w)    (4u * SC_LB_SESSION_WORD(s, w))

/* LBIST register fields */
#define SC_LB_CTRL_START              (1u << 0)
#define SC_LB_CTRL_STOP               (1u << 1)
#define SC_LB_CTRL_IRQ_EN             (1u << 2)
#define SC_LB_CTRL_DIAG_EN            (1u << 3)
#define SC_LB_CTRL_CLEAR              (1u << 4)

#define SC_LB_STATUS_BUSY             (1u << 0)
#define SC_LB_STATUS_DONE             (1u << 1)
#define SC_LB_STATUS_FAIL             (1u << 2)
#define SC_LB_STATUS_ABORTED          (1u << 3)
#define SC_LB_STATUS_ALARM            (1u << 4)
#define SC_LB_STATUS_RERUN            (1u << 5)
#define SC_LB_STATUS_SESSION_SHIFT    6u
#define SC_LB_STATUS_SESSION_MASK     0x3u
#define SC_LB_STATUS_STATE_SHIFT      8u
#define SC_LB_STATUS_STATE_MASK       0x1Fu

#define SC_LB_IRQ_DONE                (1u << 0)

#define SC_LB_TIMING_FALL_SHIFT       0u
#define SC_LB_TIMING_FALL_MASK        0xFu
#define SC_LB_TIMING_RISE_SHIFT       4u
#define SC_LB_TIMING_RISE_MASK        0xFu
#define SC_LB_TIMING_RESET_SHIFT      8u
#define SC_LB_TIMING_RESET_MASK       0xFFu

#define SC_LB_QUIESCE_TIMEOUT_MASK    0xFFFFu

#define SC_LB_TAG_SESSION_SHIFT       0u
#define SC_LB_TAG_SESSION_MASK        0x3u
#define SC_LB_TAG_VALID               (1u << 8)

#define SC_LB_TABLE_INDEX_MASK        0xFFu
#define SC_LB_TABLE_ENTRIES           256u

#define SC_LB_PROGRESS_PATTERNS_SHIFT 0u
#define SC_LB_PROGRESS_PATTERNS_MASK  0xFFFFu
#define SC_LB_PROGRESS_WINDOW_SHIFT   16u
#define SC_LB_PROGRESS_WINDOW_MASK    0xFFu

#define SC_LB_PATTERNS_MASK           0xFFFFu
#define SC_LB_MODE_LEN_SHIFT          0u
#define SC_LB_MODE_LEN_MASK           0x7FFu
#define SC_LB_MODE_LEN_MAX            1200u
#define SC_LB_MODE_DOUBLE             (1u << 16)
#define SC_LB_MODE_ENABLE             (1u << 31)
#define SC_LB_MASK_MASK               0xFFFFu

#define SC_LB_RESULT_RESULT_SHIFT     0u
#define SC_LB_RESULT_RESULT_MASK      0xFu
#define SC_LB_RESULT_CAUSE_SHIFT      4u
#define SC_LB_RESULT_CAUSE_MASK       0x7u
#define SC_LB_RESULT_DIAG_SHIFT       8u
#define SC_LB_RESULT_DIAG_MASK        0x3u
#define SC_LB_RESULT_WINDOW_SHIFT     16u
#define SC_LB_RESULT_WINDOW_MASK      0xFFu

/* Reset values */
#define SC_LB_TIMING_RESET_VALUE      0x00001044u
#define SC_LB_QUIESCE_TIMEOUT_RESET   1024u
#define SC_LB_WATCHDOG_RESET          0xFFFFFFFFu
#define SC_LB_SEED_RESET              0x1u
#define SC_LB_VERSION_VALUE           0x00010000u

/* RESULT, CAUSE and DIAG codes */
#define SC_LB_RES_NONE                0x0u
#define SC_LB_RES_RUNNING             0x3u
#define SC_LB_RES_PASS                0x5u
#define SC_LB_RES_ABORTED             0x6u
#define SC_LB_RES_FAIL                0x9u

#define SC_LB_CAUSE_NONE              0u
#define SC_LB_CAUSE_MISMATCH          1u
#define SC_LB_CAUSE_WAKE              2u
#define SC_LB_CAUSE_WATCHDOG          3u
#define SC_LB_CAUSE_QUIESCE           4u
#define SC_LB_CAUSE_ALARM             5u
#define SC_LB_CAUSE_STOP              6u
#define SC_LB_CAUSE_REFUSED           7u

#define SC_LB_DIAG_NONE               0u
#define SC_LB_DIAG_FOUND              1u
#define SC_LB_DIAG_NOT_REPRODUCED     2u
#define SC_LB_DIAG_UNKNOWN            3u

/* Sequencer states in STATUS.STATE */
#define SC_LB_ST_IDLE                 0x00u
#define SC_LB_ST_QUIESCE              0x03u
#define SC_LB_ST_SEED                 0x05u
#define SC_LB_ST_SHIFT                0x06u
#define SC_LB_ST_CAPTURE              0x09u
#define SC_LB_ST_FLUSH                0x0Au
#define SC_LB_ST_COMPARE              0x0Cu
#define SC_LB_ST_NEXT                 0x0Fu
#define SC_LB_ST_RELEASE              0x11u
#define SC_LB_ST_REPORT               0x12u

/* Memory BIST register file: page 1 of APB4. Word addresses for the
   register-access TDR, byte addresses (page base included) for APB */
#define SC_MB_PAGE                    1u
#define SC_MB_PAGE_BASE               0x100u
#define SC_MB_NUM_MEMS                4u

#define SC_MB_CTRL                    0x00u
#define SC_MB_STATUS                  0x01u
#define SC_MB_IRQ                     0x02u
#define SC_MB_CONFIG                  0x03u
#define SC_MB_RETENTION               0x04u
#define SC_MB_WATCHDOG                0x05u
#define SC_MB_QUIESCE_TIMEOUT         0x06u
#define SC_MB_USER_COUNT              0x07u
#define SC_MB_USER_ELEMENT            0x08u
#define SC_MB_RESULT                  0x10u
#define SC_MB_FAIL_COUNT              0x14u
#define SC_MB_REPAIR                  0x18u
#define SC_MB_FIRST_FAIL              0x20u
#define SC_MB_FIRST_FAIL_MASK_LO      0x21u
#define SC_MB_FIRST_FAIL_MASK_HI      0x22u
#define SC_MB_FUSE_STATUS             0x24u
#define SC_MB_FUSE_RECORD             0x28u
#define SC_MB_VERSION                 0x3Fu

#define SC_MB_CTRL_OFFSET             0x100u
#define SC_MB_STATUS_OFFSET           0x104u
#define SC_MB_IRQ_OFFSET              0x108u
#define SC_MB_CONFIG_OFFSET           0x10Cu
#define SC_MB_RETENTION_OFFSET        0x110u
#define SC_MB_WATCHDOG_OFFSET         0x114u
#define SC_MB_QUIESCE_TIMEOUT_OFFSET  0x118u
#define SC_MB_USER_COUNT_OFFSET       0x11Cu
#define SC_MB_USER_ELEMENT_OFFSET     0x120u
#define SC_MB_RESULT_OFFSET           0x140u
#define SC_MB_FAIL_COUNT_OFFSET       0x150u
#define SC_MB_REPAIR_OFFSET           0x160u
#define SC_MB_FIRST_FAIL_OFFSET       0x180u
#define SC_MB_FIRST_FAIL_MASK_LO_OFFSET 0x184u
#define SC_MB_FIRST_FAIL_MASK_HI_OFFSET 0x188u
#define SC_MB_FUSE_STATUS_OFFSET      0x190u
#define SC_MB_FUSE_RECORD_OFFSET      0x1A0u
#define SC_MB_VERSION_OFFSET          0x1FCu

/* Per-memory and per-element words: user element e, memory m, record pair k */
#define SC_MB_USER_ELEMENTS           8u
#define SC_MB_FUSE_RECORD_WORDS       6u
#define SC_MB_USER_ELEMENT_WORD(e)    (SC_MB_USER_ELEMENT + (e))
#define SC_MB_RESULT_WORD(m)          (SC_MB_RESULT + (m))
#define SC_MB_FAIL_COUNT_WORD(m)      (SC_MB_FAIL_COUNT + (m))
#define SC_MB_REPAIR_LO_WORD(m)       (SC_MB_REPAIR + 2u * (m))
#define SC_MB_REPAIR_HI_WORD(m)       (SC_MB_REPAIR + 2u * (m) + 1u)
#define SC_MB_FUSE_RECORD_WORD(k)     (SC_MB_FUSE_RECORD + (k))
#define SC_MB_OFFSET(w)               (SC_MB_PAGE_BASE + 4u * (w))

/* Memory BIST register fields */
#define SC_MB_CTRL_START              (1u << 0)
#define SC_MB_CTRL_STOP               (1u << 1)
#define SC_MB_CTRL_IRQ_EN             (1u << 2)
#define SC_MB_CTRL_CLEAR              (1u << 3)

#define SC_MB_STATUS_BUSY             (1u << 0)
#define SC_MB_STATUS_DONE             (1u << 1)
#define SC_MB_STATUS_FAIL             (1u << 2)
#define SC_MB_STATUS_ABORTED          (1u << 3)
#define SC_MB_STATUS_ALARM            (1u << 4)
#define SC_MB_STATUS_VERIFY           (1u << 5)
#define SC_MB_STATUS_MEM_SHIFT        6u
#define SC_MB_STATUS_MEM_MASK         0x3u
#define SC_MB_STATUS_FUSE_SHIFT       8u
#define SC_MB_STATUS_FUSE_MASK        0x3u
#define SC_MB_STATUS_REFUSED          (1u << 10)
#define SC_MB_STATUS_PARITY           (1u << 11)

#define SC_MB_IRQ_DONE                (1u << 0)

#define SC_MB_CONFIG_SELECT_SHIFT     0u
#define SC_MB_CONFIG_SELECT_MASK      0xFu
#define SC_MB_CONFIG_ALGORITHM_SHIFT  4u
#define SC_MB_CONFIG_ALGORITHM_MASK   0x7u
#define SC_MB_CONFIG_BACKGROUND_SHIFT 8u
#define SC_MB_CONFIG_BACKGROUND_MASK  0x3u
#define SC_MB_CONFIG_ROW_FAST         (1u << 12)
#define SC_MB_CONFIG_ADDR_DOWN        (1u << 13)
#define SC_MB_CONFIG_REPAIR_EN        (1u << 16)

#define SC_MB_RETENTION_MASK          0xFFFFFFu
#define SC_MB_WATCHDOG_MASK           0xFFFFFFu
#define SC_MB_QUIESCE_TIMEOUT_MASK    0xFFFFu
#define SC_MB_USER_COUNT_MASK         0xFu

/* User element: operation i in bits 2i+1:2i, write above value */
#define SC_MB_ELEMENT_OPS             6u
#define SC_MB_ELEMENT_OP_BITS         2u
#define SC_MB_OP_VALUE                (1u << 0)
#define SC_MB_OP_WRITE                (1u << 1)
#define SC_MB_ELEMENT_COUNT_SHIFT     12u
#define SC_MB_ELEMENT_COUNT_MASK      0x7u
#define SC_MB_ELEMENT_RESERVED        (1u << 15)
#define SC_MB_ELEMENT_DOWN            (1u << 16)
#define SC_MB_ELEMENT_PAUSE           (1u << 17)

#define SC_MB_RESULT_RESULT_SHIFT     0u
#define SC_MB_RESULT_RESULT_MASK      0x7u
#define SC_MB_RESULT_REPAIRED         (1u << 3)
#define SC_MB_RESULT_OVERFLOW         (1u << 4)

#define SC_MB_FAIL_COUNT_RUN_SHIFT    0u
#define SC_MB_FAIL_COUNT_RUN_MASK     0xFFFFu
#define SC_MB_FAIL_COUNT_VERIFY_SHIFT 16u
#define SC_MB_FAIL_COUNT_VERIFY_MASK  0xFFFFu

#define SC_MB_REPAIR_HI_MASK          0x3u
#define SC_MB_REPAIR_HI_PENDING       (1u << 31)

/* Repair word, 34 bits: spare row i replaces row ROW(i), spare IO j serves
   data bit IO(j); bits 31:0 in REPAIR_LO, 33:32 in REPAIR_HI */
#define SC_MB_REPAIR_BITS             34u
#define SC_MB_REPAIR_ROW0_SHIFT       0u
#define SC_MB_REPAIR_ROW1_SHIFT       9u
#define SC_MB_REPAIR_ROW_MASK         0x1FFu
#define SC_MB_REPAIR_ROW_VALID_SHIFT  18u
#define SC_MB_REPAIR_ROW_VALID_MASK   0x3u
#define SC_MB_REPAIR_IO0_SHIFT        20u
#define SC_MB_REPAIR_IO1_SHIFT        26u
#define SC_MB_REPAIR_IO_MASK          0x3Fu
#define SC_MB_REPAIR_IO_VALID_SHIFT   32u
#define SC_MB_REPAIR_IO_VALID_MASK    0x3u

#define SC_MB_FIRST_VALID             (1u << 0)
#define SC_MB_FIRST_MEM_SHIFT         1u
#define SC_MB_FIRST_MEM_MASK          0x3u
#define SC_MB_FIRST_ROW_SHIFT         3u
#define SC_MB_FIRST_ROW_MASK          0x1FFu
#define SC_MB_FIRST_COL_SHIFT         12u
#define SC_MB_FIRST_COL_MASK          0x7u
#define SC_MB_FIRST_ELEMENT_SHIFT     15u
#define SC_MB_FIRST_ELEMENT_MASK      0x7u
#define SC_MB_FIRST_OP_SHIFT          18u
#define SC_MB_FIRST_OP_MASK           0x7u
#define SC_MB_FIRST_VERIFY            (1u << 21)

#define SC_MB_FUSE_STATUS_STATUS_SHIFT 0u
#define SC_MB_FUSE_STATUS_STATUS_MASK 0x3u
#define SC_MB_FUSE_STATUS_CRC         (1u << 2)

#define SC_MB_FUSE_RECORD_HI_SHIFT    16u

/* Memory BIST reset values */
#define SC_MB_CONFIG_RESET_VALUE      0x0001001Fu
#define SC_MB_RETENTION_RESET         800000u
#define SC_MB_WATCHDOG_RESET          0xFFFFFFu
#define SC_MB_QUIESCE_TIMEOUT_RESET   1024u
#define SC_MB_VERSION_VALUE           0x00010000u

/* Algorithms, backgrounds, per-memory results and fuse status */
#define SC_MB_ALG_MATS_PLUS           0u
#define SC_MB_ALG_MARCH_C             1u
#define SC_MB_ALG_MARCH_SS            2u
#define SC_MB_ALG_CHECKERBOARD        3u
#define SC_MB_ALG_USER                4u

#define SC_MB_BG_SOLID                0u
#define SC_MB_BG_CHECKERBOARD         1u
#define SC_MB_BG_ROW_STRIPE           2u
#define SC_MB_BG_COLUMN_STRIPE        3u

#define SC_MB_MEM_NOT_RUN             0u
#define SC_MB_MEM_PASS                1u
#define SC_MB_MEM_REPAIRED            2u
#define SC_MB_MEM_FAIL                3u
#define SC_MB_MEM_ABORTED             4u
#define SC_MB_MEM_ABORTED_FAILS       5u

#define SC_MB_FUSE_READING            0u
#define SC_MB_FUSE_BLANK              1u
#define SC_MB_FUSE_LOADED             2u
#define SC_MB_FUSE_CRC_ERROR          3u

/* Fuse record: marker in word 0, CRC-16 in the last word */
#define SC_MB_FUSE_WORDS              11u
#define SC_MB_FUSE_WORD_BITS          16u
#define SC_MB_FUSE_MARKER_WORD        0u
#define SC_MB_FUSE_CRC_WORD           10u
#define SC_MB_FUSE_MARKER_BLANK       0x0000u
#define SC_MB_FUSE_MARKER_PROGRAMMED  0x5A3Cu

/* Memory BIST register-access TDR behind SIB_MBIST, shifted in and captured.
   Flip the tag for every access, and set the check field to the CRC-8 of
   bits 39:0 with this polynomial, initial value and final XOR, bit 39 first
   (CRC-8/AUTOSAR over the five bytes from bit 39 down). */
#define SC_MB_TDR_BITS                48u
#define SC_MB_TDR_WDATA_SHIFT         0u
#define SC_MB_TDR_WORD_SHIFT          32u
#define SC_MB_TDR_WORD_MASK           0x3Fu
#define SC_MB_TDR_WRITE_BIT           38u
#define SC_MB_TDR_TAG_BIT             39u
#define SC_MB_TDR_CHECK_SHIFT         40u
#define SC_MB_TDR_CHECK_MASK          0xFFu
#define SC_MB_TDR_CHECK_POLY          0x2Fu
#define SC_MB_TDR_CHECK_INIT          0xFFu
#define SC_MB_TDR_CHECK_XOROUT        0xFFu
#define SC_MB_TDR_RDATA_SHIFT         0u
#define SC_MB_TDR_DONE_BIT            32u
#define SC_MB_TDR_ERROR_BIT           33u
#define SC_MB_TDR_READY_BIT           34u
#define SC_MB_TDR_DROPPED_BIT         35u
#define SC_MB_TDR_REJECTED_BIT        36u

#endif
