#!/usr/bin/env python3
"""Writes the atomic ALU test vectors.

Integer, CAS and FP min/max results come from the reference below, written from the
Atomics section of the interface specification. FP add results come from
softfloatpy (Berkeley SoftFloat, RISC-V NaN rules, round to nearest even).
Run from any folder; the files are written next to this script.
"""

import os
import random
import struct

import softfloatpy

ALU_FWD_DEPTH = 3
TAGS = 128
OWNERS = 32  # the layout build has 5-bit home IDs

ADD, AND, OR, XOR, SWAP, SMIN, SMAX, UMIN, UMAX, CAS, FADD, FMIN, FMAX = range(13)
INT_OPS = [ADD, AND, OR, XOR, SWAP, SMIN, SMAX, UMIN, UMAX, CAS]
STATUS_OK, STATUS_ERROR = 0, 1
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
        self.nan = (self.exp_ones << frac_w) | (1 << (frac_w - 1))

    def pack(self, sign, exp, frac):
        return (sign << (self.width - 1)) | (exp << self.frac_w) | frac

    def fields(self, bits):
        return bits >> (self.width - 1), (bits >> self.frac_w) & self.exp_ones, \
            bits & ((1 << self.frac_w) - 1)

    def is_nan(self, bits):
        _, exp, frac = self.fields(bits)
        return exp == self.exp_ones and frac != 0

    def to_float(self, bits):
        if self.width == 32:
            return struct.unpack("<f", struct.pack("<I", bits))[0]
        return struct.unpack("<d", struct.pack("<Q", bits))[0]

    def add(self, a, b):
        if self.width == 32:
            x = softfloatpy.Float32.from_bytes(a.to_bytes(4, "big"))
            y = softfloatpy.Float32.from_bytes(b.to_bytes(4, "big"))
            return int.from_bytes(softfloatpy.f32_add(x, y).to_bytes(), "big")
        x = softfloatpy.Float64.from_bytes(a.to_bytes(8, "big"))
        y = softfloatpy.Float64.from_bytes(b.to_bytes(8, "big"))
        return int.from_bytes(softfloatpy.f64_add(x, y).to_bytes(), "big")

    def minmax(self, old, opnd, want_max):
        # one NaN gives the other operand, two give the canonical NaN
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


# Reference of one operation on an old word that is already forwarded

def execute(op, size64, upper, operand, compare, old, poison):
    """Returns (word, result, write, status)."""
    width = 64 if size64 else 32
    mask = MASK64 if size64 else MASK32
    shift = 0 if size64 or not upper else 32
    old_value = (old >> shift) & mask
    opnd = operand & mask
    cmp = compare & mask

    if poison or op > FMAX:
        return old, 0, 0, STATUS_ERROR

    write = 1
    if op == ADD:
        new = (old_value + opnd) & mask
    elif op == AND:
        new = old_value & opnd
    elif op == OR:
        new = old_value | opnd
    elif op == XOR:
        new = old_value ^ opnd
    elif op == SWAP:
        new = opnd
    elif op in (SMIN, SMAX):
        old_less = signed(old_value, width) < signed(opnd, width)
        new = old_value if old_less == (op == SMIN) else opnd
    elif op in (UMIN, UMAX):
        old_less = old_value < opnd
        new = old_value if old_less == (op == UMIN) else opnd
    elif op == CAS:
        write = int(old_value == cmp)
        new = opnd if write else old_value
    else:
        fmt = FP64 if size64 else FP32
        if op == FADD:
            new = fmt.add(old_value, opnd)
        else:
            new = fmt.minmax(old_value, opnd, op == FMAX)

    word = (old & ~(mask << shift) & MASK64) | (new << shift)
    return word, old_value, write, STATUS_OK


# Cycle schedule with the ALU's forwarding window, as the line cache drives it

