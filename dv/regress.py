#!/usr/bin/env python3
"""Run the regression list and print `N passed, N failed` as the last line."""
import argparse
import fcntl
import hashlib
import json
import os
import re
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
COLUMNS = ("name", "kind", "top", "filelist", "args", "seed", "cores", "limit")
KINDS = ("sim", "verilator", "python")
TEST_LINE = re.compile(r"^\s*TEST\s+(\S+)\s+(PASS|FAIL)\b.*$", re.M)
ERROR_LINE = re.compile(r"^\s*(\[[^\]]*\]\s*)?%?(error|fatal)\b.*$", re.M | re.I)
KNOWN_ITEM = re.compile(r"^[*-]\s+``([^`]+)``", re.M)
DEFAULT_LIMIT = 600
ACTIVE = set()
BUILD = Path(os.environ.get("CPN_BUILD", "build/regress"))
BENCH_CONFIG = "dv/tb/bench.vlt"
# OPT_FAST of the Verilator benches, chosen by build plus run time on two cores. The
# top-level benches run long tests, and the unit benches take longer to compile at -O1
# than all their tests take to run at -O0.
OPT_FAST = {"tb_top": "-O1"}
OPT_FAST_OTHER = "-O0"


def stop(signum, frame):
    for proc in list(ACTIVE):
        os.killpg(proc.pid, signal.SIGKILL)
    sys.exit(f"stopped by signal {signum}")


def read_rows(path):
    rows = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#") or line.startswith("name\t"):
            continue
        fields = [f.strip() for f in line.split("\t")]
        if len(fields) != len(COLUMNS) or fields[1] not in KINDS:
            sys.exit(f"{path}:{number}: expected {len(COLUMNS)} tab-separated columns and a kind of {KINDS}")
        row = {k: ("" if v == "-" else v) for k, v in zip(COLUMNS, fields)}
        row["limit"] = float(row["limit"] or DEFAULT_LIMIT)
        row["seed"] = row["seed"] or "1"
        rows.append(row)
    names = [r["name"] for r in rows]
    duplicates = {n for n in names if names.count(n) > 1}
    if duplicates:
        sys.exit(f"{path}: test names used twice: {' '.join(sorted(duplicates))}")
    return rows


def known_issues(path):
    return set(KNOWN_ITEM.findall(path.read_text())) if path.exists() else set()


def build_key(row):
    cores = f"c{row['cores']}" if row["cores"] else "c-"
    return f"{row['kind']}-{row['top']}-{cores}"


def fill(template, row, build):
    return template.format(filelist=row["filelist"], top=row["top"], build=build, seed=row["seed"],
                           args=row["args"], params=f"-GNumCores={row['cores']}" if row["cores"] else "")


def execute(command, cwd, limit, log):
    started = time.monotonic()
    proc = subprocess.Popen(command, shell=True, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True, errors="replace", start_new_session=True)
    ACTIVE.add(proc)
    try:
        out, _ = proc.communicate(timeout=limit)
        timed_out = False
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        out, _ = proc.communicate()
        timed_out = True
    ACTIVE.discard(proc)
    log.parent.mkdir(parents=True, exist_ok=True)
    log.write_text(f"$ {command}\n{out}")
    return proc.returncode, out, timed_out, time.monotonic() - started


