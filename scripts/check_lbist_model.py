#!/usr/bin/env python3
# LBIST session signatures against the C model
"""Runs short LBIST sessions in a plain Python reference and in the C model.

The reference follows the interface specification (sections "LBIST manager",
"Ring generator and phase shifter", "Unload, mask and compactor" and "MISR and
compare") cell by cell, with the capture function of the model's CUT. Only the
phase-shifter rows are read, from rtl/sc_tables_pkg.sv. Unknown cells are None,
enter the MISR as 0 and are counted as leaks, as the C model does. Every case
must give the same windows, checkpoints, signature, leak count and loaded cells.

Usage: check_lbist_model.py TEST_LBIST_MODEL   (run from the repository root)
"""

import re
import subprocess
import sys
from pathlib import Path

CHAINS = 128
MASK64 = (1 << 64) - 1
WINDOW = 256
RIGHT_OFFSET = 1
OTHER_OFFSET = 37

# Section "Ring generator and phase shifter"
TAPS = [(43, 10), (27, 17), (53, 25), (57, 29), (25, 36), (35, 48), (43, 60), (13, 62)]
# Section "Unload, mask and compactor"
COLUMNS = [v for v in range(256) if bin(v).count("1") % 2 == 1][:CHAINS]


def ps_rows():
    text = Path("rtl/sc_tables_pkg.sv").read_text()
    block = re.search(r"PS_ROW\[PS_OUTPUT_COUNT\]\s*=\s*'\{([^}]*)\}", text)
    if not block:
        sys.exit("FAIL: PS_ROW not found in rtl/sc_tables_pkg.sv")
    return [int(v, 16) for v in re.findall(r"64'h([0-9a-fA-F_]+)", block.group(1))]


ROWS = ps_rows()


def ring_step(ring):
    nxt = ((ring << 1) | (ring >> 63)) & MASK64
    for src, dst in TAPS:
        nxt ^= ((ring >> src) & 1) << dst
    return nxt


def misr_step(misr, outputs):
    nxt = (misr << 1) & MASK64
    if misr >> 63:
        nxt ^= 0b11011
    for k in range(8):
        nxt ^= ((outputs >> k) & 1) << (8 * k)
    return nxt


def capture(chains, lengths, x_cells, defects):
    def held(c, i):
        return chains[c][i] if i < lengths[c] else 0

    captured = []
    for c in range(CHAINS):
        cells = []
        for i in range(lengths[c]):
            right = held((c + RIGHT_OFFSET) % CHAINS, i + 1)
            other = held((c + OTHER_OFFSET) % CHAINS, i)
            if right == 0 or other == 0:
                product = 0
            elif right is None or other is None:
                product = None
            else:
                product = 1
            self_value = chains[c][i]
            value = None if self_value is None or product is None else self_value ^ product
            if (c, i) in x_cells:
                value = None
            if (c, i) in defects:
                value = defects[(c, i)]
            cells.append(value)
        captured.append(cells)
    return captured


