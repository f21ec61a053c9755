#!/usr/bin/env python3
"""Put the kept instances back around the layout of a hollow unit, as instances without a body."""

import argparse
import re
import sys
from pathlib import Path

MODULE_START = re.compile(r"^\s*module\s+(\\\S+|[A-Za-z_][\w$]*)")
MODULE_END = re.compile(r"^\s*endmodule\b")
INSTANCE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+\s|[A-Za-z_][\w$]*)\s*\(")
INSTANCE_END = re.compile(r"\)\s*;\s*$")
HEADER_END = re.compile(r"\);\s*$")
DECLARATION = re.compile(r"^\s*(input|output|inout|wire)\b")
PORT_DECLARATION = re.compile(r"^\s*(input|output|inout)\s*(?:\[(\d+):(\d+)\])?\s*(\\\S+ |[A-Za-z_][\w$]*)\s*;")
PIN = re.compile(r"\.(\w+)\(\s*(\{[^}]*\}|[^()]*?)\s*\)", re.S)


class NetlistError(Exception):
    pass


def read_modules(path):
    modules = {}
    name = None
    lines = []
    with open(path) as netlist:
        for line in netlist:
            if name is None:
                if match := MODULE_START.match(line):
                    name = match.group(1)
                    lines = [line]
                continue
            lines.append(line)
            if MODULE_END.match(line):
                modules[name] = lines
                name = None
    if not modules:
        raise NetlistError(f"{path}: no module")
    return modules


def resolve(top, path, modules):
    module = top
    for instance in filter(None, path.split("/")):
        found = None
        for line in modules[module]:
            match = INSTANCE.match(line)
            if match and match.group(1) in modules and match.group(2).strip().lstrip("\\") == instance:
                found = match.group(1)
        if found is None:
            raise NetlistError(f"module {module} has no instance {instance} of a kept module")
        module = found
    return module


def header_end(lines):
    return next(number for number, line in enumerate(lines) if HEADER_END.search(line))


def ports(lines):
    """Ports of a module in the order of their declarations, as (name, direction, [bits, most significant first])."""
    found = []
    for line in lines[header_end(lines) + 1:]:
        match = PORT_DECLARATION.match(line)
        if match:
            direction, msb, lsb, name = match.groups()
            name = name.strip()
            if msb is None:
                bits = [name]
            else:
                step = -1 if int(msb) >= int(lsb) else 1
                bits = [f"{name}[{bit}]" for bit in range(int(msb), int(lsb) + step, step)]
            found.append((name, direction, bits))
    return found


def expand(expression, vectors):
    expression = expression.strip()
    items = [item.strip() for item in expression.strip("{} ").split(",")] if expression.startswith("{") else [expression]
    bits = []
    for item in items:
        bits.extend(vectors.get(item, [item]))
    return bits


def subtree(unit, modules):
    order = []
    pending = [unit]
    while pending:
        name = pending.pop()
        if name not in order:
            order.append(name)
            for line in modules[name]:
                match = INSTANCE.match(line)
                if match and match.group(1) in modules:
                    pending.append(match.group(1))
    return order[1:]


def rejoin(unit, synthesized, routed):
    """The unit with its own logic taken from the layout and its kept instances from synthesis."""
    lines = synthesized[unit]
    end = header_end(lines)
    declarations = [line for line in lines[end + 1:] if DECLARATION.match(line)]
    vectors = {name: bits for name, _, bits in ports(lines) if len(bits) > 1}
    children = []
    driven = set()
    index = end + 1
    while index < len(lines):
        match = INSTANCE.match(lines[index])
        if match and match.group(1) in synthesized:
            block = lines[index]
            while not INSTANCE_END.search(block):
                index += 1
                block += lines[index]
            children.append(block)
            outputs = {name for name, direction, _ in ports(synthesized[match.group(1)]) if direction == "output"}
            for pin, expression in PIN.findall(block):
                if pin in outputs:
                    driven.update(expand(expression, vectors))
        index += 1
    if not children:
        raise NetlistError(f"module {unit} holds no kept instance")

    # A pin that split_netlist.py named from_ carries a kept instance's output to an output bit of the unit.
    # The layout writes it without the escape where the name is a plain identifier. An output bit that a
    # kept instance drives and the unit's own logic does not read stays a port of the layout without a
    # driver, so it goes to a wire of its own here.
    own = unit + "__own"
    connections = []
    spare = []
    for name, direction, bits in ports(routed[unit]):
        if name.lstrip("\\").startswith("from_"):
            net = name.lstrip("\\")[len("from_"):]
        elif direction == "output" and driven.intersection(bits):
            nets = []
            for bit in bits:
                if bit in driven:
                    spare.append(f"\\spare_{bit} ")
                    nets.append(spare[-1])
                else:
                    nets.append(bit)
            net = "{" + ", ".join(nets) + "}"
        else:
            net = name
        connections.append(f"    .{name} ({net} )")
    body = "".join(lines[:end + 1]) + "".join(declarations) + "".join(f"  wire {name};\n" for name in spare)
    body += f"  {own} u_own (\n" + ",\n".join(connections) + "\n  );\n" + "".join(children) + "endmodule\n"

    layout = "".join(routed[unit])
    layout = MODULE_START.sub(lambda match: match.group(0).replace(unit, own), layout, count=1)
    return layout + body, len(children)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("synthesized", type=Path, help="the hierarchical netlist that the unit was cut from")
    parser.add_argument("top", help="its top module")
    parser.add_argument("path", help="instance path of the unit below the top, with / between levels")
    parser.add_argument("routed", type=Path, help="the layout's netlist of the hollow unit")
    parser.add_argument("output", type=Path)
    parser.add_argument("--with-children", action="store_true",
                        help="add the synthesized modules below the unit, which are otherwise left without a body")
    args = parser.parse_args()

    try:
        synthesized = read_modules(args.synthesized)
        unit = resolve(args.top, args.path, synthesized)
        routed = read_modules(args.routed)
        if unit not in routed:
            raise NetlistError(f"{args.routed}: no module {unit}")
        text, count = rejoin(unit, synthesized, routed)
        if args.with_children:
            text += "".join("".join(synthesized[name]) for name in subtree(unit, synthesized))
    except NetlistError as error:
        print(f"rejoin_netlist: {error}", file=sys.stderr)
        return 1

    args.output.write_text(text)
    print(f"{args.path or args.top}: module {unit} from its layout, with {count} kept instances")
    return 0


if __name__ == "__main__":
    sys.exit(main())
