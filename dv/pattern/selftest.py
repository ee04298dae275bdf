"""Cross-checks of the pattern tool against independent models."""
import re
import tempfile
import time
from pathlib import Path

import numpy as np

import ring_table
from decompressor import (CHAIN_LENGTH, NUM_CHAINS, NUM_FLOPS, NUM_INIT, NUM_VARS, NUM_WORDS, GF2,
                          Decompressor, bits_to_words, encode_cube, random_cube, words_to_bits)


class Failure(AssertionError):
    pass


def check(condition, message):
    if not condition:
        raise Failure(message)


# decompressor

def ring_reference(words):
    """Chain bits of one pattern by stepping ring_table's own functions."""
    state = 0
    chains = np.zeros(NUM_FLOPS, dtype=np.uint8)
    for word, channels in enumerate(words):
        state = ring_table.ring_step(state, int(channels))
        if word >= NUM_INIT:
            shifted = ring_table.phase_shift(state)
            position = CHAIN_LENGTH - 1 - (word - NUM_INIT)
            for chain in range(NUM_CHAINS):
                chains[chain * CHAIN_LENGTH + position] = (shifted >> chain) & 1
    return chains


def check_decompressor(rng, decomp, patterns=24):
    words = rng.integers(0, 256, (patterns, NUM_WORDS), dtype=np.uint8)
    words[0] = 0
    words[1] = 0xFF
    bits = np.array([words_to_bits(row) for row in words])
    check(all(np.array_equal(bits_to_words(row), word) for row, word in zip(bits, words)), "word packing")
    chains = decomp.expand(bits)
    for index in range(patterns):
        reference = ring_reference(words[index])
        differ = np.flatnonzero(chains[index] != reference)
        check(differ.size == 0, f"decompressor pattern {index}: {differ.size} chain bits differ from ring_step, "
                                f"first flop {differ[:1]}")
    return f"{patterns} patterns, {patterns * NUM_FLOPS} chain bits equal to ring_step and phase_shift"


# encoder

def check_encoder(rng, decomp, cubes=20):
    for index in range(cubes):
        flops, values = random_cube(rng, 150)
        result = encode_cube(decomp.matrix, flops, values, rng)
        if not result.ok:
            continue
        loaded = decomp.expand(result.bits)[0]
        check(np.array_equal(loaded[flops], values), f"cube {index} does not load through the decompressor")

    # 60 care bits in the first shift depend on at most 48 ring bits
    flops = np.arange(60) * CHAIN_LENGTH + CHAIN_LENGTH - 1
    rows = GF2(decomp.matrix[flops])
    dependency = np.asarray(rows.T.null_space())
    check(dependency.shape[0] > 0, "first-shift rows are unexpectedly independent")
    values = rng.integers(0, 2, len(flops), dtype=np.uint8)
    weights = dependency[0]
    if int(weights @ values) % 2 == 0:
        values[np.flatnonzero(weights)[0]] ^= 1
    result = encode_cube(decomp.matrix, flops, values, rng)
    check(not result.ok, "an inconsistent cube was reported as encoded")
    return f"{cubes} cubes load their care bits, an inconsistent cube is refused"


# compactor and file

def compact_reference(value, known, enable, pattern, output, shift):
    bit, bit_known = 0, True
    for chain in range(output * 32, output * 32 + 32):
        if not enable[pattern, chain]:
            continue
        flop = chain * CHAIN_LENGTH + CHAIN_LENGTH - 1 - shift
        bit_known &= bool(known[pattern, flop])
        bit ^= int(value[pattern, flop])
    return bit if bit_known else None


def check_pattern_file(rng, directory):
    from capture import Response
    from pattern_set import PatternSet

    patterns = 3
    channels = rng.integers(0, 2, (patterns + 1, NUM_VARS), dtype=np.uint8)
    value = rng.integers(0, 2, (patterns, NUM_FLOPS), dtype=np.uint8)
    known = rng.random((patterns, NUM_FLOPS)) > 0.002
    response = Response(value & known, known)
    results = []
    for mode in ("stream", "compare"):
        for reload in (True, False):
            pattern_set = PatternSet.from_response(mode, reload, channels, response)
            for pattern, output, shift in [(0, 0, 0), (1, 3, 17), (2, 7, 31), (2, 5, 4)]:
                reference = compact_reference(value & known, known, pattern_set.enable, pattern, output, shift)
                observed = pattern_set.observe[pattern, output, shift]
                check(observed == (reference is not None), f"{mode} reload {reload}: observe flag")
                if reference is not None:
                    check(pattern_set.expected[pattern, output, shift] == reference, f"{mode}: compacted bit")
            if reload:
                check(not pattern_set.enable[known.reshape(patterns, NUM_CHAINS, -1).all(axis=2) == 0].any(),
                      "a chain with X stayed enabled")
            cared = np.argwhere(pattern_set.observe[1, :, 5])
            if cared.size:
                pattern_set.add_wrong(2, 5)
            path = Path(directory) / f"{mode}{int(reload)}.pat"
            pattern_set.write(path)
            contents = PatternSet.read(path)
            check(np.array_equal(np.array(pattern_set.words()), contents.words), f"{mode}: file words round trip")
            check(np.array_equal(contents.channels, channels), f"{mode}: channel bits round trip")
            rebuilt = PatternSet.from_response(mode, reload, contents.channels, response)
            for pattern, shift, bits in contents.wrong:
                rebuilt.add_wrong(pattern, shift, bits)
            check(np.array_equal(np.array(rebuilt.words()), contents.words), f"{mode}: wrong values round trip")
            results.append(f"{mode}/{int(reload)}")
    return "compaction against a per-bit loop, file round trip for " + ", ".join(results)


