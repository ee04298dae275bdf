"""GF(2) model of the decompressor and cube encoding."""
import numpy as np
import galois

import ring_table

NUM_CHANNELS = ring_table.NUM_CHANNELS
NUM_CHAINS = ring_table.NUM_CHAINS
RING_W = ring_table.RING_W
CHAIN_LENGTH = 32
NUM_INIT = 6
NUM_SHIFT = CHAIN_LENGTH
NUM_WORDS = NUM_INIT + NUM_SHIFT
NUM_VARS = NUM_WORDS * NUM_CHANNELS
NUM_FLOPS = NUM_CHAINS * CHAIN_LENGTH

GF2 = galois.GF(2)


def flop_index(chain, position):
    return chain * CHAIN_LENGTH + position


def _feedback_bits():
    return [i for i in range(RING_W) if (ring_table.FEEDBACK_MASK >> i) & 1]


def build_matrix():
    """Chain bits as a linear map of the channel bits of one pattern.

    Row flop_index(chain, position), column word * NUM_CHANNELS + channel,
    where words 0 to 5 are the init words and 6 to 37 the shift words.
    """
    feedback = np.zeros(RING_W, dtype=np.uint8)
    feedback[_feedback_bits()] = 1
    taps = np.array(ring_table.PHASE_TAPS)
    ring = np.zeros((RING_W, NUM_VARS), dtype=np.uint8)
    matrix = np.zeros((NUM_FLOPS, NUM_VARS), dtype=np.uint8)
    chains = np.arange(NUM_CHAINS)
    for word in range(NUM_WORDS):
        # r'[0] = r[47], r'[i] = r[i-1] ^ (r[47] & F[i])
        top = ring[RING_W - 1].copy()
        ring = np.roll(ring, 1, axis=0)
        ring[1:] ^= feedback[1:, None] & top[None, :]
        for channel, position in enumerate(ring_table.INJECT_POS):
            ring[position, word * NUM_CHANNELS + channel] ^= 1
        if word >= NUM_INIT:
            shift = word - NUM_INIT
            rows = ring[taps[:, 0]] ^ ring[taps[:, 1]] ^ ring[taps[:, 2]]
            matrix[flop_index(chains, CHAIN_LENGTH - 1 - shift)] = rows
    return matrix


class Decompressor:
    def __init__(self):
        self.matrix = build_matrix()
        self._wide = self.matrix.astype(np.int32)

    def expand(self, channel_bits):
        """Chain bits (patterns x 8192) from channel bits (patterns x 304)."""
        bits = np.atleast_2d(np.asarray(channel_bits, dtype=np.int32))
        return ((bits @ self._wide.T) & 1).astype(np.uint8)


def words_to_bits(words):
    """Channel bits of one pattern from its 38 channel bytes."""
    words = np.asarray(words, dtype=np.uint8)
    return np.unpackbits(words[:, None], axis=1, bitorder="little").reshape(-1)


def bits_to_words(bits):
    bits = np.asarray(bits, dtype=np.uint8).reshape(NUM_WORDS, NUM_CHANNELS)
    return np.packbits(bits, axis=1, bitorder="little").reshape(-1)


class EncodeResult:
    def __init__(self, ok, bits, rank, inconsistent_row=None):
        self.ok = ok
        self.bits = bits
        self.rank = rank
        self.inconsistent_row = inconsistent_row


def encode_cube(matrix, flops, values, rng):
    """Channel bits that load the cube, free variables filled from rng.

    Solves matrix[flops] x = values over GF(2) by row reduction of the
    augmented system. Returns ok False when the system is inconsistent.
    """
    flops = np.asarray(flops)
    values = np.asarray(values, dtype=np.uint8)
    augmented = GF2(np.hstack([matrix[flops], values[:, None]]))
    reduced = np.asarray(augmented.row_reduce(ncols=NUM_VARS + 1))
    nonzero = reduced.any(axis=1)
    pivots = np.argmax(reduced, axis=1)
    rank = int(np.count_nonzero(nonzero & (pivots < NUM_VARS)))
    bad = np.flatnonzero(nonzero & (pivots == NUM_VARS))
    if bad.size:
        return EncodeResult(False, None, rank, int(bad[0]))

    rows = np.flatnonzero(nonzero)
    pivot_cols = pivots[rows]
    free = np.ones(NUM_VARS, dtype=bool)
    free[pivot_cols] = False
    x = np.zeros(NUM_VARS, dtype=np.uint8)
    x[free] = rng.integers(0, 2, int(free.sum()), dtype=np.uint8)
    coeff = reduced[rows][:, :NUM_VARS].astype(np.int32)
    rhs = reduced[rows, NUM_VARS].astype(np.int32)
    x[pivot_cols] = (rhs + coeff[:, free] @ x[free].astype(np.int32)) & 1

    loaded = (matrix[flops].astype(np.int32) @ x.astype(np.int32)) & 1
    if not np.array_equal(loaded.astype(np.uint8), values):
        raise AssertionError("encoded channel bits do not load the cube")
    return EncodeResult(True, x, rank)


def random_cube(rng, care_bits):
    flops = np.sort(rng.choice(NUM_FLOPS, size=care_bits, replace=False))
    values = rng.integers(0, 2, care_bits, dtype=np.uint8)
    return flops, values
