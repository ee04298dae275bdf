#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the RTL and run the test that should catch it.

A mutant is killed only by a failing test: a FAIL line, an assertion or the
testbench's cycle watchdog. A build error or a wall-clock time-out is no kill.
A row listed in equivalent.tsv is instead proved equivalent to the unchanged
unit with EQY, and a proof that fails or ends undecided decides nothing.
"""
import argparse
import difflib
import re
import subprocess
import os
import shutil
import signal
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from regress import BUILD, read_rows, run_rows, stop  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
COLUMNS = ("id", "unit", "file", "line", "old", "new", "class", "test")
VERDICT = {"fail": "killed", "assertion": "killed", "pass": "survived"}
EQUIVALENT = Path(__file__).resolve().parent / "equivalent.tsv"
PROOF_LIMIT = 1800
# Only the ports are matched and every port lies in one partition, so the unit
# is compared as one sequential circuit from its reset, with no cut at a
# register or at an output that the unit also reads.
PROOF = """[gold]
read_slang -D SYNTHESIS -I {gold}/rtl/include {params}{gold_files} --top {top}
prep -flatten -top {top}
memory_map
rename -hide w:* i:* o:* %u %d

[gate]
read_slang -D SYNTHESIS -I {gate}/rtl/include {params}{gate_files} --top {top}
prep -flatten -top {top}
memory_map
rename -hide w:* i:* o:* %u %d

[partition *]
merge *

[strategy sby]
use sby
depth {depth}
engine {engine}
"""


def read_table(path):
    rows = []
    for line in Path(path).read_text().splitlines():
        if not line or line.startswith("#") or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"{path}: cannot read row: {line}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def moved_line(mutant, lines):
    """Follows a drawn line that later edits have moved, through the diff
    between the file as it was when the row was drawn and the file now."""
    def code(text):
        return text.split("//")[0].strip()

    # a line whose text stands once in the file is that line
    places = [index + 1 for index, text in enumerate(lines) if code(text) == mutant["old"]]
    unique = places[0] if len(places) == 1 else None
    try:
        drawn = subprocess.run(["git", "log", "--format=%H", "-S", mutant["id"] + "\t", "--",
                                "dv/mutants/mutants.tsv"], cwd=ROOT, capture_output=True,
                               text=True, check=True).stdout.split()
        then = subprocess.run(["git", "show", f"{drawn[-1]}:{mutant['file']}"], cwd=ROOT,
                              capture_output=True, text=True, check=True).stdout.split("\n")
    except (subprocess.CalledProcessError, IndexError, FileNotFoundError):
        return unique
    old_index = int(mutant["line"]) - 1
    matcher = difflib.SequenceMatcher(None, then, lines, autojunk=False)
    for tag, first_old, last_old, first_new, _ in matcher.get_opcodes():
        if tag == "equal" and first_old <= old_index < last_old:
            number = first_new + old_index - first_old + 1
            if code(lines[number - 1]) == mutant["old"]:
                return number
    return unique


def make_copy(mutant):
    """Copies rtl/ and dv/ to <build>/mutants/<id>/ and applies the fault there."""
    # the copies sit in the run's own build folder, so two runs never share one
    copy = ROOT / BUILD / "mutants" / mutant["id"]
    shutil.rmtree(copy, ignore_errors=True)
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc")
    for folder in ("rtl", "dv", "formal"):
        shutil.copytree(ROOT / folder, copy / folder, ignore=ignore)
    # the tests read their pattern files from the build folder
    (copy / "build").mkdir(parents=True, exist_ok=True)
    (copy / "build/patterns").symlink_to(ROOT / "build/patterns", target_is_directory=True)
    target = copy / mutant["file"]
    if not target.is_file():
        return None, "file gone"
    lines = target.read_text().split("\n")
    number = int(mutant["line"])
    if number > len(lines) or lines[number - 1].split("//")[0].strip() != mutant["old"]:
        number = moved_line(mutant, lines)
        if number is None:
            return None, "line gone"
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    lines[number - 1] = indent + mutant["new"]
    target.write_text("\n".join(lines))
    return copy, None


def test_row(tests, name):
    row = dict(tests[name])
    row["kind"] = "sim"
    return row


def read_proofs(path):
    """Rows proved equivalent: id, top module of the unit, proof engine, depth,
    parameters (name=value, or -) and files."""
    proofs = {}
    if Path(path).is_file():
        for line in Path(path).read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                ident, top, engine, depth, params, files = line.split("\t")
                params = [] if params.strip() == "-" else params.split()
                proofs[ident] = {"top": top, "engine": engine, "depth": depth, "params": params,
                                 "files": files.split()}
    return proofs


def prove(mutant, proof):
    """Runs EQY between the unit in rtl/ and in the mutant's copy."""
    copy, problem = make_copy(mutant)
    if problem:
        return problem, ""
    work = copy / "equiv"
    work.mkdir(parents=True, exist_ok=True)
    config = work / f"{mutant['id']}.eqy"
    config.write_text(PROOF.format(gold=ROOT, gate=copy, top=proof["top"], depth=proof["depth"],
                                   engine=proof["engine"],
                                   params="".join(f"-G {p} " for p in proof["params"]),
                                   gold_files=" ".join(str(ROOT / f) for f in proof["files"]),
                                   gate_files=" ".join(str(copy / f) for f in proof["files"])))
    try:
        proc = subprocess.Popen(["eqy", "-f", "-d", str(work / "run"), str(config)], cwd=work,
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                start_new_session=True)
    except FileNotFoundError:
        return "no equivalence checker, no proof", ""
    try:
        out, _ = proc.communicate(timeout=PROOF_LIMIT)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.communicate()
        return "proof time-out, no proof", ""
    (work / "eqy.log").write_text(out)
    if proc.returncode == 0 and "Successfully proved designs equivalent" in out:
        return "equivalent", f"log {os.path.relpath(work / 'eqy.log', ROOT)}"
    return "not proved, no kill", f"log {os.path.relpath(work / 'eqy.log', ROOT)}"


