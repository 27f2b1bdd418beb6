#!/usr/bin/env python3
"""Memory BIST fault-injection campaign summary and results page."""

import argparse
import collections
import sys
import textwrap

TARGET_PERCENT = 1.0
OUTCOMES = ("no_effect", "alarm", "fail", "no_verdict", "hang", "miss")
OUTCOME_HEADERS = ["No effect", "Alarm", "FAIL or ABORTED", "No verdict", "Never ended", "Miss"]
PARTITIONS = ("CTL_RUN", "CTL_MEM", "CTL_RESULT", "CTL_OTHER", "SEQ_RUN", "SEQ_STEP",
              "SEQ_ELEMENT", "SEQ_ADDRESS", "SEQ_EXPECT", "BIRA_0", "BIRA_1", "BIRA_2", "BIRA_3",
              "FUSE_READ", "FUSE_RECORD", "FUSE_HOLD", "REPAIR", "REPAIR_STAGED", "REGS_CONTROL",
              "REGS_CONFIG")
COLUMNS = ("flip", "group", "golden", "partition", "register", "bit", "cycle", "cycles",
           "outcome", "changes", "memories", "report")
MISS_KINDS = (
    ("defect", "a memory with defects reads PASS"),
    ("untested-repair", "the repair word of a memory outside the run changed"),
    ("untested-result", "the result or a flag of a memory outside the run changed"),
    ("tested-repair", "a tested memory passed its verify run with another repair word"),
    ("tested-flags", "a flag of a tested memory changed"),
    ("pending", "only the pending flag of a staged repair word changed"),
)
OUTCOME_FIELDS = ("hang", "result", "repair", "repair-pins", "fault", "alarm")


def read_rows(paths):
    rows = []
    seeds = set()
    for path in paths:
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                line = line.rstrip("\n")
                if line.startswith("# seed "):
                    seeds.add(line.split()[2])
                if not line or line.startswith("#"):
                    continue
                fields = line.split("\t")
                if len(fields) != len(COLUMNS):
                    sys.exit(f"report: {path}: malformed line: {line}")
                row = dict(zip(COLUMNS, fields))
                for key in ("flip", "group", "bit", "cycle", "cycles"):
                    row[key] = int(row[key])
                if row["outcome"] not in OUTCOMES:
                    sys.exit(f"report: {path}: unknown outcome {row['outcome']}")
                if row["golden"] not in ("PASS", "REPAIRED"):
                    sys.exit(f"report: {path}: unknown golden outcome {row['golden']}")
                rows.append(row)
    if len(seeds) != 1:
        sys.exit(f"report: expected one seed, found {sorted(seeds)}")
    return sorted(rows, key=lambda row: row["flip"]), seeds.pop()


def check_complete(rows, flips):
    if [row["flip"] for row in rows] != list(range(flips)):
        sys.exit(f"report: {len(rows)} flips recorded, expected flips 0 to {flips - 1} once each")


def summary(rows):
    counts = collections.Counter(row["outcome"] for row in rows)
    changing = len(rows) - counts["no_effect"]
    figure = 100.0 * counts["miss"] / changing if changing else 0.0
    return counts, changing, figure


def changes(row):
    return [] if row["changes"] == "-" else row["changes"].split(",")


def outcome_changes(row):
    return [name for name in changes(row) if name in OUTCOME_FIELDS]


def other_changes(row):
    return [name for name in changes(row) if name not in OUTCOME_FIELDS]


def memory_items(row):
    """Items of the memories column: (memory, golden, seen, tags)."""
    items = []
    if row["memories"] == "-":
        return items
    for item in row["memories"].split(","):
        head, *tags = item.split(" ")
        memory, results = head.split(":")
        golden, _, seen = results.partition(">")
        items.append((int(memory), golden, seen or golden, set(tags)))
    return items


def miss_kind(row):
    items = memory_items(row)
    if any(golden == "REPAIRED" and seen == "PASS" for _, golden, seen, _ in items):
        return "defect"
    if any(golden == "NOT_RUN" and "repair" in tags for _, golden, _, tags in items):
        return "untested-repair"
    if any(golden == "NOT_RUN" and (seen != golden or "flags" in tags)
           for _, golden, seen, tags in items):
        return "untested-result"
    if any("repair" in tags for _, _, _, tags in items):
        return "tested-repair"
    if any(seen != golden or "flags" in tags for _, golden, seen, tags in items):
        return "tested-flags"
    return "pending"


