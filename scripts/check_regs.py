#!/usr/bin/env python3
# Register header against the RTL

import argparse
import json
import re
import subprocess
import sys
from pathlib import Path

RTL_LIST = "rtl/sc_top.f"
PACKAGES = ("sc_pkg", "sc_lbist_pkg", "sc_apb_pkg", "sc_ijtag_pkg", "sc_mbist_pkg",
            "sc_mbist_regs_pkg", "sc_mbist_tdr_pkg")

# Register modules with their write data and the data they build for a read
# or a capture. The LBIST configuration and table units only take writes, and
# the register file reads their fields.
MODULES = {
    "sc_tap": ("dr_r", "dr_nxt"),
    "sc_lpct_regs": ("i_req.wdata", "read_data"),
    "sc_lbist_regs": ("access_wdata", "data"),
    "sc_lbist_config": ("i_wdata", None),
    "sc_lbist_table": ("i_wdata", None),
}

# Header name, package name
PAIRS = {
    "SC_IR_WIDTH": "IR_WIDTH",
    "SC_IR_CAPTURE": "IR_CAPTURE",
    "SC_IR_EXTEST": "IR_EXTEST",
    "SC_IR_SAMPLE_PRELOAD": "IR_SAMPLE_PRELOAD",
    "SC_IR_IDCODE": "IR_IDCODE",
    "SC_IR_CWDATA": "IR_CWDATA",
    "SC_IR_CONFIG": "IR_CONFIG",
    "SC_IR_LBIST": "IR_LBIST",
    "SC_IR_STATUS": "IR_STATUS",
    "SC_IR_BYPASS": "IR_BYPASS",
    "SC_IR_IJTAG": "IR_IJTAG",
    "SC_IJTAG_SIB_COUNT": "IJTAG_SIB_COUNT",
    "SC_IJTAG_PORT_COUNT": "IJTAG_PORT_COUNT",
    "SC_IDCODE_DEFAULT": "IDCODE_DEFAULT",
    "SC_DR_ACCESS_BITS": "REG_DR_WIDTH",
    "SC_DR_CWDATA_BITS": "CWDATA_DR_WIDTH",
    "SC_DR_STATUS_BITS": "STATUS_DR_WIDTH",
    "SC_CFG_CTRL": "CFG_CTRL",
    "SC_CFG_CHAIN_LEN": "CFG_CHAIN_LEN",
    "SC_CFG_WARMUP": "CFG_WARMUP",
    "SC_CFG_CAPTURE": "CFG_CAPTURE",
    "SC_CFG_DIAG": "CFG_DIAG",
    "SC_CFG_MASK": "CFG_MASK",
    "SC_CFG_VERSION": "CFG_VERSION",
    "SC_VERSION_VALUE": "VERSION_VALUE",
    "SC_CHAIN_LEN_MAX": "MAX_CHAIN_LEN",
    "SC_NIB_IDLE": "NIB_IDLE",
    "SC_NIB_LINEAR_HOLD": "NIB_LINEAR_HOLD",
    "SC_NIB_LINEAR_NEW": "NIB_LINEAR_NEW",
    "SC_NIB_LINEAR_FULL": "NIB_LINEAR_FULL",
    "SC_NIB_CODEWORD": "NIB_CODEWORD",
    "SC_NIB_CONTROL": "NIB_CONTROL",
    "SC_NIB_RESUME": "NIB_RESUME",
    "SC_HEADER_CHECK_SALT": "HEADER_CHECK_SALT",
    "SC_CTL_MASK": "CTL_MASK",
    "SC_CTL_EXPECT_LO": "CTL_EXPECT_LO",
    "SC_CTL_EXPECT_HI": "CTL_EXPECT_HI",
    "SC_CTL_MISR_RESET": "CTL_MISR_RESET",
    "SC_CTL_DICT_WRITE": "CTL_DICT_WRITE",
    "SC_CTL_CRC": "CTL_CRC",
}

# Status bit positions, from the packed status_t layout
STATUS_FIELDS = {
    "SC_ST_CORE_READY": "core_ready",
    "SC_ST_OWNED": "owned",
    "SC_ST_COMPARE_DONE": "compare_done",
    "SC_ST_FAIL": "fail",
    "SC_ST_LOAD_ERROR": "load_error",
    "SC_ST_FRAME_ERROR": "frame_error",
    "SC_ST_CONTROL_ERROR": "control_error",
    "SC_ST_RESUME_WAIT": "resume_wait",
    "SC_ST_OVERRUN": "overrun",
    "SC_ST_ALARM": "alarm",
    "SC_ST_REFUSED": "refused",
    "SC_ST_CAPTURE_COUNT": "capture_count",
    "SC_ST_FIRST_FAIL": "first_fail_index",
    "SC_ST_MISMATCH_COUNT": "mismatch_count",
    "SC_ST_LOAD_ERRORS": "load_error_count",
    "SC_ST_FRAME_ERRORS": "frame_error_count",
    "SC_ST_CONTROL_COMMITS": "control_commit_count",
    "SC_ST_CONTROL_ERRORS": "control_error_count",
    "SC_ST_SNAPSHOT_SEQ": "snapshot_seq",
    "SC_ST_SIGNATURE": "signature",
}

# Register fields: header name, what the define gives, module, local
# constant, the signal that the module's write data feeds and the one that it
# places in its read data. A shift is the lowest bit of the field, a width its
# right-aligned mask, a mask the mask in place and a bit the position of a
# one-bit field.
FIELDS = [
    ("SC_DR_IDCODE_BITS", "value", "sc_tap", "IDCODE_DR_WIDTH", None, None),
    ("SC_ACC_WDATA_SHIFT", "shift", "sc_tap", None, "o_req.wdata", None),
    ("SC_ACC_ADDR_SHIFT", "shift", "sc_tap", "ACCESS_ADDR_LSB", "o_req.addr", None),
    ("SC_ACC_ADDR_MASK", "width", "sc_tap", None, "o_req.addr", None),
    ("SC_ACC_WRITE_BIT", "bit", "sc_tap", "ACCESS_WRITE_BIT", "o_req.write", None),
    ("SC_ACC_NOP_BIT", "bit", "sc_tap", "ACCESS_SKIP_BIT", "access_wanted", None),
    ("SC_ACC_RDATA_SHIFT", "shift", "sc_tap", None, None, "rdata_r"),
    ("SC_ACC_DONE_BIT", "bit", "sc_tap", None, None, "access_flags.done"),
    ("SC_ACC_ERROR_BIT", "bit", "sc_tap", None, None, "access_flags.error"),
    ("SC_ACC_READY_BIT", "bit", "sc_tap", None, None, "access_flags.core_ready"),
    ("SC_ACC_DROPPED_BIT", "bit", "sc_tap", None, None, "access_flags.dropped"),
    ("SC_CW_READY_BIT", "bit", "sc_tap", None, None, "cwdata_flags.core_ready"),
    ("SC_CW_OWNED_BIT", "bit", "sc_tap", None, None, "cwdata_flags.owned"),
    ("SC_CW_OVERRUN_BIT", "bit", "sc_tap", None, None, "cwdata_flags.overrun"),
    ("SC_CW_FULL_BIT", "bit", "sc_tap", None, None, "cwdata_flags.fifo_full"),
    ("SC_CTRL_ATE_EN", "bit", "sc_lpct_regs", "CTRL_ATE_EN", "ate_en_r", "ate_en_r"),
    ("SC_CTRL_CHAN_EN", "bit", "sc_lpct_regs", "CTRL_CHAN_EN", "chan_en_r", "chan_en_r"),
    ("SC_CTRL_DIAG_EN", "bit", "sc_lpct_regs", "CTRL_DIAG_EN", "diag_en_r", "diag_en_r"),
    ("SC_CTRL_CLEAR", "bit", "sc_lpct_regs", "CTRL_CLEAR", "clear_r", None),
    ("SC_CHAIN_LEN_MASK", "mask", "sc_lpct_regs", None, "new_chain_len", "chain_len_r"),
    ("SC_WARMUP_MASK", "mask", "sc_lpct_regs", None, "new_warmup", "warmup_r"),
    ("SC_CAPTURE_FALL_SHIFT", "shift", "sc_lpct_regs", None, "new_capture.fall_settle",
     "capture_r.fall_settle"),
    ("SC_CAPTURE_FALL_MASK", "width", "sc_lpct_regs", None, "new_capture.fall_settle",
     "capture_r.fall_settle"),
    ("SC_CAPTURE_RISE_SHIFT", "shift", "sc_lpct_regs", None, "new_capture.rise_settle",
     "capture_r.rise_settle"),
    ("SC_CAPTURE_RISE_MASK", "width", "sc_lpct_regs", None, "new_capture.rise_settle",
     "capture_r.rise_settle"),
    ("SC_CAPTURE_DOUBLE", "bit", "sc_lpct_regs", None, "new_capture.double_pulse",
     "capture_r.double_pulse"),
    ("SC_DIAG_SEL0_SHIFT", "shift", "sc_lpct_regs", None, "sel0_r", "sel0_r"),
    ("SC_DIAG_SEL1_SHIFT", "shift", "sc_lpct_regs", None, "sel1_r", "sel1_r"),
    ("SC_DIAG_SEL_MASK", "width", "sc_lpct_regs", None, "sel0_r", "sel0_r"),
    ("SC_DIAG_SEL_MASK", "width", "sc_lpct_regs", None, "sel1_r", "sel1_r"),
    ("SC_LB_QUIESCE_TIMEOUT_MASK", "mask", "sc_lbist_regs", None,
     "sc_lbist_config:quiesce_timeout_nxt", "quiesce_timeout"),
    ("SC_LB_TABLE_INDEX_MASK", "mask", "sc_lbist_regs", None, "sc_lbist_table:state.index",
     "table_index"),
    ("SC_LB_PATTERNS_MASK", "mask", "sc_lbist_regs", None, "sc_lbist_config:patterns_nxt",
     "sessions.patterns_m1"),
    ("SC_LB_MASK_MASK", "mask", "sc_lbist_regs", None, "sc_lbist_config:mask_nxt",
     "sessions.mask"),
]

