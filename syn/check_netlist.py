#!/usr/bin/env python3
# Netlist checks of copies, partitions, parity groups and synchronizers

import argparse
import ast
import re
import sys
from collections import Counter, defaultdict
from pathlib import Path

from netlist import Design, Failure, Netlist, flop_key, read_liberty

ROOT = Path(__file__).resolve().parent.parent

# Flops named as parity bits: parity_r and any *_parity_r, not *_error_r
PARITY_FLOP = re.compile(r"(^|[._])parity_r(\[\d+\])?$")
LOOP = re.compile(r"(\w+)=(\d+)\.\.(\d+)")


def log(message):
    print(f"check_netlist: {message}", flush=True)


def evaluate(expression, variable, value):
    """Value of an integer expression of the loop variable."""
    operators = {ast.Add: lambda a, b: a + b, ast.Sub: lambda a, b: a - b, ast.Mult: lambda a, b: a * b}

    def walk(node):
        if isinstance(node, ast.Constant) and type(node.value) is int:
            return node.value
        if isinstance(node, ast.Name) and node.id == variable:
            return value
        if isinstance(node, ast.BinOp) and type(node.op) in operators:
            return operators[type(node.op)](walk(node.left), walk(node.right))
        raise Failure(f"expression {{{expression}}} not understood")

    try:
        tree = ast.parse(expression, mode="eval")
    except SyntaxError:
        raise Failure(f"expression {{{expression}}} not understood") from None
    return walk(tree.body)


def read_groups(path):
    """Name, parity flop and registers of every parity group of a list."""
    groups = []
    for line in Path(path).read_text().splitlines():
        line = line.split("#")[0].strip()
        if not line:
            continue
        fields = line.split()

        # Repeat a line that begins with a loop for each value of its variable
        variable, values = None, [None]
        loop = LOOP.fullmatch(fields[0])
        if loop:
            variable, first, last = loop.group(1), int(loop.group(2)), int(loop.group(3))
            if last < first:
                raise Failure(f"empty loop in {path}: {line}")
            values = range(first, last + 1)
            fields = fields[1:]
        if len(fields) < 3:
            raise Failure(f"unparsed line in {path}: {line}")
        for value in values:
            expanded = [re.sub(r"\{([^{}]*)\}", lambda m: str(evaluate(m.group(1), variable, value)), field)
                        for field in fields]
            if any(re.search(r"[{}]", field) for field in expanded):
                raise Failure(f"unparsed line in {path}: {line}")
            groups.append((expanded[0], expanded[1], expanded[2:]))
    if not groups:
        raise Failure(f"no parity group listed in {path}")

    # Refuse a group name or a parity flop listed twice
    for what, index in (("group", 0), ("parity flop", 1)):
        counts = Counter(group[index] for group in groups)
        twice = sorted(name for name, count in counts.items() if count > 1)
        if twice:
            raise Failure(f"{what} listed twice in {path}: {', '.join(twice)}")
    return groups


def compact(names):
    """Bit names with the runs of indices of one net written as ranges."""
    indices = defaultdict(list)
    single = []
    for name in names:
        match = re.fullmatch(r"(.+)\[(\d+)\]", name)
        if match:
            indices[match.group(1)].append(int(match.group(2)))
        else:
            single.append(name)
    parts = []
    for base, values in sorted(indices.items()):
        values.sort(reverse=True)
        runs = [[values[0], values[0]]]
        for value in values[1:]:
            if value == runs[-1][1] - 1:
                runs[-1][1] = value
            else:
                runs.append([value, value])
        parts += [f"{base}[{high}]" if high == low else f"{base}[{high}:{low}]" for high, low in runs]
    return ", ".join(sorted(single) + parts)


