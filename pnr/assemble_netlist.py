#!/usr/bin/env python3
"""Join the routed netlists of the unit layouts into one hierarchical netlist of the block, for timing."""

import argparse
import re
import sys
from pathlib import Path

from rejoin_netlist import NetlistError, ports, read_modules, rejoin, resolve

INSTANCE = re.compile(r"^(\s*)(\\\S+|[A-Za-z_][\w$]*)(\s+)(\\\S+\s|[A-Za-z_][\w$]*)(\s*\()")
INSTANCE_END = re.compile(r"\)\s*;\s*$")
PIN = re.compile(r"\.(\\\S+\s|\w+)\s*\(\s*(\{[^}]*\}|[^()]*?)\s*\)", re.S)
CONSTANT = re.compile(r"^(\d+)'[bhd][0-9a-fA-FxXzZ_]+$")
BIT = re.compile(r"^([A-Za-z_][\w$]*)\[(\d+)\]$")
CLOCK = "clk"
RESET = "rst_n"


def plain(name):
    """A name as written in the netlist, without the escape and the space that ends it."""
    name = name.strip()
    return name[1:] if name.startswith("\\") else name


def sta_name(name):
    """A name for the timer's commands: brackets that belong to an escaped name are escaped, a bit index is not."""
    name = name.strip()
    if name.startswith("\\"):
        return re.sub(r"([\[\]/\\])", r"\\\1", name[1:])
    return name


def spef_name(name):
    name = name.strip()
    if name.startswith("\\"):
        return re.sub(r"(\W)", r"\\\1", name[1:])
    return name


def join(*parts):
    return "/".join(part for part in parts if part)


def instances(lines):
    """Instance blocks of a module as (first line, last line, module, instance name)."""
    found = []
    number = 0
    while number < len(lines):
        match = INSTANCE.match(lines[number])
        if match and match.group(2) not in ("module", "input", "output", "inout", "wire", "assign"):
            first = number
            text = lines[number]
            while not INSTANCE_END.search(text):
                number += 1
                text += lines[number]
            found.append((first, number, match.group(2), plain(match.group(4))))
        number += 1
    return found


def port_table(lines):
    """{port: (direction, [bits])} of a module."""
    return {plain(name): (direction, bits) for name, direction, bits in ports(lines)}


def expand(expression, vectors):
    expression = expression.strip()
    items = [item.strip() for item in expression.strip("{} ").split(",")] if expression.startswith("{") else [expression]
    bits = []
    for item in items:
        if not item:
            continue
        if CONSTANT.match(item):
            bits.extend([None] * int(CONSTANT.match(item).group(1)))
        elif plain(item) in vectors:
            bits.extend(vectors[plain(item)])
        else:
            bits.append(item)
    return bits


def bit_names(name, bits):
    """Pin names bit by bit, an escaped scalar with its escape and space."""
    if len(bits) == 1:
        return ["\\" + name + " " if re.search(r"\W", name) else name]
    return [f"{name}[{bit.rsplit('[', 1)[1]}" for bit in bits]