# Defines that have no value in the RTL, each with its reason
UNCOMPARED = {
    "SC_REGS_H": "include guard",
    "SC_LB_SESSION_WORD": "function-like macro over SC_LB_SESSION_BASE and SC_LB_SESSION_STRIDE",
    "SC_LB_SESSION_OFFSET": "function-like macro, 4 x SC_LB_SESSION_WORD",
    "SC_MB_USER_ELEMENT_WORD": "function-like macro over SC_MB_USER_ELEMENT",
    "SC_MB_RESULT_WORD": "function-like macro over SC_MB_RESULT",
    "SC_MB_FAIL_COUNT_WORD": "function-like macro over SC_MB_FAIL_COUNT",
    "SC_MB_REPAIR_LO_WORD": "function-like macro over SC_MB_REPAIR, two words per memory",
    "SC_MB_REPAIR_HI_WORD": "function-like macro over SC_MB_REPAIR, two words per memory",
    "SC_MB_FUSE_RECORD_WORD": "function-like macro over SC_MB_FUSE_RECORD",
    "SC_MB_OFFSET": "function-like macro, SC_MB_PAGE_BASE + 4 x word",
}

# LBIST registers: header name, package name, name in the specification
LB_WORDS = [
    ("SC_LB_CTRL", "LB_CTRL", "CTRL"),
    ("SC_LB_STATUS", "LB_STATUS", "STATUS"),
    ("SC_LB_IRQ", "LB_IRQ", "IRQ"),
    ("SC_LB_TIMING", "LB_TIMING", "TIMING"),
    ("SC_LB_QUIESCE_TIMEOUT", "LB_QUIESCE_TIMEOUT", "QUIESCE_TIMEOUT"),
    ("SC_LB_WATCHDOG", "LB_WATCHDOG", "WATCHDOG"),
    ("SC_LB_TABLE_TAG", "LB_TABLE_TAG", "TABLE_TAG"),
    ("SC_LB_TABLE_INDEX", "LB_TABLE_INDEX", "TABLE_INDEX"),
    ("SC_LB_TABLE_DATA_LO", "LB_TABLE_DATA_LO", "TABLE_DATA_LO"),
    ("SC_LB_TABLE_DATA_HI", "LB_TABLE_DATA_HI", "TABLE_DATA_HI"),
    ("SC_LB_CHECKPOINT_LO", "LB_CHECKPOINT_LO", "CHECKPOINT_LO"),
    ("SC_LB_CHECKPOINT_HI", "LB_CHECKPOINT_HI", "CHECKPOINT_HI"),
    ("SC_LB_SIGNATURE_LO", "LB_SIGNATURE_LO", "SIGNATURE_LO"),
    ("SC_LB_SIGNATURE_HI", "LB_SIGNATURE_HI", "SIGNATURE_HI"),
    ("SC_LB_PROGRESS", "LB_PROGRESS", "PROGRESS"),
    ("SC_LB_VERSION", "LB_VERSION", "VERSION"),
]

# Words of a session descriptor: header name, package name, specification name
LB_DESCRIPTOR = [
    ("SC_LB_SEED_LO", "LB_SEED_LO", "SEED_LO"),
    ("SC_LB_SEED_HI", "LB_SEED_HI", "SEED_HI"),
    ("SC_LB_PATTERNS", "LB_PATTERNS", "PATTERNS"),
    ("SC_LB_MODE", "LB_MODE", "MODE"),
    ("SC_LB_MASK", "LB_MASK", "MASK"),
    ("SC_LB_EXPECT_LO", "LB_EXPECT_LO", "EXPECT_LO"),
    ("SC_LB_EXPECT_HI", "LB_EXPECT_HI", "EXPECT_HI"),
    ("SC_LB_RESULT", "LB_RESULT", "RESULT"),
]

# Fields: header name (a bit, or the stem of _SHIFT and _MASK), package
# position, register and field in the specification, then the signals of
# sc_lbist_regs that the write data feeds and that the read data carries
# (module:signal where another module takes the write)
LB_FIELDS = [
    ("SC_LB_CTRL_START", "LB_CTRL_START", "CTRL", "START", "start_nxt", None),
    ("SC_LB_CTRL_STOP", "LB_CTRL_STOP", "CTRL", "STOP", "stop_nxt", None),
    ("SC_LB_CTRL_IRQ_EN", "LB_CTRL_IRQ_EN", "CTRL", "IRQ_EN", "sc_lbist_config:irq_en_nxt",
     "irq_en"),
    ("SC_LB_CTRL_DIAG_EN", "LB_CTRL_DIAG_EN", "CTRL", "DIAG_EN", "sc_lbist_config:diag_en_nxt",
     "diag_en"),
    ("SC_LB_CTRL_CLEAR", "LB_CTRL_CLEAR", "CTRL", "CLEAR", "clear_commit", None),
    ("SC_LB_STATUS_BUSY", "LB_STATUS_BUSY", "STATUS", "BUSY", None, "i_busy"),
    ("SC_LB_STATUS_DONE", "LB_STATUS_DONE", "STATUS", "DONE", None, "done_r"),
    ("SC_LB_STATUS_FAIL", "LB_STATUS_FAIL", "STATUS", "FAIL", None, None),
    ("SC_LB_STATUS_ABORTED", "LB_STATUS_ABORTED", "STATUS", "ABORTED", None, "stored_aborted"),
    ("SC_LB_STATUS_ALARM", "LB_STATUS_ALARM", "STATUS", "ALARM", None, "i_alarm"),
    ("SC_LB_STATUS_RERUN", "LB_STATUS_RERUN", "STATUS", "RERUN", None, "i_rerun"),
    ("SC_LB_STATUS_SESSION", "LB_STATUS_SESSION", "STATUS", "SESSION", None, "i_session"),
    ("SC_LB_STATUS_STATE", "LB_STATUS_STATE", "STATUS", "STATE", None, "i_state"),
    ("SC_LB_IRQ_DONE", "LB_IRQ_DONE", "IRQ", "DONE", None, "irq_done_r"),
    ("SC_LB_TIMING_FALL", "LB_TIMING_FALL", "TIMING", "FALL_SETTLE",
     "sc_lbist_config:timing_nxt.fall_settle", "timing.fall_settle"),
    ("SC_LB_TIMING_RISE", "LB_TIMING_RISE", "TIMING", "RISE_SETTLE",
     "sc_lbist_config:timing_nxt.rise_settle", "timing.rise_settle"),
    ("SC_LB_TIMING_RESET", "LB_TIMING_RESET_CYCLES", "TIMING", "RESET_CYCLES",
     "sc_lbist_config:timing_nxt.reset_cycles", "timing.reset_cycles"),
    ("SC_LB_TAG_SESSION", "LB_TAG_SESSION", "TABLE_TAG", "SESSION",
     "sc_lbist_config:tag_session_nxt", "table_session"),
    ("SC_LB_TAG_VALID", "LB_TAG_VALID", "TABLE_TAG", "VALID", "sc_lbist_config:tag_valid_nxt",
     "table_valid"),
    ("SC_LB_PROGRESS_PATTERNS", "LB_PROGRESS_PATTERNS", "PROGRESS", "PATTERNS", None,
     "i_progress_patterns"),
    ("SC_LB_PROGRESS_WINDOW", "LB_PROGRESS_WINDOW", "PROGRESS", "WINDOW", None,
     "i_progress_window"),
    ("SC_LB_MODE_LEN", "LB_MODE_LEN", "MODE", "L", "sc_lbist_config:length_nxt",
     "sessions.chain_len"),
    ("SC_LB_MODE_DOUBLE", "LB_MODE_DOUBLE", "MODE", "DOUBLE", "sc_lbist_config:double_nxt",
     "sessions.double_pulse"),
    ("SC_LB_MODE_ENABLE", "LB_MODE_ENABLE", "MODE", "ENABLE", "sc_lbist_config:enable_nxt",
     "sessions.enable"),
    ("SC_LB_RESULT_RESULT", "LB_RESULT_RESULT", "RESULT", "RESULT", None, "report.result"),
    ("SC_LB_RESULT_CAUSE", "LB_RESULT_CAUSE", "RESULT", "CAUSE", None, "report.cause"),
    ("SC_LB_RESULT_DIAG", "LB_RESULT_DIAG", "RESULT", "DIAG", None, "report.diag"),
    ("SC_LB_RESULT_WINDOW", "LB_RESULT_WINDOW", "RESULT", "WINDOW", None, "report.window"),
]

