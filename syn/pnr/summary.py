#!/usr/bin/env python3
"""Layout summary of a block from the reports of the OpenROAD flow."""

import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")

# Path groups, macro count and TDO check of each block that the flow lays out
DESIGNS = {
    "sc_top": (("core_clk", "tck", "asynchronous", "path_delay"), 1, True),
    "sc_mbist_collar": (("core_clk",), 0, False),
}
GROUPS = DESIGNS["sc_top"][0]
CHECKS = ("setup", "hold")
ROUNDING = 0.001
DEFAULT_SDC = Path(__file__).resolve().parent.parent / "sc_top.sdc"
PORT_PATTERN = r"\[get_ports \{?([^\s{}\[\]]+)\}?\]"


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
    all_paths = {}
    clocks = {}
    lacking = []
    unconstrained = []
    network_ports = []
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
        elif key == "ALL_PATHS" and len(words) == 5 and words[2] in CHECKS:
            all_paths[(words[1], words[2])] = (None if words[3] == "none" else float(words[3]), int(words[4]))
        elif key == "CLOCK" and len(words) >= 4 and words[1] not in clocks:
            clocks[words[1]] = (words[2].split(","), float(words[3]), [float(edge) for edge in words[4:]])
        elif key == "PORTS" and len(words) == 4:
            fields[key] = (int(words[1]), int(words[2]), int(words[3]))
        elif key == "PORT_LACKING" and len(words) == 4 and words[2] in ("input", "output"):
            missing = ", ".join(kind.replace("_", " ") for kind in words[3].split(","))
            lacking.append(f"{words[2]} {words[1]} has no {missing} delay")
        elif key == "UNCONSTRAINED" and len(words) == 2:
            fields[key] = int(words[1])
        elif key == "UNCONSTRAINED_ENDPOINT" and len(words) == 2:
            unconstrained.append(words[1])
        elif key == "CLOCK_PORT" and len(words) == 2:
            network_ports.append(words[1])
        else:
            fail(f"unparsed summary line: {line}")
    if not seen_end:
        fail("summary report ends early")
    for corner in CORNERS:
        for check in CHECKS:
            for group in GROUPS:
                if (corner, group, check) not in timing:
                    fail(f"no {check} figure for {group} at the {corner} corner")
            if (corner, check) not in all_paths:
                fail(f"no {check} figure over all paths at the {corner} corner")
    for key in ("CELLS", "PHYSICAL_CELLS", "FLOPS", "UNROUTED_NETS", "MACROS", "AREA", "PORTS",
                "UNCONSTRAINED"):
        if key not in fields:
            fail(f"no {key} line in the summary report")
    if not clocks:
        fail("no CLOCK line in the summary report")
    if len(lacking) != fields["PORTS"][2]:
        fail(f"{fields['PORTS'][2]} ports without delays counted, {len(lacking)} listed")
    if len(unconstrained) != fields["UNCONSTRAINED"]:
        fail(f"{fields['UNCONSTRAINED']} unconstrained endpoints counted, {len(unconstrained)} listed")
    fields["PORT_LACKING"] = lacking
    fields["UNCONSTRAINED_ENDPOINT"] = unconstrained
    fields["CLOCK_PORT"] = network_ports
    return timing, all_paths, clocks, fields


