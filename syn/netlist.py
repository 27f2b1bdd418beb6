# Readers of the Yosys design, liberty files and mapped netlist

import json
import re
from collections import defaultdict
from pathlib import Path

# Generic Yosys cells that pass a bit through, those that invert it, and the
# multiplexers that pass their select input when choosing between 0 and 1
BUFFERS = {"$_BUF_", "$pos", "$buf"}
INVERTERS = {"$_NOT_", "$not"}
MULTIPLEXERS = {"$_MUX_", "$mux"}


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
        self.names = {}
        for name, net in module["netnames"].items():
            if net.get("hide_name"):
                continue
            self.nets[name] = net["bits"]
            self.names[name] = bit_names(name, net)
            for bit, bit_name in zip(net["bits"], self.names[name]):
                self.aliases[bit].add(bit_name)
                self.nets[bit_name] = [bit]
        if not self.flops:
            raise Failure(f"{path} holds no flop")

    def bits(self, name):
        if name not in self.nets:
            raise Failure(f"net {name} not in the design")
        return self.nets[name]

    def members(self, reference):
        """Bit names and bits of a net, of one bit [i] or of a range [high:low]."""
        if reference in self.names:
            return list(zip(self.names[reference], self.nets[reference]))
        if reference in self.nets:
            return [(reference, self.nets[reference][0])]
        match = re.fullmatch(r"(.+)\[(\d+):(\d+)\]", reference)
        if not match or int(match.group(2)) < int(match.group(3)):
            raise Failure(f"net {reference} not in the design")
        base, high, low = match.group(1), int(match.group(2)), int(match.group(3))
        names = [f"{base}[{i}]" for i in range(low, high + 1)]
        missing = [name for name in names if name not in self.nets]
        if missing:
            raise Failure(f"net {reference} not in the design, no bit {missing[0]}")
        return [(name, self.nets[name][0]) for name in names]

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
