#!/usr/bin/env python3
# Netlist checks of copies, partitions and synchronizers

import argparse
import json
import re
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent

# Generic Yosys cells that pass a bit through, those that invert it, and the
# multiplexers that pass their select input when choosing between 0 and 1
BUFFERS = {"$_BUF_", "$pos", "$buf"}
INVERTERS = {"$_NOT_", "$not"}
MULTIPLEXERS = {"$_MUX_", "$mux"}


def log(message):
    print(f"check_netlist: {message}", flush=True)


class Failure(Exception):
    pass


def bit_names(name, net):
    """Netlist names of the bits of a Yosys JSON net, least significant first."""
    width = len(net["bits"])
    offset = net.get("offset", 0)
    names = []
    for i in range(width):
        index = offset + (width - 1 - i if net.get("upto") else i)
        names.append(name if width == 1 and offset == 0 else f"{name}[{index}]")
    return names


class Design:
    """Flattened design written by Yosys before the names of its nets are purged."""

    def __init__(self, path):
        data = json.loads(Path(path).read_text())
        modules = data.get("modules", {})
        if "sc_top" not in modules:
            raise Failure(f"{path} holds no module sc_top")
        module = modules["sc_top"]
        self.driver = {}
        self.flops = {}
        self.cells = module["cells"]
        for name, cell in self.cells.items():
            directions = cell.get("port_directions", {})
            for port, bits in cell["connections"].items():
                if directions.get(port) == "output":
                    for i, bit in enumerate(bits):
                        self.driver[bit] = (name, port, i)
            if "dff" in cell["type"].lower():
                for i, bit in enumerate(cell["connections"]["Q"]):
                    self.flops[bit] = (name, i)
        self.inputs = set()
        for port in module["ports"].values():
            if port["direction"] == "input":
                self.inputs.update(port["bits"])
        self.aliases = defaultdict(set)
        self.nets = {}
        for name, net in module["netnames"].items():
            if net.get("hide_name"):
                continue
            self.nets[name] = net["bits"]
            for bit, bit_name in zip(net["bits"], bit_names(name, net)):
                self.aliases[bit].add(bit_name)
                self.nets[bit_name] = [bit]
        if not self.flops:
            raise Failure(f"{path} holds no flop")

    def bits(self, name):
        if name not in self.nets:
            raise Failure(f"net {name} not in the design")
        return self.nets[name]

    def label(self, bit):
        names = sorted(self.aliases.get(bit, ()),
                       key=lambda n: (not re.search(r"_r(\[\d+\])?$", n), -n.count("."), len(n), n))
        return names[0] if names else str(bit)

    def trace(self, bit, invert):
        """Flop bit reached through buffers (and inverters if invert), or None."""
        seen = set()
        while isinstance(bit, int) and bit not in seen:
            seen.add(bit)
            if bit in self.flops:
                return bit
            if bit not in self.driver:
                return None
            name, port, index = self.driver[bit]
            cell = self.cells[name]
            connections = cell["connections"]
            if cell["type"] in BUFFERS or (invert and cell["type"] in INVERTERS):
                bit = connections["A"][index]
            elif cell["type"] in MULTIPLEXERS and (connections["A"][index], connections["B"][index]) == ("0", "1"):
                bit = connections["S"][0]
            else:
                return None
        return None

    def cone(self, bits):
        """Flop bits in the combinational fan-in of bits."""
        found = set()
        seen = set()
        stack = [b for b in bits if isinstance(b, int)]
        while stack:
            bit = stack.pop()
            if bit in seen:
                continue
            seen.add(bit)
            if bit in self.flops:
                found.add(bit)
                continue
            if bit not in self.driver:
                continue
            cell = self.cells[self.driver[bit][0]]
            directions = cell.get("port_directions", {})
            for port, port_bits in cell["connections"].items():
                if directions.get(port) == "input":
                    stack.extend(b for b in port_bits if isinstance(b, int))
        return found


def read_liberty(paths):
    """Output pins and sequential flag of every library cell."""
    outputs = defaultdict(set)
    sequential = set()
    for path in paths:
        cell = None
        pin = None
        for line in Path(path).read_text().splitlines():
            match = re.match(r"\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)", line)
            if match:
                cell = match.group(1)
                continue
            match = re.match(r"\s*(pin|bus)\s*\(\s*\"?([\w$]+)", line)
            if match:
                pin = match.group(2)
                continue
            if cell and (re.match(r"\s*(ff|latch|ff_bank|statetable|memory)\s*\(", line) or
                         re.match(r"\s*clock\s*:\s*\"?true", line)):
                sequential.add(cell)
            match = re.match(r"\s*direction\s*:\s*\"?(\w+)", line)
            if match and cell and pin and match.group(1) == "output":
                outputs[cell].add(pin)
    if not outputs:
        raise Failure("no output pin in the liberty files")
    return outputs, sequential


