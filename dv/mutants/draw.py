#!/usr/bin/env python3
"""Draw one-line RTL faults for a unit and append them to the mutant table.

Usage: draw.py --unit NAME --test TEST --count N [--only-class CLASS] FILE...
The lines are drawn once by shuf with a random source made from the unit name,
half from control logic and half from the datapath, or all from one class with
--only-class. Existing rows are kept, and their lines are not drawn again.
"""
import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from run import COLUMNS, moved_line  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
HEADER = ("# Deliberate test bugs. Each row is a one-line fault that dv/mutants/run.py applies to a copy"
          " of the RTL in the build folder, never to rtl/.\n"
          "id\tunit\tfile\tline\told\tnew\tclass\ttest\n")

OPERATORS = [
    (re.compile(r"(?<![=!<>])==(?!=)"), "!="),
    (re.compile(r"!=(?!=)"), "=="),
    (re.compile(r"&&"), "||"),
    (re.compile(r"\|\|"), "&&"),
    (re.compile(r"(?<![&~])&(?![&=])"), "|"),
    (re.compile(r"(?<![|~])\|(?![|=-])"), "&"),
    (re.compile(r"~(?![&|^])"), ""),
    (re.compile(r"(?<![+])\+(?![+:=])"), "-"),
    (re.compile(r"(?<![<])<(?![<=])"), "<="),
    (re.compile(r"(?<![-=>])>(?![>=])"), ">="),
    (re.compile(r"1'b1"), "1'b0"),
    (re.compile(r"1'b0"), "1'b1"),
]
IF_START = re.compile(r"\bif\s*\(")
RESET_IF = re.compile(r"\bif\s*\(\s*!\s*rst\w*\s*\)")
SKIP = re.compile(r"^\s*(`|localparam\b|parameter\b|typedef\b|import\b|module\b|input\b|output\b|inout\b"
                  r"|logic\b|wire\b|int\b|genvar\b|for\s*\(|always\w*\s*@)")
CHECK = re.compile(r"\b(assert|assume|cover|property|sequence)\b|\$(error|fatal|display|warning)")
CONTROL_NAME = (r"state|valid|ready|ack|req|en|enable|count|cnt|index|level|full|empty|ptr|busy|idle|done"
                r"|start|stall|grant|last|first|pending|timeout|settle|push|pop|take|fire|accept|reject|hold"
                r"|lock|owner|permit|refuse|refused|allow|apply|launch|active|advance|marker|fail|error|err"
                r"|bad|sof|eof|eop|restart|phase|mode|epoch|synced")
# conditions, logical operators and control names
CONTROL = re.compile(rf"\b(if|case|casez|unique|priority)\b|&&|\|\|"
                     rf"|\b(?:\w+_)?({CONTROL_NAME})(?:_\w+)?\b", re.I)


def invert_condition(code):
    """Wraps the condition of an if in !( ), if it closes on this line."""
    match = IF_START.search(code)
    if not match:
        return None
    depth = 0
    for index in range(match.end() - 1, len(code)):
        depth += {"(": 1, ")": -1}.get(code[index], 0)
        if depth == 0:
            return code[:match.end()] + "!(" + code[match.end():index] + ")" + code[index:]
    return None


def faults(code):
    """Every fault of the operator list that applies to a line of code."""
    found = []
    for pattern, replacement in OPERATORS:
        match = pattern.search(code)
        if match:
            found.append(code[:match.start()] + replacement + code[match.end():])
    inverted = None if RESET_IF.search(code) else invert_condition(code)
    if inverted:
        found.append(inverted)
    return found


