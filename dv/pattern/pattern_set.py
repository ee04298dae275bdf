"""Core pattern sets: responses, masks, compaction and the pattern file."""
import numpy as np

from decompressor import CHAIN_LENGTH, NUM_CHAINS, NUM_CHANNELS, NUM_INIT, NUM_SHIFT, bits_to_words, words_to_bits

NUM_OUTPUTS = 8
CHAINS_PER_OUTPUT = NUM_CHAINS // NUM_OUTPUTS
WORD_WIDTH = {"stream": 8, "compare": 24}
MASK_WORDS = {"stream": 32, "compare": 11}
CHANNEL_MASK = (1 << NUM_CHANNELS) - 1


class FormatError(ValueError):
    pass


def words_per_pattern(mode, mask_reload):
    return (MASK_WORDS[mode] if mask_reload else 0) + NUM_INIT + NUM_SHIFT


def chain_has_x(response):
    """(patterns x chains) True where any bit of the chain's response is X."""
    known = response.known.reshape(-1, NUM_CHAINS, CHAIN_LENGTH)
    return ~known.all(axis=2)


def compact(response, enable):
    """Compactor outputs for the unload of every response.

    Returns value and known, each (patterns x 8 outputs x 32 shifts). The tail
    during shift j is the flop at position 31 - j.
    """
    value = response.value.reshape(-1, NUM_CHAINS, CHAIN_LENGTH)[:, :, ::-1]
    known = response.known.reshape(-1, NUM_CHAINS, CHAIN_LENGTH)[:, :, ::-1]
    enabled = enable[:, :, None].astype(bool)
    value = (value & enabled).reshape(-1, NUM_OUTPUTS, CHAINS_PER_OUTPUT, NUM_SHIFT)
    unknown = (~known & enabled).reshape(-1, NUM_OUTPUTS, CHAINS_PER_OUTPUT, NUM_SHIFT)
    out_known = ~unknown.any(axis=2)
    out_value = np.bitwise_xor.reduce(value, axis=2) & out_known
    return out_value.astype(np.uint8), out_known


def pack_outputs(bits):
    """8 compactor output bits of one shift to an integer."""
    return int(np.packbits(bits.astype(np.uint8), bitorder="little")[0])