class Schedule:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.rows = []
        self.results = {}  # result cycle -> (tag, word, poison)
        self.busy = set()  # result cycles taken
        self.fadd_issue = {}  # tag -> issue cycle of its last FP add
        self.memory = {}  # tag -> (word, poison) as the cache RAM holds it
        self.last_issue = -1
        self.reset_end = 0

    @staticmethod
    def latency(op):
        return 3 if op == FADD else 1

    def can_issue(self, cycle, op, tag):
        if cycle <= self.last_issue or cycle < self.reset_end:
            return False
        if cycle + self.latency(op) in self.busy:
            return False
        fadd = self.fadd_issue.get(tag)
        if fadd is not None and cycle - fadd in (1, 2):
            return False
        return True

    def forwarded(self, cycle, tag):
        for depth in range(ALU_FWD_DEPTH):
            entry = self.results.get(cycle - depth)
            if entry is not None and entry[0] == tag:
                return entry
        return None

    def issue(self, cycle, op, size64, upper, tag, operand, compare, old=None, poison=None):
        """Issues one operation. Without a forwarding match the old word is the
        memory value unless one is given (a line newly installed in the slot). With a
        match the old word on the port is garbage that the ALU must ignore."""
        assert self.can_issue(cycle, op, tag), (cycle, op, tag)
        match = self.forwarded(cycle, tag)
        if match is not None:
            true_old, true_poison = match[1], match[2]
            port_old = self.rng.getrandbits(64) if old is None else old
            port_poison = self.rng.getrandbits(1) if poison is None else poison
        else:
            stored = self.memory.get(tag, (self.rng.getrandbits(64), 0))
            true_old = stored[0] if old is None else old
            true_poison = stored[1] if poison is None else poison
            port_old, port_poison = true_old, true_poison
        word, result, write, status = execute(op, size64, upper, operand, compare, true_old,
                                              true_poison)
        result_cycle = cycle + self.latency(op)
        self.busy.add(result_cycle)
        self.results[result_cycle] = (tag, word, true_poison)
        self.memory[tag] = (word, true_poison)
        if op == FADD:
            self.fadd_issue[tag] = cycle
        self.last_issue = cycle
        owner = self.rng.randrange(OWNERS)
        self.rows.append((cycle, ["op", cycle, op, size64, upper, tag, owner, operand, compare,
                                  port_old, port_poison, result_cycle, word, result, write,
                                  status]))

    def reset(self, cycle, length):
        """Reset from cycle on for length cycles. Results still in flight are lost."""
        assert cycle > self.last_issue
        for result_cycle in [c for c in self.results if c >= cycle]:
            del self.results[result_cycle]
            self.busy.discard(result_cycle)
        # operations whose result was still in flight give none (result cycle -1), and
        # the tests give the old word explicitly after a reset
        for _, row in self.rows:
            if row[0] == "op" and row[11] >= cycle:
                row[11] = -1
        self.results = {}
        self.fadd_issue = {}
        self.reset_end = cycle + length
        self.last_issue = self.reset_end - 1
        self.rows.append((cycle, ["reset", cycle, length]))

    def next_free(self, cycle, op, tag):
        while not self.can_issue(cycle, op, tag):
            cycle += 1
        return cycle


def format_row(row):
    assert all(field >= 0 for field in row[2:11] + row[12:]), row
    if row[0] == "reset":
        return "reset %d %d" % (row[1], row[2])
    kind, cycle, op, size64, upper, tag, owner, operand, compare, old, poison, result_cycle, \
        word, result, write, status = row
    return "op %d %x %d %d %x %x %016x %016x %016x %d %d %016x %016x %d %d" % (
        cycle, op, size64, upper, tag, owner, operand, compare, old, poison, result_cycle,
        word, result, write, status)


def write_vectors(name, schedule, what):
    path = os.path.join(HERE, "amo_alu_%s.txt" % name)
    with open(path, "w") as out:
        out.write("# generated by %s, do not edit: %s\n" % (SCRIPT, what))
        out.write("# op cycle opcode size64 upper tag owner operand compare old old_poison"
                  " | result_cycle word result write status; reset cycle length\n")
        for _, row in schedule.rows:
            out.write(format_row(row) + "\n")
    return path


# Value sets

INT_EDGES_64 = [0, 1, 2, MASK64, MASK64 - 1, (1 << 63) - 1, 1 << 63, (1 << 63) + 1,
                0xFFFFFFFF, 0x100000000, 0x7FFFFFFF, 0x80000000]
INT_EDGES_32 = [0, 1, 2, MASK32, MASK32 - 1, 0x7FFFFFFF, 0x80000000, 0x80000001]


