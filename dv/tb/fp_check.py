#!/usr/bin/env python3
"""Recomputes the FP atomics that the top-level tests recorded and compares results."""

import argparse
import pathlib
import subprocess
import sys

try:
    import softfloatpy
except ImportError:
    softfloatpy = None

FORMATS = {
    32: {"exponent": 8, "fraction": 23, "nan": 0x7FC00000},
    64: {"exponent": 11, "fraction": 52, "nan": 0x7FF8000000000000},
}


def is_nan(bits, width):
    fmt = FORMATS[width]
    exponent = (bits >> fmt["fraction"]) & ((1 << fmt["exponent"]) - 1)
    return exponent == (1 << fmt["exponent"]) - 1 and bits & ((1 << fmt["fraction"]) - 1) != 0


def softfloat_add(old, operand, width):
    # softfloat keeps NaN payloads, the home returns the canonical NaN
    if width == 32:
        kind, add, size = softfloatpy.Float32, softfloatpy.f32_add, 4
    else:
        kind, add, size = softfloatpy.Float64, softfloatpy.f64_add, 8
    softfloatpy.set_rounding_mode(softfloatpy.RoundingMode.NEAR_EVEN)
    total = add(kind.from_bytes(old.to_bytes(size, "big")),
                kind.from_bytes(operand.to_bytes(size, "big")))
    bits = int.from_bytes(total.to_bytes(), "big")
    return FORMATS[width]["nan"] if is_nan(bits, width) else bits


def order_key(bits, width):
    # numeric order of non-NaN patterns, -0 just below +0
    sign = 1 << (width - 1)
    return (~bits & ((1 << width) - 1)) if bits & sign else bits | sign


def min_max(old, operand, width, take_max):
    if is_nan(old, width) and is_nan(operand, width):
        return FORMATS[width]["nan"]
    if is_nan(old, width):
        return operand
    if is_nan(operand, width):
        return old
    old_less = order_key(old, width) < order_key(operand, width)
    if take_max:
        return operand if old_less else old
    return old if old_less else operand


def check_record(path):
    """Returns (number of operations, list of problems)."""
    if not path.exists():
        return 0, [f"{path.name} is missing"]
    problems = []
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        try:
            op, width = fields[0], int(fields[1])
            old, operand, result = (int(field, 16) for field in fields[2:5])
            if len(fields) not in (5, 6) or width not in FORMATS:
                raise ValueError
            # a line reduction adds the element, e0 to e7 for 64 bits or e0 to e15 for 32
            element = None
            if len(fields) == 6:
                if not fields[5].startswith("e"):
                    raise ValueError
                element = int(fields[5][1:])
                if not 0 <= element < 512 // width:
                    raise ValueError
        except (ValueError, IndexError):
            problems.append(f"line {number} cannot be read: {line!r}")
            continue
        if op == "fadd":
            expected = softfloat_add(old, operand, width)
        elif op in ("fmin", "fmax"):
            expected = min_max(old, operand, width, op == "fmax")
        else:
            problems.append(f"line {number} names operation {op}")
            continue
        count += 1
        if expected != result:
            digits = width // 4
            where = "" if element is None else f" element {element}"
            problems.append(f"line {number}: {op}{width}{where} {old:0{digits}x} "
                            f"{operand:0{digits}x} gave {result:0{digits}x}, expected "
                            f"{expected:0{digits}x}")
    if count == 0 and not problems:
        problems.append(f"{path.name} holds no FP operation")
    return count, problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--bin", required=True)
    parser.add_argument("--logs", required=True)
    parser.add_argument("--known", required=True)
    args = parser.parse_args()

    if softfloatpy is None:
        print("FAIL fp_check (softfloatpy is not installed)")
        return 1
    binary = pathlib.Path(args.bin)
    if not binary.exists():
        print(f"FAIL fp_check (no harness at {binary}, run the top-level tests first)")
        return 1
    listing = subprocess.run([str(binary.resolve()), "+list_fp"], capture_output=True, text=True,
                             check=False)
    names = listing.stdout.split()
    if listing.returncode != 0 or not names:
        print("FAIL fp_check (the harness listed no test with FP records)")
        return 1

    known = set()
    known_file = pathlib.Path(args.known)
    if known_file.exists():
        for line in known_file.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                known.add(line.split()[0])

    unexpected = False
    for name in names:
        count, problems = check_record(pathlib.Path(args.logs) / f"{name}.fp")
        label = f"fp_check.{name}"
        if problems:
            print(f"FAIL {label} ({problems[0]}{', and more' if len(problems) > 1 else ''})")
            for problem in problems[1:8]:
                print(f"    {problem}")
            unexpected = unexpected or label not in known
        else:
            print(f"PASS {label} ({count} operations)")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
