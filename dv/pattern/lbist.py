"""Logic BIST of one core: pseudo-random loads, two-frame captures and the MISR."""
import numpy as np

import ring_table
from decompressor import CHAIN_LENGTH, NUM_CHAINS, NUM_FLOPS
from pattern_set import CHAINS_PER_OUTPUT, NUM_OUTPUTS, chain_has_x

MISR_W = 64
MISR_FEEDBACK = 0x1B
MISR_ALL = (1 << MISR_W) - 1
SEED_ALL = (1 << ring_table.RING_W) - 1
MAX_PATTERNS = 0xFFFF


class XInSignature(ValueError):
    pass


def misr_step(signature, compacted):
    """One MISR update with the 8 compacted bits of a shift."""
    top = signature >> (MISR_W - 1)
    signature = (signature << 1) & MISR_ALL
    if top:
        signature ^= MISR_FEEDBACK
    for k in range(NUM_OUTPUTS):
        if (compacted >> k) & 1:
            signature ^= 1 << (8 * k)
    return signature


def prpg_inputs(seed, shifts):
    """Chain inputs of the first `shifts` shifts of a run, (shifts x chains)."""
    ring = seed & SEED_ALL
    states = np.zeros((shifts, ring_table.RING_W), dtype=np.uint8)
    for step in range(shifts):
        ring = ring_table.ring_step(ring, 0)
        states[step] = [(ring >> bit) & 1 for bit in range(ring_table.RING_W)]
    taps = np.array(ring_table.PHASE_TAPS)
    return states[:, taps[:, 0]] ^ states[:, taps[:, 1]] ^ states[:, taps[:, 2]]


def mask_from_hex(text):
    value = int(text, 16)
    if value >> NUM_CHAINS:
        raise ValueError(f"mask {text} is wider than {NUM_CHAINS} bits")
    return np.array([(value >> chain) & 1 for chain in range(NUM_CHAINS)], dtype=bool)


def mask_to_hex(mask):
    value = 0
    for chain in np.flatnonzero(mask):
        value |= 1 << int(chain)
    return f"{value:064x}"


def state_from_hex(text):
    """Chain state from a hexadecimal number, flop 32 * chain + position in bit position."""
    value = int(text, 16)
    if value >> NUM_FLOPS:
        raise ValueError("initial state is wider than 8192 bits")
    return np.array([(value >> flop) & 1 for flop in range(NUM_FLOPS)], dtype=np.uint8)


class Chains:
    """Tile chains with a known bit per flop, position 0 at the scan-in end."""

    def __init__(self, value, known):
        self.value = np.asarray(value, dtype=np.uint8).reshape(NUM_CHAINS, CHAIN_LENGTH).copy()
        self.known = np.asarray(known, dtype=bool).reshape(NUM_CHAINS, CHAIN_LENGTH).copy()

    def shift(self, scan_in):
        tails = self.value[:, -1].copy()
        tails_known = self.known[:, -1].copy()
        self.value[:, 1:] = self.value[:, :-1]
        self.known[:, 1:] = self.known[:, :-1]
        self.value[:, 0] = scan_in
        self.known[:, 0] = True
        return tails, tails_known

    def flat(self):
        return self.value.reshape(-1), self.known.reshape(-1)


class Run:
    def __init__(self, signature, mask, updates, x_chains, compacted):
        self.signature = signature
        self.mask = mask
        self.updates = updates
        self.x_chains = x_chains
        self.compacted = compacted


def compact_tails(tails, mask):
    observed = (tails & mask).reshape(NUM_OUTPUTS, CHAINS_PER_OUTPUT)
    bits = np.bitwise_xor.reduce(observed, axis=1)
    return int(np.packbits(bits.astype(np.uint8), bitorder="little")[0])


def run_lbist(network, seed, patterns, mask=None, initial=None, xfill=None):
    """Signature of one run as the Logic BIST document describes it.

    mask None blocks every chain whose response carries an X in any capture.
    initial is the tile's chain state before the run, unknown when None.
    xfill is 0 or 1 to give the X sources that value, None to keep them X.
    """
    if not 0 <= patterns <= MAX_PATTERNS:
        raise ValueError(f"pattern count {patterns} outside 0 to {MAX_PATTERNS}")
    inputs = prpg_inputs(seed, CHAIN_LENGTH * (patterns + 1))
    if initial is None:
        chains = Chains(np.zeros(NUM_FLOPS), np.zeros(NUM_FLOPS, dtype=bool))
    else:
        chains = Chains(initial, np.ones(NUM_FLOPS, dtype=bool))

    # unload 0 replaces every flop, so each load is the prpg bits alone
    loads = np.zeros((patterns, NUM_FLOPS), dtype=np.uint8)
    for unload in range(patterns):
        rows = inputs[CHAIN_LENGTH * unload:CHAIN_LENGTH * (unload + 1)]
        loads[unload] = rows[::-1].T.reshape(-1)
    x_chains = np.zeros(NUM_CHAINS, dtype=bool)
    responses = None
    if patterns:
        fill = None
        if xfill is not None:
            fill = np.full((2, patterns, NUM_FLOPS), xfill, dtype=np.uint8)
        responses = network.respond(loads, fill)
        x_chains = chain_has_x(responses).any(axis=0)
    if mask is None:
        mask = ~x_chains

    signature = 0
    updates = 0
    compacted = []
    for unload in range(patterns + 1):
        if unload:
            response = responses
            chains = Chains(response.value[unload - 1], response.known[unload - 1])
        for shift in range(CHAIN_LENGTH):
            tails, tails_known = chains.shift(inputs[CHAIN_LENGTH * unload + shift])
            if not unload:
                continue
            unknown = np.flatnonzero(mask & ~tails_known)
            if unknown.size:
                raise XInSignature(f"X reaches the MISR at unload {unload} shift {shift} from chains "
                                   f"{unknown[:8].tolist()}; block them or give an X fill")
            bits = compact_tails(tails, mask)
            compacted.append(bits)
            signature = misr_step(signature, bits)
            updates += 1
        value, known = chains.flat()
        if unload < patterns and not (known.all() and np.array_equal(value, loads[unload])):
            raise AssertionError(f"chains after unload {unload} differ from the prpg load")
    return Run(signature, mask, updates, x_chains, compacted)
