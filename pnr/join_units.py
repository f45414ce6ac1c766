#!/usr/bin/env python3
"""Joined netlist of the routed units

usage: join_units.py TOP_NETLIST PNR_ROOT SYNTH_ROOT BUILD OUT_DIR UNIT[:PIECE,...]...

Takes the top module brk_rsp from a synthesis that kept every unit as an
instance, and puts the routed netlist of each unit under it, a unit laid out
in pieces joined again from its routed pieces. Writes joined.v, the
read_spef commands of every layout at its instance path (parasitics.tcl) and
the list of layouts read (layouts.txt). Exits 1 when a unit, a piece, a
netlist or a parasitics file is missing.
"""

import json
import re
import subprocess
import sys
from pathlib import Path

TOP = "brk_rsp"


def module_text(text, name):
    """Return the text of one module of a netlist."""
    match = re.search(r"^module " + re.escape(name) + r"\s*\(.*?^endmodule\n?", text, re.S | re.M)
    if not match:
        raise SystemExit(f"join: no module {name}")
    return match.group(0)


def layout_files(pnr_root, folder):
    """Routed netlist and parasitics of one layout folder."""
    base = pnr_root / folder / "results" / "asap7" / folder.replace("-", "_") / "base"
    netlist = base / "6_final.v"
    spef = base / "6_final.spef"
    for path in (netlist, spef):
        if not path.is_file():
            raise SystemExit(f"join: missing {path}")
    return netlist, spef


def child_instances(instances_text):
    """Module and instance name of each piece in a join file."""
    return re.findall(r"^  (\S+) (\S+) \(", instances_text, re.M)


def rename_modules(text, names, prefix):
    """Give the modules in names, and their instances, a prefix."""
    for name in names:
        text = re.sub(r"^module " + re.escape(name) + r"(\s*\()", f"module {prefix}{name}\\1", text, flags=re.M)
        text = re.sub(r"^(\s+)" + re.escape(name) + r"(\s+\S+\s*\()", f"\\1{prefix}{name}\\2", text, flags=re.M)
    return text


def port_nets(text, module, ports):
    """Bits of the given ports of a module, as nets."""
    body = module_text(text, module)
    nets = []
    for port in ports:
        declaration = re.search(r"^\s*(?:input|output|wire)\s*(?:\[(\d+):(\d+)\])?\s*" + re.escape(port) + r";", body, re.M)
        if not declaration:
            raise SystemExit(f"join: no declaration of {port} in {module}")
        if declaration.group(1) is None:
            nets.append(port)
        else:
            high, low = int(declaration.group(1)), int(declaration.group(2))
            nets.extend(f"{port}[{index}]" for index in range(min(high, low), max(high, low) + 1))
    return nets


def unit_netlist(unit, pieces, build, pnr_root, synth_root, path, spefs, boundaries):
    """Routed netlist of one unit, whole or joined from its pieces."""
    if not pieces:
        netlist, spef = layout_files(pnr_root, f"{build}-{unit}")
        text = netlist.read_text()
        module_text(text, unit)
        spefs.append((path, spef, f"{build}-{unit}"))
        return text

    # Join each routed rest with its pieces under its module's name
    modules = {}
    children = {}
    files = {}
    cuts = {}
    for piece in pieces:
        folder = f"{build}-{unit}-{piece}"
        netlist, spef = layout_files(pnr_root, folder)
        files[piece] = (spef, folder)
        if piece.endswith("_rest"):
            module = piece[: -len("_rest")]
            join_file = synth_root / f"{build}-{unit}" / "pieces" / f"{module}_join.json"
            if not join_file.is_file():
                raise SystemExit(f"join: missing {join_file}")
            joined = subprocess.run(["python3", str(Path(__file__).with_name("join_pieces.py")), str(netlist), str(join_file)],
                                    capture_output=True, text=True)
            if joined.returncode:
                raise SystemExit(f"join: {unit} {piece}: {joined.stderr.strip()}")
            modules[module] = joined.stdout
            join = json.loads(join_file.read_text())
            children[module] = child_instances(join["instances"])
            cuts[module] = port_nets(joined.stdout, module, join["new_ports"])
            files[module] = files.pop(piece)
        else:
            text = netlist.read_text()
            module_text(text, piece)
            modules[piece] = text
    if unit not in modules:
        raise SystemExit(f"join: {unit} has no routed rest among {' '.join(pieces)}")

    # Place each layout's parasitics at every instance of its module, and
    # note the nets between a rest and its pieces, which no layout holds
    def visit(module, instance_path):
        spef, folder = files[module]
        spefs.append((instance_path, spef, folder))
        boundaries.extend(f"{instance_path}/{net}" for net in cuts.get(module, []))
        for child, instance in children.get(module, []):
            if child not in modules:
                raise SystemExit(f"join: {unit} lacks the piece {child}")
            visit(child, f"{instance_path}/{instance}")

    visit(unit, path)

    # Keep the pieces of one unit apart from like-named pieces of another
    text = "\n".join(modules[name] for name in sorted(modules, key=lambda name: name != unit))
    return rename_modules(text, [name for name in modules if name != unit], f"{unit}__")


def main():
    if len(sys.argv) < 7:
        print(__doc__)
        return 2
    top_netlist, pnr_root, synth_root = Path(sys.argv[1]), Path(sys.argv[2]), Path(sys.argv[3])
    build, out_dir = sys.argv[4], Path(sys.argv[5])
    out_dir.mkdir(parents=True, exist_ok=True)

    # Find the instance of each unit in the top
    if not top_netlist.is_file():
        raise SystemExit(f"join: missing {top_netlist}")
    top = module_text(top_netlist.read_text(), TOP)
    units = {}
    for spec in sys.argv[6:]:
        unit, _, pieces = spec.partition(":")
        units[unit] = [piece for piece in pieces.split(",") if piece]
    paths = {}
    for unit in units:
        found = re.findall(r"^\s+" + re.escape(unit) + r"\s+(\S+)\s*\(", top, re.M)
        if len(found) != 1:
            raise SystemExit(f"join: {len(found)} instances of {unit} in {TOP}, expected one")
        paths[unit] = found[0]
    print(f"join: {TOP} from {top_netlist} with {len(units)} units")

    # Write the top and every routed unit
    spefs = []
    boundaries = []
    parts = [top]
    for unit, pieces in units.items():
        parts.append(unit_netlist(unit, pieces, build, pnr_root, synth_root, paths[unit], spefs, boundaries))
        print(f"join: {unit} as {paths[unit]}, {len(pieces) or 1} layout(s)")
    (out_dir / "joined.v").write_text("\n".join(parts))

    # Note the parasitics of every layout at its instance path
    with open(out_dir / "parasitics.tcl", "w") as handle:
        for path, spef, _ in spefs:
            handle.write(f"read_spef -path {path} {spef}\n")
    (out_dir / "boundaries.txt").write_text("".join(f"{net}\n" for net in boundaries))
    print(f"join: {len(boundaries)} nets between routed rests and their pieces")
    with open(out_dir / "layouts.txt", "w") as handle:
        for path, _, folder in spefs:
            handle.write(f"{path} {folder}\n")
    print(f"join: {len(spefs)} parasitics files at their instances, written to {out_dir}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