# Other LBIST constants: header name, package name
LB_PAIRS = {
    "SC_LB_NUM_SESSIONS": "NUM_SESSIONS",
    "SC_LB_SESSION_BASE": "LB_SESSION_BASE",
    "SC_LB_SESSION_STRIDE": "SESSION_STRIDE",
    "SC_LB_TABLE_ENTRIES": "TABLE_DEPTH",
    "SC_LB_MODE_LEN_MAX": "MAX_CHAIN_LEN",
    "SC_LB_QUIESCE_TIMEOUT_RESET": "QUIESCE_TIMEOUT_RESET",
    "SC_LB_WATCHDOG_RESET": "WATCHDOG_RESET",
    "SC_LB_SEED_RESET": "SEED_RESET",
    "SC_LB_VERSION_VALUE": "LB_VERSION_VALUE",
}

# Codes: header prefix, package prefix, table row in the specification
LB_CODES = [("SC_LB_RES_", "RES_", "RESULT"), ("SC_LB_CAUSE_", "CAUSE_", "CAUSE"),
            ("SC_LB_DIAG_", "DIAG_", "DIAG"), ("SC_LB_ST_", "LB_ST_", None)]

# Memory BIST registers: header name, package name, name and word index in
# the specification (a name with two words lists both)
MB_WORDS = [
    ("SC_MB_CTRL", "MB_CTRL", "CTRL", 0),
    ("SC_MB_STATUS", "MB_STATUS", "STATUS", 0),
    ("SC_MB_IRQ", "MB_IRQ", "IRQ", 0),
    ("SC_MB_CONFIG", "MB_CONFIG", "CONFIG", 0),
    ("SC_MB_RETENTION", "MB_RETENTION", "RETENTION", 0),
    ("SC_MB_WATCHDOG", "MB_WATCHDOG", "WATCHDOG", 0),
    ("SC_MB_QUIESCE_TIMEOUT", "MB_QUIESCE_TIMEOUT", "QUIESCE_TIMEOUT", 0),
    ("SC_MB_USER_COUNT", "MB_USER_COUNT", "USER_COUNT", 0),
    ("SC_MB_USER_ELEMENT", "MB_USER_ELEMENT", "USER_ELEMENT", 0),
    ("SC_MB_RESULT", "MB_RESULT", "RESULT", 0),
    ("SC_MB_FAIL_COUNT", "MB_FAIL_COUNT", "FAIL_COUNT", 0),
    ("SC_MB_REPAIR", "MB_REPAIR", "REPAIR_LO", 0),
    ("SC_MB_FIRST_FAIL", "MB_FIRST_FAIL", "FIRST_FAIL", 0),
    ("SC_MB_FIRST_FAIL_MASK_LO", "MB_FIRST_FAIL_MASK_LO", "FIRST_FAIL_MASK", 0),
    ("SC_MB_FIRST_FAIL_MASK_HI", "MB_FIRST_FAIL_MASK_HI", "FIRST_FAIL_MASK", 1),
    ("SC_MB_FUSE_STATUS", "MB_FUSE_STATUS", "FUSE_STATUS", 0),
    ("SC_MB_FUSE_RECORD", "MB_FUSE_RECORD", "FUSE_RECORD", 0),
    ("SC_MB_VERSION", "MB_VERSION", "VERSION", 0),
]

# Memory BIST fields: header name (a bit, or the stem of _SHIFT and _MASK),
# lowest bit and width in the RTL, then register and field label in the
# specification. A source is a package constant, an integer, "bits:type" for
# the width of a type or "field:type.member" for a packed struct member.
MB_FIELDS = [
    ("SC_MB_CTRL_START", "MB_CTRL_START", 1, "CTRL", "START"),
    ("SC_MB_CTRL_STOP", "MB_CTRL_STOP", 1, "CTRL", "STOP"),
    ("SC_MB_CTRL_IRQ_EN", "MB_CTRL_IRQ_EN", 1, "CTRL", "IRQ_EN"),
    ("SC_MB_CTRL_CLEAR", "MB_CTRL_CLEAR", 1, "CTRL", "CLEAR"),
    ("SC_MB_STATUS_BUSY", "MB_STATUS_BUSY", 1, "STATUS", "BUSY"),
    ("SC_MB_STATUS_DONE", "MB_STATUS_DONE", 1, "STATUS", "DONE"),
    ("SC_MB_STATUS_FAIL", "MB_STATUS_FAIL", 1, "STATUS", "FAIL"),
    ("SC_MB_STATUS_ABORTED", "MB_STATUS_ABORTED", 1, "STATUS", "ABORTED"),
    ("SC_MB_STATUS_ALARM", "MB_STATUS_ALARM", 1, "STATUS", "ALARM"),
    ("SC_MB_STATUS_VERIFY", "MB_STATUS_VERIFY", 1, "STATUS", "VERIFY"),
    ("SC_MB_STATUS_MEM", "MB_STATUS_MEM", "MEM_INDEX_WIDTH", "STATUS", "current memory"),
    ("SC_MB_STATUS_FUSE", "MB_STATUS_FUSE", "bits:fuse_status_e", "STATUS", "fuse status"),
    ("SC_MB_STATUS_REFUSED", "MB_STATUS_REFUSED", 1, "STATUS", "REFUSED"),
    ("SC_MB_STATUS_PARITY", "MB_STATUS_PARITY", 1, "STATUS", "PARITY"),
    ("SC_MB_IRQ_DONE", "MB_IRQ_DONE", 1, "IRQ", "DONE"),
    ("SC_MB_CONFIG_SELECT", "MB_CONFIG_SELECT", "MB_SELECT_WIDTH", "CONFIG", "memory select"),
    ("SC_MB_CONFIG_ALGORITHM", "MB_CONFIG_ALGORITHM", "MB_ALGORITHM_WIDTH", "CONFIG",
     "algorithm"),
    ("SC_MB_CONFIG_BACKGROUND", "MB_CONFIG_BACKGROUND", "MB_BACKGROUND_WIDTH", "CONFIG",
     "background"),
    ("SC_MB_CONFIG_ROW_FAST", "MB_CONFIG_ROW_FAST", 1, "CONFIG", "row-fast"),
    ("SC_MB_CONFIG_ADDR_DOWN", "MB_CONFIG_ADDR_DOWN", 1, "CONFIG", "descending"),
    ("SC_MB_CONFIG_REPAIR_EN", "MB_CONFIG_REPAIR_EN", 1, "CONFIG", "repair enable"),
    ("SC_MB_RESULT_RESULT", "MB_RESULT_RESULT", "bits:mem_result_e", "RESULT", "result"),
    ("SC_MB_RESULT_REPAIRED", "MB_RESULT_REPAIRED", 1, "RESULT", "new repair applied"),
    ("SC_MB_RESULT_OVERFLOW", "MB_RESULT_OVERFLOW", 1, "RESULT",
     "every sub-analyzer overflowed"),
    ("SC_MB_FAIL_COUNT_RUN", 0, "FAIL_COUNT_WIDTH", "FAIL_COUNT", "failing reads of run 1"),
    ("SC_MB_FAIL_COUNT_VERIFY", "MB_FAIL_COUNT_VERIFY", "FAIL_COUNT_WIDTH", "FAIL_COUNT",
     "of the verify run"),
    ("SC_MB_REPAIR_HI_PENDING", "MB_REPAIR_HI_PENDING", 1, "REPAIR_HI",
     "a staged word is pending"),
    ("SC_MB_FIRST_VALID", "MB_FIRST_VALID", 1, "FIRST_FAIL", "valid"),
    ("SC_MB_FIRST_MEM", "MB_FIRST_MEM", "MEM_INDEX_WIDTH", "FIRST_FAIL", "memory"),
    ("SC_MB_FIRST_ROW", "MB_FIRST_ROW", "ROW_WIDTH", "FIRST_FAIL", "row"),
    ("SC_MB_FIRST_COL", "MB_FIRST_COL", "COL_WIDTH", "FIRST_FAIL", "column"),
    ("SC_MB_FIRST_ELEMENT", "MB_FIRST_ELEMENT", "ELEMENT_INDEX_WIDTH", "FIRST_FAIL", "element"),
    ("SC_MB_FIRST_OP", "MB_FIRST_OP", "OP_INDEX_WIDTH", "FIRST_FAIL", "operation"),
    ("SC_MB_FIRST_VERIFY", "MB_FIRST_VERIFY", 1, "FIRST_FAIL", "in the verify run"),
    ("SC_MB_FUSE_STATUS_STATUS", "MB_FUSE_STATUS_STATUS", "bits:fuse_status_e", "FUSE_STATUS",
     "reading"),
    ("SC_MB_FUSE_STATUS_CRC", "MB_FUSE_STATUS_CRC", 1, "FUSE_STATUS", "CRC error"),
    ("SC_MB_ELEMENT_COUNT", "field:march_element_t.count", "OP_COUNT_WIDTH", "element",
     "Number of operations"),
    ("SC_MB_ELEMENT_RESERVED", "field:march_element_t.reserved", 1, "element", "Reserved"),
    ("SC_MB_ELEMENT_DOWN", "field:march_element_t.down", 1, "element", "Descending"),
    ("SC_MB_ELEMENT_PAUSE", "field:march_element_t.pause", 1, "element", "Pause"),
    ("SC_MB_OP_VALUE", "field:march_op_t.value", 1, None, None),
    ("SC_MB_OP_WRITE", "field:march_op_t.write", 1, None, None),
    ("SC_MB_REPAIR_ROW0", "field:repair_t.row", None, "repair", "row[0]"),
    ("SC_MB_REPAIR_ROW1", ("field:repair_t.row", "ROW_WIDTH"), None, "repair", "row[1]"),
    ("SC_MB_REPAIR_ROW_VALID", "field:repair_t.row_valid", "SPARE_ROWS", "repair", "row_valid"),
    ("SC_MB_REPAIR_IO0", "field:repair_t.io", None, "repair", "io[0]"),
    ("SC_MB_REPAIR_IO1", ("field:repair_t.io", "IO_WIDTH"), None, "repair", "io[1]"),
    ("SC_MB_REPAIR_IO_VALID", "field:repair_t.io_valid", "SPARE_IOS", "repair", "io_valid"),
]

