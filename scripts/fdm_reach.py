#!/usr/bin/env python3
"""Reachable values of the fault detection partitions."""

import argparse
import concurrent.futures
import hashlib
import json
import os
import re
import shutil
import subprocess
import sys
import textwrap
import time
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
RTL = ROOT / "rtl"
TABLE = RTL / "sc_fdm_table_pkg.sv"

COMMON_FILES = ["sc_pkg.sv", "sc_lbist_pkg.sv", "sc_fdm_pkg.sv"]
UNIT_FILES = {
    "sc_lpct_rx": ["sc_crc16.sv", "sc_lpct_rx.sv"],
    "sc_lpct_seq": ["sc_crc16.sv", "sc_lpct_seq.sv"],
    "sc_lpct_ctl": ["sc_lpct_ctl.sv"],
    "sc_lpct_regs": ["sc_lpct_regs.sv"],
    "sc_lpct_src": ["sc_lpct_src.sv"],
    "sc_lpct_slice": ["sc_lpct_slice.sv"],
    "sc_occ": ["sc_occ.sv"],
    "sc_cwdec": ["sc_cwdec_dict.sv", "sc_cwdec.sv"],
    "sc_lbist_seq": ["sc_lbist_seq_abort.sv", "sc_lbist_seq_load.sv", "sc_lbist_seq.sv"],
    "sc_lbist_regs": ["sc_apb_pkg.sv", "sc_lbist_table.sv", "sc_lbist_config.sv", "sc_lbist_regs.sv"],
    "sc_mbist_ctl": ["sc_mbist_pkg.sv", "sc_mbist_bira_pkg.sv", "sc_mbist_fuse_pkg.sv",
                     "sc_mbist_seq_pkg.sv", "sc_mbist_regs_pkg.sv", "sc_mbist_ctl_pkg.sv",
                     "sc_mbist_ctl.sv"],
    "sc_mbist_seq": ["sc_mbist_pkg.sv", "sc_mbist_seq_pkg.sv", "sc_mbist_seq.sv"],
    "sc_mbist_bira": ["sc_mbist_pkg.sv", "sc_mbist_bira_pkg.sv", "sc_mbist_bira_sub.sv",
                      "sc_mbist_bira.sv"],
    "sc_mbist_fuse": ["sc_mbist_pkg.sv", "sc_mbist_fuse_pkg.sv", "sc_crc16.sv", "sc_mbist_fuse.sv"],
    "sc_mbist_regs": ["sc_apb_pkg.sv", "sc_mbist_pkg.sv", "sc_mbist_regs_pkg.sv", "sc_mbist_regs.sv"],
}

# Reset inputs, asserted in the first cycle and then rarely. The memory BIST
# repair words and the fuse read sequence are reset by the power-on reset only.
RESET_PORTS = ("i_rst_n", "i_por_n")

# The clock gate is a latch on the clock; the partitions never read its output
CLKGATE_STUB = """module sc_clkgate (
    input  logic i_clk,
    input  logic i_en,
    input  logic i_test_en,
    output logic o_gclk
);
  assign o_gclk = i_clk & (i_en | i_test_en);
endmodule
"""

SIM_EPISODES = 64
SIM_CYCLES = 10000
SIM_SEED = 20261
MAX_ROUNDS = 40
GROUP_BITS = 8
PDR_TIMEOUT = 900


@dataclass
class Partition:
    name: str
    unit: str
    # Field of o_fdm_state, or a tuple of fields concatenated most significant first
    member: object
    width: int
    flops: str
    values: set = field(default_factory=set)
    sim_values: int = 0
    trace_values: int = 0
    rounds: int = 0
    seconds: float = 0.0