class Checker:

    def __init__(self, design, netlist, names=None):
        self.design = design
        self.netlist = netlist
        self.names = names
        self.errors = []
        self.by_name = defaultdict(set)
        if netlist:
            for name, pins in netlist.flops.items():
                self.by_name[flop_key(name)].add(name)
                for bit in pins["Q"]:
                    self.by_name[bit].add(name)

    def error(self, message):
        self.errors.append(message)
        print(f"  FAIL {message}", flush=True)

    def members(self, reference):
        """Bits of a register, named in the design or through another name of its net.

        The layout flow purges the names of its modules before it flattens, so
        a register that drives an output keeps only the port's name. The
        design of make synth keeps every name and gives the others.
        """
        try:
            return self.design.members(reference)
        except Failure:
            if self.names is None:
                raise
        found = []
        for label, bit in self.names.members(reference):
            aliases = sorted(name for name in self.names.aliases.get(bit, ()) if name in self.design.nets)
            if not aliases:
                raise Failure(f"net {label} not in the design under any of its names")
            found.append((label, self.design.nets[aliases[0]][0]))
        return found

    def gate_flop(self, bit):
        """Netlist flop of a design flop bit, found through the names of its net."""
        found = set()
        for name in self.design.aliases.get(bit, ()):
            found |= self.by_name.get(name, set())
        if len(found) > 1:
            self.error(f"{self.design.label(bit)} matches several netlist flops: {', '.join(sorted(found))}")
            return None
        return next(iter(found), None)

    def partitions(self, table):
        """Every partition bit a flop of its own, reaching the partition check."""
        text = Path(table).read_text()
        count = re.search(r"NUM_PARTITIONS\s*=\s*(\d+)", text)
        parts = re.findall(r"localparam int unsigned PART_(\w+)\s*=\s*(\d+);", text)
        if not count or len(parts) != int(count.group(1)) or not parts:
            raise Failure(f"partition list of {table} not understood")
        legal = self.design.bits("u_fdm.legal")
        illegal = self.design.bits("u_fdm.illegal_r")
        instances = {}
        for name, bits in self.design.nets.items():
            match = re.fullmatch(r"u_fdm\.(\w+)\.o_legal", name)
            if match and len(bits) == 1:
                instances[bits[0]] = match.group(1)
        owner = {}
        pairs = []
        total = 0
        for part, index in parts:
            index = int(index)
            instance = instances.get(legal[index])
            if instance is None:
                self.error(f"partition {part}: no check instance drives u_fdm.legal[{index}]")
                continue
            value = self.design.bits(f"u_fdm.{instance}.i_value")
            direct = {}
            computed = []
            for position, bit in enumerate(value):
                flop = self.design.trace(bit, invert=True)
                if flop is None:
                    computed.append(position)
                elif flop in direct:
                    self.error(f"partition {part}: bits {direct[flop]} and {position} are one flop, "
                               f"{self.design.label(flop)}")
                else:
                    direct[flop] = position
            for flop, position in direct.items():
                if flop in owner and owner[flop][0] != part:
                    pairs.append(f"{owner[flop][0]} bit {owner[flop][1]} and {part} bit {position}")
                owner[flop] = (part, position)
            flops = set(direct) | self.design.cone([value[p] for p in computed])
            total += len(value)
            read = "no netlist"
            if self.netlist:
                read = f"{self.reach(f'partition {part}', flops, illegal[index], every=False)} read by the check"
            print(f"  {part:14} {len(value):2} bits, {len(direct):2} flops, "
                  f"{len(computed):2} bits of logic, {len(flops):2} flops in all, {read}", flush=True)
        for text in pairs:
            print(f"  note: one flop shared by partitions, {text}", flush=True)
        log(f"{len(parts)} partitions, {total} bits")

    def reach(self, what, flops, sink, every):
        """Design flops present as distinct netlist flops, read by the check flop.

        A copy and its flop must both reach the check flop. A partition check
        reads only the flops that its list of values constrains, so it must
        read at least one.
        """
        sink_flop = self.gate_flop(sink)
        if sink_flop is None:
            self.error(f"{what}: check flop {self.design.label(sink)} not in the netlist")
            return 0
        cone = self.netlist.cone(self.netlist.flops[sink_flop]["D"])
        seen = {}
        for flop in sorted(flops):
            gate = self.gate_flop(flop)
            label = self.design.label(flop)
            if gate is None:
                self.error(f"{what}: flop {label} not in the netlist")
            elif gate in seen:
                self.error(f"{what}: flops {seen[gate]} and {label} are one netlist flop, {gate}")
            else:
                seen[gate] = label
        read = [gate for gate in seen if gate in cone]
        if every and len(read) != len(seen):
            missed = sorted(seen[gate] for gate in seen if gate not in cone)
            self.error(f"{what}: {', '.join(missed)} not read by {sink_flop}")
        elif not read:
            self.error(f"{what}: {sink_flop} reads none of its flops")
        return len(read)

    def copies(self, path):
        """Each comparison of a flop with its copy reading two flops, up to its check flop."""
        count = 0
        for line in Path(path).read_text().splitlines():
            line = line.split("#")[0].strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) != 4:
                raise Failure(f"unparsed line in {path}: {line}")
            output, sink, first, second = fields
            count += 1
            sink_bits = self.design.bits(sink)
            if len(sink_bits) != 1 or sink_bits[0] not in self.design.flops:
                raise Failure(f"check flop {sink} not in the design")

            # Find the two flops from the comparison, because the flow may
            # keep only the port names of a flop that leaves its module
            compare = self.design.bits(output)
            if not all(isinstance(bit, int) for bit in compare):
                self.error(f"{output} is the constant {''.join(reversed(compare))}")
                continue
            flops = self.design.cone(compare)
            labels = ", ".join(sorted(self.design.label(flop) for flop in flops)) or "none"
            if len(flops) != 2:
                self.error(f"{output} reads {len(flops)} flops, not {first} and {second}: {labels}")
                continue
            for name in (first, second):
                bits = self.design.nets.get(name)
                if bits and self.design.trace(bits[0], invert=False) not in flops:
                    self.error(f"{output} does not read {name}")
            print(f"  {output} compares {labels}", flush=True)
            if self.netlist:
                self.reach(f"copy {second}", flops, sink_bits[0], every=True)
        if count == 0:
            raise Failure(f"no copy listed in {path}")
        log(f"{count} copies")

    def parity(self, path):
        """No flop holding an even number of the bits of a parity group.

        The check of a group compares the parity of its registers with its
        parity flop, so the parity flop counts as a bit of the group. A flip
        of a flop that holds an even number of these bits leaves the
        comparison unchanged.
        """
        design = self.design
        groups = read_groups(path)

        # Match every flop named as a parity bit with its group
        named = {bit for bit in design.flops
                 if any(PARITY_FLOP.search(name) for name in design.aliases.get(bit, ()))}
        listed = set()
        for name, parity, _ in groups:
            members = self.members(parity)
            if len(members) != 1:
                raise Failure(f"parity group {name}: parity flop {parity} has {len(members)} bits")
            if members[0][1] not in design.flops:
                self.error(f"parity group {name}: parity bit {parity} is not a flop")
            listed.add(members[0][1])
        for bit in sorted(named - listed, key=design.label):
            self.error(f"parity flop {design.label(bit)} is in no listed group")

        total = 0
        for name, parity, registers in groups:

            # Take the bits of the group, the parity flop first
            members = self.members(parity)
            for register in registers:
                members += self.members(register)
            counts = Counter(label for label, _ in members)
            twice = sorted(label for label, count in counts.items() if count > 1)
            if twice:
                raise Failure(f"parity group {name}: {compact(twice)} listed twice")

            # Count the bits of the group that each design flop holds
            held = defaultdict(list)
            constants = []
            for label, bit in members:
                if bit in design.flops:
                    held[bit].append(label)
                elif bit in ("0", "1"):
                    constants.append(label)
                else:
                    self.error(f"parity group {name}: {label} is neither a flop nor a constant")
            reported = set()
            for bit, labels in sorted(held.items(), key=lambda item: design.label(item[0])):
                if len(labels) % 2 == 0:
                    self.error(f"parity group {name}: flop {design.label(bit)} holds {len(labels)} bits, "
                               f"{compact(labels)}")
                    reported.add(frozenset(labels))

            # Count them again for each netlist flop
            gates = defaultdict(list)
            if self.netlist:
                for bit, labels in sorted(held.items(), key=lambda item: design.label(item[0])):
                    gate = self.gate_flop(bit)
                    if gate is None:
                        self.error(f"parity group {name}: flop {design.label(bit)} not in the netlist")
                    else:
                        gates[gate].extend(labels)
                for gate, labels in sorted(gates.items()):
                    if len(labels) % 2 == 0 and frozenset(labels) not in reported:
                        self.error(f"parity group {name}: netlist flop {gate} holds {len(labels)} bits, "
                                   f"{compact(labels)}")
            total += len(members) - 1
            read = f"{len(gates):3} netlist flops" if self.netlist else "no netlist"
            print(f"  {name:32} {len(members) - 1:3} bits, {len(held):3} flops, {read}", flush=True)
            if constants:
                print(f"  note: {name}: {compact(constants)} constant in the design, "
                      f"not counted because a constant cannot flip", flush=True)
        log(f"{len(groups)} parity groups, {total} bits")

    def synchronizers(self):
        """First stage of every synchronizer fed by a flop, a constant or an input."""
        design = self.design
        stages = defaultdict(list)
        for bit, (name, index) in design.flops.items():
            sources = design.cells[name].get("attributes", {}).get("src", "").split("|")
            kinds = {Path(source.split(":")[0]).name for source in sources} & {"sc_sync.sv", "sc_sync_rst.sv"}
            if len(kinds) != 1:
                continue
            kind = kinds.pop()
            data = design.cells[name]["connections"]["D"][index]

            # Take the instance from the names of the flop's output. The first
            # stage of sc_sync loads i_d, and that of sc_sync_rst is first_r.
            instances = set()
            for alias in design.aliases.get(bit, ()):
                instance, _, local = alias.rpartition(".")
                if kind == "sc_sync.sv" and data in design.nets.get(f"{instance}.i_d", []):
                    instances.add(instance)
                elif kind == "sc_sync_rst.sv" and local == "first_r":
                    instances.add(instance)
            if len(instances) > 1:
                print(f"  note: one flop is the first stage of {', '.join(sorted(instances))}", flush=True)
            for instance in instances:
                stages[(kind, instance)].append((bit, data))
        kinds = {kind for kind, _ in stages}
        if kinds != {"sc_sync.sv", "sc_sync_rst.sv"}:
            raise Failure("no first stage of sc_sync or of sc_sync_rst found")
        for (kind, instance), flops in sorted(stages.items()):
            sources = []
            for bit, data in flops:
                if data in ("0", "1"):
                    sources.append(f"constant {data}")
                    continue
                source = design.trace(data, invert=False)
                if source is not None:
                    sources.append(design.label(source))
                elif data in design.inputs:
                    sources.append(f"input {design.label(data)}")
                else:
                    cell = design.cells[design.driver[data][0]] if data in design.driver else None
                    what = cell["type"] if cell else "nothing"
                    inputs = sorted(design.label(b) for b in design.cone([data]))
                    self.error(f"{instance}: first stage {design.label(bit)} fed by a {what} cell, "
                               f"from {', '.join(inputs[:6]) or 'no flop'}")
                    sources.append("logic")
            shown = ", ".join(sorted(set(sources))[:3]) + (", ..." if len(set(sources)) > 3 else "")
            print(f"  {instance} ({Path(kind).stem}): {len(flops)} bits from {shown}", flush=True)
        log(f"{len(stages)} synchronizers")


