#!/usr/bin/env python3
"""Runs every top-level test of one harness binary in parallel and prints the results."""

import argparse
import concurrent.futures
import pathlib
import subprocess
import sys
import zlib


def run_one(binary, test, name, seed, logs, timeout, extra):
    # the random start state is seeded from the test name unless a seed is given, so a
    # rerun is exact
    if seed is None:
        seed = zlib.crc32(name.encode()) % 1000000 + 1
    command = [binary, f"+test={test}", "+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    command += [arg.replace("{name}", name) for arg in extra]
    log = logs / f"{name}.log"
    (logs / f"{name}.fp").unlink(missing_ok=True)
    try:
        with open(log, "w") as out:
            result = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT,
                                    timeout=timeout, check=False)
        code = result.returncode
    except subprocess.TimeoutExpired:
        with open(log, "a") as out:
            out.write(f"\nkilled after {timeout} s\n")
        return name, False
    text = log.read_text(errors="replace").splitlines()
    passed = code == 0 and f"PASS {test}" in text
    return name, passed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--bin", required=True)
    parser.add_argument("--logs", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--only", default="", help="comma-separated test names")
    parser.add_argument("--seeds", default="",
                        help="comma-separated start-state seeds, each test runs once per seed "
                             "as NAME.seedK")
    parser.add_argument("extra", nargs="*", help="more plusargs, {name} is the test name")
    args = parser.parse_args()

    binary = str(pathlib.Path(args.bin).resolve())
    logs = pathlib.Path(args.logs)
    logs.mkdir(parents=True, exist_ok=True)

    listing = subprocess.run([binary, "+list"], capture_output=True, text=True, check=False)
    names = listing.stdout.split()
    if listing.returncode != 0 or not names:
        print("FAIL test-top-list (the harness listed no tests)")
        print("0 passed, 1 failed")
        return 1
    missing = []
    if args.only:
        wanted = args.only.split(",")
        missing = [name for name in wanted if name not in names]
        names = [name for name in names if name in wanted]

    # (result name, test, start-state seed or None for the seed of the name)
    runs = [(name, name, None) for name in names]
    if args.seeds:
        seeds = [int(seed) for seed in args.seeds.split(",")]
        runs = [(f"{name}.seed{index + 1}", name, seed) for name in names
                for index, seed in enumerate(seeds)]

    known = set()
    known_file = pathlib.Path(args.known)
    if known_file.exists():
        for line in known_file.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                known.add(line.split()[0])

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, binary, test, name, seed, logs, args.timeout, args.extra)
                   for name, test, seed in runs]
        results = dict(future.result() for future in futures)

    passed = failed = 0
    unexpected = []
    for name in missing:
        failed += 1
        print(f"FAIL {name} (not a test of this harness)")
        unexpected.append(name)
    names = [name for name, _, _ in runs]
    for name in names:
        if results[name]:
            passed += 1
            print(f"PASS {name}")
            if name in known:
                print(f"note: {name} is listed as a known failure but passed")
        else:
            failed += 1
            print(f"FAIL {name}")
            if name not in known:
                unexpected.append(name)
    for name in names:
        if name == "random_throughput" or name == "random_flips":
            for line in (logs / f"{name}.log").read_text(errors="replace").splitlines():
                if line.startswith("throughput"):
                    print(f"{name}: {line}")
        else:
            # target figures, printed by the tests under their own name
            for line in (logs / f"{name}.log").read_text(errors="replace").splitlines():
                if line.startswith(f"{name}: "):
                    print(line)
    print(f"{passed} passed, {failed} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
