#!/usr/bin/env python3

import gzip
import os
import re
import sys

# LIBERTY
GROUP = re.compile(r"^\s*(\w+)\s*\(([^)]*)\)\s*\{")
ATTRIBUTE = re.compile(r'^\s*(\w+)\s*:\s*"?([^";]*)"?\s*;')
SEQUENTIAL_KEYS = ("clocked_on", "next_state", "clear", "preset")


def read_liberty(path, cells):
    opener = gzip.open if path.endswith(".gz") else open
    stack = []
    with opener(path, "rt") as lines:
        for line in lines:
            group = GROUP.match(line)
            if group:
                kind, name = group.group(1), group.group(2).strip().strip('"')
                stack.append((kind, name))
                if kind == "cell":
                    cells[name] = {"inputs": [], "outputs": {}, "state": None, "other": []}
                elif kind in ("ff", "latch", "statetable") and len(stack) == 3:
                    cell = cells[stack[1][1]]
                    if kind == "ff":
                        cell["state"] = {"vars": [v.strip() for v in name.split(",")]}
                    else:
                        cell["other"].append(kind)
            elif "}" in line:
                stack.pop()
            elif len(stack) == 3 and stack[2][0] in ("pin", "ff"):
                attribute = ATTRIBUTE.match(line)
                if not attribute:
                    continue
                key, value = attribute.groups()
                cell = cells[stack[1][1]]
                if stack[2][0] == "pin":
                    pin = stack[2][1]
                    if key == "direction" and value == "input":
                        cell["inputs"].append(pin)
                    elif key == "function":
                        cell["outputs"][pin] = value
                elif key in SEQUENTIAL_KEYS:
                    cell["state"][key] = value
            if "{" in line and "}" in line and group:
                stack.pop()


# EXPRESSIONS
TOKEN = re.compile(r"\s*([A-Za-z_][A-Za-z0-9_]*|[01]|[!*+()])")


def expression(function, nets):
    """Liberty function in Verilog operators, with pins replaced by their nets."""
    out = []
    position = 0
    while position < len(function.rstrip()):
        token = TOKEN.match(function, position)
        if not token:
            sys.exit(f"cannot read the function {function!r}")
        text = token.group(1)
        position = token.end()
        if text in nets:
            out.append(f"({nets[text]})")
        elif text in ("0", "1"):
            out.append(f"1'b{text}")
        elif text in "!*+()":
            out.append({"!": "~", "*": " & ", "+": " | "}.get(text, text))
        else:
            sys.exit(f"unknown name {text} in the function {function!r}")
    return "".join(out)


def edge(function, nets, constants):
    """Trigger of an asynchronous clear or preset, or None if a tie keeps it inactive."""
    match = re.fullmatch(r"\s*(!?)\s*([A-Za-z_]\w*)\s*", function)
    if not match:
        sys.exit(f"cannot take the asynchronous control {function!r}")
    low, pin = match.groups()
    net = nets[pin].strip()
    literal = CONSTANT.match(net)
    value = literal.group(1) == "1" if literal else constants.get(net)
    if value is not None:
        if value == bool(low):
            return None
        sys.exit(f"asynchronous control {function!r} tied active")
    net = nets[pin]
    return ("negedge " if low else "posedge ") + net, ("!" if low else "") + net


# NETLIST
INSTANCE = re.compile(r"^\s*([A-Za-z_]\w*)\s+(\\\S+|[A-Za-z_]\w*)\s*\($")
CONNECTION = re.compile(r"^\s*\.(\w+)\((.*)\),?$")
CONSTANT = re.compile(r"^1'[bh]([01])$")
NAME = re.compile(r"\\\S+|[A-Za-z_][\w$]*(?:\[\d+\])?")
WIRE = re.compile(r"^\s*wire\s+(\\\S+|[A-Za-z_]\w*)\s*;$")
PORT = re.compile(r"^\s*(?:input|output)\s+(?:\[[^]]*\]\s*)?([A-Za-z_]\w*)\s*;$")