PARTITIONS = [
    Partition("RX_FRAME", "sc_lpct_rx", ".frame", 9,
              "state_r[3:0] mode_r[1:0] idle_count_r[1:0] waiting_r"),
    Partition("RX_DECODE", "sc_lpct_rx", ".decode", 5,
              "ctl_bad_r cw_done_r cw_error_r cw_nib_valid_r cw_nib_last_r"),
    Partition("SEQ_LOAD", "sc_lpct_seq", ".load", 10,
              "ring_pending_r ring_last_r chain_valid_r chain_last_r chain_response_r fill_r "
              "owed_r drain_r[2:0]"),
    Partition("SEQ_CAPTURE", "sc_lpct_seq", ".capture", 12,
              "cap_state_r[1:0] dec_valid_r dec_take_r dec_mode_r[1:0] suppress_r response_r "
              "capture_start_r capture_decide_r capture_take_r mask_write_r"),
    Partition("CTL", "sc_lpct_ctl", "", 11,
              "open_r error_r pending_r dict_count_r[2:0] mask_write_r misr_clear_r "
              "misr_compare_r dict_write_r committed_r"),
    Partition("REGS", "sc_lpct_regs", "", 10,
              "ate_en_r chan_en_r diag_en_r ctrl_parity_r clear_r mask_write_r rsp_valid_r "
              "lbist_wait_r lbist_req_valid_r snap_valid_r"),
    Partition("SRC", "sc_lpct_src", "", 4, "phase_r src_tap_r overrun_r overflow_r"),
    Partition("SLICE", "sc_lpct_slice", "", 6,
              "frame_r ring_r started_r crc_pend_r pend_mask_valid_r stage_mask_valid_r"),
    Partition("OCC_OWNER", "sc_occ", ".owner", 15,
              "state_r[3:0] phase_r[1:0] holder_r[1:0] owner_r[1:0] quiesce_req_r scan_en_r "
              "path_ready_r release_r cut_rst_n_r"),
    Partition("OCC_PULSE", "sc_occ", ".pulse", 11,
              "gate_en_r shift_pulse_r capture_pulse_r second_pulse_r decided_r take_r "
              "capture_done_r refused_r ate_blocked_r lbist_blocked_r mbist_blocked_r"),
    Partition("CWDEC", "sc_cwdec", "", 14,
              "active_r state_r last_seen_r seg_valid_r ctl_valid_r ctl_op_r[3:0] done_r error_r "
              "seg_last_r crc_wait_r crc_early_r"),
    Partition("LB_RUN", "sc_lbist_seq", ".run", 16,
              "state_r[4:0] busy_r started_r done_r request_r requested_r refused_seen_r owned_r "
              "abort_pending_r ack_seen_r request_age_r[1:0]"),
    Partition("LB_SESSION", "sc_lbist_seq", ".session", 12,
              "session_started_r rerun_r session_failed_r session_ended_r report_write_r "
              "report_r.result[3:0] seed_load_r mask_write_r clear_signature_r"),
    Partition("LB_CAPTURE", "sc_lbist_seq", ".capture", 6,
              "capture_start_r capture_pending_r unload_pending_r[1:0] chain_last_r "
              "chain_response_r"),
    Partition("LB_LOAD", "sc_lbist_seq", ".load", 7,
              "load_active_r load_flush_r load_response_r chain_valid_r drain_r[2:0]"),
    Partition("LB_COMPARE", "sc_lbist_seq", ".compare", 5,
              "ram_en_r table_read_r table_equal_valid_r final_sample_r final_equal_valid_r"),
    Partition("LB_CONTROL", "sc_lbist_regs", ".control", 6,
              "start_r stop_r done_r irq_done_r irq_r fail_r"),
    Partition("LB_TAP", "sc_lbist_regs", ".tap", 4,
              "tap_pending_r tap_rsp_valid_r tap_late_r tap_late_high_r"),
    Partition("LB_PREFETCH", "sc_lbist_regs", ".prefetch", 5,
              "current_valid_r next_valid_r read_current_r read_next_r post_valid_r"),
    Partition("LB_RESULT_HI", "sc_lbist_regs", ".results_hi", 8,
              "result_r[3].result[3:0] result_r[2].result[3:0]"),
    Partition("LB_RESULT_LO", "sc_lbist_regs", ".results_lo", 8,
              "result_r[1].result[3:0] result_r[0].result[3:0]"),
    Partition("MB_CTL_RUN", "sc_mbist_ctl", ".run", 15,
              "state_r[3:0] request_r busy_r aborting_r alarm_abort_r drain_r verify_r start_pulse_r "
              "soft_written_r done_r refused_r started_r"),
] + [
    Partition(f"MB_CTL_MEM{m}", "sc_mbist_ctl",
              (f".mem.selected[{m}]", f".mem.tested[{m}]", f".mem.failed[{m}]",
               f".mem.verify_select[{m}]", f".result.result[{m}]", f".result.overflow[{m}]"), 8,
              f"selected_r[{m}] tested_r[{m}] failed_r[{m}] verify_select_r[{m}] result_r[{m}][2:0] "
              f"overflow_r[{m}]")
    for m in range(4)
] + [
    Partition("MB_SEQ_RUN", "sc_mbist_seq", (".run.state", ".run.mem", ".run.remaining"), 9,
              "state_r[2:0] mem_r[1:0] remaining_r[3:0]"),
    Partition("MB_SEQ_STEP", "sc_mbist_seq",
              (".step.element", ".step.op", ".step.req_enable", ".step.req_write",
               ".step.expect_valid", ".step.mem_start"), 10,
              "element_r[2:0] op_r[2:0] req_r.enable req_r.write expect_valid_r mem_start_r"),
    Partition("MB_SEQ_SELECT", "sc_mbist_seq", (".run.select", ".run.busy", ".run.done"), 6,
              "select_r[3:0] busy_r done_r"),
    Partition("MB_BIRA_ROWS", "sc_mbist_bira", (".initial_row_valid", ".sub[0]"), 7,
              "initial_r.row_valid[1:0] of the memory under analysis, then overflow_r "
              "io_new_r[1:0] row_new_r[1:0] of sub-analyzer 0, which takes the rows first, "
              "each read as 0 while restart_r is set"),
    Partition("MB_BIRA_IOS", "sc_mbist_bira", (".initial_io_valid", ".sub[5]"), 7,
              "initial_r.io_valid[1:0] of the memory under analysis, then overflow_r "
              "io_new_r[1:0] row_new_r[1:0] of sub-analyzer 5, which takes the IOs first, "
              "each read as 0 while restart_r is set"),
    Partition("MB_BIRA_SUB43", "sc_mbist_bira", (".sub[4]", ".sub[3]"), 10,
              "overflow_r io_new_r[1:0] row_new_r[1:0] of sub-analyzers 4 and 3, "
              "each read as 0 while restart_r is set"),
    Partition("MB_BIRA_SUB21", "sc_mbist_bira", (".sub[2]", ".sub[1]"), 10,
              "overflow_r io_new_r[1:0] row_new_r[1:0] of sub-analyzers 2 and 1, "
              "each read as 0 while restart_r is set"),
    Partition("MB_FUSE_READ", "sc_mbist_fuse", ".read", 14,
              "fetch_state_r[1:0] request_r addr_r[3:0] word_valid_r word_addr_r[3:0] status_r[1:0]"),
    Partition("MB_REGS", "sc_mbist_regs", "", 9,
              "start_r stop_r clear_r stage_write_r done_r irq_done_r irq_r tdr_pending_r "
              "tdr_rsp_valid_r"),
]


