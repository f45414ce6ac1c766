#!/usr/bin/env python3
"""Join a routed rest and its pieces under the unit's name

usage: join_pieces.py ROUTED_REST JOIN_FILE > JOINED

The routed rest becomes the unit itself: its module takes the unit's name and
ports, the ports that the split added become wires, and the instances of the
pieces from JOIN_FILE (written by split_netlist.py) are added. The cells and
macros of the rest so keep the names that they have in the unit's RTL, which
the equivalence check pairs them by.
"""

import json
import re
import sys
from pathlib import Path


def main():
    if len(sys.argv) != 3:
        print(__doc__)
        return 2
    text = Path(sys.argv[1]).read_text()
    join = json.loads(Path(sys.argv[2]).read_text())
    print(f"join: {join['rest']} becomes {join['unit']} with {len(join['new_ports'])} ports as wires", file=sys.stderr)

    # Take the unit's name and ports
    header = re.search(r"^module " + re.escape(join["rest"]) + r"\s*\((.*?)\);", text, re.S | re.M)
    if not header:
        raise SystemExit(f"join: no module {join['rest']} in {sys.argv[1]}")
    ports = [port.strip() for port in header.group(1).split(",")]
    missing = sorted(set(join["ports"] + join["new_ports"]) - set(ports))
    if missing:
        raise SystemExit(f"join: {join['rest']} lacks the ports {' '.join(missing)}")
    body = text[header.end():]

    # Turn the added ports into wires
    for port in join["new_ports"]:
        body, count = re.subn(r"^(\s*)(input|output)(\s+(\[\d+:\d+\]\s+)?" + re.escape(port) + r";)", r"\1wire\3", body, flags=re.M)
        if count != 1:
            raise SystemExit(f"join: {count} declarations of port {port}")

    # Add the pieces before the end of the module
    end = body.rindex("endmodule")
    joined = f"module {join['unit']} ({', '.join(join['ports'])});" + body[:end] + join["instances"] + "\n" + body[end:]
    sys.stdout.write(text[:header.start()] + joined.rstrip() + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