# capture function

def parse_x_map(xheavy):
    text = (Path(__file__).resolve().parents[2] / "dv/tile/tile_capture.sv").read_text()
    x_map = np.zeros((NUM_CHAINS, CHAIN_LENGTH), dtype=bool)
    tables = ["XSourceBase"] + (["XSourceHeavy"] if xheavy else [])
    for table in tables:
        body = re.search(table + r"\[\w+\] = '\{(.*?)\};", text, flags=re.S)
        check(body is not None, f"table {table} not found in tile_capture.sv")
        for chain, mask in re.findall(r"\{8'd(\d+), 32'h([0-9a-f_]+)\}", body[1]):
            bits = int(mask.replace("_", ""), 16)
            for position in range(CHAIN_LENGTH):
                if (bits >> position) & 1:
                    x_map[int(chain), position] = True
    return x_map


def capture_reference(state, x_map, xfill):
    """One capture pulse from the documented gate rule, two-valued."""
    s = state.reshape(-1, NUM_CHAINS, CHAIN_LENGTH)
    up = np.roll(s, 1, axis=2)
    down = np.roll(s, -1, axis=2)
    side = np.roll(s, -1, axis=1)
    chain = np.arange(NUM_CHAINS)[:, None]
    position = np.arange(CHAIN_LENGTH)[None, :]
    kind = (3 * chain + position) % 4
    out = np.select([kind == 0, kind == 1, kind == 2, kind == 3], [
        s ^ (up & side),
        down ^ (s | side),
        1 ^ (side ^ (s & down)),
        up ^ np.where(side == 1, s, down),
    ])
    out = np.where(x_map, xfill.reshape(s.shape), out)
    return out.reshape(state.shape).astype(np.uint8)


def check_capture(network, rng, patterns=16):
    x_map = parse_x_map(network.xheavy)
    stimulus = rng.integers(0, 2, (patterns, NUM_FLOPS), dtype=np.uint8)
    xfill = rng.integers(0, 2, (2, patterns, NUM_FLOPS), dtype=np.uint8)
    exact = network.respond(stimulus, xfill)
    check(exact.known.all(), "two-valued capture left X")
    reference = capture_reference(capture_reference(stimulus, x_map, xfill[0]), x_map, xfill[1])
    differ = np.argwhere(exact.value != reference)
    check(differ.size == 0, f"netlist differs from the gate rule at (pattern, flop) {differ[:3].tolist()}")

    marked = network.respond(stimulus)
    sound = np.array_equal(marked.value[marked.known], reference[marked.known])
    check(sound, "a bit the X simulation calls known differs from a two-valued run")
    x_bits = int((~marked.known).sum()) // patterns
    check(x_bits >= int(x_map.sum()), "fewer X bits than X sources")
    return (f"{'x-heavy' if network.xheavy else 'base'} netlist equals the gate rule on {patterns} patterns, "
            f"{int(x_map.sum())} X sources, {x_bits} X bits per response")


# fault simulation

