#!/usr/bin/env python3
"""Measure line, branch and cover-point coverage of the RTL in Verilator.

Builds the testbench for each build, runs the test lists, lets
verilator_coverage merge and annotate the runs, and checks its totals against
the goal and the waivers. Run it through `make coverage` (the small build's
entries) or `make coverage-full` (every entry on both builds).
"""

import argparse
import concurrent.futures
import fnmatch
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

ROOT = Path(__file__).resolve().parent.parent.parent
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

GOAL = 90.0
BUILDS = ("small", "large")
PASS_MARK = "TEST PASSED"
ERROR_RE = re.compile(r"%Error|^ERROR:|^FATAL:|TEST FAILED", re.MULTILINE)
DATA_HEADER = "# SystemC::Coverage"

# Warnings are left to make lint, which judges the RTL on its own.
VERILATOR_FLAGS = [
    "--cc", "--exe", "--main", "--timing", "--assert",
    "--coverage-line", "--coverage-user",
    "--x-initial", "unique", "--x-assign", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--top-module", "tb_top",
]
# CI runs every entry of the small build and none of the large build, whose
# runs take about 4,300 CPU s. The builds differ in parameters
# only, and the small build's runs keep every unit above the goal. Points that
# only the large build has are the second stage of the resolver's plane need,
# the then-arm of the DROOP_EN word index and the 128-word RAM model, and the
# full run counts them.
CI_BUILDS = ("small",)

# Verilator sets the initial state of the testbench and checkers too, not
# only of kpu_top, and the checkers' arming registers must start at 0, so
# every run starts from zeros.
RUN_PLUSARGS = ["+verilator+rand+reset+0"]

# COVER POINTS
# Each row of the test plan's cover point table and the labels that stand
# for it. A row is hit when every label matching one of its patterns is hit.
COVER_SOURCE = HERE / "kpu_cover.sv"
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
    ("brake from idle, again in a ramp, EN cleared in force", ["cp_brake_from_idle",
     "cp_brake_again_in_ramp", "cp_brake_enable_cleared"]),
    ("ramp step, saturating step, closed and held-off ticks, end",
     ["cp_brake_step", "cp_brake_step_saturates", "cp_brake_gate_closed_tick",
      "cp_brake_held_off_tick", "cp_brake_ramp_end"]),
    ("brake cap lowered in force, in a ramp, at rest", ["cp_brake_lowered_*"]),
    ("limiter peak assert and release on every plane",
     ["cp_icc_peak_assert_*", "cp_icc_peak_release_*"]),
    ("limiter stale on an enabled and on a disabled plane", ["cp_icc_stale_*"]),
    ("limiter back-off, dropped tick, floor flag",
     ["cp_icc_backoff", "cp_icc_tick_dropped", "cp_icc_floor"]),
    ("current peak and current caps each the sole winner and tied",
     ["cp_icc_sole_*", "cp_icc_tied_*"]),
    ("residency slots 10 and 11 counting", ["cp_icc_slot_*"]),
]


class CoverageError(Exception):
    pass


def fail(message):
    raise CoverageError(message)


def run(words, cwd, log_path, timeout=None, usage=None):
    """Exit code of the command, or None when it ran out of time. The CPU
    seconds of the command itself go to usage["cpu"] when usage is given."""
    with open(log_path, "a") as log:
        log.write("# " + shlex.join(str(word) for word in words) + "\n")
        log.flush()
        process = subprocess.Popen([str(word) for word in words], cwd=cwd, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True)
    deadline = None if timeout is None else time.monotonic() + timeout
    while True:
        pid, status, rusage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            break
        if deadline is not None and time.monotonic() > deadline:
            os.killpg(process.pid, signal.SIGKILL)
            pid, status, rusage = os.wait4(process.pid, 0)
            status = None
            break
        time.sleep(0.2)
    process.returncode = 0 if status is None else os.waitstatus_to_exitcode(status)
    if usage is not None:
        usage["cpu"] = round(rusage.ru_utime + rusage.ru_stime, 1)
    return None if status is None else process.returncode