def build(row, root, jobs):
    """Build one bench. Returns None or the reason it failed."""
    key = build_key(row)
    out = BUILD / key
    log = root / BUILD / f"build-{key}.log"
    if row["kind"] == "sim":
        if "SIM_BUILD" not in os.environ:
            return "simulator commands not set (run through make)"
        command = fill(os.environ["SIM_BUILD"], row, out)
    else:
        command = fill(verilator_build(jobs, row["top"]), row, out)
    (root / out).mkdir(parents=True, exist_ok=True)
    if row["kind"] == "sim":
        rc, _, timed_out, _ = execute(command, root, 3600, log)
        return f"build error, log {os.path.relpath(log, ROOT)}" if timed_out or rc != 0 else None

    # A Verilator bench built from the same command and sources is taken as it
    # is, because rebuilding the 16-core bench costs minutes. The lock keeps a
    # second runner on the same folder from building it at the same time.
    with open(root / out / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        stamp = root / out / "build.stamp"
        key_text = source_digest(root, command)
        if (root / out / "sim").is_file() and stamp.is_file() and stamp.read_text() == key_text:
            log.parent.mkdir(parents=True, exist_ok=True)
            log.write_text(f"$ {command}\nup to date, built from the same sources\n")
            return None
        stamp.unlink(missing_ok=True)
        rc, _, timed_out, seconds = execute(command, root, 3600, log)
        if timed_out or rc != 0:
            return f"build error, log {os.path.relpath(log, ROOT)}"
        stamp.write_text(key_text)
        print(f"built {build_key(row)} ({seconds:.0f} s)", flush=True)
    return None


def verilator_build(jobs, top):
    """Build command of a Verilator bench, with line, branch and user coverage so that
    the regression, the payload-share runs and the coverage report share one build."""
    # random initial state at run time needs the x options at build time
    return ("verilator --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique"
            " --coverage-line --coverage-user"
            f" -MAKEFLAGS 'OPT_FAST={OPT_FAST.get(top, OPT_FAST_OTHER)} OPT_SLOW=-O0'"
            f" -j {jobs} {BENCH_CONFIG} -f {{filelist}} --top-module {{top}} {{params}} -Mdir {{build}} -o sim")


def bench_stamp(row, root=ROOT):
    """Stamp of the built Verilator bench of a row, empty if there is none."""
    stamp = root / BUILD / build_key(row) / "build.stamp"
    return stamp.read_text() if stamp.is_file() else ""


def run_identity(row, root=ROOT):
    """What decides the outcome of a Verilator run: the bench, the seed, the arguments
    and the contents of every file the arguments name."""
    digest = hashlib.sha256(
        "\n".join([bench_stamp(row, root), row["top"], row["cores"], row["seed"], row["args"]]).encode())
    for value in re.findall(r"\+\w+=(\S+)", row["args"]):
        if (root / value).is_file():
            digest.update(value.encode())
            digest.update((root / value).read_bytes())
    return digest.hexdigest()


def coverage_file(row):
    return BUILD / "dat" / f"{row['name']}.dat"


def record_file(row):
    return BUILD / "dat" / f"{row['name']}.json"


def done_runs(root=ROOT):
    """Verilator runs of this build folder that passed and left a coverage file, by identity."""
    done = {}
    for path in sorted((root / BUILD / "dat").glob("*.json")):
        try:
            record = json.loads(path.read_text())
        except (OSError, ValueError):
            continue
        data = root / record.get("data", "")
        if record.get("status") == "pass" and data.is_file() and data.stat().st_size > 0:
            done[record["identity"]] = record
    return done


def source_digest(root, command):
    """The build command and a digest of every source a bench can read."""
    # the number of build jobs does not change what is built
    digest = hashlib.sha256(re.sub(r" -j \d+", "", command).encode())
    for folder in ("rtl", "dv", "formal"):
        for path in sorted((root / folder).rglob("*")):
            if path.is_file() and path.suffix in (".sv", ".svh", ".v", ".f", ".vlt", ".c", ".cpp", ".h"):
                digest.update(str(path.relative_to(root)).encode())
                digest.update(path.read_bytes())
    return digest.hexdigest()


def judge(row, rc, out, timed_out):
    """Returns (status, reason). Status is pass, fail, assertion, crash, no-result or timeout."""
    if timed_out:
        return "timeout", f"no result within {row['limit']:.0f} s"
    results = [m.group(0).strip() for m in TEST_LINE.finditer(out)]
    failed = [r for r in results if r.split()[2] == "FAIL"]
    if failed:
        return "fail", failed[0]
    errors = [m.group(0).strip() for m in ERROR_LINE.finditer(out)]
    if errors:
        return "assertion", errors[0]
    if rc != 0:
        return "crash", f"exit code {rc}"
    if row["kind"] == "python":
        return "pass", ""
    wanted = re.search(r"\+test=(\S+)", row["args"])
    names = [r.split()[1] for r in results]
    if not names or (wanted and wanted.group(1) not in names):
        return "no-result", "no TEST PASS line"
    return "pass", ""


def command_for(row, root):
    out = BUILD / build_key(row)
    if row["kind"] == "sim":
        return fill(os.environ["SIM_RUN"], row, out)
    if row["kind"] == "verilator":
        return (f"{out}/sim +verilator+seed+{row['seed']} +verilator+rand+reset+2"
                f" +verilator+coverage+file+{coverage_file(row)} {row['args']}")
    return f"{sys.executable} {row['filelist']} {row['args']}"


def run_rows(rows, root=ROOT, jobs=None, report=print):
    """Build each bench once, run the rows and return {name: (status, reason, seconds)}."""
    jobs = jobs or len(os.sched_getaffinity(0))
    results = {}
    groups = {}
    for row in rows:
        needed = Path(row["filelist"])
        if not (root / needed).is_file():
            results[row["name"]] = ("missing", f"missing {'script' if row['kind'] == 'python' else 'file list'} {needed}", 0.0)
            report(f"FAIL  {row['name']}  {results[row['name']][1]}")
        elif row["kind"] != "python":
            groups.setdefault(build_key(row), row)

    # the largest bench starts first
    order = sorted(groups, key=lambda k: -int(groups[k]["cores"] or 0))
    with ThreadPoolExecutor(jobs) as pool:
        built = dict(zip(order, pool.map(lambda k: build(groups[k], root, jobs), order)))

    def run_one(row):
        reason = built.get(build_key(row))
        if reason:
            return "build", reason, 0.0
        if row["kind"] == "verilator":
            (root / coverage_file(row)).parent.mkdir(parents=True, exist_ok=True)
            for stale in (record_file(row), coverage_file(row)):
                (root / stale).unlink(missing_ok=True)
        rc, out, timed_out, seconds = execute(command_for(row, root), root, row["limit"],
                                              root / BUILD / f"{row['name']}.log")
        status, reason = judge(row, rc, out, timed_out)
        # the coverage report takes a passed run from here instead of running it again
        if row["kind"] == "verilator":
            record = {"name": row["name"], "identity": run_identity(row, root), "status": status,
                      "seconds": round(seconds, 1), "data": str(coverage_file(row)),
                      "log": str(BUILD / f"{row['name']}.log")}
            (root / record_file(row)).write_text(json.dumps(record) + "\n")
        return status, reason, seconds

    # the first run of a simulator bench fills its compile cache, so it runs alone
    pending = [r for r in rows if r["name"] not in results]
    primed = {k for k in groups if not k.startswith("sim-")}
    running = {}
    with ThreadPoolExecutor(jobs) as pool:
        while pending or running:
            for row in list(pending):
                key = build_key(row)
                if len(running) < jobs and (row["kind"] == "python" or key in primed
                                            or key not in {build_key(r) for r in running.values()}):
                    running[pool.submit(run_one, row)] = row
                    pending.remove(row)
            done = next((f for f in running if f.done()), None)
            if done is None:
                time.sleep(0.05)
                continue
            row = running.pop(done)
            primed.add(build_key(row))
            results[row["name"]] = done.result()
            status, reason, seconds = results[row["name"]]
            report(f"{'PASS' if status == 'pass' else 'FAIL'}  {row['name']}  ({seconds:.1f} s)  {reason}".rstrip())
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("tests", nargs="?", default=str(ROOT / "dv/tests/regress.tsv"))
    parser.add_argument("--known", default=str(ROOT / "doc/known_issues.rst"))
    parser.add_argument("--jobs", type=int, default=None)
    parser.add_argument("--only", default=None, help="run the rows whose name matches this regular expression")
    args = parser.parse_args()
    signal.signal(signal.SIGTERM, stop)
    signal.signal(signal.SIGINT, stop)

    rows = read_rows(args.tests)
    if args.only:
        rows = [r for r in rows if re.search(args.only, r["name"])]
    if not rows:
        print(f"{args.tests} holds no test")
        print("0 passed, 1 failed")
        return 1
    known = known_issues(Path(args.known))
    results = run_rows(rows, ROOT, args.jobs)

    passed = [n for n, r in results.items() if r[0] == "pass"]
    failed = [n for n, r in results.items() if r[0] != "pass" and n not in known]
    listed = [n for n, r in results.items() if r[0] != "pass" and n in known]
    print()
    for name in listed:
        print(f"known issue  {name}  {results[name][1]}")
    for name in sorted(set(passed) & known):
        print(f"known issue  {name}  now passes: take it off the known-issues list")
    for name in failed:
        print(f"failed  {name}  {results[name][1]}")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
