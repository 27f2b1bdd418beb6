#!/usr/bin/env python3
# Write or check generated files
"""Shared by the table generators: write each generated file, or compare it."""

from pathlib import Path


def write_or_check(targets, check):
    """Write every text to its path, or compare with --check; 1 on a mismatch."""
    status = 0
    for path, text in targets.items():
        path = Path(path)
        if check:
            if not path.exists() or path.read_text() != text:
                print(f"mismatch: {path}")
                status = 1
            else:
                print(f"match: {path}")
        else:
            path.parent.mkdir(parents=True, exist_ok=True)
            path.write_text(text)
            print(f"wrote {path}")
    return status
