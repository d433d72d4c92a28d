#!/usr/bin/env python3
"""Turn the black-box instances of a synthesized netlist into ports of its top module."""

import argparse
import pathlib
import re
import sys

INSTANCE = re.compile(r"^  (\S+) (\S+) +\($")
PIN = re.compile(r"^    \.(\w+)\((.*)\),?$")
WIRE = re.compile(r"^  wire (\S+) ?;$")
PORT = re.compile(r"^  (input|output) (\[\d+:\d+\] )?(\S+);$")
BUFFER = "BUFx2_ASAP7_75t_R"


class NetlistError(Exception):
    pass


def pin_direction(pin):
    if pin.endswith(("_i", "_ni")):
        return "input"
    if pin.endswith(("_o", "_no")):
        return "output"
    raise NetlistError(f"pin {pin} has no direction suffix")


def spaced(name):
    """An escaped name ends at a space."""
    return name + " " if name.startswith("\\") else name


def pin_bits(text):
    text = text.strip()
    if text.startswith("{"):
        if not text.endswith("}"):
            raise NetlistError(f"unparsed connection {text}")
        return [bit.strip() for bit in text[1:-1].split(",") if bit.strip()]
    return [text] if text else []


def box_module(cell, boxes):
    """The box that a cell name stands for; a box given parameters is named box__hash."""
    for box in boxes:
        if cell == box or cell.startswith(box + "__"):
            return box
    return None


def split_instances(lines, boxes):
    """Black-box instances with their pins, and every other line."""
    kept = []
    found = []
    index = 0
    while index < len(lines):
        match = INSTANCE.match(lines[index])
        if not match or box_module(match.group(1), boxes) is None:
            kept.append(lines[index])
            index += 1
            continue
        name = match.group(2)
        pins = []
        index += 1
        while lines[index] != "  );":
            pin = PIN.match(lines[index])
            if not pin:
                raise NetlistError(f"{name}: unparsed line {lines[index]}")
            pins.append((pin.group(1), pin_bits(pin.group(2))))
            index += 1
        index += 1
        found.append((name, pins))
    return kept, found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=pathlib.Path)
    parser.add_argument("out", type=pathlib.Path)
    parser.add_argument("boxes", nargs="+", help="module names of the black boxes")
    args = parser.parse_args()

    lines = args.netlist.read_text().splitlines()
    modules = [line for line in lines if line.startswith("module ")]
    if len(modules) != 1:
        raise NetlistError(f"{len(modules)} modules, expected one")
    kept, instances = split_instances(lines, set(args.boxes))
    missing = set(args.boxes) - {box_module(line.split()[0], args.boxes) for line in lines if INSTANCE.match(line)}
    if missing:
        raise NetlistError("no instance of " + " ".join(sorted(missing)))

    ports = {}
    wires = set()
    for line in kept:
        match = PORT.match(line)
        if match:
            ports[match.group(3)] = match.group(1)
        match = WIRE.match(line)
        if match:
            wires.add(match.group(1))

    # nets that the remaining cells connect, so that unread box outputs get no port
    used = set()
    for line in kept:
        match = PIN.match(line)
        if match:
            used.update(pin_bits(match.group(2)))

    driven = []
    read = []
    for name, pins in instances:
        for pin, bits in pins:
            target = driven if pin_direction(pin) == "output" else read
            target += [(name, pin, bit) for bit in bits]
    driven_nets = {bit for _, _, bit in driven}

    new_inputs = []
    new_outputs = []
    buffers = []
    for name, pin, bit in driven:
        if bit in wires:
            if bit in used and bit not in new_inputs:
                new_inputs.append(bit)
        elif ports.get(re.sub(r"\[\d+\]$", "", bit)) == "output":
            # a box output that is an output of the top itself is driven from a port
            source = f"{name}__{pin}__{len(buffers)}"
            new_inputs.append(source)
            buffers.append((source, bit))
        else:
            raise NetlistError(f"{name}.{pin} drives {bit}, which is neither a wire nor an output")
    for name, pin, bit in read:
        if bit in wires and bit not in driven_nets and bit not in new_outputs:
            new_outputs.append(bit)

    # header, declarations, buffers
    header_end = next(index for index, line in enumerate(kept) if line.rstrip().endswith(");"))
    added = new_inputs + new_outputs
    text = "\n".join(kept[: header_end + 1])
    if added:
        text = text.rstrip()[:-2] + ",\n    " + ",\n    ".join(spaced(bit) for bit in added) + ");"
    body = []
    for line in kept[header_end + 1:]:
        match = WIRE.match(line)
        if match and match.group(1) in added:
            continue
        if line == "endmodule":
            body += [f"  input {spaced(bit)};" for bit in new_inputs]
            body += [f"  output {spaced(bit)};" for bit in new_outputs]
            for number, (source, target) in enumerate(buffers):
                body += [
                    f"  {BUFFER} box_port_{number} (",
                    f"    .A({spaced(source)}),",
                    f"    .Y({spaced(target)})",
                    "  );",
                ]
        body.append(line)
    args.out.write_text(text + "\n" + "\n".join(body) + "\n")
    print(f"{len(instances)} black boxes, {len(new_inputs)} input and {len(new_outputs)} output ports added")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except NetlistError as error:
        sys.exit(f"box_ports.py: {error}")
