#!/usr/bin/env python3
"""Move the cells of one flattened instance of a layout into a module of their own, so that it can be boxed."""

import argparse
import re
import sys
from pathlib import Path

MODULE_START = re.compile(r"^\s*module\s+(\\\S+|[A-Za-z_][\w$]*)")
MODULE_END = re.compile(r"^\s*endmodule\b")
CELL = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+\s|[A-Za-z_][\w$]*)\s*\((.*)\)\s*;\s*$", re.S)
PIN = re.compile(r"\.(\w+)\(\s*([^()]*?)\s*\)")

# output pins of the platform's standard cells
OUTPUT_PINS = {"Y", "Q", "QN", "H", "L", "CON", "SN", "CO", "S"}
TIE_CELLS = re.compile(r"^TIE(HI|LO)")


class NetlistError(Exception):
    pass


def spaced(net):
    """An escaped name ends at white space."""
    return net + " " if net.startswith("\\") else net


def find_module(lines, name):
    start = None
    for number, line in enumerate(lines):
        match = MODULE_START.match(line)
        if match and match.group(1) == name:
            start = number
        elif start is not None and MODULE_END.match(line):
            return start, number
    raise NetlistError(f"no module {name}")


def statements(lines, start, end):
    """Cell instances of a module as (first line, last line, cell, name, {pin: net})."""
    found = []
    number = start + 1
    while number < end:
        first = number
        text = lines[number]
        while not text.rstrip().endswith(";") and number + 1 < end:
            number += 1
            text += lines[number]
        match = CELL.match(text)
        if match and match.group(1) not in ("input", "output", "inout", "wire", "assign"):
            pins = {pin: net.strip() for pin, net in PIN.findall(match.group(3))}
            found.append((first, number, match.group(1), match.group(2).strip(), pins))
        number += 1
    return found


def outputs_of(cell, pins):
    found = [pin for pin in pins if pin in OUTPUT_PINS]
    if not found:
        raise NetlistError(f"cell {cell} has no output pin that this script knows")
    return found


def merge_clones(lines, start, end, prefix, output_name):
    """Merge the inverters that the resizer cloned on the inverted output of a flip-flop
    prefix.output_name[i], so that one net carries the copy's true value. Each clone's readers take the
    first inverter's output net and the clone is dropped, which changes no function. Returns the lines and
    the names of the dropped clones."""
    cells = statements(lines, start, end)
    own = re.compile(re.escape("\\" + prefix + "." + output_name) + r"\[\d+\]\$")
    readers = {}
    for index, (_, _, _, _, pins) in enumerate(cells):
        for pin, net in pins.items():
            if pin not in OUTPUT_PINS:
                readers.setdefault(net, []).append(index)
    renames = {}
    dropped = set()
    for first, last, cell, name, pins in cells:
        if not own.match(name) or "QN" not in pins:
            continue
        clones = readers.get(pins["QN"], [])
        if len(clones) < 2 or any(len(cells[index][4]) != 2 or not cells[index][2].startswith("INV")
                                  for index in clones):
            continue
        clones = sorted(clones, key=lambda index: cells[index][3])
        kept = cells[clones[0]][4]["Y"]
        for index in clones[1:]:
            renames[cells[index][4]["Y"]] = kept
            dropped.add(index)
    if not renames:
        return lines, []

    # a clone's output may only be read by cell pins, never by a port or an assign, and its declaration goes
    declared = {number for number in range(start + 1, end)
                if re.match(r"^\s*wire\s+(" + "|".join(re.escape(net) for net in renames) + r")\s*;", lines[number])}
    text = "".join(line for number, line in enumerate(lines[start:end], start) if number not in declared)
    for net in renames:
        uses = len(re.findall(r"(?<![\w\\$])" + re.escape(net) + r"(?![\w$\[])", text))
        pin_uses = sum(1 for _, _, _, _, pins in cells for value in pins.values() if value == net)
        if uses != pin_uses:
            raise NetlistError(f"the cloned net {net} is used outside cell pins")
    drop_lines = declared | {line for index in dropped for line in range(cells[index][0], cells[index][1] + 1)}
    pattern = re.compile(r"\(\s*(" + "|".join(re.escape(net) for net in renames) + r")\s*\)")
    merged = []
    for number, line in enumerate(lines):
        if number in drop_lines:
            continue
        if start < number < end:
            line = pattern.sub(lambda match: "(" + spaced(renames[match.group(1)]) + ")", line)
        merged.append(line)
    return merged, sorted(cells[index][3] for index in dropped)