def candidates(path):
    """Yields (line number, old text, new text, class) for each candidate line of a file."""
    skip_depth = 0
    skip_block = None
    conditional = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        code = text.split("//")[0].rstrip()
        directive = re.match(r"\s*`(ifdef|ifndef|else|elsif|endif)\b\s*(\w*)", code)
        if directive:
            kind, name = directive.groups()
            if kind in ("ifdef", "ifndef"):
                conditional.append(kind == "ifndef" and name == "SYNTHESIS")
            elif kind == "endif" and conditional:
                conditional.pop()
            continue
        if skip_block is not None:
            if re.match(rf"{skip_block}end\b", text):
                skip_block = None
            continue
        if re.match(r"\s*initial\b", code):
            skip_block = re.match(r"\s*", text).group(0)
            continue
        if skip_depth > 0 or CHECK.search(code) or code.lstrip().startswith("`"):
            skip_depth = max(0, skip_depth + code.count("(") - code.count(")"))
            continue
        if any(conditional) or not code.strip() or SKIP.match(code):
            continue
        options = faults(code.strip())
        if options:
            new = options[number % len(options)]
            group = "control" if CONTROL.search(code) else "datapath"
            yield number, code.strip(), new, group


def current_line(row):
    """The line an existing row stands on now, which later edits may have moved."""
    path = ROOT / row["file"]
    if not path.is_file():
        return None
    lines = path.read_text().split("\n")
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1].split("//")[0].strip() == row["old"]:
        return number
    return moved_line(row, lines)


def random_source(seed, size=1 << 16):
    stream = b"".join(hashlib.sha256(f"{seed}:{i}".encode()).digest() for i in range(size // 32))
    handle = tempfile.NamedTemporaryFile(prefix="mutant-seed-", delete=False)
    handle.write(stream)
    handle.close()
    return handle.name


def shuffle(keys, count, source):
    if count <= 0 or not keys:
        return []
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"], input="\n".join(keys) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.split()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--test", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--only-class", choices=("control", "datapath"),
                        help="draw every line from this class instead of half from each")
    parser.add_argument("--table", default=str(TABLE))
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    table = Path(args.table)
    if not table.exists():
        table.parent.mkdir(parents=True, exist_ok=True)
        table.write_text(HEADER)
    existing = [line.split("\t") for line in table.read_text().splitlines()
                if line and not line.startswith("#") and not line.startswith("id\t")]
    # a row's line as drawn and as it stands now, after later edits
    taken = {(row[2], row[3]) for row in existing}
    for row in existing:
        number = current_line(dict(zip(COLUMNS, row)))
        if number is not None:
            taken.add((row[2], str(number)))
    next_id = 1 + max([int(row[0][1:]) for row in existing] or [0])

    pool = {}
    for name in args.files:
        path = Path(name).resolve()
        relative = path.relative_to(ROOT).as_posix() if path.is_relative_to(ROOT) else name
        for number, old, new, group in candidates(path):
            if (relative, str(number)) not in taken:
                pool[f"{relative}:{number}"] = (relative, number, old, new, group)
    control = [k for k, v in pool.items() if v[4] == "control"]
    datapath = [k for k, v in pool.items() if v[4] == "datapath"]
    print(f"{len(control)} control and {len(datapath)} datapath candidate lines")

    if args.only_class == "control":
        want_control, want_datapath = min(len(control), args.count), 0
    elif args.only_class == "datapath":
        want_control, want_datapath = 0, min(len(datapath), args.count)
    else:
        want_control = min(len(control), args.count - args.count // 2)
        want_datapath = min(len(datapath), args.count - want_control)
        want_control = min(len(control), args.count - want_datapath)
    if want_control + want_datapath < args.count:
        print(f"only {want_control + want_datapath} lines can be drawn")
    source = random_source(f"coreopsis-mutants:{args.unit}")
    try:
        drawn = shuffle(control, want_control, source) + shuffle(datapath, want_datapath, source)
    finally:
        Path(source).unlink()

    with table.open("a") as out:
        for key in drawn:
            relative, number, old, new, group = pool[key]
            row = (f"M{next_id:03d}", args.unit, relative, str(number), old, new, group, args.test)
            out.write("\t".join(row) + "\n")
            print("\t".join(row))
            next_id += 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
