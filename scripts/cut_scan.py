#!/usr/bin/env python3
"""Replace the flops of the synthesized circuit under test with scan cells and stitch 128 chains."""

import argparse
import re
import sys

CHAINS = 128
FLOP_CELL = "sg13g2_dfrbpq_1"
SCAN_CELL = "sg13g2_sdfrbpq_1"

CELL_RE = re.compile(r"^  (\S+) (\\\S+ |\S+) \((.*?)\);\n", re.M | re.S)
PIN_RE = re.compile(r"\.(\w+)\((.*?)\)\s*(?:,|$)", re.S)


def natural_key(name):
    """Sort bit indices numerically, so bus[10] follows bus[9]."""
    return [int(part) if part.isdigit() else part for part in re.split(r"(\d+)", name)]


def escaped(net):
    """Net text without padding, keeping the space that ends an escaped name."""
    net = net.strip()
    return net + " " if net.startswith("\\") and " " not in net else net


def flop_name(instance):
    """RTL register bit of a flop instance: strip the escape and the _reg suffix."""
    name = instance.strip().lstrip("\\")
    return name[:-4] if name.endswith("_reg") else name


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", help="synthesized netlist of sc_cut")
    parser.add_argument("scan_netlist", help="stitched netlist to write (module sc_cut_scan)")
    parser.add_argument("chain_file", help="stitching file to write")
    args = parser.parse_args()

    text = open(args.netlist).read()

    # Collect the flops with their pins
    flops = []
    for match in CELL_RE.finditer(text):
        if match.group(1) != FLOP_CELL:
            continue
        pins = dict((pin, escaped(net)) for pin, net in PIN_RE.findall(match.group(3)))
        flops.append((flop_name(match.group(2)), match.group(2), pins, match.span()))
    if not flops:
        print(f"cut_scan: no {FLOP_CELL} in {args.netlist}")
        return 1
    other_flops = set(re.findall(r"^  (sg13g2_\w*(?:df|dl)\w*) ", text, re.M)) - {FLOP_CELL}
    if other_flops:
        print(f"cut_scan: flop cells without a scan replacement: {sorted(other_flops)}")
        return 1

    # Deal the flops, in register and bit order, into chains of consecutive cells
    flops.sort(key=lambda flop: natural_key(flop[0]))
    count = len(flops)
    lengths = [count // CHAINS + (1 if c < count % CHAINS else 0) for c in range(CHAINS)]
    chain_of = {}
    index = 0
    for chain in range(CHAINS):
        for cell in range(lengths[chain]):
            chain_of[flops[index][1]] = (chain, cell)
            index += 1
    print(f"cut_scan: {count} flops on {CHAINS} chains of {min(lengths)} to {max(lengths)} cells")

    # Scan-in net of each cell: the chain input or the previous cell's Q
    q_net = {}
    for name, instance, pins, _ in flops:
        q_net[chain_of[instance]] = pins["Q"]

    def scan_in(chain, cell):
        return f"i_chain_si[{chain}]" if cell == 0 else q_net[(chain, cell - 1)]

    # Rewrite each flop as a scan cell, from the end so the spans stay valid
    out = text
    for name, instance, pins, (start, end) in sorted(flops, key=lambda flop: -flop[3][0]):
        chain, cell = chain_of[instance]
        connections = dict(pins)
        connections["SCD"] = scan_in(chain, cell)
        connections["SCE"] = "i_scan_en"
        body = ",\n".join(f"    .{pin}({net})" for pin, net in sorted(connections.items()))
        out = out[:start] + f"  {SCAN_CELL} {instance} (\n{body}\n  );\n" + out[end:]

    # Add the scan ports and the scan-out assignments
    header = re.search(r"^module sc_cut\((.*?)\);\n", out, re.M | re.S)
    if header is None:
        print("cut_scan: module sc_cut not found")
        return 1
    ports = header.group(1).rstrip() + ", i_scan_en, i_chain_si, o_chain_so"
    declarations = (
        "  input i_scan_en;\n"
        "  wire i_scan_en;\n"
        f"  input [{CHAINS - 1}:0] i_chain_si;\n"
        f"  wire [{CHAINS - 1}:0] i_chain_si;\n"
        f"  output [{CHAINS - 1}:0] o_chain_so;\n"
        f"  wire [{CHAINS - 1}:0] o_chain_so;\n"
    )
    out = out[: header.start()] + f"module sc_cut_scan({ports});\n" + declarations + out[header.end():]
    assigns = "".join(
        f"  assign o_chain_so[{chain}] = {q_net[(chain, lengths[chain] - 1)]};\n" for chain in range(CHAINS)
    )
    end = re.search(r"^endmodule", out, re.M)
    out = out[: end.start()] + assigns + out[end.start():]
    with open(args.scan_netlist, "w") as handle:
        handle.write(out)

    # Stitching file: one line per scan cell, cell 0 at the scan-in end
    with open(args.chain_file, "w") as handle:
        handle.write(f"# chains {CHAINS} flops {count} longest {max(lengths)}\n")
        handle.write("# chain cell instance register\n")
        for name, instance, _, _ in sorted(flops, key=lambda flop: chain_of[flop[1]]):
            chain, cell = chain_of[instance]
            handle.write(f"{chain} {cell} {instance.strip()} {name}\n")
    print(f"cut_scan: wrote {args.scan_netlist} and {args.chain_file}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