# Memory BIST masks: header name, width in the RTL, register (or layout) and
# field label in the specification. A register field starts at bit 0.
MB_MASKS = [
    ("SC_MB_REPAIR_ROW_MASK", "ROW_WIDTH", "repair", "row[0]"),
    ("SC_MB_REPAIR_IO_MASK", "IO_WIDTH", "repair", "io[0]"),
    ("SC_MB_RETENTION_MASK", "MB_RETENTION_WIDTH", "RETENTION", "pause cycles"),
    ("SC_MB_WATCHDOG_MASK", "MB_WATCHDOG_WIDTH", "WATCHDOG", "cycles without an operation"),
    ("SC_MB_QUIESCE_TIMEOUT_MASK", "MB_QUIESCE_WIDTH", "QUIESCE_TIMEOUT", "cycles"),
    ("SC_MB_USER_COUNT_MASK", "ELEMENT_COUNT_WIDTH", "USER_COUNT", "elements"),
    ("SC_MB_REPAIR_HI_MASK", "MB_REPAIR_HI_WIDTH", "REPAIR_HI", "repair word bits 33:32"),
]

# Other memory BIST constants: header name, package constant or source
MB_PAIRS = {
    "SC_MB_PAGE": "APB_PAGE_MBIST",
    "SC_MB_NUM_MEMS": "NUM_MEMS",
    "SC_MB_USER_ELEMENTS": "MAX_ELEMENTS",
    "SC_MB_FUSE_RECORD_WORDS": "MB_FUSE_RECORD_WORDS",
    "SC_MB_ELEMENT_OPS": "MAX_OPS",
    "SC_MB_ELEMENT_OP_BITS": "bits:march_op_t",
    "SC_MB_REPAIR_BITS": "REPAIR_WIDTH",
    "SC_MB_RETENTION_RESET": "MB_RETENTION_RESET",
    "SC_MB_WATCHDOG_RESET": "MB_WATCHDOG_RESET",
    "SC_MB_QUIESCE_TIMEOUT_RESET": "MB_QUIESCE_RESET",
    "SC_MB_VERSION_VALUE": "MB_VERSION_VALUE",
    "SC_MB_FUSE_WORDS": "FUSE_WORDS",
    "SC_MB_FUSE_WORD_BITS": "FUSE_WORD_WIDTH",
    "SC_MB_FUSE_RECORD_HI_SHIFT": "FUSE_WORD_WIDTH",
    "SC_MB_FUSE_MARKER_WORD": "FUSE_MARKER_WORD",
    "SC_MB_FUSE_CRC_WORD": "FUSE_CRC_WORD",
    "SC_MB_FUSE_MARKER_BLANK": "FUSE_MARKER_BLANK",
    "SC_MB_FUSE_MARKER_PROGRAMMED": "FUSE_MARKER_PROGRAMMED",
    "SC_MB_TDR_CHECK_POLY": "TDR_CHECK_POLY",
    "SC_MB_TDR_CHECK_INIT": "TDR_CHECK_INIT",
    "SC_MB_TDR_CHECK_XOROUT": "TDR_CHECK_XOROUT",
}

# Register-access TDR: header name, source, column of the specification's
# TDR table (1 shifted in, 2 captured), field label, and whether the define
# gives the lowest bit or the right-aligned mask
MB_TDR = [
    ("SC_MB_TDR_WDATA_SHIFT", 0, 1, "write data", "shift"),
    ("SC_MB_TDR_WORD_SHIFT", "TDR_WORD", 1, "word address", "shift"),
    ("SC_MB_TDR_WORD_MASK", "MB_WORD_WIDTH", 1, "word address", "mask"),
    ("SC_MB_TDR_WRITE_BIT", "TDR_WRITE", 1, "1 write", "shift"),
    ("SC_MB_TDR_TAG_BIT", "TDR_TAG", 1, "tag", "shift"),
    ("SC_MB_TDR_CHECK_SHIFT", "TDR_CHECK", 1, "check field", "shift"),
    ("SC_MB_TDR_CHECK_MASK", "TDR_CHECK_WIDTH", 1, "check field", "mask"),
    ("SC_MB_TDR_RDATA_SHIFT", 0, 2, "read data of the last completed access", "shift"),
    ("SC_MB_TDR_DONE_BIT", "TDR_DONE", 2, "done", "shift"),
    ("SC_MB_TDR_ERROR_BIT", "TDR_REFUSED", 2, "refused", "shift"),
    ("SC_MB_TDR_READY_BIT", "TDR_READY", 2, "core out of reset", "shift"),
    ("SC_MB_TDR_DROPPED_BIT", "TDR_DROPPED", 2, "an access was dropped", "shift"),
    ("SC_MB_TDR_REJECTED_BIT", "TDR_REJECTED", 2, "a word was rejected", "shift"),
]

# Memory BIST codes: header prefix, package prefix
MB_CODES = [("SC_MB_ALG_", "algorithm_e", "ALG_"), ("SC_MB_BG_", "background_e", "BG_"),
            ("SC_MB_MEM_", "mem_result_e", "MEM_"), ("SC_MB_FUSE_", "fuse_status_e", "FUSE_")]

# CONFIG fields at reset: field of mb_config_t, register position
MB_CONFIG_LAYOUT = [("mem_select", "MB_CONFIG_SELECT"), ("algorithm", "MB_CONFIG_ALGORITHM"),
                    ("background", "MB_CONFIG_BACKGROUND"), ("row_fast", "MB_CONFIG_ROW_FAST"),
                    ("addr_down", "MB_CONFIG_ADDR_DOWN"), ("repair_en", "MB_CONFIG_REPAIR_EN")]

INTEGER_WIDTHS = {"byte": 8, "shortint": 16, "int": 32, "integer": 32, "longint": 64}


def sv_number(text):
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(\d+)?'s?([hdbo])([0-9a-fA-F]+)", text)
    if match:
        return int(match.group(3), {"h": 16, "d": 10, "b": 2, "o": 8}[match.group(2)])
    return int(text, 0)


def parse_header(text):
    """Every define of the header, the values of the constant ones, and the
    positions of those written as (1u << n)."""
    names, values, positions, errors = [], {}, {}, []
    for line in text.splitlines():
        match = re.match(r"\s*#\s*define\s+(\w+)(\([^)]*\))?(.*)$", line)
        if not match:
            continue
        name, arguments, body = match.groups()
        if name in names:
            errors.append(f"  differ  {name} is defined twice in the header")
        names.append(name)
        body = re.sub(r"/\*.*?\*/|//.*", "", body).strip()
        if arguments or not body:
            continue
        number = re.fullmatch(r"\(?\s*(0[xX][0-9a-fA-F]+|\d+)[uU]?\s*\)?", body)
        shift = re.fullmatch(r"\(\s*1[uU]?\s*<<\s*(\d+)\s*\)", body)
        if number:
            values[name] = int(number.group(1), 0)
        elif shift:
            positions[name] = int(shift.group(1))
            values[name] = 1 << positions[name]
        else:
            errors.append(f"  unparsed define {name} {body}")
    return names, values, positions, errors


