#!/usr/bin/env python3
"""Split a unit's netlist along its kept submodules

usage: split_netlist.py NETLIST UNIT OUT_DIR MODULE...

The netlist holds the unit and the listed submodules as separate modules.
Each instance of a listed submodule leaves the unit and becomes a layout of
its own. The rest of the unit (UNIT_rest) gets a port for each pin of the
instances it lost, behind a buffer or a tie cell, so that it is a netlist of
cells only. UNIT_join.json lists what join_pieces.py needs to join the routed
pieces again under the unit's name for the equivalence check.
"""

import json
import re
import sys
from pathlib import Path

BUFFER = ("BUFx2_ASAP7_75t_R", "A", "Y")
TIE_HIGH = ("TIEHIx1_ASAP7_75t_R", "H")
TIE_LOW = ("TIELOx1_ASAP7_75t_R", "L")
SHARED_INPUTS = ("clk", "rst_n")
CLOCK = "clk"


def parse_modules(text):
    """Map each module name to its header ports, declarations and body."""
    modules = {}
    for match in re.finditer(r"^module (\S+)\((.*?)\);\n(.*?)^endmodule", text, re.S | re.M):
        name, header, body = match.groups()
        ports = [port.strip() for port in header.split(",")]
        widths = {}
        directions = {}
        for declaration in re.finditer(r"^\s*(input|output|inout|wire)\s*(\[(\d+):(\d+)\])?\s*(\S+);", body, re.M):
            kind, _, high, low, net = declaration.groups()
            width = abs(int(high) - int(low)) + 1 if high else 1
            widths[net] = (width, int(high) if high else None, int(low) if low else None)
            if kind != "wire":
                directions[net] = kind
        modules[name] = {"ports": ports, "body": body, "widths": widths, "directions": directions}
    return modules


def expand(expression, widths):
    """List the bits of a connection, most significant first."""
    expression = expression.strip()
    if expression.startswith("{"):
        bits = []
        for part in split_concat(expression[1:-1]):
            bits.extend(expand(part, widths))
        return bits
    constant = re.fullmatch(r"(\d+)'([bhd])([0-9a-fA-FxXzZ_]+)", expression)
    if constant:
        size, base, digits = int(constant.group(1)), constant.group(2), constant.group(3).replace("_", "")
        value = int(digits, {"b": 2, "h": 16, "d": 10}[base])
        return ["1'b1" if (value >> index) & 1 else "1'b0" for index in reversed(range(size))]
    if re.fullmatch(r"\\?\S+\s*\[\d+\]", expression) or expression not in widths:
        return [expression]
    width, high, low = widths[expression]
    if high is None:
        return [expression]
    step = -1 if high >= low else 1
    return [f"{expression}[{index}]" for index in range(high, low + step, step)]


def split_concat(text):
    parts = []
    depth = 0
    current = ""
    for character in text:
        if character == "{":
            depth += 1
        elif character == "}":
            depth -= 1
        if character == "," and depth == 0:
            parts.append(current)
            current = ""
        else:
            current += character
    if current.strip():
        parts.append(current)
    return parts


