#!/usr/bin/env python3
# Mutant table draw and run

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
FILE_LIST = "rtl/sc_top.f"
COLUMNS = ["id", "unit", "class", "operator", "file", "line", "old", "new", "test"]

# Units of the requirements, then the shared building blocks
UNITS = [
    "tap",
    "cwdec",
    "lpct",
    "ring",
    "xmask",
    "cmp",
    "misr",
    "occ",
    "lbist",
    "lbist_seq",
    "lbist_regs",
    "fdm",
    "fdm_capture",
    "sync",
    "sync_rst",
    "afifo",
    "xhs",
    "xside",
    "crc16",
    "clkgate",
    "ram_1p",
    "ijtag",
    "ijtag_sib",
    "mbist",
    "mbist_collar",
    "mbist_seq",
    "mbist_cmp",
    "mbist_bira",
    "mbist_bira_sub",
    "mbist_fuse",
    "mbist_regs",
    "mbist_tdr",
    "mbist_ctl",
    "mbist_core",
]
# Units whose own tests sit in a testbench of another name
UNIT_TESTS = {
    "sync_rst": "unit-sync",
    "clkgate": "unit-sync",
    "ijtag_sib": "unit-ijtag",
    "mbist_bira_sub": "unit-mbist_bira",
}
SKIPPED_FILES = {"rtl/sc_pkg.sv", "rtl/sc_tables_pkg.sv", "rtl/sc_top.sv"}

# Name parts that mark a signal as control logic or as datapath
CONTROL_PARTS = set(
    "state count cnt valid rvalid wvalid ready wready rready req ack done busy pulse start stop settle "
    "settled en enable owner owned last error fail ptr toggle hunt skip resume abort retry capture clear "
    "flush wait idle drop dropped take push pop full empty live realign issue pending commit overrun "
    "refused refuse leaving decided release quiesce hold open write".split()
)
DATA_PARTS = set(
    "data rdata wdata crc signature slice mask parity seed ring nib nibble bits window poly expected "
    "dict literal compact si so payload word value diag entry mode check feedback segment seg len keep "
    "code".split()
)


def name_class(text):
    names = re.findall(r"[A-Za-z_]\w*", text)
    parts = {part for name in names for part in name.lower().split("_")}
    if parts & CONTROL_PARTS:
        return "control"
    if parts & DATA_PARTS:
        return "datapath"
    return None


def line_class(code):
    """Classify by the assigned signal, else by the condition or expression."""
    body = re.sub(r"^(?:(?:end\s+)?else\s+)?(?:if\s*\(.*?\)\s*)?(?:assign\s+)?", "", code)
    target = re.match(r"^([\w.\[\]:+*\s-]+?)\s*(?:<=|=)(?!=)", body)
    if target:
        kind = name_class(target.group(1)) or name_class(body[target.end() :])
    else:
        kind = name_class(code)
    return kind or "control"


HEADER = """\
# Mutant table of Sciacca-LBIST.
# Every row is a deliberate test bug: a one-line fault in the RTL that its catching
# test must detect. It is applied to a copy of rtl/ only, never switched in the product.
# The lines were drawn once with shuf, before any mutant was run, using the seed file
# dv/mutants/draw_seed_first.txt (SHA-256 digests of "sciacca-lbist mutant draw one,
# block N" for N = 0 to 1023). Reset branches, declarations and assertions are not drawn.
# A row leaves the table only if it does not build or its line is gone, and later
# draws only add rows.
# Columns: id, unit, class (control or datapath), operator, file, line, old text,
# new text, catching test (a make target).
"""


# Fault operators, tried in this order on each drawn line
def balanced(text):
    depth = 0
    for char in text:
        depth += {"(": 1, ")": -1}.get(char, 0)
        if depth < 0:
            return False
    return depth == 0


def outside_brackets(text):
    """Yield the index ranges of text outside [] and outside string literals."""
    depth = 0
    start = 0
    for index, char in enumerate(text):
        if char == "[":
            if depth == 0:
                yield start, index
            depth += 1
        elif char == "]":
            depth -= 1
            if depth == 0:
                start = index + 1
    if depth == 0:
        yield start, len(text)


