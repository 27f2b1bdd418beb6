#!/usr/bin/env python3
# Fault-injection campaign report core
"""Shared by the campaign reports: result files, tallies, checks and page parts."""

import argparse
import collections
import sys
import textwrap

# Columns every result line starts with; a campaign adds its own before the report
COMMON_COLUMNS = ("flip", "group", "golden", "partition", "register", "bit", "cycle", "cycles",
                  "outcome", "changes")
NUMBER_COLUMNS = ("flip", "group", "bit", "cycle", "cycles")
TARGET_PERCENT = 1.0
WIDTH = 79


class Campaign:
    """What one campaign adds to the shared report; the subclasses fill it in."""

    description = ""
    extra_columns = ("report",)
    outcomes = ()
    goldens = ()
    pass_words = "a pass"
    listed = ("hang",)

    @property
    def columns(self):
        return COMMON_COLUMNS + tuple(self.extra_columns)

    def miss_line(self, row):
        return (f"report: miss: flip {row['flip']} golden {row['golden']} {row['register']} "
                f"bit {row['bit']} at cycle {row['cycle']}: {row['changes']} -> {row['report']}")

    def miss_summary(self, misses):
        return []

    def sample_failure(self, rows):
        return None

    def results_page(self, rows, seed):
        raise NotImplementedError


def fail(message):
    sys.exit(f"report: {message}")


def read_file(campaign, path):
    """Rows and header of one result file; any line that does not parse stops the report."""
    header = None
    columns = None
    rows = []
    with open(path, encoding="utf-8") as handle:
        for line_number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            where = f"{path}:{line_number}"
            if line.startswith("# seed "):
                words = line.split()
                if header is not None or len(words) != 7 or words[3] != "per_group" or \
                        words[5] != "targets":
                    fail(f"{where}: malformed header: {line}")
                header = (words[2], int(words[4]), int(words[6]))
                continue
            if line.startswith("# flip\t"):
                columns = tuple(line[2:].split("\t"))
                if columns != campaign.columns:
                    fail(f"{where}: columns {', '.join(columns)}, expected "
                         f"{', '.join(campaign.columns)}")
                continue
            if header is None or columns is None:
                fail(f"{where}: line before the seed and column lines: {line}")
            fields = line.split("\t")
            if len(fields) != len(campaign.columns) or "" in fields:
                fail(f"{where}: malformed line: {line}")
            row = dict(zip(campaign.columns, fields))
            try:
                for key in NUMBER_COLUMNS:
                    row[key] = int(row[key])
            except ValueError:
                fail(f"{where}: malformed number: {line}")
            if row["outcome"] not in campaign.outcomes:
                fail(f"{where}: unknown outcome {row['outcome']}")
            if row["golden"] not in campaign.goldens:
                fail(f"{where}: unknown golden outcome {row['golden']}")
            if row["group"] != row["flip"] // header[1]:
                fail(f"{where}: flip {row['flip']} in group {row['group']}, "
                     f"{header[1]} flips per group")
            rows.append(row)
    if header is None or columns is None:
        fail(f"{path}: no seed or column line, the run did not start")
    return header, rows


def read_rows(campaign, paths):
    """Rows of every file, sorted by flip, and the one seed they share."""
    headers = set()
    rows = []
    for path in paths:
        header, file_rows = read_file(campaign, path)
        headers.add(header)
        rows.extend(file_rows)
    if len(headers) != 1:
        fail(f"the files disagree on seed, flips per group or targets: {sorted(headers)}")
    return sorted(rows, key=lambda row: row["flip"]), headers.pop()[0]


def check_complete(rows, flips):
    if [row["flip"] for row in rows] != list(range(flips)):
        fail(f"{len(rows)} flips recorded, expected flips 0 to {flips - 1} once each")


def summary(rows):
    counts = collections.Counter(row["outcome"] for row in rows)
    changing = len(rows) - counts["no_effect"]
    figure = 100.0 * counts["miss"] / changing if changing else 0.0
    return counts, changing, figure


def print_summary(campaign, rows, seed):
    counts, changing, figure = summary(rows)
    print(f"report: seed {seed}, {len(rows)} flips, " +
          ", ".join(f"{counts[name]} {name}" for name in campaign.outcomes))
    print(f"report: {counts['miss']} misses in {changing} outcome-changing flips, "
          f"{figure:.2f}% (target at most {TARGET_PERCENT:g}%)")
    return counts, changing, figure


def changes(row):
    return [] if row["changes"] == "-" else row["changes"].split(",")


# Page parts

def number(value):
    return f"{value:,}"


def wrap(text, hyphens=True):
    return textwrap.wrap(text, WIDTH, break_on_hyphens=hyphens)


def heading(title, underline):
    return [title, underline * len(title), ""]


