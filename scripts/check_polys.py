#!/usr/bin/env python3
# Ring and MISR polynomial check
"""Checks the ring generator and MISR polynomials with galois.

The ring's characteristic polynomial is computed from its 64 x 64 transition
matrix, which is built from the feedback taps, and must be primitive and equal
to the table's value. The MISR polynomial must be primitive. Ring and MISR
sequences computed here must match the C model's command-line tool.

Usage: check_polys.py MODEL_CLI   (run from the repository root)
"""

import re
import subprocess
import sys
from pathlib import Path

import galois
import numpy as np

RING_BITS = 64
MISR_BITS = 64
STEPS = 200

# Values written in the interface specification, section "Ring generator and phase shifter"
SPEC_TAPS = [(43, 10), (27, 17), (53, 25), (57, 29), (25, 36), (35, 48), (43, 60), (13, 62)]
SPEC_INJECTORS = [[16 * k + 3 + 4 * i for i in range(4)] for k in range(4)]
SPEC_RING_POLY = 0x1_0021_2130_6591_1701
# Section "MISR and compare"
SPEC_MISR_POLY = (1 << 64) | (1 << 4) | (1 << 3) | (1 << 1) | 1

# Readable seeds, hashed into states below
SEED_NAMES = ["sequence-seed-first", "sequence-seed-second", "sequence-seed-third"]

GF2 = galois.GF(2)
failures = []


def check(condition, message):
    print(("  ok    " if condition else "  FAIL  ") + message, flush=True)
    if not condition:
        failures.append(message)


def int_list(text, name):
    match = re.search(name + r"\[[^\]]*\]\s*=\s*'\{([^}]*)\}", text)
    if not match:
        sys.exit(f"FAIL: {name} not found in the table package")
    return [int(v) for v in match.group(1).replace("\n", " ").split(",")]


def injector_sets(text):
    match = re.search(r"RING_INJECTOR_MASK\[4\]\s*=\s*'\{([^}]*)\}", text)
    if not match:
        sys.exit("FAIL: RING_INJECTOR_MASK not found in the table package")
    masks = [int(v.strip().split("'h")[1], 16) for v in match.group(1).split(",")]
    return [[b for b in range(RING_BITS) if (m >> b) & 1] for m in masks]


def hex_param(text, name):
    match = re.search(name + r"\s*=\s*\d+'h([0-9a-fA-F_]+)", text)
    if not match:
        sys.exit(f"FAIL: {name} not found")
    return int(match.group(1).replace("_", ""), 16)


def poly_from_int(value):
    degrees = [i for i in range(value.bit_length()) if (value >> i) & 1]
    return galois.Poly.Degrees(degrees)


def poly_to_int(poly):
    value = 0
    for degree, coefficient in zip(poly.degrees, poly.coeffs):
        if int(coefficient):
            value |= 1 << int(degree)
    return value


def seed_value(name):
    value = 0xCBF29CE484222325
    for ch in name.encode():
        value = ((value ^ ch) * 0x100000001B3) & ((1 << 64) - 1)
    return value


def krylov_char_poly(matrix):
    # Solve K c = T^n v for the Krylov matrix K of a start vector; K full rank
    # makes the minimal polynomial of T the characteristic polynomial.
    size = matrix.shape[0]
    start = GF2([1] + [0] * (size - 1))
    columns = [start]
    for _ in range(size):
        columns.append(matrix @ columns[-1])
    krylov = GF2(np.stack(columns[:size], axis=1))
    if np.linalg.matrix_rank(krylov) != size:
        sys.exit("FAIL: Krylov matrix of the ring is singular")
    coefficients = np.linalg.solve(krylov, columns[size])
    degrees = [size] + [i for i in range(size) if int(coefficients[i])]
    return galois.Poly.Degrees(degrees)


def run_cli(cli, *args):
    result = subprocess.run([cli, *map(str, args)], capture_output=True, text=True, check=False)
    if result.returncode != 0:
        sys.exit(f"FAIL: {cli} {' '.join(map(str, args))} exited {result.returncode}")
    return [int(line, 16) for line in result.stdout.split()]


def vector(value, bits):
    return GF2([(value >> i) & 1 for i in range(bits)])


def vector_value(vec):
    return sum(int(b) << i for i, b in enumerate(vec))