def run_mutant(mutant, tests, proofs):
    """Returns the verdict and what the test printed when it failed."""
    if mutant["id"] in proofs:
        return prove(mutant, proofs[mutant["id"]])
    if mutant["test"] not in tests:
        return "no such test in the test list", ""
    copy, problem = make_copy(mutant)
    if problem:
        return problem, ""
    result = run_rows([test_row(tests, mutant["test"])], root=copy, jobs=1, report=lambda line: None)
    status, reason, seconds = result[mutant["test"]]
    if status in VERDICT:
        return VERDICT[status], f"{seconds:.0f} s  {reason}".rstrip()
    return f"{reason}, no kill", ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.tsv"))
    parser.add_argument("--tests", default=str(ROOT / "dv/tests/regress.tsv"))
    parser.add_argument("--units", help="file listing the units whose mutants run")
    parser.add_argument("--known", default=str(ROOT / "doc/known_issues.rst"))
    parser.add_argument("--equivalent", default=str(EQUIVALENT))
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--only", help="run only these rows, ids separated by commas")
    args = parser.parse_args()
    signal.signal(signal.SIGTERM, stop)
    signal.signal(signal.SIGINT, stop)

    units = None
    if args.units:
        units = [w for line in Path(args.units).read_text().splitlines() for w in line.split("#")[0].split()]
        if not units:
            print(f"no unit is listed in {args.units}, so no mutant ran")
            print("0 killed, 0 survived")
            return 0
    mutants = [m for m in read_table(args.table) if units is None or m["unit"] in units]
    missing = sorted(set(units or []) - {m["unit"] for m in mutants})
    if args.only:
        wanted = [i.strip() for i in args.only.split(",") if i.strip()]
        unknown = sorted(set(wanted) - {m["id"] for m in mutants})
        if unknown:
            print(f"no such row among the units that run: {' '.join(unknown)}")
            print("0 killed, 1 survived")
            return 1
        mutants = [m for m in mutants if m["id"] in wanted]
        missing = []
    if missing:
        print(f"units listed as ready but without mutants: {' '.join(missing)}")
    tests = {row["name"]: row for row in read_rows(args.tests)}
    proofs = read_proofs(args.equivalent)

    # every test must pass on the unchanged RTL, or its kills mean nothing
    names = sorted({m["test"] for m in mutants if m["test"] in tests and m["id"] not in proofs})
    baseline = run_rows([test_row(tests, n) for n in names], root=ROOT, jobs=args.jobs, report=lambda line: None)
    broken = {n for n, r in baseline.items() if r[0] != "pass"}
    for name in sorted(broken):
        print(f"test {name} fails on the unchanged RTL: {baseline[name][1]}")

    with ThreadPoolExecutor(args.jobs) as pool:
        outcomes = list(pool.map(lambda m: ("test fails unchanged", "")
                                 if m["test"] in broken and m["id"] not in proofs
                                 else run_mutant(m, tests, proofs), mutants))
    verdicts = [verdict for verdict, _ in outcomes]

    print(f"{'id':6}{'unit':10}{'class':10}{'place':40}{'test':38}result")
    for mutant, (verdict, seen) in zip(mutants, outcomes):
        place = f"{mutant['file']}:{mutant['line']}"
        print(f"{mutant['id']:6}{mutant['unit']:10}{mutant['class']:10}{place:40}{mutant['test']:38}{verdict}")
        if seen:
            print(f"      {seen}")
    # A survivor named in the known-issues list waits there for its test and
    # does not fail the run, and a row whose line is gone leaves the table. A
    # row proved equivalent is listed there too, with its proof.
    known = set(re.findall(r"``(M\d+)``", Path(args.known).read_text()))
    accepted = 0
    for mutant, verdict in zip(mutants, verdicts):
        if verdict == "survived" and mutant["id"] in known:
            print(f"known issue  {mutant['id']} survived, listed in {os.path.relpath(args.known, ROOT)}")
            accepted += 1
        elif verdict == "equivalent" and mutant["id"] in known:
            print(f"known issue  {mutant['id']} proved equivalent, listed in {os.path.relpath(args.known, ROOT)}")
            accepted += 1
        elif verdict == "line gone":
            print(f"line gone    {mutant['id']}: its row leaves the table")
            accepted += 1
    killed = verdicts.count("killed")
    # a row proved equivalent survives its test by proof, so it counts as a survivor
    survived = verdicts.count("survived") + verdicts.count("equivalent")
    print(f"proved equivalent: {verdicts.count('equivalent')} of the survivors")
    print(f"undecided: {len(verdicts) - killed - survived}")
    print(f"{killed} killed, {survived} survived")
    return 0 if killed + accepted == len(verdicts) and not missing else 1


if __name__ == "__main__":
    sys.exit(main())
