"""Flash contents of the field test scheduler: stored packet images, test programs and their manifest."""
import zlib
from pathlib import Path

import numpy as np

SYNC = 0xF4C35A96
TYPE_CONFIG = 1
TYPE_DATA = 2
MODE_STREAM = 1
MODE_COMPARE = 2
COMPARE_BITS = 24
MAX_FRAMES = 255

# command opcodes
OP_END, OP_STREAM, OP_WRITE, OP_CHECK, OP_POLL, OP_WAIT = range(6)
FLAG_BIT = 27
VERDICT_BIT = 26

# network registers, core window relative to tile 0
NET_WIDTH = 0x008
NET_CORE = 0x400
CORE_STATUS = NET_CORE + 0x00
LBIST_CTRL = NET_CORE + 0x08
LBIST_PATTERNS = NET_CORE + 0x0C
LBIST_SEED_LO = NET_CORE + 0x10
LBIST_SEED_HI = NET_CORE + 0x14
LBIST_EXPECTED_LO = NET_CORE + 0x18
LBIST_EXPECTED_HI = NET_CORE + 0x1C
DIAG_CTRL = NET_CORE + 0x28
LBIST_MASK = NET_CORE + 0x60

# CORE_STATUS bits
ST_FAIL = 1 << 0
ST_REFUSED = 1 << 1
ST_OCC_TIMEOUT = 1 << 2
ST_RESTORE_TIMEOUT = 1 << 3
ST_LBIST_REFUSED = 1 << 4
ST_LBIST_DONE = 1 << 5
ST_LBIST_PASS = 1 << 6
ST_OWNER = 3 << 9
ST_WRITE_REFUSED = 1 << 11
ST_STRAY_ACK = 1 << 12
ST_CAPTURE_REFUSED = 1 << 13
ST_TILE_PHASE = 3 << 14

STATUS_CLEAR = (ST_FAIL | ST_REFUSED | ST_OCC_TIMEOUT | ST_RESTORE_TIMEOUT | ST_LBIST_REFUSED | ST_LBIST_DONE
                | ST_WRITE_REFUSED | ST_STRAY_ACK | ST_CAPTURE_REFUSED)
NOT_RUN_BITS = ST_REFUSED | ST_OCC_TIMEOUT | ST_RESTORE_TIMEOUT | ST_STRAY_ACK | ST_CAPTURE_REFUSED
IDLE_BITS = ST_TILE_PHASE | ST_OWNER

# compare field of the stored layout: four shift words in three payload words
FIELD_WIDTH = 96
FRAME_WORDS = 3
SPLIT_FRAMES = 25
FLIP_FRAME = 10
RANDOM_FLIPS = 12

# flash layout
FLASH_WORDS = 1 << 16
PROGRAM_BASE = 0x0000
PROGRAM_STEP = 0x100
IMAGE_BASE = 0x2004
RATE_BASE = 0x10000
RATE_WORDS = 10000
RESET_SEQUENCE_WORDS = 5


# check codes

def header_check(header):
    """CRC-8, polynomial 0x07, over header bits 31:8, bit 31 first."""
    crc = 0
    for bit in range(31, 7, -1):
        feedback = ((crc >> 7) ^ (header >> bit)) & 1
        crc = (crc << 1) & 0xFF
        if feedback:
            crc ^= 0x07
    return crc


def with_check(header):
    return (header & ~0xFF) | header_check(header)


def crc32_words(words):
    """CRC-32, polynomial 0x04C11DB7, initial and final inversion, bit 31 of each word first."""
    crc = 0xFFFFFFFF
    for word in words:
        for bit in range(31, -1, -1):
            feedback = ((crc >> 31) ^ (word >> bit)) & 1
            crc = (crc << 1) & 0xFFFFFFFF
            if feedback:
                crc ^= 0x04C11DB7
    return crc ^ 0xFFFFFFFF


# packets

