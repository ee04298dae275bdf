#!/usr/bin/env python3
"""Compare the software register header with the register constants of the RTL.

The header is compiled and its values are printed by a small C program. The
RTL side is read from the two packages: offsets and field positions of the
register package, and the enums and packed structs of the shared package.
"""
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HEADER = Path(sys.argv[1]).resolve() if len(sys.argv) > 1 else ROOT / "sw" / "cpn_regs.h"
PACKAGES = [ROOT / "rtl" / "pkg" / "cpn_pkg.sv", ROOT / "rtl" / "regs" / "cpn_reg_pkg.sv"]
MAX_CORES_CHECKED = 24


class Package:
    def __init__(self):
        self.params = {}
        self.enums = {}
        self.enum_widths = {}
        self.structs = {}
        self.widths = {}

    def read(self, path):
        text = re.sub(r"//[^\n]*", "", path.read_text())
        params = re.findall(
            r"localparam\s+(?:int\s+unsigned|logic(?:\s*\[[^\]]*\])?)\s+(\w+)\s*=\s*([^;]+);", text)
        # widths first, then the types that use them, then what depends on the types
        deferred = []
        for name, expr in params:
            if "$bits" in expr:
                deferred.append((name, expr))
            elif "(" not in expr or "$clog2(" in expr:
                self.params[name] = self.value(expr)
        for body, name in re.findall(r"typedef\s+enum\s+logic\s*\[[^\]]*\]\s*\{([^}]*)\}\s*(\w+)\s*;",
                                     text):
            width = int(re.search(rf"typedef\s+enum\s+logic\s*\[(\d+):0\]\s*\{{[^}}]*\}}\s*{name}\b",
                                  text).group(1)) + 1
            members = {}
            for member, value in re.findall(r"(\w+)\s*=\s*([^,]+)", body):
                members[member] = self.value(value)
            self.enums[name] = members
            self.enum_widths[name] = width
        for body, name in re.findall(r"typedef\s+struct\s+packed\s*\{([^}]*)\}\s*(\w+)\s*;", text):
            fields = []
            for decl in body.split(";"):
                decl = decl.strip()
                if decl:
                    fields.append(self.field(decl))
            self.structs[name] = fields
        for name, expr in deferred:
            self.params[name] = self.value(expr)
        for high, low, name in re.findall(r"localparam\s+logic\s*\[([^:\]]+):([^\]]+)\]\s+(\w+)\s*=", text):
            self.widths[name] = self.value(high) - self.value(low) + 1

    def field(self, decl):
        match = re.fullmatch(r"(\w+)\s*(?:\[([^:\]]+):([^\]]+)\])?\s+(\w+)", decl)
        if not match:
            raise ValueError(f"unparsed struct field: {decl}")
        kind, high, low, name = match.groups()
        if kind == "logic":
            width = 1 if high is None else self.value(high) - self.value(low) + 1
        else:
            width = self.bits(kind)
        return name, width

    def bits(self, type_name):
        if type_name in self.enum_widths:
            return self.enum_widths[type_name]
        if type_name in self.structs:
            return sum(width for _, width in self.structs[type_name])
        raise ValueError(f"unknown type {type_name}")

    def value(self, expr):
        expr = expr.strip()
        expr = re.sub(r"\$bits\((\w+)\)", lambda m: str(self.bits(m.group(1))), expr)
        expr = re.sub(r"\d*'h([0-9A-Fa-f_]+)", lambda m: str(int(m.group(1).replace("_", ""), 16)), expr)
        expr = re.sub(r"\d*'d([0-9_]+)", lambda m: m.group(1).replace("_", ""), expr)
        expr = re.sub(r"\d*'b([01_]+)", lambda m: str(int(m.group(1).replace("_", ""), 2)), expr)
        expr = expr.replace("$clog2", "clog2").replace("/", "//")
        names = dict(self.params)
        names["clog2"] = lambda v: (v - 1).bit_length()
        return int(eval(expr, {"__builtins__": {}}, names))

    def bit_of(self, struct, field):
        position = self.bits(struct)
        for name, width in self.structs[struct]:
            position -= width
            if name == field:
                return position, width
        raise KeyError(f"{struct}.{field}")


def mask(lsb, width):
    return ((1 << width) - 1) << lsb


