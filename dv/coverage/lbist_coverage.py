#!/usr/bin/env python3
"""LBIST stuck-at coverage of the scan-stitched circuit under test, simulated with kyupy."""

import argparse
import collections
import re
import subprocess
import sys
import time

import numpy as np

from kyupy import logic_sim, verilog
from kyupy.sim import names as sim_names
from kyupy.techlib import TechLib

CHAINS = 128
COMPACTOR_WIDTH = 8
CONE_CHECKS = 50
SCAN_CELL = "sg13g2_sdfrbpq_1"
SCAN_PORTS = ("i_clk", "i_scan_en", "i_chain_si[")
HELD_INPUTS = {"i_rst_n": 1}

# Cell functions of the SG13G2 cells that synthesis uses, in kyupy primitives.
# The scan cell's reset input is tied inactive, because the design resets
# synchronously, so its AND only passes D through.
SG13G2 = TechLib(r"""
sg13g2_tiehi output(L_HI) L_HI=__const1__() ;
sg13g2_tielo output(L_LO) L_LO=__const0__() ;
sg13g2_inv_{1,2,4,8,16} input(A) output(Y) Y=INV1(A) ;
sg13g2_buf_{1,2,4,8,16} input(A) output(X) X=BUF1(A) ;
sg13g2_and2_{1,2} input(A,B) output(X) X=AND2(A,B) ;
sg13g2_and3_{1,2} input(A,B,C) output(X) X=AND3(A,B,C) ;
sg13g2_and4_{1,2} input(A,B,C,D) output(X) X=AND4(A,B,C,D) ;
sg13g2_or2_{1,2} input(A,B) output(X) X=OR2(A,B) ;
sg13g2_or3_{1,2} input(A,B,C) output(X) X=OR3(A,B,C) ;
sg13g2_or4_{1,2} input(A,B,C,D) output(X) X=OR4(A,B,C,D) ;
sg13g2_nand2_{1,2} input(A,B) output(Y) Y=NAND2(A,B) ;
sg13g2_nand3_1 input(A,B,C) output(Y) Y=NAND3(A,B,C) ;
sg13g2_nand4_1 input(A,B,C,D) output(Y) Y=NAND4(A,B,C,D) ;
sg13g2_nor2_{1,2} input(A,B) output(Y) Y=NOR2(A,B) ;
sg13g2_nor3_{1,2} input(A,B,C) output(Y) Y=NOR3(A,B,C) ;
sg13g2_nor4_{1,2} input(A,B,C,D) output(Y) Y=NOR4(A,B,C,D) ;
sg13g2_nand2b_{1,2} input(A_N,B) output(Y) A=INV1(A_N) Y=NAND2(A,B) ;
sg13g2_nand3b_1 input(A_N,B,C) output(Y) A=INV1(A_N) Y=NAND3(A,B,C) ;
sg13g2_nor2b_{1,2} input(A,B_N) output(Y) B=INV1(B_N) Y=NOR2(A,B) ;
sg13g2_xor2_1 input(A,B) output(X) X=XOR2(A,B) ;
sg13g2_xnor2_1 input(A,B) output(Y) Y=XNOR2(A,B) ;
sg13g2_a21o_{1,2} input(A1,A2,B1) output(X) X=AO21(A1,A2,B1) ;
sg13g2_a21oi_{1,2} input(A1,A2,B1) output(Y) Y=AOI21(A1,A2,B1) ;
sg13g2_a22oi_1 input(A1,A2,B1,B2) output(Y) Y=AOI22(A1,A2,B1,B2) ;
sg13g2_a221oi_1 input(A1,A2,B1,B2,C1) output(Y) AB=AO22(A1,A2,B1,B2) Y=NOR2(AB,C1) ;
sg13g2_o21ai_1 input(A1,A2,B1) output(Y) Y=OAI21(A1,A2,B1) ;
sg13g2_mux2_{1,2} input(A0,A1,S) output(X) X=MUX21(A0,A1,S) ;
sg13g2_sdfrbpq_{1,2} input(CLK,D,RESET_B,SCD,SCE) output(Q) DR=AND2(D,RESET_B) DI=MUX21(DR,SCD,SCE) Q=DFF(DI,CLK) ;
""")
SCAN_D_PIN = SG13G2.pin_index(SCAN_CELL, "D")


