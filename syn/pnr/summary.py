#!/usr/bin/env python3
"""Layout summary of sc_top from the reports of the OpenROAD flow."""

import re
import sys
from pathlib import Path

PLATFORM_PATH = Path("ihp-sg13g2") / "sc_top" / "base"
CORNERS = ("slow", "fast")
GROUPS = ("core_clk", "tck", "asynchronous", "path_delay")
TCK_PERIOD = 50.0


def fail(message):
    print(f"pnr-check: {message}")
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"{path} missing")
    return path.read_text()


def parse_summary(text):
    timing = {}
    fields = {}
    seen_end = False
    for line in text.splitlines():
        words = line.split()
        if not words:
            continue
        key = words[0]
        if key == "END" and len(words) == 1:
            seen_end = True
        elif key == "TIMING" and len(words) == 7:
            corner, group, check = words[1], words[2], words[3]
            if words[4] == "none":
                timing[(corner, group, check)] = None
            else:
                timing[(corner, group, check)] = (float(words[4]), float(words[5]), int(words[6]))
        elif key in ("CELLS", "PHYSICAL_CELLS", "FLOPS", "UNROUTED_NETS") and len(words) == 2:
            fields[key] = int(words[1])
        elif key == "MACROS" and len(words) == 3:
            fields[key] = (int(words[1]), int(words[2]))
        elif key == "AREA" and len(words) == 4:
            fields[key] = (float(words[1]), float(words[2]), float(words[3]))
        elif key == "TDO_LAUNCH" and len(words) == 3:
            fields[key] = (words[1], float(words[2]))
        else:
            fail(f"unparsed summary line: {line}")
    if not seen_end:
        fail("summary report ends early")
    for corner in CORNERS:
        for group in GROUPS:
            for check in ("setup", "hold"):
                if (corner, group, check) not in timing:
                    fail(f"no {check} figure for {group} at the {corner} corner")
    for key in ("CELLS", "PHYSICAL_CELLS", "FLOPS", "UNROUTED_NETS", "MACROS", "AREA", "TDO_LAUNCH"):
        if key not in fields:
            fail(f"no {key} line in the summary report")
    return timing, fields


def route_violations(log_text):
    counts = re.findall(r"Number of violations = (\d+)", log_text)
    if not counts:
        fail("no violation count in the detailed route log")
    return int(counts[-1])


def electrical_counts(text):
    counts = {}
    for name, label in (("slew", "max slew"), ("fanout", "max fanout"), ("cap", "max cap")):
        found = re.findall(rf"^{label} violation count (\d+)\s*$", text, re.MULTILINE)
        if not found:
            fail(f"no {label} violation count in the final report")
        counts[name] = int(found[-1])
    return counts


def drc_report_count(path):
    if not path.is_file():
        fail(f"{path} missing")
    return sum(1 for line in path.read_text().splitlines() if line.startswith("violation type"))


def run_time(work):
    start = work / "start_time"
    end = work / "end_time"
    if not start.is_file() or not end.is_file():
        return None
    return int(end.read_text()) - int(start.read_text())


def main():
    if len(sys.argv) != 2:
        fail("usage: summary.py WORK_HOME")
    work = Path(sys.argv[1])
    reports = work / "reports" / PLATFORM_PATH
    logs = work / "logs" / PLATFORM_PATH
    results = work / "results" / PLATFORM_PATH

    # Read the flow's own reports and the summary of the report step
    timing, fields = parse_summary(read(reports / "6_sc_top_summary.rpt"))
    violations = route_violations(read(logs / "5_2_route.log"))
    markers = drc_report_count(reports / "5_route_drc.rpt")
    electrical = electrical_counts(read(reports / "6_finish.rpt"))
    read(results / "6_final.v")

    problems = []

    # Print timing per corner and group
    print(f"{'corner':6} {'group':13} {'setup WNS':>10} {'setup TNS':>10} {'hold WNS':>10} {'hold TNS':>10} {'endpoints':>9}")
    for corner in CORNERS:
        for group in GROUPS:
            setup = timing[(corner, group, "setup")]
            hold = timing[(corner, group, "hold")]
            if setup is None and hold is None:
                print(f"{corner:6} {group:13} {'none':>10} {'none':>10} {'none':>10} {'none':>10} {0:9}")
                continue
            if setup is None or hold is None:
                fail(f"{group} at the {corner} corner has only one of setup and hold")
            print(f"{corner:6} {group:13} {setup[0]:10.3f} {setup[1]:10.3f} {hold[0]:10.3f} {hold[1]:10.3f} {setup[2]:9}")
            if setup[0] < 0.0:
                problems.append(f"setup slack {setup[0]:.3f} ns in {group} at the {corner} corner")
            if hold[0] < 0.0:
                problems.append(f"hold slack {hold[0]:.3f} ns in {group} at the {corner} corner")

    # Print the layout figures
    cell_area, core_area, utilization = fields["AREA"]
    macros, macros_placed = fields["MACROS"]
    clock, launch = fields["TDO_LAUNCH"]
    print(f"cells {fields['CELLS']} (flops {fields['FLOPS']}), physical-only cells {fields['PHYSICAL_CELLS']}")
    print(f"area {cell_area:.0f} um2 of {core_area:.0f} um2 core, utilization {100.0 * utilization:.1f}%")
    print(f"macros placed {macros_placed} of {macros}")
    print(f"unrouted nets {fields['UNROUTED_NETS']}")
    print(f"detailed route violations {violations}, DRC report markers {markers}")
    print(f"electrical rule violations: max slew {electrical['slew']}, max capacitance {electrical['cap']}, "
          f"max fanout {electrical['fanout']}")
    print(f"TDO launched by {clock} at {launch:.3f} ns")
    seconds = run_time(work)
    print(f"run time {'not recorded' if seconds is None else f'{seconds // 60} min {seconds % 60} s'}")

    # Check the layout targets
    if macros == 0 or macros_placed != macros:
        problems.append(f"{macros - macros_placed} of {macros} macros not placed")
    if fields["UNROUTED_NETS"] != 0:
        problems.append(f"{fields['UNROUTED_NETS']} nets not routed")
    if violations != 0 or markers != 0:
        problems.append(f"{violations} route violations, {markers} DRC markers")
    for name, label in (("slew", "maximum slew"), ("cap", "maximum capacitance"), ("fanout", "maximum fanout")):
        if electrical[name] != 0:
            problems.append(f"{electrical[name]} {label} violations")
    if clock != "tck" or launch < TCK_PERIOD / 2:
        problems.append(f"TDO path launched by {clock} at {launch:.3f} ns, not the falling edge of TCK")

    for problem in problems:
        print(f"pnr-check: {problem}")
    if problems:
        sys.exit(1)
    print("pnr-check: all layout targets met")


if __name__ == "__main__":
    main()
