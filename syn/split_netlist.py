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


class Library:
    """Pin directions, clock pins, output functions and flop state names of every cell."""

    def __init__(self, paths):
        self.outputs, self.inputs, self.clocks, self.functions, self.states = {}, {}, {}, {}, {}
        for path in paths:
            cell = pin = None
            for line in read_text(path).splitlines():
                match = re.match(r"\s*cell\s*\(\s*\"?([^\")]+)\"?\s*\)", line)
                if match:
                    cell, pin = match.group(1), None
                    for table in (self.outputs, self.inputs, self.clocks):
                        table.setdefault(cell, set())
                    continue
                if not cell:
                    continue
                match = re.match(r"\s*pin\s*\(\s*\"?([^\")]+)\"?\s*\)", line)
                if match:
                    pin = match.group(1)
                    continue
                match = re.match(r"\s*ff\s*\(\s*(\w+)\s*,\s*(\w+)\s*\)", line)
                if match:
                    self.states[cell] = [match.group(1), match.group(2), None]
                    pin = None
                    continue
                match = re.match(r"\s*next_state\s*:\s*\"([^\"]*)\"", line)
                if match and cell in self.states:
                    self.states[cell][2] = match.group(1).replace(" ", "")
                    continue
                if pin is None:
                    continue
                if re.match(r"\s*direction\s*:\s*\"?output", line):
                    self.outputs[cell].add(pin)
                elif re.match(r"\s*direction\s*:\s*\"?input", line):
                    self.inputs[cell].add(pin)
                if re.match(r"\s*clock\s*:\s*\"?true", line):
                    self.clocks[cell].add(pin)
                match = re.match(r"\s*function\s*:\s*\"([^\"]*)\"", line)
                if match:
                    self.functions[(cell, pin)] = match.group(1).replace(" ", "")

    def single_stage(self, cell):
        """1 for a buffer, -1 for an inverter, else 0, with its input and output pin."""
        inputs, outputs = self.inputs.get(cell, set()), self.outputs.get(cell, set())
        if len(inputs) != 1 or len(outputs) != 1:
            return 0, None, None
        (source,), (sink,) = inputs, outputs
        function = self.functions.get((cell, sink), "")
        if function in (source, f"({source})"):
            return 1, source, sink
        if function in (f"!{source}", f"(!{source})", f"!({source})"):
            return -1, source, sink
        return 0, None, None

    def inverts_data(self, cell, pin):
        """Whether a flop's output pin gives the complement of what its D input loaded."""
        first, second, next_state = self.states.get(cell, [None, None, None])
        function = self.functions.get((cell, pin), "")
        if next_state is None or function not in (first, second, f"!{first}", f"!{second}"):
            fail(f"the output {pin} of {cell} is not understood")
        inverted = next_state.startswith("!")
        inverted ^= function.lstrip("!") == second
        inverted ^= function.startswith("!")
        return inverted

    def inverter(self):
        for cell in sorted(self.outputs):
            kind, source, sink = self.single_stage(cell)
            if kind == -1:
                return cell, source, sink
        fail("no inverter in the libraries")
        return None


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
    """A net or instance name as Verilog text: plain, a bit of a bus, or escaped."""
    if name.startswith("\\"):
        return name + " "
    if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_$]*(\[\d+\])?", name):
        return name
    return "\\" + name + " "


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
    """Cuts the instance's flops out of a flat netlist, such as a routed one.

    Layout flattens the module and may name the buffers of the reset tree after it, so
    we take the flops under the instance's name, and every cell whose nets all stay
    among them (tie cells, the gate between the two flops, hold buffers). The clock
    tree may reach the flops through separate leaf nets: these are traced back through
    buffers and inverters to the nearest net that drives all of them without inversion,
    and the box takes its clock there. Where the flop that drives the rest gives the
    complement of its state, the cut gets two inverters in series, one on each side.
    """
    library = Library(args.lib)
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
        cell, name, _ = instance
        if cell not in library.outputs:
            fail(f"cell {cell} of {plain_name(name)} is in no library")
        if plain_name(name).startswith(prefixes) and library.clocks[cell]:
            inside.append((instance, statement))
        else:
            outside.append((instance, statement))
    if not inside:
        fail(f"no flop of {args.instance} in {args.netlist}")

    # every connection of a net outside the instance: cells, assigns and ports
    seen_outside, drivers = {}, {}
    for (cell, name, pins), _ in outside:
        for pin, value in pins:
            for net in net_names(value):
                seen_outside.setdefault(net, set()).add(name)
                if pin in library.outputs[cell]:
                    drivers[net] = (cell, name, pins)
    for statement in other + [d for d in declarations if d.split(None, 1)[0] != "wire"]:
        for net in re.findall(IDENTIFIER + r"(?:\s*\[\d+\])?", statement):
            seen_outside.setdefault(" ".join(net.split()), set()).add("port or assign")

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
                    drivers.pop(net, None)
                moved = True

    boundary, output_pins = {}, {}
    for (cell, name, pins), _ in inside:
        for pin, value in pins:
            for net in net_names(value):
                if seen_outside.get(net):
                    if pin in library.outputs[cell]:
                        role = "output"
                        output_pins[net] = (cell, pin)
                    else:
                        role = "clock" if pin in library.clocks[cell] else "input"
                    boundary.setdefault(net, set()).add(role)

    # Layout may share one tie cell between the instance's flops and the rest of the
    # design. Such a net is a constant, not an input, so the instance gets a tie of its own.
    for net, roles in list(boundary.items()):
        driver = drivers.get(net)
        if roles == {"input"} and driver and not library.inputs.get(driver[0]):
            cell, name, pins = driver
            pin = next(pin for pin, value in pins if net in net_names(value))
            tie = args.instance + "_" + plain_name(name)
            inside.append(((cell, tie, [(pin, net)]), f"{cell} {escape(tie)} (.{pin}({escape(net)}))"))
            del boundary[net]

    output_ports = [port for port, kind in ports.items() if kind == "output"]
    input_ports = [port for port, kind in ports.items() if kind == "input"]
    if len(output_ports) != 1 or len(input_ports) != 2 or args.clock_port not in input_ports:
        fail(f"{args.module} must have one output and two inputs, one of them {args.clock_port}")
    data_port = next(port for port in input_ports if port != args.clock_port)
    output_nets = [net for net, roles in boundary.items() if "output" in roles]
    clock_nets = [net for net, roles in boundary.items() if roles == {"clock"}]
    data_nets = [net for net, roles in boundary.items() if "output" not in roles and roles != {"clock"}]
    if len(output_nets) != 1 or not clock_nets or len(data_nets) != 1:
        found = ", ".join(net + " (" + "/".join(sorted(roles)) + ")" for net, roles in boundary.items())
        fail(f"the flops do not meet the rest of the netlist at one clock, one input and one output: {found}")

    # the clock net of the box, where the leaves meet
    def ancestors(net):
        chain, parity = [(net, 1)], 1
        while net in drivers:
            cell, name, pins = drivers[net]
            kind, source, _ = library.single_stage(cell)
            if kind == 0:
                break
            parity *= kind
            net = next((value for pin, value in pins if pin == source), None)
            if net is None:
                break
            net = " ".join(net.split())
            chain.append((net, parity))
        return chain

    chains = [ancestors(net) for net in clock_nets]
    clock_root = None
    for net, parity in chains[0]:
        if parity == 1 and all((net, 1) in chain for chain in chains[1:]):
            clock_root = net
            break
    if clock_root is None:
        fail(f"the clock nets {', '.join(clock_nets)} meet at no net without inversion")

    rename = {net: args.clock_port for net in clock_nets}
    rename[data_nets[0]] = data_port
    output_net = output_nets[0]
    output_cell, output_pin = output_pins[output_net]
    inverted = bool(library.states.get(output_cell)) and library.inverts_data(output_cell, output_pin)
    inverter, inverter_in, inverter_out = library.inverter() if inverted else (None, None, None)
    if not inverted:
        rename[output_net] = output_ports[0]

    def renamed(statement):
        def pin(match):
            key = " ".join(match.group(2).split())
            return f".{match.group(1)}({rename[key] if key in rename else match.group(2)})"
        return PIN.sub(pin, statement)

    # the instance alone, with the nets at its border named as the ports of the box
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
        lines.append(f"  wire [{width}:0] {escape(net)};" if width is not None else f"  wire {escape(net)};")
    lines += ["  " + renamed(statement) + " ;" for _, statement in inside]
    if inverted:
        lines.append(f"  {inverter} split_output_inverter (.{inverter_in}({escape(output_net)}), "
                     f".{inverter_out}({output_ports[0]}));")
    lines.append("endmodule")
    pathlib.Path(args.alone).write_text("\n".join(lines) + "\n")

    # the block, with the box in place of the instance
    box_output = output_net
    unused = {net for net in internal if not seen_outside.get(net)}
    kept = [statement for statement in declarations
            if not (statement.split(None, 1)[0] == "wire" and statement.split()[-1] in unused)]
    if inverted:
        box_output = escape(f"{args.instance}_{output_ports[0]}")
        kept.append(f"wire {box_output}")
        kept.append(f"{inverter} {escape(args.instance + '_output_inverter')}(.{inverter_in}({box_output}), "
                    f".{inverter_out}({escape(output_net)}))")
    kept += other + [statement for _, statement in outside]
    connections = ", ".join([f".{args.clock_port}({escape(clock_root)})", f".{data_port}({escape(data_nets[0])})",
                             f".{output_ports[0]}({box_output if inverted else escape(output_net)})"])
    kept.append(f"{args.module} {escape(args.instance)}({connections})")
    # a space ends every statement, since an escaped name may end one
    block = top_text[:header_end] + "\n" + "".join(f"  {statement} ;\n" for statement in kept) + "endmodule\n"
    rest = "".join(body_text for name, body_text in split_modules(text) if plain_name(name) != args.top)
    pathlib.Path(args.block).write_text(rest + block)
    print(f"split_netlist: clock taken at {clock_root} for {len(clock_nets)} leaf nets, "
          f"output {'inverted' if inverted else 'as is'}")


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