def replace_first_outside(text, pattern, replacement):
    regex = re.compile(pattern)
    for begin, end in outside_brackets(text):
        match = regex.search(text, begin, end)
        if match:
            return text[: match.start()] + match.expand(replacement) + text[match.end() :]
    return None


def op_equality(code):
    return replace_first_outside(code, r"(?<![=!<>])==(?!=)", "!=") or replace_first_outside(
        code, r"!=(?!=)", "=="
    )


def op_logical(code):
    return replace_first_outside(code, r"&&", "||") or replace_first_outside(code, r"\|\|", "&&")


def op_bitwise(code):
    return replace_first_outside(code, r"(?<![&|(^~])&(?![&=])", "|") or replace_first_outside(
        code, r"(?<![|&(^~])\|(?![|=])", "&"
    )


def op_xor(code):
    return replace_first_outside(code, r"(?<![~(])\^(?![~=])", "|")


def op_arithmetic(code):
    return replace_first_outside(code, r"(?<=\w|\)) \+ (?=\w|\()", " - ") or replace_first_outside(
        code, r"(?<=\w|\)) - (?=\w|\()", " + "
    )


def nonblocking_split(code):
    """Return the index after the nonblocking '<=' of a statement, or 0."""
    prefix = re.match(r"^(?:(?:end\s+)?else\s+)?(?:if\s*(\(.*?\))\s*)?", code)
    start = 0
    if prefix and prefix.group(1) is not None:
        # Find the end of the if condition by balancing parentheses
        depth = 0
        for index in range(code.index("("), len(code)):
            depth += {"(": 1, ")": -1}.get(code[index], 0)
            if depth == 0:
                start = index + 1
                break
    elif prefix:
        start = prefix.end()
    index = code.find(" <= ", start)
    if index > 0 and not re.search(r"[(=?!<>]", code[start:index]) and balanced(code[start:index]):
        return index + 4
    return 0


def op_relational(code):
    start = nonblocking_split(code)
    for pattern, replacement in ((r" < ", " <= "), (r" <= ", " < "), (r" > ", " >= "), (r" >= ", " > ")):
        result = replace_first_outside(code[start:], pattern, replacement)
        if result:
            return code[:start] + result
    return None


def op_invert_condition(code):
    match = re.match(r"^((?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*begin)?$", code)
    if not match or not balanced(match.group(2)):
        return None
    condition = match.group(2)
    if re.fullmatch(r"!\s*\w+", condition):
        inverted = condition.lstrip("!").strip()
    else:
        inverted = f"!({condition})"
    return f"{match.group(1)}({inverted}){match.group(3) or ''}"


def op_constant(code):
    swapped = replace_first_outside(code, r"1'b0", "1'b1")
    if swapped:
        return swapped
    swapped = replace_first_outside(code, r"1'b1", "1'b0")
    if swapped:
        return swapped
    for begin, end in outside_brackets(code):
        match = re.compile(r"(?<![\w'.$])(\d+)'d(\d+)\b|(?<![\w'.$])(\d+)\b(?!')").search(code, begin, end)
        if match:
            if match.group(1):
                value = int(match.group(2)) + 1
                new = f"{match.group(1)}'d{value}"
            else:
                new = str(int(match.group(3)) + 1)
            return code[: match.start()] + new + code[match.end() :]
    return None


def op_drop_term(code):
    match = re.match(
        r"^(?P<head>(?:assign\s+)?[\w.\[\]:]+\s*(?:<=|=)\s*)(?P<body>.+?)\s+(?:\|\||\||\^|&&|&)\s+"
        r"(?P<last>[\w.']+(?:\[[^\]]*\])*|\([^()]*\))\s*;$",
        code,
    )
    if match and balanced(match.group("body")):
        return f"{match.group('head')}{match.group('body')};"
    return None


def op_negation(code):
    return replace_first_outside(code, r"(?<![!=<>])!(?!=)(?=[\w(])", "") or replace_first_outside(
        code, r"(?<![\w)\]])~(?=[\w(])", ""
    )


