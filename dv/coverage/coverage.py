#!/usr/bin/env python3
"""Measure line, branch and cover-point coverage of the RTL in Verilator.

Builds the testbench once per build, runs the test lists, merges the runs and
checks the results against the coverage goal. Run it through `make coverage`.
"""

import argparse
import concurrent.futures
import fnmatch
import json
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

GOAL = 90.0
BUILDS = ("small", "large")
PASS_MARK = "TEST PASSED"
ERROR_RE = re.compile(r"%Error|^ERROR:|^FATAL:|TEST FAILED", re.MULTILINE)

# VERILATOR
VERILATOR_FLAGS = [
    "--cc", "--exe", "--main", "--timing", "--assert",
    "--coverage-line", "--coverage-user",
    "--x-initial", "unique", "--x-assign", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--top-module", "tb_top",
]
# Verilator sets the initial state of the testbench and checkers too, not
# only of kpu_top, and the checkers' arming registers must start at 0, so
# every run starts from zeros.
RUN_PLUSARGS = ["+verilator+rand+reset+0"]

# COVER POINTS
# Each row of the test plan's cover point table and the labels that stand
# for it. A row is hit when every label matching one of its patterns is hit.
COVER_ROWS = [
    ("each mode (input-only, output-only, bidirectional, off)", ["cp_mode_*"]),
    ("filter width 1 and a width above 1,000", ["cp_filter_width_*"]),
    ("external assertion while driving, in the window, after it", ["cp_external_*"]),
    ("every lock group locked", ["cp_lock_*"]),
    ("W1C and hardware set in one cycle", ["cp_w1c_with_set"]),
    ("write and COMMIT in the commit cycle", ["cp_write_in_commit", "cp_commit_in_commit"]),
    ("each source the sole winner, and two sources tied",
     ["cp_sole_*", "cp_sources_tied"]),
    ("raise refused by hysteresis, raise after dwell", ["cp_raise_*"]),
    ("every duty from 0 to 32, slot length 1 and 32",
     ["cp_duty_*", "cp_slot_*"]),
    ("sensor low, high, stale, never sampled", ["cp_sensor_*"]),
    ("trip by two sensors, by zone loss", ["cp_trip_*"]),
    ("droop light only, heavy, masked", ["cp_droop_*"]),
    ("every sequencer state, abandoned lowering, fault and clear", ["cp_dvfs_*"]),
    ("each loop selected, tracking by budget and by applied sum", ["cp_loop_*"]),
    ("allocation with every class fitting, and one water-filled",
     ["cp_alloc_every_class_fits", "cp_alloc_water_filled"]),
    ("allocator overrun", ["cp_alloc_overrun"]),
    ("event dropped while pending, ring wrap", ["cp_log_*"]),
    ("residency read during a fold", ["cp_residency_*"]),
]
COVER_PAGE = "v_user/kpu_cover"
EXPECTED_LABELS = 4 + 2 + 3 + 8 + 1 + 2 + 9 + 2 + 35 + 4 + 2 + 3 + 10 + 5 + 2 + 1 + 2 + 1


class CoverageError(Exception):
    pass


def fail(message):
    raise CoverageError(message)


