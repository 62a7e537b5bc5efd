#!/usr/bin/env python3
"""Splits one instance of a gate netlist into a module of its own and a block with a box in its place."""

import argparse
import gzip
import pathlib
import re
import sys

IDENTIFIER = r"(?:\\\S+|[A-Za-z_][A-Za-z0-9_$]*)"


def fail(message):
    print(f"split_netlist: {message}", file=sys.stderr)
    sys.exit(1)


def read_text(path):
    path = pathlib.Path(path)
    if path.suffix == ".gz":
        with gzip.open(path, "rt", errors="replace") as handle:
            return handle.read()
    return path.read_text(errors="replace")


def library_pins(paths):
    """Pin directions of every cell, and the pins that are clocks."""
    outputs, clocks = {}, {}
    for path in paths:
        cell = pin = None
        for line in read_text(path).splitlines():
            match = re.match(r"\s*cell\s*\(\s*\"?([^\")]+)\"?\s*\)", line)
            if match:
                cell = match.group(1)
                outputs.setdefault(cell, set())
                clocks.setdefault(cell, set())
                continue
            match = re.match(r"\s*pin\s*\(\s*\"?([^\")]+)\"?\s*\)", line)
            if match and cell:
                pin = match.group(1)
                continue
            if cell and pin and re.match(r"\s*direction\s*:\s*\"?output", line):
                outputs[cell].add(pin)
            if cell and pin and re.match(r"\s*clock\s*:\s*\"?true", line):
                clocks[cell].add(pin)
    return outputs, clocks


def split_modules(text):
    """The netlist as a list of (name, text) per module."""
    modules = []
    for match in re.finditer(r"^\s*module\s+(" + IDENTIFIER + r")\s*[(;#].*?^\s*endmodule\b[^\n]*\n?",
                             text, re.S | re.M):
        modules.append((match.group(1), match.group(0)))
    return modules


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def statements(body):
    """Statements of a module body, split at semicolons outside escaped names."""
    parts, current, index = [], [], 0
    while index < len(body):
        char = body[index]
        if char == "\\":
            end = index
            while end < len(body) and not body[end].isspace():
                end += 1
            current.append(body[index:end])
            index = end
            continue
        if char == ";":
            parts.append("".join(current).strip())
            current = []
        else:
            current.append(char)
        index += 1
    if "".join(current).strip():
        parts.append("".join(current).strip())
    return parts


def net_names(expression):
    """The single-bit or whole nets that an expression of a pin connection names."""
    expression = expression.strip()
    if not expression or re.fullmatch(r"\d*'[bBhHdDoO][0-9a-fA-FxXzZ_]+|\d+", expression):
        return []
    if expression.startswith("{"):
        inner = expression[1:-1]
        names = []
        for part in re.split(r",(?![^\[]*\])", inner):
            names += net_names(part)
        return names
    return [" ".join(expression.split())]


INSTANCE = re.compile(r"^(" + IDENTIFIER + r")\s+(?:#\s*\(.*?\)\s*)?(" + IDENTIFIER + r")\s*\((.*)\)$", re.S)
PIN = re.compile(r"\.\s*(" + IDENTIFIER + r")\s*\(\s*((?:\\\S+\s*|[^()\\])*)\)", re.S)


def parse_instance(statement):
    match = INSTANCE.match(statement)
    if not match or match.group(1) in ("module", "input", "output", "inout", "wire", "assign", "reg"):
        return None
    pins = [(pin, value.strip()) for pin, value in PIN.findall(match.group(3))]
    return match.group(1), match.group(2), pins


def plain_name(name):
    return name[1:] if name.startswith("\\") else name


def escape(name):
    return name if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_$]*", name) else "\\" + name + " "


def port_list(boxes, module):
    """Ports of module in a box file, in order, with their directions."""
    for name, text in split_modules(strip_comments(read_text(boxes))):
        if plain_name(name) != module:
            continue
        return {port: direction for direction, port in
                re.findall(r"\b(input|output)\s+(?:\[[^\]]*\]\s*)?(" + IDENTIFIER + r")\s*;", text)}
    fail(f"{boxes} has no module {module}")
    return {}


def split_by_module(text, module, block_path, alone_path):
    modules = split_modules(text)
    alone = [body for name, body in modules if plain_name(name) == module]
    if len(alone) != 1:
        return False
    block = text
    for name, body in modules:
        if plain_name(name) == module:
            block = block.replace(body, "")
    pathlib.Path(block_path).write_text(block)
    pathlib.Path(alone_path).write_text(alone[0])
    return True


