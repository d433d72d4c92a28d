#!/usr/bin/env python3
"""Turn the black-box instances of a synthesized netlist into ports of its top module.

With --pins, give every pin of every box a port of its own instead, in a reference written with
the boxes or in a routed netlist whose boxes became ports. With --wrap as well, put the boxes
back around such a routed netlist for simulation."""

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
    """Black-box instances with their cell and pins, and every other line."""
    kept = []
    found = []
    index = 0
    while index < len(lines):
        match = INSTANCE.match(lines[index])
        if not match or box_module(match.group(1), boxes) is None:
            kept.append(lines[index])
            index += 1
            continue
        cell, name = match.groups()
        pins = []
        index += 1
        while lines[index] != "  );":
            pin = PIN.match(lines[index])
            if not pin:
                raise NetlistError(f"{name}: unparsed line {lines[index]}")
            pins.append((pin.group(1), pin_bits(pin.group(2))))
            index += 1
        index += 1
        found.append((cell, name, pins))
    return kept, found


class Plan:
    """The ports that take the place of the black boxes of a synthesized netlist."""

    def __init__(self, lines, boxes):
        modules = [line for line in lines if line.startswith("module ")]
        if len(modules) != 1:
            raise NetlistError(f"{len(modules)} modules, expected one")
        self.kept, self.instances = split_instances(lines, set(boxes))
        missing = set(boxes) - {box_module(line.split()[0], boxes) for line in lines if INSTANCE.match(line)}
        if missing:
            raise NetlistError("no instance of " + " ".join(sorted(missing)))

        self.ports = {}
        self.wires = set()
        for line in self.kept:
            match = PORT.match(line)
            if match:
                self.ports[match.group(3)] = match.group(1)
            match = WIRE.match(line)
            if match:
                self.wires.add(match.group(1))

        # nets that the remaining cells connect, so that unread box outputs get no port
        used = set()
        for line in self.kept:
            match = PIN.match(line)
            if match:
                used.update(pin_bits(match.group(2)))

        driven = []
        read = []
        for _, name, pins in self.instances:
            for pin, bits in pins:
                target = driven if pin_direction(pin) == "output" else read
                target += [(name, pin, bit) for bit in bits]
        self.driven_nets = {bit for _, _, bit in driven}

        self.new_inputs = []
        self.new_outputs = []
        self.buffers = []
        for name, pin, bit in driven:
            if bit in self.wires:
                if bit in used and bit not in self.new_inputs:
                    self.new_inputs.append(bit)
            elif self.ports.get(re.sub(r"\[\d+\]$", "", bit)) == "output":
                # a box output that is an output of the top itself is driven from a port
                source = f"{name}__{pin}__{len(self.buffers)}"
                self.new_inputs.append(source)
                self.buffers.append((source, bit))
            else:
                raise NetlistError(f"{name}.{pin} drives {bit}, which is neither a wire nor an output")
        for name, pin, bit in read:
            if bit in self.wires and bit not in self.driven_nets and bit not in self.new_outputs:
                self.new_outputs.append(bit)

    def write(self, out):
        kept = self.kept
        header_end = next(index for index, line in enumerate(kept) if line.rstrip().endswith(");"))
        added = self.new_inputs + self.new_outputs
        text = "\n".join(kept[: header_end + 1])
        if added:
            text = text.rstrip()[:-2] + ",\n    " + ",\n    ".join(spaced(bit) for bit in added) + ");"
        body = []
        for line in kept[header_end + 1:]:
            match = WIRE.match(line)
            if match and match.group(1) in added:
                continue
            if line == "endmodule":
                body += [f"  input {spaced(bit)};" for bit in self.new_inputs]
                body += [f"  output {spaced(bit)};" for bit in self.new_outputs]
                for number, (source, target) in enumerate(self.buffers):
                    body += [
                        f"  {BUFFER} box_port_{number} (",
                        f"    .A({spaced(source)}),",
                        f"    .Y({spaced(target)})",
                        "  );",
                    ]
            body.append(line)
        out.write_text(text + "\n" + "\n".join(body) + "\n")


