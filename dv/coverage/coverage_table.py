#!/usr/bin/env python3
"""Merges Verilator coverage files and prints line and branch coverage of rtl/ per unit."""

import argparse
import collections
import pathlib
import re
import subprocess
import sys

UNITS = ["common", "dir", "ingress", "hazard", "tracker", "victim", "snoop", "linebuf",
         "amo", "alc", "axi", "ras", "egress", "sync", "lhn_top"]
# folders of rtl/ that hold no unit of their own
SHARED_FOLDERS = {"pkg"}
TARGET = 90.0
POINT = re.compile(r"^C '(.*)' (\d+)$")


def fail(message):
    print(f"coverage: {message}", file=sys.stderr)
    sys.exit(1)


def rtl_path(name, root):
    # unit benches name their sources from their own folder, so cut at the last rtl/
    parts = pathlib.PurePosixPath(name).parts
    for index in range(len(parts) - 1, -1, -1):
        if parts[index] == "rtl":
            relative = pathlib.PurePosixPath(*parts[index:])
            if (root / relative).is_file():
                return str(relative)
    return None


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else pathlib.PurePosixPath(path).stem


def check_units(root):
    """A folder of rtl/ that is not in the table would drop out of the figures unseen
    while no build holds it, so every folder with sources must be a unit."""
    folders = {path.parent.name for path in (root / "rtl").glob("*/*.sv")}
    tops = {path.stem for path in (root / "rtl").glob("*.sv")}
    missing = sorted((folders - SHARED_FOLDERS) | tops)
    missing = [unit for unit in missing if unit not in UNITS]
    if missing:
        fail(f"rtl/ holds units the table does not list: {', '.join(missing)}")


def suite_files(suite):
    binary, _, folder = suite.partition("=")
    try:
        listing = subprocess.run([binary, "+list"], capture_output=True, text=True, check=True)
    except (OSError, subprocess.CalledProcessError) as error:
        fail(f"cannot list the tests of {binary}: {error}")
    names = listing.stdout.split()
    if not names:
        fail(f"{binary} lists no tests")
    return [str(pathlib.Path(folder) / f"{name}.dat") for name in names]


def merge(inputs, merged, tool):
    for name in inputs:
        path = pathlib.Path(name)
        if not path.is_file() or path.stat().st_size == 0:
            fail(f"coverage file {name} is missing or empty")
    merged.parent.mkdir(parents=True, exist_ok=True)
    result = subprocess.run([tool, "--write", str(merged), *inputs], capture_output=True,
                            text=True, check=False)
    if result.returncode != 0 or not merged.is_file():
        fail(f"{tool} could not merge the coverage files: {result.stderr.strip()}")