def split_by_prefix(text, args):
    outputs, clocks = library_pins(args.lib)
    ports = port_list(args.boxes, args.module)
    modules = [(name, body) for name, body in split_modules(text) if plain_name(name) == args.top]
    if len(modules) != 1:
        fail(f"no module {args.top} in {args.netlist}")
    top_text = modules[0][1]
    header_end = top_text.index(";") + 1
    body = strip_comments(top_text[header_end:top_text.rindex("endmodule")])

    prefixes = (args.instance + "/", args.instance + ".")
    inside, outside, declarations, other = [], [], [], []
    for statement in statements(body):
        if not statement:
            continue
        keyword = statement.split(None, 1)[0]
        if keyword in ("input", "output", "inout", "wire"):
            declarations.append(statement)
            continue
        if keyword == "assign":
            other.append(statement)
            continue
        instance = parse_instance(statement)
        if instance is None:
            fail(f"statement not understood: {statement[:120]}")
        if plain_name(instance[1]).startswith(prefixes):
            inside.append((instance, statement))
        else:
            outside.append((instance, statement))
    if not inside:
        fail(f"no instance of {args.instance} in {args.netlist}")

    # every connection of a net outside the instance: cells, assigns and ports
    seen_outside = {}
    for (cell, name, pins), _ in outside:
        for _, value in pins:
            for net in net_names(value):
                seen_outside.setdefault(net, set()).add(name)
    for statement in other + [d for d in declarations if d.split(None, 1)[0] != "wire"]:
        for net in re.findall(IDENTIFIER + r"(?:\s*\[\d+\])?", statement):
            seen_outside.setdefault(" ".join(net.split()), set()).add("port or assign")

    # A cell whose every net stays within the instance, such as a tie cell or a hold buffer
    # between its flops, is taken in with it.
    inside_nets = {net for (cell, name, pins), _ in inside for _, value in pins for net in net_names(value)}
    moved = True
    while moved:
        moved = False
        for entry in list(outside):
            (cell, name, pins), _ = entry
            nets = [net for _, value in pins for net in net_names(value)]
            if nets and all(net in inside_nets and seen_outside.get(net, set()) <= {name} for net in nets):
                outside.remove(entry)
                inside.append(entry)
                for net in nets:
                    seen_outside[net].discard(name)
                moved = True

    boundary = {}
    for (cell, name, pins), _ in inside:
        if cell not in outputs:
            fail(f"cell {cell} of {plain_name(name)} is in no library")
        for pin, value in pins:
            for net in net_names(value):
                if seen_outside.get(net):
                    role = "output" if pin in outputs[cell] else \
                        "clock" if pin in clocks[cell] else "input"
                    boundary.setdefault(net, set()).add(role)

    output_ports = [port for port, kind in ports.items() if kind == "output"]
    input_ports = [port for port, kind in ports.items() if kind == "input"]
    if len(output_ports) != 1 or len(input_ports) != 2 or args.clock_port not in input_ports:
        fail(f"{args.module} must have one output and two inputs, one of them {args.clock_port}")
    data_port = next(port for port in input_ports if port != args.clock_port)
    output_nets = [net for net, roles in boundary.items() if "output" in roles]
    clock_nets = [net for net, roles in boundary.items() if roles == {"clock"}]
    data_nets = [net for net, roles in boundary.items() if "output" not in roles and roles != {"clock"}]
    if len(output_nets) != 1 or len(clock_nets) != 1 or len(data_nets) != 1:
        found = ", ".join(net + " (" + "/".join(sorted(roles)) + ")" for net, roles in boundary.items())
        fail(f"the instance does not meet the rest of the netlist at exactly one clock, one input "
             f"and one output: {found}")
    rename = {output_nets[0]: output_ports[0], clock_nets[0]: args.clock_port, data_nets[0]: data_port}

    # the instance alone, with the nets at its border named as the ports of the box
    def renamed(statement):
        def pin(match):
            key = " ".join(match.group(2).split())
            return f".{match.group(1)}({rename[key] if key in rename else match.group(2)})"
        return PIN.sub(pin, statement)

    internal = sorted({net for (cell, name, pins), _ in inside for _, value in pins
                       for net in net_names(value)} - set(rename))
    widths = {}
    for net in internal:
        match = re.fullmatch(r"([A-Za-z_][A-Za-z0-9_$]*)\[(\d+)\]", net)
        if match:
            widths[match.group(1)] = max(widths.get(match.group(1), 0), int(match.group(2)))
        else:
            widths.setdefault(net, None)
    lines = [f"module {args.module} ({', '.join(ports)});"]
    lines += [f"  {kind} {port};" for port, kind in ports.items()]
    for net, width in widths.items():
        name = net if net.startswith("\\") else escape(net)
        lines.append(f"  wire [{width}:0] {name} ;" if width is not None else f"  wire {name} ;")
    lines += ["  " + renamed(statement) + ";" for _, statement in inside]
    lines.append("endmodule")
    pathlib.Path(args.alone).write_text("\n".join(lines) + "\n")

    # the block, with the box in place of the instance
    connections = ", ".join(f".{port}({net})" for net, port in rename.items())
    kept = [statement for statement in declarations
            if not (statement.split(None, 1)[0] == "wire"
                    and " ".join(statement.split()[-1:]) in internal)]
    kept += other + [statement for _, statement in outside]
    kept.append(f"{args.module} {escape(args.instance)}({connections})")
    block = top_text[:header_end] + "\n" + "".join(f"  {statement};\n" for statement in kept) + "endmodule\n"
    rest = "".join(body_text for name, body_text in split_modules(text) if plain_name(name) != args.top)
    pathlib.Path(args.block).write_text(rest + block)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("--top", required=True)
    parser.add_argument("--module", required=True, help="module of the instance, a box in the block")
    parser.add_argument("--instance", required=True)
    parser.add_argument("--boxes", required=True, help="box file that declares the module's ports")
    parser.add_argument("--clock-port", required=True)
    parser.add_argument("--lib", action="append", default=[])
    parser.add_argument("--block", required=True)
    parser.add_argument("--alone", required=True)
    args = parser.parse_args()

    text = read_text(args.netlist)
    if split_by_module(text, args.module, args.block, args.alone):
        print(f"split_netlist: {args.module} taken from its own module")
    else:
        split_by_prefix(text, args)
        print(f"split_netlist: {args.module} taken from the instances under {args.instance}")


if __name__ == "__main__":
    main()
