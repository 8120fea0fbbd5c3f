#!/usr/bin/env python3
"""Judge a log of the elaboration check against its waivers."""

import argparse
import re
import sys
from pathlib import Path

HEADER = re.compile(r"^generated-by: gatesyn ")
NOTE = re.compile(r"^Note: \[[A-Z]+-\d+\] ")
WARNING = re.compile(r"^Warning: \[(?P<code>[A-Z]+-\d+)\] (?P<file>[^:\s]+):\d+: (?P<text>.*)$")


def read_waivers(path):
    """Lines of 'builds | code | file | signal | reason'."""
    waivers = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in raw.split("|")]
        if len(fields) != 5 or not all(fields):
            sys.exit(f"error: {path.name}:{number}: expected "
                     "'builds | code | file | signal | reason'")
        waivers.append({"builds": fields[0].split(), "code": fields[1], "file": fields[2],
                        "signal": fields[3], "where": f"{path.name}:{number}", "used": 0})
    return waivers


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--log", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--rtl", required=True, help="RTL folder as the check was given it")
    parser.add_argument("--waivers", default=str(Path(__file__).with_name("elab_waivers.txt")))
    args = parser.parse_args()

    waivers = read_waivers(Path(args.waivers))
    lines = Path(args.log).read_text(errors="replace").splitlines()
    problems = []
    if lines and HEADER.match(lines[0]):
        lines[0] = ""
    else:
        problems.append("no header line, so the check did not run as expected")

    # Warnings name files under the RTL folder given, waivers under rtl/.
    prefix = args.rtl.rstrip("/") + "/"
    for number, line in enumerate(lines, 1):
        if not line or NOTE.match(line):
            continue
        match = WARNING.match(line)
        if not match:
            problems.append(f"line {number} not understood: {line}")
            continue
        file_name = match.group("file")
        if file_name.startswith(prefix):
            file_name = "rtl/" + file_name[len(prefix):]
        for waiver in waivers:
            if args.build in waiver["builds"] and waiver["code"] == match.group("code") \
                    and waiver["file"] == file_name \
                    and re.search(rf"\b{re.escape(waiver['signal'])}\b", match.group("text")):
                waiver["used"] += 1
                break
        else:
            problems.append(f"warning without a waiver: {line}")

    problems += [f"stale waiver {waiver['where']}: no such warning in the {args.build} build"
                 for waiver in waivers if args.build in waiver["builds"] and not waiver["used"]]
    for problem in problems:
        print(f"error: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