OPERATORS = [
    ("equality", op_equality),
    ("logical", op_logical),
    ("invert-condition", op_invert_condition),
    ("relational", op_relational),
    ("bitwise", op_bitwise),
    ("xor", op_xor),
    ("arithmetic", op_arithmetic),
    ("drop-term", op_drop_term),
    ("negation", op_negation),
    ("constant", op_constant),
]
OPERATOR_BY_NAME = dict(OPERATORS)


def unit_of(path):
    stem = Path(path).stem
    best = None
    for unit in UNITS:
        if stem == f"sc_{unit}" or stem.startswith(f"sc_{unit}_"):
            if best is None or len(unit) > len(best):
                best = unit
    return best or stem.removeprefix("sc_")


def rtl_files(file_list=FILE_LIST):
    files = []
    for line in (ROOT / file_list).read_text(encoding="utf-8").splitlines():
        name = line.strip()
        if name and not name.startswith(("//", "#", "-", "+")) and name not in SKIPPED_FILES:
            files.append(name)
    return files


def split_comment(text):
    index = text.find("//")
    return (text, "") if index < 0 else (text[:index], text[index:])


def candidate_lines(path):
    """Yield (line number, stripped code) of logic lines that an operator can change."""
    skip_depth = 0
    in_statement = False
    in_block = False
    in_enum = False
    reset_depth = 0
    in_block_comment = False
    in_ports = False
    for number, raw in enumerate((ROOT / path).read_text(encoding="utf-8").splitlines(), 1):
        code, _ = split_comment(raw)
        stripped = code.strip()

        # Skip comments, verification-only regions and port lists
        if in_block_comment:
            in_block_comment = "*/" not in stripped
            continue
        if stripped.startswith("/*"):
            in_block_comment = "*/" not in stripped
            continue
        if skip_depth or re.match(r"^`ifn?def\s+(SYNTHESIS|VERILATOR|FORMAL|ASSERT)", stripped):
            if stripped.startswith("`if"):
                skip_depth += 1
            elif stripped.startswith("`endif"):
                skip_depth -= 1
            continue
        if re.match(r"^module\b", stripped):
            in_ports = True
        if in_ports:
            in_ports = not stripped.endswith(");")
            continue

        # Skip enum bodies, reset branches and generate conditions
        if in_enum:
            in_enum = "}" not in stripped
            continue
        if re.match(r"^(typedef\s+)?enum\b", stripped) or re.match(r"^(localparam|parameter)\b.*[({]$", stripped):
            in_enum = "}" not in stripped and ")" not in stripped
            continue
        if reset_depth:
            for token in re.findall(r"\bbegin\b|\bend\b", stripped):
                reset_depth += 1 if token == "begin" else -1
                if reset_depth == 0:
                    break
            continue
        if re.match(r"^(end\s+)?(else\s+)?if\s*\(\s*!\s*\w*rst\w*\b", stripped):
            reset_depth = 1 if stripped.endswith("begin") else 0
            continue
        if re.search(r"\bbegin\s*:", stripped):
            continue

        # Skip properties, sequences and assertions
        if in_block:
            in_block = not re.match(r"^end(property|sequence)\b", stripped)
            continue
        if re.match(r"^(property|sequence)\b", stripped):
            in_block = True
            continue
        if in_statement:
            in_statement = not stripped.endswith(";")
            continue
        if re.search(r"\b(assert|assume|cover|restrict)\b|\$fatal|\$error|\$display|\bdisable\s+iff\b", stripped):
            in_statement = not stripped.endswith(";")
            continue

        # Skip declarations, block keywords and instance headers
        if not stripped or re.match(
            r"^(localparam|parameter|logic|wire|reg|bit|int|integer|typedef|import|input|output|genvar|"
            r"function|endfunction|task|endtask|endcase|endmodule|endgenerate|generate|begin|"
            r"always_ff|always_comb|always_latch|always|initial|for|foreach)\b",
            stripped,
        ):
            continue
        if re.match(r"^end\b", stripped) and not re.match(r"^end\s+else\s+if\b", stripped):
            continue
        if re.match(r"^[\w:]+(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*\s*(;|,|=)", stripped) and not re.match(
            r"^(assign|if|else|case|unique|priority)\b", stripped
        ):
            continue
        if re.match(r"^(?!else\b|unique\b|priority\b|if\b|case\b)\w+\s*(#\s*\(|\w+\s*\()\s*$", stripped):
            continue
        if stripped.startswith(".") or stripped.startswith(")"):
            continue
        if applicable_operators(stripped):
            yield number, stripped