def main():
    if len(sys.argv) != 2:
        sys.exit(__doc__)
    cli = sys.argv[1]
    tables = Path("rtl/sc_tables_pkg.sv").read_text()
    package = Path("rtl/sc_pkg.sv").read_text()

    print("check_polys: taps and injectors against the specification")
    sources = int_list(tables, "RING_FEEDBACK_SRC")
    destinations = int_list(tables, "RING_FEEDBACK_DST")
    injectors = injector_sets(tables)
    taps = list(zip(sources, destinations))
    check(sorted(taps) == sorted(SPEC_TAPS), f"feedback taps {taps}")
    check(injectors == SPEC_INJECTORS, f"injectors {injectors}")

    # Build R' = T R + B u from the taps
    transition = np.zeros((RING_BITS, RING_BITS), dtype=int)
    for i in range(RING_BITS):
        transition[i][(i - 1) % RING_BITS] ^= 1
    for src, dst in taps:
        transition[dst][src] ^= 1
    transition = GF2(transition)
    injection = np.zeros((RING_BITS, 4), dtype=int)
    for k, positions in enumerate(injectors):
        for position in positions:
            injection[position][k] = 1
    injection = GF2(injection)

    print("check_polys: ring characteristic polynomial")
    char_poly = krylov_char_poly(transition)
    check(np.all(char_poly(transition, elementwise=False) == 0), "annihilates the transition matrix")
    table_poly = hex_param(tables, "RING_CHAR_POLY")
    check(char_poly.degree == RING_BITS, f"degree {char_poly.degree}")
    check(char_poly.is_primitive(), f"primitive: {char_poly}")
    check(poly_to_int(char_poly) == table_poly, f"equals RING_CHAR_POLY 0x{table_poly:x}")
    check(poly_to_int(char_poly) == SPEC_RING_POLY, "equals the specified polynomial")

    print("check_polys: MISR polynomial")
    misr_poly = poly_from_int(hex_param(package, "MISR_POLY"))
    check(poly_to_int(misr_poly) == SPEC_MISR_POLY, f"MISR_POLY is {misr_poly}")
    check(misr_poly.is_primitive(), "MISR polynomial primitive")

    print("check_polys: ring sequences against the C model")
    for name in SEED_NAMES:
        seed = seed_value(name)
        nibbles = "".join("%x" % ((seed >> (4 * (t % 16))) & 0xF) for t in range(STEPS))
        for label, inputs in (("free running", None), ("injected", nibbles)):
            args = [f"{seed:x}", STEPS] + ([inputs] if inputs else [])
            model = run_cli(cli, "ring", *args)
            state = vector(seed, RING_BITS)
            expected = []
            for t in range(STEPS):
                state = transition @ state
                if inputs:
                    state = state + injection @ vector(int(inputs[t], 16), 4)
                expected.append(vector_value(state))
            check(model == expected, f"ring {label}, seed \"{name}\", {STEPS} steps")
        # Free-running bit 0 obeys the characteristic polynomial
        free = run_cli(cli, "ring", f"{seed:x}", 2 * RING_BITS + 8)
        sequence = GF2([s & 1 for s in free])
        check(galois.berlekamp_massey(sequence) == char_poly,
              f"ring bit 0 recurrence, seed \"{name}\"")

    print("check_polys: MISR sequences against the C model")
    for name in SEED_NAMES:
        seed = seed_value(name)
        data = [(seed >> (8 * (t % 8))) & 0xFF for t in range(STEPS)]
        for label, inputs in (("no inputs", None), ("with inputs", data)):
            text = "".join("%02x" % d for d in inputs) if inputs else None
            model = run_cli(cli, "misr", f"{seed:x}", STEPS, *([text] if text else []))
            state = poly_from_int(seed)
            x = galois.Poly.Degrees([1])
            expected = []
            for t in range(STEPS):
                spread = 0
                if inputs:
                    for k in range(8):
                        spread |= ((inputs[t] >> k) & 1) << (8 * k)
                state = (state * x + poly_from_int(spread)) % misr_poly
                expected.append(poly_to_int(state))
            check(model == expected, f"MISR {label}, seed \"{name}\", {STEPS} steps")

    if failures:
        print(f"check_polys: {len(failures)} checks failed")
        sys.exit(1)
    print("check_polys: all checks passed")


if __name__ == "__main__":
    main()