def main():
    parser = argparse.ArgumentParser(
        description="Netlist checks of copies, partitions, parity groups and synchronizers")
    parser.add_argument("--design", required=True, help="Yosys JSON of the flattened design")
    parser.add_argument("--netlist", help="mapped netlist written from that design")
    parser.add_argument("--liberty", action="append", default=[])
    parser.add_argument("--copies", default=str(ROOT / "syn" / "copies.txt"))
    parser.add_argument("--parity", default=str(ROOT / "syn" / "parity.txt"))
    parser.add_argument("--table", default=str(ROOT / "rtl" / "sc_fdm_table_pkg.sv"))
    parser.add_argument("--names", help="design of make synth, for the other names of a register's net")
    args = parser.parse_args()

    try:
        log(f"reading {args.design}")
        design = Design(args.design)
        netlist = None
        if args.netlist:
            log(f"reading {args.netlist}")
            outputs, sequential = read_liberty(args.liberty)
            netlist = Netlist(args.netlist, outputs, sequential)
            log(f"{len(netlist.cells)} cells, {len(netlist.flops)} flops")
        names = None
        if args.names:
            log(f"reading {args.names} for the names of the registers")
            names = Design(args.names)
        checker = Checker(design, netlist, names)
        log("checking the copies")
        checker.copies(args.copies)
        log("checking the fault detection partitions")
        checker.partitions(args.table)
        log("checking the parity groups")
        checker.parity(args.parity)
        log("checking the synchronizers")
        checker.synchronizers()
    except (Failure, OSError, ValueError, KeyError, IndexError) as problem:
        log(f"FAIL {problem}")
        return 1
    if checker.errors:
        log(f"FAIL, {len(checker.errors)} problems")
        return 1
    log("passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