def fp_edges(fmt):
    frac_ones = (1 << fmt.frac_w) - 1
    bias = (1 << (fmt.exp_w - 1)) - 1
    values = []
    for sign in (0, 1):
        values += [
            fmt.pack(sign, 0, 0),  # zero
            fmt.pack(sign, 0, 1),  # smallest subnormal
            fmt.pack(sign, 0, frac_ones),  # largest subnormal
            fmt.pack(sign, 1, 0),  # smallest normal
            fmt.pack(sign, bias, 0),  # one
            fmt.pack(sign, bias, 1),  # one plus an ulp
            fmt.pack(sign, bias - 1, frac_ones),  # one minus half an ulp
            fmt.pack(sign, fmt.exp_ones - 1, frac_ones),  # largest finite
            fmt.pack(sign, fmt.exp_ones, 0),  # infinity
            fmt.pack(sign, fmt.exp_ones, 1 << (fmt.frac_w - 1)),  # quiet NaN
            fmt.pack(sign, fmt.exp_ones, 1),  # signaling NaN
            fmt.pack(sign, fmt.exp_ones, frac_ones),  # quiet NaN with payload
        ]
    return values


def place(rng, value, size64, upper):
    """Old word with the value in its lane and random bits in the other half."""
    if size64:
        return value
    other = rng.getrandbits(32)
    return (value << 32) | other if upper else (other << 32) | value


def lane_operand(rng, value, size64):
    """Operand or compare with random bits above a 32-bit value, which the ALU ignores."""
    return value if size64 else (rng.getrandbits(32) << 32) | value


def lanes(rng):
    """Both halves for 32 bits and 64 bits, with upper random for 64."""
    return [(0, 0), (0, 1), (1, rng.getrandbits(1))]


# Tests

def build_int(seed):
    sched = Schedule(seed)
    rng = sched.rng
    cycle = 0
    count = 0

    def one(op, size64, upper, old_value, opnd, cmp_value):
        nonlocal cycle, count
        tag = count % TAGS
        old = place(rng, old_value, size64, upper)
        cycle = sched.next_free(cycle, op, tag)
        sched.issue(cycle, op, size64, upper, tag, lane_operand(rng, opnd, size64),
                    lane_operand(rng, cmp_value, size64), old=old, poison=0)
        count += 1

    for op in INT_OPS:
        for size64, upper in lanes(rng):
            edges = INT_EDGES_64 if size64 else INT_EDGES_32
            for old_value in edges:
                for opnd in edges:
                    if op == CAS:
                        # hit, and a miss by one bit
                        one(op, size64, upper, old_value, opnd, old_value)
                        miss = old_value ^ (1 << rng.randrange(64 if size64 else 32))
                        one(op, size64, upper, old_value, opnd, miss)
                    else:
                        one(op, size64, upper, old_value, opnd, rng.getrandbits(64))

    for _ in range(3000):
        op = rng.choice(INT_OPS)
        size64, upper = rng.choice(lanes(rng))
        width = 64 if size64 else 32
        old_value = rng.getrandbits(width)
        opnd = rng.getrandbits(width)
        if rng.random() < 0.3:
            opnd = old_value  # equal operands for min and max
        cmp_value = old_value if rng.random() < 0.5 else rng.getrandbits(width)
        one(op, size64, upper, old_value, opnd, cmp_value)
    return sched


def random_fp(rng, fmt):
    kind = rng.random()
    if kind < 0.5:
        return rng.getrandbits(fmt.width)
    exp = rng.choice([0, 1, 2, rng.randrange(fmt.exp_ones), fmt.exp_ones - 2, fmt.exp_ones - 1])
    return fmt.pack(rng.getrandbits(1), exp, rng.getrandbits(fmt.frac_w))


def close_pair(rng, fmt):
    """Operands a few exponents apart, often of opposite sign, for cancellation."""
    exp = rng.randrange(fmt.exp_ones)
    other = max(0, min(fmt.exp_ones - 1, exp + rng.randint(-3, 3)))
    a = fmt.pack(rng.getrandbits(1), exp, rng.getrandbits(fmt.frac_w))
    b = fmt.pack(rng.getrandbits(1), other, rng.getrandbits(fmt.frac_w))
    if rng.random() < 0.3:
        # differ in the last few bits only
        b = (a ^ (1 << (fmt.width - 1))) ^ rng.getrandbits(rng.randint(1, 6))
    return a, b


