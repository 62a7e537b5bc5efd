#!/usr/bin/env python3
"""Plants the faults of several top-level mutant rows in one copy of the tree, each
behind a run-time choice, so that one model build serves all of them.

For each row the expression that holds the row's fault is found in slang's syntax tree
of the file: the largest expression around the changed token that is still part of one
expression (it stops at an assignment, a statement, a port connection, an argument, an
index or a ternary's condition, all of which bind looser than any operator). That
expression E is written as

    ((lhn_mutant_pkg::selected == ID) ? (E with the row's fault) : (E))

so that with +mutant=ID the copy computes exactly what the row's one-line mutant
computes, and with any other value the unmutated design. Several rows in one expression
chain their choices. No line is added or removed, so every other line keeps its number.

A row is left to the one-mutant-per-build flow, with its reason in the refusal file,
when its line is gone, when the change is not within the file's tokens or not inside an
expression, or when the copy does not elaborate with the choice in place (a constant
context such as a parameter, a generate condition or a width). The caller elaborates
the copy and passes the lines of the errors back with --refuse-lines.

Usage: schemata.py --rows SELECTED_TSV --ids ID,... --tree COPY --original TREE
         --done DONE_TSV [--refuse-lines FILE]
"""

import argparse
import json
import os
import subprocess
import sys
import tempfile


def read_rows(path, ids):
    rows = {}
    with open(path) as table:
        for line in table:
            fields = line.rstrip("\n").split("\t")
            if len(fields) >= 8 and fields[0] in ids:
                rows[fields[0]] = {"id": fields[0], "file": fields[2], "line": int(fields[3]),
                                   "old": fields[5], "new": fields[6]}
    return rows


class Node:
    __slots__ = ("kind", "parent", "start", "end", "token")

    def __init__(self, kind, parent, token=False):
        self.kind = kind
        self.parent = parent
        self.start = None
        self.end = None
        self.token = token


def is_token(value):
    return isinstance(value, dict) and "text" in value and not any(
        key != "trivia" and isinstance(item, (dict, list)) for key, item in value.items())


def flatten(path):
    """Tokens of a file as Node objects with their text spans, from slang's syntax tree.
    Returns None if the tree does not give back the file's text exactly."""
    result = subprocess.run(["slang", "--parse-only", "-q", "--cst-json", "-",
                             "--cst-json-mode", "full", path],
                            capture_output=True, text=True, check=False)
    if result.returncode != 0:
        return None
    tree = json.loads(result.stdout)
    pieces = []
    offset = 0
    tokens = []

    def add_trivia(trivia):
        nonlocal offset
        for item in trivia:
            if "text" in item:
                pieces.append(item["text"])
                offset += len(item["text"])
            else:
                # a directive's trivia holds its own syntax
                walk(item, None)

    def walk(value, parent):
        nonlocal offset
        if isinstance(value, list):
            for item in value:
                walk(item, parent)
            return
        if not isinstance(value, dict):
            return
        if is_token(value):
            add_trivia(value.get("trivia", []))
            node = Node(value.get("kind", ""), parent, token=True)
            node.start = offset
            pieces.append(value["text"])
            offset += len(value["text"])
            node.end = offset
            if parent is not None:
                tokens.append(node)
                up = parent
                while up is not None:
                    if up.start is None:
                        up.start = node.start
                    up.end = node.end
                    up = up.parent
            return
        node = Node(value.get("kind", ""), parent) if parent is not None or "kind" in value else None
        for key, item in value.items():
            if key in ("kind", "trivia"):
                continue
            walk(item, node)

    for syntax_tree in tree.get("syntaxTrees", []):
        walk(syntax_tree.get("root", {}), Node("Root", None))
    with open(path) as source:
        text = source.read()
    if "".join(pieces) != text:
        return None
    return text, tokens


def is_expression(kind):
    if "Assignment" in kind:
        return False
    return kind.endswith("Expression") or kind in ("IdentifierName", "IdentifierSelectName",
                                                   "ScopedName", "SystemName")


def find_line(lines, number, old):
    best = 0
    distance = 0
    for index, line in enumerate(lines, start=1):
        if line == old:
            gap = abs(index - number)
            if not best or gap < distance:
                best, distance = index, gap
    return best