def run(words, cwd, log_path, timeout=None):
    with open(log_path, "a") as log:
        log.write("# " + shlex.join(str(word) for word in words) + "\n")
        log.flush()
        process = subprocess.Popen([str(word) for word in words], cwd=cwd, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


# TOOLS
def check_tools():
    missing = [tool for tool in ("verilator", "verilator_coverage", "cc", "make")
               if shutil.which(tool) is None]
    if missing:
        fail("not on PATH: " + " ".join(missing))
    version = subprocess.run(["verilator", "--version"], capture_output=True,
                             text=True).stdout.strip()
    if not version.startswith("Verilator 5."):
        fail(f"Verilator 5 is needed, found '{version}'")
    return version


# BUILD
def c_sources(list_path):
    """C files named in a file list, which Verilator would compile as C++."""
    sources = []
    for raw in list_path.read_text().splitlines():
        word = raw.split("//", 1)[0].strip()
        if word.endswith(".c"):
            sources.append((list_path.parent / word).resolve())
    return sources


def build_model(build, rtl_dir, out_dir, jobs):
    model_dir = out_dir / build
    model_dir.mkdir(parents=True, exist_ok=True)
    log_path = out_dir / f"build-{build}.log"
    log_path.write_text("")
    checkers = sorted(str(path) for path in (ROOT / "dv" / "checkers").glob("*.sv"))
    words = ["verilator", *VERILATOR_FLAGS, "--Mdir", model_dir,
             *(["-DKPU_SMALL"] if build == "small" else []),
             HERE / "coverage.vlt",
             "-F", rtl_dir / "macros" / "macros_sim.f", "-F", rtl_dir / "kpu.f",
             *checkers, HERE / "kpu_cover.sv", "-F", ROOT / "dv" / "tb" / "tb.f"]
    if run(words, ROOT, log_path) != 0:
        fail(f"{build} build: Verilator failed, see {log_path}")

    # C files are compiled as C, so their functions keep C linkage for DPI.
    for source in c_sources(ROOT / "dv" / "tb" / "tb.f"):
        target = model_dir / (source.stem + ".o")
        if not target.exists() or target.stat().st_mtime < source.stat().st_mtime:
            if run(["cc", "-c", "-o", target, source], model_dir, log_path) != 0:
                fail(f"{build} build: cc failed on {source.name}, see {log_path}")

    if run(["make", "-f", "Vtb_top.mk", "-j", str(jobs)], model_dir, log_path) != 0:
        fail(f"{build} build: C++ compile failed, see {log_path}")
    binary = model_dir / "Vtb_top"
    if not binary.exists():
        fail(f"{build} build: no Vtb_top in {model_dir}")
    return binary


# TESTS
def select(entries, subset_path, only_list, only_test):
    if subset_path:
        wanted = set()
        for raw in Path(subset_path).read_text().splitlines():
            line = raw.split("#", 1)[0].split()
            if not line:
                continue
            if len(line) != 3:
                fail(f"{subset_path}: expected '<test> <build> <seed>' in '{raw}'")
            wanted.add((line[0], line[1], int(line[2])))
        present = {(entry["name"], entry["build"], entry["seed"]) for entry in entries}
        absent = sorted(wanted - present)
        if absent:
            fail(f"{subset_path}: not in any test list: {absent}")
        entries = [entry for entry in entries
                   if (entry["name"], entry["build"], entry["seed"]) in wanted]
    if only_list:
        entries = [entry for entry in entries if entry["list"] == only_list]
    if only_test:
        entries = [entry for entry in entries if entry["name"] == only_test]
    if not entries:
        fail("no test matches the selection")
    seen = {}
    for entry in entries:
        base = f"{entry['name']}.{entry['build']}.{entry['seed']}"
        seen[base] = seen.get(base, 0) + 1
        entry["id"] = base if seen[base] == 1 else f"{base}.{seen[base]}"
    return entries


def run_test(entry, binary, out_dir, timeout):
    run_dir = out_dir / "runs" / entry["id"]
    shutil.rmtree(run_dir, ignore_errors=True)
    run_dir.mkdir(parents=True)
    log_path = run_dir / "sim.log"
    data_path = run_dir / "coverage.dat"
    words = [binary, f"+TEST={entry['name']}", f"+verilator+seed+{entry['seed']}",
             *RUN_PLUSARGS, f"+verilator+coverage+file+{data_path}", *entry["plusargs"]]
    start = time.monotonic()
    code = run(words, run_dir, log_path, timeout)
    seconds = round(time.monotonic() - start, 1)
    text = log_path.read_text(errors="replace")
    reasons = []
    if code is None:
        reasons.append(f"wall-clock limit of {timeout} s")
    elif code != 0:
        reasons.append(f"exit code {code}")
    error = ERROR_RE.search(text)
    if error:
        reasons.append("error line: " + text[error.start():].splitlines()[0].strip())
    if PASS_MARK not in text:
        reasons.append(f"no {PASS_MARK}")
    if not reasons and not data_path.exists():
        reasons.append("no coverage data written")
    return dict(entry, passed=not reasons, reason="; ".join(reasons),
                seconds=seconds, data=str(data_path), log=str(log_path))


def sim_failed(log_dir, run_id):
    log_path = log_dir / f"{run_id}.log"
    if not log_path.is_file():
        return False
    return PASS_MARK not in log_path.read_text(errors="replace")


# COVERAGE DATA
def parse_points(path):
    """Yield the attribute dictionary and count of each point."""
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if number == 1 and line.startswith("# SystemC::Coverage"):
            continue
        match = pattern.match(line)
        if not match:
            fail(f"{path}:{number}: unparsed line")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        yield fields, int(match.group(2))


def source_lines(spec, default):
    lines = set()
    for part in (spec or str(default)).split(","):
        first, _, last = part.partition("-")
        if not first.isdigit():
            continue
        for line in range(int(first), int(last or first) + 1):
            lines.add(line)
    return lines


def collect(merged, rtl_dir):
    """Aggregate the merged points over instances and builds."""
    rtl_prefix = str(rtl_dir.resolve()) + os.sep
    lines = {}      # (file, line) -> {block: count}
    branches = {}   # (file, line, column, kind) -> count
    covers = {}     # label -> count
    for fields, count in parse_points(merged):
        kind = fields.get("t")
        if kind == "user":
            if not fields.get("page", "").startswith(COVER_PAGE):
                continue
            label = fields.get("o", "")
            covers[label] = covers.get(label, 0) + count
            continue
        path = str(Path(fields.get("f", "")).resolve()) if fields.get("f") else ""
        if not path.startswith(rtl_prefix):
            continue
        relative = os.path.relpath(path, rtl_dir.resolve().parent)
        line = int(fields.get("l", "0"))
        if kind not in ("line", "branch"):
            fail(f"unknown coverage point type '{kind}' in {merged}")
        # A line counts as covered when every block and branch body that
        # holds it was entered.
        block = (line, fields.get("n"), fields.get("o"))
        for number in source_lines(fields.get("S"), line):
            blocks = lines.setdefault((relative, number), {})
            blocks[block] = blocks.get(block, 0) + count
        if kind == "branch":
            key = (relative, line, fields.get("n"), fields.get("o"))
            branches[key] = branches.get(key, 0) + count
    line_hits = {key: min(blocks.values()) for key, blocks in lines.items()}
    return line_hits, branches, covers


# WAIVERS
def read_waivers(path, rtl_dir):
    """Each line: path[:first[-last]] | line, branch or all | text of the
    first line | reason."""
    waivers = []
    if not path.exists():
        fail(f"no waiver file {path}")
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in raw.split("|")]
        where = f"{path.name}:{number}"
        if len(fields) != 4:
            fail(f"{where}: expected four fields separated by '|'")
        place, kind, text, reason = fields
        if kind not in ("line", "branch", "all"):
            fail(f"{where}: kind must be line, branch or all")
        if not reason:
            fail(f"{where}: a waiver needs a reason")
        file_name, _, span = place.partition(":")
        source = rtl_dir.resolve().parent / file_name
        if not source.is_file():
            fail(f"{where}: no file {file_name}")
        first = last = None
        if span:
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", span)
            if not match:
                fail(f"{where}: bad line range {span}")
            first = int(match.group(1))
            last = int(match.group(2) or first)
            content = source.read_text().splitlines()
            if last < first or last > len(content) or text not in content[first - 1]:
                fail(f"{where}: stale waiver, line {first} of {file_name} no longer "
                     f"holds '{text}'")
        waivers.append(dict(file=file_name, first=first, last=last, kind=kind,
                            reason=reason, where=where, used=0))
    return waivers


