#!/usr/bin/env python3
"""Draw and run the mutation tests listed in doc/mutants.rst."""

import argparse
import concurrent.futures
import json
import math
import os
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "doc" / "mutants.rst"
COLUMNS = ("ID", "Unit", "Location", "Old text", "New text", "Test", "Result",
           "Waiver")
SURVIVORS_ALLOWED = 2

INTRO = """\
Mutation tests
==============

Each row below is a deliberate bug, a one-line change to the RTL of one unit.
The change is applied only to a copy of the design in the build folder, and
the named test is run against that copy. A mutant is killed when the test
fails through an assertion, a mismatch or the testbench's cycle watchdog. A
mutant that does not compile is not built, and a wall-clock time-out is not
a kill. A surviving mutant either needs a better test or a waiver that says
why the change cannot be seen at the ports.

Lines are drawn with ``shuf``, half from control logic (states, counters,
enables and compares) and half from the rest of the unit, and the fault of
each line is drawn with ``shuf`` from the operators that apply to it. A line
is drawn once: later draws only add rows.

Draws
-----

"""

# CANDIDATE LINES

SKIP_LINE = re.compile(
    r"^\s*(//|/\*|\*|`|module\b|endmodule\b|input\b|output\b|inout\b|"
    r"parameter\b|localparam\b|genvar\b|integer\b|wire\s*(\[[^\]]*\])?\s*\w+\s*;|"
    r"reg\s*(\[[^\]]*\])?\s*\w+\s*;|begin\b|end\b|endcase\b|endgenerate\b|"
    r"generate\b|always\b|else\s*$|default\s*:|\)\s*;|\.\w+\s*\()"
)
CONTROL_WORDS = re.compile(
    r"\b\w*(state|count|counter|cnt|timer|_en|enable|valid|ready|req|ack|"
    r"pending|busy|done)\w*\b"
)
NONBLOCKING = re.compile(r"^(\s*[\w.]+(\[[^\]]*\])*\s*)<=")


def split_assignment(text):
    """Return (target, expression) where the first <= is an assignment."""
    match = NONBLOCKING.match(text)
    if match:
        return text[:match.end()], text[match.end():]
    return "", text


def has_compare(text):
    _, expression = split_assignment(text)
    return bool(re.search(r"==|!=|>=|<=|[^<>=]<[^<=]|[^<>=-]>[^>=]", expression))


def is_control(text):
    return bool(CONTROL_WORDS.search(text)) or has_compare(text)


# FAULT OPERATORS
# Each takes the line and returns the changed line, or None where it does not
# apply.

def op_invert_condition(text):
    match = re.search(r"\bif\s*\((.*)\)", text)
    if not match:
        return None
    return text[:match.start(1)] + "!(" + match.group(1) + ")" + text[match.end(1):]


def op_swap_and_or(text):
    if "&&" in text:
        return text.replace("&&", "||", 1)
    if "||" in text:
        return text.replace("||", "&&", 1)
    return None


def op_relax_compare(text):
    target, expression = split_assignment(text)
    for old, new in ((">=", ">"), ("<=", "<")):
        if old in expression:
            return target + expression.replace(old, new, 1)
    return None


def op_constant_plus_one(text):
    target, expression = split_assignment(text)
    outside = re.sub(r"\[[^\]]*\]", lambda m: " " * len(m.group(0)), expression)
    match = re.search(r"(\d+'d)?\b(\d+)\b(?!')", outside)
    if not match:
        return None
    value = int(match.group(2)) + 1
    return (target + expression[:match.start(2)] + str(value)
            + expression[match.end(2):])


def op_swap_mux(text):
    match = re.search(r"\?\s*([^:?;]+?)\s*:\s*([^:?;]+?)\s*(;|\)\s*;)", text)
    if not match:
        return None
    return (text[:match.start(1)] + match.group(2) + " : " + match.group(1)
            + text[match.end(2):])


def stuck_bit(text, value):
    target, expression = split_assignment(text)
    match = re.search(r"\b[A-Za-z_]\w*\[[A-Za-z_0-9]+\]", expression)
    if not match:
        return None
    return target + expression[:match.start()] + value + expression[match.end():]


def op_stuck_zero(text):
    return stuck_bit(text, "1'b0")