def log(message):
    print(f"lbist_coverage: {message}", flush=True)


def natural_key(name):
    return [int(part) if part.isdigit() else part for part in re.split(r"(\d+)", name)]


# Netlist and chains

def read_chains(path):
    """Stitching file: chain, cell, instance and register bit of every scan cell."""
    cells = []
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            chain, cell, instance, register = line.split()
            cells.append((int(chain), int(cell), instance.lstrip("\\"), register))
    lengths = [0] * CHAINS
    for chain, cell, _, _ in cells:
        lengths[chain] = max(lengths[chain], cell + 1)
    if len(set((chain, cell) for chain, cell, _, _ in cells)) != len(cells) or sum(lengths) != len(cells):
        raise SystemExit(f"lbist_coverage: {path} does not describe contiguous chains")
    return cells, lengths


def describe(line):
    """Netlist place of a line: a cell output with its net, or a net into a cell pin."""
    driver, reader = line.driver, line.reader
    if reader.kind == "__fork__":
        if driver.kind in SG13G2.cells:
            pin = SG13G2.pin_name(driver.kind, line.driver_pin, output=True)
            return f"{driver.kind} {driver.name} {pin} ({reader.name})"
        return f"{driver.kind.strip('_')} {driver.name} ({reader.name})"
    if reader.kind in SG13G2.cells:
        pin = SG13G2.pin_name(reader.kind, line.reader_pin)
        return f"{driver.name} -> {reader.kind} {reader.name} {pin}"
    return f"{driver.name} -> {reader.kind.strip('_')} {reader.name}"


def load_circuit(path):
    circuit = verilog.load(path, tlib=SG13G2)

    # Drop nets that nothing reads. Alias assignments of the netlist leave
    # such forks, and kyupy never schedules a stem with a dead branch.
    ios = set(circuit.io_nodes)
    dead = [node for node in circuit.nodes if node not in ios and not any(line is not None for line in node.outs)]
    for node in dead:
        if node.circuit is not None:
            circuit.remove_dangling_nodes(node, keep=ios)
    if dead:
        log(f"removed {len(dead)} unread nets and cells")

    # Keep the pin of every netlist line before the cells are expanded
    netlist_lines = {}
    sites = {}
    for line in circuit.lines:
        netlist_lines[line.index] = (line.driver.kind, line.driver.name, line.reader.kind, line.reader_pin)
        sites[line.index] = describe(line)
    cell_count = sum(1 for node in circuit.nodes if node.kind.startswith("sg13g2_"))
    scan_d_lines = set()
    for node in circuit.nodes:
        if node.kind == SCAN_CELL and node.ins[SCAN_D_PIN] is not None:
            scan_d_lines.add(node.ins[SCAN_D_PIN].index)
    kinds = set(node.kind for node in circuit.nodes)
    unknown = [kind for kind in kinds if kind.startswith("sg13g2_") and kind not in SG13G2.cells]
    if unknown:
        raise SystemExit(f"lbist_coverage: cells without a kyupy model: {unknown}")
    circuit.resolve_tlib_cells(SG13G2)
    return circuit, netlist_lines, scan_d_lines, sites, cell_count


def check_stitching(circuit, cells):
    """Follow every chain through the scan inputs of the netlist and compare with the stitching file."""
    by_position = dict(((chain, cell), instance) for chain, cell, instance, _ in cells)
    for (chain, cell), instance in by_position.items():
        node = circuit.cells.get(instance)
        if node is None or "dff" not in node.kind.lower():
            raise SystemExit(f"lbist_coverage: scan cell {instance} is not in the netlist")
        # Walk back from the DFF through the scan mux to the driver of the scan input
        mux = node.ins[0].driver
        line = mux.ins[1]
        while line.driver.kind == "__fork__":
            line = line.driver.ins[0]
        driver = line.driver
        expected = f"i_chain_si[{chain}]" if cell == 0 else by_position[(chain, cell - 1)]
        if driver.name != expected:
            raise SystemExit(f"lbist_coverage: chain {chain} cell {cell} is fed by {driver.name}, not {expected}")


# Fault universe

