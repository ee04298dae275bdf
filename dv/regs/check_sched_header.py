#!/usr/bin/env python3
"""Compare the scheduler's register header with the constants of its package.

The header is compiled and its values are printed by a small C program. The
package is read with the parser of the network's header check.
"""
import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from check_header import Package, compare, mask  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
HEADER = ROOT / "sw" / "cpn_sched_regs.h"
PACKAGES = [ROOT / "rtl" / "pkg" / "cpn_pkg.sv", ROOT / "rtl" / "sched" / "cpn_sched_pkg.sv"]


class SchedPackage(Package):
    def value(self, expr):
        # an all-ones fill has no width of its own and is not compared
        if expr.strip() == "'1":
            return -1
        return super().value(expr)


def sized_values(path, package):
    """Values written as Width'(value), which the shared parser leaves out."""
    text = re.sub(r"//[^\n]*", "", path.read_text())
    for name, expr in re.findall(r"localparam\s+logic\s*\[[^\]]*\]\s+(\w+)\s*=\s*\w+'\(([^;]+)\);",
                                 text):
        package.params[name] = package.value(expr)


def expected_values(p):
    q = p.params
    tile = lambda off: (lambda t: q["RegTileBase"] + q["TileWindowBytes"] * t + off)
    log_bit = lambda f: p.bit_of("log_word_t", f)
    result = p.enums["result_e"]
    error = p.enums["error_e"]
    phase = p.enums["run_phase_e"]
    opcode = p.enums["opcode_e"]
    tile_lsb, tile_w = log_bit("tile")
    result_lsb, result_w = log_bit("result")
    error_lsb, error_w = log_bit("error")
    index_lsb, index_w = log_bit("index")
    return {
        "CPN_SCHED_ID": q["RegId"],
        "CPN_SCHED_CTRL": q["RegCtrl"],
        "CPN_SCHED_STATUS": q["RegStatus"],
        "CPN_SCHED_IRQ_STATUS": q["RegIrqStatus"],
        "CPN_SCHED_IRQ_EN": q["RegIrqEnable"],
        "CPN_SCHED_PRESCALE": q["RegPrescale"],
        "CPN_SCHED_GRACE": q["RegGrace"],
        "CPN_SCHED_TILE_STRIDE": q["RegTileStride"],
        "CPN_SCHED_EPOCH_ADDR": q["RegEpochAddr"],
        "CPN_SCHED_RETURN_TIMEOUT": q["RegReturnTimeout"],
        "CPN_SCHED_POLL_TIMEOUT": q["RegPollTimeout"],
        "CPN_SCHED_APB_TIMEOUT": q["RegApbTimeout"],
        "CPN_SCHED_RUN_NOW": q["RegRunNow"],
        "CPN_SCHED_HOLD": q["RegHold"],
        "CPN_SCHED_OVERDUE": q["RegOverdue"],
        "CPN_SCHED_DUE": q["RegDue"],
        "CPN_SCHED_RUN_CNT": q["RegRunCount"],
        "CPN_SCHED_PASS_CNT": q["RegPassCount"],
        "CPN_SCHED_FAIL_CNT": q["RegFailCount"],
        "CPN_SCHED_NOT_RUN_CNT": q["RegNotRunCount"],
        "CPN_SCHED_ERROR_CNT": q["RegErrorCount"],
        "CPN_SCHED_OVERDUE_CNT": q["RegOverdueCount"],
        "CPN_SCHED_LOG_COUNT": q["RegLogCount"],
        "CPN_SCHED_LOG_A": lambda n: q["RegLogBase"] + 8 * n,
        "CPN_SCHED_LOG_B": lambda n: q["RegLogBase"] + 8 * n + 4,
        "CPN_SCHED_TILE_BASE": q["RegTileBase"],
        "CPN_SCHED_TILE_WINDOW": q["TileWindowBytes"],
        "CPN_SCHED_TILE_REG": lambda t, off: tile(off)(t),
        "CPN_SCHED_PROG": tile(q["TileProg"]),
        "CPN_SCHED_PERIOD": tile(q["TilePeriod"]),
        "CPN_SCHED_TILE_CTRL": tile(q["TileCtrl"]),
        "CPN_SCHED_RESULT": tile(q["TileResult"]),
        "CPN_SCHED_MAX_TILES": q["MaxTiles"],
        "CPN_SCHED_LOG_ENTRIES": q["LogEntries"],
        "CPN_SCHED_ID_CODE_SHIFT": 16,
        "CPN_SCHED_ID_CODE_MASK": mask(16, p.widths["IdCode"]),
        "CPN_SCHED_ID_CODE": q["IdCode"],
        "CPN_SCHED_ID_VERSION_SHIFT": 8,
        "CPN_SCHED_ID_VERSION_MASK": mask(8, p.widths["IdVersion"]),
        "CPN_SCHED_ID_VERSION": q["IdVersion"],
        "CPN_SCHED_ID_TILES_SHIFT": 0,
        "CPN_SCHED_ID_TILES_MASK": mask(0, 8),
        "CPN_SCHED_CTRL_ENABLE": 1 << q["CtrlEnableBit"],
        "CPN_SCHED_CTRL_ABORT": 1 << q["CtrlAbortBit"],
        "CPN_SCHED_CTRL_COUNTER_CLEAR": 1 << q["CtrlCounterClearBit"],
        "CPN_SCHED_CTRL_LOG_CLEAR": 1 << q["CtrlLogClearBit"],
        "CPN_SCHED_STATUS_BUSY": 1 << 0,
        "CPN_SCHED_STATUS_STOPPED": 1 << 1,
        "CPN_SCHED_STATUS_PHASE_SHIFT": 2,
        "CPN_SCHED_STATUS_PHASE_MASK": mask(2, p.bits("run_phase_e")),
        "CPN_SCHED_STATUS_TILE_SHIFT": 8,
        "CPN_SCHED_STATUS_TILE_MASK": mask(8, q["TileIdW"]),
        "CPN_SCHED_PHASE_IDLE": phase["PhaseIdle"],
        "CPN_SCHED_PHASE_START": phase["PhaseStart"],
        "CPN_SCHED_PHASE_PROGRAM": phase["PhaseProgram"],
        "CPN_SCHED_PHASE_CLEANUP": phase["PhaseCleanup"],
        "CPN_SCHED_IRQ_FAIL": 1 << q["IrqFailBit"],
        "CPN_SCHED_IRQ_NOT_RUN": 1 << q["IrqNotRunBit"],
        "CPN_SCHED_IRQ_ERROR": 1 << q["IrqErrorBit"],
        "CPN_SCHED_IRQ_OVERDUE": 1 << q["IrqOverdueBit"],
        "CPN_SCHED_IRQ_MASK": mask(0, q["IrqW"]),
        "CPN_SCHED_PRESCALE_MASK": mask(0, q["PrescaleW"]),
        "CPN_SCHED_GRACE_MASK": mask(0, q["GraceW"]),
        "CPN_SCHED_TILE_STRIDE_MASK": mask(0, q["StrideW"]),
        "CPN_SCHED_EPOCH_ADDR_MASK": mask(0, q["NetAddrW"]),
        "CPN_SCHED_RETURN_TIMEOUT_MASK": mask(0, q["ReturnTimeoutW"]),
        "CPN_SCHED_POLL_TIMEOUT_MASK": mask(0, q["PollTimeoutW"]),
        "CPN_SCHED_APB_TIMEOUT_MASK": mask(0, q["ApbTimeoutW"]),
        "CPN_SCHED_PRESCALE_RESET": q["ResetPrescale"],
        "CPN_SCHED_GRACE_RESET": q["ResetGrace"],
        "CPN_SCHED_TILE_STRIDE_RESET": q["ResetStride"],
        "CPN_SCHED_EPOCH_ADDR_RESET": q["ResetEpochAddr"],
        "CPN_SCHED_RETURN_TIMEOUT_RESET": q["ResetReturnTimeout"],
        "CPN_SCHED_POLL_TIMEOUT_RESET": q["ResetPollTimeout"],
        "CPN_SCHED_APB_TIMEOUT_RESET": q["ResetApbTimeout"],
        "CPN_SCHED_TILE_BIT": lambda t: 1 << t,
        "CPN_SCHED_COUNT_MASK": mask(0, q["CounterW"]),
        "CPN_SCHED_LOG_COUNT_KEPT_SHIFT": q["CounterW"],
        "CPN_SCHED_LOG_COUNT_KEPT_MASK": mask(q["CounterW"], q["LogFillW"]),
        "CPN_SCHED_LOG_A_TILE_SHIFT": tile_lsb,
        "CPN_SCHED_LOG_A_TILE_MASK": mask(tile_lsb, tile_w),
        "CPN_SCHED_LOG_A_RESULT_SHIFT": result_lsb,
        "CPN_SCHED_LOG_A_RESULT_MASK": mask(result_lsb, result_w),
        "CPN_SCHED_LOG_A_ERROR_SHIFT": error_lsb,
        "CPN_SCHED_LOG_A_ERROR_MASK": mask(error_lsb, error_w),
        "CPN_SCHED_LOG_A_INDEX_SHIFT": index_lsb,
        "CPN_SCHED_LOG_A_INDEX_MASK": mask(index_lsb, index_w),
        "CPN_SCHED_INDEX_RUN_START": mask(0, q["CmdIndexW"]),
        "CPN_SCHED_PROG_MASK": mask(2, q["FlashAddrW"] - 2),
        "CPN_SCHED_PERIOD_MASK": mask(0, q["PeriodW"]),
        "CPN_SCHED_TILE_CTRL_ENABLE": 1,
        "CPN_SCHED_RESULT_SHIFT": 0,
        "CPN_SCHED_RESULT_MASK": mask(0, p.bits("result_e")),
        "CPN_SCHED_RESULT_ERROR_SHIFT": 4,
        "CPN_SCHED_RESULT_ERROR_MASK": mask(4, p.bits("error_e")),
        "CPN_SCHED_RESULT_NONE": result["ResultNone"],
        "CPN_SCHED_RESULT_PASS": result["ResultPass"],
        "CPN_SCHED_RESULT_FAIL": result["ResultFail"],
        "CPN_SCHED_RESULT_NOT_RUN": result["ResultNotRun"],
        "CPN_SCHED_RESULT_ERROR": result["ResultError"],
        "CPN_SCHED_ERR_NONE": error["ErrNone"],
        "CPN_SCHED_ERR_FLASH_DATA": error["ErrFlashData"],
        "CPN_SCHED_ERR_AXI_SLVERR": error["ErrAxiSlvErr"],
        "CPN_SCHED_ERR_AXI_DECERR": error["ErrAxiDecErr"],
        "CPN_SCHED_ERR_FORMAT": error["ErrFormat"],
        "CPN_SCHED_ERR_RETURN_MISSING": error["ErrReturnMissing"],
        "CPN_SCHED_ERR_RETURN_EXTRA": error["ErrReturnExtra"],
        "CPN_SCHED_ERR_RETURN_CRC": error["ErrReturnCrc"],
        "CPN_SCHED_ERR_RETURN_TIMEOUT": error["ErrReturnTimeout"],
        "CPN_SCHED_ERR_APB": error["ErrApb"],
        "CPN_SCHED_ERR_APB_TIMEOUT": error["ErrApbTimeout"],
        "CPN_SCHED_ERR_ABORT": error["ErrAbort"],
        "CPN_SCHED_OP_SHIFT": q["OpcodeLsb"],
        "CPN_SCHED_OP_MASK": mask(q["OpcodeLsb"], p.bits("opcode_e")),
        "CPN_SCHED_OP_END": opcode["OpEnd"],
        "CPN_SCHED_OP_STREAM": opcode["OpStream"],
        "CPN_SCHED_OP_WRITE": opcode["OpWrite"],
        "CPN_SCHED_OP_CHECK": opcode["OpCheck"],
        "CPN_SCHED_OP_POLL": opcode["OpPoll"],
        "CPN_SCHED_OP_WAIT": opcode["OpWait"],
        "CPN_SCHED_CMD_RETARGET": 1 << q["FlagBit"],
        "CPN_SCHED_CMD_RELATIVE": 1 << q["FlagBit"],
        "CPN_SCHED_CMD_NOT_RUN": 1 << q["VerdictBit"],
        "CPN_SCHED_CMD_LENGTH_MASK": mask(0, q["DmaLenW"]),
        "CPN_SCHED_CMD_ADDR_MASK": mask(0, q["NetAddrW"]),
        "CPN_SCHED_CMD_TICKS_MASK": mask(0, q["WaitW"]),
        "CPN_SCHED_MAX_COMMANDS": (1 << q["CmdIndexW"]) - 1,
        "CPN_SCHED_CMD": lambda op: op << q["OpcodeLsb"],
        "CPN_SCHED_END": lambda: 0,
        "CPN_SCHED_STREAM": lambda flags, words: (opcode["OpStream"] << q["OpcodeLsb"]) | flags | words,
        "CPN_SCHED_WRITE": lambda flags, addr: (opcode["OpWrite"] << q["OpcodeLsb"]) | flags | addr,
        "CPN_SCHED_CHECK": lambda flags, addr: (opcode["OpCheck"] << q["OpcodeLsb"]) | flags | addr,
        "CPN_SCHED_POLL": lambda flags, addr: (opcode["OpPoll"] << q["OpcodeLsb"]) | flags | addr,
        "CPN_SCHED_WAIT": lambda ticks: (opcode["OpWait"] << q["OpcodeLsb"]) | ticks,
    }