# BUILD
def verilate(build, rtl_dir, out_dir):
    model_dir = out_dir / build
    model_dir.mkdir(parents=True, exist_ok=True)
    log_path = out_dir / f"build-{build}.log"
    log_path.write_text("")
    checkers = sorted((ROOT / "dv" / "checkers").glob("*.sv"))
    words = ["verilator", *VERILATOR_FLAGS, "--Mdir", model_dir,
             *(["-DKPU_SMALL"] if build == "small" else []),
             HERE / "coverage.vlt",
             "-F", rtl_dir / "macros" / "macros_sim.f", "-F", rtl_dir / "kpu.f",
             *checkers, COVER_SOURCE, "-F", ROOT / "dv" / "tb" / "tb.f"]
    # Verilator writes every file again, so an unchanged file gets its old
    # time back and make does not compile it again.
    before = {path: (path.read_bytes(), path.stat().st_mtime_ns)
              for pattern in ("*.cpp", "*.h") for path in model_dir.glob(pattern)}
    if run(words, ROOT, log_path) != 0:
        fail(f"{build} build: Verilator failed, see {log_path}")
    for path, (text, mtime) in before.items():
        if path.is_file() and path.read_bytes() == text:
            os.utime(path, ns=(mtime, mtime))

    # The file list's C files are compiled as C, so their DPI functions keep
    # C linkage, and the makefile then finds their objects up to date.
    for raw in (ROOT / "dv" / "tb" / "tb.f").read_text().splitlines():
        word = raw.split("//", 1)[0].strip()
        if word.endswith(".c"):
            source = (ROOT / "dv" / "tb" / word).resolve()
            target = model_dir / (source.stem + ".o")
            if run(["cc", "-c", "-o", target, source], model_dir, log_path) != 0:
                fail(f"{build} build: cc failed on {source.name}, see {log_path}")
    return model_dir


# Files that hold only testbench processes (coroutines) compile as
# Verilator's slow files do, without optimization and with the slow
# precompiled header. At -Os their largest functions take several minutes
# each, and they run little of the time. The settings are private, so the
# fast header never inherits them.
#
# The other files compile at -O1 in place of Verilator's -Os. A few of the
# RTL's files take two to three minutes each at -Os and seconds at -O1, and
# the runs take about a fifth less CPU time. -O2 is as slow to compile as -Os.
DEFINITION_RE = re.compile(r"^(\w[\w:<>*& ]*)\(.*\)\s*\{$", re.MULTILINE)
OPT_FAST = "-O1"


def write_opt_makefile(model_dir):
    lines = ["include Vtb_top.mk", f"OPT_FAST = {OPT_FAST}"]
    count = 0
    for source in sorted(model_dir.glob("Vtb_top*.cpp")):
        if source.stem.endswith("__Slow"):
            continue
        heads = DEFINITION_RE.findall(source.read_text(errors="replace"))
        if heads and all(head.startswith("VlCoroutine ") for head in heads):
            target = f"{source.stem}.o"
            lines += [f"{target}: private OPT_FAST = $(OPT_SLOW)",
                      f"{target}: private VK_PCH_I_FAST = $(VK_PCH_I_SLOW)",
                      f"{target}: $(VK_PCH_H).slow.gch"]
            count += 1
    (model_dir / "coverage_opt.mk").write_text("\n".join(lines) + "\n")
    return count