def waiver_for(waivers, file_name, line, kind, count):
    """A waiver of a whole file excludes every point of it, one of a line
    only a point left uncovered."""
    for waiver in waivers:
        if waiver["file"] != file_name or waiver["kind"] not in (kind, "all"):
            continue
        if waiver["first"] is None:
            return waiver
        if waiver["first"] <= line <= waiver["last"] and count == 0:
            return waiver
    return None


# REPORT
def unit_of(file_name):
    parts = Path(file_name).parts
    return parts[1] if len(parts) > 2 else "top"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def summarize(line_hits, branches, waivers):
    units = {}
    missed = []

    def tally(unit, kind, hit, excluded):
        row = units.setdefault(unit, {"line": [0, 0, 0], "branch": [0, 0, 0]})
        if excluded:
            row[kind][2] += 1
        else:
            row[kind][1] += 1
            row[kind][0] += 1 if hit else 0

    for (file_name, line), count in sorted(line_hits.items()):
        waiver = waiver_for(waivers, file_name, line, "line", count)
        if waiver:
            waiver["used"] += 1
        elif count == 0:
            missed.append(f"line    {file_name}:{line}")
        tally(unit_of(file_name), "line", count > 0, waiver is not None)
    for (file_name, line, column, kind), count in sorted(branches.items()):
        waiver = waiver_for(waivers, file_name, line, "branch", count)
        if waiver:
            waiver["used"] += 1
        elif count == 0:
            missed.append(f"branch  {file_name}:{line}:{column} {kind}")
        tally(unit_of(file_name), "branch", count > 0, waiver is not None)
    return units, missed