def value_expr(part, state):
    """Partition value taken from the unit's o_fdm_state signal."""
    members = part.member if isinstance(part.member, tuple) else (part.member,)
    terms = [f"{state}{member}" for member in members]
    return terms[0] if len(terms) == 1 else "{" + ", ".join(terms) + "}"


def log(message):
    print(f"[fdm_reach] {message}", flush=True)


def rtl_files(unit):
    return [RTL / name for name in COMMON_FILES + UNIT_FILES[unit]]


def rtl_hash():
    names = sorted(set(COMMON_FILES + [f for files in UNIT_FILES.values() for f in files]))
    digest = hashlib.sha256()
    for name in names:
        digest.update(name.encode())
        digest.update((RTL / name).read_bytes())
    return names, digest.hexdigest()


def run(command, cwd, timeout=None):
    env = dict(os.environ, TMPDIR="/tmp")
    return subprocess.run(command, cwd=cwd, env=env, capture_output=True, text=True,
                          timeout=timeout)


def unit_ports(unit, work):
    """Port names, directions and type names of a unit, from the slang AST."""
    ast = work / f"{unit}.ast.json"
    files = [str(f) for f in rtl_files(unit)]
    if unit == "sc_occ":
        files.append(str(work / "sc_clkgate_stub.sv"))
    result = run(["slang", "-q", "--top", unit, "--ast-json", str(ast)] + files, work)
    if result.returncode != 0:
        raise RuntimeError(f"slang failed on {unit}:\n{result.stdout}{result.stderr}")
    design = json.loads(ast.read_text())
    body = None
    for member in design["design"]["members"]:
        if member.get("kind") == "Instance" and member.get("name") == unit:
            body = member["body"]
    if body is None:
        raise RuntimeError(f"no instance of {unit} in the AST")
    ports = []
    for member in body["members"]:
        if member.get("kind") != "Port":
            continue
        type_name = member["type"]
        # Named types carry an internal id before the name
        match = re.match(r"^\d+ (.*)$", type_name)
        if match:
            type_name = match.group(1)
        ports.append((member["name"], member["direction"], type_name))
    return ports