def tie_pairs(rng, fmt):
    """A half-ulp addend below an even or odd significand, exactly a tie or just off."""
    pairs = []
    precision = fmt.frac_w + 1
    for _ in range(200):
        exp = rng.randrange(precision + 1, fmt.exp_ones - 1)
        frac = rng.getrandbits(fmt.frac_w)
        a = fmt.pack(rng.getrandbits(1), exp, frac)
        sign_b = rng.getrandbits(1)
        tail = rng.choice([0, 0, 1, rng.getrandbits(fmt.frac_w)])
        b = fmt.pack(sign_b, exp - precision, tail)
        pairs.append((a, b))
        # also a quarter-ulp and a distant addend, which go to sticky
        shift = min(exp - 1, rng.choice([precision + 1, precision + 5, 3 * precision]))
        pairs.append((a, fmt.pack(sign_b, exp - shift, tail)))
    return pairs


def subnormal_pairs(rng, fmt):
    pairs = []
    for _ in range(300):
        a = fmt.pack(rng.getrandbits(1), rng.choice([0, 0, 1, 2]), rng.getrandbits(fmt.frac_w))
        b = fmt.pack(rng.getrandbits(1), rng.choice([0, 0, 1, 2]), rng.getrandbits(fmt.frac_w))
        pairs.append((a, b))
    return pairs


def overflow_pairs(rng, fmt):
    pairs = []
    for _ in range(100):
        sign = rng.getrandbits(1)
        a = fmt.pack(sign, fmt.exp_ones - 1, rng.getrandbits(fmt.frac_w))
        b = fmt.pack(sign, fmt.exp_ones - rng.randint(1, fmt.frac_w + 3),
                     rng.getrandbits(fmt.frac_w))
        pairs.append((a, b))
    return pairs


def build_fadd(seed, fmt, random_count):
    sched = Schedule(seed)
    rng = sched.rng
    size64 = int(fmt.width == 64)
    pairs = [(a, b) for a in fp_edges(fmt) for b in fp_edges(fmt)]
    pairs += tie_pairs(rng, fmt)
    pairs += subnormal_pairs(rng, fmt)
    pairs += overflow_pairs(rng, fmt)
    pairs += [close_pair(rng, fmt) for _ in range(1000)]
    pairs += [(random_fp(rng, fmt), random_fp(rng, fmt)) for _ in range(random_count)]
    cycle = 0
    for count, (a, b) in enumerate(pairs):
        upper = rng.getrandbits(1)
        tag = count % TAGS
        cycle = sched.next_free(cycle, FADD, tag)
        sched.issue(cycle, FADD, size64, upper, tag, lane_operand(rng, b, size64),
                    rng.getrandbits(64), old=place(rng, a, size64, upper), poison=0)
    return sched


def build_fminmax(seed):
    sched = Schedule(seed)
    rng = sched.rng
    cycle = 0
    count = 0
    for fmt in (FP32, FP64):
        size64 = int(fmt.width == 64)
        pairs = [(a, b) for a in fp_edges(fmt) for b in fp_edges(fmt)]
        pairs += [close_pair(rng, fmt) for _ in range(300)]
        pairs += [(random_fp(rng, fmt), random_fp(rng, fmt)) for _ in range(700)]
        for a, b in pairs:
            for op in (FMIN, FMAX):
                upper = rng.getrandbits(1)
                tag = count % TAGS
                cycle = sched.next_free(cycle, op, tag)
                sched.issue(cycle, op, size64, upper, tag, lane_operand(rng, b, size64),
                            rng.getrandbits(64), old=place(rng, a, size64, upper), poison=0)
                count += 1
    return sched


def random_operation(rng):
    op = rng.choice(INT_OPS + [FADD, FADD, FMIN, FMAX])
    size64, upper = rng.choice([(0, 0), (0, 1), (1, 0), (1, 1)])
    width = 64 if size64 else 32
    operand = rng.getrandbits(64)
    if op == FADD:
        fmt = FP64 if size64 else FP32
        operand = lane_operand(rng, random_fp(rng, fmt) & fmt.mask, size64)
        if rng.random() < 0.5:
            # small addends keep a chain of FP adds finite and changing
            operand = lane_operand(rng, fmt.pack(rng.getrandbits(1), (1 << (fmt.exp_w - 1)) -
                                                 rng.randint(0, 4), rng.getrandbits(fmt.frac_w)),
                                   size64)
    compare = rng.getrandbits(64)
    return op, size64, upper, operand, compare, width