# Both builds compile under one make, so they share its job slots and the
# second build's files fill the slots that the first build's longest files
# leave idle.
def compile_models(model_dirs, out_dir, jobs):
    makefile = out_dir / "models.mk"
    lines = ["SHELL := /bin/bash", "export TIMEFORMAT := %U %S",
             f"all: {' '.join(model_dirs)}", f".PHONY: all {' '.join(model_dirs)}"]
    for build, model_dir in model_dirs.items():
        count = write_opt_makefile(model_dir)
        print(f"{build} build: {count} files of testbench processes unoptimized", flush=True)
        lines += [f"{build}:",
                  f"\t+{{ time $(MAKE) -C {model_dir} -f coverage_opt.mk "
                  f">> {out_dir / f'build-{build}.log'} 2>&1; }} 2> {model_dir}.cpu"]
    makefile.write_text("\n".join(lines) + "\n")
    log_path = out_dir / "build.log"
    log_path.write_text("")
    if run(["make", "-f", makefile, "-j", str(jobs), "--no-print-directory"], out_dir,
           log_path) != 0:
        fail(f"C++ compile failed, see {log_path} and the build logs")
    for build, model_dir in model_dirs.items():
        words = Path(f"{model_dir}.cpu").read_text().split()
        print(f"{build} build: C++ compile {sum(float(word) for word in words[-2:]):.0f} CPU s",
              flush=True)
    return {build: model_dir / "Vtb_top" for build, model_dir in model_dirs.items()}


# TESTS
def read_left_out(path, entries):
    """{(test, build, seed): reason} of the list entries that coverage does
    not run, from lines '<test> <build> <seed> | reason'."""
    left_out = {}
    present = {(entry["name"], entry["build"], entry["seed"]) for entry in entries if entry["ci"]}
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        where = f"{path.name}:{number}"
        place, _, reason = raw.partition("|")
        words = place.split()
        if len(words) != 3 or words[1] not in BUILDS or not words[2].isdigit() \
                or not reason.strip():
            fail(f"{where}: expected '<test> <small|large> <seed> | reason'")
        key = (words[0], words[1], int(words[2]))
        if key not in present:
            fail(f"{where}: {' '.join(words)} is in no test list of make test")
        left_out[key] = reason.strip()
    return left_out


def select(entries, subset_path, only_list, only_test, left_out, builds):
    if subset_path:
        wanted = set()
        for raw in Path(subset_path).read_text().splitlines():
            words = raw.split("#", 1)[0].split()
            if not words:
                continue
            if len(words) != 3 or not words[2].isdigit():
                fail(f"{subset_path}: expected '<test> <build> <seed>' in '{raw}'")
            wanted.add((words[0], words[1], int(words[2])))
        present = {(entry["name"], entry["build"], entry["seed"]) for entry in entries}
        if wanted - present:
            fail(f"{subset_path}: not in any test list: {sorted(wanted - present)}")
        entries = [entry for entry in entries
                   if (entry["name"], entry["build"], entry["seed"]) in wanted]
    else:
        entries = [entry for entry in entries
                   if (entry["name"], entry["build"], entry["seed"]) not in left_out]
        entries = [entry for entry in entries if entry["build"] in builds]
    if only_list:
        entries = [entry for entry in entries if entry["list"] == only_list]
    else:
        entries = [entry for entry in entries if entry["ci"]]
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
    usage = {}
    code = run(words, run_dir, log_path, timeout, usage)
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
    elif not reasons:
        with open(data_path, errors="replace") as data:
            if not data.readline().startswith(DATA_HEADER):
                reasons.append("coverage data empty or without its header")
    return dict(entry, passed=not reasons, reason="; ".join(reasons),
                seconds=seconds, cpu=usage["cpu"], data=str(data_path), log=str(log_path))


# A known issue counts as known here only if the simulator fails it as well,
# on the same build and seed.
def fails_in_simulator(entry, rtl_dir, out_dir, timeout):
    log_dir = out_dir / "simulator"
    log_dir.mkdir(exist_ok=True)
    result = run_tests.run_one(entry, run_tests.simulator_settings(), rtl_dir,
                               ROOT / "dv", log_dir, timeout)
    return result["status"] == "fail", result["log"]