def key(net):
    return net.strip()


def used(net):
    """An escaped name ends at white space, which must follow it wherever it is used."""
    return net + " " if net.startswith("\\") else net


def instances(lines):
    """Plain lines, and for each instance its type, name, pin connections and lines."""
    iterator = iter(lines)
    for line in iterator:
        header = INSTANCE.match(line)
        if not header or header.group(1) in ("module", "input", "output", "wire"):
            yield line
            continue
        pins = {}
        body = [line]
        for line in iterator:
            body.append(line)
            if line.strip() == ");":
                break
            connection = CONNECTION.match(line)
            if connection:
                pins[connection.group(1)] = used(connection.group(2).strip())
        yield header.group(1), header.group(2), pins, body


def cell_lines(cell, nets, register, constants, declare=True):
    """Assignments and flop of one cell, with pins and the state variable replaced."""
    nets = dict(nets)
    lines = []
    state = cell["state"]
    if state:
        nets[state["vars"][0]] = register
        if len(state["vars"]) > 1:
            nets[state["vars"][1]] = f"~{register}"
        controls = []
        for key, value in (("clear", "1'b0"), ("preset", "1'b1")):
            if key in state:
                trigger = edge(state[key], nets, constants)
                if trigger:
                    controls.append((trigger, value))
        triggers = [edge(state["clocked_on"], nets, {})[0]] + [t[0] for t, _ in controls]
        if declare:
            lines.append(f"  reg {register};")
        lines.append(f"  always @({', '.join(triggers)})")
        prefix = ""
        for trigger, value in controls:
            lines.append(f"    {prefix}if ({trigger[1]}) {register} <= {value};")
            prefix = "else "
        lines.append(f"    {prefix}{register} <= {expression(state['next_state'], nets)};")
    for pin, function in cell["outputs"].items():
        if nets.get(pin):
            lines.append(f"  assign {nets[pin]} = {expression(function, nets)};")
    return lines


INLINE_CHARACTERS = 240
INLINE_DEPTH = 100
PART_CELLS = 5000


