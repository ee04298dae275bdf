"""Synthesized tile capture network: good-machine and stuck-at fault simulation."""
import contextlib
import hashlib
import io
import os
import pickle
import re
import shutil
import subprocess
import sys
from pathlib import Path

import numpy as np

with contextlib.redirect_stdout(io.StringIO()):
    import kyupy
    from kyupy import techlib, verilog
    from kyupy.logic_sim import LogicSim

NUM_FLOPS = 8192
REPO = Path(__file__).resolve().parents[2]
SOURCE = REPO / "dv/tile/tile_capture.sv"

# the generic gates that synth and abc leave in the netlist
YOSYS_CELLS = techlib.TechLib(r"""
$_BUF_    input(A)     output(Y) Y=BUF1(A) ;
$_NOT_    input(A)     output(Y) Y=INV1(A) ;
$_AND_    input(A,B)   output(Y) Y=AND2(A,B) ;
$_NAND_   input(A,B)   output(Y) Y=NAND2(A,B) ;
$_OR_     input(A,B)   output(Y) Y=OR2(A,B) ;
$_NOR_    input(A,B)   output(Y) Y=NOR2(A,B) ;
$_XOR_    input(A,B)   output(Y) Y=XOR2(A,B) ;
$_XNOR_   input(A,B)   output(Y) Y=XNOR2(A,B) ;
$_ANDNOT_ input(A,B)   output(Y) BN=INV1(B) Y=AND2(A,BN) ;
$_ORNOT_  input(A,B)   output(Y) BN=INV1(B) Y=OR2(A,BN) ;
$_MUX_    input(A,B,S) output(Y) Y=MUX21(A,B,S) ;
""")


class ToolError(RuntimeError):
    pass


def synth_script(source, netlist, xheavy):
    return "\n".join([
        f"read_slang -G XHeavy={int(xheavy)} {source}",
        "synth -top tile_capture",
        f"write_verilog -noattr -noexpr {netlist}",
        "",
    ])


def synthesize(build_dir, xheavy):
    """Netlist of tile_capture, rebuilt only when the source or script change."""
    yosys = shutil.which("yosys")
    if yosys is None:
        raise ToolError("yosys not found on PATH")
    build_dir.mkdir(parents=True, exist_ok=True)
    stem = f"tile_capture_x{'heavy' if xheavy else 'base'}"
    netlist = build_dir / f"{stem}.v"
    version = subprocess.run([yosys, "-V"], capture_output=True, text=True).stdout
    recipe = SOURCE.read_text() + synth_script("tile_capture.sv", "netlist.v", xheavy) + version
    key = hashlib.sha256(recipe.encode()).hexdigest()
    key_file = build_dir / f"{stem}.key"
    if netlist.exists() and key_file.exists() and key_file.read_text() == key:
        return netlist, key
    # build under a private name, so tests running side by side never read a partial netlist
    private = build_dir / f"{stem}.{os.getpid()}.v"
    script_file = build_dir / f"{stem}.{os.getpid()}.ys"
    script_file.write_text(synth_script(SOURCE, private, xheavy))
    log_file = build_dir / f"{stem}.log"
    result = subprocess.run([yosys, "-q", "-l", str(log_file), "-s", str(script_file)],
                            stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT)
    script_file.unlink()
    if result.returncode != 0 or not private.exists():
        raise ToolError(f"yosys failed, see {log_file}")
    os.replace(private, netlist)
    key_file.write_text(key)
    return netlist, key


def load_circuit(netlist, key):
    cache = netlist.with_suffix(".pkl")
    if cache.exists():
        with open(cache, "rb") as handle:
            stored_key, circuit = pickle.load(handle)
        if stored_key == key:
            return circuit
    text = netlist.read_text()
    kinds = set(re.findall(r"^\s*\\(\S+)\s+\S+\s*\(", text, flags=re.M))
    unknown = kinds - set(YOSYS_CELLS.cells)
    if unknown:
        raise ToolError(f"netlist has cells the simulator does not model: {sorted(unknown)}")
    messages = io.StringIO()
    kyupy.log.logfile = messages
    try:
        circuit = verilog.parse(text, tlib=YOSYS_CELLS)
        circuit.resolve_tlib_cells(YOSYS_CELLS)
        circuit.eliminate_1to1_forks()
    finally:
        kyupy.log.logfile = sys.stdout
    problems = [line for line in messages.getvalue().splitlines() if " W " in line or " E " in line]
    if problems:
        raise ToolError("netlist read with warnings: " + "; ".join(problems[:5]))
    private = cache.with_suffix(f".{os.getpid()}.pkl")
    with open(private, "wb") as handle:
        pickle.dump((key, circuit), handle)
    os.replace(private, cache)
    return circuit