# COVERAGE DATA
def merge(data, out_dir):
    log_path = out_dir / "merge.log"
    log_path.write_text("")
    merged = out_dir / "merged.dat"
    annotated = out_dir / "annotated"
    shutil.rmtree(annotated, ignore_errors=True)
    for step in (["--write", merged, *data],
                 ["--annotate", annotated, "--annotate-all", "--annotate-min", "1", merged]):
        if run(["verilator_coverage", *step], out_dir, log_path) != 0:
            fail(f"verilator_coverage {step[0]} failed, see {log_path}")
    return merged, annotated


def read_lines(annotated, rtl_dir):
    """Line verdicts of the annotated RTL, as {(file, line): covered}.
    verilator_coverage marks a line whose points, over every instance and
    run, were all entered with a blank, and any other line with % or ~."""
    files = {}
    for path in rtl_dir.rglob("*.v"):
        files.setdefault(path.name, []).append(str(path.relative_to(rtl_dir.parent)))
    lines = {}
    for path in sorted(annotated.iterdir()):
        if path.name not in files:
            continue
        if len(files[path.name]) > 1:
            fail(f"two RTL files are named {path.name}")
        header, *text = path.read_text().splitlines()
        if "verilator_coverage annotation" not in header:
            fail(f"{path}: no annotation header")
        for number, raw in enumerate(text, 1):
            match = re.match(r"([ %~])\d{6,} ", raw)
            if match:
                lines[(files[path.name][0], number)] = match.group(1) == " "
            elif raw[:8].strip():
                fail(f"{path}:{number}: unparsed line")
    if not lines:
        fail(f"no RTL file in {annotated}")
    return lines