def config_packet(epoch, records, frame_words):
    header = (TYPE_CONFIG << 29) | (epoch << 25) | (len(records) << 20)
    body = [with_check(header), (frame_words - 1) if records else 0] + list(records)
    return body + [crc32_words(body)]


def data_packet(epoch, frame_words, frames):
    length_field = (frame_words - 1) if frames else 0
    words = [with_check((TYPE_DATA << 29) | (epoch << 25) | (length_field << 16) | (len(frames) << 8))]
    for frame in frames:
        words += list(frame) + [crc32_words(frame)]
    return words


def record(node, mode, reload, offset, width):
    return (node << 27) | (mode << 25) | (int(reload) << 24) | (offset << 8) | width


def compare_frames(shift_words):
    """Payload frames of a 96-bit compare field at offset 0, padded with zero (mask) words."""
    per_frame = FIELD_WIDTH // COMPARE_BITS
    words = list(shift_words) + [0] * (-len(shift_words) % per_frame)
    frames = []
    for first in range(0, len(words), per_frame):
        field = 0
        for k, word in enumerate(words[first:first + per_frame]):
            field |= (word & 0xFFFFFF) << (COMPARE_BITS * k)
        frames.append([(field >> (32 * w)) & 0xFFFFFFFF for w in range(FRAME_WORDS)])
    return frames


def data_packets(epoch, frame_words, frames):
    words = []
    for first in range(0, len(frames), MAX_FRAMES):
        words += data_packet(epoch, frame_words, frames[first:first + MAX_FRAMES])
    return words


class Image:
    def __init__(self, name, words, marks=None):
        self.name = name
        self.words = list(words)
        self.marks = dict(marks or {})
        self.addr = None


def compare_images(shift_words):
    """The images of one tile's compare set, node 0 in every record (programs retarget)."""
    rec = record(0, MODE_COMPARE, True, 0, FIELD_WIDTH)
    frames = compare_frames(shift_words)
    head = [SYNC] + config_packet(1, [rec], FRAME_WORDS)
    release = config_packet(2, [], FRAME_WORDS) + data_packet(2, FRAME_WORDS, [])
    images = {}

    good = head + data_packets(1, FRAME_WORDS, frames) + release
    images["compare"] = Image("compare", good, {"frames": len(frames)})

    # CONFIG record bit 9 (offset bit 1) flipped, found at the CONFIG CRC word
    flipped = list(good)
    flipped[3] ^= 1 << 9
    images["cfg_flip"] = Image("cfg_flip", flipped, {"error": 4})

    # a DATA frame's payload word 1, bit 5 flipped, found at that frame's CRC word
    frame_start = len(head) + 1 + FLIP_FRAME * (FRAME_WORDS + 1)
    flipped = list(good)
    flipped[frame_start + 1] ^= 1 << 5
    images["data_flip"] = Image("data_flip", flipped, {"error": frame_start + FRAME_WORDS})

    # two DATA packets, so a STREAM can be cut between them
    first = head + data_packet(1, FRAME_WORDS, frames[:SPLIT_FRAMES])
    second = data_packets(1, FRAME_WORDS, frames[SPLIT_FRAMES:]) + release
    images["split_a"] = Image("split_a", first)
    images["split_b"] = Image("split_b", second)

    # a second CONFIG that the network rejects (compare width of 20 bits) loses the
    # first one's pending layout, so the DATA packet behind it is stale
    bad = record(0, MODE_COMPARE, True, 0, 20)
    stale = ([SYNC] + config_packet(1, [rec], FRAME_WORDS) + config_packet(3, [bad], FRAME_WORDS)
             + data_packet(1, FRAME_WORDS, frames[:4]) + release)
    images["stale"] = Image("stale", stale)
    return images