def _pack(bits):
    """Bit-parallel bytes from a (signals x slots) 0/1 array."""
    return np.packbits(bits.astype(np.uint8), axis=-1, bitorder="little")


def _unpack(data, slots):
    return np.unpackbits(data, axis=-1, bitorder="little")[..., :slots]


class Response:
    """Four-valued chain state: value bit and known bit per flop and pattern."""

    def __init__(self, value, known):
        self.value = value
        self.known = known


class CaptureNetwork:
    def __init__(self, build_dir, xheavy=False):
        self.xheavy = xheavy
        netlist, key = synthesize(build_dir, xheavy)
        self.netlist = netlist
        self.circuit = load_circuit(netlist, key)
        ports = {"state_i": {}, "xfill_i": {}, "next_o": {}}
        for loc, node in enumerate(self.circuit.io_nodes):
            match = re.fullmatch(r"(\w+)\[(\d+)\]", node.name)
            if match and match[1] in ports:
                ports[match[1]][int(match[2])] = loc
        if any(sorted(ports[name]) != list(range(NUM_FLOPS)) for name in ports):
            raise ToolError("netlist ports do not match the 8192-flop tile")
        self.state_s = np.array([ports["state_i"][flop] for flop in range(NUM_FLOPS)])
        self.next_s = np.array([ports["next_o"][flop] for flop in range(NUM_FLOPS)])
        self.xfill_s = np.array([ports["xfill_i"][flop] for flop in range(NUM_FLOPS)])
        self.xfill_flop = np.arange(NUM_FLOPS)
        self._structure = None

    # good machine

    def _load_inputs(self, sim, state_value, state_known, xfill=None):
        """state arrays are (flops x slots); xfill inputs are X unless given."""
        sim.s[0, self.state_s, 0] = _pack(state_value | ~state_known.astype(bool))
        sim.s[0, self.state_s, 1] = _pack(state_value & state_known)
        if xfill is None:
            sim.s[0, self.xfill_s, 0] = 0xFF
            sim.s[0, self.xfill_s, 1] = 0x00
        else:
            sim.s[0, self.xfill_s, 0] = _pack(xfill[self.xfill_flop])
            sim.s[0, self.xfill_s, 1] = _pack(xfill[self.xfill_flop])

    def _read_outputs(self, sim, slots):
        final = _unpack(sim.s[1, self.next_s, 0], slots)
        initial = _unpack(sim.s[1, self.next_s, 1], slots)
        known = final == initial
        return final & known, known

    def _two_frames(self, sim, state, slots, inject=None, xfill=None):
        known = np.ones_like(state, dtype=bool)
        value = state.astype(np.uint8)
        for frame in range(2):
            self._load_inputs(sim, value, known, None if xfill is None else xfill[frame])
            sim.s_to_c()
            sim.c_prop(inject_cb=inject)
            sim.c_to_s()
            value, known = self._read_outputs(sim, slots)
        return value, known

    def respond(self, stimulus, xfill=None):
        """State after launch-on-capture, F(F(s)), for (patterns x flops) stimulus.

        xfill, when given as (2 frames x patterns x flops), replaces the X of
        the X sources by those values.
        """
        stimulus = np.asarray(stimulus, dtype=np.uint8)
        patterns = stimulus.shape[0]
        sim = LogicSim(self.circuit, sims=patterns, m=4, strip_forks=True)
        if xfill is not None:
            xfill = np.asarray(xfill, dtype=np.uint8).transpose(0, 2, 1)
        value, known = self._two_frames(sim, stimulus.T, patterns, xfill=xfill)
        return Response(value.T.copy(), known.T.copy())

    # fault list and regions

    def structure(self):
        """Fault sites and the flops each line can reach in one and two frames."""
        if self._structure is not None:
            return self._structure
        circuit = self.circuit
        output_flop = {}
        for flop, loc in enumerate(self.next_s):
            output_flop[circuit.io_nodes[loc].index] = flop
        reach_node = [None] * len(circuit.nodes)
        for node in circuit.reversed_topological_order():
            if node.index in output_flop:
                reach_node[node.index] = frozenset([output_flop[node.index]])
                continue
            reached = set()
            for line in node.outs:
                if line is not None and reach_node[line.reader.index] is not None:
                    reached |= reach_node[line.reader.index]
            reach_node[node.index] = frozenset(reached)
        state_reach = [reach_node[circuit.io_nodes[loc].index] for loc in self.state_s]

        sites = []
        regions = []
        for line in circuit.lines:
            if line is None:
                continue
            first = reach_node[line.reader.index]
            if not first:
                continue
            second = set(first)
            for flop in first:
                second |= state_reach[flop]
            sites.append(line.index)
            regions.append(np.array(sorted(second), dtype=np.int64))
        self._structure = (np.array(sites, dtype=np.int64), regions)
        return self._structure

    # fault simulation

    def fault_list(self):
        sites, regions = self.structure()
        lines = np.repeat(sites, 2)
        stuck = np.tile(np.array([0, 1], dtype=np.uint8), len(sites))
        fault_regions = [regions[i // 2] for i in range(2 * len(sites))]
        return lines, stuck, fault_regions

    @staticmethod
    def batch(regions, order=None):
        """Groups of faults whose two-frame regions do not overlap.

        Faults in one group are simulated together in one slot group, which is
        exact only while no flop is reached by two faults of the group.
        """
        count = len(regions)
        order = range(count) if order is None else order
        used = np.zeros((0, NUM_FLOPS), dtype=bool)
        group = np.full(count, -1, dtype=np.int64)
        for fault in order:
            region = regions[fault]
            if used.shape[0]:
                clash = used[:, region].any(axis=1)
                free = np.flatnonzero(~clash)
            else:
                free = np.empty(0, dtype=np.int64)
            if free.size:
                slot = int(free[0])
            else:
                used = np.vstack([used, np.zeros((1, NUM_FLOPS), dtype=bool)])
                slot = used.shape[0] - 1
            used[slot, region] = True
            group[fault] = slot
        return group

    def simulate_faults(self, stimulus, lines, stuck, group, max_slots=4096):
        """Frame-two chain state of every fault group, (groups, flops, patterns)."""
        stimulus = np.asarray(stimulus, dtype=np.uint8)
        patterns = stimulus.shape[0]
        groups = int(group.max()) + 1
        per_pass = max(1, max_slots // patterns)
        value = np.zeros((groups, NUM_FLOPS, patterns), dtype=np.uint8)
        known = np.zeros((groups, NUM_FLOPS, patterns), dtype=bool)
        for first in range(0, groups, per_pass):
            last = min(groups, first + per_pass)
            count = last - first
            slots = count * patterns
            sim = LogicSim(self.circuit, sims=slots, m=4)
            nbytes = sim.c.shape[-1]
            stuck_low = {}
            stuck_high = {}
            chosen = np.flatnonzero((group >= first) & (group < last))
            for fault in chosen:
                slot_bits = np.zeros(nbytes * 8, dtype=np.uint8)
                start = (int(group[fault]) - first) * patterns
                slot_bits[start:start + patterns] = 1
                mask = np.packbits(slot_bits, bitorder="little")
                table = stuck_high if stuck[fault] else stuck_low
                line = int(lines[fault])
                table[line] = table[line] | mask if line in table else mask

            def inject(line, values):
                mask = stuck_low.get(line)
                if mask is not None:
                    values &= ~mask
                mask = stuck_high.get(line)
                if mask is not None:
                    values |= mask

            state = np.tile(stimulus.T, (1, count))
            pass_value, pass_known = self._two_frames(sim, state, slots, inject)
            value[first:last] = pass_value.reshape(NUM_FLOPS, count, patterns).transpose(1, 0, 2)
            known[first:last] = pass_known.reshape(NUM_FLOPS, count, patterns).transpose(1, 0, 2)
        return value, known
