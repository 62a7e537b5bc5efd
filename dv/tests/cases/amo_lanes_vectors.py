#!/usr/bin/env python3
"""Writes the line reduction lane test vectors, the amo_lanes_*.txt files beside it.

Integer and FP min/max results come from the reference below, written from the
Operations, FP rules and Line reductions sections of the interface specification.
FP add results come from softfloatpy (Berkeley SoftFloat, round to nearest even),
with every NaN result replaced by the canonical quiet NaN as the FP rules require.
Run from any folder.
"""

import os
import random
import struct

import softfloatpy

# Lane timing seen from the port: cycles from issue to the result register
ONE_STAGE_LATENCY = 2
FADD_LATENCY = 4
FORWARD_DEPTH = 3
LANES = 4
ELEMENTS = 2 * LANES
SLOTS = 16
TRACKERS = 16  # the layout build has 4-bit tracker numbers

ADD, AND, OR, XOR, SWAP, SMIN, SMAX, UMIN, UMAX, CAS, FADD, FMIN, FMAX = range(13)
INT_OPS = [ADD, AND, OR, XOR, SMIN, SMAX, UMIN, UMAX]
ONE_STAGE_OPS = INT_OPS + [FMIN, FMAX]
REDUCE_OPS = ONE_STAGE_OPS + [FADD]
MASK64 = (1 << 64) - 1
MASK32 = (1 << 32) - 1

HERE = os.path.dirname(os.path.abspath(__file__))
SCRIPT = "dv/tests/cases/" + os.path.basename(__file__)


# FP formats

class Format:
    def __init__(self, width, exp_w, frac_w):
        self.width = width
        self.exp_w = exp_w
        self.frac_w = frac_w
        self.mask = (1 << width) - 1
        self.exp_ones = (1 << exp_w) - 1
        self.bias = (1 << (exp_w - 1)) - 1
        self.nan = (self.exp_ones << frac_w) | (1 << (frac_w - 1))

    def pack(self, sign, exp, frac):
        return (sign << (self.width - 1)) | (exp << self.frac_w) | frac

    def is_nan(self, bits):
        exp = (bits >> self.frac_w) & self.exp_ones
        return exp == self.exp_ones and bits & ((1 << self.frac_w) - 1) != 0

    def to_float(self, bits):
        if self.width == 32:
            return struct.unpack("<f", struct.pack("<I", bits))[0]
        return struct.unpack("<d", struct.pack("<Q", bits))[0]

    def add(self, a, b):
        if self.width == 32:
            x = softfloatpy.Float32.from_bytes(a.to_bytes(4, "big"))
            y = softfloatpy.Float32.from_bytes(b.to_bytes(4, "big"))
            total = int.from_bytes(softfloatpy.f32_add(x, y).to_bytes(), "big")
        else:
            x = softfloatpy.Float64.from_bytes(a.to_bytes(8, "big"))
            y = softfloatpy.Float64.from_bytes(b.to_bytes(8, "big"))
            total = int.from_bytes(softfloatpy.f64_add(x, y).to_bytes(), "big")
        return self.nan if self.is_nan(total) else total

    def minmax(self, old, opnd, want_max):
        if self.is_nan(old) and self.is_nan(opnd):
            return self.nan
        if self.is_nan(old):
            return opnd
        if self.is_nan(opnd):
            return old
        x, y = self.to_float(old), self.to_float(opnd)
        if x == y:
            # equal values differ only as -0 and +0, and -0 is the smaller
            old_less = (old >> (self.width - 1)) == 1 and (opnd >> (self.width - 1)) == 0
        else:
            old_less = x < y
        if want_max:
            return opnd if old_less else old
        return old if old_less else opnd


FP32 = Format(32, 8, 23)
FP64 = Format(64, 11, 52)


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def element_op(op, width, old, opnd):
    """New value of one element, as the scalar atomic of the same code and size."""
    mask = (1 << width) - 1
    if op == ADD:
        return (old + opnd) & mask
    if op == AND:
        return old & opnd
    if op == OR:
        return old | opnd
    if op == XOR:
        return old ^ opnd
    if op in (SMIN, SMAX):
        old_less = signed(old, width) < signed(opnd, width)
        return old if old_less == (op == SMIN) else opnd
    if op in (UMIN, UMAX):
        old_less = old < opnd
        return old if old_less == (op == UMIN) else opnd
    fmt = FP64 if width == 64 else FP32
    if op == FADD:
        return fmt.add(old, opnd)
    if op in (FMIN, FMAX):
        return fmt.minmax(old, opnd, op == FMAX)
    raise ValueError("not a reduction code: %d" % op)