def error_word(words):
    """For every word of a valid image, the word at which a flipped bit in it is found.

    A header is checked by its own check code, and every word of a CONFIG body or of a
    DATA frame by the CRC word that closes it.
    """
    found = [None] * len(words)
    index = 0
    while index < len(words):
        word = words[index]
        if word == SYNC:
            index += 1
            continue
        found[index] = index
        if word >> 29 == TYPE_CONFIG:
            end = index + 2 + ((word >> 20) & 0x1F)
            for n in range(index + 1, end + 1):
                found[n] = end
            index = end + 1
        else:
            frames = (word >> 8) & 0xFF
            length = ((word >> 16) & 0x1FF) + 1 if frames else 0
            index += 1
            for _ in range(frames):
                for n in range(index, index + length + 1):
                    found[n] = index + length
                index += length + 1
    return found


def flip_images(good, count, seed=9):
    """Copies of the compare image with one random bit flipped outside the SYNC words."""
    rng = np.random.default_rng(seed)
    found = error_word(good)
    places = [n for n, at in enumerate(found) if at is not None]
    images = []
    for number in range(count):
        word = int(rng.choice(places))
        bit = int(rng.integers(0, 32))
        flipped = list(good)
        flipped[word] ^= 1 << bit
        images.append(Image(f"flip{number}", flipped, {"error": found[word], "flipped": word}))
    return images


