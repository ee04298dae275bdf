#!/usr/bin/env python3
"""Run a test list on the regression's coverage-built Verilator benches, taking
the runs the regression has already passed, report the figures of the RTL under
rtl/ and every cover point of the test plan by name, and fail below the targets."""
import argparse
import os
import re
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import regress  # noqa: E402

ROOT = regress.ROOT
RTL_PREFIX = "rtl/"
COVER_FILE = "dv/tb/tb_cover.sv"
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
SUMMARY_LINE = re.compile(r"^\s*(line|branch|user)\s*:\s*([\d.]+)%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)\s*$", re.M)
POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")
PRAGMA_OFF = re.compile(r"/\*\s*verilator\s+coverage_off\s*\*/(.*)$")
PRAGMA_ON = re.compile(r"/\*\s*verilator\s+coverage_on\s*\*/")
REASON = re.compile(r"^\s*//\s*\S.*\S")
KNOWN_ITEM = re.compile(r"^[*-]\s+``([^`]+)``", re.M)


def fail(message):
    print(f"coverage: {message}", file=sys.stderr)
    print("coverage: no figure is reported", file=sys.stderr)
    sys.exit(1)


def check_exclusions():
    """Every excluded region is a coverage_off pragma with its reason beside it,
    closed by a coverage_on pragma in the same file."""
    regions = []
    for path in sorted((ROOT / RTL_PREFIX).rglob("*.sv")):
        opened = None
        for number, line in enumerate(path.read_text().splitlines(), 1):
            name = f"{path.relative_to(ROOT)}:{number}"
            off = PRAGMA_OFF.search(line)
            if off:
                if opened:
                    fail(f"{name}: coverage_off inside the region opened at line {opened}")
                if not REASON.match(off.group(1)):
                    fail(f"{name}: coverage_off without a reason comment beside it")
                opened = number
                regions.append((name, off.group(1).strip().lstrip("/").strip()))
            elif PRAGMA_ON.search(line):
                if not opened:
                    fail(f"{name}: coverage_on without a coverage_off above it")
                opened = None
        if opened:
            fail(f"{path.relative_to(ROOT)}:{opened}: coverage_off never closed")
    return regions


def run(row, out_dir, done):
    """Takes a passed run of the same bench and arguments from the regression, or runs the row."""
    record = done.get(regress.run_identity(row))
    if record:
        reason = f"taken from {record['name']} of the regression, log {record['log']}"
        return "pass", reason, float(record["seconds"]), ROOT / record["data"], ROOT / record["log"]
    key = regress.build_key(row)
    data = out_dir / "dat" / f"{row['name']}.dat"
    data.unlink(missing_ok=True)
    command = (f"{regress.BUILD / key}/sim +verilator+seed+{row['seed']} +verilator+rand+reset+2"
               f" +verilator+coverage+file+{data} {row['args']}")
    log = out_dir / "logs" / f"{row['name']}.log"
    rc, out, timed_out, seconds = regress.execute(command, ROOT, row["limit"], log)
    status, reason = regress.judge(row, rc, out, timed_out)
    if status == "pass" and (not data.is_file() or data.stat().st_size == 0):
        status, reason = "no-coverage", f"no coverage file {data}"
    return status, reason, seconds, data, log


def read_points(path):
    """Points of one coverage file as {key: count}, with the instance path dropped."""
    points = {}
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = POINT_LINE.match(line)
        if not match:
            fail(f"{path}:{number}: unparsed line")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        if "f" not in fields or "t" not in fields:
            fail(f"{path}:{number}: point without file or type")
        # Instances of one module in different benches are one point of the source.
        # A covergroup bin keeps its name there, without any instance.
        if fields["t"] != "covergroup":
            fields.pop("h", None)
        key = "".join(f"\x01{k}\x02{v}" for k, v in sorted(fields.items()))
        points[key] = points.get(key, 0) + int(match.group(2))
    return points


def field(key, name):
    match = re.search(f"\x01{name}\x02([^\x01]*)", key)
    return match.group(1) if match else ""


def tool_summary(out_dir, data):
    """verilator_coverage's own totals for the RTL file, and the annotated sources."""
    annotated = out_dir / "annotated"
    command = f"verilator_coverage --annotate {annotated} --annotate-min 1 {data}"
    result = subprocess.run(command, shell=True, cwd=ROOT, capture_output=True, text=True)
    (out_dir / "verilator_coverage.log").write_text(f"$ {command}\n{result.stdout}{result.stderr}")
    if result.returncode != 0:
        fail(f"verilator_coverage failed, log {out_dir / 'verilator_coverage.log'}")
    totals = {m.group(1): (int(m.group(3)), int(m.group(4))) for m in SUMMARY_LINE.finditer(result.stdout)}
    if set(totals) != {"line", "branch", "user"}:
        fail(f"no line, branch and user totals in the output of verilator_coverage, log {out_dir / 'verilator_coverage.log'}")
    return totals