BOX_HEADER = re.compile(r"^module (\S+?) ?\(")
BOX_PARAMETERS = re.compile(r"^// (\S+): (\S+) (#\(.*\))$")
DECLARATION = re.compile(r"^ *(input|output|wire) (?:\[(\d+):(\d+)\] )?(\S+) ?;$")
CONSTANT = re.compile(r"^\d+'(b[01xz]+|h[0-9a-fA-Fxz]+)$")


def declared_width(match):
    if match.group(2) is None:
        return 1
    high, low = int(match.group(2)), int(match.group(3))
    if low != 0:
        raise NetlistError(f"{match.group(4)} does not start at bit 0")
    return high + 1


def read_box_pins(path):
    """Direction and width of every pin of every box module in a file of box definitions."""
    modules = {}
    current = None
    for line in path.read_text().splitlines():
        match = BOX_HEADER.match(line)
        if match:
            current = modules.setdefault(match.group(1), {})
            continue
        if line.startswith("endmodule"):
            current = None
            continue
        match = DECLARATION.match(line)
        if current is not None and match and match.group(1) != "wire":
            current[match.group(4)] = (match.group(1), declared_width(match))
    for cell, pins in modules.items():
        for pin, (direction, _) in pins.items():
            if pin_direction(pin) != direction:
                raise NetlistError(f"{cell}.{pin} is an {direction}, against its suffix")
    return modules


def read_box_parameters(path):
    """Module and parameter list of every box named box__hash in a file of box definitions."""
    found = {}
    for line in path.read_text().splitlines():
        match = BOX_PARAMETERS.match(line)
        if match:
            found[match.group(1)] = (match.group(2), match.group(3))
    return found


def pin_port(name, pin):
    """The unit port that stands for one pin of one box instance."""
    return "box__" + re.sub(r"\W", "_", name.lstrip("\\")) + "__" + pin


def bit_of(port, width, position):
    return port if width == 1 else f"{port}[{position}]"


def box_pin_ports(instances, box_pins):
    """Unit ports in place of every box pin, as name, unit direction and width."""
    ports = {}
    for cell, name, _ in instances:
        if cell not in box_pins:
            raise NetlistError(f"{name}: no definition of box {cell}")
        for pin, (direction, width) in box_pins[cell].items():
            port = pin_port(name, pin)
            if port in ports:
                raise NetlistError(f"two box pins take the port name {port}")
            ports[port] = ("input" if direction == "output" else "output", width)
    return ports


def connected_pins(cell, name, pins, box_pins, bitwise=True):
    for pin, bits in pins:
        if pin not in box_pins[cell]:
            raise NetlistError(f"{name}: box {cell} has no pin {pin}")
        width = box_pins[cell][pin][1]
        if bitwise and bits and len(bits) != width:
            raise NetlistError(f"{name}.{pin}: {len(bits)} bits connected, the box has {width}")
        yield pin, width, bits


def rewrite(lines, dropped, added, assigns):
    """The module with ports dropped and added, and the lines that connect them."""
    start = next(index for index, line in enumerate(lines) if line.startswith("module "))
    end = next(index for index in range(start, len(lines)) if lines[index].rstrip().endswith(");"))
    header = " ".join(lines[start:end + 1])
    opening = header.index("(")
    names = [item.strip() for item in header[opening + 1:header.rindex(")")].split(",")]
    missing = set(dropped) - set(names)
    if missing:
        raise NetlistError(f"{len(missing)} ports to replace are not in the header, such as {sorted(missing)[0]}")
    names = [item for item in names if item and item not in dropped] + list(added)
    text = lines[:start] + [header[:opening].rstrip() + " (" + ",\n    ".join(spaced(item) for item in names) + ");"]

    wires = {match.group(4) for match in map(DECLARATION.match, lines) if match and match.group(1) == "wire"}
    body = []
    for line in lines[end + 1:]:
        match = DECLARATION.match(line)
        if match and match.group(1) != "wire" and match.group(4) in dropped:
            if match.group(4) in wires:
                continue
            line = line.replace(match.group(1), "wire", 1)
        if line.startswith("endmodule"):
            for port, (direction, width) in added.items():
                body.append(f"  {direction} {'' if width == 1 else f'[{width - 1}:0] '}{port};")
            body += [f"  assign {target} = {source};" for target, source in assigns]
        body.append(line)
    return text + body