def table(headers, lines):
    text = [".. list-table::", "   :header-rows: 1", ""]
    for row in [headers] + lines:
        for index, cell in enumerate(row):
            marker = "   * - " if index == 0 else "     - "
            text.append(marker + (str(cell) if cell != "" else " "))
    return "\n".join(text) + "\n"


def page_head(title, script, target, seed_text):
    lines = heading(title, "=")
    lines.append(f"This page is generated by {script} from the output of")
    lines.append(f"``make {target}``. Do not edit it by hand.")
    lines.append("")
    lines.extend(wrap(seed_text, hyphens=False))
    lines.append("")
    return lines


def target_rows(counts, changing, figure, quiet):
    """Last rows of the outcome table: the figure, its target and the figure without the alarm."""
    quiet_figure = 100.0 * counts["miss"] / quiet if quiet else 0.0
    met = figure <= TARGET_PERCENT
    return [["outcome changed", number(changing)],
            ["misses per outcome-changing flip", f"{figure:.2f}%"],
            ["target", f"at most {TARGET_PERCENT:g}%, {'met' if met else 'missed'}"],
            ["misses per outcome-changing flip without the alarm",
             f"{quiet_figure:.2f}% ({number(counts['miss'])} of {number(quiet)})"]]


def counts_by(campaign, rows, key, partitions):
    """Outcome counts by golden outcome, partition or register, in the partition order."""

    def rank(name):
        return partitions.index(name) if name in partitions else len(partitions)

    grouped = {}
    order = {}
    for row in rows:
        grouped.setdefault(row[key], collections.Counter())[row["outcome"]] += 1
        order[row[key]] = (rank(row["partition"]), row["partition"], row[key])
    lines = []
    # Golden outcomes put PASS first, the other keys follow the partitions
    def place(name):
        return order[name] if key != "golden" else name != "PASS"

    for name in sorted(grouped, key=place):
        counter = grouped[name]
        label = f"``{name}``" if key == "register" else name
        lines.append([label, number(sum(counter.values()))] +
                     [number(counter[outcome]) for outcome in campaign.outcomes])
    return lines


def flip_section(title, rows, render, after=()):
    """A section listing flips, or None when there are none."""
    lines = heading(title, "-")
    if rows:
        lines.append(render(rows))
        lines.extend(after)
    else:
        lines.append("None.")
        lines.append("")
    return lines


def flip_table(rows, with_report, extra=()):
    """Flips with register, bit, cycle and changes, then the campaign's (header, cell) pairs."""
    headers = ["Flip", "Golden", "Register", "Bit", "Cycle", "Changed"]
    headers += [header for header, _ in extra]
    if with_report:
        headers.append("Reported")
    lines = []
    for row in rows:
        line = [row["flip"], row["golden"], f"``{row['register']}``", row["bit"],
                f"{row['cycle']} of {row['cycles']}", ", ".join(changes(row))]
        line += [cell(row) for _, cell in extra]
        if with_report:
            line.append(row["report"])
        lines.append(line)
    return table(headers, lines)


def page_tail(campaign, rows, outcome_headers, partitions, extra=()):
    """Last sections of a page: the runs that never ended and the flips by register."""
    lines = flip_section(
        "Runs that never ended", [row for row in rows if row["outcome"] == "hang"],
        lambda hangs: flip_table(hangs, False, extra))
    lines.extend(heading("Flips by register", "-"))
    lines.append(table(["Register", "Flips"] + outcome_headers,
                       counts_by(campaign, rows, "register", partitions)))
    return "\n".join(lines)


def main(campaign):
    parser = argparse.ArgumentParser(description=campaign.description)
    parser.add_argument("--flips", type=int, required=True, help="flips the run must hold")
    parser.add_argument("--write", help="write the results page here")
    parser.add_argument("--sample", action="store_true",
                        help="fail on a miss the campaign never allows, list the other misses")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    # Read and check the result files
    rows, seed = read_rows(campaign, args.files)
    check_complete(rows, args.flips)
    counts, changing, figure = print_summary(campaign, rows, seed)

    # List the misses and the runs without an end
    misses = [row for row in rows if row["outcome"] == "miss"]
    for row in misses:
        print(campaign.miss_line(row))
    for line in campaign.miss_summary(misses):
        print(line)
    for row in rows:
        if row["outcome"] in campaign.listed:
            print(f"report: {row['outcome']}: flip {row['flip']} {row['register']} "
                  f"bit {row['bit']} at cycle {row['cycle']}: {row['changes']}")

    # Write the page and hold the figure to its target
    if args.write:
        with open(args.write, "w", encoding="utf-8") as handle:
            handle.write(campaign.results_page(rows, seed))
        print(f"report: wrote {args.write}")
        if figure > TARGET_PERCENT:
            fail(f"FAILED, {figure:.2f}% of the outcome-changing flips end in "
                 f"{campaign.pass_words}")
    if args.sample:
        message = campaign.sample_failure(rows)
        if message:
            fail(f"FAILED, {message}")
    print("report: passed")