class PatternSet:
    """A pattern set as the core sees it.

    channels holds patterns + 1 rows of channel bits, the last pattern only
    unloads. enable, observe and expected are indexed by the response, whose
    unload happens during the shift words of the next pattern.
    """

    def __init__(self, mode, mask_reload, channels, enable, observe, expected, xheavy=False, wrong=None):
        self.mode = mode
        self.mask_reload = mask_reload
        self.channels = channels
        self.enable = enable
        self.observe = observe
        self.expected = expected
        self.xheavy = xheavy
        self.wrong = wrong if wrong is not None else np.zeros_like(expected)

    @property
    def patterns(self):
        return self.channels.shape[0] - 1

    @classmethod
    def from_response(cls, mode, mask_reload, channels, response, xheavy=False):
        patterns = channels.shape[0] - 1
        if mask_reload:
            enable = ~chain_has_x(response)
        else:
            enable = np.ones((patterns, NUM_CHAINS), dtype=bool)
        value, known = compact(response, enable)
        return cls(mode, mask_reload, channels, enable, known, value, xheavy)

    def add_wrong(self, pattern, shift, bits=None):
        """Flip expected bits of the shift word `shift` of `pattern` (1 to N)."""
        if not 1 <= pattern <= self.patterns or not 0 <= shift < NUM_SHIFT:
            raise ValueError(f"no cared shift word at pattern {pattern} shift {shift}")
        observed = self.observe[pattern - 1, :, shift]
        if bits is None:
            cared = np.flatnonzero(observed)
            if cared.size == 0:
                raise ValueError(f"pattern {pattern} shift {shift} has no cared output bit")
            flip = np.zeros(NUM_OUTPUTS, dtype=bool)
            flip[cared[0]] = True
        else:
            flip = np.array([(bits >> k) & 1 for k in range(NUM_OUTPUTS)], dtype=bool)
            if (flip & ~observed).any() or not flip.any():
                raise ValueError(f"bits {bits:#04x} at pattern {pattern} shift {shift} are not all cared")
        self.wrong[pattern - 1, :, shift] |= flip.astype(np.uint8)

    # file writing

    def words(self):
        """(in, expected out, care) for every word of the core's in stream."""
        width = WORD_WIDTH[self.mode]
        full = (1 << width) - 1
        compare = self.mode == "compare"
        rows = []
        for pattern in range(self.patterns + 1):
            response = pattern - 1
            if self.mask_reload:
                if response < 0:
                    mask = np.ones(NUM_CHAINS, dtype=bool)
                else:
                    mask = self.enable[response]
                padded = np.zeros(MASK_WORDS[self.mode] * width, dtype=np.uint8)
                padded[:NUM_CHAINS] = mask
                for word in range(MASK_WORDS[self.mode]):
                    bits = padded[word * width:(word + 1) * width]
                    value = int.from_bytes(np.packbits(bits, bitorder="little").tobytes(), "little")
                    rows.append((value, 0, full))
            channel_words = bits_to_words(self.channels[pattern])
            for word in range(NUM_INIT):
                rows.append((int(channel_words[word]), 0, full))
            for shift in range(NUM_SHIFT):
                channel = int(channel_words[NUM_INIT + shift])
                if response < 0:
                    compacted, cared, wrong = 0, 0, 0
                else:
                    compacted = pack_outputs(self.expected[response, :, shift])
                    cared = pack_outputs(self.observe[response, :, shift])
                    wrong = pack_outputs(self.wrong[response, :, shift])
                if compare:
                    compare_mask = CHANNEL_MASK & ~cared
                    stimulus = channel | ((compacted ^ wrong) << 8) | (compare_mask << 16)
                    expected_out = compacted | (wrong << 8)
                    care = cared | 0xFFFF00
                else:
                    stimulus = channel
                    expected_out = compacted ^ wrong
                    care = cared
                rows.append((stimulus, expected_out & full, care & full))
        return rows

    def write(self, path, comments=()):
        width = WORD_WIDTH[self.mode]
        digits = width // 4
        lines = [f"# {text}" for text in comments]
        lines.append(f"# capture xheavy {int(self.xheavy)}")
        lines.append(f"# {words_per_pattern(self.mode, self.mask_reload)} words per pattern, "
                     f"{self.patterns + 1} patterns in the file, the last one unloads only")
        for pattern, shift in zip(*np.nonzero(self.wrong.any(axis=1))):
            bits = pack_outputs(self.wrong[pattern, :, shift])
            lines.append(f"# wrong expected pattern {pattern + 1} shift {shift} bits {bits:02x}")
        lines.append(f"mode {self.mode}")
        lines.append(f"mask_reload {int(self.mask_reload)}")
        lines.append(f"patterns {self.patterns}")
        for stimulus, expected_out, care in self.words():
            lines.append(f"w {stimulus:0{digits}x} {expected_out:0{digits}x} {care:0{digits}x}")
        with open(path, "w") as handle:
            handle.write("\n".join(lines) + "\n")

    # file reading

    @classmethod
    def read(cls, path):
        header = {}
        words = []
        xheavy = False
        wrong = []
        with open(path) as handle:
            for number, raw in enumerate(handle, 1):
                line = raw.strip()
                if not line:
                    continue
                if line.startswith("#"):
                    fields = line[1:].split()
                    if fields[:2] == ["capture", "xheavy"] and len(fields) == 3:
                        xheavy = fields[2] == "1"
                    elif fields[:2] == ["wrong", "expected"] and len(fields) == 8:
                        wrong.append((int(fields[3]), int(fields[5]), int(fields[7], 16)))
                    continue
                fields = line.split()
                if fields[0] in ("mode", "mask_reload", "patterns") and len(fields) == 2 and not words:
                    header[fields[0]] = fields[1]
                elif fields[0] == "w" and len(fields) == 4 and len(header) == 3:
                    try:
                        words.append(tuple(int(field, 16) for field in fields[1:]))
                    except ValueError:
                        raise FormatError(f"{path}:{number}: bad hex word") from None
                else:
                    raise FormatError(f"{path}:{number}: cannot parse '{line}'")
        if header.get("mode") not in WORD_WIDTH or header.get("mask_reload") not in ("0", "1"):
            raise FormatError(f"{path}: bad or missing mode or mask_reload")
        mode = header["mode"]
        mask_reload = header["mask_reload"] == "1"
        if not header.get("patterns", "").isdigit() or int(header["patterns"]) < 1:
            raise FormatError(f"{path}: bad or missing pattern count")
        patterns = int(header["patterns"])
        per_pattern = words_per_pattern(mode, mask_reload)
        if len(words) != (patterns + 1) * per_pattern:
            raise FormatError(f"{path}: {len(words)} words, expected {(patterns + 1) * per_pattern}")
        width = WORD_WIDTH[mode]
        if any(value >> width for word in words for value in word):
            raise FormatError(f"{path}: word wider than {width} bits")

        table = np.array(words, dtype=np.int64).reshape(patterns + 1, per_pattern, 3)
        mask_count = MASK_WORDS[mode] if mask_reload else 0
        channel_bytes = (table[:, mask_count:, 0] & CHANNEL_MASK).astype(np.uint8)
        channels = np.array([words_to_bits(row) for row in channel_bytes], dtype=np.uint8)
        return FileContents(mode, mask_reload, xheavy, channels, wrong, table.reshape(-1, 3))


class FileContents:
    def __init__(self, mode, mask_reload, xheavy, channels, wrong, words):
        self.mode = mode
        self.mask_reload = mask_reload
        self.xheavy = xheavy
        self.channels = channels
        self.wrong = wrong
        self.words = words