def port_list(lines):
    ports = []
    for match in map(DECLARATION.match, lines):
        if match and match.group(1) != "wire":
            ports.append(f"{match.group(1)} {declared_width(match)} {match.group(4)}")
    return sorted(ports)


def reference_pins(lines, boxes, box_pins):
    """A reference with its box instances replaced by one port for each box pin."""
    kept, instances = split_instances(lines, set(boxes))
    added = box_pin_ports(instances, box_pins)
    assigns = []
    for cell, name, pins in instances:
        for pin, _, bits in connected_pins(cell, name, pins, box_pins, bitwise=False):
            if not bits:
                continue
            expression = bits[0] if len(bits) == 1 else "{ " + ", ".join(bits) + " }"
            port = pin_port(name, pin)
            if box_pins[cell][pin][0] == "output":
                assigns.append((spaced(expression), port))
            else:
                assigns.append((port, spaced(expression)))
    return rewrite(kept, set(), added, assigns)


def routed_pins(lines, plan, box_pins):
    """A routed netlist whose ports in place of the boxes are renamed to the box pins they stand for.

    A box input that has no port of its own, such as a constant or a net from another box, is
    connected as the netlist with the boxes has it, so that the reference checks it too."""
    declared = {match.group(4) for match in map(DECLARATION.match, lines) if match and match.group(1) != "wire"}
    planned = set(plan.ports) | set(plan.new_inputs) | set(plan.new_outputs)
    if declared != planned:
        extra = sorted(declared - planned)
        lacking = sorted(planned - declared)
        raise NetlistError(f"the routed ports differ from the plan: {len(extra)} extra {extra[:3]}, "
                           f"{len(lacking)} lacking {lacking[:3]}")

    net_port = {bit: bit for bit in plan.new_inputs if bit in plan.wires}
    net_port.update({target: source for source, target in plan.buffers})
    added = box_pin_ports(plan.instances, box_pins)
    drivers = {}
    for cell, name, pins in plan.instances:
        for pin, width, bits in connected_pins(cell, name, pins, box_pins):
            if box_pins[cell][pin][0] == "output":
                for index, bit in enumerate(bits):
                    drivers[bit] = bit_of(pin_port(name, pin), width, width - 1 - index)

    dropped = set()
    assigns = []
    for cell, name, pins in plan.instances:
        for pin, width, bits in connected_pins(cell, name, pins, box_pins):
            for index, bit in enumerate(bits):
                box_bit = bit_of(pin_port(name, pin), width, width - 1 - index)
                if box_pins[cell][pin][0] == "output":
                    if bit in net_port:
                        dropped.add(net_port[bit])
                        assigns.append((spaced(net_port[bit]), box_bit))
                elif bit in plan.new_outputs:
                    dropped.add(bit)
                    assigns.append((box_bit, spaced(bit)))
                elif bit in drivers:
                    assigns.append((box_bit, drivers[bit]))
                elif re.sub(r"\[\d+\]$", "", bit) in plan.ports or CONSTANT.match(bit):
                    assigns.append((box_bit, spaced(bit)))
                else:
                    raise NetlistError(f"{name}.{pin} reads {bit}, which is no port, box output or constant")
    unplaced = (set(plan.new_inputs) | set(plan.new_outputs)) - dropped
    if unplaced:
        raise NetlistError(f"{len(unplaced)} routed ports stand for no box pin, such as {sorted(unplaced)[0]}")
    return rewrite(lines, dropped, added, assigns)


def declare(direction, width, name):
    return f"  {direction} {'' if width == 1 else f'[{width - 1}:0] '}{spaced(name)};"


def connect(pins):
    return ",\n".join(f"    .{pin}({spaced(net)})" for pin, net in pins)