def written_words(op, size64, half):
    """Words of the beat that the op writes (word_valid)."""
    if op == FADD and not size64:
        return [2 * half, 2 * half + 1]
    return list(range(LANES))


def execute(op, size64, half, select, old, operand):
    """Result words and word_valid bits of one op on the forwarded old words."""
    valid = written_words(op, size64, half)
    words = []
    for lane in range(LANES):
        if lane not in valid:
            words.append(old[lane])
            continue
        if size64:
            new = element_op(op, 64, old[lane], operand[lane])
            # a 64-bit element has the same select on both halves
            words.append(new if select >> (2 * lane) & 1 else old[lane])
        else:
            word = 0
            for side in range(2):
                element = 2 * lane + side
                old_e = (old[lane] >> (32 * side)) & MASK32
                opnd_e = (operand[lane] >> (32 * side)) & MASK32
                new_e = element_op(op, 32, old_e, opnd_e) if select >> element & 1 else old_e
                word |= new_e << (32 * side)
            words.append(word)
    word_valid = sum(1 << lane for lane in valid)
    return words, word_valid


# Cycle schedule, as the line cache drives the lanes

class Schedule:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.rows = []
        self.results = {}  # result cycle -> (slot, beat, word_valid, words)
        self.fadd_results = set()  # result cycles of FP adds
        self.fadd_writes = {}  # (slot, beat, word) -> issue cycle of the last FP add on it
        self.memory = {}  # (slot, beat, word) -> word as the line cache holds it
        self.last_issue = -1
        self.reset_end = 0

    @staticmethod
    def latency(op):
        return FADD_LATENCY if op == FADD else ONE_STAGE_LATENCY

    def blocked(self, cycle):
        """The short-block flag: a one-stage op issued now would meet an FP add."""
        return cycle + ONE_STAGE_LATENCY in self.fadd_results

    def can_issue(self, cycle, op, size64, half, slot, beat):
        if cycle <= self.last_issue or cycle < self.reset_end:
            return False
        if cycle + self.latency(op) in self.results:
            return False
        if op != FADD and self.blocked(cycle):
            return False
        for lane in written_words(op, size64, half):
            issued = self.fadd_writes.get((slot, beat, lane))
            if issued is not None and cycle - issued < FADD_LATENCY - 1:
                return False
        return True

    def next_free(self, cycle, op, size64=1, half=0, slot=0, beat=0):
        cycle = max(cycle, self.last_issue + 1, self.reset_end)
        while not self.can_issue(cycle, op, size64, half, slot, beat):
            cycle += 1
        return cycle

    def forwarded(self, cycle, slot, beat, lane):
        """Youngest result that an op issued in this cycle takes for this word."""
        for depth in range(FORWARD_DEPTH):
            entry = self.results.get(cycle + 1 - depth)
            if entry is not None and entry[0] == slot and entry[1] == beat and \
                    entry[2] >> lane & 1:
                return entry[3][lane]
        return None

    def stored(self, slot, beat, lane):
        key = (slot, beat, lane)
        if key not in self.memory:
            self.memory[key] = self.rng.getrandbits(64)
        return self.memory[key]

    def issue(self, cycle, op, size64, half, slot, beat, operand, select=0xFF, old=None,
              last=None):
        """Issues one op. A word without a forwarding match is read from the line cache,
        or given as old (a line newly brought into the slot). A word with a match
        carries garbage on the port, which the lanes must ignore."""
        assert self.can_issue(cycle, op, size64, half, slot, beat), (cycle, op, slot, beat)
        if size64:
            # both halves of a 64-bit element carry the same select
            pairs = [(select >> (2 * lane)) & 1 for lane in range(LANES)]
            select = sum(bit * (3 << (2 * lane)) for lane, bit in enumerate(pairs))
        port_old, seen_old = [], []
        written = written_words(op, size64, half)
        for lane in range(LANES):
            match = self.forwarded(cycle, slot, beat, lane)
            if match is not None:
                port_old.append(self.rng.getrandbits(64))
                seen_old.append(match)
                if lane in written:
                    # the issue rules keep the forwarded word current
                    assert match == self.memory[(slot, beat, lane)], (cycle, slot, beat, lane)
            else:
                if old is not None:
                    self.memory[(slot, beat, lane)] = old[lane]
                value = self.stored(slot, beat, lane)
                port_old.append(value)
                seen_old.append(value)
        words, word_valid = execute(op, size64, half, select, seen_old, operand)
        result_cycle = cycle + self.latency(op)
        self.results[result_cycle] = (slot, beat, word_valid, words)
        for lane in written:
            self.memory[(slot, beat, lane)] = words[lane]
        if op == FADD:
            self.fadd_results.add(result_cycle)
            for lane in written:
                self.fadd_writes[(slot, beat, lane)] = cycle
        self.last_issue = cycle
        trk = self.rng.randrange(TRACKERS)
        if last is None:
            last = self.rng.getrandbits(1)
        self.rows.append(["op", cycle, trk, slot, op, size64, beat, half, last, select] +
                         port_old + list(operand) + [result_cycle, word_valid] + words)

    def reset(self, cycle, length):
        """Reset from cycle on for length cycles. Results still in flight are lost, and
        so are the line cache's copies of their words."""
        assert cycle > self.last_issue
        for row in self.rows:
            if row[0] == "op" and row[18] >= cycle:
                row[18] = -1
        self.results = {c: r for c, r in self.results.items() if c < cycle}
        self.fadd_results = {c for c in self.fadd_results if c < cycle}
        self.fadd_writes = {}
        self.memory = {}
        self.reset_end = cycle + length
        self.last_issue = self.reset_end - 1
        self.rows.append(["reset", cycle, length])