def percent(hit, total):
    return f"{100.0 * hit / total:6.1f} %" if total else "     - "


def main():
    global RTL_PREFIX, COVER_FILE
    parser = argparse.ArgumentParser()
    parser.add_argument("tests", nargs="?", default=str(ROOT / "dv/tests/coverage.tsv"))
    parser.add_argument("--out", default="build/cov")
    parser.add_argument("--known", default=str(ROOT / "doc/known_issues.rst"))
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--build-jobs", type=int, default=None, help="threads of each build, --jobs if not given")
    parser.add_argument("--rtl", default="rtl/", help="folder of the block's RTL")
    parser.add_argument("--skip", default="rtl/sched/", help="folder under --rtl that belongs to another block")
    parser.add_argument("--file-list", default="rtl/cpn.f")
    parser.add_argument("--cover-file", default=COVER_FILE, help="testbench file of the test plan's cover points")
    parser.add_argument("--cover-list", help="names of cover points that the benches print as COVER lines")
    args = parser.parse_args()
    RTL_PREFIX, COVER_FILE = args.rtl, args.cover_file
    signal.signal(signal.SIGTERM, regress.stop)
    signal.signal(signal.SIGINT, regress.stop)
    started = time.monotonic()
    out_dir = ROOT / args.out
    (out_dir / "dat").mkdir(parents=True, exist_ok=True)

    regions = check_exclusions()
    rows = regress.read_rows(args.tests)
    if not rows:
        fail(f"{args.tests} holds no test")
    wrong = [r["name"] for r in rows if r["kind"] != "verilator"]
    if wrong:
        fail(f"rows not of kind verilator: {' '.join(wrong)}")

    # The benches are the regression's, built once with coverage and reused while
    # their sources are unchanged. The largest bench starts first, and each build
    # gets every thread, because the front end of a large bench runs on one thread
    # while the others compile.
    groups = {}
    for row in sorted(rows, key=lambda r: -int(r["cores"] or 0)):
        groups.setdefault(regress.build_key(row), row)
    with ThreadPoolExecutor(min(len(groups), args.jobs)) as pool:
        errors = [e for e in pool.map(lambda r: regress.build(r, ROOT, args.build_jobs or args.jobs),
                                      groups.values()) if e]
    if errors:
        fail("; ".join(errors))

    # run what the regression has not run yet, longest limit first
    done = regress.done_runs()
    order = sorted(rows, key=lambda r: -r["limit"])
    with ThreadPoolExecutor(args.jobs) as pool:
        outcome = dict(zip([r["name"] for r in order], pool.map(lambda r: run(r, out_dir, done), order)))
    results = {r["name"]: outcome[r["name"]] for r in rows}
    for name, (status, reason, seconds, _, _) in results.items():
        print(f"{'PASS' if status == 'pass' else 'FAIL'}  {name}  ({seconds:.1f} s)  {reason}".rstrip())
    failed = [n for n, r in results.items() if r[0] != "pass"]
    if failed:
        fail(f"{len(failed)} of {len(rows)} runs failed or left no coverage file: {' '.join(failed)}")
    taken = [n for n, r in results.items() if r[1].startswith("taken from")]
    print(f"{len(rows) - len(taken)} runs here, {len(taken)} taken from the regression", flush=True)

    # merge, then keep the RTL points
    merged = out_dir / "merged.dat"
    command = f"verilator_coverage --write {merged} " + " ".join(str(r[3]) for r in results.values())
    result = subprocess.run(command, shell=True, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0 or not merged.is_file():
        fail(f"merge failed: {result.stderr.strip()}")
    points = read_points(merged)
    rtl_points = {k: v for k, v in points.items() if field(k, "f").startswith(RTL_PREFIX)
                  and not (args.skip and field(k, "f").startswith(args.skip))}
    if not rtl_points:
        fail(f"no point of {RTL_PREFIX} in {merged}")
    rtl_data = out_dir / "rtl.dat"
    with open(rtl_data, "w") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for key in sorted(rtl_points):
            handle.write(f"C '{key}' {rtl_points[key]}\n")
    totals = tool_summary(out_dir, rtl_data)

    # per file
    files = {}
    for key, count in rtl_points.items():
        kind = field(key, "t")
        entry = files.setdefault(field(key, "f"), {"line": [0, 0], "branch": [0, 0], "user": [0, 0]})
        if kind in entry:
            entry[kind][1] += 1
            entry[kind][0] += 1 if count > 0 else 0
    own = {kind: (sum(f[kind][0] for f in files.values()), sum(f[kind][1] for f in files.values()))
           for kind in ("line", "branch", "user")}
    if own != totals:
        fail(f"per-file sums {own} differ from verilator_coverage's totals {totals}")

    listed = [line.strip() for line in (ROOT / args.file_list).read_text().splitlines()
              if line.strip().endswith(".sv") and not line.strip().endswith("_pkg.sv")
              and line.strip().startswith(RTL_PREFIX)]
    unmeasured = [f for f in listed if f not in files]
    order = sorted(files, key=lambda f: (files[f]["line"][0] + files[f]["branch"][0]) /
                   max(1, files[f]["line"][1] + files[f]["branch"][1]))
    report = [f"RTL line and branch coverage (files under {RTL_PREFIX} only"
              f"{', without ' + args.skip if args.skip else ''}, testbench files excluded)",
              f"tests: {len(rows)} from {args.tests}, benches: {' '.join(groups)}",
              f"exclusions: {len(regions)} coverage_off regions in rtl/, each with its reason", "",
              f"{'file':40s} {'lines':>23s} {'branches':>23s}"]
    for name in order:
        line, branch = files[name]["line"], files[name]["branch"]
        report.append(f"{name:40s} {line[0]:6d} / {line[1]:<5d} {percent(*line)} "
                      f"{branch[0]:6d} / {branch[1]:<5d} {percent(*branch)}")
    line, branch, user = totals["line"], totals["branch"], totals["user"]
    report += ["", f"{'total':40s} {line[0]:6d} / {line[1]:<5d} {percent(*line)} "
               f"{branch[0]:6d} / {branch[1]:<5d} {percent(*branch)}",
               f"cover properties in the RTL hit: {user[0]} of {user[1]}"]
    if unmeasured:
        report.append(f"modules of {args.file_list} without any point: {' '.join(unmeasured)}")
    report += ["", "ten least covered files:"] + [f"  {name}" for name in order[:10]]

    # cover points of the test plan and of the RTL, by name
    known = set(KNOWN_ITEM.findall(Path(args.known).read_text())) if Path(args.known).is_file() else set()
    covers = {}
    if args.cover_list:
        # points that the benches count themselves and print as "COVER <name> <hits>"
        for entry in (ROOT / args.cover_list).read_text().splitlines():
            if entry.strip() and not entry.startswith("#"):
                covers[entry.strip()] = 0
        for status, reason, seconds, data, log in results.values():
            text = Path(log).read_text(errors="replace") if Path(log).is_file() else None
            if text is None:
                fail(f"no log {log} to read cover points from")
            for match in re.finditer(r"^COVER (\S+) (\d+)$", text, re.M):
                if match.group(1) in covers:
                    covers[match.group(1)] += int(match.group(2))
    else:
        for key, count in points.items():
            source, kind = field(key, "f"), field(key, "t")
            if source == COVER_FILE and kind == "covergroup":
                name = field(key, "h")
            elif kind == "user" and (source == COVER_FILE or (source.startswith(RTL_PREFIX) and
                                                              not (args.skip and source.startswith(args.skip)))):
                name = field(key, "o")
            else:
                continue
            covers[name] = covers.get(name, 0) + count
        if not any(field(k, "f") == COVER_FILE for k in points):
            fail(f"no cover point of {COVER_FILE} in {merged}")
    report += ["", f"{'cover point':56s} hits"]
    for name in sorted(covers):
        report.append(f"{name:56s} {covers[name]}")
    unhit = sorted(n for n, count in covers.items() if count == 0)
    listed = [n for n in unhit if n in known]
    missed = [n for n in unhit if n not in known]
    for name in sorted(n for n in known & set(covers) if covers[n] > 0):
        report.append(f"known issue  {name}  now hit: take it off the known-issues list")
    for name in listed:
        report.append(f"known issue  {name}  not hit")
    for name in missed:
        report.append(f"failed  {name}  cover point not hit")

    line_share = 100.0 * line[0] / line[1] if line[1] else 0.0
    branch_share = 100.0 * branch[0] / branch[1] if branch[1] else 0.0
    below = []
    if line_share < LINE_TARGET:
        below.append(f"lines {line_share:.1f} % below {LINE_TARGET:.0f} %")
    if branch_share < BRANCH_TARGET:
        below.append(f"branches {branch_share:.1f} % below {BRANCH_TARGET:.0f} %")
    report += ["", f"lines {line_share:.1f} % (target {LINE_TARGET:.0f} %), branches {branch_share:.1f} % "
               f"(target {BRANCH_TARGET:.0f} %), cover points hit {len(covers) - len(unhit)} of {len(covers)}"
               f" ({len(listed)} listed as known issues)"]
    report.append(f"annotated sources: {args.out}/annotated, wall time {time.monotonic() - started:.0f} s")
    (out_dir / "summary.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    for reason in below:
        print(f"coverage: {reason}")
    if below or missed:
        print("coverage: FAILED")
        return 1
    print("coverage: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