def read_points(merged, rtl_dir):
    """Branch arms of the RTL, summed over instances and builds, and the
    test plan's cover points."""
    arms, covers = {}, {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for number, raw in enumerate(merged.read_text(errors="replace").splitlines(), 1):
        if number == 1 and raw.startswith(DATA_HEADER):
            continue
        match = pattern.match(raw)
        if not match:
            fail(f"{merged}:{number}: unparsed line")
        fields = dict(item.partition("\x02")[::2] for item in match.group(1).split("\x01")[1:])
        source = Path(fields.get("f", "")).resolve()
        count = int(match.group(2))
        if fields.get("t") == "branch" and source.is_relative_to(rtl_dir):
            key = (str(source.relative_to(rtl_dir.parent)), int(fields["l"]), fields["n"],
                   fields["o"])
            arms[key] = arms.get(key, 0) + count
        elif fields.get("t") == "user" and source == COVER_SOURCE:
            covers[fields["o"]] = covers.get(fields["o"], 0) + count
    if not arms:
        fail(f"no branch of the RTL in {merged}")
    return arms, covers


def cover_rows(points):
    source = COVER_SOURCE.read_text()
    declared = set(re.findall(r"^\s*(cp_\w+)\s*:\s*cover property", source, re.MULTILINE))
    declared |= set(re.findall(r"`KPU_COVER_BIT\(\s*(cp_\w+)", source))
    if declared - set(points):
        fail(f"cover points missing from the data: {sorted(declared - set(points))}")
    rows, claimed = [], set()
    for row, patterns in COVER_ROWS:
        labels = sorted(label for label in points
                        if any(fnmatch.fnmatchcase(label, pattern) for pattern in patterns))
        if not labels:
            fail(f"no cover point stands for '{row}'")
        claimed.update(labels)
        rows.append((row, {label: points[label] for label in labels}))
    if set(points) - claimed:
        fail(f"cover points in no plan row: {sorted(set(points) - claimed)}")
    return rows


# WAIVERS
def read_waivers(path, rtl_dir):
    """path[:first[-last]] | line, branch or all | text of the first line | reason"""
    waivers = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        where = f"{path.name}:{number}"
        fields = [field.strip() for field in raw.split("|")]
        if len(fields) != 4 or fields[1] not in ("line", "branch", "all") or not fields[3]:
            fail(f"{where}: expected 'place | line, branch or all | text | reason'")
        place, kind, text, reason = fields
        file_name, _, span = place.partition(":")
        source = rtl_dir.parent / file_name
        if not source.is_file():
            fail(f"{where}: no file {file_name}")
        first = last = None
        if span:
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", span)
            if not match:
                fail(f"{where}: bad line range {span}")
            first, last = int(match.group(1)), int(match.group(2) or match.group(1))
            content = source.read_text().splitlines()
            if last < first or last > len(content) or text not in content[first - 1]:
                fail(f"{where}: stale waiver, line {first} of {file_name} no longer "
                     f"holds '{text}'")
        waivers.append(dict(file=file_name, first=first, last=last, kind=kind,
                            reason=reason, where=where, used=0))
    return waivers


def waiver_for(waivers, file_name, line, kind, count):
    """A file waiver takes every point of the file, a range waiver only the
    points left uncovered."""
    for waiver in waivers:
        if waiver["file"] != file_name or waiver["kind"] not in (kind, "all"):
            continue
        if waiver["first"] is None or (waiver["first"] <= line <= waiver["last"] and not count):
            waiver["used"] += 1
            return waiver
    return None


# TOTALS
def expected_units(rtl_dir):
    """The unit folders that kpu.f names, each of which must show up."""
    units = set()
    for raw in (rtl_dir / "kpu.f").read_text().splitlines():
        words = raw.split("//", 1)[0].split()
        if len(words) == 2 and words[0] == "-F":
            units.add(Path(words[1]).parts[0])
    if not units:
        fail(f"no unit folder named in {rtl_dir / 'kpu.f'}")
    return units


def tally(lines, arms, waivers):
    units, missed = {}, []
    for kind, points in (("line", lines), ("branch", arms)):
        for key, count in sorted(points.items()):
            file_name, line = key[0], key[1]
            parts = Path(file_name).parts
            unit = parts[1] if len(parts) > 2 else "top"
            row = units.setdefault(unit, {"line": [0, 0, 0], "branch": [0, 0, 0],
                                          "waived": set()})
            waiver = waiver_for(waivers, file_name, line, kind, count)
            if waiver:
                row[kind][2] += 1
                row["waived"].add(waiver["reason"])
                continue
            row[kind][1] += 1
            row[kind][0] += count > 0
            if not count:
                missed.append(f"{kind:<7} {file_name}:{line}" + "".join(
                    f" {part}" for part in key[2:]))
    total = {kind: [sum(row[kind][i] for row in units.values()) for i in range(3)]
             for kind in ("line", "branch")}
    return units, total, missed


# CPU seconds of every finished child process, builds and runs included.
def cpu_seconds():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def percent(hit, found):
    return 100.0 * hit / found if found else None


def shown(value):
    return "n/a" if value is None else f"{value:.1f}"


def unmeasured(units, design):
    """{unit: reason} of the units outside the design that synthesis reads
    whose every point is waived. They have no figure, so no goal either."""
    return {unit: "outside the design that synthesis reads (kpu.f), every point "
                  "waived: " + "; ".join(sorted(row["waived"]))
            for unit, row in units.items()
            if unit not in design and not row["line"][1] and not row["branch"][1]}


def report(units, total, rows, version, left_out, excluded):
    text = [f"coverage with {version}", "",
            f"{'unit':<10} {'lines':>15} {'%':>6} {'excl':>5}   "
            f"{'branches':>15} {'%':>6} {'excl':>5}"]
    for unit, row in sorted(units.items()) + [("total", total)]:
        line, branch = row["line"], row["branch"]
        text.append(f"{unit:<10} {line[0]:>7}/{line[1]:<7} {shown(percent(*line[:2])):>6} "
                    f"{line[2]:>5}   {branch[0]:>7}/{branch[1]:<7} "
                    f"{shown(percent(*branch[:2])):>6} {branch[2]:>5}")
    if excluded:
        text += ["", "units not measured"]
        text += [f"  {unit}: {reason}" for unit, reason in sorted(excluded.items())]
    text += ["", "cover points"]
    for row, labels in rows:
        text.append(f"  {'hit' if all(labels.values()) else 'MISSED':<6} {row}")
        text += [f"         missed {label}" for label, count in labels.items() if not count]
    if left_out:
        text += ["", "list entries not run"]
        text += [f"  {' '.join(str(word) for word in key)}: {reason}"
                 for key, reason in sorted(left_out.items())]
    return "\n".join(text) + "\n"


def goal_problems(units, total, design, excluded):
    problems = []

    # Every unit of the design must be measured.
    for unit in sorted(design):
        for kind in ("line", "branch"):
            if unit not in units or not units[unit][kind][1]:
                problems.append(f"{unit}: no {kind} of the unit in the coverage data")

    for unit, row in sorted(units.items()) + [("total", total)]:
        if unit in excluded:
            continue
        for kind in ("line", "branch"):
            value = percent(*row[kind][:2])
            if value is None:
                if unit not in design:
                    problems.append(f"{unit}: no {kind} measured")
            elif value < GOAL:
                problems.append(f"{unit}: {kind} coverage {value:.1f}% is below {GOAL:.0f}%")
    return problems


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
    parser.add_argument("--timeout", type=int, default=2400,
                        help="wall-clock limit per test in seconds")
    parser.add_argument("--known", default="doc/known_issues.rst")
    parser.add_argument("--full", action="store_true",
                        help="run both builds, not only the small one")
    parser.add_argument("--build-only", action="store_true",
                        help="only build the models that the selection needs")
    args = parser.parse_args()

    started = time.monotonic()
    rtl_dir = (ROOT / args.rtl).resolve()
    out_dir = (ROOT / args.out).resolve()
    out_dir.mkdir(parents=True, exist_ok=True)
    if not (rtl_dir / "kpu.f").is_file():
        fail(f"no kpu.f in {rtl_dir}")
    missing = [tool for tool in ("verilator", "verilator_coverage", "cc", "make")
               if shutil.which(tool) is None]
    if missing:
        fail("not on PATH: " + " ".join(missing))
    version = subprocess.run(["verilator", "--version"], capture_output=True,
                             text=True).stdout.strip()
    if not version.startswith("Verilator 5."):
        fail(f"Verilator 5 is needed, found '{version}'")

    waivers = read_waivers(HERE / "waivers.txt", rtl_dir)
    try:
        entries = run_tests.read_lists(ROOT / "dv" / "tests")
    except run_tests.ListError as error:
        fail(str(error))
    # The full run takes every entry back, so its figure covers every list.
    left_out = read_left_out(HERE / "left_out.txt", entries)
    if args.full:
        left_out = {}
    builds = BUILDS if args.full else CI_BUILDS
    entries = select(entries, args.subset, args.list, args.test, left_out, builds)
    print(f"{len(entries)} runs" + ("" if args.subset else
                                    f" of the {' and '.join(builds)} build"
                                    f", {len(left_out)} entries left out (left_out.txt)"),
          flush=True)
    known = run_tests.read_known_issues(ROOT / args.known)

    needed = [build for build in BUILDS if any(entry["build"] == build for entry in entries)]
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(needed)) as pool:
        futures = {build: pool.submit(verilate, build, rtl_dir, out_dir) for build in needed}
        model_dirs = {build: future.result() for build, future in futures.items()}
    verilated = time.monotonic()
    print(f"verilated {', '.join(needed)} in {verilated - started:.0f} s "
          f"({cpu_seconds():.0f} CPU s)", flush=True)
    binaries = compile_models(model_dirs, out_dir, args.jobs)
    built = time.monotonic()
    print(f"compiled {', '.join(needed)} in {built - verilated:.0f} s "
          f"({cpu_seconds():.0f} CPU s so far)", flush=True)
    if args.build_only:
        return 0

    # Large build first, since its runs are the longest, then the longest
    # runs of the simulator's last durations.
    durations = run_tests.read_durations(ROOT / "dv" / "tests" / "durations.txt")
    entries.sort(key=lambda entry: (entry["build"] != "large",
                                    -durations.get(entry["id"], float("inf"))))
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_test, entry, binaries[entry["build"]], out_dir,
                               args.timeout) for entry in entries]
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            results.append(result)
            print(f"{'PASS' if result['passed'] else 'FAIL'} {result['name']} "
                  f"{result['build']} seed={result['seed']} ({result['seconds']} s, "
                  f"{result['cpu']} CPU s)", flush=True)
    results.sort(key=lambda result: result["id"])
    print(f"ran {len(results)} tests in {time.monotonic() - built:.0f} s "
          f"({cpu_seconds():.0f} CPU s so far)", flush=True)
    for build in needed:
        mine = [result for result in results if result["build"] == build]
        print(f"  {build} build: {len(mine)} runs, "
              f"{sum(result['cpu'] for result in mine):.0f} CPU s", flush=True)

    # Reruns of known issues in the simulator share the job slots.
    failed = [result for result in results if not result["passed"]]
    reruns = [result for result in failed if (result["name"], result["build"]) in known]
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        verdicts = dict(zip((result["id"] for result in reruns), pool.map(
            lambda result: fails_in_simulator(result, rtl_dir, out_dir, args.timeout),
            reruns)))
    new_failures = []
    for result in failed:
        tag = "FAILED"
        if result["id"] in verdicts:
            failed_there, sim_log = verdicts[result["id"]]
            if failed_there:
                tag = "known"
            else:
                result["reason"] += f"; listed as a known issue, but passes in {sim_log}"
        print(f"  {tag} {result['id']}: {result['reason']} ({result['log']})")
        if tag == "FAILED":
            new_failures.append(result["id"])

    data = [result["data"] for result in results if result["passed"]]
    if not data:
        fail("no run passed, nothing to merge")
    merged, annotated = merge(data, out_dir)
    arms, covers = read_points(merged, rtl_dir)
    lines = read_lines(annotated, rtl_dir)
    units, total, missed = tally(lines, arms, waivers)
    design = expected_units(rtl_dir)
    excluded = unmeasured(units, design)
    rows = cover_rows(covers)
    scope = "subset" if args.subset else "both builds" if args.full else "small build"
    text = report(units, total, rows, f"{version}, {scope}", {} if args.subset else left_out,
                  excluded)
    print(text, end="")
    (out_dir / "report.txt").write_text(text)
    (out_dir / "missed.txt").write_text("".join(entry + "\n" for entry in missed))
    (out_dir / "summary.json").write_text(json.dumps({
        "tool": version, "scope": scope, "goal": GOAL,
        "units": {unit: {kind: row[kind] for kind in ("line", "branch")}
                  for unit, row in units.items()},
        "total": total, "not_measured": excluded,
        "cover": dict(rows),
        "left_out": [] if args.subset else [" ".join(str(word) for word in key)
                                            for key in sorted(left_out)],
        "runs": [{key: result[key] for key in ("id", "passed", "reason", "seconds", "cpu")}
                 for result in results]}, indent=2) + "\n")

    problems = [f"{len(new_failures)} runs failed"] if new_failures else []
    problems += goal_problems(units, total, design, excluded)
    # A file that no measured build elaborates (the 128-word RAM model in the
    # small build) cannot show whether its waiver is stale.
    measured = {key[0] for key in arms} | {key[0] for key in lines}
    problems += [f"stale waiver {waiver['where']}: it matches nothing uncovered"
                 for waiver in waivers if not waiver["used"]
                 and (waiver["file"] in measured or len(needed) == len(BUILDS))]
    problems += [f"cover point row not hit: {row}"
                 for row, labels in rows if not all(labels.values())]
    print(f"{len(missed)} uncovered lines and branches without a waiver (missed.txt)")
    print(f"coverage took {time.monotonic() - started:.0f} s, {cpu_seconds():.0f} CPU s")
    for problem in problems:
        print(f"error: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except CoverageError as error:
        sys.exit(f"error: {error}")