def flatten(netlist, top, new_top, output, cells):
    """The netlist as one module, with each net that has a single reader folded into it.

    Folding, and naming flop outputs by their flops, removes more than half of the wires and
    assignments, and with them much of the memory that Verilator needs. A folded expression is
    kept short, so no statement grows large.
    """
    with open(netlist) as source:
        lines = [line.rstrip("\n") for line in source if not line.lstrip().startswith("(*")]
    items = []
    for item in instances(lines):
        if isinstance(item, tuple) and item[0] in cells:
            item = (item[0], item[1], item[2], None)
        items.append(item)
    del lines

    # NETS
    constants = {}
    readers = {}
    fixed = set()
    drivers = {}
    registers = {}
    flops = set()
    ports = set()
    for item in items:
        if not isinstance(item, tuple):
            port = PORT.match(item)
            if port:
                ports.add(port.group(1))
            elif item.lstrip().startswith("assign"):
                fixed.update(NAME.findall(item))
            continue
        kind, name, pins, body = item
        if body is not None:
            for line in body[1:]:
                connection = CONNECTION.match(line)
                if connection:
                    fixed.update(NAME.findall(connection.group(2)))
            continue
        cell = cells[kind]
        if cell["other"]:
            sys.exit(f"{name}: {kind} has a {cell['other'][0]} group, which is not converted")
        for pin in cell["inputs"]:
            if pin not in pins:
                sys.exit(f"{name}: input {pin} of {kind} is not connected")
            net = key(pins[pin])
            readers[net] = readers.get(net, 0) + 1
        for pin, function in cell["outputs"].items():
            if not pins.get(pin):
                continue
            if function.strip() in ("0", "1"):
                constants[key(pins[pin])] = function.strip() == "1"
            if not cell["state"]:
                drivers[key(pins[pin])] = (cell, pins, function)
            elif function.strip() == cell["state"]["vars"][0]:
                registers[key(pins[pin])] = "\\" + name.lstrip("\\") + "." + function.strip() + " "
        if cell["state"]:
            flops.add("\\" + name.lstrip("\\") + "." + cell["state"]["vars"][0] + " ")
            for control in ("clocked_on", "clear", "preset"):
                for pin in re.findall(r"\w+", cell["state"].get(control, "")):
                    fixed.add(key(pins[pin]))

    def foldable(net):
        return net in drivers and net not in fixed and net.split("[")[0] not in ports

    folded = {}

    def text(net, depth=0):
        """How a reader refers to NET, either its name or its folded expression."""
        net = key(net)
        if net in registers and net not in fixed and net.split("[")[0] not in ports:
            return registers[net]
        if net in folded:
            return folded[net] or used(net)
        if not foldable(net) or depth > INLINE_DEPTH:
            return used(net)
        cell, pins, function = drivers[net]
        # A buffer's output takes its input's name, whatever its fan-out. Other nets are folded
        # only into a single reader.
        buffer = function.strip() in cell["inputs"]
        if readers.get(net) != 1 and not buffer:
            return used(net)
        inputs = {pin: text(pins[pin], depth + 1) for pin in cell["inputs"]}
        if buffer:
            source = inputs[function.strip()]
            folded[net] = source if readers.get(net) == 1 or not source.startswith("(") else ""
        else:
            folded[net] = expression(function, inputs)
        if len(folded[net]) > INLINE_CHARACTERS:
            folded[net] = ""
        return folded[net] or used(net)

    for net in drivers:
        if foldable(net):
            text(net)

    # WRITE
    # The flops are declared ahead of the cells, because a reader can now name one directly.
    counts = {"gates": 0, "flops": 0, "others": 0, "folded": 0}
    others = set()
    declared = False
    with open(output, "w") as out:
        for item in items:
            if isinstance(item, tuple) and not declared:
                for register in sorted(flops):
                    out.write(f"  reg {register};\n")
                declared = True
            if not isinstance(item, tuple):
                wire = WIRE.match(item)
                if wire and text(wire.group(1)) != used(key(wire.group(1))):
                    continue
                if item.startswith(f"module {top}("):
                    item = item.replace(f"module {top}(", f"module {new_top}(", 1)
                out.write(item + "\n")
                continue
            kind, name, pins, body = item
            if body is not None:
                counts["others"] += 1
                others.add(kind)
                out.write("\n".join(body) + "\n")
                continue
            cell = cells[kind]
            counts["flops" if cell["state"] else "gates"] += 1
            nets = {pin: text(net) for pin, net in pins.items() if pin in cell["inputs"]}
            for pin in cell["outputs"]:
                if pins.get(pin) and text(pins[pin]) != used(key(pins[pin])):
                    counts["folded"] += 1
                else:
                    nets[pin] = pins.get(pin, "")
            register = ""
            if cell["state"]:
                register = "\\" + name.lstrip("\\") + "." + cell["state"]["vars"][0] + " "
            out.write("\n".join(cell_lines(cell, nets, register, constants, False)) + "\n")
    print(f"{counts['gates']} gates, {counts['flops']} flops, {counts['others']} other instances"
          f" ({' '.join(sorted(others))}), {counts['folded']} outputs folded into their readers"
          " or named by their flops")


def write_part(out, new_top, part, driven):
    ports = list(part["ports"].items())
    out.write(f"module {new_top}_part{part['number']} ({', '.join(p for _, p in ports)});\n")
    for net, port in ports:
        direction = "output" if driven.get(net) == part["number"] else "input"
        out.write(f"  {direction} {port};\n")
    for net in sorted(part["locals"]):
        out.write(f"  wire {used(net)};\n")
    out.write("\n".join(part["lines"]) + "\nendmodule\n\n")