def fault_lines(circuit, netlist_lines, scan_d_lines):
    """Netlist lines that carry functional values.

    Clock, scan enable, scan inputs, the reset pin of the scan cells (tied
    inactive) and the scan-out ports are left out. A fork stem counts when one
    of its branches counts.
    """
    def reader_counts(line):
        driver_kind, driver_name, reader_kind, reader_pin = netlist_lines[line.index]
        if driver_kind == "input" and driver_name.startswith(SCAN_PORTS):
            return False
        reader = line.reader
        if reader_kind == SCAN_CELL:
            return line.index in scan_d_lines
        if reader_kind == "output":
            return not reader.name.startswith("o_chain_so[")
        if reader_kind == "__fork__":
            return any(out is not None and reader_counts(out) for out in reader.outs)
        return True

    return sorted(index for index in netlist_lines if reader_counts(circuit.lines[index]))


# Loads and the good machine

def read_slices(path, shifts):
    words = []
    with open(path) as handle:
        for line in handle:
            words.append(line.strip())
    if len(words) < shifts:
        raise SystemExit(f"lbist_coverage: {path} has {len(words)} slices, {shifts} needed")
    raw = np.frombuffer(bytes.fromhex("".join(words[:shifts])), dtype=np.uint8).reshape(shifts, CHAINS // 8)
    # Bit c of a slice is chain c; the text has chain 127 first
    return np.unpackbits(raw[:, ::-1], axis=1, bitorder="little")


def scan_loads(slices, cells, patterns, length):
    """Value of every scan cell after each load: cell k takes the bit shifted in at shift pL + L - 1 - k."""
    loads = np.zeros((len(cells), patterns), dtype=np.uint8)
    starts = np.arange(patterns) * length
    for row, (chain, cell, _, _) in enumerate(cells):
        loads[row] = slices[starts + length - 1 - cell, chain]
    return loads


class Simulator:
    """kyupy logic simulation of one capture cycle with stuck-at injection."""

    def __init__(self, circuit, cells, batch):
        self.circuit = circuit
        self.sim = logic_sim.LogicSim(circuit, sims=batch, m=2)
        self.batch = batch
        s_nodes = circuit.s_nodes
        position = dict((node.name, index) for index, node in enumerate(s_nodes))
        self.cell_s = np.array([position[instance] for _, _, instance, _ in cells])
        self.cell_ppo = self.sim.c_locs[self.sim.ppo_offset + self.cell_s]

        # Hold the functional inputs, scan enable low for the capture
        self.held = []
        for index, node in enumerate(circuit.io_nodes):
            if node.kind == "input":
                self.held.append((index, HELD_INPUTS.get(node.name, 0)))

        # Readers of each c location, for the fan-out cones
        ops = self.sim.ops
        self.ops = np.ascontiguousarray(ops)
        self.op_of_line = np.full(self.sim.c_locs_len, -1, dtype=np.int64)
        for op_index, out_line in enumerate(ops[:, 1]):
            self.op_of_line[out_line] = op_index
        readers = collections.defaultdict(list)
        for op_index, inputs in enumerate(ops[:, 2:6].tolist()):
            for line in set(inputs):
                readers[line].append(op_index)
        self.readers = readers
        self.out_line = [int(line) for line in ops[:, 1]]
        cell_of_line = collections.defaultdict(list)
        for row, index in enumerate(self.cell_s):
            cell_of_line[s_nodes[index].ins[0].index].append(row)
        self.cell_of_line = cell_of_line
        self.mask = np.full(self.sim.c.shape[-1], 255, dtype=np.uint8)
        self.check_schedule()

    def check_schedule(self):
        """Every input an op uses must be computed by an earlier op or be a port or scan cell."""
        complex_arity = {"AO21": 3, "AOI21": 3, "OA21": 3, "OAI21": 3, "MUX21": 3}
        produced = np.zeros(self.sim.c_locs_len, dtype=bool)
        produced[len(self.circuit.lines):] = True
        for op in self.ops:
            name = sim_names[int(op[0])]
            used = complex_arity.get(name, 4 if name.startswith(("AO", "OA")) else int(name[-1]))
            for column in range(2, 2 + used):
                if not produced[op[column]]:
                    raise SystemExit(f"lbist_coverage: kyupy schedule reads line {op[column]} before it is computed")
            produced[op[1]] = True

    def cone(self, line):
        """Ops from the faulty line to the scan cells, in topological order, and the cells they reach."""
        start = int(self.op_of_line[line])
        seen = {start}
        stack = [start]
        readers = self.readers
        out_line = self.out_line
        while stack:
            for reader in readers.get(out_line[stack.pop()], ()):
                if reader not in seen:
                    seen.add(reader)
                    stack.append(reader)
        order = sorted(seen)
        cone_ops = np.ascontiguousarray(self.ops[order])
        locations = self.sim.c_locs[cone_ops[:, 1]]
        rows = sorted(row for op in order for row in self.cell_of_line.get(out_line[op], ()))
        return cone_ops, locations, np.array(rows, dtype=np.int64)

    def good(self, loads):
        """Propagate one batch of loads; the captured values are those of every scan cell."""
        sim = self.sim
        count = loads.shape[1]
        packed = np.zeros((loads.shape[0], sim.c.shape[-1]), dtype=np.uint8)
        packed[:, : (count + 7) // 8] = np.packbits(loads, axis=1, bitorder="little")
        sim.s[0, :, 0, :] = 0
        for index, value in self.held:
            sim.s[0, index, 0, :] = 255 if value else 0
        sim.s[0, self.cell_s, 0, :] = packed
        sim.s_to_c()
        sim.c_prop()
        self.good_c = sim.c.copy()
        return np.unpackbits(sim.c[self.cell_ppo, 0, :], axis=1, bitorder="little")[:, :count]

    def faulty(self, line, stuck, cone):
        """Propagate a stuck-at fault through its cone; returns the error bits of the cells it reaches."""
        cone_ops, locations, rows = cone
        sim = self.sim
        logic_sim._prop_cpu(cone_ops, sim.c_locs, sim.c, int(line), self.mask, int(stuck))
        locs = self.cell_ppo[rows]
        errors = sim.c[locs, 0, :] ^ self.good_c[locs, 0, :]
        sim.c[locations] = self.good_c[locations]
        return errors

    def check_cone(self, line, stuck, cone):
        """Compare the cone propagation with kyupy's injection into the whole circuit."""
        sim = self.sim
        rows = cone[2]
        errors = np.zeros((len(self.cell_ppo), sim.c.shape[-1]), dtype=np.uint8)
        errors[rows] = self.faulty(line, stuck, cone)
        sim.c_prop(fault_line=int(line), fault_model=int(stuck))
        whole = sim.c[self.cell_ppo, 0, :] ^ self.good_c[self.cell_ppo, 0, :]
        sim.c[...] = self.good_c
        return np.array_equal(errors, whole)


def compacted_first_detection(errors, rows, cells, lengths, columns, count):
    """First pattern of the batch whose errors reach the compactor outputs, or -1.

    Errors of one unload shift cancel only when four or more chains err in it,
    because every chain has its own odd-weight column.
    """
    if not errors.any():
        return -1
    shifts = collections.defaultdict(list)
    for position, row in enumerate(rows):
        chain, cell, _, _ = cells[row]
        shifts[lengths[chain] - 1 - cell].append(position)
    visible = np.zeros(errors.shape[1], dtype=np.uint8)
    for members in shifts.values():
        outputs = np.zeros((COMPACTOR_WIDTH, errors.shape[1]), dtype=np.uint8)
        for position in members:
            column = columns[cells[rows[position]][0]]
            for bit in range(COMPACTOR_WIDTH):
                if (column >> bit) & 1:
                    outputs[bit] ^= errors[position]
        visible |= np.bitwise_or.reduce(outputs, axis=0)
    bits = np.unpackbits(visible, bitorder="little")[:count]
    hits = np.flatnonzero(bits)
    return int(hits[0]) if len(hits) else -1


def compactor_columns():
    """Column of chain c: the c-th 8-bit value with an odd number of ones."""
    return [value for value in range(256) if bin(value).count("1") % 2 == 1][:CHAINS]


# Unload stream

def write_unloads(path, responses, cells, length, patterns):
    """Unload slices of the session: the first load carries no response, load p + 1 unloads pattern p."""
    stream = np.zeros(((patterns + 1) * length, CHAINS), dtype=np.uint8)
    lengths = [0] * CHAINS
    for chain, cell, _, _ in cells:
        lengths[chain] = max(lengths[chain], cell + 1)
    for row, (chain, cell, _, _) in enumerate(cells):
        position = lengths[chain] - 1 - cell
        stream[length + position :: length, chain][:patterns] = responses[row, :patterns]
    packed = np.packbits(stream, axis=1, bitorder="little")[:, ::-1]
    with open(path, "w") as handle:
        for row in packed:
            handle.write(row.tobytes().hex() + "\n")
    return stream


def compare_streams(args, lengths):
    """Compare the response bits of two unload streams of the same session."""
    shifts = (args.patterns + 1) * args.length
    streams = []
    for path in (args.unloads, args.cross_check):
        words = [line.strip() for line in open(path)]
        if len(words) < shifts:
            log(f"FAILED: {path} has {len(words)} unload slices, {shifts} needed")
            return 1
        streams.append(words)
    mismatches = 0
    compared = 0
    for shift in range(args.length, shifts):
        position = shift % args.length
        words = [stream[shift] for stream in streams]
        if any(re.search(r"[^0-9a-fA-F]", word) for word in words):
            log(f"unload shift {shift} carries unknown bits")
            mismatches += 1
            continue
        difference = int(words[0], 16) ^ int(words[1], 16)
        for chain in range(CHAINS):
            if position < lengths[chain]:
                compared += 1
                if (difference >> chain) & 1:
                    mismatches += 1
                    if mismatches <= 20:
                        log(f"mismatch: pattern {shift // args.length - 1} chain {chain} unload bit {position}")
    log(f"compared {compared} response bits of {args.patterns} patterns: {mismatches} mismatches")
    if mismatches or compared == 0:
        log("FAILED: kyupy and the netlist simulation disagree")
        return 1
    log("PASSED")
    return 0


# Report

def bus_of(name):
    return re.sub(r"\[\d+\]$", "", name)


def register_of(name):
    base = bus_of(name)
    return f"{base} (output register)" if base.startswith("o_") else base


def group_of(circuit, index, cone_rows, cells):
    """Where a fault sits: the RTL registers its cone reaches, or the port it hangs on."""
    line = circuit.lines[index]
    driver = line.driver
    while driver.kind == "__fork__" and driver.ins[0] is not None:
        driver = driver.ins[0].driver
    if driver.kind == "input":
        return f"input {bus_of(driver.name)} (held)"
    if len(cone_rows) == 0:
        reader = line.reader
        while reader.kind == "__fork__" and reader.outs and reader.outs[0] is not None:
            reader = reader.outs[0].reader
        return f"output {bus_of(reader.name)} (not observed)"
    registers = sorted(set(register_of(cells[row][3]) for row in cone_rows), key=natural_key)
    if len(registers) > 3:
        registers = registers[:3] + [f"{len(registers) - 3} more"]
    return "to " + ", ".join(registers)


def write_results(path, summary, groups, curve, args):
    lines = [
        "LBIST stuck-at coverage results",
        "===============================",
        "",
        "This file is generated by ``dv/coverage/lbist_coverage.py`` through",
        f"``make {args.target_name}``. Do not edit it.",
        "",
        ".. list-table::",
        "   :header-rows: 1",
        "",
        "   * - Item",
        "     - Value",
    ]
    for key, value in summary:
        lines += [f"   * - {key}", f"     - {value}"]
    lines += ["", "Coverage by pattern count", "-------------------------", "",
              ".. list-table::", "   :header-rows: 1", "", "   * - Patterns", "     - Detected", "     - Coverage"]
    for patterns, detected, coverage in curve:
        lines += [f"   * - {patterns:,}", f"     - {detected:,}", f"     - {coverage:.2f}%"]
    lines += ["", "Undetected faults", "-----------------", "",
              "Faults are grouped by the held input or unobserved output they sit on, or",
              "else by the RTL registers that their fan-out cone reaches.", ""]
    for group, faults in sorted(groups.items(), key=lambda item: (-len(item[1]), item[0])):
        lines += [f"``{group}``: {len(faults)}", "", ".. code-block:: text", ""]
        for site, stuck in sorted(faults):
            lines.append(f"   {site} stuck-at-{stuck}")
        lines.append("")
    with open(path, "w") as handle:
        handle.write("\n".join(lines).rstrip() + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--compare-only", action="store_true",
                        help="only compare the --unloads stream with the --cross-check stream")
    parser.add_argument("--netlist")
    parser.add_argument("--chains", required=True)
    parser.add_argument("--loads")
    parser.add_argument("--patterns", type=int, required=True)
    parser.add_argument("--length", type=int, required=True)
    parser.add_argument("--seed", default="")
    parser.add_argument("--batch", type=int, default=1024)
    parser.add_argument("--fault-sample", type=int, default=0, help="simulate every n-th fault only")
    parser.add_argument("--good-only", action="store_true", help="simulate the good machine only")
    parser.add_argument("--unloads", help="unload stream of the good machine to write")
    parser.add_argument("--cross-check", help="unload stream of the netlist simulation, with --compare-only")
    parser.add_argument("--signature-tool", help="lbist_signature program for the expected signature")
    parser.add_argument("--results", help="results file to write")
    parser.add_argument("--target-name", default="lbist-coverage")
    parser.add_argument("--floor", type=float, default=0.0, help="fail below this coverage in percent")
    args = parser.parse_args()
    started = time.time()

    cells, lengths = read_chains(args.chains)
    if max(lengths) > args.length:
        raise SystemExit(f"lbist_coverage: chain length {args.length} is below the longest chain")
    if args.compare_only:
        return compare_streams(args, lengths)
    if not args.netlist or not args.loads:
        raise SystemExit("lbist_coverage: --netlist and --loads are needed")
    log(f"{len(cells)} scan cells on {CHAINS} chains of {min(lengths)} to {max(lengths)} cells, L = {args.length}")
    circuit, netlist_lines, scan_d_lines, sites, cell_count = load_circuit(args.netlist)
    check_stitching(circuit, cells)
    log(f"netlist {args.netlist}: {len(netlist_lines)} lines, stitching matches {args.chains}")

    # Loads of the whole session
    slices = read_slices(args.loads, (args.patterns + 1) * args.length)
    loads = scan_loads(slices, cells, args.patterns, args.length)
    log(f"{args.patterns} loads from {args.loads}")

    # Fault universe: stuck-at-0 and stuck-at-1 on every functional netlist line
    lines = fault_lines(circuit, netlist_lines, scan_d_lines)
    faults = [(line, stuck) for line in lines for stuck in (0, 1)]
    if args.fault_sample > 1:
        faults = faults[:: args.fault_sample]
    if args.good_only:
        faults = []
    log(f"fault universe {2 * len(lines)} uncollapsed stuck-at faults, simulating {len(faults)}")

    simulator = Simulator(circuit, cells, args.batch)
    columns = compactor_columns()
    cones = {}
    first_detection = {}
    responses = np.zeros((len(cells), args.patterns), dtype=np.uint8)
    remaining = list(faults)

    for offset in range(0, args.patterns, args.batch):
        count = min(args.batch, args.patterns - offset)
        responses[:, offset : offset + count] = simulator.good(loads[:, offset : offset + count])

        # Check the cone propagation on a spread of faults against the whole circuit
        if offset == 0 and faults:
            checked = faults[:: max(1, len(faults) // CONE_CHECKS)]
            for line, stuck in checked:
                cones.setdefault(line, simulator.cone(line))
                if not simulator.check_cone(line, stuck, cones[line]):
                    log(f"FAILED: cone propagation of {sites[line]} stuck-at-{stuck} "
                        "differs from the whole circuit")
                    return 1
            log(f"cone propagation matches the whole circuit for {len(checked)} faults")
        still = []
        for line, stuck in remaining:
            if line not in cones:
                cones[line] = simulator.cone(line)
            errors = simulator.faulty(line, stuck, cones[line])
            hit = compacted_first_detection(errors, cones[line][2], cells, lengths, columns, count)
            if hit >= 0:
                first_detection[(line, stuck)] = offset + hit
            else:
                still.append((line, stuck))
        remaining = still
        coverage = 100.0 * (len(faults) - len(remaining)) / max(len(faults), 1)
        log(f"patterns {offset + count:6d}: {len(faults) - len(remaining)} detected, "
            f"{len(remaining)} left, {coverage:.2f}% ({time.time() - started:.0f} s)")

    # A stuck scan cell output forces every bit unloaded through it, so the
    # shift finds it once one of those good bits differs from the stuck value
    row_of = dict((instance, row) for row, (_, _, instance, _) in enumerate(cells))
    position_of = dict(((chain, cell), row) for row, (chain, cell, _, _) in enumerate(cells))
    shift_detected = 0
    still = []
    for line, stuck in remaining:
        driver = circuit.lines[line].driver
        if "dff" in driver.kind.lower() and driver.name in row_of:
            chain, cell = cells[row_of[driver.name]][:2]
            rows = [position_of[(chain, upstream)] for upstream in range(cell + 1)]
            differs = np.flatnonzero((responses[rows] != stuck).any(axis=0))
            if len(differs):
                first_detection[(line, stuck)] = int(differs[0])
                shift_detected += 1
                continue
        still.append((line, stuck))
    remaining = still
    if shift_detected:
        log(f"{shift_detected} stuck scan cell outputs without a capture detection are found by the shift")

    # Good-machine unloads for the signature and the cross-check
    signature = None
    if args.unloads:
        write_unloads(args.unloads, responses, cells, args.length, args.patterns)
        log(f"wrote the good-machine unload stream {args.unloads}")
        if args.signature_tool:
            output = subprocess.run([args.signature_tool, args.chains, str(args.length), "0", args.unloads],
                                    check=True, capture_output=True, text=True).stdout
            signature = output.split()[1]
            log(f"expected signature {signature} with group mask 0")

    if args.good_only:
        return 0 if signature or not args.signature_tool else 1
    detected = len(faults) - len(remaining)
    coverage = 100.0 * detected / len(faults)
    elapsed = time.time() - started
    curve = []
    for patterns in sorted(set([p for p in (256, 1024, 4096, 16384) if p <= args.patterns] + [args.patterns])):
        hits = sum(1 for first in first_detection.values() if first < patterns)
        curve.append((patterns, hits, 100.0 * hits / len(faults)))

    groups = collections.defaultdict(list)
    for line, stuck in remaining:
        if line not in cones:
            cones[line] = simulator.cone(line)
        groups[group_of(circuit, line, cones[line][2], cells)].append((sites[line], stuck))

    if args.results:
        summary = [
            ("Netlist", f"sc_cut synthesized by Yosys for IHP SG13G2, {cell_count:,} cells "
                        f"of which {len(cells):,} scan cells"),
            ("Chains", f"{CHAINS}, {min(lengths)} to {max(lengths)} cells, L = {args.length}"),
            ("Seed", "64'h" + "_".join(args.seed[k : k + 4] for k in range(0, len(args.seed), 4))),
            ("Patterns", f"{args.patterns:,}, one capture each"),
            ("Fault universe", f"{2 * len(lines):,} uncollapsed stuck-at faults"
                               + (f", every {args.fault_sample}th simulated" if args.fault_sample > 1 else "")),
            ("Simulated faults", f"{len(faults):,}"),
            ("Detected", f"{detected:,} at the compactor outputs, of which {shift_detected:,} only by the "
                         "shift through a stuck scan cell output"),
            ("Stuck-at coverage", f"{coverage:.2f}%"),
            ("Expected MISR signature, group mask 0", f"64'h{signature}" if signature else "not computed"),
            ("Undetected", f"{len(remaining):,}"),
            ("Run time", f"{elapsed:.0f} s"),
        ]
        write_results(args.results, summary, groups, curve, args)
        log(f"wrote {args.results}")

    log(f"coverage {coverage:.2f}% ({detected} of {len(faults)} faults) in {args.patterns} patterns, "
        f"{elapsed:.0f} s")
    for group, members in sorted(groups.items(), key=lambda item: -len(item[1]))[:12]:
        log(f"  undetected {len(members):5d}  {group}")
    if coverage < args.floor:
        log(f"FAILED: coverage {coverage:.2f}% is below the floor of {args.floor:.2f}%")
        return 1
    log("PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
