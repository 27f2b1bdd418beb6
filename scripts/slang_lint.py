#!/usr/bin/env python3
# Slang waiver filter

import argparse
import fnmatch
import json
import sys


def load_waivers(path):
    waivers = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            body, _, reason = text.partition("#")
            fields = body.split()
            if len(fields) != 2 or not reason.strip():
                sys.exit(f"{path}:{number}: waiver needs a rule, a symbol pattern and a '# reason'")
            waivers.append({"rule": fields[0], "pattern": fields[1], "file": path, "line": number,
                            "used": 0})
    return waivers


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--waivers", required=True, action="append")
    parser.add_argument("--label", required=True)
    parser.add_argument("diagnostics")
    args = parser.parse_args()

    waivers = [waiver for path in args.waivers for waiver in load_waivers(path)]
    try:
        with open(args.diagnostics, encoding="utf-8") as handle:
            diagnostics = json.load(handle)
    except (OSError, json.JSONDecodeError) as error:
        sys.exit(f"{args.label}: cannot read diagnostics: {error}")

    # Match each warning to its waiver; errors are never waived
    failures = []
    for diagnostic in diagnostics:
        names = [diagnostic.get("symbolPath", ""), diagnostic.get("location", "")]
        waiver = None
        if diagnostic.get("severity") == "warning":
            for candidate in waivers:
                if candidate["rule"] == diagnostic.get("optionName") and any(
                    fnmatch.fnmatchcase(name, candidate["pattern"]) for name in names if name
                ):
                    waiver = candidate
                    break
        if waiver is None:
            failures.append(diagnostic)
        else:
            waiver["used"] += 1

    # Report the result; a waiver that matches nothing is stale and fails the run
    for diagnostic in failures:
        print(
            f"{args.label}: {diagnostic.get('severity')}: {diagnostic.get('location')}: "
            f"{diagnostic.get('message')} [-W{diagnostic.get('optionName')}] ({diagnostic.get('symbolPath', '')})"
        )
    stale = [waiver for waiver in waivers if waiver["used"] == 0]
    for waiver in stale:
        print(f"{args.label}: error: waiver on {waiver['file']}:{waiver['line']} matched nothing")
    waived = sum(waiver["used"] for waiver in waivers)
    print(f"{args.label}: {len(diagnostics)} diagnostics, {waived} waived, {len(failures)} open, "
          f"{len(stale)} stale waivers")
    return 1 if failures or stale else 0


if __name__ == "__main__":
    sys.exit(main())