def run_slang(slang):
    """Elaborate the register modules and return slang's AST."""
    command = [slang, "-q", "--ast-json", "-", "--ast-json-detailed-types", "-f", RTL_LIST]
    for module in MODULES:
        command += ["--top", module]
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=300)
    except (OSError, subprocess.TimeoutExpired) as error:
        sys.exit(f"FAIL: slang did not run: {error}")
    if result.returncode != 0:
        sys.exit(f"FAIL: slang failed on the RTL\n{result.stderr}{result.stdout}")
    return json.loads(result.stdout)


def nodes(tree):
    if isinstance(tree, dict):
        yield tree
        for value in tree.values():
            yield from nodes(value)
    elif isinstance(tree, list):
        for value in tree:
            yield from nodes(value)


def symbol_name(reference):
    # References carry the symbol's address before its name
    return reference.split(" ", 1)[-1].split("::")[-1]


class Design:
    """Constants, struct layouts and register slices of the elaborated RTL."""

    def __init__(self, ast):
        self.by_address = {node["addr"]: node for node in nodes(ast) if "addr" in node}
        self.constants = {}
        self.types = {}
        self.writes = {}
        self.reads = {}
        found = set()
        for member in nodes(ast["design"]):
            kind = member.get("kind")
            if kind == "Package" and member["name"] in PACKAGES:
                self.collect_package(member)
                found.add(member["name"])
            elif kind == "Instance" and member["name"] in MODULES:
                body = member["body"]
                # A body that slang shares with another instance comes as a reference
                if isinstance(body, str):
                    body = self.by_address[int(body.split(" ", 1)[0])]
                self.collect_module(member["name"], body)
                found.add(member["name"])
        for name in list(PACKAGES) + list(MODULES):
            if name not in found:
                sys.exit(f"FAIL: {name} not found in the AST")

    def collect_package(self, package):
        for node in nodes(package["members"]):
            if node.get("kind") in ("Parameter", "EnumValue") and "value" in node:
                value = self.value(node["value"])
                if self.constants.get(node["name"], value) != value:
                    sys.exit(f"FAIL: {node['name']} has two values in the packages")
                self.constants[node["name"]] = value
            elif node.get("kind") == "TypeAlias":
                self.types[node["name"]] = node["target"]

    def collect_module(self, module, body):
        for node in body["members"]:
            if node.get("kind") == "Parameter" and "value" in node:
                self.constants[f"{module}.{node['name']}"] = self.value(node["value"])
            elif node.get("kind") == "TypeAlias":
                self.types[f"{module}.{node['name']}"] = node["target"]
        write_bus, read_bus = MODULES[module]
        writes, reads = {}, {}
        for node in nodes(body):
            if node.get("kind") != "Assignment":
                continue
            self.collect_write(node, write_bus, writes)
            if read_bus is not None:
                self.collect_read(node, read_bus, reads)
        self.writes[module] = writes
        self.reads[module] = reads

    @staticmethod
    def value(text):
        try:
            if text.startswith("'{"):
                return tuple(sv_number(item) for item in text[2:-1].split(","))
            return sv_number(text)
        except ValueError:
            return None

    def width(self, kind):
        """Width in bits of a type from the detailed AST."""
        if isinstance(kind, str):
            if kind in INTEGER_WIDTHS or kind in ("logic", "bit", "reg"):
                return INTEGER_WIDTHS.get(kind, 1)
            address = kind.split(" ", 1)[0]
            if address.isdigit() and int(address) in self.by_address:
                return self.width(self.by_address[int(address)])
            sys.exit(f"FAIL: unknown type {kind}")
        name = kind.get("kind")
        if name == "ScalarType":
            return 1
        if name == "PredefinedIntegerType":
            return INTEGER_WIDTHS[kind["name"]]
        if name == "PackedArrayType":
            high, low = (int(bound) for bound in kind["range"].strip("[]").split(":"))
            return (abs(high - low) + 1) * self.width(kind["elementType"])
        if name in ("PackedStructType", "PackedUnionType"):
            widths = [self.width(field["type"]) for field in kind["members"]]
            return sum(widths) if name == "PackedStructType" else max(widths)
        if name == "EnumType":
            return self.width(kind["baseType"])
        if name == "TypeAlias":
            return self.width(kind["target"])
        sys.exit(f"FAIL: no width for type {name}")

    def struct_fields(self, kind):
        """Fields of a packed struct type as (name, lowest bit, width, type)."""
        while True:
            if isinstance(kind, str):
                address = kind.split(" ", 1)[0]
                if not (address.isdigit() and int(address) in self.by_address):
                    return []
                kind = self.by_address[int(address)]
            elif kind.get("kind") == "TypeAlias":
                kind = kind["target"]
            else:
                break
        if kind.get("kind") != "PackedStructType":
            return []
        return [(field["name"], field["bitOffset"], self.width(field["type"]), field["type"])
                for field in kind["members"]]

    def layout(self, type_name):
        """Field positions and total width of a named packed struct."""
        kind = self.types.get(type_name)
        if kind is None:
            sys.exit(f"FAIL: type {type_name} not found in the AST")
        fields = {name: (low, width) for name, low, width, _ in self.struct_fields(kind)}
        return fields, self.width(kind)

    def render(self, expr):
        """Name of a signal, struct member or array element, or None."""
        kind = expr.get("kind")
        if kind == "NamedValue":
            return symbol_name(expr["symbol"])
        if kind == "Conversion":
            return self.render(expr["operand"])
        if kind == "MemberAccess":
            base = self.render(expr["value"])
            return base and f"{base}.{symbol_name(expr['member'])}"
        if kind == "ElementSelect":
            # Arrays of registers, one element a session, go by the array's name
            base = self.render(expr["value"])
            index = self.constant(expr["selector"])
            return base if index is None or base is None else f"{base}[{index}]"
        return None

    def constant(self, expr):
        text = expr.get("constant")
        return None if text is None else self.value(text)

    def select(self, expr, bus):
        """Bits (lowest, width) that expr takes of bus: None if expr does not
        read bus, 'unknown' where the select is not constant."""
        kind = expr.get("kind")
        if kind in ("ElementSelect", "RangeSelect") and self.render(expr["value"]) == bus:
            if kind == "ElementSelect":
                index = self.constant(expr["selector"])
                return "unknown" if index is None else (index, 1)
            left, right = self.constant(expr["left"]), self.constant(expr["right"])
            if left is None or right is None:
                return "unknown"
            mode = expr["selectionKind"]
            if mode == "IndexedUp":
                return (left, right)
            if mode == "IndexedDown":
                return (left - right + 1, right)
            return (min(left, right), abs(left - right) + 1)
        if kind in ("NamedValue", "MemberAccess") and self.render(expr) == bus:
            return (0, self.width(expr["type"]))
        return None

    def bus_reads(self, expr, bus):
        """Every select of bus inside expr."""
        found = self.select(expr, bus)
        if found is not None:
            return [found]
        selects = []
        for key, value in expr.items():
            if key == "type":
                continue
            for child in value if isinstance(value, list) else [value]:
                if isinstance(child, dict):
                    selects += self.bus_reads(child, bus)
        return selects

    def collect_write(self, node, bus, writes):
        target = self.render(node["left"])
        if target is None:
            return
        right = node["right"]
        if right.get("kind") == "StructuredAssignmentPattern":
            sources = [(f"{target}.{symbol_name(setter['member'])}", setter["expr"])
                       for setter in right.get("memberSetters", [])]
        else:
            sources = [(target, right)]
        for name, expr in sources:
            selects = self.bus_reads(expr, bus)
            if selects:
                writes.setdefault(name, set()).update(selects)

    def collect_read(self, node, bus, reads):
        place = self.select(node["left"], bus)
        if place is None:
            return
        if place == "unknown":
            reads.setdefault("?", set()).add("unknown")
            return
        self.place(node["right"], place[0], place[1], reads)

    def place(self, expr, low, width, reads):
        """Record where expr and its struct fields land in the read data."""
        while expr.get("kind") == "Conversion":
            expr = expr["operand"]
        if expr.get("kind") == "Concatenation":
            position = low
            for operand in reversed(expr["operands"]):
                operand_width = self.width(operand["type"])
                self.place(operand, position, operand_width, reads)
                position += operand_width
            return
        name = self.render(expr)
        if name is None:
            return
        self.place_named(name, expr["type"], low, min(width, self.width(expr["type"])), reads)

    def place_named(self, name, kind, low, width, reads):
        reads.setdefault(name, set()).add((low, width))
        for field, offset, field_width, field_type in self.struct_fields(kind):
            if offset < width:
                self.place_named(f"{name}.{field}", field_type, low + offset,
                                 min(field_width, width - offset), reads)