def build_forward(seed):
    sched = Schedule(seed)
    rng = sched.rng
    cycle = 0
    hot = 5

    # dependent chains on one word at each history depth
    for gap in (1, 2, 3, 4):
        for op in INT_OPS + [FMIN, FMAX]:
            for size64, upper in [(0, 0), (0, 1), (1, 0)]:
                for _ in range(6):
                    operand = rng.getrandbits(64)
                    compare = rng.getrandbits(64)
                    cycle = sched.next_free(cycle, op, hot)
                    if op == CAS and rng.random() < 0.5:
                        # compare with the current value, forwarded or from memory
                        match = sched.forwarded(cycle, hot)
                        word = match[1] if match is not None else sched.memory[hot][0]
                        value = word if size64 else (word >> (32 * upper)) & MASK32
                        compare = lane_operand(rng, value, size64)
                    sched.issue(cycle, op, size64, upper, hot, operand, compare)
                    cycle += gap

    # FP add chains, three cycles apart, with integer steps in between on other words
    for size64 in (0, 1):
        fmt = FP64 if size64 else FP32
        one = fmt.pack(0, (1 << (fmt.exp_w - 1)) - 1, 0)
        sched.issue(sched.next_free(cycle, SWAP, hot), SWAP, size64, 0, hot, one, 0)
        cycle = sched.last_issue + 1
        for step in range(40):
            cycle = sched.next_free(cycle, FADD, hot)
            addend = fmt.pack(step & 1, (1 << (fmt.exp_w - 1)) - 1 - rng.randint(0, 30),
                              rng.getrandbits(fmt.frac_w))
            sched.issue(cycle, FADD, size64, 0, hot, addend, 0)
            other = cycle + 1
            for _ in range(2):
                tag = rng.randrange(TAGS)
                if tag != hot and sched.can_issue(other, ADD, tag):
                    sched.issue(other, ADD, size64, 0, tag, rng.getrandbits(64), 0)
                other += 1
            cycle += 3

    # integer step right after an FP add result, and FP add right after an integer step
    for size64 in (0, 1):
        for _ in range(30):
            cycle = sched.next_free(cycle, FADD, hot)
            sched.issue(cycle, FADD, size64, 1, hot, rng.getrandbits(64), 0)
            cycle = sched.next_free(cycle + 3, XOR, hot)
            sched.issue(cycle, XOR, size64, 1, hot, rng.getrandbits(64), 0)
            cycle = sched.next_free(cycle + 1, FADD, hot)
            sched.issue(cycle, FADD, size64, 1, hot, rng.getrandbits(64), 0)
            cycle += 3

    # the youngest of several matching entries wins, with other words in between
    for _ in range(200):
        tags = [hot, hot + 1, hot + 2]
        for position in range(6):
            tag = rng.choice(tags)
            op, size64, upper, operand, compare, _ = random_operation(rng)
            if op == FADD:
                op = ADD
            cycle = sched.next_free(cycle, op, tag)
            sched.issue(cycle, op, size64, upper, tag, operand, compare)
        cycle += rng.randint(0, 4)

    # beyond the window: a new line in the slot gives a new old word, which must win
    for _ in range(100):
        cycle = sched.next_free(cycle, ADD, hot)
        sched.issue(cycle, ADD, 1, 0, hot, rng.getrandbits(64), 0)
        # the result leaves the last history entry after three cycles
        cycle += 4
        sched.issue(sched.next_free(cycle, ADD, hot), ADD, 1, 0, hot, rng.getrandbits(64), 0,
                    old=rng.getrandbits(64), poison=0)
        cycle = sched.last_issue + 1

    # random traffic on few words, one operation per cycle where the rules allow
    tags = [hot, hot + 1, hot + 2, hot + 3, 100]
    issued = 0
    while issued < 4000:
        op, size64, upper, operand, compare, _ = random_operation(rng)
        tag = rng.choice(tags)
        if rng.random() < 0.1:
            old = rng.getrandbits(64) if sched.forwarded(cycle, tag) is None else None
        else:
            old = None
        if sched.can_issue(cycle, op, tag):
            sched.issue(cycle, op, size64, upper, tag, operand, compare, old=old,
                        poison=None if old is None else 0)
            issued += 1
        cycle += 1 if rng.random() < 0.8 else rng.randint(2, 5)
    return sched