def split_type(type_name):
    """Element type and unpacked dimension of a port type: 't$[0:3]' is ('t', '[0:3]')."""
    base, _, dims = type_name.partition("$")
    return base, dims


def port_decl(type_name, name):
    base, dims = split_type(type_name)
    if base.startswith("logic"):
        base = base.replace("logic", "logic ", 1)
    return f"{base} {name}{(' ' + dims) if dims else ''}"


def unpacked_count(type_name):
    _, dims = split_type(type_name)
    if not dims:
        return 0
    match = re.fullmatch(r"\[(\d+):(\d+)\]", dims)
    if not match:
        raise RuntimeError(f"unsupported unpacked dimension {dims}")
    return abs(int(match.group(1)) - int(match.group(2))) + 1


def cast(type_name, signal):
    """Cast target for a random value: the named type, or the width of a plain vector."""
    base, _ = split_type(type_name)
    if base.startswith("logic") or "[" in base:
        return f"$bits({signal})"
    return base


def write_sim_harness(work, ports_by_unit):
    lines = ["// Random stimulus for the partition units", "", "module fdm_reach_sim;", "",
             "  logic clk = 1'b0;", "  logic [1023:0] random_bits;", "  int episode = 0;",
             "  int cycle = 0;", ""]
    for unit, ports in ports_by_unit.items():
        for name, direction, type_name in ports:
            if name == "i_clk":
                continue
            lines.append(f"  {port_decl(type_name, f'{unit}_{name}')};")
        lines.append(f"  int unsigned {unit}_mode[{len(ports)}];")
        lines.append("")
    for unit, ports in ports_by_unit.items():
        lines.append(f"  {unit} u_{unit} (")
        connections = []
        for name, direction, type_name in ports:
            signal = "clk" if name == "i_clk" else f"{unit}_{name}"
            connections.append(f"      .{name}({signal})")
        lines.append(",\n".join(connections))
        lines.append("  );")
        lines.append("")
    for part in PARTITIONS:
        lines.append(f"  bit seen_{part.name.lower()}[logic [{part.width - 1}:0]];")
    lines += ["", "  // Draw a value under a bias mode: uniform, sparse, dense, held, slow or very sparse",
              "  function automatic logic [1023:0] draw(int unsigned mode, int unsigned width);",
              "    logic [1023:0] value = '0;",
              "    for (int w = 0; w < (width + 31) / 32; w++) begin",
              "      logic [31:0] word;",
              "      if (mode == 3) word = $urandom & $urandom & $urandom & $urandom;",
              "      else if (mode == 4) word = $urandom | $urandom | $urandom | $urandom;",
              "      else if (mode == 7) word = $urandom & $urandom & $urandom & $urandom &",
              "                                 $urandom & $urandom & $urandom & $urandom;",
              "      else word = $urandom;",
              "      value[32*w+:32] = word;",
              "    end",
              "    return value;",
              "  endfunction", "",
              "  initial forever #5 clk = ~clk;", "",
              "  // Record the state of the last edge, then drive the next inputs",
              "  always @(negedge clk) begin",
              "    if (episode > 0 || cycle > 0) begin"]
    for part in PARTITIONS:
        lines.append(f"      seen_{part.name.lower()}[{value_expr(part, f'{part.unit}_o_fdm_state')}] = 1'b1;")
    lines += ["    end", "    if (cycle == 0) begin"]
    for unit, ports in ports_by_unit.items():
        lines.append(f"      foreach ({unit}_mode[p]) {unit}_mode[p] = $urandom_range(0, 7);")
    lines += ["    end"]
    for unit, ports in ports_by_unit.items():
        for index, (name, direction, type_name) in enumerate(ports):
            if direction != "In" or name == "i_clk":
                continue
            signal = f"{unit}_{name}"
            if name in RESET_PORTS:
                lines.append(f"    {signal} = !(cycle < 2 || $urandom_range(0, 4095) == 0);")
                continue
            lines.append(f"    if (cycle == 0 || ({unit}_mode[{index}] != 5 && "
                         f"({unit}_mode[{index}] != 6 || $urandom_range(0, 255) == 0))) begin")
            if unpacked_count(type_name):
                element = f"{signal}[k]"
                lines.append(f"      foreach ({signal}[k]) begin")
                lines.append(f"        random_bits = draw({unit}_mode[{index}], $bits({element}));")
                lines.append(f"        {element} = {cast(type_name, element)}'(random_bits[$bits({element})-1:0]);")
                lines.append("      end")
            else:
                lines.append(f"      random_bits = draw({unit}_mode[{index}], $bits({signal}));")
                lines.append(f"      {signal} = {cast(type_name, signal)}'(random_bits[$bits({signal})-1:0]);")
            lines.append("    end")
    lines += ["    cycle++;", "    if (cycle == CYCLES) begin", "      cycle = 0;", "      episode++;",
              "    end", "    if (episode == EPISODES) begin"]
    for part in PARTITIONS:
        lines.append(f"      foreach (seen_{part.name.lower()}[value])")
        lines.append(f"        $display(\"VALUE {part.name} %0h\", value);")
    lines += ["      $finish;", "    end", "  end", "", "endmodule", ""]
    text = "\n".join(lines)
    text = text.replace("EPISODES", str(SIM_EPISODES)).replace("CYCLES", str(SIM_CYCLES))
    (work / "fdm_reach_sim.sv").write_text(text)


