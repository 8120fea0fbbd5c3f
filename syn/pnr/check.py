#!/usr/bin/env python3
import argparse
import sys

CORNERS = ("WC", "BC")
GAPS = {
    "inputs_without_delay": "inputs without a minimum or maximum delay",
    "outputs_without_delay": "outputs without a minimum or maximum delay",
    "unconstrained_endpoints": "unconstrained timing endpoints",
}
KEYS = ["cells", "area", "utilization", "nets", "unrouted", "drc", *GAPS]
KEYS += [f"{kind}_{corner}" for corner in CORNERS for kind in ("setup", "hold")]


def read_summary(path):
    figures = {}
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            words = line.split()
            if len(words) != 2:
                raise ValueError(f"{path}: unparsed line: {line.rstrip()}")
            figures[words[0]] = words[1]
    return figures


def number(figures, key):
    try:
        return float(figures[key])
    except (KeyError, ValueError):
        return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--summary", required=True)
    parser.add_argument("--equiv-status", required=True)
    parser.add_argument("--times", nargs=3, required=True)
    args = parser.parse_args()

    failures = []
    try:
        figures = read_summary(args.summary)
    except (OSError, ValueError) as error:
        print(f"error: {error}", file=sys.stderr)
        return 1

    values = {key: number(figures, key) for key in KEYS}
    for key, value in values.items():
        if value is None:
            failures.append(f"{key}: missing or unparsed in the summary")

    # LIMITS
    if values["unrouted"] is not None and values["unrouted"] != 0:
        failures.append(f"{values['unrouted']:.0f} nets not routed")
    if values["drc"] is not None and values["drc"] != 0:
        failures.append(f"{values['drc']:.0f} router DRC violations")
    for key, text in GAPS.items():
        if values[key] is not None and values[key] != 0:
            failures.append(f"{values[key]:.0f} {text}")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            slack = values[f"{kind}_{corner}"]
            if slack is not None and slack < 0:
                failures.append(f"negative {kind} slack at {corner}: {slack:.1f} ps")

    try:
        with open(args.equiv_status, encoding="utf-8") as handle:
            equiv_status = int(handle.read().strip())
    except (OSError, ValueError):
        equiv_status = None
    if equiv_status != 0:
        failures.append(f"equivalence not proved (exit {equiv_status})")

    try:
        start, layout_end, end = (int(open(path, encoding="utf-8").read()) for path in args.times)
        runtime = f"{(layout_end - start) / 60:.1f} min synthesis and layout, {(end - layout_end) / 60:.1f} min equivalence"
    except (OSError, ValueError):
        runtime = "unknown"

    # RESULTS
    def shown(key, digits=0):
        value = values[key]
        return "missing" if value is None else f"{value:.{digits}f}"

    rows = [
        ("cells", shown("cells")),
        ("area (um2)", shown("area", 1)),
        ("utilization (%)", shown("utilization", 1)),
        ("routed nets", f"{shown('nets')} ({shown('unrouted')} unrouted)"),
        ("router DRC violations", shown("drc")),
        ("inputs, outputs without delay", f"{shown('inputs_without_delay')}, {shown('outputs_without_delay')}"),
        ("unconstrained endpoints", shown("unconstrained_endpoints")),
    ]
    for corner in CORNERS:
        rows.append((f"worst setup slack {corner} (ps)", shown(f"setup_{corner}", 1)))
        rows.append((f"worst hold slack {corner} (ps)", shown(f"hold_{corner}", 1)))
    rows.append(("equivalence", "proved" if equiv_status == 0 else f"failed (exit {equiv_status})"))
    rows.append(("runtime", runtime))

    width = max(len(name) for name, _ in rows)
    for name, value in rows:
        print(f"pnr: {name:<{width}}  {value}")

    for failure in failures:
        print(f"pnr: FAIL {failure}")
    if failures:
        return 1
    print("pnr: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