def op_stuck_one(text):
    return stuck_bit(text, "1'b1")


def op_drop_min_max_term(text):
    operand = r"[A-Za-z_][\w\[\]:+*-]*"
    pattern = (r"\(?\s*(" + operand + r")\s*[<>]=?\s*(" + operand + r")\s*\)?\s*\?"
               r"\s*(" + operand + r")\s*:\s*(" + operand + r")")
    match = re.search(pattern, text)
    if not match or {match.group(3), match.group(4)} != {match.group(1), match.group(2)}:
        return None
    return text[:match.start()] + match.group(4) + text[match.end():]


OPERATORS = {
    "invert condition": op_invert_condition,
    "swap && and ||": op_swap_and_or,
    "relax compare": op_relax_compare,
    "constant plus one": op_constant_plus_one,
    "swap mux arms": op_swap_mux,
    "stuck at 0": op_stuck_zero,
    "stuck at 1": op_stuck_one,
    "drop min/max term": op_drop_min_max_term,
}


def applicable(text):
    faults = {}
    for name, operator in OPERATORS.items():
        changed = operator(text)
        if changed is not None and changed != text:
            faults[name] = changed
    return faults


# TABLE

def literal(text):
    return f"``{text}``" if text else ""


def unliteral(cell):
    cell = cell.strip()
    if cell.startswith("``") and cell.endswith("``") and len(cell) >= 4:
        return cell[2:-2]
    return cell


def read_table():
    """Return (draw lines, rows); rows are dicts keyed by COLUMNS."""
    if not TABLE.exists():
        return [], []
    lines = TABLE.read_text().splitlines()
    draws = [line for line in lines if line.startswith("* ``shuf")]
    borders = [index for index, line in enumerate(lines)
               if line.startswith("=") and " " in line.strip()]
    if len(borders) < 3:
        return draws, []
    top, header_end, bottom = borders[0], borders[1], borders[2]
    spans = [(m.start(), m.end()) for m in re.finditer(r"=+", lines[top])]
    rows = []
    for line in lines[header_end + 1:bottom]:
        if not line.strip():
            continue
        cells = []
        for number, (start, end) in enumerate(spans):
            last = number == len(spans) - 1
            cells.append(line[start:] if last else line[start:end])
        row = dict(zip(COLUMNS, (cell.strip() for cell in cells)))
        row["Old text"] = unliteral(row["Old text"])
        row["New text"] = unliteral(row["New text"])
        rows.append(row)
    return draws, rows


def write_table(draws, rows):
    cells = [list(COLUMNS)]
    for row in rows:
        values = dict(row)
        values["Old text"] = literal(row["Old text"])
        values["New text"] = literal(row["New text"])
        cells.append([values.get(column, "") for column in COLUMNS])
    widths = [max(len(line[index]) for line in cells) for index in range(len(COLUMNS))]
    border = "  ".join("=" * width for width in widths)

    def format_line(values):
        return "  ".join(value.ljust(width)
                         for value, width in zip(values, widths)).rstrip()

    text = INTRO
    text += "\n".join(draws) + "\n\n" if draws else "No draws yet.\n\n"
    text += "Rows\n----\n\n"
    if rows:
        text += border + "\n" + format_line(cells[0]) + "\n" + border + "\n"
        text += "\n".join(format_line(line) for line in cells[1:]) + "\n"
        text += border + "\n"
    else:
        text += "No rows yet.\n"
    TABLE.write_text(text)


# DRAW

def shuf(lines, count):
    """Draw up to count lines with shuf, which takes no seed."""
    if count <= 0 or not lines:
        return []
    with tempfile.NamedTemporaryFile("w", suffix=".txt", delete=False) as handle:
        handle.write("\n".join(lines) + "\n")
        name = handle.name
    try:
        output = subprocess.run(["shuf", "-n", str(count), name], check=True,
                                capture_output=True, text=True).stdout
    finally:
        os.unlink(name)
    return [line for line in output.splitlines() if line]


def default_test(unit):
    path = ROOT / "dv" / "tests" / f"{unit}.list"
    if not path.exists():
        return ""
    for raw in path.read_text().splitlines():
        line = raw.split("#", 1)[0].split()
        if line:
            return line[0]
    return ""