def applicable_operators(code):
    result = []
    for name, function in OPERATORS:
        new = function(code)
        if new is not None and new != code:
            result.append((name, new))
    return result


def shuffled(items, seed_file):
    text = "\n".join(items) + "\n"
    result = subprocess.run(
        ["shuf", f"--random-source={seed_file}"], input=text, capture_output=True, text=True, check=True
    )
    return result.stdout.split()


def shares(sizes, total, floor=0):
    """Give every unit floor rows, then split the rest in proportion to size, largest remainder first."""
    grand = sum(sizes.values())
    rest = total - floor * len(sizes)
    exact = {unit: floor + rest * size / grand for unit, size in sizes.items()}
    result = {unit: int(value) for unit, value in exact.items()}
    for unit in sorted(exact, key=lambda name: (result[name] - exact[name], name))[: total - sum(result.values())]:
        result[unit] += 1
    return result


def catching_test(unit, path, top_test):
    """Prefer the file's or the unit's own testbench, then those that compile the file, then the top level."""
    if unit in UNIT_TESTS:
        return UNIT_TESTS[unit]
    for name in (Path(path).stem.removeprefix("sc_"), unit):
        files = ROOT / "dv" / "unit" / name / "files.f"
        if files.is_file() and (name == unit or path in files.read_text(encoding="utf-8").split()):
            return f"unit-{name}"
    tests = [
        f"unit-{files.parent.name}"
        for files in sorted((ROOT / "dv" / "unit").glob("*/files.f"))
        if path in files.read_text(encoding="utf-8").split()
    ]
    return " ".join(tests) or top_test


