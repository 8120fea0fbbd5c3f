#!/usr/bin/env python3
"""Draw, run and prove the rows of the mutation table (Mutation tests)."""

import argparse
import concurrent.futures
import json
import math
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "doc" / "mutants.rst"
WORK = ROOT / "build" / "mutants"
COLUMNS = ("ID", "Unit", "Location", "Old text", "New text", "Test", "Result", "Waiver")
WAIVERS_ALLOWED = 2

# UNITS
# A unit is a folder of rtl/ and its list of tests, unless it is named here.
# The brake's units hold files of other units, where only the lines that
# name the brake count, and take their tests from the brake's list.
BRAKE_LINE = re.compile(r"brake|pwrbrk", re.I)
UNITS = {
    "brake": ("brake", (("resolve/kpu_resolve_brake.v", None), ("pin/kpu_pin.v", BRAKE_LINE))),
    "brake_reg": ("brake", (("reg/*.v", BRAKE_LINE), ("kpu_top.v", BRAKE_LINE))),
    "brake_resolve": ("brake", (("resolve/kpu_resolve.v", BRAKE_LINE),
                                ("resolve/kpu_resolve_slice.v", BRAKE_LINE))),
    "brake_telem": ("brake", (("telem/*.v", BRAKE_LINE),)),
}

# The current limiter's folder is unit icc. Its lines in other units, and
# the capture module that it shares with the sensors, are units of their
# own that take their tests from the limiter's top-level list.
ICC_RESOLVE_LINE = re.compile(r"peak|current|plane_held|plane_raising|plane_ratio_max", re.I)
ICC_REG_LINE = re.compile(r"icc|cap_current", re.I)
ICC_ALLOC_LINE = re.compile(r"current|_cap\b|cap_reg|\bsw_|_sw\b|point15", re.I)
ICC_TELEM_LINE = re.compile(r"icc|peak|imon|current", re.I)
UNITS.update({
    "icc_capture": ("icc", (("common/kpu_capture.v", None),)),
    "icc_resolve": ("icc_top", (("resolve/kpu_resolve.v", ICC_RESOLVE_LINE),
                                ("resolve/kpu_resolve_slice.v", ICC_RESOLVE_LINE))),
    "icc_reg": ("icc_top", (("reg/kpu_reg_icc.v", None), ("reg/*.v", ICC_REG_LINE))),
    "icc_alloc": ("icc_top", (("alloc/*.v", ICC_ALLOC_LINE),)),
    "icc_telem": ("icc_top", (("telem/*.v", ICC_TELEM_LINE),)),
})


def unit_lines(unit):
    """Yield the location and text of every line of the unit."""
    _, parts = UNITS.get(unit, (unit, ((f"{unit}/*.v", None),)))
    seen = set()
    for pattern, named in parts:
        for path in sorted((ROOT / "rtl").glob(pattern)):
            if path in seen:
                continue
            seen.add(path)
            for number, line in enumerate(path.read_text().splitlines(), 1):
                if named is None or named.search(line):
                    yield f"{path.relative_to(ROOT)}:{number}", line


# CANDIDATE LINES
SKIP_LINE = re.compile(
    r"^\s*(//|/\*|\*|`|module\b|endmodule\b|input\b|output\b|inout\b|"
    r"parameter\b|localparam\b|genvar\b|integer\b|wire\s*(\[[^\]]*\])?\s*\w+\s*;|"
    r"reg\s*(\[[^\]]*\])?\s*\w+\s*;|begin\b|end\b|endcase\b|endgenerate\b|"
    r"generate\b|always\b|else\s*$|default\s*:|\)\s*;|\.\w+\s*\()")
CONTROL_WORDS = re.compile(
    r"\b\w*(state|count|counter|cnt|timer|_en|enable|valid|ready|req|ack|"
    r"pending|busy|done)\w*\b")