def simulate(work, ports_by_unit):
    write_sim_harness(work, ports_by_unit)
    files = []
    for unit in ports_by_unit:
        for path in rtl_files(unit):
            if str(path) not in files:
                files.append(str(path))
    files.append(str(work / "sc_clkgate_stub.sv"))
    files.append(str(work / "fdm_reach_sim.sv"))
    log("random simulation: build")
    build = run(["verilator", "--binary", "--timing", "-j", "2", "-Wno-fatal", "-Wno-lint",
                 "-Wno-style", "-Wno-PINMISSING", "-DSYNTHESIS", "-CFLAGS", "-O1", "--top-module", "fdm_reach_sim",
                 "-Mdir", str(work / "sim"), "-o", "fdm_reach_sim"] + files, work)
    if build.returncode != 0:
        raise RuntimeError(f"Verilator build failed:\n{build.stdout[-4000:]}{build.stderr[-4000:]}")
    log(f"random simulation: {SIM_EPISODES} episodes of {SIM_CYCLES} cycles")
    result = run([str(work / "sim" / "fdm_reach_sim"), f"+verilator+seed+{SIM_SEED}"], work)
    if result.returncode != 0:
        raise RuntimeError(f"random simulation failed:\n{result.stdout[-2000:]}{result.stderr[-2000:]}")
    by_name = {part.name: part for part in PARTITIONS}
    for line in result.stdout.splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[0] == "VALUE":
            by_name[fields[1]].values.add(int(fields[2], 16))
    for part in PARTITIONS:
        part.sim_values = len(part.values)
        if not part.values:
            raise RuntimeError(f"simulation saw no value of {part.name}")
        log(f"  {part.name}: {part.sim_values} values in simulation")


