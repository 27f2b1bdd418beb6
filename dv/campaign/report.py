#!/usr/bin/env python3
"""Fault-injection campaign summary and results page."""

import collections
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "scripts"))
import campaign_report as core  # noqa: E402

OUTCOME_HEADERS = ["No effect", "Detected", "No verdict", "Never ended", "Miss"]
PARTITIONS = ("RX_FRAME", "RX_DECODE", "SEQ_LOAD", "SEQ_CAPTURE", "CTL", "REGS", "SRC", "SLICE",
              "OCC_OWNER", "OCC_PULSE", "CWDEC", "LB_RUN", "LB_SESSION", "LB_CAPTURE", "LB_LOAD",
              "LB_COMPARE", "LB_CONTROL", "LB_TAP", "LB_PREFETCH", "LB_RESULT_HI", "LB_RESULT_LO",
              "LB_CONFIG", "LB_DESCRIPTOR", "CAPTURE_CHECK", "CUT_RESET_TIMER", "LB_APB")


class LbistCampaign(core.Campaign):
    description = __doc__
    outcomes = ("no_effect", "detected", "no_verdict", "hang", "miss")
    goldens = ("PASS", "FAIL")

    def sample_failure(self, rows):
        defective = [row for row in rows if row["outcome"] == "miss" and row["golden"] == "FAIL"]
        if defective:
            return f"{len(defective)} flips turn a defective CUT into a pass"
        return None

    def results_page(self, rows, seed):
        counts, changing, figure = core.summary(rows)
        golden = collections.Counter(row["golden"] for row in rows)
        alarms = sum(1 for row in rows
                     if row["outcome"] == "detected" and ", alarm" in row["report"])
        lines = core.page_head(
            "Fault-injection campaign results", "dv/campaign/report.py", "fault-campaign",
            f"Seed ``{seed}``: {core.number(len(rows))} flips in "
            f"{core.number(len(set(r['group'] for r in rows)))} configurations, "
            f"{core.number(golden['PASS'])} of them on a fault-free CUT (golden PASS) and "
            f"{core.number(golden['FAIL'])} on a CUT with a stuck-at defect that the sessions "
            f"detect (golden FAIL).")
        lines.append(core.table(
            ["Outcome", "Flips"],
            [["no effect", core.number(counts["no_effect"])],
             ["detected: FAIL or ABORTED reported, or ``o_fault`` high",
              core.number(counts["detected"])],
             ["of which with the fault detection alarm", core.number(alarms)],
             ["run ended without a verdict", core.number(counts["no_verdict"])],
             ["run never ended", core.number(counts["hang"])],
             ["miss: reported pass after a changed outcome", core.number(counts["miss"])]] +
            core.target_rows(counts, changing, figure, changing - alarms)))
        lines.extend(core.heading("Flips by golden outcome", "-"))
        lines.append(core.table(["Golden", "Flips"] + OUTCOME_HEADERS,
                                core.counts_by(self, rows, "golden", PARTITIONS)))
        lines.extend(core.heading("Flips by partition", "-"))
        lines.extend(core.wrap(
            "LB_CONFIG holds the parity-protected CTRL, TIMING, QUIESCE_TIMEOUT, WATCHDOG and "
            "TABLE_TAG fields of the LBIST register file and LB_DESCRIPTOR the session "
            "descriptors, each with its parity bits. CAPTURE_CHECK holds the flops of the capture "
            "pulse check and CUT_RESET_TIMER the second CUT reset timer of the clock controller, "
            "whose disagreement with the first sets the alarm. LB_APB holds the request that the "
            "APB front end registers in the setup phase of a transfer (the page flag, the "
            "verdict, the read flag and the write, word and strobe fields) and its answer flags "
            "(ready and error), which no check watches. The other rows are the fault detection "
            "partitions."))
        lines.append("")
        lines.append(core.table(["Partition", "Flips"] + OUTCOME_HEADERS,
                                core.counts_by(self, rows, "partition", PARTITIONS)))
        lines.extend(core.flip_section(
            "Misses", [row for row in rows if row["outcome"] == "miss"],
            lambda misses: core.flip_table(misses, True),
            core.wrap("The cycle counts from the CTRL.START write to the rise of ``o_irq`` in "
                      "the golden run. ``make fault-campaign-replay CAMPAIGN_FLIP=<flip>`` "
                      "reruns one flip with its golden run.") + [""]))
        lines.append(core.page_tail(self, rows, OUTCOME_HEADERS, PARTITIONS))
        return "\n".join(lines)


if __name__ == "__main__":
    core.main(LbistCampaign())