class Wrapper:
    """The connections of a hollow unit's wrapper, bit by bit: {net: [(instance, pin bit, direction)]}."""

    def __init__(self, lines, modules):
        self.ports = port_table(lines)
        vectors = {name: bits for name, (_, bits) in self.ports.items() if len(bits) > 1}
        self.nets = {}
        self.port_of = {}
        for name, (direction, bits) in self.ports.items():
            for bit in bits:
                key = plain(bit) if len(bits) == 1 else bit
                self.port_of[key] = direction
        self.children = {}
        for first, last, module, name in instances(lines):
            self.children[name] = module
            pins = port_table(modules[module])
            for pin, expression in PIN.findall("".join(lines[first:last + 1])):
                direction, pin_bits = pins[plain(pin)]
                nets = expand(expression, vectors)
                if len(nets) != len(pin_bits):
                    raise NetlistError(f"pin {plain(pin)} of {name} has {len(nets)} bits, not {len(pin_bits)}")
                for net, bit in zip(nets, bit_names(plain(pin), pin_bits)):
                    if net is not None:
                        self.nets.setdefault(plain(net) if net.strip().startswith("\\") else net.strip(), []).append(
                            (name, bit, direction, net.strip().startswith("\\")))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("synthesized", type=Path, help="the hierarchical netlist that the units were cut from")
    parser.add_argument("top", help="its top module")
    parser.add_argument("unit_dir", type=Path, help="the folder of the unit layouts, one folder a unit")
    parser.add_argument("output", type=Path, help="folder for the netlist, wire parasitics and lists")
    parser.add_argument("units", nargs="+", metavar="UNIT=PATH", help="each unit laid out and its instance path")
    parser.add_argument("--hollow", nargs="*", default=[], help="units laid out without their kept instances")
    parser.add_argument("--wire-cap", type=float, default=10.0, help="wire load of a net between units, fF")
    parser.add_argument("--no-parasitics", action="store_true", help="time the routed netlists with ideal wires")
    args = parser.parse_args()

    try:
        synthesized = read_modules(args.synthesized)
        if args.top not in synthesized:
            raise NetlistError(f"{args.synthesized}: no module {args.top}")
        paths = {}
        for item in args.units:
            unit, _, path = item.partition("=")
            paths[unit] = path
        unknown = set(args.hollow) - set(paths)
        if unknown:
            raise NetlistError(f"hollow unit {sorted(unknown)[0]} is not among the units")
        module_of = {unit: resolve(args.top, path, synthesized) for unit, path in paths.items()}
        unit_at = {}
        for unit, path in paths.items():
            if path in unit_at:
                raise NetlistError(f"units {unit_at[path]} and {unit} have the same path {path or '(top)'}")
            unit_at[path] = unit
    except NetlistError as error:
        print(f"assemble_netlist: {error}", file=sys.stderr)
        return 1

    # routed netlist and parasitics of each unit, or the reason it has none
    missing = []
    texts = {}
    routed_modules = {}
    spefs = {}
    for unit, module in module_of.items():
        folder = args.unit_dir / unit
        results = folder / "results" / "asap7" / unit / "base"
        status = (folder / "flow.status").read_text().strip() if (folder / "flow.status").is_file() else ""
        problems = []
        if not status.startswith("0 "):
            problems.append(f"flow.status is '{status}'" if status else "no flow.status")
        if not (results / "6_final.v").is_file():
            problems.append("no 6_final.v")
        if not args.no_parasitics and not (results / "6_final.spef").is_file():
            problems.append("no 6_final.spef")
        if problems:
            missing.append(f"{unit} ({', '.join(problems)})")
            continue
        try:
            routed = read_modules(results / "6_final.v")
            if set(routed) != {module}:
                raise NetlistError(f"{results / '6_final.v'} holds {sorted(routed)}, not {module} alone")
            own = port_table(routed[module])
            wanted = port_table(synthesized[module])
            if unit not in args.hollow and own != wanted:
                raise NetlistError(f"the ports of {unit}'s layout differ from those of {module}")
            if unit in args.hollow:
                text, _ = rejoin(module, synthesized, routed)
            else:
                text = "".join(routed[module])
        except NetlistError as error:
            missing.append(f"{unit} ({error})")
            continue
        texts[unit] = text
        spefs[unit] = results / "6_final.spef"
    if missing:
        for line in missing:
            print(f"assemble_netlist: unit {line}", file=sys.stderr)
        return 1

    # Instances that share a module in synthesis (the FIFOs and admission of both lanes) have layouts of
    # their own under that one name, so each such layout is renamed after its unit.
    layout_of = dict(module_of)
    sharing = {}
    for unit, module in module_of.items():
        sharing.setdefault(module, []).append(unit)
    for module, units in sharing.items():
        if len(units) < 2:
            continue
        hollow = sorted(set(units) & set(args.hollow))
        if hollow:
            print(f"assemble_netlist: hollow unit {hollow[0]} shares module {module} with {len(units) - 1} other units",
                  file=sys.stderr)
            return 1
        for unit in units:
            layout_of[unit] = f"{module}__{unit}"
            texts[unit] = re.sub(r"^(\s*module\s+)" + re.escape(module) + r"(?=[\s(])", r"\g<1>" + layout_of[unit],
                                 texts[unit], count=1, flags=re.M)
    for text in texts.values():
        routed_modules.update(read_text_modules(text))

    # every kept instance below a hollow unit takes the layout of its own unit
    try:
        for unit in args.hollow:
            lines = texts[unit].splitlines(keepends=True)
            start = max(number for number, line in enumerate(lines) if line.startswith(f"module {module_of[unit]}("))
            for first, _, module, name in instances(lines[start:]):
                if name == "u_own":
                    continue
                path = join(paths[unit], name)
                if path not in unit_at:
                    raise NetlistError(f"{path} ({module}) has no layout: no unit has its path")
                owner = unit_at[path]
                if module != module_of[owner]:
                    raise NetlistError(f"{path} is an instance of {module}, but unit {owner} was cut as {module_of[owner]}")
                match = INSTANCE.match(lines[start + first])
                lines[start + first] = (match.group(1) + layout_of[owner] + match.group(3) + match.group(4)
                                        + match.group(5) + lines[start + first][match.end():])
            texts[unit] = "".join(lines)
            routed_modules.update(read_text_modules(texts[unit]))
    except NetlistError as error:
        print(f"assemble_netlist: {error}", file=sys.stderr)
        return 1

    args.output.mkdir(parents=True, exist_ok=True)
    order = [unit for unit in module_of if unit not in args.hollow] + [unit for unit in module_of if unit in args.hollow]
    with open(args.output / "assembled.v", "w") as netlist:
        for unit in order:
            netlist.write(texts[unit])

    # leaf instances: each unit's own layout, with the hollow units' own logic as u_own
    leaves = []
    walk(args.top, "", module_of, args.hollow, routed_modules, leaves, paths, unit_at)
    unplaced = sorted(set(module_of) - {unit for _, unit in leaves})
    if unplaced:
        print(f"assemble_netlist: unit {unplaced[0]} ({paths[unplaced[0]]}) is not reached from the top's hollow units",
              file=sys.stderr)
        return 1

    # wire model of the nets in the wrappers, and the pins on nets between units
    try:
        boundary, resets, wire_lines = wires(args, module_of, routed_modules, leaves, paths)
    except NetlistError as error:
        print(f"assemble_netlist: {error}", file=sys.stderr)
        return 1

    with open(args.output / "instances.tsv", "w") as table:
        for path, unit in leaves:
            table.write(f"{sta_path(path)}\t{unit}\t{'' if args.no_parasitics else spefs[unit]}\n")
    (args.output / "boundary.txt").write_text("".join(pin + "\n" for pin in boundary))
    with open(args.output / "resets.tsv", "w") as table:
        for path, net in resets:
            table.write(f"{sta_path(path)}\t{net}\n")
    (args.output / "wires.tsv").write_text("".join(wire_lines))

    renamed = sum(1 for unit in module_of if layout_of[unit] != module_of[unit])
    print(f"assemble_netlist: {len(leaves)} unit instances from {len(module_of)} layouts, "
          f"{renamed} of them renamed after their unit")
    print(f"assemble_netlist: {len(boundary)} pins on nets between units, {len(resets)} unit resets")
    return 0