def main():
    if len(sys.argv) < 5:
        print(__doc__)
        return 2
    netlist, unit, out_dir = Path(sys.argv[1]), sys.argv[2], Path(sys.argv[3])
    split_modules = sys.argv[4:]
    out_dir.mkdir(parents=True, exist_ok=True)
    modules = parse_modules(netlist.read_text())
    if unit not in modules:
        raise SystemExit(f"split: no module {unit} in {netlist}")
    top = modules[unit]
    body = top["body"]

    # Write each split module as a layout of its own
    for name in split_modules:
        if name not in modules:
            raise SystemExit(f"split: no module {name} in {netlist}")
        text = netlist.read_text()
        start = text.index(f"module {name}(")
        end = text.index("endmodule", start) + len("endmodule")
        (out_dir / f"{name}.v").write_text(text[start:end] + "\n")
        print(f"split: {name} written to {out_dir / (name + '.v')}")

    # Take the instances out of the unit
    new_ports = []
    new_declarations = []
    new_cells = []
    wrapper_instances = []
    cell_index = 0
    instance_pattern = re.compile(r"^  (" + "|".join(map(re.escape, split_modules)) + r") (\S+) \(\n(.*?)\n  \);\n", re.S | re.M)
    for match in list(instance_pattern.finditer(body)):
        module, instance, connections = match.groups()
        child = modules[module]
        wrapper_pins = []
        for pin, expression in re.findall(r"\.(\S+?)\((.*?)\)(?:,\n|$)", connections, re.S):
            # A reset that synthesis buffered reaches the piece through a port of the rest
            if pin in SHARED_INPUTS and expression.strip() == pin:
                wrapper_pins.append(f".{pin}({pin})")
                continue
            if pin == CLOCK:
                raise SystemExit(f"split: {instance}.{pin} is not the unit's own {pin}")
            if not expression.strip():
                continue
            direction = child["directions"][pin]
            width = child["widths"][pin][0]
            bits = expand(expression, top["widths"])
            if len(bits) != width:
                raise SystemExit(f"split: {instance}.{pin} has {len(bits)} bits, the module {width}")
            port = f"{instance}_{pin}"
            rest_direction = "output" if direction == "input" else "input"
            new_ports.append(port)
            range_text = f"[{width - 1}:0] " if width > 1 else ""
            new_declarations.append(f"  {rest_direction} {range_text}{port};")
            wrapper_pins.append(f".{pin}({port})")
            for position, bit in enumerate(bits):
                index = width - 1 - position
                port_bit = f"{port}[{index}]" if width > 1 else port
                cell_index += 1
                cell_name = f"split_{cell_index}"
                if direction == "input" and bit in ("1'b1", "1'b0"):
                    cell, pin_name = TIE_HIGH if bit == "1'b1" else TIE_LOW
                    new_cells.append(f"  {cell} {cell_name} (\n    .{pin_name}({port_bit})\n  );")
                elif direction == "input":
                    new_cells.append(f"  {BUFFER[0]} {cell_name} (\n    .{BUFFER[1]}({bit}),\n    .{BUFFER[2]}({port_bit})\n  );")
                else:
                    new_cells.append(f"  {BUFFER[0]} {cell_name} (\n    .{BUFFER[1]}({port_bit}),\n    .{BUFFER[2]}({bit})\n  );")
        wrapper_instances.append((module, instance, wrapper_pins))
        body = body.replace(match.group(0), "")
        print(f"split: {instance} ({module}) taken out of {unit}")
    if not wrapper_instances:
        raise SystemExit(f"split: no instance of {' '.join(split_modules)} in {unit}")

    # Write the rest of the unit
    rest = f"{unit}_rest"
    header = ",\n    ".join(top["ports"] + new_ports)
    rest_text = f"module {rest}({header});\n" + "\n".join(new_declarations) + "\n" + body + "\n".join(new_cells) + "\nendmodule\n"
    (out_dir / f"{rest}.v").write_text(rest_text)
    print(f"split: {rest} written with {len(new_ports)} new ports and {cell_index} buffer and tie cells")

    # Note the pieces that join the routed rest under the unit's name
    instances = []
    for module, instance, pins in wrapper_instances:
        instances.append(f"  {module} {instance} (\n    " + ",\n    ".join(pins) + "\n  );")
    join = {"unit": unit, "rest": rest, "ports": top["ports"], "new_ports": new_ports, "instances": "\n".join(instances)}
    (out_dir / f"{unit}_join.json").write_text(json.dumps(join, indent=1) + "\n")
    print(f"split: {unit}_join.json joins {rest} and {len(wrapper_instances)} pieces")
    return 0


if __name__ == "__main__":
    sys.exit(main())