def argument_sets(name, arity, q):
    tiles = range(q["MaxTiles"])
    if arity == 0:
        return [()]
    if name in ("CPN_SCHED_LOG_A", "CPN_SCHED_LOG_B"):
        return [(n,) for n in range(q["LogEntries"])]
    if name == "CPN_SCHED_CMD":
        return [(op,) for op in range(6)]
    if name == "CPN_SCHED_WAIT":
        return [(0,), (1,), (0xFFFFFF,)]
    if name == "CPN_SCHED_TILE_REG":
        return [(t, off) for t in tiles for off in range(0, q["TileWindowBytes"], 4)]
    if name == "CPN_SCHED_STREAM":
        return [(f, w) for f in (0, 1 << q["FlagBit"]) for w in (0, 1, 0xFFFFF)]
    if name in ("CPN_SCHED_WRITE", "CPN_SCHED_CHECK", "CPN_SCHED_POLL"):
        flags = (0, 1 << q["FlagBit"], 1 << q["VerdictBit"], 3 << q["VerdictBit"])
        return [(f, a) for f in flags for a in (0, 0x1C, 0xFFFF)]
    if arity == 1:
        return [(t,) for t in tiles]
    raise KeyError(name)


def header_macros():
    macros = []
    for line in HEADER.read_text().splitlines():
        match = re.match(r"#define\s+(\w+)(\(([^)]*)\))?", line)
        if match and match.group(1) != "CPN_SCHED_REGS_H":
            params = match.group(3)
            arity = len(params.split(",")) if params else 0
            macros.append((match.group(1), arity, bool(match.group(2))))
    return macros


def main():
    package = SchedPackage()
    for path in PACKAGES:
        package.read(path)
    sized_values(PACKAGES[1], package)
    expected = expected_values(package)
    q = package.params
    failures, compared = compare(expected, header_macros(), lambda name, arity: argument_sets(name, arity, q),
                                 HEADER, "package")
    for line in failures:
        print(line)
    print(f"{compared} values compared, {len(failures)} mismatches")
    print(f"TEST sched_regs_header {'FAIL' if failures else 'PASS'}")
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Exception as error:
        print(f"error: {error}")
        print("TEST sched_regs_header FAIL")
        sys.exit(1)