class Checker:
    def __init__(self, names, values, positions):
        self.names = names
        self.values = values
        self.positions = positions
        self.compared = set()
        self.errors = 0

    def fail(self, text):
        print(text)
        self.errors += 1

    def compare(self, name, value, rtl, spec=(), label=""):
        """Compare a header value with its RTL sources, and with the
        specification where it names the value."""
        self.compared.add(name)
        if value is None:
            self.fail(f"  missing {name} in the header")
            return
        good = True
        for source, expected in list(rtl) + list(spec):
            if expected is None:
                self.fail(f"  missing {name} in the {source}")
                good = False
            elif isinstance(expected, str):
                self.fail(f"  differ  {name}: {expected}")
                good = False
            elif expected != value:
                self.fail(f"  differ  {name} = {value:#x}, {source} {expected:#x}")
                good = False
        if good:
            sources = ", ".join(source for source, _ in list(rtl) + list(spec))
            print(f"  ok      {name} = {value:#x} ({label or sources})")

    def field_value(self, name, kind):
        """What the header says, in the terms of the given kind of define."""
        if kind == "bit":
            return self.positions.get(name, self.values.get(name))
        return self.values.get(name)


def slice_of(design, module, path, signal):
    """The one (lowest bit, width) of signal in a register path, or a reason."""
    table = (design.writes if path == "write" else design.reads)[module]
    found = table.get(signal)
    if not found:
        return f"no {path} slice of {signal} found in {module}"
    if "unknown" in found or "unknown" in table.get("?", ()):
        return f"{module} selects {signal} in its {path} data at a non-constant position"
    if len(found) != 1:
        return f"{signal} takes several slices of the {path} data in {module}: {sorted(found)}"
    return next(iter(found))


def expect(kind, field):
    """What a define of the given kind must be for a field (lowest bit, width)."""
    if isinstance(field, str):
        return field
    low, width = field
    if kind == "shift":
        return low
    if kind == "width":
        return (1 << width) - 1
    if kind == "mask":
        return ((1 << width) - 1) << low
    if width != 1:
        return f"one-bit field is {width} bits wide in the RTL"
    return low


def slice_sources(design, module, kind, write, read):
    sources = []
    for path, signal in (("write", write), ("read", read)):
        if signal is not None:
            owner = module
            if ":" in signal:
                owner, signal = signal.split(":", 1)
            field = slice_of(design, owner, path, signal)
            sources.append((f"{owner} {path} {signal}", expect(kind, field)))
    return sources


def check_fields(check, design):
    print("check_regs: TAP data register, CONFIG and LBIST word fields")
    for name, kind, module, constant, write, read in FIELDS:
        rtl = []
        if constant is not None:
            rtl.append((f"{module}.{constant}", design.constants.get(f"{module}.{constant}")))
        rtl += slice_sources(design, module, kind, write, read)
        check.compare(name, check.field_value(name, kind), rtl)


def spec_section(text, title):
    start = text.find(f"\n{title}\n")
    if start < 0:
        sys.exit(f"FAIL: section {title} not found in the specification")
    body = text[start + len(title) + 2:]
    body = body[body.find("\n") + 1:]
    end = re.search(r"\n[^\n]+\n[~=-]{4,}\n", body)
    return body[:end.start()] if end else body


def spec_rows(section):
    """Rows of the list-tables of a section, each as a list of cell texts."""
    rows = []
    for chunk in re.split(r"\n   \* - ", section)[1:]:
        cells = re.split(r"\n     - ", chunk)
        rows.append([" ".join(cell.split()) for cell in cells])
    return rows


def spec_register_map(text):
    """Words and fields of the LBIST register file, by register name."""
    words, fields, descriptor = {}, {}, {}
    base = None
    for row in spec_rows(spec_section(text, "Register file")):
        if len(row) < 3:
            continue
        addresses = re.findall(r"``6'h([0-9a-fA-F]+)( \+ 8s)?``", row[0])
        if not addresses:
            continue
        names = [name.strip() for name in re.split(r",", row[1].split(" of ")[0])]
        stem = names[0].rsplit("_", 1)[0]
        names = [stem + name if name.startswith("_") else name for name in names]
        for (value, session), name in zip(addresses, names):
            if session:
                if base is None:
                    base = int(value, 16)
                descriptor[name] = int(value, 16) - base
            else:
                words[name] = int(value, 16)
        found = {}
        for msb, lsb, field in re.findall(r"(?<![\d:,])(\d+)(?::(\d+))? ([A-Z][A-Z_]*)\b", row[2]):
            low = int(lsb) if lsb else int(msb)
            found[field] = (low, int(msb) - low + 1)
        fields[names[0]] = found
    return words, descriptor, base, fields


def spec_codes(text):
    """RESULT, CAUSE and DIAG codes from the code table of the register file."""
    codes = {}
    for row in spec_rows(spec_section(text, "Register file")):
        if len(row) == 2 and row[0] in ("RESULT", "CAUSE", "DIAG"):
            values = {}
            for match in re.finditer(r"([A-Z_]+) (?:``(\d+'[bdh][0-9a-fA-F]+)``|(\d+))", row[1]):
                values[match.group(1)] = sv_number(match.group(2) or match.group(3))
            codes[row[0]] = values
    return codes


def check_lbist(check, design, spec_text):
    """LBIST register map against the RTL and the specification."""
    hdr = check.values
    pkg = design.constants
    words, descriptor, base, fields = spec_register_map(spec_text)
    codes = spec_codes(spec_text)
    word_lsb = pkg.get("APB_WORD_LSB")

    print("check_regs: LBIST word addresses and byte offsets")
    for hname, pname, sname in LB_WORDS:
        check.compare(hname, hdr.get(hname), [("package", pkg.get(pname))],
                      [("specification", words.get(sname))])
        offset = None
        if pkg.get(pname) is not None and word_lsb is not None:
            offset = pkg[pname] << word_lsb
        check.compare(hname + "_OFFSET", hdr.get(hname + "_OFFSET"),
                      [("package word << APB_WORD_LSB", offset)])

    print("check_regs: LBIST session descriptors")
    check.compare("SC_LB_SESSION_BASE", hdr.get("SC_LB_SESSION_BASE"),
                  [("package", pkg.get("LB_SESSION_BASE"))], [("specification", base)])
    for hname, pname, sname in LB_DESCRIPTOR:
        check.compare(hname, hdr.get(hname), [("package", pkg.get(pname))],
                      [("specification", descriptor.get(sname))])
    for hname, pname in LB_PAIRS.items():
        check.compare(hname, hdr.get(hname), [("package", pkg.get(pname))])
    timing = None
    if all(pkg.get(name) is not None for name in ("LB_SETTLE_RESET", "RESET_CYCLES_RESET",
                                                  "LB_TIMING_FALL", "LB_TIMING_RISE",
                                                  "LB_TIMING_RESET_CYCLES")):
        timing = (pkg["LB_SETTLE_RESET"] << pkg["LB_TIMING_FALL"]
                  | pkg["LB_SETTLE_RESET"] << pkg["LB_TIMING_RISE"]
                  | pkg["RESET_CYCLES_RESET"] << pkg["LB_TIMING_RESET_CYCLES"])
    check.compare("SC_LB_TIMING_RESET_VALUE", hdr.get("SC_LB_TIMING_RESET_VALUE"),
                  [("package reset fields", timing)])

    print("check_regs: LBIST register fields")
    for hname, pname, register, field, write, read in LB_FIELDS:
        spec_field = fields.get(register, {}).get(field)
        if hname in hdr:
            if spec_field is not None and spec_field[1] != 1:
                check.fail(f"  differ  {hname} is one bit, the specification gives {spec_field}")
                continue
            rtl = [("package", pkg.get(pname))]
            rtl += slice_sources(design, "sc_lbist_regs", "bit", write, read)
            check.compare(hname, check.field_value(hname, "bit"), rtl,
                          [("specification", spec_field and spec_field[0])])
        else:
            rtl = [("package", pkg.get(pname))]
            rtl += slice_sources(design, "sc_lbist_regs", "shift", write, read)
            check.compare(hname + "_SHIFT", hdr.get(hname + "_SHIFT"), rtl,
                          [("specification", spec_field and spec_field[0])])
            rtl = slice_sources(design, "sc_lbist_regs", "width", write, read)
            check.compare(hname + "_MASK", hdr.get(hname + "_MASK"), rtl,
                          [("specification", spec_field and (1 << spec_field[1]) - 1)])

    print("check_regs: LBIST codes")
    for hprefix, pprefix, row in LB_CODES:
        names = [name for name in hdr if name.startswith(hprefix)]
        if not names:
            check.fail(f"  missing {hprefix}* in the header")
        for hname in names:
            code = hname[len(hprefix):]
            spec = []
            if row is not None:
                spec.append(("specification", codes.get(row, {}).get(code)))
            check.compare(hname, hdr[hname], [("package", pkg.get(pprefix + code))], spec)
        listed = {name[len(pprefix):] for name in pkg if name.startswith(pprefix)}
        for code in sorted(listed - {name[len(hprefix):] for name in names}):
            check.fail(f"  missing {hprefix}{code} in the header")