def number(value):
    return f"{value:,}"


def print_summary(rows, seed):
    counts, changing, figure = summary(rows)
    print(f"report: seed {seed}, {len(rows)} flips, " +
          ", ".join(f"{counts[name]} {name}" for name in OUTCOMES))
    print(f"report: {counts['miss']} misses in {changing} outcome-changing flips, "
          f"{figure:.2f}% (target at most {TARGET_PERCENT:g}%)")
    return counts, changing, figure


def table(headers, lines):
    text = [".. list-table::", "   :header-rows: 1", ""]
    for row in [headers] + lines:
        for index, cell in enumerate(row):
            text.append(("   * - " if index == 0 else "     - ") + (str(cell) if cell != "" else " "))
    return "\n".join(text) + "\n"


def partition_rank(name):
    return PARTITIONS.index(name) if name in PARTITIONS else len(PARTITIONS)


def counts_by(rows, key):
    grouped = {}
    order = {}
    for row in rows:
        grouped.setdefault(row[key], collections.Counter())[row["outcome"]] += 1
        order[row[key]] = (partition_rank(row["partition"]), row["partition"], row[key])
    lines = []
    for name in sorted(grouped, key=lambda name: order[name] if key != "golden" else name != "PASS"):
        counter = grouped[name]
        label = f"``{name}``" if key == "register" else name
        lines.append([label, number(sum(counter.values()))] +
                     [number(counter[outcome]) for outcome in OUTCOMES])
    return lines


def flip_table(rows, with_report):
    headers = ["Flip", "Golden", "Register", "Bit", "Cycle", "Changed", "Memories"]
    if with_report:
        headers.append("Reported")
    lines = []
    for row in rows:
        line = [row["flip"], row["golden"], f"``{row['register']}``", row["bit"],
                f"{row['cycle']} of {row['cycles']}", ", ".join(changes(row)),
                row["memories"].replace(",", ", ") if row["memories"] != "-" else ""]
        if with_report:
            line.append(row["report"])
        lines.append(line)
    return table(headers, lines)