class Netlist:
    """Structural Verilog of sc_top mapped to library cells."""

    TOKEN = re.compile(r"\\\S+|[A-Za-z_][\w$]*|\d+'[bhd][0-9a-fA-FxXzZ_]+|\[\s*\d+\s*(?::\s*\d+\s*)?\]|[{},]")

    def __init__(self, path, outputs, sequential):
        text = Path(path).read_text()
        body = re.search(r"^module sc_top\b.*?^endmodule", text, re.MULTILINE | re.DOTALL)
        if not body:
            raise Failure(f"{path} holds no module sc_top")
        self.width = {}
        self.driver = {}
        self.cells = {}
        self.flops = {}
        self.stops = set()
        statements = re.sub(r"\(\*.*?\*\)", " ", body.group(0), flags=re.DOTALL).split(";")
        for statement in statements[1:]:
            statement = " ".join(statement.split())
            if not statement or statement == "endmodule":
                continue
            match = re.fullmatch(r"(input|output|inout|wire|reg)\s*(\[\s*(-?\d+)\s*:\s*(-?\d+)\s*\])?\s*(\\\S+|[\w$]+)",
                                 statement)
            if match:
                name = match.group(5).lstrip("\\")
                if match.group(2):
                    high, low = int(match.group(3)), int(match.group(4))
                    self.width[name] = list(range(min(high, low), max(high, low) + 1))
                else:
                    self.width.setdefault(name, None)
                continue
            match = re.fullmatch(r"assign (.+?) = (.+)", statement)
            if match:
                left = self.parse(match.group(1))
                right = self.parse(match.group(2))
                if len(left) != len(right):
                    raise Failure(f"unparsed assignment: {statement[:120]}")
                for target, source in zip(left, right):
                    self.driver[target] = ("assign", source)
                continue
            match = re.fullmatch(r"([\w$]+)\s+(\\\S+|[\w$]+)\s*\((.*)\)", statement)
            if not match or match.group(1) not in outputs:
                raise Failure(f"unparsed statement: {statement[:120]}")
            cell_type, name = match.group(1), match.group(2).lstrip("\\")
            pins = {}
            for pin, expression in re.findall(r"\.(\w+)\s*\(([^()]*)\)", match.group(3)):
                pins[pin] = self.parse(expression)
            self.cells[name] = (cell_type, pins)
            for pin, bits in pins.items():
                if pin in outputs[cell_type]:
                    for bit in bits:
                        self.driver[bit] = (name, pin)
            if cell_type in sequential:
                self.stops.add(name)
                if "D" in pins and "Q" in pins:
                    self.flops[name] = pins
        if not self.flops:
            raise Failure(f"{path} holds no flop")

    def expand(self, name):
        indices = self.width.get(name)
        return [name] if indices is None else [f"{name}[{i}]" for i in indices]

    def parse(self, expression):
        """Bits of a net expression, least significant first."""
        tokens = self.TOKEN.findall(expression)
        if "".join("".join(tokens).split()) != "".join(expression.split()):
            raise Failure(f"unparsed net expression: {expression[:120]}")
        parts = []
        i = 0
        while i < len(tokens):
            token = tokens[i]
            if token in "{},":
                i += 1
                continue
            if "'" in token:
                size = int(token.split("'")[0])
                parts.append([f"const:{token}"] * size)
                i += 1
                continue
            name = token.lstrip("\\")
            if i + 1 < len(tokens) and tokens[i + 1].startswith("["):
                bounds = [int(b) for b in tokens[i + 1].strip("[] ").split(":")]
                high, low = bounds[0], bounds[-1]
                step = -1 if high >= low else 1
                parts.append([f"{name}[{b}]" for b in range(high, low + step, step)])
                i += 2
            else:
                parts.append(list(reversed(self.expand(name))))
                i += 1
        bits = [bit for part in parts for bit in part]
        return list(reversed(bits))

    def cone(self, bits):
        """Flops in the combinational fan-in of bits."""
        found = set()
        seen = set()
        stack = list(bits)
        while stack:
            bit = stack.pop()
            if bit in seen:
                continue
            seen.add(bit)
            source = self.driver.get(bit)
            if source is None:
                continue
            if source[0] == "assign":
                stack.append(source[1])
                continue
            name = source[0]
            if name in self.stops:
                if name in self.flops:
                    found.add(name)
                continue
            cell_type, pins = self.cells[name]
            for pin, pin_bits in pins.items():
                if pin != source[1]:
                    stack.extend(pin_bits)
        return found


def flop_key(name):
    """Net name that a flop instance was named after."""
    return re.sub(r"(_reg|\$_\w+_)$", "", name)


class Checker:

    def __init__(self, design, netlist):
        self.design = design
        self.netlist = netlist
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
    parser = argparse.ArgumentParser(description="Netlist checks of copies, partitions and synchronizers")
    parser.add_argument("--design", required=True, help="Yosys JSON of the flattened design")
    parser.add_argument("--netlist", help="mapped netlist written from that design")
    parser.add_argument("--liberty", action="append", default=[])
    parser.add_argument("--copies", default=str(ROOT / "syn" / "copies.txt"))
    parser.add_argument("--table", default=str(ROOT / "rtl" / "sc_fdm_table_pkg.sv"))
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
        checker = Checker(design, netlist)
        log("checking the copies")
        checker.copies(args.copies)
        log("checking the fault detection partitions")
        checker.partitions(args.table)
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
