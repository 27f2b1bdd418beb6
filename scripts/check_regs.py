#!/usr/bin/env python3
# Register header against the package
"""Checks that include/sc_regs.h agrees with rtl/sc_pkg.sv.

Every constant that both files define (instruction codes, register addresses,
register lengths, stream nibbles, control opcodes, reset and version values)
must have the same value. A constant that one side lists and the other lacks
is reported too. Exits 1 on any difference.
"""

import re
import sys
from pathlib import Path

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

WIDTHS = {"count_t": 16, "logic": 1}


def sv_number(text):
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(\d+)?'([hdb])([0-9a-fA-F]+)", text)
    if match:
        return int(match.group(3), {"h": 16, "d": 10, "b": 2}[match.group(2)])
    return int(text, 0)


def package_constants(text):
    values = {}
    for match in re.finditer(r"localparam\s+[^=;]*?\b(\w+)\s*=\s*([^;]+);", text):
        try:
            values[match.group(1)] = sv_number(match.group(2))
        except ValueError:
            pass
    for match in re.finditer(r"(\w+)\s*=\s*(\d+'h[0-9a-fA-F]+)\s*[,}]", text):
        values.setdefault(match.group(1), sv_number(match.group(2)))
    return values


def status_offsets(text):
    end = text.find("} status_t;")
    start = text.rfind("typedef struct packed {", 0, end)
    body = re.search(r"\{(.*)", text[start:end], re.S) if end > 0 and start >= 0 else None
    if not body:
        sys.exit("FAIL: status_t not found in the package")
    fields = []
    for line in body.group(1).splitlines():
        line = line.strip().rstrip(";")
        if not line:
            continue
        match = re.fullmatch(r"(\w+)(?:\s*\[([^:]+):0\])?\s+(\w+)", line)
        if not match:
            sys.exit(f"FAIL: unparsed status field '{line}'")
        kind, msb, name = match.groups()
        if msb is not None:
            msb = msb.replace("MISR_WIDTH-1", "63")
            width = int(eval(msb, {}, {})) + 1
        else:
            width = WIDTHS.get(kind)
            if width is None:
                sys.exit(f"FAIL: unknown width of status field type {kind}")
        fields.append((name, width))
    offsets = {}
    position = 0
    for name, width in reversed(fields):
        offsets[name] = position
        position += width
    return offsets, position


def header_constants(text):
    values = {}
    for match in re.finditer(r"#define\s+(\w+)\s+\(?([0-9xXa-fA-F]+)u?\)?", text):
        values[match.group(1)] = int(match.group(2).rstrip("uU"), 0)
    return values


def main():
    package = Path("rtl/sc_pkg.sv").read_text()
    header = Path("include/sc_regs.h").read_text()
    pkg = package_constants(package)
    hdr = header_constants(header)
    errors = 0

    print("check_regs: constants")
    for hname, pname in PAIRS.items():
        if hname not in hdr or pname not in pkg:
            print(f"  missing {hname if hname not in hdr else pname}")
            errors += 1
        elif hdr[hname] != pkg[pname]:
            print(f"  differ  {hname} = {hdr[hname]:#x}, {pname} = {pkg[pname]:#x}")
            errors += 1
        else:
            print(f"  ok      {hname} = {hdr[hname]:#x}")

    print("check_regs: STATUS bit positions")
    offsets, total = status_offsets(package)
    if total != hdr.get("SC_DR_STATUS_BITS"):
        print(f"  differ  status_t is {total} bits")
        errors += 1
    for hname, field in STATUS_FIELDS.items():
        if hname not in hdr or field not in offsets:
            print(f"  missing {hname} or {field}")
            errors += 1
        elif hdr[hname] != offsets[field]:
            print(f"  differ  {hname} = {hdr[hname]}, {field} at {offsets[field]}")
            errors += 1
        else:
            print(f"  ok      {hname} = {hdr[hname]}")

    if errors:
        print(f"check_regs: {errors} differences")
        return 1
    print("check_regs: header matches the package")
    return 0


if __name__ == "__main__":
    sys.exit(main())