def cover_rows(covers):
    if len(covers) != EXPECTED_LABELS:
        fail(f"found {len(covers)} cover points in the merged data, expected "
             f"{EXPECTED_LABELS}")
    rows = []
    claimed = set()
    for row, patterns in COVER_ROWS:
        labels = sorted(label for label in covers
                        if any(fnmatch.fnmatchcase(label, pattern) for pattern in patterns))
        if not labels:
            fail(f"no cover point stands for '{row}'")
        claimed.update(labels)
        rows.append((row, [(label, covers[label]) for label in labels]))
    unclaimed = sorted(set(covers) - claimed)
    if unclaimed:
        fail(f"cover points in no plan row: {unclaimed}")
    return rows


def report(results, units, missed, rows, waivers, version, out_dir):
    lines = [f"coverage with {version}", ""]
    lines.append(f"{'unit':<10} {'lines':>15} {'%':>6} {'excl':>5}   "
                 f"{'branches':>15} {'%':>6} {'excl':>5}")
    total = {"line": [0, 0, 0], "branch": [0, 0, 0]}
    for unit in sorted(units):
        row = units[unit]
        for kind in total:
            for index in range(3):
                total[kind][index] += row[kind][index]
    for unit, row in sorted(units.items()) + [("total", total)]:
        line, branch = row["line"], row["branch"]
        lines.append(f"{unit:<10} {line[0]:>7}/{line[1]:<7} {percent(line[0], line[1]):6.1f} "
                     f"{line[2]:>5}   {branch[0]:>7}/{branch[1]:<7} "
                     f"{percent(branch[0], branch[1]):6.1f} {branch[2]:>5}")
    lines.append("")
    lines.append("cover points")
    for row, labels in rows:
        state = "hit" if all(count for _, count in labels) else "MISSED"
        lines.append(f"  {state:<6} {row}")
        for label, count in labels:
            if count == 0:
                lines.append(f"         missed {label}")
    lines.append("")
    lines.append(f"{len(missed)} uncovered lines and branches without a waiver "
                 "(listed in missed.txt)")
    for waiver in waivers:
        if waiver["used"] == 0:
            lines.append(f"note: waiver {waiver['where']} matches nothing uncovered")
    text = "\n".join(lines) + "\n"
    (out_dir / "report.txt").write_text(text)
    (out_dir / "missed.txt").write_text("\n".join(missed) + "\n")
    summary = {
        "tool": version,
        "goal": GOAL,
        "units": units,
        "total": total,
        "cover": {row: dict(labels) for row, labels in rows},
        "runs": [{key: result[key] for key in ("id", "passed", "reason", "seconds")}
                 for result in results],
    }
    (out_dir / "summary.json").write_text(json.dumps(summary, indent=2) + "\n")
    return text, total