def read_points(merged, root):
    """Block and branch points of rtl/, summed over instances. A block point keeps the
    source lines it spans."""
    blocks = {}
    branches = collections.defaultdict(int)
    kept = []
    content = merged.read_text(errors="replace").splitlines()
    if not content or not content[0].startswith("# SystemC::Coverage-"):
        fail(f"{merged} has no coverage header")
    for number, text in enumerate(content[1:], 2):
        match = POINT.match(text)
        if not match:
            fail(f"{merged}:{number} does not parse")
        items = [item.split("\x02", 1) for item in match.group(1).split("\x01") if item]
        if any(len(item) != 2 for item in items):
            fail(f"{merged}:{number} does not parse")
        fields = dict(items)
        if not {"f", "l", "page"} <= fields.keys() or not fields["l"].isdigit():
            fail(f"{merged}:{number} lacks a file, line or page field")
        path = rtl_path(fields["f"], root)
        kind = fields["page"].split("/", 1)[0]
        if path is None or kind not in ("v_line", "v_branch"):
            continue
        kept.append(text.replace(f"\x01f\x02{fields['f']}\x01", f"\x01f\x02{path}\x01", 1))
        key = (path, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
        count = int(match.group(2))
        if kind == "v_branch":
            branches[key] += count
            continue
        span = set()
        for item in (fields.get("S") or fields["l"]).split(","):
            first, _, last = item.partition("-")
            if not first.isdigit() or not (last or first).isdigit():
                fail(f"{merged}:{number} has a line span that does not parse")
            span.update(range(int(first), int(last or first) + 1))
        total, lines = blocks.get(key, (0, set()))
        blocks[key] = (total + count, lines | span)
    return blocks, branches, [content[0]] + kept


def source_text(root, path, line, cache):
    if path not in cache:
        cache[path] = (root / path).read_text(errors="replace").splitlines()
    text = cache[path]
    return text[line - 1].strip() if 0 < line <= len(text) else ""


def read_exclusions(name):
    rows = []
    for number, text in enumerate(pathlib.Path(name).read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if (len(fields) != 5 or not re.fullmatch(r"line|branch [a-z_]+", fields[1])
                or not fields[2].isdigit() or not fields[3].strip() or not fields[4].strip()):
            fail(f"{name}:{number} does not parse (file, kind, count, source text, reason)")
        rows.append({"where": f"{name}:{number}", "file": fields[0], "kind": fields[1],
                     "count": int(fields[2]), "text": fields[3].strip()})
    return rows


def hits(value):
    return value[0] if isinstance(value, tuple) else value


def exclude(rows, points, kind, root, cache):
    """Drops the points an exclusion row names, matched by file and source text."""
    excluded = set()
    for row in rows:
        row_kind, _, arm = row["kind"].partition(" ")
        if row_kind != kind:
            continue
        if not (root / row["file"]).is_file():
            fail(f"{row['where']} names {row['file']}, which does not exist")
        matched = {key for key in points if key[0] == row["file"] and (not arm or key[3] == arm)
                   and source_text(root, key[0], key[1], cache) == row["text"]}
        if len(matched) != row["count"]:
            fail(f"{row['where']} expects {row['count']} {kind} points, found {len(matched)}")
        hit = [key for key in matched if hits(points[key]) > 0]
        if hit:
            fail(f"{row['where']} excludes a {kind} that was hit ({hit[0][0]}:{hit[0][1]})")
        excluded |= matched
    return excluded


def lines_of(blocks):
    """Source lines, each hit only when every block point spanning it was hit."""
    lines = {}
    for key, (count, span) in blocks.items():
        for line in span:
            lines[(key[0], line)] = lines.get((key[0], line), True) and count > 0
    return lines


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--merged", required=True)
    parser.add_argument("--annotate", help="folder for verilator_coverage --annotate")
    parser.add_argument("--missed", help="file listing every missed line and branch")
    parser.add_argument("--tool", default="verilator_coverage")
    parser.add_argument("--suite", action="append", default=[],
                        help="BINARY=FOLDER, one coverage file per listed test")
    parser.add_argument("inputs", nargs="*")
    args = parser.parse_args()
    root = pathlib.Path(args.root).resolve()
    merged = pathlib.Path(args.merged)
    check_units(root)

    inputs = list(args.inputs)
    for suite in args.suite:
        inputs += suite_files(suite)
    if not inputs:
        fail("no coverage files given")
    merge(inputs, merged, args.tool)
    blocks, branch_points, kept = read_points(merged, root)
    if args.annotate:
        # the unit benches name their sources from their own folders, so the annotated
        # copy is made from the RTL points with paths from the top of the tree
        rtl_only = merged.with_name(merged.stem + "_rtl.dat")
        rtl_only.write_text("\n".join(kept) + "\n")
        result = subprocess.run([args.tool, "--annotate", args.annotate, "--annotate-min", "1",
                                 str(rtl_only)], capture_output=True, text=True, check=False)
        if result.returncode != 0:
            fail(f"{args.tool} could not annotate the sources: {result.stderr.strip()}")
    rows = read_exclusions(args.exclusions)
    cache = {}
    excluded_blocks = exclude(rows, blocks, "line", root, cache)
    excluded_branches = exclude(rows, branch_points, "branch", root, cache)

    # a line spanned by excluded blocks alone is excluded
    lines = lines_of({key: value for key, value in blocks.items() if key not in excluded_blocks})
    excluded_lines = lines_of({key: blocks[key] for key in excluded_blocks}).keys() - lines.keys()
    table = {unit: [0, 0, 0, 0, 0, 0] for unit in UNITS}
    for path, _ in excluded_lines:
        if unit_of(path) in table:
            table[unit_of(path)][4] += 1
    missed = []
    for (path, line), hit in sorted(lines.items()):
        unit = unit_of(path)
        if unit not in table:
            fail(f"{path} is in no unit of the table")
        table[unit][0] += hit
        table[unit][1] += 1
        if not hit:
            missed.append(f"{path}:{line} line {source_text(root, path, line, cache)}")
    for key, count in sorted(branch_points.items()):
        unit = unit_of(key[0])
        if unit not in table:
            fail(f"{key[0]} is in no unit of the table")
        if key in excluded_branches:
            table[unit][5] += 1
            continue
        table[unit][2] += count > 0
        table[unit][3] += 1
        if not count:
            missed.append(f"{key[0]}:{key[1]} branch {key[3]} "
                          f"{source_text(root, key[0], key[1], cache)}")
    if args.missed:
        pathlib.Path(args.missed).write_text("".join(item + "\n" for item in missed))

    for unit in UNITS:
        if table[unit][1] == 0 or table[unit][3] == 0:
            fail(f"unit {unit} has no line or branch points")
    print(f"{'unit':<10} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6} {'excluded':>9}")
    total = [0] * 6
    results = []
    for unit in UNITS + ["design"]:
        counts = table.get(unit, total)
        if unit != "design":
            total = [a + b for a, b in zip(total, counts)]
        line_pct = percent(counts[0], counts[1])
        branch_pct = percent(counts[2], counts[3])
        print(f"{unit:<10} {counts[0]:>6}/{counts[1]:<6} {line_pct:>6.1f} "
              f"{counts[2]:>6}/{counts[3]:<6} {branch_pct:>6.1f} {counts[4]:>4}/{counts[5]:<4}")
        results.append((unit, line_pct, branch_pct))

    status = 0
    for unit, line_pct, branch_pct in results:
        if line_pct >= TARGET and branch_pct >= TARGET:
            print(f"PASS coverage.{unit}")
        else:
            print(f"FAIL coverage.{unit} (lines {line_pct:.1f}%, branches {branch_pct:.1f}%, "
                  f"target {TARGET:.0f}% of each)")
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