def format_row(row):
    if row[0] == "reset":
        return "reset %d %d" % (row[1], row[2])
    head = "op %d %x %x %x %d %d %d %d %02x" % tuple(row[1:10])
    old = " ".join("%016x" % word for word in row[10:14])
    operand = " ".join("%016x" % word for word in row[14:18])
    result = "%d %x " % (row[18], row[19]) + " ".join("%016x" % word for word in row[20:24])
    return " ".join([head, old, operand, result])


def write_vectors(name, schedule, what):
    path = os.path.join(HERE, "amo_lanes_%s.txt" % name)
    with open(path, "w") as out:
        out.write("# generated by %s, do not edit: %s\n" % (SCRIPT, what))
        out.write("# op cycle trk slot opcode size64 beat half last select old0..3 operand0..3"
                  " | result_cycle word_valid word0..3; reset cycle length\n")
        for row in schedule.rows:
            out.write(format_row(row) + "\n")
    return path


# Value sets

INT_EDGES_64 = [0, 1, 2, MASK64, MASK64 - 1, (1 << 63) - 1, 1 << 63, (1 << 63) + 1,
                0xFFFFFFFF, 0x100000000, 0x7FFFFFFF, 0x80000000]
INT_EDGES_32 = [0, 1, 2, MASK32, MASK32 - 1, 0x7FFFFFFF, 0x80000000, 0x80000001]


def fp_edges(fmt):
    frac_ones = (1 << fmt.frac_w) - 1
    values = []
    for sign in (0, 1):
        values += [
            fmt.pack(sign, 0, 0),  # zero
            fmt.pack(sign, 0, 1),  # smallest subnormal
            fmt.pack(sign, 0, frac_ones),  # largest subnormal
            fmt.pack(sign, 1, 0),  # smallest normal
            fmt.pack(sign, fmt.bias, 0),  # one
            fmt.pack(sign, fmt.bias, 1),  # one plus an ulp
            fmt.pack(sign, fmt.bias - 1, frac_ones),  # one minus half an ulp
            fmt.pack(sign, fmt.exp_ones - 1, frac_ones),  # largest finite
            fmt.pack(sign, fmt.exp_ones, 0),  # infinity
            fmt.pack(sign, fmt.exp_ones, 1 << (fmt.frac_w - 1)),  # quiet NaN
            fmt.pack(sign, fmt.exp_ones, 1),  # signaling NaN
            fmt.pack(sign, fmt.exp_ones, frac_ones),  # quiet NaN with payload
        ]
    return values