NONBLOCKING = re.compile(r"^(\s*[\w.]+(\[[^\]]*\])*\s*)<=")
CONTINUOUS = re.compile(r"^(\s*assign\s+[\w.]+(\[[^\]]*\])*\s*)=(?!=)")
COMPARE = re.compile(r"==|!=|>=|<=|[^<>=]<[^<=]|[^<>=-]>[^>=]")
OPERAND = r"[A-Za-z_][\w\[\]:+*-]*"
MIN_MAX = re.compile(r"\(?\s*(" + OPERAND + r")\s*[<>]=?\s*(" + OPERAND + r")\s*\)?\s*\?"
                     r"\s*(" + OPERAND + r")\s*:\s*(" + OPERAND + r")")


def split_assignment(text):
    match = NONBLOCKING.match(text) or CONTINUOUS.match(text)
    return (text[:match.end()], text[match.end():]) if match else ("", text)


def is_control(text):
    return bool(CONTROL_WORDS.search(text) or COMPARE.search(split_assignment(text)[1]))


# FAULT OPERATORS
# Each returns the changed line, or None where it does not apply.
def invert_condition(text):
    match = re.search(r"\bif\s*\((.*)\)", text)
    return match and text[:match.start(1)] + "!(" + match.group(1) + ")" + text[match.end(1):]


def swap_and_or(text):
    for old, new in (("&&", "||"), ("||", "&&")):
        if old in text:
            return text.replace(old, new, 1)
    return None


def relax_compare(text):
    target, expression = split_assignment(text)
    for old, new in ((">=", ">"), ("<=", "<")):
        if old in expression:
            return target + expression.replace(old, new, 1)
    return None


def constant_plus_one(text):
    target, expression = split_assignment(text)
    outside = re.sub(r"\[[^\]]*\]", lambda m: " " * len(m.group(0)), expression)
    match = re.search(r"(\d+'d)?\b(\d+)\b(?!')", outside)
    return match and (target + expression[:match.start(2)] + str(int(match.group(2)) + 1)
                      + expression[match.end(2):])


def swap_mux(text):
    match = re.search(r"\?\s*([^:?;]+?)\s*:\s*([^:?;]+?)\s*(;|\)\s*;)", text)
    return match and (text[:match.start(1)] + match.group(2) + " : " + match.group(1)
                      + text[match.end(2):])


def stuck_bit(value):
    def operator(text):
        target, expression = split_assignment(text)
        match = re.search(r"\b[A-Za-z_]\w*\[[A-Za-z_0-9]+\]", expression)
        return match and target + expression[:match.start()] + value + expression[match.end():]
    return operator


def drop_min_max_term(text):
    match = MIN_MAX.search(text)
    if not match or {match.group(3), match.group(4)} != {match.group(1), match.group(2)}:
        return None
    return text[:match.start()] + match.group(4) + text[match.end():]


OPERATORS = {
    "invert condition": invert_condition,
    "swap && and ||": swap_and_or,
    "relax compare": relax_compare,
    "constant plus one": constant_plus_one,
    "swap mux arms": swap_mux,
    "stuck at 0": stuck_bit("1'b0"),
    "stuck at 1": stuck_bit("1'b1"),
    "drop min/max term": drop_min_max_term,
}


def faults_of(text):
    changed = {name: operator(text) for name, operator in OPERATORS.items()}
    return {name: line for name, line in changed.items() if line and line != text}


# TABLE
# Only the draw list and the row table are rewritten; the prose stays as written.
def read_table():
    lines = TABLE.read_text().split("\n")
    draws = [line for line in lines if line.startswith("* ``shuf")]
    borders = [i for i, line in enumerate(lines) if re.fullmatch(r"=+( +=+)+ *", line)]
    spans = [m.span() for m in re.finditer(r"=+", lines[borders[0]])]
    rows = []
    for line in lines[borders[1] + 1:borders[2]]:
        cells = [line[start:end if n < len(spans) - 1 else None].strip()
                 for n, (start, end) in enumerate(spans)]
        row = dict(zip(COLUMNS, cells))
        for key in ("Old text", "New text"):
            row[key] = row[key][2:-2] if row[key].startswith("``") else row[key]
        rows.append(row)
    return lines, draws, rows


