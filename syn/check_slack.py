#!/usr/bin/env python3
import argparse
import math
import sys

KEYS = ("worst_setup_slack", "total_negative_slack")


def read_figures(path):
    figures = {}
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            words = line.split()
            if len(words) != 2 or words[0] not in KEYS or words[0] in figures:
                raise ValueError(f"{path}: unparsed line: {line.rstrip()}")
            try:
                value = float(words[1])
            except ValueError:
                raise ValueError(f"{path}: unparsed figure: {line.rstrip()}") from None
            if not math.isfinite(value):
                raise ValueError(f"{path}: unparsed figure: {line.rstrip()}")
            figures[words[0]] = value
    return figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("slack_file")
    args = parser.parse_args()

    try:
        figures = read_figures(args.slack_file)
    except (OSError, ValueError) as error:
        print(f"synth: FAIL {error}")
        return 1

    failures = [f"{key} missing" for key in KEYS if key not in figures]
    worst = figures.get("worst_setup_slack")
    total = figures.get("total_negative_slack")
    if worst is not None:
        print(f"synth: worst setup slack {worst:+.1f} ps")
        if worst < 0:
            failures.append(f"negative worst setup slack: {worst:.1f} ps")
    if total is not None:
        print(f"synth: total negative slack {total:.1f} ps")
        if total != 0:
            failures.append(f"non-zero total negative slack: {total:.1f} ps")

    for failure in failures:
        print(f"synth: FAIL {failure}")
    if failures:
        return 1
    print("synth: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