def read_table(path):
    rows = []
    if not path.exists():
        return rows
    for line in path.read_text(encoding="utf-8").splitlines():
        if not line or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields == COLUMNS:
            continue
        if len(fields) != len(COLUMNS):
            sys.exit(f"mutants: unparsed table line: {line}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def table_header(path):
    """Return the comment lines above the column line, or HEADER for a new table."""
    if not path.exists():
        return HEADER
    lines = []
    for line in path.read_text(encoding="utf-8").splitlines():
        if not line.startswith("#"):
            break
        lines.append(line + "\n")
    return "".join(lines) or HEADER


def write_table(path, rows):
    header = table_header(path)
    with open(path, "w", encoding="utf-8") as handle:
        handle.write(header)
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def apply_row(rtl_copy, row):
    """Apply one row to a copy of the repository; return an error text or None."""
    target = rtl_copy / row["file"]
    lines = target.read_text(encoding="utf-8").split("\n")
    number = int(row["line"])
    if number > len(lines):
        return "line is gone"
    code, comment = split_comment(lines[number - 1])
    if code.strip() != row["old"]:
        return "line is gone"
    indent = code[: len(code) - len(code.lstrip())]
    lines[number - 1] = indent + row["new"] + (" " + comment if comment else "")
    target.write_text("\n".join(lines), encoding="utf-8")
    return None


def builds(row, file_list=FILE_LIST, top="sc_top", deps=()):
    """Elaborate the whole design, or the top of file_list, with the row applied."""
    with tempfile.TemporaryDirectory(prefix="mutant_", dir=os.environ.get("TMPDIR", "/tmp")) as work:
        shutil.copytree(ROOT / "rtl", Path(work) / "rtl")
        if apply_row(Path(work), row):
            return False
        result = subprocess.run(
            ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Irtl", "--top-module", top, *deps, "-f", file_list],
            cwd=work,
            capture_output=True,
            text=True,
        )
        return result.returncode == 0


def added_lines(path, since):
    """Return the numbers of the lines that git blame puts in a commit after since."""
    result = subprocess.run(
        ["git", "blame", "--porcelain", f"{since}..HEAD", "--", path],
        cwd=ROOT,
        capture_output=True,
        text=True,
        check=True,
    )
    numbers = set()
    boundary = set()
    commit = None
    for line in result.stdout.splitlines():
        header = re.match(r"^([0-9a-f]{40}) \d+ (\d+)", line)
        if header:
            commit = header.group(1)
            number = int(header.group(2))
            numbers.add((commit, number))
        elif line == "boundary" and commit:
            boundary.add(commit)
    return {number for commit, number in numbers if commit not in boundary}


def draw_files(args):
    """Return the files of the draw, each with its drawn line numbers (None for all)."""
    if not args.files:
        return {path: None for path in rtl_files()}
    since_files = set(args.since_files or [])
    if since_files and not args.since:
        sys.exit("mutants: --since-files needs --since")
    files = {}
    for path in args.files:
        if path not in rtl_files(args.file_list):
            sys.exit(f"mutants: {path} is not in {args.file_list} or is never drawn")
        files[path] = added_lines(path, args.since) if path in since_files else None
    for path in since_files - set(files):
        sys.exit(f"mutants: {path} is in --since-files but not in --files")
    return files


def draw(args):
    table = Path(args.table)
    rows = read_table(table)
    drawn_units = {row["unit"] for row in rows}

    # Count the drawn lines and set the number of rows
    files = draw_files(args)
    if args.lines_per_row:
        total = 0
        for path, numbers in files.items():
            count = len((ROOT / path).read_text(encoding="utf-8").splitlines()) if numbers is None else len(numbers)
            print(f"draw: {path} {count} lines" + ("" if numbers is None else f" added since {args.since}"))
            total += count
        args.count = -(-total // args.lines_per_row)
        print(f"draw: {total} lines, one row per {args.lines_per_row}, {args.count} rows")

    # Collect candidate lines per unit and class
    candidates = {}
    sizes = {}
    for path, numbers in files.items():
        unit = unit_of(path)
        if args.units and unit not in args.units:
            continue
        # A first draw takes units without rows, a draw over named files takes them all
        if not args.files and unit in drawn_units:
            continue
        for number, code in candidate_lines(path):
            if numbers is not None and number not in numbers:
                continue
            kind = line_class(code)
            candidates[f"{path}:{number}"] = (unit, kind, path, number, code)
            sizes[unit] = sizes.get(unit, 0) + 1
    if not candidates:
        sys.exit("mutants: no unit left to draw")
    # A draw over named files gives each of their units at least one row
    quota = shares(sizes, args.count, 1 if args.files else 0)
    print(f"draw: {len(candidates)} candidate lines in {len(sizes)} units")
    for unit in sorted(quota):
        print(f"draw: {unit:10} {sizes[unit]:5} lines, {quota[unit]} mutants")

    # Split each share into control and datapath so that half of all rows are control
    want = {}
    control_total = 0
    for unit in sorted(quota, key=lambda name: (-quota[name], name)):
        control = quota[unit] // 2
        if quota[unit] % 2 and control_total + control < args.count // 2:
            control += 1
        want[unit] = {"control": control, "datapath": quota[unit] - control}
        control_total += control

    # Move slots that a unit cannot fill to units that have lines of that class
    available = {unit: {"control": 0, "datapath": 0} for unit in quota}
    for unit, kind, *_ in candidates.values():
        available[unit][kind] += 1
    for kind, other in (("datapath", "control"), ("control", "datapath")):
        deficit = 0
        for unit in want:
            short = max(0, want[unit][kind] - available[unit][kind])
            want[unit][kind] -= short
            want[unit][other] += short
            deficit += short
        for unit in sorted(want, key=lambda name: (want[name][kind] - available[name][kind], name)):
            while deficit and want[unit][other] and want[unit][kind] < available[unit][kind]:
                want[unit][kind] += 1
                want[unit][other] -= 1
                deficit -= 1

    # Stop when this draw has been made, which leaves rows on its lines
    if args.files:
        for row in rows:
            if f"{row['file']}:{row['line']}" in candidates:
                sys.exit(f"mutants: {row['id']} already lies on a line of this draw")

    # Walk the shuffled lines and take each unit's share
    order = shuffled(sorted(candidates), args.seed)
    next_id = max((int(row["id"].lstrip("M")) for row in rows), default=0) + 1
    taken = {unit: {"control": 0, "datapath": 0} for unit in want}
    new_rows = []
    for pass_kind in ("exact", "fill"):
        for key in order:
            unit, kind, path, number, code = candidates[key]
            if any(row["file"] == path and int(row["line"]) == number for row in rows + new_rows):
                continue
            if pass_kind == "exact":
                if taken[unit][kind] >= want[unit][kind]:
                    continue
            elif sum(taken[unit].values()) >= quota[unit]:
                continue
            options = applicable_operators(code)
            operator, new = options[(next_id - 1) % len(options)]
            row = {
                "id": f"M{next_id:02d}",
                "unit": unit,
                "class": kind,
                "operator": operator,
                "file": path,
                "line": number,
                "old": code,
                "new": new,
                "test": args.test or catching_test(unit, path, args.top_test),
            }
            if not builds(row, args.file_list, args.top_module, args.deps or ()):
                print(f"draw: {path}:{number} '{new}' does not build, line skipped")
                continue
            print(f"draw: {row['id']} {unit} {kind} {operator} {path}:{number}")
            new_rows.append(row)
            taken[unit][kind] += 1
            next_id += 1
    write_table(table, rows + new_rows)
    controls = sum(1 for row in new_rows if row["class"] == "control")
    print(f"draw: {len(new_rows)} rows added ({controls} control), table {table}")


def prepare_work(work):
    """Link the repository into a work folder, with rtl/ as a fresh copy."""
    work.mkdir(parents=True, exist_ok=True)
    for entry in ROOT.iterdir():
        if entry.name in ("rtl", "build", ".git", ".ci") or (work / entry.name).exists():
            continue
        (work / entry.name).symlink_to(entry)
    if (work / "rtl").exists():
        shutil.rmtree(work / "rtl")
    shutil.copytree(ROOT / "rtl", work / "rtl", copy_function=shutil.copyfile)


def row_environment(optimize):
    """Return the environment of a row's make: the parent's job slots, none of its variables."""
    # Keep -j and the jobserver so that the tests of a row share the parent's slots.
    # Everything else is dropped: the parent's BUILD must not reach the copy, and
    # without -k the row stops at its first failing test.
    flags = []
    for word in os.environ.get("MAKEFLAGS", "").split():
        if word == "--":
            break
        if word.startswith(("-j", "--jobserver-auth=")):
            flags.append(word)
    environment = {key: value for key, value in os.environ.items() if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    # Compile the testbench C++ without optimization, which saves a third of the build
    # time, unless the test's simulation outweighs its build
    if not optimize:
        flags += ["--", "OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O0"]
    environment["MAKEFLAGS"] = " ".join(flags)
    return environment


def run_row(row, args, log_path):
    """Run one mutant against its catching test in its own copy; return (result, seconds)."""
    work = Path(args.work) / "rows" / row["id"]
    prepare_work(work)
    error = apply_row(work, row)
    if error:
        return error, 0.0

    # Run the catching test in the copy's own build folder; a time-out or a build error is no kill
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        process = subprocess.Popen(
            ["make", "--no-print-directory", "--output-sync=target", "BUILD=build", *row["test"].split()],
            cwd=work,
            env=row_environment(args.optimize),
            stdout=log,
            stderr=subprocess.STDOUT,
            start_new_session=True,
        )
        try:
            status = process.wait(timeout=args.timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            status = None
    seconds = time.monotonic() - start
    output = log_path.read_text(encoding="utf-8", errors="replace")
    # Verilator ends a failed build with this line, the C++ compiler with file:line: error
    built = not re.search(r"^%Error: Exiting due to|^\S+\.(cpp|h):\d+:\d+: error:", output, re.MULTILINE)
    # The LBIST and memory BIST tests run under timeout(1), which exits with 124
    if status is None or re.search(r"^[lm]bist: \S+ FAILED \(exit 124\)$", output, re.MULTILINE):
        outcome = "timeout"
    elif not built:
        outcome = "build error"
    elif status == 0 and "TEST PASSED" in output:
        outcome = "survived"
    elif status == 0:
        outcome = "no verdict"
    else:
        outcome = "killed"
    return outcome, seconds


def enabled_rows(args):
    rows = [row for row in read_table(Path(args.table)) if row["unit"] in args.units]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        sys.exit("mutants: no rows for the enabled units")
    return rows


def run_one(args):
    """Run one row and write its result; the summary decides whether the result fails."""
    rows = [row for row in read_table(Path(args.table)) if row["id"] == args.id]
    if not rows:
        sys.exit(f"mutants: no row {args.id} in {args.table}")
    mutant = rows[0]
    log_dir = Path(args.work) / "logs"
    result_dir = Path(args.work) / "results"
    log_dir.mkdir(parents=True, exist_ok=True)
    result_dir.mkdir(parents=True, exist_ok=True)
    result_path = result_dir / f"{mutant['id']}.tsv"
    result_path.unlink(missing_ok=True)

    print(
        f"mutant {mutant['id']} {mutant['unit']} {mutant['file']}:{mutant['line']} ({mutant['operator']}) vs {mutant['test']}",
        flush=True,
    )
    outcome, seconds = run_row(mutant, args, log_dir / f"{mutant['id']}.log")
    print(f"mutant {mutant['id']}: {outcome} after {seconds:.0f} s", flush=True)
    result_path.write_text(f"{mutant['id']}\t{outcome}\t{seconds:.0f}\n", encoding="utf-8")
    return 0


def summary(args):
    """Collect the results of the rows and fail on anything but a kill, a waiver or a known survivor."""
    results = []
    for mutant in enabled_rows(args):
        path = Path(args.work) / "results" / f"{mutant['id']}.tsv"
        fields = path.read_text(encoding="utf-8").strip().split("\t") if path.exists() else []
        if len(fields) == 3 and fields[0] == mutant["id"]:
            results.append((mutant, fields[1], int(fields[2])))
        else:
            results.append((mutant, "no result", 0))

    # Summarize and fail on anything but a kill
    with open(Path(args.work) / "results.tsv", "w", encoding="utf-8") as handle:
        handle.write("id\tunit\tfile\tline\ttest\tresult\tseconds\n")
        for mutant, outcome, seconds in results:
            handle.write(
                f"{mutant['id']}\t{mutant['unit']}\t{mutant['file']}\t{mutant['line']}\t{mutant['test']}\t{outcome}\t{seconds}\n"
            )
    for mutant, outcome, seconds in results:
        print(f"mutant {mutant['id']}: {outcome} after {seconds} s")
    killed = [mutant for mutant, outcome, _ in results if outcome == "killed"]
    print(f"mutants: {len(killed)} of {len(results)} killed, {sum(seconds for *_, seconds in results)} s of row runs")
    waivers = read_waivers(Path(args.table).with_name("waivers.tsv"))
    known = read_known_survivors(Path(args.table).with_name("known_survivors.tsv"))
    failures = 0
    for mutant, outcome, _ in results:
        # Fail on a killed known survivor, so that its entry is removed
        if outcome == "killed" and mutant["id"] in known:
            failures += 1
            print(f"mutants: {mutant['id']} is killed now, remove it from known_survivors.tsv")
            continue
        if outcome == "killed":
            continue
        if outcome == "survived" and mutant["id"] in waivers:
            print(f"mutants: {mutant['id']} survived, waived: {waivers[mutant['id']]}")
            continue
        if outcome == "survived" and mutant["id"] in known:
            print(f"mutants: {mutant['id']} survived, a known issue: {known[mutant['id']]}")
            continue
        failures += 1
        print(
            f"mutants: {mutant['id']} {outcome}: {mutant['file']}:{mutant['line']} '{mutant['old']}' -> '{mutant['new']}' ({mutant['test']})"
        )
    return 1 if failures else 0


def apply(args):
    """Write a gold copy of rtl/ and a gate copy with one row applied, and print the row's module."""
    rows = [row for row in read_table(Path(args.table)) if row["id"] == args.id]
    if not rows:
        sys.exit(f"mutants: no row {args.id} in {args.table}")
    work = Path(args.work)
    if work.exists():
        shutil.rmtree(work)
    for side in ("gold", "gate"):
        shutil.copytree(ROOT / "rtl", work / side / "rtl", copy_function=shutil.copyfile)
    error = apply_row(work / "gate", rows[0])
    if error:
        sys.exit(f"mutants: {args.id}: {error}")
    print(Path(rows[0]["file"]).stem)
    return 0


def read_waivers(path):
    """Read at most two waived survivors, each with its reason."""
    waivers = {}
    if path.exists():
        for line in path.read_text(encoding="utf-8").splitlines():
            if not line or line.startswith("#"):
                continue
            fields = line.split("\t")
            if len(fields) != 2 or not fields[1].strip():
                sys.exit(f"mutants: waiver needs an id and a reason: {line}")
            waivers[fields[0]] = fields[1].strip()
    if len(waivers) > 2:
        sys.exit("mutants: more than two waived survivors")
    return waivers


def read_known_survivors(path):
    """Read the survivors listed as known issues, each with its reason."""
    known = {}
    if path.exists():
        for line in path.read_text(encoding="utf-8").splitlines():
            if not line or line.startswith("#"):
                continue
            fields = line.split("\t")
            if len(fields) != 2 or not fields[1].strip():
                sys.exit(f"mutants: known survivor needs an id and a reason: {line}")
            known[fields[0]] = fields[1].strip()
    return known


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--table", required=True)
    draw_parser.add_argument("--seed", required=True)
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--top-test", required=True)
    draw_parser.add_argument("--units", nargs="*")
    draw_parser.add_argument("--files", nargs="+", help="draw only from these files")
    draw_parser.add_argument("--since", help="commit of the earlier draw, for --since-files")
    draw_parser.add_argument("--since-files", nargs="+", help="files drawn only on lines added after --since")
    draw_parser.add_argument("--lines-per-row", type=int, help="one row per this many drawn lines, instead of --count")
    draw_parser.add_argument("--test", help="catching test of every row of the draw, instead of the unit's own")
    draw_parser.add_argument("--file-list", default=FILE_LIST, help="file list that holds --files and that a row must elaborate")
    draw_parser.add_argument("--top-module", default="sc_top", help="top module of --file-list")
    draw_parser.add_argument("--deps", nargs="+", help="files that --file-list needs ahead of it")
    row_parser = commands.add_parser("row")
    row_parser.add_argument("--table", required=True)
    row_parser.add_argument("--work", required=True)
    row_parser.add_argument("--id", required=True)
    row_parser.add_argument("--timeout", type=int, default=900)
    row_parser.add_argument("--optimize", action="store_true", help="keep the optimized C++ of the plain build")
    summary_parser = commands.add_parser("summary")
    summary_parser.add_argument("--table", required=True)
    summary_parser.add_argument("--work", required=True)
    summary_parser.add_argument("--units", nargs="+", required=True)
    summary_parser.add_argument("--ids", nargs="+", help="summarize only these rows")
    apply_parser = commands.add_parser("apply")
    apply_parser.add_argument("--table", required=True)
    apply_parser.add_argument("--id", required=True)
    apply_parser.add_argument("--work", required=True)
    args = parser.parse_args()
    if args.command == "apply":
        return apply(args)
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "row":
        return run_one(args)
    return summary(args)


if __name__ == "__main__":
    sys.exit(main())