def write_table(lines, draws, rows):
    cells = [list(COLUMNS)] + [
        [f"``{row[key]}``" if key in ("Old text", "New text") else row[key] for key in COLUMNS]
        for row in rows]
    widths = [max(len(line[n]) for line in cells) for n in range(len(COLUMNS))]
    border = "  ".join("=" * width for width in widths)
    table = ["  ".join(c.ljust(w) for c, w in zip(line, widths)).rstrip() for line in cells]
    table = [border, table[0], border] + table[1:] + [border]
    borders = [i for i, line in enumerate(lines) if re.fullmatch(r"=+( +=+)+ *", line)]
    drawn = [i for i, line in enumerate(lines) if line.startswith("* ``shuf")]
    lines = (lines[:drawn[0]] + draws + lines[drawn[-1] + 1:borders[0]] + table
             + lines[borders[2] + 1:])
    TABLE.write_text("\n".join(lines))


# DRAW
def shuf(items, count):
    if count <= 0 or not items:
        return []
    result = subprocess.run(["shuf", "-n", str(count)], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def draw(args):
    lines, draws, rows = read_table()
    # A line whose row left the table was drawn already.
    taken = {row["Location"] for row in rows} | set(args.skip)
    control, other = [], []
    for location, line in unit_lines(args.unit):
        if line.strip() and not SKIP_LINE.match(line) and location not in taken \
                and faults_of(line.strip()):
            (control if is_control(line.strip()) else other).append(location)

    control_count = math.ceil(args.count / 2)
    picked = shuf(control, control_count)
    picked += shuf(other, args.count - len(picked))
    picked += shuf([loc for loc in control if loc not in picked], args.count - len(picked))
    if not picked:
        sys.exit(f"error: no candidate lines left in unit {args.unit}")

    # A unit bench keeps its list in a folder of its own under dv/.
    name = UNITS.get(args.unit, (args.unit,))[0]
    test_list = next((path for path in (ROOT / "dv" / "tests" / f"{name}.list",
                                        ROOT / "dv" / name / f"{name}.list") if path.exists()),
                     None)
    first = test_list and re.search(r"^\s*([^#\s]+)", test_list.read_text(), re.M)
    test = args.test or (first.group(1) if first else "")
    next_id = 1 + max((int(row["ID"][1:]) for row in rows), default=0)
    for location in picked:
        path, number = location.rsplit(":", 1)
        line = (ROOT / path).read_text().splitlines()[int(number) - 1].strip()
        faults = faults_of(line)
        rows.append(dict(zip(COLUMNS, (f"M{next_id:03d}", args.unit, location, line,
                                       faults[shuf(sorted(faults), 1)[0]], test, "", ""))))
        next_id += 1
    draws.append(f"* ``shuf -n {control_count} CONTROL_LINES`` and ``shuf -n "
                 f"{args.count - control_count} OTHER_LINES`` for unit {args.unit}, then "
                 f"``shuf -n 1 OPERATORS`` per line ({len(picked)} rows)")
    write_table(lines, draws, rows)
    print(f"drew {len(picked)} rows for {args.unit}")


# APPLY AND RUN
def apply_row(row, copy):
    """Copy rtl/ to copy and change the row's line there; return a problem or ''."""
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", copy)
    path, number = row["Location"].rsplit(":", 1)
    target = copy / Path(path).relative_to("rtl")
    lines = target.read_text().splitlines(keepends=True)
    index = int(number) - 1
    # A row stays valid when edits above it have moved its line.
    if index >= len(lines) or lines[index].strip() != row["Old text"]:
        matches = [i for i, line in enumerate(lines) if line.strip() == row["Old text"]]
        if len(matches) != 1:
            return "old text not found once in the file"
        index = matches[0]
    line = lines[index]
    lines[index] = line[:len(line) - len(line.lstrip())] + row["New text"] + "\n"
    target.write_text("".join(lines))
    return ""


def run_tests(rtl, tests, out, jobs=1, build=None):
    """Run the first line of each test and build; return {(test, build): result}."""
    results = out / "results.json"
    results.unlink(missing_ok=True)
    command = [sys.executable, "dv/run_tests.py", "--rtl", str(rtl), "--test", *tests,
               "--first", "--out", str(out), "--json", str(results), "--jobs", str(jobs),
               "--known", os.devnull]
    subprocess.run(command + (["--build", build] if build else []), cwd=ROOT,
                   capture_output=True)
    if not results.exists():
        return {}
    return {(result["name"], result["build"]): result
            for result in json.loads(results.read_text())}


def judge(row, build):
    """Run the row's test in one build against a changed copy of the design."""
    work = WORK / row["ID"]
    if not row["Test"]:
        return "not built (no test named)"
    problem = apply_row(row, work / "rtl")
    if problem:
        return f"not built ({problem})"
    result = run_tests(work / "rtl", [row["Test"]], work / build, build=build)
    result = result.get((row["Test"], build), {"status": "build"})
    status = result["status"]
    # A build error or a wall-clock time-out is never a kill, and nor is a
    # failure that the testbench did not report, such as a simulator crash.
    if status == "build":
        return "not built"
    if status == "fail":
        if result["caught"]:
            return "killed"
        print(f"{row['ID']} ({build}): {result['reason']}", file=sys.stderr, flush=True)
        return "not run (no verdict from the testbench)"
    return "survived (time-out)" if status == "timeout" else "survived"


def judge_rows(rows, build, jobs):
    """Judge rows in one build, each against the first line of its test there.

    A kill proves nothing unless the test passes on the design itself, so
    those lines run on the design first.
    """
    tests = sorted({row["Test"] for row in rows if row["Test"]})
    clean = run_tests(ROOT / "rtl", tests, WORK / "clean" / build, jobs=jobs,
                      build=build) if tests else {}
    clean = {key: result["status"] for key, result in clean.items()}
    for test in tests:
        if clean.get((test, build), "pass") != "pass":
            print(f"error: test {test} does not pass on the {build} build of the design",
                  file=sys.stderr)
    runnable = []
    for row in rows:
        status = clean.get((row["Test"], build))
        if row["Test"] and status is None:
            continue
        if status not in (None, "pass"):
            row["Result"] = "not run (test fails on the design)"
        else:
            runnable.append(row)

    # The longest rows start first.
    times = {}
    durations = WORK / "clean" / build / "durations.txt"
    if durations.exists():
        for line in durations.read_text().splitlines():
            name = line.split(" ")[0].split(".")[0]
            times[name] = float(line.split()[1])
    runnable.sort(key=lambda row: -times.get(row["Test"], 0.0))
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, jobs)) as pool:
        for row, result in zip(runnable, pool.map(lambda row: judge(row, build), runnable)):
            row["Result"] = result
            print(f"{row['ID']} {row['Location']} ({build}): {result}", flush=True)