def clock_edge(edges, period, index):
    """Time of clock edge index (1 is the first rise) of a two-edge waveform."""
    return edges[(index - 1) % 2] + period * ((index - 1) // 2)


def sdc_clocks(text):
    """Clocks of the SDC, each with its port, period and edges."""
    clocks = {}
    for line in text.splitlines():
        words = line.split()
        if not words or words[0] not in ("create_clock", "create_generated_clock"):
            continue
        line = " ".join(words)
        if words[0] == "create_clock":
            found = re.fullmatch(rf"create_clock -name (\w+) -period ([\d.]+)"
                                 rf"(?: -waveform \{{([\d. ]+)\}})? {PORT_PATTERN}", line)
            if not found:
                fail(f"unparsed clock in the SDC: {line}")
            name, period, waveform, port = found.groups()
            period = float(period)
            edges = [float(edge) for edge in waveform.split()] if waveform else [0.0, period / 2]
            if len(edges) != 2:
                fail(f"clock {name} of the SDC has {len(edges)} edges")
            clocks[name] = (port, period, edges)
        else:
            found = re.fullmatch(rf"create_generated_clock -name (\w+) -source {PORT_PATTERN}"
                                 rf" -divide_by (\d+) {PORT_PATTERN}", line)
            if not found:
                fail(f"unparsed generated clock in the SDC: {line}")
            name, source, divide, port = found.groups()
            masters = [clock for clock in clocks.values() if clock[0] == source]
            if len(masters) != 1:
                fail(f"no clock of the SDC at {source}, the source of {name}")
            _, master_period, master_edges = masters[0]
            divide = int(divide)
            rise = clock_edge(master_edges, master_period, 1)
            fall = clock_edge(master_edges, master_period, divide + 1)
            clocks[name] = (port, master_period * divide, [rise, fall])
    if not clocks:
        fail("no clock in the SDC")
    return clocks


def netlist_ports(text):
    """Input and output port bits of the routed netlist."""
    ports = {"input": [], "output": []}
    for line in text.split("endmodule")[0].splitlines():
        found = re.match(r"\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?([^\s;]+)\s*;", line)
        if not found:
            continue
        direction, msb, lsb, name = found.groups()
        if msb:
            low, high = sorted((int(msb), int(lsb)))
            bits = [f"{name}[{index}]" for index in range(low, high + 1)]
        else:
            bits = [name]
        for kind in ports:
            if direction in (kind, "inout"):
                ports[kind] += bits
    if not ports["input"] and not ports["output"]:
        fail("no ports in the routed netlist")
    return ports


def route_violations(log_text):
    counts = re.findall(r"Number of violations = (\d+)", log_text)
    if not counts:
        fail("no violation count in the detailed route log")
    return int(counts[-1])


def antenna_violations(log_text):
    counts = re.findall(r"\[INFO ANT-0002\] Found (\d+) net violations", log_text)
    if not counts:
        fail("no antenna check in the detailed route log")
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
    global GROUPS
    if len(sys.argv) not in (2, 3, 4):
        fail("usage: summary.py WORK_HOME [SDC [DESIGN]]")
    work = Path(sys.argv[1])
    sdc = Path(sys.argv[2]) if len(sys.argv) >= 3 else DEFAULT_SDC
    design = sys.argv[3] if len(sys.argv) == 4 else "sc_top"
    if design not in DESIGNS:
        fail(f"unknown design {design}")
    GROUPS, expected_macros, tdo_check = DESIGNS[design]
    platform_path = Path("ihp-sg13g2") / design / "base"
    reports = work / "reports" / platform_path
    logs = work / "logs" / platform_path
    results = work / "results" / platform_path

    # Read the flow's own reports and the summary of the report step
    timing, all_paths, clocks, fields = parse_summary(read(reports / f"6_{design}_summary.rpt"))
    route_log = read(logs / "5_2_route.log")
    violations = route_violations(route_log)
    antennas = antenna_violations(route_log)
    markers = drc_report_count(reports / "5_route_drc.rpt")
    electrical = electrical_counts(read(reports / "6_finish.rpt"))
    ports = netlist_ports(read(results / "6_final.v"))
    expected_clocks = sdc_clocks(read(sdc))
    clock_ports = {port for port, _, _ in expected_clocks.values()}

    # Take the ports of the clock network as clock ports too, such as a gated clock output
    for port in fields["CLOCK_PORT"]:
        if port not in ports["output"] and port not in ports["input"]:
            fail(f"clock port {port} is not a port of the routed netlist")
        print(f"clock port {port}, in the clock network")
        clock_ports.add(port)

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
        setup, hold = (all_paths[(corner, check)][0] for check in CHECKS)
        print(f"{corner:6} {'all paths':13} {'none' if setup is None else f'{setup:.3f}':>10} {'':10} "
              f"{'none' if hold is None else f'{hold:.3f}':>10} {'':10} {all_paths[(corner, 'setup')][1]:9}")

    # Compare the worst slack over all paths with the groups above
    for corner in CORNERS:
        for check in CHECKS:
            slack, count = all_paths[(corner, check)]
            if slack is None or count == 0:
                problems.append(f"no timed {check} path at the {corner} corner")
                continue
            if slack < 0.0:
                problems.append(f"{check} slack {slack:.3f} ns over all paths at the {corner} corner")
            listed = [timing[(corner, group, check)][0] for group in GROUPS if timing[(corner, group, check)]]
            if not listed or round(min(listed) - slack, 3) > ROUNDING:
                problems.append(f"{check} slack {slack:.3f} ns at the {corner} corner lies in a path group "
                                f"outside {', '.join(GROUPS)}")
    for check in CHECKS:
        counts = [all_paths[(corner, check)][1] for corner in CORNERS]
        if len(set(counts)) != 1:
            problems.append(f"{check} endpoint counts differ between the corners: "
                            f"{', '.join(str(count) for count in counts)}")

    # Compare the clocks with the SDC
    for name in sorted(set(clocks) | set(expected_clocks)):
        if name not in clocks:
            problems.append(f"clock {name} of the SDC missing from the layout")
            continue
        sources, period, edges = clocks[name]
        print(f"clock {name} at {', '.join(sources)}, period {period:.3f} ns, edges "
              f"{' '.join(f'{edge:.3f}' for edge in edges)}")
        if name not in expected_clocks:
            problems.append(f"clock {name} of the layout is not in the SDC")
            continue
        port, expected_period, expected_edges = expected_clocks[name]
        if sources != [port] or abs(period - expected_period) > ROUNDING or len(edges) != len(expected_edges) or \
                any(abs(edge - expected) > ROUNDING for edge, expected in zip(edges, expected_edges)):
            problems.append(f"clock {name} has period {period:.3f} ns and edges "
                            f"{' '.join(f'{edge:.3f}' for edge in edges)} at {', '.join(sources)}, the SDC gives "
                            f"{expected_period:.3f} ns and {' '.join(f'{edge:.3f}' for edge in expected_edges)} "
                            f"at {port}")

    # Check the delays of every port but the clock ports
    inputs, outputs, lacking = fields["PORTS"]
    expected_inputs = sum(1 for port in ports["input"] if port not in clock_ports)
    expected_outputs = sum(1 for port in ports["output"] if port not in clock_ports)
    print(f"ports examined for delays {inputs} inputs and {outputs} outputs, {lacking} lacking a minimum or maximum")
    if inputs + outputs == 0 or (inputs, outputs) != (expected_inputs, expected_outputs):
        problems.append(f"{inputs} inputs and {outputs} outputs examined, the routed netlist has "
                        f"{expected_inputs} and {expected_outputs} besides the clock ports")
    problems += fields["PORT_LACKING"]

    # Allow unconstrained endpoints only at clock ports, which get no port delay
    for pin in fields["UNCONSTRAINED_ENDPOINT"]:
        if pin in clock_ports:
            print(f"unconstrained endpoint {pin}, a clock port")
        else:
            problems.append(f"unconstrained endpoint {pin}")

    # Print the layout figures
    cell_area, core_area, utilization = fields["AREA"]
    macros, macros_placed = fields["MACROS"]
    print(f"cells {fields['CELLS']} (flops {fields['FLOPS']}), physical-only cells {fields['PHYSICAL_CELLS']}")
    print(f"area {cell_area:.0f} um2 of {core_area:.0f} um2 core, utilization {100.0 * utilization:.1f}%")
    print(f"macros placed {macros_placed} of {macros}")
    print(f"unrouted nets {fields['UNROUTED_NETS']}")
    print(f"detailed route violations {violations}, DRC report markers {markers}, antenna violations {antennas}")
    print(f"electrical rule violations: max slew {electrical['slew']}, max capacitance {electrical['cap']}, "
          f"max fanout {electrical['fanout']}")
    if tdo_check:
        if "TDO_LAUNCH" not in fields:
            fail("no TDO_LAUNCH line in the summary report")
        clock, launch = fields["TDO_LAUNCH"]
        print(f"TDO launched by {clock} at {launch:.3f} ns")
    seconds = run_time(work)
    print(f"run time {'not recorded' if seconds is None else f'{seconds // 60} min {seconds % 60} s'}")

    # Check the layout targets
    if macros != expected_macros or macros_placed != macros:
        problems.append(f"{macros_placed} of {macros} macros placed, {expected_macros} expected")
    if fields["UNROUTED_NETS"] != 0:
        problems.append(f"{fields['UNROUTED_NETS']} nets not routed")
    if violations != 0 or markers != 0:
        problems.append(f"{violations} route violations, {markers} DRC markers")
    if antennas != 0:
        problems.append(f"{antennas} nets with antenna violations after the detailed route")
    for name, label in (("slew", "maximum slew"), ("cap", "maximum capacitance"), ("fanout", "maximum fanout")):
        if electrical[name] != 0:
            problems.append(f"{electrical[name]} {label} violations")
    if tdo_check:
        if "tck" not in expected_clocks:
            fail("no clock tck in the SDC")
        if clock != "tck" or launch < expected_clocks["tck"][1] / 2:
            problems.append(f"TDO path launched by {clock} at {launch:.3f} ns, not the falling edge of TCK")

    for problem in problems:
        print(f"pnr-check: {problem}")
    if problems:
        sys.exit(1)
    print("pnr-check: all layout targets met")


if __name__ == "__main__":
    main()