def draw(args):
    unit_dir = ROOT / "rtl" / args.unit
    files = sorted(unit_dir.glob("*.v"))
    if not files:
        sys.exit(f"error: no RTL files in {unit_dir.relative_to(ROOT)}")
    draws, rows = read_table()
    taken = {row["Location"] for row in rows}

    control, other = [], []
    for path in files:
        relative = path.relative_to(ROOT)
        for number, line in enumerate(path.read_text().splitlines(), 1):
            text = line.strip()
            location = f"{relative}:{number}"
            if not text or SKIP_LINE.match(line) or location in taken:
                continue
            if not applicable(text):
                continue
            (control if is_control(text) else other).append(location)

    control_count = math.ceil(args.count / 2)
    picked = shuf(control, control_count)
    picked += shuf(other, args.count - len(picked))
    if len(picked) < args.count:
        rest = [location for location in control if location not in picked]
        picked += shuf(rest, args.count - len(picked))

    if not picked:
        print(f"error: no candidate lines left in {args.unit}", file=sys.stderr)
        return 1

    test = args.test or default_test(args.unit)
    next_id = 1 + max((int(row["ID"][1:]) for row in rows
                       if re.fullmatch(r"M\d+", row["ID"])), default=0)
    for location in picked:
        path_text, number = location.rsplit(":", 1)
        text = (ROOT / path_text).read_text().splitlines()[int(number) - 1].strip()
        faults = applicable(text)
        fault = shuf(sorted(faults), 1)[0]
        rows.append({
            "ID": f"M{next_id:03d}",
            "Unit": args.unit,
            "Location": location,
            "Old text": text,
            "New text": faults[fault],
            "Test": test,
            "Result": "",
            "Waiver": "",
        })
        next_id += 1

    draws.append(f"* ``shuf -n {control_count} CONTROL_LINES`` and "
                 f"``shuf -n {args.count - control_count} OTHER_LINES`` for unit "
                 f"{args.unit}, then ``shuf -n 1 OPERATORS`` per line "
                 f"({len(picked)} rows)")
    write_table(draws, rows)
    print(f"drew {len(picked)} rows for {args.unit} into {TABLE.relative_to(ROOT)}")
    return 0


# RUN

def apply_mutant(row, copy_root):
    path_text, number = row["Location"].rsplit(":", 1)
    relative = Path(path_text).relative_to("rtl")
    target = copy_root / relative
    if not target.is_file():
        return f"{path_text} not found"
    lines = target.read_text().splitlines(keepends=True)
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != row["Old text"]:
        matches = [i for i, line in enumerate(lines) if line.strip() == row["Old text"]]
        if len(matches) != 1:
            return "old text not found once in the file; redraw the row"
        index = matches[0]
    line = lines[index]
    indent = line[:len(line) - len(line.lstrip())]
    ending = "\n" if line.endswith("\n") else ""
    lines[index] = indent + row["New text"] + ending
    target.write_text("".join(lines))
    return ""


def run_tests(rtl_dir, test, out_dir, jobs):
    result_file = out_dir / "results.json"
    command = [sys.executable, str(ROOT / "dv" / "run_tests.py"),
               "--rtl", str(rtl_dir), "--test", test, "--out", str(out_dir),
               "--json", str(result_file), "--jobs", str(jobs),
               "--known", str(out_dir / "no_known_issues.rst")]
    completed = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    if not result_file.exists():
        return None, completed.stdout + completed.stderr
    return json.loads(result_file.read_text()), ""


def judge(results):
    statuses = {result["status"] for result in results}
    if "build" in statuses:
        return "not built"
    if "fail" in statuses:
        return "killed"
    if "timeout" in statuses:
        return "survived (time-out)"
    return "survived"


def run_row(row, build_dir, jobs):
    work = build_dir / row["ID"]
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    if not row["Test"]:
        return "not built (no test named)"
    copy_root = work / "rtl"
    shutil.copytree(ROOT / "rtl", copy_root)
    problem = apply_mutant(row, copy_root)
    if problem:
        return f"not built ({problem})"
    results, error = run_tests(copy_root, row["Test"], work / "log", jobs)
    if results is None:
        return "not built (runner: " + error.strip().splitlines()[-1] + ")"
    return judge(results)