def read_text_modules(text):
    modules = {}
    name = None
    for line in text.splitlines(keepends=True):
        if name is None:
            match = re.match(r"^\s*module\s+(\\\S+|[A-Za-z_][\w$]*)", line)
            if match:
                name = match.group(1)
                modules[name] = [line]
            continue
        modules[name].append(line)
        if re.match(r"^\s*endmodule\b", line):
            name = None
    return modules


def sta_path(path):
    return "/".join(sta_name("\\" + part + " ") if re.search(r"\W", part) else part for part in path.split("/"))


def walk(module, path, module_of, hollow, modules, leaves, paths, unit_at):
    hollow_modules = {module_of[unit]: unit for unit in hollow}
    if module in hollow_modules:
        unit = hollow_modules[module]
        leaves.append((join(path, "u_own"), unit))
        for _, _, child, name in instances(modules[module]):
            if name != "u_own":
                walk(child, join(path, name), module_of, hollow, modules, leaves, paths, unit_at)
    else:
        leaves.append((path, unit_at[path]))


def wires(args, module_of, modules, leaves, paths):
    """SPEF of every wrapper's nets, with the wire load on each net between units, the pins on those nets and the
    reset net of each unit instance at the top."""
    leaf_paths = {path for path, _ in leaves}
    wrappers = {}
    for unit in args.hollow:
        wrappers[module_of[unit]] = Wrapper(modules[module_of[unit]], modules)

    # flat nets: pins of unit instances reached from each wrapper net, going down through hollow instances
    def down(module, path, net):
        wrapper = wrappers[module]
        found = []
        for instance, pin, direction, _ in wrapper.nets.get(net, []):
            child = join(path, instance)
            if child in leaf_paths:
                found.append((child, pin, direction))
            else:
                found.extend(down(wrapper.children[instance], child, plain(pin)))
        return found

    top = wrappers[args.top]
    lane_paths = {}
    for instance, module in top.children.items():
        if module in wrappers:
            lane_paths.setdefault(module, []).append(instance)

    boundary = []
    resets = []
    lines = []
    segments = {}
    for module, wrapper in wrappers.items():
        segments[module] = {}
        for net, pins in wrapper.nets.items():
            at_port = net in wrapper.port_of
            if module != args.top and at_port:
                segments[module][net] = 0.0
                continue
            path = "" if module == args.top else lane_paths[module][0]
            flat = down(module, path, net)
            inter_unit = len({pin_path for pin_path, _, _ in flat}) > 1 and net != CLOCK
            segments[module][net] = args.wire_cap if inter_unit else 0.0
            for at in [""] if module == args.top else lane_paths[module]:
                reached = flat if module == args.top else down(module, at, net)
                if inter_unit:
                    boundary.extend(f"{sta_path(pin_path)}/{sta_name(pin)}" for pin_path, pin, _ in reached)
                if module == args.top:
                    resets.extend((pin_path, net) for pin_path, pin, direction in reached
                                  if plain(pin) == RESET and direction == "input")

    # the wire loads, one SPEF a wrapper module, read at each of its instances
    unit_of = {module_of[unit]: unit for unit in args.hollow}
    for module, wrapper in wrappers.items():
        spef = args.output / f"wires_{unit_of[module]}.spef"
        write_spef(spef, module, wrapper, segments[module])
        for at in [""] if module == args.top else lane_paths[module]:
            lines.append(f"{sta_path(at)}\twires\t{spef}\n")
        loaded = sum(1 for cap in segments[module].values() if cap)
        print(f"assemble_netlist: {module}, {len(wrapper.nets)} nets, {loaded} between units with "
              f"{args.wire_cap:g} fF each")
    return boundary, resets, lines