def write_proof(work, part, ports):
    directory = work / f"proof_{part.name.lower()}"
    directory.mkdir(exist_ok=True)
    width = part.width
    inputs = [(n, d, t) for n, d, t in ports if d == "In"]
    state_type = next(t for n, d, t in ports if n == "o_fdm_state")
    lines = ["module fdm_reach_top ("]
    declarations = []
    unpack = []
    for n, d, t in inputs:
        count = unpacked_count(t)
        if count:
            # Unpacked array inputs arrive as one flat vector of free bits
            base, dims = split_type(t)
            declarations.append(f"    input logic [{count}*$bits({base})-1:0] {n}_flat")
            unpack.append(f"  {port_decl(t, n)};")
            unpack += [f"  assign {n}[{k}] = {base}'({n}_flat[{k}*$bits({base})+:$bits({base})]);"
                       for k in range(count)]
        else:
            declarations.append(f"    input {port_decl(t, n)}")
    lines.append(",\n".join(declarations))
    lines += [");", ""] + unpack + ["", "  logic init_r = 1'b1;", f"  {state_type} state;",
              f"  logic [{width - 1}:0] value;", "  logic legal;", "",
              "  always_ff @(posedge i_clk) init_r <= 1'b0;", "",
              f"  {part.unit} u_dut ("]
    connections = []
    for name, direction, type_name in ports:
        if name in RESET_PORTS:
            connections.append(f"      .{name}({name} && !init_r)")
        elif name == "o_fdm_state":
            connections.append("      .o_fdm_state(state)")
        elif direction == "In":
            connections.append(f"      .{name}({name})")
        else:
            connections.append(f"      .{name}()")
    lines.append(",\n".join(connections))
    lines += ["  );", "", f"  assign value = {value_expr(part, 'state')};"]
    terms = " ||\n      ".join(f"value == {width}'h{v:x}" for v in sorted(part.values))
    lines += [f"  assign legal = {terms};", ""]
    # One assertion per group of values with the same high bits, so that one
    # pdr run returns a counterexample for every group that is still open
    group_bits = min(width, GROUP_BITS)
    lines.append("  always_comb begin")
    lines.append("    if (!init_r) begin")
    for group in range(1 << group_bits):
        lines.append(f"      if (value[{width - 1}:{width - group_bits}] == {group_bits}'d{group}) "
                     "assert (legal);")
    lines += ["    end", "  end", "", "endmodule", ""]
    (directory / "fdm_reach_top.sv").write_text("\n".join(lines))
    files = [str(f) for f in rtl_files(part.unit)]
    if part.unit == "sc_occ":
        files.append(str(work / "sc_clkgate_stub.sv"))
    files.append(str(directory / "fdm_reach_top.sv"))
    engine = getattr(part, "engine", "abc --keep-going pdr")
    sby = ["[options]", "mode prove", "", "[engines]", engine, "", "[script]",
           "read_slang --top fdm_reach_top " + " ".join(Path(f).name for f in files),
           "prep -top fdm_reach_top", "", "[files]"] + files + [""]
    (directory / "reach.sby").write_text("\n".join(sby))
    return directory