def random_fp(rng, fmt):
    kind = rng.random()
    if kind < 0.4:
        return rng.getrandbits(fmt.width)
    if kind < 0.5:
        return rng.choice(fp_edges(fmt))
    exp = rng.choice([0, 1, 2, rng.randrange(fmt.exp_ones), fmt.exp_ones - 2, fmt.exp_ones - 1])
    return fmt.pack(rng.getrandbits(1), exp, rng.getrandbits(fmt.frac_w))


def close_pair(rng, fmt):
    """Operands a few exponents apart, often of opposite sign, for cancellation."""
    exp = rng.randrange(fmt.exp_ones)
    other = max(0, min(fmt.exp_ones - 1, exp + rng.randint(-3, 3)))
    a = fmt.pack(rng.getrandbits(1), exp, rng.getrandbits(fmt.frac_w))
    b = fmt.pack(rng.getrandbits(1), other, rng.getrandbits(fmt.frac_w))
    if rng.random() < 0.3:
        b = (a ^ (1 << (fmt.width - 1))) ^ rng.getrandbits(rng.randint(1, 6))
    return a, b


def tie_pair(rng, fmt):
    """A half-ulp addend, exactly a tie or just off, or one that goes to sticky."""
    precision = fmt.frac_w + 1
    exp = rng.randrange(3 * precision + 2, fmt.exp_ones - 1)
    a = fmt.pack(rng.getrandbits(1), exp, rng.getrandbits(fmt.frac_w))
    tail = rng.choice([0, 0, 1, rng.getrandbits(fmt.frac_w)])
    shift = rng.choice([precision, precision, precision + 1, precision + 5, 3 * precision])
    return a, fmt.pack(rng.getrandbits(1), exp - shift, tail)


def subnormal_pair(rng, fmt):
    return tuple(fmt.pack(rng.getrandbits(1), rng.choice([0, 0, 1, 2]),
                          rng.getrandbits(fmt.frac_w)) for _ in range(2))


def overflow_pair(rng, fmt):
    sign = rng.getrandbits(1)
    a = fmt.pack(sign, fmt.exp_ones - 1, rng.getrandbits(fmt.frac_w))
    b = fmt.pack(sign, fmt.exp_ones - rng.randint(1, fmt.frac_w + 3), rng.getrandbits(fmt.frac_w))
    return a, b