def wrapper(lines, plan, boxes, box_pins, box_parameters, netlist_boxes):
    """The unit as the RTL has it, from a routed netlist with one port for each box pin and the boxes.

    The routed module is renamed to unit__routed. A box with parameters is a module of its own
    that sets them on the box, or that leaves them out for a box taken from its own netlist."""
    start = next(index for index, line in enumerate(lines) if line.startswith("module "))
    top = lines[start].split()[1].split("(")[0]
    routed = f"{top}__routed"
    lines = lines[:start] + [lines[start].replace(f"module {top} ", f"module {routed} ", 1)] + lines[start + 1:]

    added = box_pin_ports(plan.instances, box_pins)
    ports = []
    for match in map(DECLARATION.match, lines):
        if match and match.group(1) != "wire" and match.group(4) not in added:
            ports.append((match.group(1), declared_width(match), match.group(4)))
    if {name for _, _, name in ports} != set(plan.ports):
        raise NetlistError("the routed netlist has other ports than the netlist with the boxes")

    text = [f"module {top} (" + ",\n    ".join(spaced(name) for _, _, name in ports) + ");"]
    text += [declare(direction, width, name) for direction, width, name in ports]
    text += [declare("wire", width, port) for port, (_, width) in added.items()]
    connections = [(name, name) for _, _, name in ports] + [(port, port) for port in added]
    text += [f"  {routed} u_routed (", connect(connections), "  );"]
    for cell, name, _ in plan.instances:
        pins = [(pin, pin_port(name, pin)) for pin in box_pins[cell]]
        text += [f"  {cell} {spaced(name)} (", connect(pins), "  );"]
    text.append("endmodule")

    for cell in sorted({cell for cell, _, _ in plan.instances}):
        if cell in boxes:
            continue
        if cell not in box_parameters:
            raise NetlistError(f"box {cell} has no parameters in the box definitions")
        module, parameters = box_parameters[cell]
        if module in netlist_boxes:
            parameters = ""
        pins = box_pins[cell]
        text += ["", f"module {cell} (" + ", ".join(pins) + ");"]
        text += [declare(direction, width, pin) for pin, (direction, width) in pins.items()]
        setting = f"{parameters} " if parameters else ""
        text += [f"  {module} {setting}u_box (", connect([(pin, pin) for pin in pins]), "  );", "endmodule"]
    return lines, text


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=pathlib.Path)
    parser.add_argument("out", type=pathlib.Path)
    parser.add_argument("boxes", nargs="+", help="module names of the black boxes")
    parser.add_argument("--pins", type=pathlib.Path, metavar="BOXES",
                        help="give every pin of the boxes defined in BOXES a port of its own, and list the ports in OUT.ports")
    parser.add_argument("--boxed", type=pathlib.Path,
                        help="with --pins: the netlist is routed, and BOXED is its synthesized netlist with the boxes")
    parser.add_argument("--wrap", type=pathlib.Path, metavar="WRAPPER",
                        help="with --boxed: rename the routed module in OUT to UNIT__routed, and write the unit "
                             "with it and its boxes to WRAPPER")
    parser.add_argument("--netlist-box", action="append", default=[], metavar="BOX",
                        help="with --wrap: a box taken from its own netlist, which has no parameters")
    args = parser.parse_args()

    lines = args.netlist.read_text().splitlines()
    if args.pins is None:
        plan = Plan(lines, args.boxes)
        plan.write(args.out)
        print(f"{len(plan.instances)} black boxes, {len(plan.new_inputs)} input and "
              f"{len(plan.new_outputs)} output ports added")
        return 0

    box_pins = read_box_pins(args.pins)
    if args.boxed is None:
        text = reference_pins(lines, args.boxes, box_pins)
    else:
        plan = Plan(args.boxed.read_text().splitlines(), args.boxes)
        text = routed_pins(lines, plan, box_pins)
        if args.wrap is not None:
            text, unit = wrapper(text, plan, set(args.boxes), box_pins, read_box_parameters(args.pins),
                                 set(args.netlist_box))
            args.wrap.write_text("\n".join(unit) + "\n")
    args.out.write_text("\n".join(text) + "\n")
    ports = port_list(text)
    args.out.with_name(args.out.name + ".ports").write_text("\n".join(ports) + "\n")
    print(f"{sum(port.startswith('input') for port in ports)} input and "
          f"{sum(port.startswith('output') for port in ports)} output ports")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except NetlistError as error:
        sys.exit(f"box_ports.py: {error}")
