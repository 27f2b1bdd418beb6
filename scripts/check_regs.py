#!/usr/bin/env python3
# Register header against the package
"""Checks that include/sc_regs.h agrees with the packages and the specification.

Every constant that the header and rtl/sc_pkg.sv both define (instruction
codes, register addresses, register lengths, stream nibbles, control opcodes,
reset and version values) must have the same value. The LBIST register map of
the header is compared with rtl/sc_lbist_pkg.sv (word addresses, descriptor
layout, field positions, codes, reset values) and with the register file and
code tables of doc/interface.rst (word addresses and field positions by name,
code values). A constant that one side lists and the other lacks is reported
too. Exits 1 on any difference.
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
# position, register and field in the specification (None where the
# specification names no field)
LB_FIELDS = [
    ("SC_LB_CTRL_START", "LB_CTRL_START", "CTRL", "START"),
    ("SC_LB_CTRL_STOP", "LB_CTRL_STOP", "CTRL", "STOP"),
    ("SC_LB_CTRL_IRQ_EN", "LB_CTRL_IRQ_EN", "CTRL", "IRQ_EN"),
    ("SC_LB_CTRL_DIAG_EN", "LB_CTRL_DIAG_EN", "CTRL", "DIAG_EN"),
    ("SC_LB_CTRL_CLEAR", "LB_CTRL_CLEAR", "CTRL", "CLEAR"),
    ("SC_LB_STATUS_BUSY", "LB_STATUS_BUSY", "STATUS", "BUSY"),
    ("SC_LB_STATUS_DONE", "LB_STATUS_DONE", "STATUS", "DONE"),
    ("SC_LB_STATUS_FAIL", "LB_STATUS_FAIL", "STATUS", "FAIL"),
    ("SC_LB_STATUS_ABORTED", "LB_STATUS_ABORTED", "STATUS", "ABORTED"),
    ("SC_LB_STATUS_ALARM", "LB_STATUS_ALARM", "STATUS", "ALARM"),
    ("SC_LB_STATUS_RERUN", "LB_STATUS_RERUN", "STATUS", "RERUN"),
    ("SC_LB_STATUS_SESSION", "LB_STATUS_SESSION", "STATUS", "SESSION"),
    ("SC_LB_STATUS_STATE", "LB_STATUS_STATE", "STATUS", "STATE"),
    ("SC_LB_IRQ_DONE", "LB_IRQ_DONE", "IRQ", "DONE"),
    ("SC_LB_TIMING_FALL", "LB_TIMING_FALL", "TIMING", "FALL_SETTLE"),
    ("SC_LB_TIMING_RISE", "LB_TIMING_RISE", "TIMING", "RISE_SETTLE"),
    ("SC_LB_TIMING_RESET", "LB_TIMING_RESET_CYCLES", "TIMING", "RESET_CYCLES"),
    ("SC_LB_TAG_SESSION", "LB_TAG_SESSION", "TABLE_TAG", "SESSION"),
    ("SC_LB_TAG_VALID", "LB_TAG_VALID", "TABLE_TAG", "VALID"),
    ("SC_LB_PROGRESS_PATTERNS", "LB_PROGRESS_PATTERNS", "PROGRESS", "PATTERNS"),
    ("SC_LB_PROGRESS_WINDOW", "LB_PROGRESS_WINDOW", "PROGRESS", "WINDOW"),
    ("SC_LB_MODE_LEN", "LB_MODE_LEN", "MODE", "L"),
    ("SC_LB_MODE_DOUBLE", "LB_MODE_DOUBLE", "MODE", "DOUBLE"),
    ("SC_LB_MODE_ENABLE", "LB_MODE_ENABLE", "MODE", "ENABLE"),
    ("SC_LB_RESULT_RESULT", "LB_RESULT_RESULT", "RESULT", "RESULT"),
    ("SC_LB_RESULT_CAUSE", "LB_RESULT_CAUSE", "RESULT", "CAUSE"),
    ("SC_LB_RESULT_DIAG", "LB_RESULT_DIAG", "RESULT", "DIAG"),
    ("SC_LB_RESULT_WINDOW", "LB_RESULT_WINDOW", "RESULT", "WINDOW"),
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
    for match in re.finditer(r"(\w+)\s*=\s*(\d+'[hdb][0-9a-fA-F_]+)\s*[,}]", text):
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
    for match in re.finditer(r"#define\s+(\w+)\s+\(\s*1u\s*<<\s*(\d+)\s*\)", text):
        values[match.group(1)] = 1 << int(match.group(2))
    return values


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


def check_lbist(hdr, shared, lbist_text, spec_text):
    """LBIST register map against sc_lbist_pkg.sv and the specification."""
    errors = 0
    pkg = dict(shared)
    pkg.update(package_constants(lbist_text))
    for match in re.finditer(r"localparam\s+logic\s*\[(\w+)-1:0\]\s*(\w+)\s*=\s*'1;", lbist_text):
        if match.group(1) in pkg:
            pkg[match.group(2)] = (1 << pkg[match.group(1)]) - 1
    words, descriptor, base, fields = spec_register_map(spec_text)
    codes = spec_codes(spec_text)

    def compare(label, name, value, sources):
        nonlocal errors
        if value is None:
            print(f"  missing {name} in the header")
            errors += 1
            return
        for source, expected in sources:
            if expected is None:
                print(f"  missing {name} in the {source}")
                errors += 1
            elif expected != value:
                print(f"  differ  {name} = {value:#x}, {source} {expected:#x}")
                errors += 1
        if all(expected == value for _, expected in sources):
            print(f"  ok      {name} = {value:#x} ({label})")

    print("check_regs: LBIST word addresses and byte offsets")
    for hname, pname, sname in LB_WORDS:
        compare("package, specification", hname, hdr.get(hname),
                [("package", pkg.get(pname)), ("specification", words.get(sname))])
        offset = hdr.get(hname + "_OFFSET")
        word = hdr.get(hname)
        compare("4 x word", hname + "_OFFSET", offset,
                [("word address x 4", None if word is None else 4 * word)])

    print("check_regs: LBIST session descriptors")
    compare("package, specification", "SC_LB_SESSION_BASE", hdr.get("SC_LB_SESSION_BASE"),
            [("package", pkg.get("LB_SESSION_BASE")), ("specification", base)])
    for hname, pname, sname in LB_DESCRIPTOR:
        compare("package, specification", hname, hdr.get(hname),
                [("package", pkg.get(pname)), ("specification", descriptor.get(sname))])
    for hname, pname in LB_PAIRS.items():
        compare("package", hname, hdr.get(hname), [("package", pkg.get(pname))])
    timing = None
    if all(name in pkg for name in ("LB_SETTLE_RESET", "RESET_CYCLES_RESET", "LB_TIMING_FALL",
                                    "LB_TIMING_RISE", "LB_TIMING_RESET_CYCLES")):
        timing = (pkg["LB_SETTLE_RESET"] << pkg["LB_TIMING_FALL"]
                  | pkg["LB_SETTLE_RESET"] << pkg["LB_TIMING_RISE"]
                  | pkg["RESET_CYCLES_RESET"] << pkg["LB_TIMING_RESET_CYCLES"])
    compare("package", "SC_LB_TIMING_RESET_VALUE", hdr.get("SC_LB_TIMING_RESET_VALUE"),
            [("package reset fields", timing)])

    print("check_regs: LBIST register fields")
    for hname, pname, register, field in LB_FIELDS:
        spec_field = fields.get(register, {}).get(field)
        if hname in hdr:
            value = hdr[hname]
            position = value.bit_length() - 1 if value and value & (value - 1) == 0 else None
            sources = [("package", pkg.get(pname))]
            if spec_field is None or spec_field[1] != 1:
                print(f"  differ  {hname} is one bit, the specification gives {spec_field}")
                errors += 1
                continue
            sources.append(("specification", spec_field[0]))
            compare("bit position", hname, position, sources)
        else:
            shift = hdr.get(hname + "_SHIFT")
            mask = hdr.get(hname + "_MASK")
            if spec_field is None:
                print(f"  missing {register}.{field} in the specification")
                errors += 1
                continue
            compare("shift", hname + "_SHIFT", shift,
                    [("package", pkg.get(pname)), ("specification", spec_field[0])])
            compare("mask", hname + "_MASK", mask, [("specification", (1 << spec_field[1]) - 1)])

    print("check_regs: LBIST codes")
    for hprefix, pprefix, row in LB_CODES:
        names = [name for name in hdr if name.startswith(hprefix)]
        if not names:
            print(f"  missing {hprefix}* in the header")
            errors += 1
        for hname in names:
            code = hname[len(hprefix):]
            sources = [("package", pkg.get(pprefix + code))]
            if row is not None:
                sources.append(("specification", codes.get(row, {}).get(code)))
            compare("code", hname, hdr[hname], sources)
        listed = {name[len(pprefix):] for name in pkg if name.startswith(pprefix)}
        for code in sorted(listed - {name[len(hprefix):] for name in names}):
            print(f"  missing {hprefix}{code} in the header")
            errors += 1
    return errors


def main():
    package = Path("rtl/sc_pkg.sv").read_text()
    lbist_package = Path("rtl/sc_lbist_pkg.sv").read_text()
    spec = Path("doc/interface.rst").read_text()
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

    errors += check_lbist(hdr, pkg, lbist_package, spec)

    if errors:
        print(f"check_regs: {errors} differences")
        return 1
    print("check_regs: header matches the packages and the specification")
    return 0


if __name__ == "__main__":
    sys.exit(main())