def trace_values(vcd_path):
    """Values of the top-level signal 'value' at every step after the reset step."""
    text = vcd_path.read_text().splitlines()
    idents = {}
    scope = []
    for line in text:
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "$scope":
            scope.append(fields[2])
        elif fields[0] == "$upscope":
            scope.pop()
        elif fields[0] == "$var" and len(scope) == 1 and fields[4] in ("value", "init_r"):
            idents[fields[3]] = fields[4]
        elif fields[0] == "$enddefinitions":
            break
    if sorted(idents.values()) != ["init_r", "value"]:
        raise RuntimeError(f"no 'value' or 'init_r' signal in {vcd_path}")
    current = {}
    values = set()

    # Keep a value only from steps where the reset step is over
    def take():
        if current.get("init_r") == 0 and "value" in current:
            values.add(current["value"])

    for line in text:
        if line.startswith("#"):
            take()
            continue
        fields = line.split()
        if len(fields) == 2 and fields[0].startswith("b") and fields[1] in idents:
            bits = fields[0][1:]
        elif len(fields) == 1 and len(line) > 1 and line[0] in "01xz" and line[1:] in idents:
            bits, fields = line[0], [line[0], line[1:]]
        else:
            continue
        if re.search("[xXzZ]", bits):
            raise RuntimeError(f"unknown bits in the trace {vcd_path}")
        current[idents[fields[1]]] = int(bits, 2)
    take()
    return values


def prove(work, part, ports):
    start = time.time()
    while True:
        part.rounds += 1
        if part.rounds > MAX_ROUNDS:
            raise RuntimeError(f"{part.name}: no fixed point after {MAX_ROUNDS} rounds")
        directory = write_proof(work, part, ports)
        job = directory / "reach"
        if job.exists():
            shutil.rmtree(job)
        try:
            result = run(["sby", "-f", "reach.sby"], directory, timeout=PDR_TIMEOUT)
        except subprocess.TimeoutExpired:
            raise RuntimeError(f"{part.name}: pdr timed out after {PDR_TIMEOUT} s")
        status_file = job / "status"
        status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
        if status == "PASS" and not list(job.glob("engine_*/trace*.vcd")):
            part.seconds = time.time() - start
            log(f"  {part.name}: proved with {len(part.values)} values in round {part.rounds}")
            return
        # yosys-witness can fail to convert one of several traces of a
        # keep-going run; repeat the round with one counterexample per run
        if status == "ERROR" and getattr(part, "engine", "") != "abc pdr" \
                and "yosys-witness" in result.stdout:
            log(f"  {part.name}: trace conversion failed, repeating with single-trace pdr")
            part.engine = "abc pdr"
            part.rounds -= 1
            continue
        if status != "FAIL":
            raise RuntimeError(f"{part.name}: pdr returned {status}\n{result.stdout[-3000:]}")
        traces = list(job.glob("engine_*/trace*.vcd"))
        if not traces:
            raise RuntimeError(f"{part.name}: counterexample without a trace")
        found = set()
        for trace in traces:
            found |= trace_values(trace)
        new = found - part.values
        if not new:
            raise RuntimeError(f"{part.name}: counterexample adds no value")
        part.values |= new
        part.trace_values += len(new)
        log(f"  {part.name}: round {part.rounds} adds {', '.join(hex(v) for v in sorted(new))}")