def expected_values(p):
    """Each header name with the value that the RTL constants give it."""
    q = p.params
    core = lambda off: (lambda c: q["CoreWindowBase"] + (c << q["CoreWindowShift"]) + off)
    err_bit = lambda f: 1 << p.bit_of("stream_evt_t", f)[0]
    status_err = lambda f: 1 << (q["StatusErrLsb"] + p.bit_of("core_err_t", f)[0])
    owner_w = p.bits("owner_e")
    width_w = p.bits("width_e")
    ring_hi = q["RingW"] - q["WordW"]
    values = {
        "CPN_ID": q["OffsetId"],
        "CPN_CTRL": q["OffsetCtrl"],
        "CPN_WIDTH": q["OffsetWidth"],
        "CPN_ERR": q["OffsetErr"],
        "CPN_IRQ_EN": q["OffsetIrqEn"],
        "CPN_STALE_CNT": q["OffsetStaleCnt"],
        "CPN_CRC_CNT": q["OffsetCrcCnt"],
        "CPN_EPOCH": q["OffsetEpoch"],
        "CPN_TIMEOUT_SCALE": q["OffsetTimeoutScale"],
        "CPN_DRAIN_TIMEOUT": q["OffsetDrainTimeout"],
        "CPN_ISO_TIMEOUT": q["OffsetIsoTimeout"],
        "CPN_RESET_TIMEOUT": q["OffsetResetTimeout"],
        "CPN_OCC_TIMEOUT": q["OffsetOccTimeout"],
        "CPN_STAGE_EPOCH": q["OffsetStageEpoch"],
        "CPN_STAGE_FRAME": q["OffsetStageFrame"],
        "CPN_LAUNCH": q["OffsetLaunch"],
        "CPN_LAUNCH_STATUS": q["OffsetLaunchStatus"],
        "CPN_STAGE_RECORD": lambda n: q["OffsetStageRecord"] + q["StageRecordStride"] * n,
        "CPN_ERR_LAUNCH_REFUSED": 1 << q["ErrLaunchRefusedBit"],
        "CPN_STAGE_EPOCH_MASK": mask(0, q["StageEpochW"]),
        "CPN_LAUNCH_START": 1 << q["LaunchBit"],
        "CPN_LAUNCH_APPEND_DATA": 1 << q["LaunchAppendBit"],
        "CPN_LAUNCH_STATUS_OUTSTANDING": 1 << q["LaunchOutstandingBit"],
        "CPN_LAUNCH_STATUS_ACCEPTED": 1 << q["LaunchAcceptedBit"],
        "CPN_LAUNCH_STATUS_REFUSED": 1 << q["LaunchRefusedBit"],
        "CPN_LAUNCH_STATUS_REJECTED": 1 << q["LaunchRejectedBit"],
        "CPN_CORE_BASE": q["CoreWindowBase"],
        "CPN_CORE_STRIDE": 1 << q["CoreWindowShift"],
        "CPN_CORE_REG": lambda c, off: core(off)(c),
        "CPN_CORE_STATUS": core(q["OffsetCoreStatus"]),
        "CPN_CORE_SETTLE": core(q["OffsetCoreSettle"]),
        "CPN_LBIST_CTRL": core(q["OffsetLbistCtrl"]),
        "CPN_LBIST_PATTERNS": core(q["OffsetLbistPatterns"]),
        "CPN_LBIST_SEED_LO": core(q["OffsetLbistSeedLo"]),
        "CPN_LBIST_SEED_HI": core(q["OffsetLbistSeedHi"]),
        "CPN_LBIST_EXPECTED_LO": core(q["OffsetLbistExpectedLo"]),
        "CPN_LBIST_EXPECTED_HI": core(q["OffsetLbistExpectedHi"]),
        "CPN_LBIST_SIGNATURE_LO": core(q["OffsetLbistSignatureLo"]),
        "CPN_LBIST_SIGNATURE_HI": core(q["OffsetLbistSignatureHi"]),
        "CPN_DIAG_CTRL": core(q["OffsetDiagCtrl"]),
        "CPN_DIAG_COUNT": core(q["OffsetDiagCount"]),
        "CPN_DIAG_ENTRY_A": lambda c, n: core(q["OffsetDiagEntry"] + q["DiagEntryStride"] * n)(c),
        "CPN_DIAG_ENTRY_B": lambda c, n: core(q["OffsetDiagEntry"] + q["DiagEntryStride"] * n
                                              + q["DiagEntryStride"] // 2)(c),
        "CPN_LBIST_MASK": lambda c, k: core(q["OffsetLbistMask"] + q["LbistMaskStride"] * k)(c),
        "CPN_DIAG_ENTRIES": q["DiagEntries"],
        "CPN_LBIST_MASK_WORDS": q["LbistMaskWords"],
        "CPN_ID_CODE_SHIFT": q["IdCoresW"] + p.widths["IdVersion"],
        "CPN_ID_CODE_MASK": mask(q["IdCoresW"] + p.widths["IdVersion"], p.widths["IdCode"]),
        "CPN_ID_CODE": q["IdCode"],
        "CPN_ID_VERSION_SHIFT": q["IdCoresW"],
        "CPN_ID_VERSION_MASK": mask(q["IdCoresW"], p.widths["IdVersion"]),
        "CPN_ID_VERSION": q["IdVersion"],
        "CPN_ID_CORES_SHIFT": 0,
        "CPN_ID_CORES_MASK": mask(0, q["IdCoresW"]),
        "CPN_CTRL_COUNTER_CLEAR": 1 << q["CtrlCounterClearBit"],
        "CPN_WIDTH_LANES_SHIFT": 0,
        "CPN_WIDTH_LANES_MASK": mask(0, width_w),
        "CPN_WIDTH_8": p.enums["width_e"]["Width8"],
        "CPN_WIDTH_16": p.enums["width_e"]["Width16"],
        "CPN_WIDTH_32": p.enums["width_e"]["Width32"],
        "CPN_ERR_HEADER": err_bit("header"),
        "CPN_ERR_CRC": err_bit("crc"),
        "CPN_ERR_CFG_REJECT": err_bit("cfg_reject"),
        "CPN_ERR_CFG_EPOCH": err_bit("cfg_epoch"),
        "CPN_ERR_STALE": err_bit("stale"),
        "CPN_ERR_LAYOUT_MISMATCH": err_bit("layout_mismatch"),
        "CPN_ERR_DISAGREE": err_bit("disagree"),
        "CPN_ERR_CORE": 1 << q["ErrSummaryBit"],
        "CPN_ERR_LBIST_DONE": 1 << q["ErrLbistDoneBit"],
        "CPN_ERR_LBIST_REFUSED": 1 << q["ErrLbistRefusedBit"],
        "CPN_ERR_LAYOUT_LOST": 1 << q["ErrLayoutLostBit"],
        "CPN_ERR_STRAY_ACK": 1 << q["ErrStrayAckBit"],
        "CPN_ERR_CAPTURE_REFUSED": 1 << q["ErrCaptureRefusedBit"],
        "CPN_ERR_W1C_MASK": (mask(0, q["ErrEventW"]) | 1 << q["ErrLaunchRefusedBit"]
                             | 1 << q["ErrLayoutLostBit"]),
        "CPN_IRQ_EN_MASK": mask(0, q["ErrW"]),
        "CPN_COUNT_MASK": mask(0, q["CounterW"]),
        "CPN_TIMEOUT_SCALE_SHIFT_MASK": mask(0, q["TimeoutScaleW"]),
        "CPN_TIMEOUT_SCALE_MAX": q["MaxTimeoutScale"],
        "CPN_TIMEOUT_COUNT_MASK": mask(0, q["TimeoutCountW"]),
        "CPN_TIMEOUT_COUNT_MIN": q["MinTimeout"],
        "CPN_TIMEOUT_SCALE_RESET": q["DefaultTimeoutScale"],
        "CPN_DRAIN_TIMEOUT_RESET": q["DefaultDrainTimeout"],
        "CPN_ISO_TIMEOUT_RESET": q["DefaultIsoTimeout"],
        "CPN_RESET_TIMEOUT_RESET": q["DefaultResetTimeout"],
        "CPN_OCC_TIMEOUT_RESET": q["DefaultOccTimeout"],
        "CPN_EPOCH_ACTIVE_SHIFT": q["EpochActiveLsb"],
        "CPN_EPOCH_ACTIVE_MASK": mask(q["EpochActiveLsb"], q["EpochW"]),
        "CPN_EPOCH_ACTIVE_VALID": 1 << q["EpochActiveValidBit"],
        "CPN_EPOCH_ACTIVE_RETIRED": 1 << q["EpochActiveRetiredBit"],
        "CPN_EPOCH_PENDING_SHIFT": q["EpochPendingLsb"],
        "CPN_EPOCH_PENDING_MASK": mask(q["EpochPendingLsb"], q["EpochW"]),
        "CPN_EPOCH_PENDING_VALID": 1 << q["EpochPendingValidBit"],
        "CPN_CORE_STATUS_FAIL": 1 << q["StatusFailBit"],
        "CPN_CORE_STATUS_REFUSED": status_err("refused"),
        "CPN_CORE_STATUS_OCC_TIMEOUT": status_err("occ_timeout"),
        "CPN_CORE_STATUS_RESTORE_TIMEOUT": status_err("restore_timeout"),
        "CPN_CORE_STATUS_ERR_MASK": mask(q["StatusErrLsb"], q["CoreErrW"]),
        "CPN_CORE_STATUS_LBIST_REFUSED": 1 << q["StatusLbistRefusedBit"],
        "CPN_CORE_STATUS_LBIST_DONE": 1 << q["StatusLbistDoneBit"],
        "CPN_CORE_STATUS_LBIST_PASS": 1 << q["StatusLbistPassBit"],
        "CPN_CORE_STATUS_LBIST_BUSY": 1 << q["StatusLbistBusyBit"],
        "CPN_CORE_STATUS_GRANTED": 1 << q["StatusGrantBit"],
        "CPN_CORE_STATUS_OWNER_SHIFT": q["StatusOwnerLsb"],
        "CPN_CORE_STATUS_OWNER_MASK": mask(q["StatusOwnerLsb"], owner_w),
        "CPN_CORE_STATUS_WRITE_REFUSED": 1 << q["StatusWriteRefusedBit"],
        "CPN_CORE_STATUS_STRAY_ACK": 1 << q["StatusStrayAckBit"],
        "CPN_CORE_STATUS_CAPTURE_REFUSED": 1 << q["StatusCaptureRefusedBit"],
        "CPN_CORE_STATUS_TILE_PHASE_SHIFT": q["StatusPhaseLsb"],
        "CPN_CORE_STATUS_TILE_PHASE_MASK": mask(q["StatusPhaseLsb"], p.bits("tile_phase_e")),
        "CPN_CORE_STATUS_W1C_MASK": (mask(q["StatusErrLsb"], q["CoreErrW"])
                                     | 1 << q["StatusLbistRefusedBit"]
                                     | 1 << q["StatusLbistDoneBit"]
                                     | 1 << q["StatusWriteRefusedBit"]
                                     | 1 << q["StatusStrayAckBit"]
                                     | 1 << q["StatusCaptureRefusedBit"]),
        "CPN_OWNER_IDLE": p.enums["owner_e"]["OwnerIdle"],
        "CPN_OWNER_STREAM": p.enums["owner_e"]["OwnerStream"],
        "CPN_OWNER_LBIST": p.enums["owner_e"]["OwnerLbist"],
        "CPN_TILE_PHASE_IDLE": p.enums["tile_phase_e"]["TilePhaseIdle"],
        "CPN_TILE_PHASE_TEST": p.enums["tile_phase_e"]["TilePhaseTest"],
        "CPN_TILE_PHASE_RESTORE": p.enums["tile_phase_e"]["TilePhaseRestore"],
        "CPN_CORE_SETTLE_MASK": mask(0, q["SettleW"]),
        "CPN_CORE_SETTLE_RESET": q["DefaultSettle"],
        "CPN_LBIST_CTRL_START": 1 << q["LbistStartBit"],
        "CPN_DIAG_CTRL_CLEAR": 1 << q["DiagClearBit"],
        "CPN_LBIST_PATTERNS_MASK": mask(0, q["LbistCountW"]),
        "CPN_LBIST_SEED_HI_MASK": mask(0, ring_hi),
        "CPN_LBIST_MASK_RESET": mask(0, q["WordW"]),
        "CPN_DIAG_COUNT_FAILS_MASK": mask(0, q["DiagCountW"]),
        "CPN_DIAG_COUNT_ENTRIES_SHIFT": q["DiagCountEntriesLsb"],
        "CPN_DIAG_COUNT_ENTRIES_MASK": mask(q["DiagCountEntriesLsb"], q["DiagEntriesW"]),
        "CPN_DIAG_ENTRY_A_PATTERN_MASK": mask(0, q["PatternCountW"]),
        "CPN_DIAG_ENTRY_A_SHIFT_SHIFT": q["DiagEntryShiftLsb"],
        "CPN_DIAG_ENTRY_A_SHIFT_MASK": mask(q["DiagEntryShiftLsb"], q["ShiftIndexW"]),
        "CPN_DIAG_ENTRY_B_COMPACTED_MASK": mask(0, q["CompactW"]),
        "CPN_DIAG_ENTRY_B_MISMATCH_SHIFT": q["DiagEntryMismatchLsb"],
        "CPN_DIAG_ENTRY_B_MISMATCH_MASK": mask(q["DiagEntryMismatchLsb"], q["CompactW"]),
    }
    # the diagnosis entry fields as the RTL packs them
    assert p.bits("diag_entry_t") == q["PatternCountW"] + q["ShiftIndexW"] + 2 * q["CompactW"]
    return values, q


def argument_sets(name, arity, q):
    cores = range(MAX_CORES_CHECKED)
    if arity == 1:
        return [(c,) for c in cores]
    if name == "CPN_CORE_REG":
        return [(c, off) for c in cores for off in range(0, 1 << q["CoreWindowShift"], 4)]
    if name in ("CPN_DIAG_ENTRY_A", "CPN_DIAG_ENTRY_B"):
        return [(c, n) for c in cores for n in range(q["DiagEntries"])]
    if name == "CPN_LBIST_MASK":
        return [(c, k) for c in cores for k in range(q["LbistMaskWords"])]
    raise KeyError(name)


def header_macros():
    macros = []
    for line in HEADER.read_text().splitlines():
        match = re.match(r"#define\s+(\w+)(\(([^)]*)\))?", line)
        if match and match.group(1) != "CPN_REGS_H":
            arity = len(match.group(3).split(",")) if match.group(2) else 0
            macros.append((match.group(1), arity, arity > 0))
    return macros


def header_values(calls, header=HEADER):
    """Compile the header and return the value of every requested expression."""
    lines = ["#include <stdio.h>", f'#include "{header}"', "int main(void) {"]
    for key, expr in calls:
        lines.append(f'  printf("%s %llu\\n", "{key}", (unsigned long long)({expr}));')
    lines += ["  return 0;", "}"]
    with tempfile.TemporaryDirectory() as work:
        source = Path(work) / "values.c"
        binary = Path(work) / "values"
        source.write_text("\n".join(lines) + "\n")
        subprocess.run(["cc", "-std=c99", "-Wall", "-Werror", "-O0", "-o", str(binary), str(source)],
                       check=True)
        out = subprocess.run([str(binary)], check=True, capture_output=True, text=True).stdout
    values = {}
    for line in out.splitlines():
        key, value = line.split()
        values[key] = int(value)
    if len(values) != len(calls):
        raise RuntimeError(f"{len(calls)} values asked for, {len(values)} printed")
    return values


def compare(expected, macros, arguments, header, source):
    """Compares every macro of the header with its expected value and returns
    the failures and the number of values compared. Each macro is (name, arity,
    function-like), and arguments(name, arity) gives the argument sets of a
    function-like one."""
    failures = []
    names = {name for name, _, _ in macros}
    for name in sorted(set(expected) - names):
        failures.append(f"{name}: derived from the {source} but missing from the header")

    calls = []
    wanted = {}
    for name, arity, function_like in macros:
        if name not in expected:
            failures.append(f"{name}: in the header but not compared with the {source}")
            continue
        if not function_like:
            calls.append((name, name))
            wanted[name] = expected[name]
            continue
        for args in arguments(name, arity):
            key = f"{name}({','.join(str(a) for a in args)})"
            calls.append((key, f"{name}({', '.join(str(a) + 'u' for a in args)})"))
            wanted[key] = expected[name](*args)

    got = header_values(calls, header)
    for key, value in wanted.items():
        if got[key] != value:
            failures.append(f"{key}: header 0x{got[key]:X}, {source} 0x{value:X}")
    return failures, len(wanted)


def main():
    package = Package()
    for path in PACKAGES:
        package.read(path)
    expected, q = expected_values(package)
    failures, compared = compare(expected, header_macros(), lambda name, arity: argument_sets(name, arity, q),
                                 HEADER, "RTL")
    for line in failures:
        print(line)
    print(f"{compared} values compared, {len(failures)} mismatches")
    print(f"TEST regs_header {'FAIL' if failures else 'PASS'}")
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Exception as error:
        print(f"error: {error}")
        print("TEST regs_header FAIL")
        sys.exit(1)
