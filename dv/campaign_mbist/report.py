#!/usr/bin/env python3
"""Memory BIST fault-injection campaign summary and results page."""

import collections
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "scripts"))
import campaign_report as core  # noqa: E402

OUTCOME_HEADERS = ["No effect", "Alarm", "FAIL or ABORTED", "No verdict", "Never ended", "Miss"]
PARTITIONS = ("CTL_RUN", "CTL_MEM", "CTL_RESULT", "CTL_OTHER", "SEQ_RUN", "SEQ_STEP",
              "SEQ_ELEMENT", "SEQ_ADDRESS", "SEQ_EXPECT", "SEQ_CHECK", "BIRA_CONTROL",
              "BIRA_ANALYSIS", "BIRA_RESULT", "CMP_MARKER", "FUSE_READ", "FUSE_RECORD", "FUSE_HOLD",
              "REPAIR", "REPAIR_STAGED", "REGS_CONTROL", "REGS_CONFIG")
MISS_KINDS = (
    ("defect", "a memory with defects reads PASS"),
    ("untested-repair", "the repair word of a memory outside the run changed"),
    ("untested-result", "the result or a flag of a memory outside the run changed"),
    ("tested-repair", "a tested memory passed its verify run with another repair word"),
    ("tested-flags", "a flag of a tested memory changed"),
    ("pending", "only the pending flag of a staged repair word changed"),
)
OUTCOME_FIELDS = ("hang", "result", "repair", "repair-pins", "fault", "alarm")


def other_changes(row):
    return [name for name in core.changes(row) if name not in OUTCOME_FIELDS]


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


def memories_cell(row):
    return row["memories"].replace(",", ", ") if row["memories"] != "-" else ""


MEMORIES = (("Memories", memories_cell),)


class MbistCampaign(core.Campaign):
    description = __doc__
    extra_columns = ("memories", "report")
    outcomes = ("no_effect", "alarm", "fail", "no_verdict", "hang", "miss")
    goldens = ("PASS", "REPAIRED")
    pass_words = "PASS or REPAIRED"
    listed = ("hang", "no_verdict")

    def miss_line(self, row):
        return (f"report: miss: flip {row['flip']} golden {row['golden']} {row['register']} "
                f"bit {row['bit']} at cycle {row['cycle']}: {row['changes']} "
                f"[{row['memories']}] -> {row['report']} ({miss_kind(row)})")

    def miss_summary(self, misses):
        if not misses:
            return []
        kinds = collections.Counter(miss_kind(row) for row in misses)
        return ["report: misses by kind: " +
                ", ".join(f"{kinds[kind]} {kind}" for kind, _ in MISS_KINDS)]

    def sample_failure(self, rows):
        defects = sum(1 for row in rows if row["outcome"] == "miss" and miss_kind(row) == "defect")
        if defects:
            return f"{defects} flips report a memory with defects as PASS"
        return None

    def results_page(self, rows, seed):
        counts, changing, figure = core.summary(rows)
        golden = collections.Counter(row["golden"] for row in rows)
        side = sum(1 for row in rows if row["outcome"] == "no_effect" and other_changes(row))
        lines = core.page_head(
            "Memory BIST fault-injection campaign results", "dv/campaign_mbist/report.py",
            "fault-campaign-mbist",
            f"Seed ``{seed}``: {core.number(len(rows))} flips in "
            f"{core.number(len(set(r['group'] for r in rows)))} configurations, "
            f"{core.number(golden['PASS'])} of them on fault-free memories (golden PASS) and "
            f"{core.number(golden['REPAIRED'])} on memories with defects that the run repairs "
            f"(golden REPAIRED).")
        lines.append(core.table(
            ["Outcome", "Flips"],
            [["no effect on the outcome", core.number(counts["no_effect"])],
             ["of which with another value changed", core.number(side)],
             ["detected by the fault detection alarm", core.number(counts["alarm"])],
             ["reported FAIL, ABORTED or ABORTED WITH FAILS, or ``o_fault`` high",
              core.number(counts["fail"])],
             ["run ended without a verdict", core.number(counts["no_verdict"])],
             ["run never ended", core.number(counts["hang"])],
             ["miss: reported PASS or REPAIRED after a changed outcome",
              core.number(counts["miss"])]] +
            core.target_rows(counts, changing, figure, changing - counts["alarm"])))
        lines.extend(core.heading("Flips by golden outcome", "-"))
        lines.append(core.table(["Golden", "Flips"] + OUTCOME_HEADERS,
                                core.counts_by(self, rows, "golden", PARTITIONS)))
        lines.extend(core.heading("Flips by group of registers", "-"))
        lines.extend(core.wrap(
            "CTL, SEQ, BIRA, FUSE and REGS name the run control, the March sequencer, the "
            "shared analyzer, the fuse loader and the register file. BIRA_CONTROL holds the "
            "analyzer's memory under analysis, its pending result write and its checks, "
            "BIRA_ANALYSIS the initial repair and the sub-analyzers, BIRA_RESULT the result "
            "register of each memory with its parity bits, and CMP_MARKER the memory-end "
            "marker of the compare pipeline. REPAIR holds the "
            "repair words in use, REPAIR_STAGED the staged words and the low halves written to "
            "the registers, and REGS_CONFIG the parity-protected configuration with its parity "
            "bits."))
        lines.append("")
        lines.append(core.table(["Group", "Flips"] + OUTCOME_HEADERS,
                                core.counts_by(self, rows, "partition", PARTITIONS)))
        lines.extend(self.misses_section([row for row in rows if row["outcome"] == "miss"]))
        lines.extend(core.flip_section(
            "Runs without a verdict", [row for row in rows if row["outcome"] == "no_verdict"],
            lambda open_rows: core.flip_table(open_rows, True, MEMORIES)))
        lines.append(core.page_tail(self, rows, OUTCOME_HEADERS, PARTITIONS, MEMORIES))
        return "\n".join(lines)

    def misses_section(self, misses):
        lines = core.heading("Misses", "-")
        if not misses:
            return lines + ["None.", ""]
        kinds = collections.Counter(miss_kind(row) for row in misses)
        lines.extend(core.wrap(
            "The Memories column gives each memory whose result or repair word differs, as "
            "memory, golden result and, after >, the result read, then flags, repair or "
            "pending where the result flags, the repair word or only the pending flag of a "
            "staged word differ."))
        lines.append("")
        lines.append(core.table(["Kind of miss", "Flips"],
                                [[text, core.number(kinds[kind])] for kind, text in MISS_KINDS]))
        lines.append(core.flip_table(misses, True, MEMORIES))
        lines.extend(core.wrap(
            "The cycle counts from the start of the run to the rise of ``o_irq`` in the "
            "golden run. ``make fault-campaign-mbist-replay CAMPAIGN_MBIST_FLIP=<flip>`` "
            "reruns one flip with its golden run."))
        lines.append("")
        return lines


if __name__ == "__main__":
    core.main(MbistCampaign())