def render_table(hash_names, digest):
    lines = [
        "// Reachable values of the fault detection partitions",
        "",
        "// Generated by scripts/fdm_reach.py (make fdm-table). Do not edit.",
        f"// RTL sha256 {digest}",
    ] + [f"// {row}" for row in textwrap.wrap("over " + ", ".join(hash_names), 90)] + [
        "",
        "package sc_fdm_table_pkg;",
        "",
        f"  localparam int unsigned NUM_PARTITIONS = {len(PARTITIONS)};",
        "",
    ]
    for index, part in enumerate(PARTITIONS):
        lines.append(f"  localparam int unsigned PART_{part.name} = {index};")
    for part in PARTITIONS:
        values = sorted(part.values)
        lines += ["", f"  // {part.unit} {value_expr(part, 'o_fdm_state')}, most significant first:"]
        lines += [f"  // {row}" for row in textwrap.wrap(part.flops, 90)]
        lines += [f"  localparam int unsigned {part.name}_WIDTH = {part.width};",
                  f"  localparam int unsigned {part.name}_COUNT = {len(values)};",
                  f"  localparam logic [{part.name}_WIDTH-1:0] {part.name}_LEGAL[{part.name}_COUNT] = '{{"]
        items = [f"{part.width}'h{v:0{(part.width + 3) // 4}x}" for v in values]
        rows = [", ".join(items[i:i + 8]) for i in range(0, len(items), 8)]
        lines.append(",\n".join(f"      {row}" for row in rows))
        lines.append("  };")
    lines += ["", "endpackage", ""]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--check", action="store_true",
                        help="rerun the flow and fail if the committed table differs")
    parser.add_argument("--hash-check", action="store_true",
                        help="only check that the committed table was made from the current RTL")
    parser.add_argument("--build", default=str(ROOT / "build" / "fdm_reach"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--only", default="",
                        help="comma-separated partitions to prove; reports them, writes no table")
    args = parser.parse_args()

    started = time.time()
    if args.hash_check:
        _, digest = rtl_hash()
        committed = TABLE.read_text() if TABLE.exists() else ""
        if f"// RTL sha256 {digest}\n" not in committed:
            log(f"{TABLE.relative_to(ROOT)} was not made from the current RTL "
                f"(sha256 {digest}), run make fdm-table")
            return 1
        log(f"{TABLE.relative_to(ROOT)} matches the RTL hash {digest}")
        return 0
    if args.only:
        names = args.only.split(",")
        unknown = [n for n in names if n not in {p.name for p in PARTITIONS}]
        if unknown:
            log(f"unknown partitions {', '.join(unknown)}")
            return 1
        PARTITIONS[:] = [p for p in PARTITIONS if p.name in names]
        for unit in [u for u in UNIT_FILES if u not in {p.unit for p in PARTITIONS}]:
            del UNIT_FILES[unit]
    work = Path(args.build).resolve()
    work.mkdir(parents=True, exist_ok=True)
    (work / "sc_clkgate_stub.sv").write_text(CLKGATE_STUB)
    hash_names, digest = rtl_hash()
    log(f"RTL sha256 {digest}")

    ports_by_unit = {}
    for unit in UNIT_FILES:
        ports_by_unit[unit] = unit_ports(unit, work)
        widths = {p.name: p.width for p in PARTITIONS if p.unit == unit}
        if not any(n == "o_fdm_state" for n, _, _ in ports_by_unit[unit]):
            raise RuntimeError(f"{unit} has no o_fdm_state port")
        log(f"{unit}: {len(ports_by_unit[unit])} ports, partitions {', '.join(widths)}")

    simulate(work, ports_by_unit)

    log(f"pdr proofs, {args.jobs} at a time")
    failures = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(prove, work, part, ports_by_unit[part.unit]): part
                   for part in PARTITIONS}
        for future in concurrent.futures.as_completed(futures):
            try:
                future.result()
            except Exception as error:  # report every failing partition
                failures.append(str(error))
                log(f"  FAILED {error}")
    if failures:
        log(f"flow FAILED for {len(failures)} partitions")
        return 1

    log("partition       unit          width  values  simulation  traces  rounds  seconds")
    for part in PARTITIONS:
        log(f"{part.name:15s} {part.unit:13s} {part.width:5d} {len(part.values):7d} "
            f"{part.sim_values:11d} {part.trace_values:7d} {part.rounds:7d} {part.seconds:8.1f}")

    if args.only:
        log(f"proved {args.only} only, no table written ({time.time() - started:.0f} s)")
        return 0

    # Format the table as every other RTL file
    formatted = subprocess.run(["verible-verilog-format", "-"], input=render_table(hash_names, digest),
                               capture_output=True, text=True)
    if formatted.returncode != 0:
        raise RuntimeError(f"verible-verilog-format failed:\n{formatted.stderr}")
    table = formatted.stdout
    if args.check:
        (work / "sc_fdm_table_pkg.sv").write_text(table)
        committed = TABLE.read_text() if TABLE.exists() else ""
        if committed != table:
            log(f"the committed table differs from {work / 'sc_fdm_table_pkg.sv'}")
            return 1
        log(f"the committed table matches ({time.time() - started:.0f} s)")
        return 0
    TABLE.write_text(table)
    log(f"wrote {TABLE.relative_to(ROOT)} ({time.time() - started:.0f} s)")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except RuntimeError as error:
        log(f"FAILED: {error}")
        sys.exit(1)