def split(netlist, top, new_top, output, cells, size):
    """The flat netlist with its standard cells in modules of SIZE cells each.

    Icarus takes time that grows with the square of the statements in one module, so the cells
    are spread over many small modules, which the top connects with its own nets.
    """
    with open(netlist) as source:
        lines = [line.rstrip("\n") for line in source if not line.lstrip().startswith("(*")]

    # NET OWNERSHIP
    constants = {}
    ports = set()
    outside = set()
    home = {}
    shared = set()
    driven = {}
    count = 0
    for item in instances(lines):
        if not isinstance(item, tuple):
            port = PORT.match(item)
            if port:
                ports.add(port.group(1))
            elif item.lstrip().startswith("assign"):
                outside.update(NAME.findall(item))
            continue
        kind, name, pins, body = item
        if kind not in cells:
            for line in body[1:]:
                connection = CONNECTION.match(line)
                if connection:
                    outside.update(NAME.findall(connection.group(2)))
            continue
        part = count // size
        count += 1
        for pin, function in cells[kind]["outputs"].items():
            if function.strip() in ("0", "1") and pin in pins:
                constants[key(pins[pin])] = function.strip() == "1"
            if pins.get(pin):
                driven[key(pins[pin])] = part
        for net in pins.values():
            net = key(net)
            if net and home.setdefault(net, part) != part:
                shared.add(net)

    def external(net):
        return net in shared or net in outside or net.split("[")[0] in ports

    # PARTS
    parts = []
    current = None
    count = 0
    with open(output + ".parts", "w") as out:
        for item in instances(lines):
            if not isinstance(item, tuple) or item[0] not in cells:
                continue
            kind, name, pins, _ = item
            part = count // size
            count += 1
            if current is None or current["number"] != part:
                if current:
                    write_part(out, new_top, current, driven)
                current = {"number": part, "ports": {}, "locals": set(), "lines": []}
                parts.append(current)
            local = {}
            for pin, net in pins.items():
                net = key(net)
                if not net:
                    continue
                if net in constants and not cells[kind]["outputs"].get(pin):
                    local[pin] = "1'b1" if constants[net] else "1'b0"
                elif external(net):
                    local[pin] = current["ports"].setdefault(net, f"p{len(current['ports'])}")
                else:
                    current["locals"].add(net)
                    local[pin] = used(net)
            register = ""
            if cells[kind]["state"]:
                register = "\\" + name.lstrip("\\") + "." + cells[kind]["state"]["vars"][0] + " "
            current["lines"].extend(cell_lines(cells[kind], local, register, {}))
        if current:
            write_part(out, new_top, current, driven)

    # TOP
    with open(output, "w") as out:
        for item in instances(lines):
            if isinstance(item, tuple):
                if item[0] not in cells:
                    out.write("\n".join(item[3]) + "\n")
                continue
            wire = WIRE.match(item)
            if wire and not external(key(wire.group(1))) and key(wire.group(1)) in home:
                continue
            if item.startswith(f"module {top}("):
                item = item.replace(f"module {top}(", f"module {new_top}(", 1)
            if item.strip() == "endmodule":
                for part in parts:
                    connections = ", ".join(
                        f".{port}({used(net)})" for net, port in part["ports"].items())
                    out.write(f"  {new_top}_part{part['number']} u_part{part['number']} "
                              f"({connections});\n")
            out.write(item + "\n")
        with open(output + ".parts") as source:
            for line in source:
                out.write(line)
    os.remove(output + ".parts")
    print(f"{count} cells in {len(parts)} modules")


def main():
    if len(sys.argv) < 7 or sys.argv[1] not in ("flat", "parts"):
        sys.exit("usage: gate_netlist.py flat|parts NETLIST TOP NEW_TOP OUTPUT LIBERTY...")
    cells = {}
    for path in sys.argv[6:]:
        read_liberty(path, cells)
    if sys.argv[1] == "flat":
        flatten(*sys.argv[2:6], cells)
    else:
        split(*sys.argv[2:6], cells, PART_CELLS)


if __name__ == "__main__":
    main()