def write_spef(path, module, wrapper, caps):
    with open(path, "w") as spef:
        spef.write('*SPEF "IEEE 1481-1998"\n')
        spef.write(f'*DESIGN "{plain(module)}"\n*DATE ""\n*VENDOR ""\n*PROGRAM "assemble_netlist.py"\n*VERSION ""\n')
        spef.write('*DESIGN_FLOW "NETLIST_TYPE_VERILOG"\n*DIVIDER /\n*DELIMITER :\n*BUS_DELIMITER [ ]\n')
        spef.write("*T_UNIT 1 PS\n*C_UNIT 1 FF\n*R_UNIT 1 OHM\n*L_UNIT 1 HENRY\n\n")
        for net, pins in wrapper.nets.items():
            name = spef_name("\\" + net + " ") if pins[0][3] else net
            spef.write(f"*D_NET {name} {caps[net]:g}\n*CONN\n")
            if net in wrapper.port_of:
                spef.write(f"*P {name} {'I' if wrapper.port_of[net] == 'input' else 'O'}\n")
            for instance, pin, direction, _ in pins:
                spef.write(f"*I {spef_name(chr(92) + instance + ' ')}:{pin_spef(pin)} "
                           f"{'I' if direction == 'input' else 'O'}\n")
            spef.write(f"*CAP\n1 {name}:1 {caps[net]:g}\n*RES\n")
            if net in wrapper.port_of:
                spef.write(f"1 {name} {name}:1 0\n")
            for number, (instance, pin, _, _) in enumerate(pins, 2 if net in wrapper.port_of else 1):
                spef.write(f"{number} {spef_name(chr(92) + instance + ' ')}:{pin_spef(pin)} {name}:1 0\n")
            spef.write("*END\n\n")


def pin_spef(pin):
    return spef_name(pin) if pin.startswith("\\") else pin


if __name__ == "__main__":
    sys.exit(main())
