"""Stuck-at fault grading of a pattern set on the capture network."""
import numpy as np

from decompressor import CHAIN_LENGTH
from pattern_set import CHAINS_PER_OUTPUT, NUM_SHIFT


class Grade:
    def __init__(self, lines, stuck, detected, groups):
        self.lines = lines
        self.stuck = stuck
        self.detected = detected
        self.groups = groups

    @property
    def faults(self):
        return len(self.detected)

    @property
    def coverage(self):
        return float(self.detected.mean()) if len(self.detected) else 0.0


def detect(pattern_set, response, regions, group, fault_value, fault_known):
    """Faults whose compacted response differs from the good one on an observed bit.

    A fault's effect stays inside its region, so the faulty compactor output is
    the good output XOR the region's flipped tails. An enabled tail that the
    fault leaves X makes that output unknown, which does not count.
    """
    patterns = pattern_set.patterns
    sizes = np.array([len(region) for region in regions])
    fault_of_entry = np.repeat(np.arange(len(regions)), sizes)
    flop = np.concatenate(regions)
    fault_group = group[fault_of_entry]

    chain = flop // CHAIN_LENGTH
    shift = CHAIN_LENGTH - 1 - flop % CHAIN_LENGTH
    output = chain // CHAINS_PER_OUTPUT

    good_value = response.value[:patterns].T[flop]
    good_known = response.known[:patterns].T[flop]
    bad_value = fault_value[fault_group, flop]
    bad_known = fault_known[fault_group, flop]
    enabled = pattern_set.enable[:, chain].T

    flipped = (enabled & good_known & bad_known & (good_value != bad_value)).astype(np.uint8)
    unknown = (enabled & ~bad_known).astype(np.uint8)

    key = (fault_of_entry * 8 + output) * NUM_SHIFT + shift
    order = np.argsort(key, kind="stable")
    key = key[order]
    starts = np.flatnonzero(np.r_[True, key[1:] != key[:-1]])
    flipped = np.bitwise_xor.reduceat(flipped[order], starts, axis=0)
    unknown = np.bitwise_or.reduceat(unknown[order], starts, axis=0)

    segment_key = key[starts]
    segment_fault = segment_key // (8 * NUM_SHIFT)
    segment_output = (segment_key // NUM_SHIFT) % 8
    segment_shift = segment_key % NUM_SHIFT
    observed = pattern_set.observe[:, segment_output, segment_shift].T
    hit = (flipped.astype(bool) & ~unknown.astype(bool) & observed).any(axis=1)
    detected = np.zeros(len(regions), dtype=bool)
    detected[segment_fault[hit]] = True
    return detected


def grade(network, pattern_set, stimulus, response):
    lines, stuck, regions = network.fault_list()
    group = network.batch(regions)
    fault_value, fault_known = network.simulate_faults(stimulus, lines, stuck, group)
    detected = detect(pattern_set, response, regions, group, fault_value, fault_known)
    return Grade(lines, stuck, detected, int(group.max()) + 1)
