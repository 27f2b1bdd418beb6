#!/usr/bin/env python3
# Code coverage report

import argparse
import os
import re
import sys
from collections import defaultdict

KINDS = ("assertions", "elaboration", "unreachable", "pending")
# Arms of if, else-if chains and case statements on the line page
ARMS = ("if", "else", "elsif", "case")


def parse_lines(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        else:
            lines.add(int(part))
    return lines


def normal(path):
    path = os.path.normpath(path)
    if os.path.isabs(path):
        path = os.path.relpath(path)
    return path


def read_points(path):
    """Sum the counts of each point over every instance."""
    points = defaultdict(int)
    spans = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as data:
        for row in data:
            match = pattern.match(row.rstrip("\n"))
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            kind = fields.get("page", "").split("/")[0]
            if kind == "v_user":
                ident = (normal(fields["f"]), 0, 0, kind, fields.get("o", ""))
            else:
                ident = (normal(fields["f"]), int(fields["l"]), int(fields.get("n", 0)), kind,
                         fields.get("o", ""))
            points[ident] += int(match.group(2))
            lines = parse_lines(fields.get("S", "")) | {int(fields.get("l", 0))}
            spans[ident] = spans.get(ident, set()) | lines
    return points, spans


def read_file_list(path):
    files = []
    with open(path) as listing:
        for row in listing:
            row = row.strip()
            if row and not row.startswith(("+", "-", "//", "#")):
                files.append(normal(row))
    return files


def read_waivers(path):
    waivers = []
    with open(path) as listing:
        for number, row in enumerate(listing, 1):
            text = row.strip()
            if not text or text.startswith("#"):
                continue
            body, _, reason = text.partition("#")
            fields = body.split()
            if len(fields) != 2 or fields[1] not in KINDS or not reason.strip():
                sys.exit(f"{path}:{number}: expected '<file>:<line> <kind> # <reason>' or "
                         f"'<cover point> pending # <reason>', with a kind of {', '.join(KINDS)}")
            waivers.append({"where": fields[0], "kind": fields[1], "reason": reason.strip(),
                            "row": number})
    return waivers


def region(source, line, kind):
    """Lines of the `ifndef SYNTHESIS block or the function that starts on the line."""
    text = source[line - 1].strip()
    if kind == "assertions":
        if not text.startswith("`ifndef SYNTHESIS"):
            return None
        depth = 0
        for last in range(line, len(source) + 1):
            row = source[last - 1].strip()
            if row.startswith(("`ifdef", "`ifndef")):
                depth += 1
            elif row.startswith("`endif"):
                depth -= 1
                if depth == 0:
                    return set(range(line, last + 1))
        return None
    if not re.search(r"\bfunction\b", text):
        return None
    for last in range(line, len(source) + 1):
        if re.search(r"\bendfunction\b", source[last - 1]):
            return set(range(line, last + 1))
    return None


def arm(source, line):
    """Lines of an arm that starts on the line, through its matching end."""
    depth = 0
    for last in range(line, len(source) + 1):
        code_text = source[last - 1].split("//")[0]
        depth += len(re.findall(r"\bbegin\b", code_text))
        depth -= len(re.findall(r"\bend\b", code_text))
        if depth <= 0:
            return set(range(line, last + 1))
    return {line}


def ranges(numbers):
    numbers = sorted(numbers)
    parts = []
    start = previous = None
    for number in numbers:
        if previous is not None and number == previous + 1:
            previous = number
            continue
        if start is not None:
            parts.append(f"{start}" if start == previous else f"{start}-{previous}")
        start = previous = number
    if start is not None:
        parts.append(f"{start}" if start == previous else f"{start}-{previous}")
    return ",".join(parts)


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "    -"


def main():
    parser = argparse.ArgumentParser(description="Code coverage report")
    parser.add_argument("--data", required=True)
    parser.add_argument("--files", required=True, action="append",
                        help="file list; give it once per list")
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--points", required=True)
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--report", required=True)
    parser.add_argument("--uncovered", required=True)
    parser.add_argument("--target-name", default="coverage")
    args = parser.parse_args()

    errors = []
    print(f"coverage: reading {args.data}")
    points, spans = read_points(args.data)
    files = []
    for file_list in args.files:
        files += [name for name in read_file_list(file_list) if name not in files]
    waivers = read_waivers(args.waivers)
    sources = {}
    for name in files:
        with open(name) as handle:
            sources[name] = handle.read().split("\n")

    # Split the points into code and cover points
    code = {ident: count for ident, count in points.items()
            if ident[0] in sources and ident[3] in ("v_line", "v_branch")}
    covers = {ident[4]: count for ident, count in points.items()
              if ident[3] == "v_user" and ident[0] == normal(args.points)}
    print(f"coverage: {len(code)} line and branch points in {len(files)} files, "
          f"{len(covers)} cover points")

    # Apply the exclusions
    excluded = {}
    pending = {}
    for waiver in waivers:
        label = f"{args.waivers}:{waiver['row']}"
        if waiver["kind"] == "pending":
            if waiver["where"] not in covers:
                errors.append(f"{label}: cover point {waiver['where']} is not in the data")
            pending[waiver["where"]] = waiver
            continue
        name, _, line = waiver["where"].rpartition(":")
        name = normal(name)
        if name not in sources or not line.isdigit() or int(line) > len(sources[name]):
            errors.append(f"{label}: {waiver['where']} is not a line of an RTL file")
            continue
        line = int(line)
        if waiver["kind"] == "unreachable":
            lines = arm(sources[name], line)
            for ident in code:
                if ident[0] == name and ident[1] == line:
                    lines |= spans[ident]
        else:
            lines = region(sources[name], line, waiver["kind"])
            if lines is None:
                block = "an `ifndef SYNTHESIS block" if waiver["kind"] == "assertions" else "a function"
                errors.append(f"{label}: {waiver['where']} does not start {block}")
                continue
        matched = [ident for ident in code if ident[0] == name and ident[1] in lines]
        if not matched:
            errors.append(f"{label}: {waiver['where']} {waiver['kind']} matches no coverage point")
            continue
        hit = [ident for ident in matched if code[ident] > 0]
        if waiver["kind"] == "unreachable" and hit:
            errors.append(f"{label}: {waiver['where']} is waived as unreachable but was hit "
                          f"{sum(code[ident] for ident in hit)} times")
        for ident in matched:
            excluded[ident] = waiver
        waiver["points"] = len(matched)

    # Count lines and branches per file
    rows = []
    uncovered = []
    missed = {}
    totals = defaultdict(int)
    for name in files:
        line_hit = {}
        branches = []
        for ident, count in code.items():
            if ident[0] != name or ident in excluded:
                continue
            for line in spans[ident]:
                line_hit[line] = line_hit.get(line, False) or count > 0
            if ident[3] == "v_branch" or ident[4] in ARMS:
                branches.append((ident, count))
        lines_hit = sum(1 for hit in line_hit.values() if hit)
        branches_hit = sum(1 for _, count in branches if count > 0)
        skipped = sum(1 for ident in excluded if ident[0] == name)
        rows.append((name, lines_hit, len(line_hit), branches_hit, len(branches), skipped))
        totals["lines_hit"] += lines_hit
        totals["lines"] += len(line_hit)
        totals["branches_hit"] += branches_hit
        totals["branches"] += len(branches)
        totals["skipped"] += skipped
        missed[name] = {number for number, hit in line_hit.items() if not hit}
        missed[name] |= {ident[1] for ident, count in branches if count == 0}
        for line in sorted(number for number, hit in line_hit.items() if not hit):
            uncovered.append(f"{name}:{line}: line: {sources[name][line - 1].strip()}")
        for ident, count in sorted(branches):
            if count == 0:
                uncovered.append(f"{name}:{ident[1]}: {ident[4]} arm: "
                                 f"{sources[name][ident[1] - 1].strip()}")

    # Write the table
    report = [f"Code coverage of the files of {' and '.join(args.files)}, measured by make {args.target_name}", ""]
    width = max(len(name) for name in files)
    report.append(f"{'file':<{width}}  {'lines':>15}  {'branches':>15}  excluded")
    for name, lines_hit, lines, branches_hit, branches, skipped in rows:
        if lines == 0 and branches == 0 and skipped == 0:
            report.append(f"{name:<{width}}  {'no points':>15}")
            continue
        report.append(f"{name:<{width}}  {lines_hit:>5}/{lines:<5} {percent(lines_hit, lines)}  "
                      f"{branches_hit:>5}/{branches:<5} {percent(branches_hit, branches)}  {skipped:>4}")
    line_total = percent(totals["lines_hit"], totals["lines"])
    branch_total = percent(totals["branches_hit"], totals["branches"])
    report.append(f"{'total':<{width}}  {totals['lines_hit']:>5}/{totals['lines']:<5} {line_total}  "
                  f"{totals['branches_hit']:>5}/{totals['branches']:<5} {branch_total}  "
                  f"{totals['skipped']:>4}")

    # Rank the files by missed lines and branches
    ranked = sorted((row for row in rows if missed[row[0]]),
                    key=lambda row: (row[2] - row[1]) + (row[4] - row[3]), reverse=True)
    report += ["", "Most missed lines and branches:"]
    for name, lines_hit, lines, branches_hit, branches, _ in ranked[:6]:
        report.append(f"  {name}: {lines - lines_hit} lines, {branches - branches_hit} branches "
                      f"(lines {ranges(missed[name])})")

    # Cover points, in the order of the source
    with open(args.points) as handle:
        declared = re.findall(r"^\s*(\w+)\s*:\s*\n?\s*cover\s+property", handle.read(), re.M)
    report += ["", f"Cover points of {args.points}:"]
    for name in declared:
        count = covers.get(name)
        if count is None:
            state = "MISSING from the data"
            errors.append(f"cover point {name} is not in the data")
        elif name in pending:
            state = f"not hit, pending: {pending[name]['reason']}"
            if count > 0:
                state = f"hit {count} times, but waived as pending"
                errors.append(f"cover point {name} is waived as pending but was hit")
        elif count > 0:
            state = f"hit {count} times"
        else:
            state = "NOT HIT"
            errors.append(f"cover point {name} was not hit")
        report.append(f"  {name:<32} {state}")

    # Exclusions
    report += ["", f"Exclusions of {args.waivers}:"]
    for waiver in waivers:
        if waiver["kind"] != "pending":
            report.append(f"  {waiver['where']:<28} {waiver['kind']:<12} "
                          f"{waiver.get('points', 0):>3} excluded")

    # Judge the totals
    for label, hit, total in (("lines", totals["lines_hit"], totals["lines"]),
                              ("branches", totals["branches_hit"], totals["branches"])):
        if total == 0 or 100.0 * hit / total < args.target:
            errors.append(f"{label} at {percent(hit, total).strip()}, below the target of "
                          f"{args.target:g}%")
    report += ["", f"lines {line_total.strip()}, branches {branch_total.strip()}, "
               f"target {args.target:g}%"]
    report += [f"FAIL: {error}" for error in errors]

    with open(args.report, "w") as handle:
        handle.write("\n".join(report) + "\n")
    with open(args.uncovered, "w") as handle:
        handle.write("\n".join(uncovered) + "\n")
    print("\n".join(report))
    print(f"coverage: report in {args.report}, uncovered lines and arms in {args.uncovered}")
    if errors:
        print(f"coverage: FAILED, {len(errors)} {'problem' if len(errors) == 1 else 'problems'}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