def extract(cells, prefix, output_name):
    """The flip-flops named prefix.*, the ties and gates that feed them, and for each flip-flop
    prefix.output_name[i] the chain of buffers and inverters behind it up to the last net that carries its
    true value before the chain branches. Returns the chosen cells, the output net of each bit, and the clock
    and clear nets."""
    driver = {}
    readers = {}
    for index, (_, _, cell, _, pins) in enumerate(cells):
        for pin, net in pins.items():
            if pin in OUTPUT_PINS:
                driver[net] = index
            else:
                readers.setdefault(net, []).append(index)

    own = re.compile(re.escape("\\" + prefix + ".") + r"(\w+)(?:\[(\d+)\])?\$")
    flops = {}
    for index, (_, _, cell, name, pins) in enumerate(cells):
        match = own.match(name)
        if match and "CLK" in pins:
            flops[index] = match
    if not flops:
        raise NetlistError(f"no flip-flop named {prefix}.*")

    chosen = set(flops)
    clocks = set()
    clears = set()
    pending = []
    for index in flops:
        pins = cells[index][4]
        clocks.add(pins["CLK"])
        for pin in ("RESETN", "SETN"):
            if pin in pins:
                source = driver.get(pins[pin])
                if source is not None and TIE_CELLS.match(cells[source][2]):
                    chosen.add(source)
                else:
                    clears.add(pins[pin])
        pending.append(pins["D"])

    # the gates between the flip-flops
    while pending:
        index = driver.get(pending.pop())
        if index is None:
            raise NetlistError(f"a data input of {prefix} has no driver inside the module")
        if index in chosen:
            continue
        chosen.add(index)
        _, _, cell, name, pins = cells[index]
        pending.extend(net for pin, net in pins.items() if pin not in OUTPUT_PINS)

    # the chain behind each output flip-flop
    outputs = {}
    for index, match in flops.items():
        if match.group(1) != output_name or match.group(2) is None:
            continue
        pins = cells[index][4]
        inverted = "QN" in pins
        net = pins["QN" if inverted else "Q"]
        chain = []
        best = (None, 0) if inverted else (net, 0)
        while len(readers.get(net, [])) == 1:
            reader = readers[net][0]
            _, _, cell, _, reader_pins = cells[reader]
            if len(reader_pins) != 2 or not re.match(r"^(INV|BUF|HB)", cell):
                break
            chain.append(reader)
            inverted ^= cell.startswith("INV")
            net = reader_pins[outputs_of(cell, reader_pins)[0]]
            if not inverted:
                best = (net, len(chain))
        if best[0] is None:
            raise NetlistError(f"no net behind {cells[index][3]} carries its true value")
        chosen.update(chain[:best[1]])
        outputs[int(match.group(2))] = best[0]
    if not outputs or sorted(outputs) != list(range(len(outputs))):
        raise NetlistError(f"the flip-flops {prefix}.{output_name}[i] are missing or not numbered from 0")
    # the clock tree may split the flip-flops over several leaf nets, each a chain of buffers or of
    # inverter pairs from one root
    def clock_root(net):
        inverted = False
        while net in driver:
            _, _, cell, _, pins = cells[driver[net]]
            if len(pins) != 2 or not re.match(r"^(BUF|HB|INV|CKINV)", cell):
                break
            inverted ^= "INV" in cell
            net = next(value for pin, value in pins.items() if pin not in OUTPUT_PINS)
        return net, inverted

    roots = {clock_root(net) for net in clocks}
    if any(inverted for _, inverted in roots):
        raise NetlistError(f"the flip-flops of {prefix} take an inverted clock")
    roots = {net for net, _ in roots}
    if len(roots) != 1 or len(clears) != 1:
        raise NetlistError(f"the flip-flops of {prefix} take {len(roots)} clock roots and {len(clears)} clear nets, "
                           "not one each")
    return sorted(chosen), outputs, roots.pop(), sorted(clocks), clears.pop()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=Path, help="the layout's netlist")
    parser.add_argument("module", help="the module that holds the flattened instance")
    parser.add_argument("prefix", help="the instance name that starts the names of its cells")
    parser.add_argument("box", help="the name of the new module")
    parser.add_argument("output", type=Path, help="the netlist with an instance of the new module for the cells")
    parser.add_argument("box_output", type=Path, help="the new module alone")
    parser.add_argument("--ports", nargs=4, metavar=("CLOCK", "CLEAR", "NET", "PORT"), required=True,
                        help="port names of the clock and the clear, and the output vector NET[i] as port PORT")
    args = parser.parse_args()
    clock_port, clear_port, output_name, output_port = args.ports

    try:
        lines = args.netlist.read_text().splitlines(keepends=True)
        start, end = find_module(lines, args.module)
        lines, clones = merge_clones(lines, start, end, args.prefix, output_name)
        start, end = find_module(lines, args.module)
        cells = statements(lines, start, end)
        chosen, outputs, clock, leaves, clear = extract(cells, args.prefix, output_name)
    except NetlistError as error:
        print(f"box_netlist: {error}", file=sys.stderr)
        return 1

    # A tie cell may also serve cells outside, so the box gets a copy of it and the original stays. Every
    # other net that the chosen cells drive must be an output or read only inside.
    ties = {index for index in chosen if TIE_CELLS.match(cells[index][2])}
    inside = set()
    for index in chosen:
        _, _, cell, _, pins = cells[index]
        inside.update(pins[pin] for pin in outputs_of(cell, pins))
    moved = inside - {cells[index][4][outputs_of(cells[index][2], cells[index][4])[0]] for index in ties}
    for index, (_, _, cell, name, pins) in enumerate(cells):
        if index in chosen:
            continue
        read = {net for pin, net in pins.items() if pin not in OUTPUT_PINS} & moved - set(outputs.values())
        if read:
            print(f"box_netlist: {name} reads {sorted(read)[0]} inside the box", file=sys.stderr)
            return 1

    # a clock or clear net that already has its port's name, as in a netlist straight from synthesis, is the
    # port itself, because an assign of a net to itself gives it a second driver
    joined = [(net, port) for net, port in [*((leaf, clock_port) for leaf in leaves), (clear, clear_port)]
              if net != port]
    clash = ({net for net, _ in joined} | inside) & {clock_port, clear_port, output_port}
    if clash:
        print(f"box_netlist: the net {sorted(clash)[0]} has the name of another port of the box", file=sys.stderr)
        return 1

    width = len(outputs)
    body = [f"module {args.box} ({clock_port}, {clear_port}, {output_port});\n",
            f"  input {clock_port};\n", f"  input {clear_port};\n", f"  output [{width - 1}:0] {output_port};\n"]
    body += [f"  wire {spaced(net)};\n" for net, _ in joined]
    body += [f"  wire {spaced(net)};\n" for net in sorted(inside)]
    body += [f"  assign {output_port}[{bit}] = {spaced(net)};\n" for bit, net in sorted(outputs.items())]
    body += [f"  assign {spaced(net)} = {port};\n" for net, port in joined]
    for index in chosen:
        first, last, *_ = cells[index]
        body += lines[first:last + 1]
    body.append("endmodule\n")

    vector = ", ".join(spaced(outputs[bit]) for bit in reversed(range(width)))
    connections = ",\n".join([f"    .{clock_port}({spaced(clock)})", f"    .{clear_port}({spaced(clear)})",
                              f"    .{output_port}({{{vector}}})"])
    instance = f"  {args.box} {args.prefix} (\n{connections}\n  );\n"
    dropped = {line for index in set(chosen) - ties for line in range(cells[index][0], cells[index][1] + 1)}
    kept = [line for number, line in enumerate(lines) if number not in dropped]
    kept.insert(end - len([line for line in dropped if line < end]), instance)

    args.output.write_text("".join(kept))
    args.box_output.write_text("".join(body))
    for name in clones:
        print(f"{args.prefix}: merged the cloned inverter {name.strip()}")
    print(f"{args.prefix}: {len(chosen)} cells into {args.box}, {width} outputs")
    return 0


if __name__ == "__main__":
    sys.exit(main())