def plan_row(row, text, tokens):
    """The expression span of a row and its text with the row's fault, or a reason."""
    lines = text.split("\n")
    found = find_line(lines, row["line"], row["old"])
    if not found:
        return None, "line gone"
    old, new = row["old"], row["new"]
    prefix = 0
    while prefix < min(len(old), len(new)) and old[prefix] == new[prefix]:
        prefix += 1
    suffix = 0
    while (suffix < min(len(old), len(new)) - prefix
           and old[len(old) - 1 - suffix] == new[len(new) - 1 - suffix]):
        suffix += 1
    line_start = sum(len(line) + 1 for line in lines[:found - 1])
    begin = line_start + prefix
    end = line_start + len(old) - suffix
    replacement = new[prefix:len(new) - suffix]
    # the tokens the change touches, widened to whole tokens; text added between two
    # characters (> to >=) belongs to the token it extends
    if end > begin:
        touched = [token for token in tokens if token.start < end and token.end > begin]
    else:
        touched = [token for token in tokens if token.start < begin <= token.end][:1]
    if not touched or begin < touched[0].start or end > touched[-1].end:
        return None, "change not within tokens"
    # the expression that holds every touched token
    chains = []
    for token in touched:
        chain = []
        up = token.parent
        while up is not None:
            chain.append(up)
            up = up.parent
        chains.append(chain)
    common = next((node for node in chains[0] if all(node in chain for chain in chains)), None)
    if common is None or not is_expression(common.kind):
        return None, "change not inside an expression"
    while common.parent is not None and is_expression(common.parent.kind):
        common = common.parent
    span = (common.start, common.end)
    # The faulty expression goes on one line, so that no line of the file moves: the
    # space and comments between its tokens become one space each.
    inside = [token for token in tokens if span[0] <= token.start and token.end <= span[1]]
    first, last = inside.index(touched[0]), inside.index(touched[-1])
    changed = (text[touched[0].start:begin] + replacement + text[end:touched[-1].end])
    pieces = []
    for index, token in enumerate(inside):
        if first < index <= last:
            continue
        if index and token.start > inside[index - 1].end:
            pieces.append(" ")
        pieces.append(changed if index == first else text[token.start:token.end])
    mutated = "".join(pieces)

    # The row's one-line mutant must hold the same expression as one whole expression
    # of its own syntax tree, with the same tokens, or the choice would not compute
    # what the mutant computes.
    mutant_text = "\n".join(lines[:found - 1] + [new] + lines[found:])
    mutant_span = (span[0], span[1] + len(new) - len(old))
    with tempfile.NamedTemporaryFile("w", suffix=".sv", delete=False) as scratch:
        scratch.write(mutant_text)
    try:
        flat = flatten(scratch.name)
    finally:
        os.unlink(scratch.name)
    if flat is None:
        return None, "mutant not parsed back exactly"
    _, mutant_tokens = flat
    starting = next((token for token in mutant_tokens if token.start == mutant_span[0]), None)
    whole = None
    up = starting.parent if starting else None
    while up is not None and up.start == mutant_span[0]:
        if (up.end == mutant_span[1] and is_expression(up.kind)
                and not (up.parent and is_expression(up.parent.kind))):
            whole = up
        up = up.parent
    if whole is None:
        return None, "the mutant's expression has other bounds"
    mutant_inside = "".join(mutant_text[token.start:token.end] for token in mutant_tokens
                            if mutant_span[0] <= token.start and token.end <= mutant_span[1])
    if mutant_inside.replace(" ", "") != mutated.replace(" ", ""):
        return None, "the mutant's expression has other tokens"
    return (span, mutated, found), None


def guard(row_id):
    return f"(lhn_mutant_pkg::selected == {int(row_id)})"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rows", required=True)
    parser.add_argument("--ids", required=True)
    parser.add_argument("--tree", required=True)
    parser.add_argument("--original", required=True)
    parser.add_argument("--done", required=True)
    parser.add_argument("--refuse-lines", default="")
    args = parser.parse_args()

    ids = [row_id for row_id in args.ids.split(",") if row_id]
    rows = read_rows(args.rows, set(ids))
    # file:line of elaboration errors found in an earlier pass; a row whose expression
    # covers one of them is refused
    bad_lines = set()
    if args.refuse_lines:
        with open(args.refuse_lines) as refusals:
            for line in refusals:
                name, _, number = line.strip().rpartition(":")
                if name and number.isdigit():
                    bad_lines.add((os.path.normpath(name), int(number)))

    done = []
    refused = []
    by_file = {}
    for row_id in ids:
        if row_id not in rows:
            refused.append((row_id, "not in the table"))
            continue
        by_file.setdefault(rows[row_id]["file"], []).append(rows[row_id])

    for path, file_rows in sorted(by_file.items()):
        original = os.path.join(args.original, path)
        flat = flatten(original)
        if flat is None:
            refused.extend((row["id"], "file not parsed back exactly") for row in file_rows)
            continue
        text, tokens = flat
        spans = {}
        for row in file_rows:
            plan, reason = plan_row(row, text, tokens)
            if plan is None:
                refused.append((row["id"], reason))
                continue
            span, mutated, found = plan
            first = text.count("\n", 0, span[0]) + 1
            last = text.count("\n", 0, span[1]) + 1
            if any((os.path.normpath(path), number) in bad_lines
                   for number in range(first, last + 1)):
                refused.append((row["id"], f"does not elaborate with a run-time choice "
                                           f"(lines {first}-{last})"))
                continue
            spans.setdefault(span, []).append((row["id"], mutated, found))
        # A choice inside another row's choice (a ternary's condition and one of its
        # branches, say) would be written over, so the inner row is built alone.
        for span in sorted(spans, key=lambda item: item[1] - item[0]):
            if any(other != span and other[0] < span[1] and span[0] < other[1]
                   for other in spans):
                refused.extend((row_id, "inside the expression of another row's choice")
                               for row_id, _, _ in spans.pop(span))
        edited = text
        for span in sorted(spans, reverse=True):
            expression = text[span[0]:span[1]]
            choice = f"({expression})"
            for row_id, mutated, _ in reversed(spans[span]):
                choice = f"{guard(row_id)} ? ({mutated}) : {choice}"
            edited = edited[:span[0]] + f"({choice})" + edited[span[1]:]
            for row_id, _, found in spans[span]:
                done.append((row_id, path, found))
        with open(os.path.join(args.tree, path), "w") as out:
            out.write(edited)

    with open(args.done, "w") as out:
        for row_id, path, found in done:
            out.write(f"{row_id}\t{path}\t{found}\n")
    for row_id, reason in refused:
        print(f"{row_id}\t{reason}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
