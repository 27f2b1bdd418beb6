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
#define SC_IR_BYPASS          0xFFu
#define SC_IDCODE_DEFAULT     0x1A5CC54Bu

/* Data register lengths */
#define SC_DR_IDCODE_BITS     32u
#define SC_DR_CWDATA_BITS     4u
#define SC_DR_ACCESS_BITS     40u
#define SC_DR_STATUS_BITS     192u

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

/* STATUS register bit positions */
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

#endif
