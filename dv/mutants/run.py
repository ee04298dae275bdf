#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the RTL and run the test that should catch it.

A mutant is killed only by a failing test: a FAIL line, an assertion or the
testbench's cycle watchdog. A build error or a wall-clock time-out is no kill.
A row listed in equivalent.tsv is instead proved equivalent to the unchanged
unit with EQY, and a proof that fails or ends undecided decides nothing. A row
listed in waived.tsv that survives counts as waived, at most two for each block.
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
WAIVED = Path(__file__).resolve().parent / "waived.tsv"
WAIVER_LIMIT = 2
PROOF_LIMIT = 1800
# Only the ports are matched and every port lies in one partition, so the
# unit is compared as one sequential circuit from its reset, with no cut at a
# register or at an output that the unit also reads. With late registers
# named, every other register becomes a port of both units first, so that its
# equality is checked in every cycle and helps the proof along.
PROOF = """[gold]
read_slang -D SYNTHESIS -I {gold}/rtl/include {params}{gold_files} --top {top}
prep -flatten -top {top}
memory_map
{expose}rename -hide w:* i:* o:* %u %d

[gate]
read_slang -D SYNTHESIS -I {gate}/rtl/include {params}{gate_files} --top {top}
prep -flatten -top {top}
memory_map
{expose}rename -hide w:* i:* o:* %u %d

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


def make_copy(mutant, copy_name=None):
    """Copies rtl/ and dv/ to <build>/mutants/<id>/ and applies the fault there."""
    # the copies sit in the run's own build folder, so two runs never share one
    copy = ROOT / BUILD / "mutants" / (copy_name or mutant["id"])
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
    parameters (name=value, or -), late registers (or -), control row (or -)
    and files."""
    proofs = {}
    if Path(path).is_file():
        for line in Path(path).read_text().splitlines():
            if not line.strip() or line.startswith("#") or line.startswith("id\t"):
                continue
            fields = line.split("\t")
            if len(fields) != 8:
                sys.exit(f"{path}: cannot read row: {line}")
            ident, top, engine, depth, params, late, control, files = fields
            proofs[ident] = {"top": top, "engine": engine, "depth": depth,
                             "params": [] if params.strip() == "-" else params.split(),
                             "late": [] if late == "-" else late.split(","),
                             "control": None if control == "-" else control,
                             "files": files.split()}
    return proofs


def read_waivers(path):
    """Waived rows: id and the reason."""
    waivers = {}
    if Path(path).is_file():
        for line in Path(path).read_text().splitlines():
            if line.strip() and not line.startswith("#") and not line.startswith("id\t"):
                ident, reason = line.split("\t", 1)
                waivers[ident] = reason
    return waivers


def block(mutant):
    return "scheduler" if mutant["file"].startswith("rtl/sched/") else "network"


def run_proof(command, work, passed, failed):
    try:
        proc = subprocess.Popen(command, cwd=work, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, start_new_session=True)
    except FileNotFoundError:
        return "no proof tool, no proof", ""
    try:
        out, _ = proc.communicate(timeout=PROOF_LIMIT)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.communicate()
        return "proof time-out, no proof", ""
    (work / "proof.log").write_text(out)
    log = f"log {os.path.relpath(work / 'proof.log', ROOT)}"
    if proc.returncode == 0 and passed(out):
        return "equivalent", log
    if failed(out):
        return "counterexample", log
    return "not proved, no kill", log


def prove(mutant, proof, copy_name=None):
    """Proves the unit in rtl/ and in the mutant's copy equivalent."""
    copy, problem = make_copy(mutant, copy_name)
    if problem:
        return problem, ""
    work = copy / "equiv"
    work.mkdir(parents=True, exist_ok=True)
    config = work / f"{mutant['id']}.eqy"
    config.write_text(PROOF.format(gold=ROOT, gate=copy, top=proof["top"], depth=proof["depth"],
                                   engine=proof["engine"],
                                   params="".join(f"-G {p} " for p in proof["params"]),
                                   expose="expose -dff w:*" + "".join(f" w:{r} %d" for r in proof["late"]) + "\n"
                                   if proof["late"] else "",
                                   gold_files=" ".join(str(ROOT / f) for f in proof["files"]),
                                   gate_files=" ".join(str(copy / f) for f in proof["files"])))
    return run_proof(["eqy", "-f", "-d", str(work / "run"), str(config)], work,
                     lambda out: "Successfully proved designs equivalent" in out,
                     lambda out: "partitions not equivalent" in out)


