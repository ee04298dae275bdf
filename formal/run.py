#!/usr/bin/env python3
"""Run every proof in this folder and print one line per proof."""
import os
import re
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
LIMIT = 900
JOBS = int(os.environ.get("FORMAL_JOBS", "2"))


def sections(text):
    found = {}
    name = None
    for line in text.splitlines():
        header = re.match(r"^\[(\w+)\]\s*$", line)
        if header:
            name = header.group(1)
            found[name] = []
        elif name and line.strip() and not line.startswith("#"):
            found[name].append(line.strip())
    return found


def for_task(lines, task):
    picked = []
    for line in lines:
        prefix = re.match(r"^([\w ]+):\s*(.*)$", line)
        if prefix and not line.startswith(("read_", "prep")):
            if task in prefix.group(1).split():
                picked.append(prefix.group(2))
        elif not prefix or line.startswith(("read_", "prep")):
            picked.append(line)
    return picked


def proofs():
    for sby in sorted(HERE.glob("*.sby")):
        parts = sections(sby.read_text())
        for task in parts.get("tasks") or [""]:
            options = dict(o.split(None, 1) for o in for_task(parts["options"], task))
            engine = " ".join(for_task(parts["engines"], task))
            yield sby, task, options, engine


def run(out, sby, task):
    name = sby.stem + (f"_{task}" if task else "")
    command = ["sby", "-f", "-d", str(out / name), sby.name] + ([task] if task else [])
    started = time.monotonic()
    proc = subprocess.Popen(command, cwd=HERE, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True, start_new_session=True)
    missing = "NO RESULT"
    try:
        log, _ = proc.communicate(timeout=LIMIT)
    except subprocess.TimeoutExpired:
        # the engines run below sby, so stop the whole group
        os.killpg(proc.pid, signal.SIGKILL)
        proc.communicate()
        log = ""
        missing = "TIMEOUT"
    done = re.search(r"DONE \((\w+), rc=\d+\)", log)
    return name, done.group(1) if done else missing, time.monotonic() - started


def describe(options, engine):
    mode = options.get("mode")
    depth = options.get("depth", "20")
    if mode == "prove":
        return f"proved, induction depth {depth}" if engine.startswith("smtbmc") else "proved, pdr"
    if mode == "cover":
        return f"all covers reached by {depth}"
    return f"bounded, depth {depth}"


def main():
    out = Path(sys.argv[1]).resolve()
    out.mkdir(parents=True, exist_ok=True)
    listed = list(proofs())
    failed = 0
    with ThreadPoolExecutor(max_workers=JOBS) as pool:
        results = [pool.submit(run, out, sby, task) for sby, task, _, _ in listed]
        for (sby, task, options, engine), future in zip(listed, results):
            name, status, seconds = future.result()
            if status == "PASS":
                result = describe(options, engine)
            else:
                result = f"FAILED ({status})"
                failed += 1
            print(f"{name:26} {engine:18} {result:32} {seconds:6.1f} s", flush=True)
    print(f"{len(listed) - failed} of {len(listed)} proofs passed", flush=True)
    if failed:
        sys.exit(f"{failed} proofs failed or undecided")


if __name__ == "__main__":
    main()