def resolve(design, kind):
    """A type from the detailed AST, with references and aliases followed."""
    while True:
        if isinstance(kind, str):
            address = kind.split(" ", 1)[0]
            if not (address.isdigit() and int(address) in design.by_address):
                return None
            kind = design.by_address[int(address)]
        elif kind.get("kind") == "TypeAlias":
            kind = kind["target"]
        else:
            return kind


def enum_values(design, type_name):
    """Names and values of a package enum type."""
    kind = resolve(design, design.types.get(type_name))
    if kind is None or kind.get("kind") != "EnumType":
        sys.exit(f"FAIL: enum type {type_name} not found in the AST")
    return {member["name"]: design.value(member["value"]) for member in kind["members"]
            if member.get("kind") == "EnumValue"}


def mb_source(design, source):
    """Value of a memory BIST field source, see MB_FIELDS."""
    pkg = design.constants
    if isinstance(source, int):
        return source
    if isinstance(source, tuple):
        values = [mb_source(design, part) for part in source]
        return None if None in values else sum(values)
    if source.startswith("bits:"):
        kind = design.types.get(source[5:])
        return None if kind is None else design.width(kind)
    if source.startswith("field:"):
        type_name, member = source[6:].split(".")
        kind = design.types.get(type_name)
        if kind is None:
            return None
        fields = {name: low for name, low, _, _ in design.struct_fields(kind)}
        return fields.get(member)
    return pkg.get(source)


def bit_range(text):
    """(lowest bit, width) of "msb:lsb" or "bit"."""
    bounds = [int(value) for value in text.split(":")]
    return min(bounds), abs(bounds[0] - bounds[-1]) + 1


def mb_spec_registers(text):
    """Words and labelled fields of the memory BIST register table."""
    words, fields = {}, {}
    for row in spec_rows(spec_section(text, "Registers")):
        if len(row) != 4:
            continue
        addresses = re.findall(r"0x([0-9a-fA-F]+)", row[0])
        name = row[1]
        if not addresses or not re.fullmatch(r"[A-Z_]+", name):
            continue
        if " to " in row[0] or "+" in row[0]:
            addresses = addresses[:1]
        words[name] = [int(value, 16) for value in addresses]
        found = {}
        for match in re.finditer(r"\[(\d+(?::\d+)?)\] ([^,;.\[]+)", row[3]):
            found[match.group(2).strip()] = bit_range(match.group(1))
        fields[name] = found
    return words, fields


def mb_spec_layout(text, section, column):
    """Labelled fields of a bits table in a section: the label in the given
    column, one range per label, split where the cell lists several."""
    fields = {}
    for row in spec_rows(spec_section(text, section)):
        if len(row) <= column or not re.match(r"\d", row[0]):
            continue
        ranges = [part.strip() for part in row[0].split(",")]
        labels = [part.strip().strip("`") for part in row[column].split(",")]
        if len(labels) != len(ranges):
            labels = [row[column]] * len(ranges)
        for part, label in zip(ranges, labels):
            if re.fullmatch(r"\d+(:\d+)?", part):
                fields[label] = bit_range(part)
    return fields


def spec_field(fields, label):
    """The field whose label is, or starts with, the given label."""
    if label in fields:
        return fields[label]
    for name, value in fields.items():
        if name.startswith(label + " ") or name.startswith(label + ","):
            return value
    return None


def check_mbist(check, design, spec_text):
    """Memory BIST register page and TDR against the packages and the
    memory BIST specification."""
    hdr = check.values
    pkg = design.constants
    words, fields = mb_spec_registers(spec_text)
    fields["element"] = mb_spec_layout(spec_text, "March algorithms", 1)
    fields["repair"] = mb_spec_layout(spec_text, "Repair word", 1)
    word_lsb = pkg.get("APB_WORD_LSB")
    base = None
    if pkg.get("APB_PAGE_MBIST") is not None and pkg.get("APB_PAGE_LSB") is not None:
        base = pkg["APB_PAGE_MBIST"] << pkg["APB_PAGE_LSB"]

    print("check_regs: memory BIST page, word addresses and byte offsets")
    check.compare("SC_MB_PAGE_BASE", hdr.get("SC_MB_PAGE_BASE"),
                  [("APB_PAGE_MBIST << APB_PAGE_LSB", base)])
    for hname, pname, sname, index in MB_WORDS:
        listed = words.get(sname)
        spec = listed[index] if listed and index < len(listed) else None
        check.compare(hname, hdr.get(hname), [("package", pkg.get(pname))],
                      [("specification", spec)])
        offset = None
        if None not in (base, word_lsb, pkg.get(pname)):
            offset = base + (pkg[pname] << word_lsb)
        check.compare(hname + "_OFFSET", hdr.get(hname + "_OFFSET"),
                      [("page base + package word << APB_WORD_LSB", offset)])
    for sname, index in (("REPAIR_HI", 0), ("RESULT", 0), ("FAIL_COUNT", 0)):
        if sname not in words:
            check.fail(f"  missing {sname} in the specification's register table")
    if words.get("REPAIR_HI") and pkg.get("MB_REPAIR") is not None and \
            words["REPAIR_HI"][0] != pkg["MB_REPAIR"] + 1:
        check.fail(f"  differ  REPAIR_HI of memory 0 is word {words['REPAIR_HI'][0]:#x} in the "
                   f"specification, MB_REPAIR + 1 in the package")

    print("check_regs: memory BIST constants")
    for hname, source in MB_PAIRS.items():
        check.compare(hname, hdr.get(hname), [(str(source), mb_source(design, source))])
    config = pkg.get("MB_CONFIG_RESET")
    kind = design.types.get("mb_config_t")
    value = None
    if config is not None and kind is not None:
        value = 0
        layout = {name: (low, width) for name, low, width, _ in design.struct_fields(kind)}
        for field, position in MB_CONFIG_LAYOUT:
            if field not in layout or pkg.get(position) is None:
                value = None
                break
            low, width = layout[field]
            value |= ((config >> low) & ((1 << width) - 1)) << pkg[position]
    check.compare("SC_MB_CONFIG_RESET_VALUE", hdr.get("SC_MB_CONFIG_RESET_VALUE"),
                  [("MB_CONFIG_RESET placed by the MB_CONFIG_ fields", value)])

    print("check_regs: memory BIST register fields")
    for hname, low_source, width_source, register, label in MB_FIELDS:
        low = mb_source(design, low_source)
        width = mb_source(design, width_source) if width_source is not None else None
        spec = None
        if register is not None:
            spec = spec_field(fields.get(register, {}), label)
            if spec is None:
                check.fail(f"  missing {register} field '{label}' in the specification")
        if hname in hdr and hname + "_SHIFT" not in hdr:
            if width not in (None, 1) or (spec is not None and spec[1] != 1):
                check.fail(f"  differ  {hname} is one bit, the RTL gives width {width} and the "
                           f"specification {spec}")
                continue
            check.compare(hname, check.field_value(hname, "bit"), [("RTL", low)],
                          [("specification", spec and spec[0])] if register else [])
            continue
        check.compare(hname + "_SHIFT", hdr.get(hname + "_SHIFT"), [("RTL", low)],
                      [("specification", spec and spec[0])] if register else [])
        if width_source is None:
            continue
        mask = None if width is None else (1 << width) - 1
        check.compare(hname + "_MASK", hdr.get(hname + "_MASK"), [("RTL width", mask)],
                      [("specification", spec and (1 << spec[1]) - 1)] if register else [])
    for hname, width_source, register, label in MB_MASKS:
        width = mb_source(design, width_source)
        spec = spec_field(fields.get(register, {}), label)
        if spec is None:
            check.fail(f"  missing {register} field '{label}' in the specification")
        elif spec[0] != 0 and register.isupper():
            check.fail(f"  differ  {register} field '{label}' starts at bit {spec[0]}")
        check.compare(hname, hdr.get(hname), [(width_source, None if width is None else
                                               (1 << width) - 1)],
                      [("specification", spec and (1 << spec[1]) - 1)])

    print("check_regs: memory BIST register-access TDR")
    section = spec_section(spec_text, "Register-access TDR")
    length = re.search(r"The TDR is (\d+) bits long", section)
    check.compare("SC_MB_TDR_BITS", hdr.get("SC_MB_TDR_BITS"),
                  [("TDR_WIDTH", pkg.get("TDR_WIDTH"))],
                  [("specification", length and int(length.group(1)))])
    columns = {1: mb_spec_layout(spec_text, "Register-access TDR", 1), 2: {}}
    for row in spec_rows(section):
        if len(row) != 3 or not re.match(r"\d", row[0]):
            continue
        if "[" in row[2]:
            for match in re.finditer(r"\[(\d+(?::\d+)?)\] ([^,;.\[]+)", row[2]):
                columns[2][match.group(2).strip()] = bit_range(match.group(1))
        else:
            columns[2][row[2]] = bit_range(row[0])
    for hname, source, column, label, kind in MB_TDR:
        value = mb_source(design, source)
        spec = spec_field(columns[column], label)
        if spec is None:
            check.fail(f"  missing TDR field '{label}' in the specification")
        elif kind == "mask":
            spec = (1 << spec[1]) - 1
            value = None if value is None else (1 << value) - 1
        else:
            spec = spec[0]
        check.compare(hname, hdr.get(hname), [(str(source), value)], [("specification", spec)])

    print("check_regs: memory BIST codes")
    for hprefix, type_name, pprefix in MB_CODES:
        for name, value in sorted(enum_values(design, type_name).items(), key=lambda x: x[1]):
            check.compare(hprefix + name[len(pprefix):], hdr.get(hprefix + name[len(pprefix):]),
                          [(f"{type_name} {name}", value)])