def build_errors(seed):
    sched = Schedule(seed)
    rng = sched.rng
    cycle = 0
    count = 0

    # undefined opcodes, clean and poisoned
    for op in (13, 14, 15):
        for size64, upper in [(0, 0), (0, 1), (1, 0)]:
            for poison in (0, 1, 0):
                tag = count % TAGS
                cycle = sched.next_free(cycle, op, tag)
                sched.issue(cycle, op, size64, upper, tag, rng.getrandbits(64),
                            rng.getrandbits(64), old=rng.getrandbits(64), poison=poison)
                count += 1

    # poisoned old word for every operation
    for op in list(range(13)):
        for size64, upper in [(0, 0), (0, 1), (1, 0)]:
            tag = count % TAGS
            cycle = sched.next_free(cycle, op, tag)
            sched.issue(cycle, op, size64, upper, tag, rng.getrandbits(64), rng.getrandbits(64),
                        old=rng.getrandbits(64), poison=1)
            count += 1

    # poison forwarded at each depth, then a new clean line in the slot
    hot = 9
    for gap in (1, 2, 3):
        for op in list(range(16)):
            cycle = sched.next_free(cycle + 4, ADD, hot)
            sched.issue(cycle, ADD, 1, 0, hot, rng.getrandbits(64), 0,
                        old=rng.getrandbits(64), poison=1)
            cycle = sched.next_free(cycle + gap, op, hot)
            sched.issue(cycle, op, rng.getrandbits(1), rng.getrandbits(1), hot,
                        rng.getrandbits(64), rng.getrandbits(64), poison=0
                        if sched.forwarded(cycle, hot) is None else None)
            cycle = sched.next_free(cycle + 4, ADD, hot)
            sched.issue(cycle, ADD, 1, 0, hot, rng.getrandbits(64), 0,
                        old=rng.getrandbits(64), poison=0)

    # a clean result forwarded over a poisoned port value, and an FP add on poison
    for _ in range(30):
        cycle = sched.next_free(cycle + 4, SWAP, hot)
        sched.issue(cycle, SWAP, 1, 0, hot, rng.getrandbits(64), 0,
                    old=rng.getrandbits(64), poison=0)
        cycle = sched.next_free(cycle + 1, ADD, hot)
        sched.issue(cycle, ADD, 1, 0, hot, rng.getrandbits(64), 0, poison=1)
        cycle = sched.next_free(cycle + 4, FADD, hot)
        sched.issue(cycle, FADD, rng.getrandbits(1), 0, hot, rng.getrandbits(64), 0,
                    old=rng.getrandbits(64), poison=1)
        cycle = sched.next_free(cycle + 3, ADD, hot)
        sched.issue(cycle, ADD, 1, 0, hot, rng.getrandbits(64), 0)
    return sched


def build_reset(seed):
    sched = Schedule(seed)
    rng = sched.rng
    cycle = 0
    hot = 17
    for length in (1, 2, 5):
        for _ in range(10):
            # results in flight at the reset, an FP add among them
            cycle = sched.next_free(cycle, ADD, hot)
            sched.issue(cycle, ADD, 1, 0, hot, rng.getrandbits(64), 0)
            cycle = sched.next_free(cycle + 1, FADD, hot + 1)
            sched.issue(cycle, FADD, 1, 0, hot + 1, rng.getrandbits(64), 0)
            cycle = sched.next_free(cycle + 1, XOR, hot)
            sched.issue(cycle, XOR, 1, 0, hot, rng.getrandbits(64), 0)
            sched.reset(cycle + rng.randint(1, 2), length)
            cycle = sched.reset_end
            # the history is empty after reset, so the port value is used
            for tag in (hot, hot + 1):
                cycle = sched.next_free(cycle, ADD, tag)
                sched.issue(cycle, ADD, 1, 0, tag, rng.getrandbits(64), 0,
                            old=rng.getrandbits(64), poison=0)
            cycle += 4
    return sched


def main():
    tests = [
        ("int", build_int(1), "integer operations and compare-and-swap"),
        ("fminmax", build_fminmax(2), "FP min and max"),
        ("fadd32", build_fadd(3, FP32, 3000), "FP32 add"),
        ("fadd64", build_fadd(4, FP64, 3000), "FP64 add"),
        ("forward", build_forward(5), "forwarding and throughput"),
        ("errors", build_errors(6), "undefined opcodes and poison"),
        ("reset", build_reset(7), "reset with results in flight"),
    ]
    for name, sched, what in tests:
        path = write_vectors(name, sched, what)
        print("%s: %d rows" % (os.path.basename(path), len(sched.rows)))


if __name__ == "__main__":
    main()
