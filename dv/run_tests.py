#!/usr/bin/env python3
"""Run the testbenches over their test lists and report the results.

The simulator command comes from the KPU_SIM_ environment variables, which
the Makefile sets, so run this through `make test`.
"""

import argparse
import json
import os
import re
import resource
import shlex
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
BUILDS = ("small", "large")
PASS_MARK = "TEST PASSED"
FAIL_MARK = "TEST FAILED"
KNOWN_ENTRY = re.compile(r"^\*\s+``([^`]+)``\s+\((small|large)\)\s*:")

# Each bench has its own list folder under dv/ and its own row command. A
# list's name is the file name without .list, and must be unique over all
# benches.
BENCHES = (
    ("chip", "tests", "row"),
    ("icc", "icc", "icc_row"),
)


class ListError(Exception):
    pass


# TEST LISTS

def read_lists(tests_dir, bench="chip"):
    """Every list of the folder; those in release/ are outside `make test`."""
    entries = []
    list_files = sorted(tests_dir.glob("*.list"))
    if not list_files:
        raise ListError(f"no test lists in {tests_dir}")
    list_files += sorted((tests_dir / "release").glob("*.list"))
    for path in list_files:
        in_ci = path.parent == tests_dir
        stem = path.stem if in_ci else f"release/{path.stem}"
        count = len(entries)
        for number, raw in enumerate(path.read_text().splitlines(), 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            where = f"{stem}.list:{number}"
            if len(words) < 3:
                raise ListError(f"{where}: expected '<test> <small|large> <seed>'")
            name, build, seed = words[:3]
            if build not in BUILDS:
                raise ListError(f"{where}: build must be small or large, not {build}")
            if not seed.isdigit():
                raise ListError(f"{where}: seed must be a number, not {seed}")
            plusargs = words[3:]
            for arg in plusargs:
                if not arg.startswith("+"):
                    raise ListError(f"{where}: {arg} is not a plusarg")
            entries.append({
                "bench": bench,
                "list": stem,
                "ci": in_ci,
                "name": name,
                "build": build,
                "seed": int(seed),
                "plusargs": plusargs,
            })
        if len(entries) == count:
            raise ListError(f"{stem}.list holds no test")
    return entries


def read_all_lists(dv_dir):
    entries = []
    owner = {}
    for bench, folder, _ in BENCHES:
        for entry in read_lists(dv_dir / folder, bench):
            if owner.setdefault(entry["list"], bench) != bench:
                raise ListError(f"list {entry['list']} is in the folders of two benches")
            entries.append(entry)
    return entries


def read_known_issues(path):
    """Return {(test, build): reason} from the "Failing tests" section."""
    known = {}
    if not path.exists():
        return known
    lines = path.read_text().splitlines()
    in_section = False
    for index, line in enumerate(lines):
        underline = lines[index + 1] if index + 1 < len(lines) else ""
        if underline and set(underline) <= set("=-~^") and len(underline) >= len(line) > 0:
            in_section = line.strip() == "Failing tests"
            continue
        if in_section:
            match = KNOWN_ENTRY.match(line.strip())
            if match:
                reason = line.split(":", 1)[1].strip()
                known[(match.group(1), match.group(2))] = reason
    return known


# SIMULATOR SETTINGS

def simulator_settings():
    names = ("KPU_SIM_CMD", "KPU_SIM_ROW", "KPU_ICC_SIM_ROW", "KPU_SIM_BATCH",
             "KPU_SIM_BATCH_RECORDS",
             "KPU_SIM_BATCH_ROW_LOGS", "KPU_SIM_BATCH_RECORD_RE", "KPU_SIM_SMALL_DEFINE",
             "KPU_SIM_ERROR_RE", "KPU_SIM_BUILD_ERROR_RE")
    missing = [name for name in names if not os.environ.get(name)]
    if missing:
        sys.exit("error: simulator settings missing from the environment ("
                 + ", ".join(missing) + "); run through `make test`")
    return {
        "cmd": os.environ["KPU_SIM_CMD"],
        "row": os.environ["KPU_SIM_ROW"],
        "icc_row": os.environ["KPU_ICC_SIM_ROW"],
        "batch": os.environ["KPU_SIM_BATCH"],
        "records": os.environ["KPU_SIM_BATCH_RECORDS"],
        "row_logs": shlex.split(os.environ["KPU_SIM_BATCH_ROW_LOGS"]),
        "record_re": re.compile(os.environ["KPU_SIM_BATCH_RECORD_RE"]),
        "small": shlex.split(os.environ["KPU_SIM_SMALL_DEFINE"]),
        "error_re": re.compile(os.environ["KPU_SIM_ERROR_RE"], re.MULTILINE),
        "build_error_re": re.compile(os.environ["KPU_SIM_BUILD_ERROR_RE"],
                                     re.MULTILINE),
    }


def fill(template, values, lists=None):
    """Split a command template and fill in its placeholders."""
    lists = lists or {}
    words = []
    for word in shlex.split(template):
        if word in lists:
            words.extend(lists[word])
            continue
        for key, value in values.items():
            word = word.replace(key, value)
        words.append(word)
    return words


def command_line(settings, entry, rtl_dir, dv_dir, template="cmd"):
    checkers = sorted(str(path) for path in (dv_dir / "checkers").glob("*.sv"))
    lists = {
        "{checkers}": checkers,
        "{plusargs}": entry["plusargs"],
        "{defines}": settings["small"] if entry["build"] == "small" else [],
    }
    values = {
        "{rtl}": str(rtl_dir),
        "{dv}": str(dv_dir),
        "{tools}": str(ROOT / "tools"),
        "{test}": entry["name"],
        "{seed}": str(entry["seed"]),
    }
    return fill(settings[template], values, lists)


# ONE TEST

def judge(returncode, log_text, settings):
    """Return (status, reason); status is pass, fail or build."""
    if settings["build_error_re"].search(log_text) and PASS_MARK not in log_text \
            and FAIL_MARK not in log_text:
        return "build", "did not compile"
    reasons = []
    if returncode != 0:
        reasons.append(f"exit code {returncode}")
    if FAIL_MARK in log_text:
        reasons.append(FAIL_MARK)
    error = settings["error_re"].search(log_text)
    if error:
        line = log_text[error.start():].splitlines()[0]
        reasons.append(f"error line: {line.strip()}")
    if PASS_MARK not in log_text:
        reasons.append(f"no {PASS_MARK}")
    if reasons:
        return "fail", "; ".join(reasons)
    return "pass", ""


def caught(log_text, settings):
    """True when the testbench or a checker reported the failure itself,
    not only the simulator's exit status or a missing pass line."""
    if FAIL_MARK in log_text:
        return True
    return any(not settings["build_error_re"].search(match.group(0))
               for match in settings["error_re"].finditer(log_text))


def run_one(entry, settings, rtl_dir, dv_dir, log_dir, timeout):
    words = command_line(settings, entry, rtl_dir, dv_dir)
    log_path = log_dir / f"{entry['id']}.log"
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write("# " + shlex.join(words) + "\n")
        log.flush()
        process = subprocess.Popen(words, stdout=log, stderr=subprocess.STDOUT,
                                   cwd=ROOT, start_new_session=True)
        try:
            returncode = process.wait(timeout=timeout)
            timed_out = False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            returncode = process.wait()
            timed_out = True
    elapsed = time.monotonic() - start
    text = log_path.read_text(errors="replace")
    if timed_out:
        status, reason = "timeout", f"wall-clock limit of {timeout} s"
    else:
        status, reason = judge(returncode, text, settings)
    return dict(entry, status=status, reason=reason, caught=caught(text, settings),
                seconds=round(elapsed, 1), log=str(log_path))


# BATCH
# Every selected test is a row of one batch, which compiles each build once
# and writes the records of its rows when the last one ends.

def read_durations(path):
    durations = {}
    if path.exists():
        for raw in path.read_text().splitlines():
            words = raw.split("#", 1)[0].split()
            if len(words) == 2:
                durations[words[0]] = float(words[1])
    return durations


# A batch that runs past its wall-clock limit is stopped, and every row
# without a record fails. The limit is 1.5 times the longer of its longest
# row and its rows' sum shared over its lanes, plus two minutes for the
# compiles. A row without a figure counts as the longest figure there is, or
# as its own time-out when there is none. The figures were taken under full
# load, so their sum over the lanes is already an eighth (eight lanes) to a
# quarter (two) longer than make test takes on as many cores of its own.
BATCH_FACTOR = 1.5
BATCH_COMPILE_SECONDS = 120


def batch_limit(entries, durations, lanes, timeout):
    longest = max(durations.values(), default=timeout)
    seconds = [durations.get(entry["id"], longest) for entry in entries]
    expected = max(max(seconds), sum(seconds) / max(1, lanes))
    return round(BATCH_FACTOR * expected + BATCH_COMPILE_SECONDS)


def row_result(entry, record, settings, out, row, stopped=None):
    files = [out / name.replace("{row}", str(row)) for name in settings["row_logs"]]
    files = [path for path in files if path.exists()]
    text = "".join(path.read_text(errors="replace") for path in files)
    log_path = Path(entry["log"])
    with open(log_path, "a") as log:
        log.write(text)

    # A row's folder is made as it starts, and its logs are last written as it ends.
    seconds = 0.0
    if files:
        seconds = max(path.stat().st_mtime for path in files) - files[0].parent.stat().st_mtime

    if record is None and stopped:
        status, reason = "timeout", f"unfinished when the batch was stopped at its " \
                                    f"wall-clock limit of {stopped} s"
    elif record is None:
        status, reason = "fail", "the batch gave no result for this test"
    elif record.group("timeout"):
        status, reason = "timeout", "wall-clock limit per test"
    else:
        status, reason = judge(int(record.group("status")), text, settings)
    return dict(entry, status=status, reason=reason, caught=caught(text, settings),
                seconds=round(seconds, 1), log=str(log_path))


def run_batch(entries, settings, rtl_dir, dv_dir, log_dir, jobs, timeout, limit):
    work = log_dir / "batch"
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    lanes = work / "lanes.txt"
    out = work / "out"

    rows = []
    templates = {bench: template for bench, _, template in BENCHES}
    for entry in entries:
        words = command_line(settings, entry, rtl_dir, dv_dir, templates[entry["bench"]])
        if any(not word or any(c.isspace() for c in word) for word in words):
            sys.exit(f"error: {entry['id']}: a word of its command holds a space")
        entry["log"] = str(log_dir / f"{entry['id']}.log")
        Path(entry["log"]).write_text("# " + shlex.join(words) + "\n")
        rows.append(" ".join(words))
    lanes.write_text("\n".join(rows) + "\n")

    words = fill(settings["batch"], {"{lanes}": str(lanes), "{out}": str(out),
                                     "{jobs}": str(max(1, jobs)), "{timeout}": str(timeout)})
    with open(work / "batch.log", "w") as batch_log:
        batch_log.write("# " + shlex.join(words) + "\n")
        batch_log.flush()
        process = subprocess.Popen(words, stdout=batch_log, stderr=subprocess.STDOUT,
                                   cwd=ROOT, start_new_session=True)
        stopped = None
        try:
            returncode = process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            returncode = process.wait()
            stopped = limit
        except BaseException:
            os.killpg(process.pid, signal.SIGKILL)
            raise

    records = {}
    records_path = out / settings["records"]
    if records_path.exists():
        for line in records_path.read_text().splitlines():
            match = settings["record_re"].match(line)
            if match:
                records[int(match.group("row"))] = match

    # A row that the batch gave no record for fails.
    results = []
    for row, entry in enumerate(entries):
        result = row_result(entry, records.get(row), settings, out, row, stopped)
        if row not in records and not stopped:
            result["reason"] += f" (batch exit code {returncode}, {work / 'batch.log'})"
        results.append(result)
    return results, stopped


# MAIN

def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--list", nargs="+", help="run only these lists (names without "
                        ".list; release/NAME for a list outside the default run)")
    parser.add_argument("--test", nargs="+", help="run only these tests")
    parser.add_argument("--build", choices=BUILDS, help="run only this build")
    parser.add_argument("--seed", type=int, help="run only this seed")
    parser.add_argument("--first", action="store_true",
                        help="run only the first line of each test and build")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int,
                        default=int(os.environ.get("TEST_TIMEOUT", "2400")),
                        help="wall-clock limit per test in seconds")
    parser.add_argument("--batch-limit", type=int,
                        help="wall-clock limit of the batch in seconds, in place of the "
                             "one drawn from the durations")
    parser.add_argument("--rtl", default="rtl", help="RTL folder holding kpu.f and icc/icc.f")
    parser.add_argument("--dv", default="dv", help="testbench folder")
    parser.add_argument("--out", default="build/tests", help="log folder")
    parser.add_argument("--json", help="also write the results to this file")
    parser.add_argument("--known", default="doc/known_issues.rst")
    parser.add_argument("--durations", default="dv/tests/durations.txt",
                        help="seconds per test of an earlier run, to start the longest first")
    args = parser.parse_args()

    settings = simulator_settings()
    rtl_dir = (ROOT / args.rtl).resolve()
    dv_dir = (ROOT / args.dv).resolve()
    log_dir = (ROOT / args.out).resolve()
    log_dir.mkdir(parents=True, exist_ok=True)
    for needed in ("kpu.f", "icc/icc.f"):
        if not (rtl_dir / needed).is_file():
            sys.exit(f"error: no {needed} in {rtl_dir}")

    try:
        entries = read_all_lists(dv_dir)
    except ListError as error:
        sys.exit(f"error: {error}")
    known = read_known_issues(ROOT / args.known)

    every_key = {(entry["name"], entry["build"]) for entry in entries}
    stale_known = sorted(key for key in known if key not in every_key)

    if args.list:
        names = {entry["list"] for entry in entries}
        missing = [name for name in args.list if name not in names]
        if missing:
            sys.exit("error: no test list " + ", ".join(missing))
        selected = [entry for entry in entries if entry["list"] in args.list]
    else:
        selected = [entry for entry in entries if entry["ci"]]
    if args.test:
        unknown = sorted(set(args.test) - {entry["name"] for entry in selected})
        if unknown:
            sys.exit("error: no test " + ", ".join(unknown) + " in the selected lists")
        selected = [entry for entry in selected if entry["name"] in args.test]
    if args.build:
        selected = [entry for entry in selected if entry["build"] == args.build]
    if args.seed is not None:
        selected = [entry for entry in selected if entry["seed"] == args.seed]
    if args.first:
        firsts = {}
        for entry in selected:
            firsts.setdefault((entry["name"], entry["build"]), entry)
        selected = list(firsts.values())
    if not selected:
        sys.exit("error: no test matches the selection")

    # Unique log names, also for a test that appears more than once.
    seen = {}
    for entry in selected:
        base = f"{entry['name']}.{entry['build']}.{entry['seed']}"
        seen[base] = seen.get(base, 0) + 1
        entry["id"] = base if seen[base] == 1 else f"{base}.{seen[base]}"

    # Longest tests first, so that no job slot idles at the end.
    durations = read_durations(ROOT / args.durations)
    selected.sort(key=lambda entry: (-durations.get(entry["id"], float("inf")),
                                     entry["build"] != "large"))

    start = time.monotonic()
    lanes = min(args.jobs, len(os.sched_getaffinity(0)))
    limit = args.batch_limit or batch_limit(selected, durations, lanes, args.timeout)
    print(f"{len(selected)} tests, batch limit {limit} s", flush=True)
    results, stopped = run_batch(selected, settings, rtl_dir, dv_dir, log_dir, args.jobs,
                                 args.timeout, limit)
    wall = time.monotonic() - start
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    cpu = usage.ru_utime + usage.ru_stime
    for result in results:
        label = "PASS" if result["status"] == "pass" else "FAIL"
        print(f"{label} {result['name']} {result['build']} "
              f"seed={result['seed']} ({result['seconds']} s)")

    results.sort(key=lambda result: result["id"])
    passed = [result for result in results if result["status"] == "pass"]
    failed = [result for result in results if result["status"] != "pass"]
    print(f"simulator time: {wall:.0f} s wall, {cpu:.0f} s CPU, {args.jobs} jobs")
    print(f"{len(passed)} passed, {len(failed)} failed")

    new_failures = 0
    for result in failed:
        key = (result["name"], result["build"])
        tag = "known" if key in known else "FAILED"
        if key not in known:
            new_failures += 1
        print(f"  {tag} {result['name']} {result['build']} seed={result['seed']}: "
              f"{result['status']}, {result['reason']} ({result['log']})")
    # A known issue that passed on every seed run is no longer an issue.
    failed_keys = {(result["name"], result["build"]) for result in failed}
    fixed_known = sorted({(result["name"], result["build"]) for result in passed
                          if (result["name"], result["build"]) in known} - failed_keys)
    for name, build in fixed_known:
        print(f"  error: {name} ({build}) passes but is listed as a known issue")
    for name, build in stale_known:
        print(f"  error: known issue {name} ({build}) is in no test list")
    if stopped:
        print(f"  error: the batch was stopped at its wall-clock limit of {stopped} s")

    if args.json:
        Path(args.json).write_text(json.dumps(results, indent=2) + "\n")
    times = "".join(f"{result['id']} {result['seconds']}\n" for result in results)
    (log_dir / "durations.txt").write_text(times)

    return 1 if new_failures or stale_known or fixed_known or stopped else 0


if __name__ == "__main__":
    sys.exit(main())
