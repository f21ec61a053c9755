#!/usr/bin/env python3
"""Cut one unit out of the hierarchical netlist of the block, by its instance path, for a layout of its own."""

import argparse
import re
import sys
from pathlib import Path

MODULE_START = re.compile(r"^\s*module\s+(\\\S+|[A-Za-z_][\w$]*)")
MODULE_END = re.compile(r"^\s*endmodule\b")
PORT_DECLARATION = re.compile(r"^\s*(input|output|inout)\b")
INSTANCE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+\s|[A-Za-z_][\w$]*)\s*\(")
HEADER_END = re.compile(r"\);\s*$")
PORT_DECLARATION_FULL = re.compile(r"^\s*(input|output|inout)\s*(?:\[(\d+):(\d+)\])?\s*(.*?);")
INSTANCE_END = re.compile(r"\)\s*;\s*$")
PIN = re.compile(r"\.(\w+)\(\s*(\{[^}]*\}|[^()]*?)\s*\)", re.S)
CONNECTION = re.compile(r"\.\w+\(\s*(\\\S+ |[^(){},\s]+)\s*\)")
CONSTANT = re.compile(r"^(\d+)'[bhd][0-9a-fA-FxXzZ_]+$")
WIRE = re.compile(r"^\s*wire\s+(\\\S+ |\S+?)\s*;")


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
                    if name in modules:
                        raise NetlistError(f"{path}: module {name} is defined twice")
                    lines = [line]
                continue
            lines.append(line)
            if MODULE_END.match(line):
                modules[name] = lines
                name = None
    if name is not None:
        raise NetlistError(f"{path}: module {name} has no endmodule")
    if not modules:
        raise NetlistError(f"{path}: no module")
    return modules


def instances(lines, modules):
    """Instances of modules defined in the netlist, as {instance name: module name}."""
    found = {}
    for line in lines[1:]:
        match = INSTANCE.match(line)
        if match and match.group(1) in modules:
            instance = match.group(2).strip()
            found[instance[1:] if instance.startswith("\\") else instance] = match.group(1)
    return found


def resolve(top, path, modules):
    module = top
    for instance in filter(None, path.split("/")):
        children = instances(modules[module], modules)
        if instance not in children:
            raise NetlistError(f"module {module} has no instance {instance} of a kept module")
        module = children[instance]
    return module


def subtree(top, modules):
    order = []
    pending = [top]
    while pending:
        name = pending.pop()
        if name not in order:
            order.append(name)
            pending.extend(sorted(set(instances(modules[name], modules).values())))
    return order


def port_bits(lines):
    """Port declarations of a module as {name: (direction, [bit names, most significant first])}."""
    ports = {}
    for line in lines:
        match = PORT_DECLARATION_FULL.match(line)
        if not match:
            continue
        direction, msb, lsb, names = match.groups()
        for name in (name.strip() for name in names.split(",")):
            if msb is None:
                ports[name] = (direction, [name])
            else:
                step = -1 if int(msb) >= int(lsb) else 1
                ports[name] = (direction, [f"{name}[{bit}]" for bit in range(int(msb), int(lsb) + step, step)])
    return ports


def net_name(item):
    """A net as the body's connections spell it: an escaped name keeps the space that ends it."""
    item = item.strip()
    return item + " " if item.startswith("\\") else item


def expand(expression, parent_ports):
    expression = expression.strip()
    if expression.startswith("{"):
        items = [item.strip() for item in expression.strip("{} ").split(",")]
    else:
        items = [expression]
    bits = []
    for item in items:
        if item in parent_ports and len(parent_ports[item][1]) > 1:
            bits.extend(parent_ports[item][1])
        elif CONSTANT.match(item):
            width, value = CONSTANT.match(item).groups()
            bits.extend(["1'b0"] * int(width))
        else:
            bits.append(net_name(item))
    return bits


def hollow(unit, modules):
    """The unit's own logic alone: kept modules below it are taken out and their pins become ports."""
    lines = modules[unit]
    children = instances(lines, modules)
    parent_ports = port_bits(lines)
    parent_inputs = {bit for direction, bits in parent_ports.values() if direction == "input" for bit in bits}
    parent_outputs = {bit for direction, bits in parent_ports.values() if direction == "output" for bit in bits}

    body = []
    from_children = set()
    to_children = set()
    index = 0
    header_end = next(number for number, line in enumerate(lines) if HEADER_END.search(line))
    while index < len(lines):
        line = lines[index]
        match = INSTANCE.match(line) if index > header_end else None
        if match and match.group(1) in modules:
            child_ports = port_bits(modules[match.group(1)])
            block = line
            while not INSTANCE_END.search(block):
                index += 1
                block += lines[index]
            for pin, expression in PIN.findall(block):
                direction, width = child_ports[pin][0], len(child_ports[pin][1])
                bits = expand(expression, parent_ports)
                if len(bits) != width:
                    raise NetlistError(f"{unit}: pin {pin} of {match.group(2).strip()} has {len(bits)} bits, not {width}")
                (from_children if direction == "output" else to_children).update(bits)
        else:
            body.append(line)
        index += 1

    text = "".join(body[header_end + 1:])
    read = set(CONNECTION.findall(text))
    new_inputs = []
    renamed = {}
    for bit in sorted(from_children):
        if bit not in read:
            continue
        if bit in parent_outputs:
            name = "\\from_" + bit.strip().lstrip("\\") + " "
            renamed[bit] = name
            new_inputs.append(name)
        else:
            new_inputs.append(bit)
    own_driven = {bit for bit in to_children - from_children - parent_inputs - parent_outputs
                  if not CONSTANT.match(bit)}
    undriven = sorted(own_driven - read)
    if undriven:
        raise NetlistError(f"{unit}: {len(undriven)} input bits of kept instances have no source in the unit's "
                           f"own logic, such as {undriven[0].strip()}")
    new_outputs = sorted(own_driven)
    for bit, name in renamed.items():
        text = text.replace(f"({bit})", f"({name})")
    added = set(new_inputs) | set(new_outputs)
    text = "".join(line for line in text.splitlines(keepends=True)
                   if not ((match := WIRE.match(line)) and match.group(1) in added))

    header = "".join(body[:header_end + 1])
    names = ", ".join(new_inputs + new_outputs)
    header = header[:header.rindex(")")] + (", " + names if names else "") + ");\n"
    declarations = "".join(f"  input {name};\n" for name in new_inputs)
    declarations += "".join(f"  output {name};\n" for name in new_outputs)
    return header + declarations + text, len(children), len(new_inputs), len(new_outputs)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=Path)
    parser.add_argument("top", help="the netlist's top module")
    parser.add_argument("path", help="instance path below the top, with / between levels; empty for the top")
    parser.add_argument("output", type=Path)
    parser.add_argument("--hollow", action="store_true",
                        help="the unit's own logic alone, with the pins of the kept modules below it as ports")
    parser.add_argument("--name-file", type=Path, help="write the unit's module name here")
    args = parser.parse_args()

    try:
        modules = read_modules(args.netlist)
        if args.top not in modules:
            raise NetlistError(f"{args.netlist}: no module {args.top}")
        unit = resolve(args.top, args.path, modules)
    except NetlistError as error:
        print(f"split_netlist: {error}", file=sys.stderr)
        return 1

    if args.hollow:
        try:
            text, count, inputs, outputs = hollow(unit, modules)
        except NetlistError as error:
            print(f"split_netlist: {error}", file=sys.stderr)
            return 1
    else:
        order = subtree(unit, modules)
        text = "".join("".join(modules[name]) for name in reversed(order))
        count = len(order) - 1

    # an unchanged netlist keeps the flow's finished stages
    args.output.parent.mkdir(parents=True, exist_ok=True)
    if not args.output.is_file() or args.output.read_text() != text:
        args.output.write_text(text)
    if args.name_file:
        args.name_file.write_text(unit + "\n")
    if args.hollow:
        print(f"{args.path or args.top}: module {unit} without its {count} kept instances, "
              f"{inputs} inputs and {outputs} outputs added at their pins")
    else:
        print(f"{args.path or args.top}: module {unit}, {count} modules below it")
    return 0


if __name__ == "__main__":
    sys.exit(main())