def fp_pairs(rng, fmt, count):
    """Every pair of corner values, then ties, subnormals, overflows, cancellations and
    random values."""
    pairs = [(a, b) for a in fp_edges(fmt) for b in fp_edges(fmt)]
    makers = [tie_pair, subnormal_pair, overflow_pair, close_pair]
    for index in range(count):
        if index % 2:
            pairs.append((random_fp(rng, fmt), random_fp(rng, fmt)))
        else:
            pairs.append(makers[(index // 2) % len(makers)](rng, fmt))
    return pairs


def int_pairs(rng, width, count):
    edges = INT_EDGES_64 if width == 64 else INT_EDGES_32
    pairs = [(a, b) for a in edges for b in edges]
    for _ in range(count):
        a = rng.getrandbits(width)
        b = a if rng.random() < 0.2 else rng.getrandbits(width)
        if rng.random() < 0.2:
            # equal but for the sign bit, for signed against unsigned order
            b = a ^ (1 << (width - 1))
        pairs.append((a, b))
    return pairs


def pack_elements(elements, size64):
    """Beat words from a list of element values (4 of 64 bits or 8 of 32 bits)."""
    if size64:
        return list(elements)
    return [elements[2 * lane] | (elements[2 * lane + 1] << 32) for lane in range(LANES)]


def random_select(rng):
    kind = rng.random()
    if kind < 0.6:
        return 0xFF
    if kind < 0.65:
        return 0
    return rng.getrandbits(ELEMENTS)


class Stream:
    """Independent ops, one per cycle where the rules allow. The slot and beat rotate, so
    no op finds a result of another in the forwarding window."""

    def __init__(self, sched):
        self.sched = sched
        self.cycle = 0
        self.count = 0

    def issue(self, op, size64, half, old, operand, select=0xFF):
        slot = self.count % SLOTS
        beat = (self.count // SLOTS) % 2
        self.cycle = self.sched.next_free(self.cycle, op, size64, half, slot, beat)
        assert all(self.sched.forwarded(self.cycle, slot, beat, lane) is None
                   for lane in range(LANES))
        self.sched.issue(self.cycle, op, size64, half, slot, beat, operand, select, old=old)
        self.count += 1


def fill_beats(stream, op, size64, pairs, select_maker, half_maker=None):
    """Packs operand pairs into beats, one element of each pair per element of a beat."""
    rng = stream.sched.rng
    per_beat = LANES if size64 else ELEMENTS
    if op == FADD and not size64:
        per_beat = LANES  # half a beat
    index = 0
    while index < len(pairs):
        chunk = pairs[index:index + per_beat]
        index += per_beat
        while len(chunk) < per_beat:
            chunk.append(rng.choice(pairs))
        if op == FADD and not size64:
            half = half_maker() if half_maker else rng.getrandbits(1)
            olds = [rng.getrandbits(32) for _ in range(ELEMENTS)]
            opnds = [rng.getrandbits(32) for _ in range(ELEMENTS)]
            for position, (a, b) in enumerate(chunk):
                olds[4 * half + position] = a
                opnds[4 * half + position] = b
        else:
            half = rng.getrandbits(1)
            olds = [a for a, _ in chunk]
            opnds = [b for _, b in chunk]
        stream.issue(op, size64, half, pack_elements(olds, size64),
                     pack_elements(opnds, size64), select_maker())


# Tests

def build_int(seed):
    sched = Schedule(seed)
    rng = sched.rng
    stream = Stream(sched)
    for op in INT_OPS:
        for size64 in (0, 1):
            width = 64 if size64 else 32
            pairs = int_pairs(rng, width, 400)
            fill_beats(stream, op, size64, pairs, lambda: 0xFF)
    return sched


def build_fminmax(seed):
    sched = Schedule(seed)
    rng = sched.rng
    stream = Stream(sched)
    for op in (FMIN, FMAX):
        for size64 in (0, 1):
            fmt = FP64 if size64 else FP32
            fill_beats(stream, op, size64, fp_pairs(rng, fmt, 800), lambda: 0xFF)
    return sched


def build_fadd(seed, fmt, count):
    sched = Schedule(seed)
    rng = sched.rng
    stream = Stream(sched)
    size64 = int(fmt.width == 64)
    fill_beats(stream, FADD, size64, fp_pairs(rng, fmt, count), lambda: 0xFF)
    return sched


def build_select(seed):
    """Every op and size with random and edge selects, and every select of one beat."""
    sched = Schedule(seed)
    rng = sched.rng
    stream = Stream(sched)
    for op in REDUCE_OPS:
        for size64 in (0, 1):
            width = 64 if size64 else 32
            fmt = FP64 if size64 else FP32
            if op in INT_OPS:
                pairs = int_pairs(rng, width, 60)
            else:
                pairs = fp_pairs(rng, fmt, 60)
            fill_beats(stream, op, size64, pairs, lambda: random_select(rng) if
                       rng.random() < 0.5 else rng.getrandbits(ELEMENTS))
    for select in range(1 << ELEMENTS):
        op = rng.choice(REDUCE_OPS)
        size64 = rng.getrandbits(1)
        half = rng.getrandbits(1)
        stream.issue(op, size64, half, [rng.getrandbits(64) for _ in range(LANES)],
                     [rng.getrandbits(64) for _ in range(LANES)], select)
    return sched


def random_op(rng, fadd_share=0.3):
    if rng.random() < fadd_share:
        return FADD
    return rng.choice(ONE_STAGE_OPS)


def small_operand(rng, op, size64):
    """Operands that keep chains of FP adds finite and changing."""
    if op != FADD:
        return [rng.getrandbits(64) for _ in range(LANES)]
    fmt = FP64 if size64 else FP32
    elements = [fmt.pack(rng.getrandbits(1), fmt.bias - rng.randint(0, 20),
                         rng.getrandbits(fmt.frac_w)) for _ in range(LANES if size64 else ELEMENTS)]
    return pack_elements(elements, size64)


def build_forward(seed):
    sched = Schedule(seed)
    rng = sched.rng
    cycle = 0
    slot, beat = 5, 1

    # a producer then a consumer on the same beat, at distances 1 to 4 after the
    # producer's first allowed consumer, for every pair of latencies
    for producer in ONE_STAGE_OPS + [FADD]:
        for consumer in ONE_STAGE_OPS + [FADD]:
            for distance in (1, 2, 3, 4):
                for size64 in (0, 1):
                    gap = distance + (FADD_LATENCY - ONE_STAGE_LATENCY if producer == FADD else 0)
                    half = rng.getrandbits(1)
                    cycle = sched.next_free(cycle + 5, producer, size64, half, slot, beat)
                    sched.issue(cycle, producer, size64, half, slot, beat,
                                small_operand(rng, producer, size64), random_select(rng))
                    target = cycle + gap
                    assert sched.can_issue(target, consumer, size64, half, slot, beat), \
                        (producer, consumer, distance)
                    sched.issue(target, consumer, size64, half, slot, beat,
                                small_operand(rng, consumer, size64), random_select(rng))
                    cycle = target

    # exact distances 1 to 4 between dependent one-stage ops, and FP adds on one word
    # at distances 3 to 6, on back-to-back beats of one line
    for distance in (1, 2, 3, 4):
        for _ in range(20):
            op = rng.choice(ONE_STAGE_OPS)
            size64 = rng.getrandbits(1)
            cycle = sched.next_free(cycle + 4, op, size64, 0, slot, beat)
            for step in range(4):
                sched.issue(cycle, op, size64, 0, slot, beat, small_operand(rng, op, size64))
                cycle += distance
                op = rng.choice(ONE_STAGE_OPS)
                assert sched.can_issue(cycle, op, size64, 0, slot, beat)
    for distance in (3, 4, 5, 6):
        for size64 in (0, 1):
            for _ in range(10):
                cycle = sched.next_free(cycle + 6, FADD, size64, 0, slot, beat)
                for step in range(4):
                    sched.issue(cycle, FADD, size64, 0, slot, beat,
                                small_operand(rng, FADD, size64), random_select(rng))
                    cycle += distance
                    assert sched.can_issue(cycle, FADD, size64, 0, slot, beat)

    # lines of reductions back to back: FP64 adds at one beat a cycle, FP32 adds at half
    # a beat, then integer ops on the same line, so words come from several entries
    for _ in range(60):
        line_slot = rng.randrange(SLOTS)
        for op in (FADD, FADD, rng.choice(ONE_STAGE_OPS), FADD):
            size64 = rng.getrandbits(1)
            steps = [(b, h) for b in (0, 1) for h in (0, 1)] if op == FADD and not size64 \
                else [(0, 0), (1, 0)]
            for line_beat, half in steps:
                cycle = sched.next_free(cycle, op, size64, half, line_slot, line_beat)
                sched.issue(cycle, op, size64, half, line_slot, line_beat,
                            small_operand(rng, op, size64), random_select(rng),
                            last=int((line_beat, half) == steps[-1]))
        cycle += rng.randint(0, 5)

    # youngest first: several results on few words, with other slots and beats between
    for _ in range(150):
        for _ in range(6):
            op = random_op(rng)
            size64 = rng.getrandbits(1)
            half = rng.getrandbits(1)
            op_slot = rng.choice([slot, slot, 6])
            op_beat = rng.choice([beat, beat, 0])
            cycle = sched.next_free(cycle, op, size64, half, op_slot, op_beat)
            sched.issue(cycle, op, size64, half, op_slot, op_beat,
                        small_operand(rng, op, size64), random_select(rng))
        cycle += rng.randint(0, 4)

    # beyond the window: a new line in the slot gives new old words, which must win
    for _ in range(100):
        op = rng.choice(ONE_STAGE_OPS)
        cycle = sched.next_free(cycle, op, 1, 0, slot, beat)
        sched.issue(cycle, op, 1, 0, slot, beat, small_operand(rng, op, 1))
        cycle = sched.next_free(cycle + ONE_STAGE_LATENCY + FORWARD_DEPTH - 1, ADD, 1, 0, slot,
                                beat)
        assert all(sched.forwarded(cycle, slot, beat, lane) is None for lane in range(LANES))
        sched.issue(cycle, ADD, 1, 0, slot, beat, small_operand(rng, ADD, 1),
                    old=[rng.getrandbits(64) for _ in range(LANES)])

    # random traffic on few lines, one op per cycle where the rules allow
    issued = 0
    while issued < 2000:
        op = random_op(rng)
        size64 = rng.getrandbits(1)
        half = rng.getrandbits(1)
        op_slot = rng.choice([slot, 6, 7])
        op_beat = rng.getrandbits(1)
        if sched.can_issue(cycle, op, size64, half, op_slot, op_beat):
            sched.issue(cycle, op, size64, half, op_slot, op_beat,
                        small_operand(rng, op, size64), random_select(rng))
            issued += 1
        cycle += 1 if rng.random() < 0.85 else rng.randint(2, 5)
    return sched


def build_short_block(seed):
    """FP adds with one-stage ops tried in every cycle after them. The schedule honours
    the flag, and the testbench checks the flag against the result cycles."""
    sched = Schedule(seed)
    rng = sched.rng
    cycle = 0
    for offset in range(1, 6):
        for size64 in (0, 1):
            for _ in range(20):
                cycle = sched.next_free(cycle + 6, FADD, size64, 0, 1, 0)
                sched.issue(cycle, FADD, size64, 0, 1, 0, small_operand(rng, FADD, size64))
                target = cycle + offset
                op = rng.choice(ONE_STAGE_OPS)
                if sched.blocked(target):
                    # the op waits a cycle, behind the FP add's result
                    assert offset == FADD_LATENCY - ONE_STAGE_LATENCY
                    target += 1
                sched.issue(target, op, 1, 0, 2, 0, small_operand(rng, op, 1))
                cycle = target
    # FP adds every cycle with one-stage ops wherever the flag allows
    for _ in range(2000):
        op = random_op(rng, 0.6)
        size64 = rng.getrandbits(1)
        half = rng.getrandbits(1)
        op_slot = rng.randrange(SLOTS)
        op_beat = rng.getrandbits(1)
        if sched.can_issue(cycle, op, size64, half, op_slot, op_beat):
            sched.issue(cycle, op, size64, half, op_slot, op_beat,
                        small_operand(rng, op, size64), random_select(rng))
        cycle += 1
    return sched


def build_reset(seed):
    sched = Schedule(seed)
    rng = sched.rng
    cycle = 0
    slot, beat = 9, 0
    for length in (1, 2, 5):
        for _ in range(15):
            # results in flight at the reset, FP adds among them
            for op in (ADD, FADD, XOR, FADD, FMAX):
                size64 = rng.getrandbits(1)
                cycle = sched.next_free(cycle, op, size64, 0, slot, beat)
                sched.issue(cycle, op, size64, 0, slot, beat, small_operand(rng, op, size64),
                            random_select(rng))
                cycle += 1
            sched.reset(sched.last_issue + rng.randint(1, 3), length)
            # an op in the first cycle after reset, on a word whose result was lost
            cycle = sched.reset_end
            op = random_op(rng, 0.5)
            size64 = rng.getrandbits(1)
            sched.issue(cycle, op, size64, 0, slot, beat, small_operand(rng, op, size64),
                        random_select(rng), old=[rng.getrandbits(64) for _ in range(LANES)])
            for _ in range(4):
                op = random_op(rng)
                cycle = sched.next_free(cycle, op, 1, 0, slot, beat)
                sched.issue(cycle, op, 1, 0, slot, beat, small_operand(rng, op, 1))
            cycle += FADD_LATENCY + 2
    return sched


def main():
    tests = [
        ("int", build_int(1), "integer operations, both sizes"),
        ("fminmax", build_fminmax(2), "FP min and max, both sizes"),
        ("fadd64", build_fadd(3, FP64, 3000), "FP64 add"),
        ("fadd32", build_fadd(4, FP32, 3000), "FP32 add by halves"),
        ("select", build_select(5), "element selects"),
        ("forward", build_forward(6), "forwarding and issue rate"),
        ("short_block", build_short_block(7), "short-block rule"),
        ("reset", build_reset(8), "reset with ops in flight"),
    ]
    for name, sched, what in tests:
        path = write_vectors(name, sched, what)
        print("%s: %d rows" % (os.path.basename(path), len(sched.rows)))


if __name__ == "__main__":
    main()