def ijtag_scan(pkg, opened):
    """Cells of the scan with the given SIB open and every other SIB closed,
    from the TDI end, as the package arrays give the topology: a SIB index,
    or (internal segment, bit) for a bit of an internal TDR."""
    parent, previous = pkg.get("IJTAG_PARENT"), pkg.get("IJTAG_PREV")
    internal, lengths = pkg.get("IJTAG_INT"), pkg.get("IJTAG_INT_LENGTH")
    count = pkg.get("IJTAG_SIB_COUNT")
    if None in (parent, previous, internal, lengths, count, opened) or \
            not len(parent) == len(previous) == len(internal) == count:
        return None

    def segment(host):
        cells = []
        sib = next((s for s in range(count) if parent[s] == host and previous[s] == -1), None)
        while sib is not None:
            if sib == opened and internal[sib] >= 0:
                cells += [(internal[sib], bit) for bit in reversed(range(lengths[internal[sib]]))]
            elif sib == opened or (opened >= 0 and parent[opened] == sib):
                cells += segment(sib)
            cells.append(sib)
            sib = next((s for s in range(count) if parent[s] == host and previous[s] == sib), None)
        return cells

    return segment(-1)


def position(path, cell):
    """Bit of a cell in a scan, bit 0 nearest TDO."""
    if path is None or cell not in path:
        return None
    return len(path) - 1 - path.index(cell)


def check_ijtag(check, design):
    """Instrument network indices, scan positions and path lengths."""
    hdr = check.values
    pkg = design.constants
    count = pkg.get("IJTAG_SIB_COUNT")
    names = sorted((value, name) for name, value in pkg.items()
                   if name.startswith("SIB_") and isinstance(value, int))
    ext_path = ijtag_scan(pkg, pkg.get("SIB_EXT"))
    mbist_path = ijtag_scan(pkg, pkg.get("SIB_MBIST"))
    reset_path = ijtag_scan(pkg, -1)
    source = "from IJTAG_PARENT, IJTAG_PREV and IJTAG_INT"

    print("check_regs: instrument network")
    if count is None or len(names) != count:
        check.fail(f"  differ  sc_ijtag_pkg names {len(names)} SIBs, IJTAG_SIB_COUNT {count}")
    for index, name in names:
        check.compare(f"SC_IJTAG_{name}", hdr.get(f"SC_IJTAG_{name}"),
                      [(f"sc_ijtag_pkg.{name}", index)])
        check.compare(f"SC_IJTAG_POS_{name}", hdr.get(f"SC_IJTAG_POS_{name}"),
                      [(f"scan with SIB_EXT open, {source}", position(ext_path, index))])
    check.compare("SC_IJTAG_RESET_BITS", hdr.get("SC_IJTAG_RESET_BITS"),
                  [(f"scan after a TAP reset, {source}", reset_path and len(reset_path))])
    check.compare("SC_IJTAG_EXT_OPEN_BITS", hdr.get("SC_IJTAG_EXT_OPEN_BITS"),
                  [(f"scan with SIB_EXT open, {source}", ext_path and len(ext_path))])

    print("check_regs: memory BIST TDR on the instrument network")
    internal = pkg.get("IJTAG_INT_MBIST")
    lengths, tags = pkg.get("IJTAG_INT_LENGTH"), pkg.get("IJTAG_INT_TAG")
    check.compare("SC_IJTAG_INT_COUNT", hdr.get("SC_IJTAG_INT_COUNT"),
                  [("IJTAG_INT_COUNT", pkg.get("IJTAG_INT_COUNT"))])
    check.compare("SC_IJTAG_INT_MBIST", hdr.get("SC_IJTAG_INT_MBIST"),
                  [("IJTAG_INT_MBIST", internal)])
    length = lengths[internal] if lengths is not None and internal is not None else None
    tag = tags[internal] if tags is not None and internal is not None else None
    check.compare("SC_IJTAG_MBIST_TDR_BITS", hdr.get("SC_IJTAG_MBIST_TDR_BITS"),
                  [("IJTAG_INT_LENGTH", length), ("TDR_WIDTH", pkg.get("TDR_WIDTH"))])
    check.compare("SC_IJTAG_MBIST_TAG_BIT", hdr.get("SC_IJTAG_MBIST_TAG_BIT"),
                  [("IJTAG_INT_TAG", tag), ("TDR_TAG", pkg.get("TDR_TAG"))])
    settle = pkg.get("IJTAG_INT_SETTLE")
    check.compare("SC_IJTAG_MBIST_SETTLE_TCK", hdr.get("SC_IJTAG_MBIST_SETTLE_TCK"),
                  [("IJTAG_INT_SETTLE", settle[internal] if settle and internal is not None
                    else None)])
    check.compare("SC_IJTAG_MBIST_OPEN_BITS", hdr.get("SC_IJTAG_MBIST_OPEN_BITS"),
                  [(f"scan with SIB_MBIST open, {source}", mbist_path and len(mbist_path))])
    check.compare("SC_IJTAG_POS_MBIST_TDR", hdr.get("SC_IJTAG_POS_MBIST_TDR"),
                  [(f"scan with SIB_MBIST open, {source}", position(mbist_path, (internal, 0)))])


def check_coverage(check):
    """Every define must have been compared with the RTL or be excepted."""
    print("check_regs: defines without an RTL value")
    for name in check.names:
        if name in check.compared:
            continue
        if name in UNCOMPARED:
            print(f"  excepted {name}: {UNCOMPARED[name]}")
        else:
            check.fail(f"  missing {name} is compared with nothing in the RTL")
    for name, reason in UNCOMPARED.items():
        if name not in check.names or name in check.compared:
            check.fail(f"  stale   exception {name} ({reason})")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--header", default="include/sc_regs.h")
    parser.add_argument("--spec", default="doc/interface.rst")
    parser.add_argument("--mbist-spec", default="doc/mbist.rst")
    parser.add_argument("--slang", default="slang")
    args = parser.parse_args()

    print(f"check_regs: elaborating {', '.join(MODULES)} with {args.slang}")
    design = Design(run_slang(args.slang))
    names, values, positions, parse_errors = parse_header(Path(args.header).read_text())
    check = Checker(names, values, positions)
    print(f"check_regs: {len(names)} defines in {args.header}")
    for line in parse_errors:
        check.fail(line)
    pkg = design.constants

    print("check_regs: constants")
    for hname, pname in PAIRS.items():
        check.compare(hname, values.get(hname), [("package", pkg.get(pname))])

    print("check_regs: STATUS bit positions")
    offsets, total = design.layout("status_t")
    check.compare("SC_DR_STATUS_BITS", values.get("SC_DR_STATUS_BITS"),
                  [("package", pkg.get("STATUS_DR_WIDTH")), ("status_t width", total)])
    for hname, field in STATUS_FIELDS.items():
        position = offsets[field][0] if field in offsets else None
        check.compare(hname, values.get(hname), [(f"status_t.{field}", position)])

    check_fields(check, design)
    check_lbist(check, design, Path(args.spec).read_text())
    check_mbist(check, design, Path(args.mbist_spec).read_text())
    check_ijtag(check, design)
    check_coverage(check)

    if check.errors:
        print(f"check_regs: {check.errors} differences")
        return 1
    print(f"check_regs: all {len(check.compared)} compared defines match the RTL, "
          f"{len(UNCOMPARED)} excepted")
    return 0


if __name__ == "__main__":
    sys.exit(main())
