#!/usr/bin/env python3
# Synthesis and timing summary

import re
import sys
from pathlib import Path


def fail(message):
    print(f"summary: {message}")
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"{path} missing")
    return path.read_text(encoding="utf-8")


def main():
    syn_dir = Path(sys.argv[1])
    top = sys.argv[2] if len(sys.argv) > 2 else "sc_top"
    groups = int(sys.argv[3]) if len(sys.argv) > 3 else 4

    # Take cell count and area from the Yosys statistics
    stat = read(syn_dir / "stat.rpt")
    cells = re.search(r"^\s+(\d+)\s+\S+\s+cells$", stat, re.MULTILINE)
    area = re.search(rf"Chip area for module '\\{top}': ([0-9.]+)", stat)
    sequential = re.search(r"of which used for sequential elements: ([0-9.]+)", stat)
    if not (cells and area and sequential):
        fail("cell count or area not found in stat.rpt")
    flops = sum(int(count) for count, _ in re.findall(r"^\s+(\d+)\s+\S+\s+(sg13g2_s?df\w+)$", stat, re.MULTILINE))

    # Take slacks and paths from the timing report
    slack_lines = read(syn_dir / "slack.rpt").splitlines()
    if not slack_lines or slack_lines[-1] != "END":
        fail("slack.rpt is incomplete")
    slacks = []
    paths = []
    for line in slack_lines[:-1]:
        fields = line.split()
        if fields[0] == "SLACK" and len(fields) == 4:
            slacks.append(fields[1:])
        elif fields[0] == "PATH" and len(fields) == 5:
            paths.append(fields[1:])
        else:
            fail(f"unparsed line in slack.rpt: {line}")
    if len(slacks) != 2 * groups + 2:
        fail("slack.rpt lacks a path group or the worst slack")

    # Allow only the CUT clock port to lack an output delay
    findings = [
        line.strip()
        for line in read(syn_dir / "check_setup.rpt").splitlines()
        if line.strip() and not line.startswith("Warning: There is 1 ")
    ]
    findings = [line for line in findings if line != "o_cut_clk"]

    print(f"cells {cells.group(1)}")
    print(f"flops {flops}")
    print(f"area {float(area.group(1)):.1f} um2")
    print(f"sequential_area {float(sequential.group(1)):.1f} um2")
    for kind, clock, value in slacks:
        print(f"slack {kind} {clock} {value}")
    print("worst setup paths (slack ns, clock, startpoint, endpoint):")
    for slack, clock, start, end in paths:
        print(f"  {slack:>8} {clock:8} {start} -> {end}")
    for line in findings:
        print(f"check_setup: {line}")
    return 1 if findings else 0


if __name__ == "__main__":
    sys.exit(main())