# MAIN
def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--rtl", default="rtl", help="RTL folder holding kpu.f")
    parser.add_argument("--out", default="build/coverage", help="build and result folder")
    parser.add_argument("--subset", default="",
                        help="file of '<test> <build> <seed>' lines to run, "
                             "in place of every line of the test lists")
    parser.add_argument("--list", help="run only this list (name without .list)")
    parser.add_argument("--test", help="run only this test")
    parser.add_argument("--timeout", type=int, default=600,
                        help="wall-clock limit per test in seconds")
    parser.add_argument("--known", default="doc/known_issues.rst")
    parser.add_argument("--sim-logs", default="build/tests",
                        help="logs of `make test`, which a known issue must fail in too")
    args = parser.parse_args()

    started = time.monotonic()
    rtl_dir = (ROOT / args.rtl).resolve()
    out_dir = (ROOT / args.out).resolve()
    out_dir.mkdir(parents=True, exist_ok=True)
    if not (rtl_dir / "kpu.f").is_file():
        fail(f"no kpu.f in {rtl_dir}")

    version = check_tools()
    waivers = read_waivers(HERE / "waivers.txt", rtl_dir)
    try:
        entries = run_tests.read_lists(ROOT / "dv" / "tests")
    except run_tests.ListError as error:
        fail(str(error))
    entries = select(entries, args.subset, args.list, args.test)
    known = run_tests.read_known_issues(ROOT / args.known)

    # Both builds compile at once, each with half of the jobs.
    needed = [build for build in BUILDS if any(entry["build"] == build for entry in entries)]
    share = max(1, args.jobs // len(needed))
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(needed)) as pool:
        futures = {build: pool.submit(build_model, build, rtl_dir, out_dir, share)
                   for build in needed}
        binaries = {build: future.result() for build, future in futures.items()}
    print(f"built {', '.join(needed)} in {time.monotonic() - started:.0f} s", flush=True)

    # Longest first, large build ahead of small.
    entries.sort(key=lambda entry: entry["build"] != "large")
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_test, entry, binaries[entry["build"]], out_dir,
                               args.timeout) for entry in entries]
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            results.append(result)
            label = "PASS" if result["passed"] else "FAIL"
            print(f"{label} {result['name']} {result['build']} seed={result['seed']} "
                  f"({result['seconds']} s)", flush=True)
    results.sort(key=lambda result: result["id"])

    # A known issue may fail here only where `make test` saw it fail too.
    sim_logs = (ROOT / args.sim_logs).resolve()
    new_failures = []
    for result in results:
        if not result["passed"]:
            known_issue = (result["name"], result["build"]) in known
            if known_issue and not sim_failed(sim_logs, result["id"]):
                known_issue = False
                result["reason"] += "; listed as a known issue, but no failing simulator log"
            tag = "known" if known_issue else "FAILED"
            print(f"  {tag} {result['id']}: {result['reason']} ({result['log']})")
            if not known_issue:
                new_failures.append(result["id"])

    data = [result["data"] for result in results if result["passed"]]
    if not data:
        fail("no run passed, nothing to merge")
    merged = out_dir / "merged.dat"
    merge_log = out_dir / "merge.log"
    merge_log.write_text("")
    if run(["verilator_coverage", "--write", merged, *data], out_dir, merge_log) != 0:
        fail(f"verilator_coverage could not merge the runs, see {merge_log}")
    annotated = out_dir / "annotated"
    shutil.rmtree(annotated, ignore_errors=True)
    if run(["verilator_coverage", "--annotate", annotated, "--annotate-min", "1", merged],
           out_dir, merge_log) != 0:
        fail(f"verilator_coverage could not annotate, see {merge_log}")

    line_hits, branches, covers = collect(merged, rtl_dir)
    if not line_hits or not branches:
        fail("the merged data holds no line or branch points of the RTL")
    units, missed = summarize(line_hits, branches, waivers)
    rows = cover_rows(covers)
    text, total = report(results, units, missed, rows, waivers, version, out_dir)
    print(text, end="")

    problems = []
    if new_failures:
        problems.append(f"{len(new_failures)} runs failed")
    for kind, name in (("line", "line"), ("branch", "branch")):
        value = percent(total[kind][0], total[kind][1])
        if value < GOAL:
            problems.append(f"{name} coverage {value:.1f}% is below {GOAL:.0f}%")
    missed_rows = [row for row, labels in rows if not all(count for _, count in labels)]
    if missed_rows:
        problems.append(f"{len(missed_rows)} cover point rows not hit")
    print(f"coverage took {time.monotonic() - started:.0f} s")
    for problem in problems:
        print(f"error: {problem}")
    return 1 if problems else 0



if __name__ == "__main__":
    try:
        sys.exit(main())
    except CoverageError as error:
        sys.exit(f"error: {error}")