def rate_image(words, seed=5):
    """A stream-mode image of exactly `words` words, padded with SYNC words."""
    rng = np.random.default_rng(seed)
    frame_words = 8
    image = [SYNC] + config_packet(1, [record(0, MODE_STREAM, False, 0, 64)], frame_words)
    while True:
        room = words - len(image) - 1
        frames = min(MAX_FRAMES, room // (frame_words + 1))
        if frames < 1:
            break
        payload = [[int(v) for v in rng.integers(0, 1 << 32, frame_words, dtype=np.uint64)] for _ in range(frames)]
        image += data_packet(1, frame_words, payload)
    image += [SYNC] * (words - len(image))
    return Image("rate", image)


# programs

class Program:
    def __init__(self, name):
        self.name = name
        self.words = []
        self.count = 0
        self.index = {}
        self.addr = None

    def _add(self, words, label):
        if label:
            self.index[label] = self.count
        self.words += words
        self.count += 1

    def end(self, label="end"):
        self._add([OP_END << 28], label)

    def stream(self, image, retarget=True, label=None, length=None):
        words = len(image.words) if length is None else length
        self._add([(OP_STREAM << 28) | (int(retarget) << FLAG_BIT) | words, image], label)

    def write(self, addr, value, relative=False, label=None):
        self._add([(OP_WRITE << 28) | (int(relative) << FLAG_BIT) | addr, value], label)

    def check(self, addr, mask, expected, not_run, relative=True, label=None, opcode=OP_CHECK):
        first = (opcode << 28) | (int(relative) << FLAG_BIT) | (int(not_run) << VERDICT_BIT) | addr
        self._add([first, mask, expected], label)

    def poll(self, addr, mask, expected, not_run, relative=True, label=None):
        self.check(addr, mask, expected, not_run, relative, label, OP_POLL)

    def wait(self, ticks, label=None):
        self._add([(OP_WAIT << 28) | ticks], label)

    def resolved(self):
        return [word.addr if isinstance(word, Image) else word for word in self.words]


def clear_status(program):
    program.write(NET_WIDTH, 2, label="width")
    program.write(CORE_STATUS, STATUS_CLEAR, relative=True, label="clear_status")
    program.write(DIAG_CTRL, 1, relative=True, label="clear_diag")


def verdict_checks(program):
    program.poll(CORE_STATUS, IDLE_BITS, 0, not_run=True, label="poll")
    program.check(CORE_STATUS, NOT_RUN_BITS, 0, not_run=True, label="check_not_run")
    program.check(CORE_STATUS, ST_FAIL, 0, not_run=False, label="check_fail")
    program.end()


def compare_program(name, *images):
    program = Program(name)
    clear_status(program)
    for number, image in enumerate(images):
        program.stream(image, label="stream" if number == 0 else f"stream{number + 1}")
    verdict_checks(program)
    return program


def lbist_program(name, case, expected):
    seed, patterns, mask, _ = case
    program = Program(name)
    program.write(CORE_STATUS, STATUS_CLEAR, relative=True)
    program.write(LBIST_PATTERNS, patterns, relative=True)
    program.write(LBIST_SEED_LO, seed & 0xFFFFFFFF, relative=True)
    program.write(LBIST_SEED_HI, seed >> 32, relative=True)
    program.write(LBIST_EXPECTED_LO, expected & 0xFFFFFFFF, relative=True)
    program.write(LBIST_EXPECTED_HI, expected >> 32, relative=True)
    for k in range(8):
        program.write(LBIST_MASK + 4 * k, (mask >> (32 * k)) & 0xFFFFFFFF, relative=True)
    program.write(LBIST_CTRL, 1, relative=True, label="start")
    program.poll(CORE_STATUS, ST_LBIST_DONE, ST_LBIST_DONE, not_run=True, label="poll_done")
    program.poll(CORE_STATUS, IDLE_BITS, 0, not_run=True, label="poll")
    program.check(CORE_STATUS, NOT_RUN_BITS | ST_LBIST_REFUSED, 0, not_run=True, label="check_not_run")
    program.check(CORE_STATUS, ST_LBIST_PASS, ST_LBIST_PASS, not_run=False, label="check_fail")
    program.end()
    return program


def build(shift_words, lbist_case):
    """Images and programs, placed in flash."""
    images = compare_images(shift_words)
    rate = rate_image(RATE_WORDS)
    programs = [
        compare_program("compare", images["compare"]),
        compare_program("cfg_flip", images["cfg_flip"]),
        compare_program("data_flip", images["data_flip"]),
        compare_program("stale", images["stale"]),
        compare_program("split2", images["split_a"], images["split_b"]),
    ]
    split1 = Program("split1")
    clear_status(split1)
    split1.stream(images["split_a"], label="stream", length=len(images["split_a"].words) + len(images["split_b"].words))
    verdict_checks(split1)
    programs.append(split1)
    programs.append(lbist_program("lbist", lbist_case, lbist_case[3]))
    programs.append(lbist_program("lbist_wrong", lbist_case, lbist_case[3] ^ 0x8000000000000001))
    refused = Program("apb_refused")
    refused.write(NET_WIDTH, 3, label="write")
    refused.end()
    programs.append(refused)
    rate_program = Program("rate")
    rate_program.stream(rate, label="stream")
    rate_program.end()
    programs.append(rate_program)

    # split_b must follow split_a, so one STREAM can cover both
    address = IMAGE_BASE
    for name in ("compare", "cfg_flip", "data_flip", "stale", "split_a", "split_b"):
        images[name].addr = address
        address += 4 * len(images[name].words) + 0x40 * (name != "split_a")
    rate.addr = RATE_BASE
    if address > RATE_BASE or RATE_BASE + 4 * len(rate.words) > 4 * FLASH_WORDS:
        raise ValueError("images do not fit the flash layout")
    for number, program in enumerate(programs):
        program.addr = PROGRAM_BASE + number * PROGRAM_STEP
        if len(program.words) * 4 > PROGRAM_STEP or program.addr + PROGRAM_STEP > IMAGE_BASE:
            raise ValueError(f"program {program.name} does not fit its slot")
    images["rate"] = rate
    return images, programs


def place_flips(images, programs):
    """Random flips after the other images, one program each."""
    flips = flip_images(images["compare"].words, RANDOM_FLIPS)
    address = max(image.addr + 4 * len(image.words) for name, image in images.items() if name != "rate") + 0x40
    for image in flips:
        image.addr = address
        address += 4 * len(image.words) + 0x40
        images[image.name] = image
        program = compare_program(image.name, image)
        program.addr = PROGRAM_BASE + len(programs) * PROGRAM_STEP
        programs.append(program)
    if address > RATE_BASE or programs[-1].addr + PROGRAM_STEP > IMAGE_BASE:
        raise ValueError("random flips do not fit the flash layout")


def flash_words(images, programs):
    memory = {}
    for item in list(programs) + list(images.values()):
        words = item.resolved() if isinstance(item, Program) else item.words
        for offset, word in enumerate(words):
            address = item.addr // 4 + offset
            if address in memory:
                raise ValueError(f"{item.name} overlaps another item at word {address:#x}")
            memory[address] = word
    return memory


def write_hex(path, memory, comment):
    lines = [f"// {comment}"]
    previous = None
    for address in sorted(memory):
        if previous is None or address != previous + 1:
            lines.append(f"@{address:x}")
        lines.append(f"{memory[address]:08x}")
        previous = address
    Path(path).write_text("\n".join(lines) + "\n")


def read_lbist_case(path):
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        if fields and fields[0] == "lbist" and len(fields) == 5:
            return int(fields[1], 16), int(fields[2]), int(fields[3], 16), int(fields[4], 16)
    raise ValueError(f"{path}: no lbist case")


def manifest_lines(images, programs, patterns, lbist_case, comment):
    frames = images["compare"].marks["frames"]
    lines = [f"# {comment}", f"patterns {patterns}", f"frames {frames}", f"flip_frame {FLIP_FRAME}",
             f"flips {RANDOM_FLIPS}"]
    for program in programs:
        lines.append(f"prog {program.name} {program.addr:08x}")
        for label, index in sorted(program.index.items(), key=lambda item: item[1]):
            lines.append(f"index {program.name} {label} {index}")
    for image in images.values():
        lines.append(f"image {image.name} {image.addr:08x} {len(image.words)}")
        if "error" in image.marks:
            lines.append(f"error {image.name} {image.addr + 4 * image.marks['error']:08x}")
    # the DATA header behind the first STREAM's packets, counted from the run's first word
    lines.append(f"inject split {RESET_SEQUENCE_WORDS + len(images['split_a'].words)}")
    seed, count, mask, signature = lbist_case
    lines.append(f"lbist {seed:012x} {count} {mask:064x} {signature:016x}")
    return lines


def write_flash(set_path, lbist_path, out, command):
    from decompressor import Decompressor
    from pattern_set import PatternSet

    contents = PatternSet.read(set_path)
    if contents.mode != "compare":
        raise ValueError(f"{set_path}: a compare-mode set is needed")
    patterns = contents.channels.shape[0] - 1
    shift_words = [int(word) for word in contents.words[:, 0]]
    lbist_case = read_lbist_case(lbist_path)
    images, programs = build(shift_words, lbist_case)
    place_flips(images, programs)
    comment = f"generated by dv/pattern/{command}"

    out = Path(out)
    hex_path = out.with_suffix(".hex")
    loads_path = out.with_name(out.stem + "_loads.hex")
    write_hex(hex_path, flash_words(images, programs), comment)
    loads = Decompressor().expand(contents.channels)
    lines = [f"// {comment}"]
    for row in loads:
        value = int.from_bytes(np.packbits(row, bitorder="little").tobytes(), "little")
        lines.append(f"{value:02048x}")
    loads_path.write_text("\n".join(lines) + "\n")
    out.write_text("\n".join(manifest_lines(images, programs, patterns, lbist_case, comment)) + "\n")
    print(f"wrote {hex_path}, {loads_path} and {out}: {len(programs)} programs, {len(images)} images, "
          f"{patterns} patterns of {set_path}")
    return 0


# self-check against independent implementations

def _bitrev(value, width):
    return int(f"{value:0{width}b}"[::-1], 2)


def crc32_reference(words):
    """CRC-32/BZIP2 through zlib's reflected CRC-32 on bit-reversed bytes."""
    data = b"".join(word.to_bytes(4, "big") for word in words)
    flipped = bytes(_bitrev(byte, 8) for byte in data)
    return _bitrev(zlib.crc32(flipped), 32)


def crc8_reference(header):
    """Remainder of (bits 31:8) * x^8 modulo x^8 + x^2 + x + 1, by long division."""
    value = (header >> 8) << 8
    for bit in range(31, 7, -1):
        if (value >> bit) & 1:
            value ^= 0x107 << (bit - 8)
    return value


class SelfCheckError(Exception):
    pass


def require(condition, message):
    if not condition:
        raise SelfCheckError(message)


def parse_image(words):
    """Walks an image, checks every code and CRC independently and collects the compare words.

    Returns (first bad word index or None, compare words, packet kinds).
    """
    index = 0
    shifts = []
    kinds = []
    layout = {}
    while index < len(words):
        word = words[index]
        if word == SYNC:
            kinds.append("sync")
            index += 1
            continue
        if crc8_reference(word) != (word & 0xFF):
            return index, shifts, kinds
        kind = word >> 29
        epoch = (word >> 25) & 0xF
        if kind == TYPE_CONFIG:
            count = (word >> 20) & 0x1F
            body = words[index:index + 2 + count]
            if crc32_reference(body) != words[index + 2 + count]:
                return index + 2 + count, shifts, kinds
            layout[epoch] = [(r >> 8) & 0x3FFF for r in body[2:]] + [(r & 0xFF) for r in body[2:]]
            kinds.append("config")
            index += 3 + count
        elif kind == TYPE_DATA:
            frames = (word >> 8) & 0xFF
            length = ((word >> 16) & 0x1FF) + 1 if frames else 0
            require(epoch in layout, f"DATA epoch {epoch} without a CONFIG")
            index += 1
            for _ in range(frames):
                frame = words[index:index + length]
                if crc32_reference(frame) != words[index + length]:
                    return index + length, shifts, kinds
                field = sum(w << (32 * n) for n, w in enumerate(frame))
                offset, width = layout[epoch][0], layout[epoch][1]
                for k in range(width // COMPARE_BITS):
                    shifts.append((field >> (offset + COMPARE_BITS * k)) & 0xFFFFFF)
                index += length + 1
            kinds.append("data")
        else:
            return index, shifts, kinds
    return None, shifts, kinds


def decode_program(words, images_by_addr):
    commands = []
    index = 0
    while True:
        first = words[index]
        opcode = first >> 28
        size = {OP_END: 1, OP_STREAM: 2, OP_WRITE: 2, OP_CHECK: 3, OP_POLL: 3, OP_WAIT: 1}.get(opcode)
        require(size is not None, f"opcode {opcode} at word {index}")
        commands.append((opcode, words[index:index + size]))
        if opcode == OP_STREAM:
            address = words[index + 1]
            require(address % 4 == 0, "STREAM address not word aligned")
            require(address in images_by_addr, f"STREAM address {address:#x} names no image")
        index += size
        if opcode == OP_END:
            return commands


def selfcheck(seed=3):
    rng = np.random.default_rng(seed)
    words = [int(v) for v in rng.integers(0, 1 << 32, 64, dtype=np.uint64)]
    require(crc32_words([]) == crc32_reference([]), "CRC-32 of nothing")
    for count in (1, 2, 5, 64):
        require(crc32_words(words[:count]) == crc32_reference(words[:count]), f"CRC-32 of {count} words")
    # published check value of CRC-32/BZIP2 over "123456789" (padded to whole words it differs)
    require(crc32_reference_bytes(b"123456789") == 0xFC891918, "CRC-32/BZIP2 check value")
    for word in words + [0xF4C35A96, 0x20000000, 0x40000000]:
        require(header_check(word) == crc8_reference(word), f"check code of {word:#010x}")
    for word in words[:8]:
        require(header_check(word) == _crc8_bytes((word >> 8).to_bytes(3, "big")), "check code byte form")
    require(crc8_reference_bytes(b"123") == _crc8_bytes(b"123"), "CRC-8 byte form")
    require(_crc8_bytes(b"123456789") == 0xF4, "CRC-8/SMBUS check value")

    # images of a synthetic four-pattern set
    patterns = 3
    shift_words = [int(v) for v in rng.integers(0, 1 << 24, (patterns + 1) * 49)]
    case = (0x5EEDC0DE1234, 3, (1 << 256) - 1, 0x0123456789ABCDEF)
    images, programs = build(shift_words, case)
    bad, shifts, kinds = parse_image(images["compare"].words)
    require(bad is None, f"compare image bad at word {bad}")
    require(shifts[:len(shift_words)] == shift_words, "compare words do not come back out of the frames")
    require(all(w == 0 for w in shifts[len(shift_words):]), "padding words are not zero")
    require(kinds == ["sync", "config", "data", "config", "data"], f"compare image packets {kinds}")
    require(images["compare"].marks["frames"] * 4 == len(shifts), "frame count of the compare image")
    for name in ("cfg_flip", "data_flip"):
        bad, _, _ = parse_image(images[name].words)
        require(bad == images[name].marks["error"], f"{name}: first bad word {bad}, marked "
                f"{images[name].marks['error']}")
    joined = images["split_a"].words + images["split_b"].words
    bad, shifts, kinds = parse_image(joined)
    require(bad is None and shifts[:len(shift_words)] == shift_words, "split image")
    boundary = images["split_a"].words
    require(joined[len(boundary)] >> 29 == TYPE_DATA, "the split does not fall on a DATA header")
    bad, _, kinds = parse_image(images["stale"].words)
    require(bad is None and kinds.count("config") == 3, "stale image")
    bad, _, kinds = parse_image(images["rate"].words)
    require(bad is None and len(images["rate"].words) == RATE_WORDS, "rate image")
    place_flips(images, programs)
    for number in range(RANDOM_FLIPS):
        image = images[f"flip{number}"]
        bad, _, _ = parse_image(image.words)
        require(bad == image.marks["error"], f"flip{number}: bit in word {image.marks['flipped']} found at {bad}, "
                f"marked {image.marks['error']}")
    memory = flash_words(images, programs)
    by_addr = {image.addr: image for image in images.values()}
    for program in programs:
        words = [memory[program.addr // 4 + n] for n in range(len(program.words))]
        commands = decode_program(words, by_addr)
        require(len(commands) == program.count, f"{program.name}: {len(commands)} commands decoded")
        for opcode, command in commands:
            if opcode == OP_STREAM:
                length = command[0] & 0xFFFFF
                start = by_addr[command[1]]
                stored = [memory[command[1] // 4 + n] for n in range(length)]
                require(stored[:len(start.words)] == start.words[:length], f"{program.name}: image in flash")
    require(programs[0].index == {"width": 0, "clear_status": 1, "clear_diag": 2, "stream": 3, "poll": 4, "check_not_run": 5, "check_fail": 6,
                                  "end": 7},
            f"compare program indices {programs[0].index}")
    print(f"flash image self-check passed: CRC-32 and check codes against independent forms, "
          f"{len(images)} images parsed, {len(programs)} programs decoded")
    return 0


def crc32_reference_bytes(data):
    flipped = bytes(_bitrev(byte, 8) for byte in data)
    return _bitrev(zlib.crc32(flipped), 32)


def _crc8_bytes(data):
    crc = 0
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = ((crc << 1) ^ 0x07) & 0xFF if crc & 0x80 else (crc << 1) & 0xFF
    return crc


def crc8_reference_bytes(data):
    value = int.from_bytes(data, "big") << 8
    for bit in range(8 * len(data) + 7, 7, -1):
        if (value >> bit) & 1:
            value ^= 0x107 << (bit - 8)
    return value