def run(args):
    lines, draws, rows = read_table()
    chosen = [row for row in rows if not args.id or row["ID"] in args.id]
    if not chosen:
        sys.exit("error: no mutation rows to run")

    # Every row runs in the small build, and a row that survives there runs
    # again in the large build where its test has a line for it.
    for row in chosen:
        row["Result"] = "not run (test in no list)"
    judge_rows(chosen, "small", args.jobs)
    judge_rows([row for row in chosen if not row["Result"].startswith(("killed", "not"))
                or row["Result"] == "not run (test in no list)"], "large", args.jobs)
    write_table(lines, draws, rows)

    survivors = [row for row in chosen if row["Result"].startswith("survived")]
    equivalent = [row for row in survivors if row["Waiver"].startswith("Equivalent:")]
    waived = [row for row in survivors if row["Waiver"].startswith("Waived:")]
    bare = [row for row in survivors if row not in equivalent + waived]
    broken = [row for row in chosen if row["Result"].startswith("not")]
    killed = [row for row in chosen if row["Result"] == "killed"]
    unproved = [row for row in equivalent if not prove(row, args.build)]
    for row in unproved:
        print(f"error: {row['ID']} is not shown equivalent in every build", file=sys.stderr)
    print(f"{len(killed)} killed, {len(equivalent) - len(unproved)} equivalent, "
          f"{len(waived)} waived, {len(bare) + len(unproved)} survived without a proof or "
          f"waiver, {len(broken)} not built or not run")
    if bare or unproved or broken or len(waived) > WAIVERS_ALLOWED:
        return 1
    return 0