def check_fault_batching(network, rng, patterns=6, sample=48):
    from capture import Response
    from grade import detect
    from pattern_set import PatternSet, compact

    decomp = Decompressor()
    channels = rng.integers(0, 2, (patterns + 1, NUM_VARS), dtype=np.uint8)
    stimulus = decomp.expand(channels[:patterns])
    response = network.respond(stimulus)
    pattern_set = PatternSet.from_response("compare", True, channels, response)
    lines, stuck, regions = network.fault_list()
    group = network.batch(regions)
    for first in range(0, len(regions), 997):
        region = regions[first]
        others = np.flatnonzero(group == group[first])
        for other in others[:50]:
            if other != first:
                check(not np.intersect1d(region, regions[other]).size, "a fault group holds overlapping regions")
    value, known = network.simulate_faults(stimulus, lines, stuck, group)
    batched = detect(pattern_set, response, regions, group, value, known)

    chosen = np.concatenate([
        rng.choice(np.flatnonzero(batched), min(sample // 2, int(batched.sum())), replace=False),
        rng.choice(np.flatnonzero(~batched), min(sample // 2, int((~batched).sum())), replace=False),
    ])
    alone = np.arange(len(chosen))
    value, known = network.simulate_faults(stimulus, lines[chosen], stuck[chosen], alone)
    good, good_known = compact(response, pattern_set.enable)
    for index, fault in enumerate(chosen):
        faulty = Response(value[index].T, known[index].T)
        bad, bad_known = compact(faulty, pattern_set.enable)
        seen = pattern_set.observe & bad_known & (bad != good)
        check(bool(seen.any()) == bool(batched[fault]),
              f"fault on line {lines[fault]} stuck-at {stuck[fault]}: alone {bool(seen.any())}, "
              f"batched {bool(batched[fault])}")
    return (f"{len(chosen)} faults simulated alone and compacted in full agree with "
            f"{int(group.max()) + 1} batched groups ({int(batched.sum())}/{len(batched)} detected)")


# logic bist

def misr_reference(compacted):
    """Signature as the sum of D(c_t) x^(N-1-t) reduced by bit-serial division."""
    from lbist import MISR_FEEDBACK, MISR_W

    poly = (1 << MISR_W) | MISR_FEEDBACK
    dividend = 0
    for bits in compacted:
        spread = sum(((bits >> k) & 1) << (8 * k) for k in range(8))
        dividend = (dividend << 1) ^ spread
    for degree in range(dividend.bit_length() - 1, MISR_W - 1, -1):
        if (dividend >> degree) & 1:
            dividend ^= poly << (degree - MISR_W)
    return dividend


def check_misr(rng, runs=20):
    from lbist import misr_step

    lengths = [0, 1, 63, 64, 65] + rng.integers(1, 700, runs - 5).tolist()
    for length in lengths:
        compacted = rng.integers(0, 256, length).tolist()
        signature = 0
        for bits in compacted:
            signature = misr_step(signature, bits)
        reference = misr_reference(compacted)
        check(signature == reference, f"MISR after {length} updates {signature:016x}, polynomial {reference:016x}")
    return f"{len(lengths)} update sequences of up to {max(lengths)} words equal to the polynomial remainder"


def check_lbist(network, rng, patterns=2):
    from lbist import XInSignature, prpg_inputs, run_lbist

    seed = int(rng.integers(1, 1 << 48))
    inputs = prpg_inputs(seed, 64)
    state = seed
    for step in range(64):
        state = ring_table.ring_step(state, 0)
        expected = np.array([(ring_table.phase_shift(state) >> chain) & 1 for chain in range(NUM_CHAINS)])
        check(np.array_equal(inputs[step], expected), f"prpg shift {step} differs from ring_step and phase_shift")
    unknown = run_lbist(network, seed, patterns)
    initial = rng.integers(0, 2, NUM_FLOPS, dtype=np.uint8)
    known = run_lbist(network, seed, patterns, initial=initial)
    check(unknown.signature == known.signature, "the chain state before the run changed the signature")
    check(unknown.updates == 32 * patterns, f"{unknown.updates} MISR updates for {patterns} patterns")
    check(misr_reference(unknown.compacted) == unknown.signature, "signature differs from the polynomial")
    check(unknown.x_chains.any() and not (unknown.mask & unknown.x_chains).any(), "X chains not blocked")
    try:
        run_lbist(network, seed, patterns, mask=np.ones(NUM_CHAINS, dtype=bool))
    except XInSignature:
        pass
    else:
        raise Failure("X reached the MISR unnoticed with every chain observed")
    return (f"prpg equal to ring_step for 64 shifts, signature {unknown.signature:016x} of seed {seed:012x} "
            f"independent of the initial state, {int(unknown.x_chains.sum())} X chains blocked")


def run(args):
    from capture import CaptureNetwork

    rng = np.random.default_rng(args.seed)
    decomp = Decompressor()
    steps = [
        ("decompressor", lambda: check_decompressor(rng, decomp)),
        ("encoder", lambda: check_encoder(rng, decomp)),
    ]
    with tempfile.TemporaryDirectory() as directory:
        steps.append(("pattern file", lambda: check_pattern_file(rng, directory)))
        networks = {}

        def network(xheavy):
            if xheavy not in networks:
                networks[xheavy] = CaptureNetwork(args.build_dir, xheavy=xheavy)
            return networks[xheavy]

        steps.append(("capture base", lambda: check_capture(network(False), rng)))
        steps.append(("capture x-heavy", lambda: check_capture(network(True), rng)))
        steps.append(("lbist misr", lambda: check_misr(rng)))
        steps.append(("lbist run", lambda: check_lbist(network(False), rng)))
        steps.append(("fault batching", lambda: check_fault_batching(network(False), rng)))
        passed = failed = 0
        for name, step in steps:
            start = time.monotonic()
            try:
                detail = step()
            except Failure as error:
                failed += 1
                print(f"FAIL {name}: {error}")
            else:
                passed += 1
                print(f"ok   {name}: {detail} ({time.monotonic() - start:.1f} s)")
    print(f"selftest: {passed} passed, {failed} failed")
    return 0 if failed == 0 else 1
