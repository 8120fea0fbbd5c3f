#!/usr/bin/env python3
"""Run the current limiter's unit testbench over its test list.

The simulator's row and batch commands come from the KPU_SIM_BATCH and
KPU_ICC_SIM_ROW environment variables, which the Makefile sets, so run this
through `make test-icc`. Every row must pass: this bench does not read the
known issues list.
"""

import argparse
import os
import re
import resource
import shlex
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

MEASURE = re.compile(r"^MEASURE .*$", re.MULTILINE)


def read_list(path):
    entries = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        where = f"{path.name}:{number}"
        if len(words) < 3:
            raise run_tests.ListError(f"{where}: expected '<test> <small|large> <seed>'")
        name, build, seed = words[:3]
        if build not in run_tests.BUILDS:
            raise run_tests.ListError(f"{where}: build must be small or large, not {build}")
        if not seed.isdigit():
            raise run_tests.ListError(f"{where}: seed must be a number, not {seed}")
        for arg in words[3:]:
            if not arg.startswith("+"):
                raise run_tests.ListError(f"{where}: {arg} is not a plusarg")
        entries.append({"name": name, "build": build, "seed": int(seed),
                        "plusargs": words[3:]})
    if not entries:
        raise run_tests.ListError(f"{path.name} holds no test")
    return entries


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--list", default="dv/icc/icc.list")
    parser.add_argument("--test", nargs="+", help="run only these tests")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=600,
                        help="wall-clock limit per row in seconds")
    parser.add_argument("--rtl", default="rtl", help="RTL folder holding icc/icc.f")
    parser.add_argument("--out", default="build/icc", help="log folder")
    args = parser.parse_args()

    settings = run_tests.simulator_settings()
    row_template = os.environ.get("KPU_ICC_SIM_ROW")
    if not row_template:
        sys.exit("error: KPU_ICC_SIM_ROW missing from the environment; run through "
                 "`make test-icc`")
    rtl_dir = (ROOT / args.rtl).resolve()
    dv_dir = ROOT / "dv"
    log_dir = (ROOT / args.out).resolve()
    if not (rtl_dir / "icc" / "icc.f").is_file():
        sys.exit(f"error: no icc/icc.f in {rtl_dir}")

    try:
        entries = read_list(ROOT / args.list)
    except run_tests.ListError as error:
        sys.exit(f"error: {error}")
    if args.test:
        unknown = sorted(set(args.test) - {entry["name"] for entry in entries})
        if unknown:
            sys.exit("error: no test " + ", ".join(unknown) + " in the list")
        entries = [entry for entry in entries if entry["name"] in args.test]

    shutil.rmtree(log_dir, ignore_errors=True)
    log_dir.mkdir(parents=True)
    work = log_dir / "batch"
    work.mkdir()
    out = work / "out"

    rows = []
    seen = {}
    for entry in entries:
        base = f"{entry['name']}.{entry['build']}.{entry['seed']}"
        seen[base] = seen.get(base, 0) + 1
        entry["id"] = base if seen[base] == 1 else f"{base}.{seen[base]}"
        values = {"{rtl}": str(rtl_dir), "{dv}": str(dv_dir), "{tools}": str(ROOT / "tools"),
                  "{test}": entry["name"], "{seed}": str(entry["seed"])}
        lists = {"{plusargs}": entry["plusargs"],
                 "{defines}": settings["small"] if entry["build"] == "small" else []}
        words = run_tests.fill(row_template, values, lists)
        if any(not word or any(c.isspace() for c in word) for word in words):
            sys.exit(f"error: {entry['id']}: a word of its command holds a space")
        entry["log"] = str(log_dir / f"{entry['id']}.log")
        Path(entry["log"]).write_text("# " + shlex.join(words) + "\n")
        rows.append(" ".join(words))
    lanes = work / "lanes.txt"
    lanes.write_text("\n".join(rows) + "\n")

    words = run_tests.fill(settings["batch"], {"{lanes}": str(lanes), "{out}": str(out),
                                               "{jobs}": str(max(1, args.jobs)),
                                               "{timeout}": str(args.timeout)})
    start = time.monotonic()
    with open(work / "batch.log", "w") as batch_log:
        batch_log.write("# " + shlex.join(words) + "\n")
        batch_log.flush()
        returncode = subprocess.call(words, stdout=batch_log, stderr=subprocess.STDOUT,
                                     cwd=ROOT)
    wall = time.monotonic() - start
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    cpu = usage.ru_utime + usage.ru_stime

    records = {}
    records_path = out / settings["records"]
    if records_path.exists():
        for line in records_path.read_text().splitlines():
            match = settings["record_re"].match(line)
            if match:
                records[int(match.group("row"))] = match

    results = []
    for row, entry in enumerate(entries):
        result = run_tests.row_result(entry, records.get(row), settings, out, row)
        if row not in records:
            result["reason"] += f" (batch exit code {returncode}, {work / 'batch.log'})"
        results.append(result)

    for result in results:
        label = "PASS" if result["status"] == "pass" else "FAIL"
        plusargs = " ".join(result["plusargs"])
        print(f"{label} {result['name']} {result['build']} seed={result['seed']}"
              f"{' ' + plusargs if plusargs else ''} ({result['seconds']} s)")
        text = Path(result["log"]).read_text(errors="replace")
        for line in MEASURE.findall(text):
            print(f"  {line}")

    failed = [result for result in results if result["status"] != "pass"]
    print(f"simulator time: {wall:.0f} s wall, {cpu:.0f} s CPU, {args.jobs} jobs")
    print(f"{len(results) - len(failed)} passed, {len(failed)} failed")
    for result in failed:
        print(f"  FAILED {result['name']} {result['build']} seed={result['seed']}: "
              f"{result['status']}, {result['reason']} ({result['log']})")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