# SAME NETLIST
def same_netlist(row, top, params, files, work):
    """Return True when the row leaves the netlist of top unchanged, None on an error."""
    if apply_row(row, work / "rtl"):
        return None
    netlists = []
    for side, rtl in (("original", ROOT / "rtl"), ("changed", work / "rtl")):
        netlist = work / f"{side}.v"
        script = (f"read_slang -I {rtl / 'include'} {' '.join('-G ' + p for p in params)} "
                  f"--top {top} {' '.join(str(rtl / f) for f in files)}; "
                  f"hierarchy -top {top}; proc; flatten; opt_clean; rename -enumerate; "
                  f"write_verilog -noattr {netlist}")
        if subprocess.run(["yosys", "-q", "-p", script], capture_output=True).returncode != 0:
            return None
        netlists.append(str(netlist))
    return subprocess.run(["cmp", "-s", *netlists]).returncode == 0


def prove(row, builds):
    """Repeat the same-netlist proof that an Equivalent waiver names, in every build."""
    match = re.search(r"``mutants.py same`` on (\w+)", row["Waiver"])
    if not match:
        return False
    top = match.group(1)
    # The brake's units do not name a folder, so the row's file gives it.
    home = Path(row["Location"].rsplit(":", 1)[0]).parent.relative_to("rtl")
    folders = dict.fromkeys((str(home), "common", "macros"))
    files = [str(p.relative_to(ROOT / "rtl")) for folder in folders
             for p in sorted((ROOT / "rtl" / folder).glob("*.v"))]
    header = re.search(rf"^module {top}\s*#\((.*?)\)\s*\(",
                       "".join((ROOT / "rtl" / f).read_text() for f in files), re.S | re.M)
    names = re.findall(r"parameter\s+(?:integer\s+)?(\w+)", header.group(1)) if header else []
    for number, build in enumerate(builds):
        params = [p for p in build.split() if p.split("=")[0] in names]
        if not same_netlist(row, top, params, files, WORK / "same" / row["ID"] / str(number)):
            return False
    return True


def same(args):
    rows = [row for row in read_table()[2] if row["ID"] == args.id]
    if len(rows) != 1:
        sys.exit(f"error: no row {args.id}")
    result = same_netlist(rows[0], args.top, args.param, args.files, WORK / "same" / args.id)
    if result is None:
        sys.exit(f"error: {args.id} could not be applied or read")
    verdict = "the same" if result else "a different"
    print(f"{args.id}: {args.top} {' '.join(args.param)} gives {verdict} netlist")
    return 0 if result else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="add rows for one unit")
    draw_parser.add_argument("--unit", required=True)
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--test", help="test that should catch the rows")
    draw_parser.add_argument("--skip", nargs="*", default=[],
                             help="locations of rows that left the table")
    run_parser = commands.add_parser("run", help="run every row, or the rows named")
    run_parser.add_argument("--id", nargs="*")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    run_parser.add_argument("--build", action="append", required=True,
                            help="parameters of one build as NAME=VALUE words, repeated")
    same_parser = commands.add_parser("same", help="compare one module's netlist with and "
                                      "without a row")
    same_parser.add_argument("--id", required=True)
    same_parser.add_argument("--top", required=True)
    same_parser.add_argument("--param", action="append", default=[], help="NAME=VALUE")
    same_parser.add_argument("files", nargs="+", help="RTL files relative to rtl/")
    args = parser.parse_args()
    return {"draw": draw, "run": run, "same": same}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