def run_mutant(mutant, tests, proofs, table):
    """Returns the verdict and what the test printed when it failed."""
    if mutant["id"] in proofs:
        proof = proofs[mutant["id"]]
        verdict, seen = prove(mutant, proof)
        # the same proof must find the fault of a killed row in the unit, or it proves nothing
        if verdict == "equivalent" and proof["control"]:
            if proof["control"] not in table:
                return "no such control row, no proof", seen
            control = table[proof["control"]]
            # PDR ends with a counterexample for any fault the check can see
            checked, control_seen = prove(control, dict(proof, engine="abc pdr"),
                                          f"{mutant['id']}-control-{control['id']}")
            if checked != "counterexample":
                return f"control {control['id']} not refuted ({checked}), no proof", control_seen
            seen += f"; control {control['id']} refuted, {control_seen}"
        return verdict, seen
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
    parser.add_argument("--waived", default=str(WAIVED))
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
            print("0 killed, 0 proved equivalent, 0 waived, 0 listed open, 1 failed")
            return 1
    table = {m["id"]: m for m in read_table(args.table)}
    mutants = [m for m in table.values() if units is None or m["unit"] in units]
    missing = sorted(set(units or []) - {m["unit"] for m in mutants})
    if args.only:
        wanted = [i.strip() for i in args.only.split(",") if i.strip()]
        unknown = sorted(set(wanted) - {m["id"] for m in mutants})
        if unknown:
            print(f"no such row among the units that run: {' '.join(unknown)}")
            print("0 killed, 0 proved equivalent, 0 waived, 0 listed open, 1 failed")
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
                                 else run_mutant(m, tests, proofs, table), mutants))
    verdicts = [verdict for verdict, _ in outcomes]

    print(f"{'id':6}{'unit':10}{'class':10}{'place':40}{'test':38}result")
    for mutant, (verdict, seen) in zip(mutants, outcomes):
        place = f"{mutant['file']}:{mutant['line']}"
        print(f"{mutant['id']:6}{mutant['unit']:10}{mutant['class']:10}{place:40}{mutant['test']:38}{verdict}")
        if seen:
            print(f"      {seen}")
    # A survivor in the waiver list counts as waived, at most two rows of each
    # block's whole table. A survivor named in the known-issues list waits
    # there for its test or proof and does not fail the run. Any other
    # survivor, a row whose line is gone and an undecided row fail it.
    waivers = read_waivers(args.waived)
    known = set(re.findall(r"``(M\d+)``", Path(args.known).read_text()))
    failed = len(missing)
    for name in ("network", "scheduler"):
        rows = [i for i in waivers if i in table and block(table[i]) == name]
        if len(rows) > WAIVER_LIMIT:
            print(f"too many waivers for the {name}: {' '.join(rows)}, at most {WAIVER_LIMIT}")
            failed += 1
    for ident in sorted(set(waivers) - set(table)):
        print(f"waiver for a row that is not in the table: {ident}")
        failed += 1
    counts = {"killed": 0, "proved equivalent": 0, "waived": 0, "listed open": 0}
    for mutant, verdict in zip(mutants, verdicts):
        if verdict == "killed":
            counts["killed"] += 1
        elif verdict == "equivalent":
            counts["proved equivalent"] += 1
        elif verdict == "survived" and mutant["id"] in waivers:
            print(f"waived       {mutant['id']}: {waivers[mutant['id']]}")
            counts["waived"] += 1
        elif verdict == "survived" and mutant["id"] in known:
            print(f"known issue  {mutant['id']} survived, listed in {os.path.relpath(args.known, ROOT)}")
            counts["listed open"] += 1
        else:
            print(f"open         {mutant['id']}: {verdict}")
            failed += 1
    print(", ".join(f"{number} {name}" for name, number in counts.items()) + f", {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