def session(case):
    """Results of one session, in the C runner's output format."""
    length, patterns, mask, run = case["len"], case["patterns"], case["mask"], case["run"]
    lengths = case["chains"]
    chains = [[None] * lengths[c] for c in range(CHAINS)]
    ring, misr, leak = case["seed"], 0, 0
    checkpoints = []
    loaded = None
    for p in range(patterns + 1):
        for j in range(length):
            outputs = 0
            for c in range(CHAINS):
                bit = chains[c][-1] if j < lengths[c] else 0
                if p == 0 or (mask >> (c // 8)) & 1:
                    bit = 0
                if bit is None:
                    leak += 1
                elif bit:
                    outputs ^= COLUMNS[c]
            if p > 0:
                misr = misr_step(misr, outputs)
            for c in range(CHAINS):
                chains[c] = [bin(ring & ROWS[c]).count("1") & 1] + chains[c][:-1]
            ring = ring_step(ring)
        if p > 0 and (p - 1) % WINDOW == WINDOW - 1:
            checkpoints.append(misr)
        if p == patterns:
            break
        if p == case.get("load"):
            loaded = [["-" if i >= length else str(chains[c][i]) for i in range(lengths[c])]
                      for c in range(CHAINS)]
        defects = dict(case.get("defect", {}))
        for chain, cell, value, first, last, runs in case.get("window", []):
            if first <= p <= last and (runs >> run) & 1 and cell < lengths[chain]:
                defects[(chain, cell)] = value
        chains = capture(chains, lengths, set(case.get("x", [])), defects)
    if patterns % WINDOW:
        checkpoints.append(misr)
    lines = [f"windows {len(checkpoints)}"]
    lines += [f"checkpoint {w} {v:016x}" for w, v in enumerate(checkpoints)]
    lines += [f"signature {misr:016x}", f"xleak {leak}"]
    if loaded is not None:
        lines += [f"load {case['load']} {c} " + "".join(loaded[c]) for c in range(CHAINS)]
    return lines


def c_model(binary, case):
    args = [binary, "session", f"seed={case['seed']:x}", f"patterns={case['patterns']}",
            f"len={case['len']}", f"mask={case['mask']:x}", f"run={case['run']}",
            f"double={case.get('double', 0)}", "chains=" + ",".join(map(str, case["chains"]))]
    if "load" in case:
        args.append(f"load={case['load']}")
    if case.get("x"):
        args.append("x=" + ",".join(f"{c}.{i}" for c, i in case["x"]))
    if case.get("defect"):
        args.append("defect=" + ",".join(f"{c}.{i}.{v}" for (c, i), v in case["defect"].items()))
    if case.get("window"):
        args.append("window=" + ",".join(".".join(map(str, w)) for w in case["window"]))
    result = subprocess.run(args, capture_output=True, text=True, check=False)
    if result.returncode != 0:
        sys.exit(f"FAIL: {' '.join(args)} exited {result.returncode}: {result.stderr}")
    return result.stdout.split("\n")[:-1]


def cases():
    uneven = [(3, 5, 7, 5, 4, 5, 5, 6)[c % 8] for c in range(CHAINS)]
    short = [1 + (c * 7) % 4 for c in range(CHAINS)]
    return [
        ("equal chains, no mask", dict(seed=0x5C1ACCA1B15700D1, patterns=5, len=8, mask=0,
                                      run=0, chains=[8] * CHAINS, load=2)),
        ("uneven chains, long ones masked, X and defects",
         dict(seed=0x0123456789ABCDEF, patterns=300, len=5, mask=1 << 3, run=0,
              chains=[uneven[c] if c // 8 == 3 else min(uneven[c], 5) for c in range(CHAINS)],
              load=1, x=[(26, 1), (30, 4)], defect={(12, 0): 1, (99, 4): 0},
              window=[(50, 2, 1, 100, 280, 1)])),
        ("uneven chains, leaks counted", dict(seed=0xFEDCBA9876543210, patterns=40, len=5,
                                              mask=0x00F0, run=0, chains=uneven, load=0)),
        ("three windows, short chains", dict(seed=0x1, patterns=513, len=3, mask=0xA5A5, run=1,
                                            chains=short, window=[(64, 0, 0, 256, 511, 2),
                                                                  (65, 1, 1, 0, 600, 1)])),
        ("one cell per load, double pulse", dict(seed=0xA5A5A5A5A5A5A5A5, patterns=40, len=1,
                                                 mask=0, run=0, double=1, chains=[1] * CHAINS,
                                                 load=39)),
        ("two full windows", dict(seed=0x9E3779B97F4A7C15, patterns=512, len=4, mask=0x8001,
                                  run=0, chains=[4] * CHAINS, x=[(0, 2), (127, 3)],
                                  window=[(20, 3, 0, 255, 256, 1)])),
    ]


def main():
    if len(sys.argv) != 2:
        sys.exit(__doc__)
    failures = 0
    for name, case in cases():
        expected = session(case)
        model = c_model(sys.argv[1], case)
        same = expected == model
        summary = ", ".join(line for line in expected if not line.startswith("load"))
        print(f"  {'ok  ' if same else 'FAIL'}  {name}: {summary}", flush=True)
        if not same:
            failures += 1
            for want, got in zip(expected, model):
                if want != got:
                    print(f"        reference {want}\n        C model   {got}")
                    break
            if len(expected) != len(model):
                print(f"        {len(expected)} lines against {len(model)}")
    print(f"check_lbist_model: {len(cases()) - failures} passed, {failures} failed")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
