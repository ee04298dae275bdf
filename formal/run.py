#!/usr/bin/env python3
"""Run every proof in this folder and print one line per proof."""
import os
import re
import signal
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
LIMIT = 600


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


def main():
    out = Path(sys.argv[1]).resolve()
    out.mkdir(parents=True, exist_ok=True)
    failed = 0
    for sby in sorted(HERE.glob("*.sby")):
        parts = sections(sby.read_text())
        tasks = parts.get("tasks") or [""]
        for task in tasks:
            options = dict(o.split(None, 1) for o in for_task(parts["options"], task))
            engine = " ".join(for_task(parts["engines"], task))
            name = sby.stem + (f"_{task}" if task else "")
            command = ["sby", "-f", "-d", str(out / name), sby.name] + ([task] if task else [])
            started = time.monotonic()
            proc = subprocess.Popen(command, cwd=HERE, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                    text=True, start_new_session=True)
            try:
                log, _ = proc.communicate(timeout=LIMIT)
            except subprocess.TimeoutExpired:
                # the engines run below sby, so stop the whole group
                os.killpg(proc.pid, signal.SIGKILL)
                proc.communicate()
                log = ""
            seconds = time.monotonic() - started
            done = re.search(r"DONE \((\w+), rc=\d+\)", log)
            status = done.group(1) if done else "TIMEOUT"
            if status != "PASS":
                result = f"FAILED ({status})"
                failed += 1
            elif options.get("mode") == "prove":
                depth = options.get("depth")
                result = f"proved (induction depth {depth})" if engine.startswith("smtbmc") else "proved"
            else:
                result = f"bounded to depth {options.get('depth', 20)}"
            print(f"{name:24} {engine:14} {result:30} {seconds:6.1f} s", flush=True)
    if failed:
        sys.exit(f"{failed} proofs failed or undecided")


if __name__ == "__main__":
    main()