def run(args):
    draws, rows = read_table()
    if args.id:
        rows_to_run = [row for row in rows if row["ID"] in args.id]
    else:
        rows_to_run = rows
    if not rows_to_run:
        print("error: no mutant rows to run in doc/mutants.rst", file=sys.stderr)
        return 1
    build_dir = ROOT / "build" / "mutants"

    # The clean design must pass each named test, or a kill proves nothing.
    clean = {}
    for test in sorted({row["Test"] for row in rows_to_run if row["Test"]}):
        results, error = run_tests(ROOT / "rtl", test, build_dir / "clean" / test,
                                   args.jobs)
        clean[test] = bool(results) and all(r["status"] == "pass" for r in results)
        if not clean[test]:
            print(f"error: test {test} does not pass on the design itself",
                  file=sys.stderr)

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {}
        for row in rows_to_run:
            if row["Test"] and not clean.get(row["Test"]):
                row["Result"] = "not run (test fails on the design)"
                continue
            futures[pool.submit(run_row, row, build_dir, 1)] = row
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            row["Result"] = future.result()
            print(f"{row['ID']} {row['Location']}: {row['Result']}", flush=True)
    write_table(draws, rows)

    killed = [row for row in rows_to_run if row["Result"] == "killed"]
    survived = [row for row in rows_to_run
                if row["Result"].startswith("survived") and not row["Waiver"]]
    broken = [row for row in rows_to_run
              if row["Result"].startswith("not") and not row["Waiver"]]
    print(f"{len(killed)} killed, {len(survived)} survived without a waiver, "
          f"{len(broken)} not built or not run without a waiver")
    if len(survived) > SURVIVORS_ALLOWED or broken:
        return 1
    return 0


def same(args):
    """Show that a row leaves the synthesized netlist of one module unchanged."""
    _, rows = read_table()
    matches = [row for row in rows if row["ID"] == args.id]
    if len(matches) != 1:
        print(f"error: no row {args.id} in doc/mutants.rst", file=sys.stderr)
        return 1
    row = matches[0]
    work = ROOT / "build" / "mutants" / "same" / row["ID"]
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    error = apply_mutant(row, work / "rtl")
    if error:
        print(f"error: {error}", file=sys.stderr)
        return 1
    if shutil.which("yosys") is None:
        print("error: yosys not on PATH", file=sys.stderr)
        return 1
    netlists = []
    for side, root in (("original", ROOT / "rtl"), ("changed", work / "rtl")):
        files = " ".join(str(root / name) for name in args.files)
        params = " ".join(f"-G {value}" for value in args.param)
        netlist = work / f"{side}.v"
        script = (f"read_slang -I {root / 'include'} {params} --top {args.top} {files}; "
                  f"hierarchy -top {args.top}; proc; flatten; opt_clean; "
                  f"rename -enumerate; write_verilog -noattr {netlist}")
        result = subprocess.run(["yosys", "-q", "-p", script], capture_output=True, text=True)
        if result.returncode != 0:
            print(f"error: synthesis of the {side} RTL failed", file=sys.stderr)
            print(result.stderr[-2000:], file=sys.stderr)
            return 1
        netlists.append(netlist.read_text())
    if netlists[0] == netlists[1]:
        print(f"{row['ID']}: {args.top} {' '.join(args.param)} gives the same netlist")
        return 0
    print(f"{row['ID']}: {args.top} {' '.join(args.param)} gives a different netlist")
    return 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="add rows for one unit")
    draw_parser.add_argument("--unit", required=True)
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--test", help="test that should catch the rows")
    run_parser = commands.add_parser("run", help="run every row")
    run_parser.add_argument("--id", nargs="*", help="run only these rows")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    same_parser = commands.add_parser(
        "same", help="show that a row leaves one module's netlist unchanged")
    same_parser.add_argument("--id", required=True)
    same_parser.add_argument("--top", required=True)
    same_parser.add_argument("--param", action="append", default=[],
                             help="parameter as NAME=VALUE, repeated")
    same_parser.add_argument("files", nargs="+", help="RTL files relative to rtl/")
    args = parser.parse_args()
    if args.command == "draw":
        return draw(args)
    if args.command == "same":
        return same(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