def results_page(rows, seed):
    counts, changing, figure = summary(rows)
    met = figure <= TARGET_PERCENT
    golden = collections.Counter(row["golden"] for row in rows)
    quiet = changing - counts["alarm"]
    quiet_figure = 100.0 * counts["miss"] / quiet if quiet else 0.0
    side = sum(1 for row in rows if row["outcome"] == "no_effect" and other_changes(row))
    lines = []
    lines.append("Memory BIST fault-injection campaign results")
    lines.append("============================================")
    lines.append("")
    lines.append("This page is generated by dv/campaign_mbist/report.py from the output of")
    lines.append("``make fault-campaign-mbist``. Do not edit it by hand.")
    lines.append("")
    lines.extend(textwrap.wrap(
        f"Seed ``{seed}``: {number(len(rows))} flips in "
        f"{number(len(set(r['group'] for r in rows)))} configurations, {number(golden['PASS'])} "
        f"of them on fault-free memories (golden PASS) and {number(golden['REPAIRED'])} on "
        f"memories with defects that the run repairs (golden REPAIRED).", 79,
        break_on_hyphens=False))
    lines.append("")
    lines.append(table(
        ["Outcome", "Flips"],
        [["no effect on the outcome", number(counts["no_effect"])],
         ["of which with another value changed", number(side)],
         ["detected by the fault detection alarm", number(counts["alarm"])],
         ["reported FAIL, ABORTED or ABORTED WITH FAILS, or ``o_fault`` high",
          number(counts["fail"])],
         ["run ended without a verdict", number(counts["no_verdict"])],
         ["run never ended", number(counts["hang"])],
         ["miss: reported PASS or REPAIRED after a changed outcome", number(counts["miss"])],
         ["outcome changed", number(changing)],
         ["misses per outcome-changing flip", f"{figure:.2f}%"],
         ["target", f"at most {TARGET_PERCENT:g}%, {'met' if met else 'missed'}"],
         ["misses per outcome-changing flip without the alarm",
          f"{quiet_figure:.2f}% ({number(counts['miss'])} of {number(quiet)})"]]))
    lines.append("Flips by golden outcome")
    lines.append("-----------------------")
    lines.append("")
    lines.append(table(["Golden", "Flips"] + OUTCOME_HEADERS, counts_by(rows, "golden")))
    lines.append("Flips by group of registers")
    lines.append("---------------------------")
    lines.append("")
    lines.extend(textwrap.wrap(
        "CTL, SEQ, BIRA, FUSE and REGS name the run control, the March sequencer, the "
        "analyzer of each memory, the fuse loader and the register file. REPAIR holds the "
        "repair words in use, REPAIR_STAGED the staged words and the low halves written to "
        "the registers, and REGS_CONFIG the parity-protected configuration with its parity "
        "bits.", 79))
    lines.append("")
    lines.append(table(["Group", "Flips"] + OUTCOME_HEADERS, counts_by(rows, "partition")))
    lines.append("Misses")
    lines.append("------")
    lines.append("")
    misses = [row for row in rows if row["outcome"] == "miss"]
    if misses:
        kinds = collections.Counter(miss_kind(row) for row in misses)
        lines.extend(textwrap.wrap(
            "The Memories column gives each memory whose result or repair word differs, as "
            "memory, golden result and, after >, the result read, then flags, repair or "
            "pending where the result flags, the repair word or only the pending flag of a "
            "staged word differ.", 79))
        lines.append("")
        lines.append(table(["Kind of miss", "Flips"],
                           [[text, number(kinds[kind])] for kind, text in MISS_KINDS]))
        lines.append(flip_table(misses, True))
        lines.extend(textwrap.wrap(
            "The cycle counts from the start of the run to the rise of ``o_irq`` in the "
            "golden run. ``make fault-campaign-mbist-replay CAMPAIGN_MBIST_FLIP=<flip>`` "
            "reruns one flip with its golden run.", 79))
        lines.append("")
    else:
        lines.append("None.")
        lines.append("")
    lines.append("Runs without a verdict")
    lines.append("----------------------")
    lines.append("")
    open_rows = [row for row in rows if row["outcome"] == "no_verdict"]
    if open_rows:
        lines.append(flip_table(open_rows, True))
    else:
        lines.append("None.")
        lines.append("")
    lines.append("Runs that never ended")
    lines.append("---------------------")
    lines.append("")
    hangs = [row for row in rows if row["outcome"] == "hang"]
    if hangs:
        lines.append(flip_table(hangs, False))
    else:
        lines.append("None.")
        lines.append("")
    lines.append("Flips by register")
    lines.append("-----------------")
    lines.append("")
    lines.append(table(["Register", "Flips"] + OUTCOME_HEADERS, counts_by(rows, "register")))
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--flips", type=int, required=True, help="flips the run must hold")
    parser.add_argument("--write", help="write the results page here")
    parser.add_argument("--sample", action="store_true",
                        help="fail on a defect reported as PASS, list the other misses")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    rows, seed = read_rows(args.files)
    check_complete(rows, args.flips)
    counts, changing, figure = print_summary(rows, seed)
    misses = [row for row in rows if row["outcome"] == "miss"]
    for row in misses:
        print(f"report: miss: flip {row['flip']} golden {row['golden']} {row['register']} "
              f"bit {row['bit']} at cycle {row['cycle']}: {row['changes']} "
              f"[{row['memories']}] -> {row['report']} ({miss_kind(row)})")
    kinds = collections.Counter(miss_kind(row) for row in misses)
    if misses:
        print("report: misses by kind: " +
              ", ".join(f"{kinds[kind]} {kind}" for kind, _ in MISS_KINDS))
    for row in rows:
        if row["outcome"] in ("hang", "no_verdict"):
            print(f"report: {row['outcome']}: flip {row['flip']} {row['register']} "
                  f"bit {row['bit']} at cycle {row['cycle']}: {row['changes']}")

    if args.write:
        with open(args.write, "w", encoding="utf-8") as handle:
            handle.write(results_page(rows, seed))
        print(f"report: wrote {args.write}")
        if figure > TARGET_PERCENT:
            sys.exit(f"report: FAILED, {figure:.2f}% of the outcome-changing flips end in "
                     "PASS or REPAIRED")
    if args.sample and kinds["defect"]:
        sys.exit(f"report: FAILED, {kinds['defect']} flips report a memory with defects as PASS")
    print("report: passed")


if __name__ == "__main__":
    main()
