#!/usr/bin/env python3
"""Port check of the stitched timing of syn/syn.mk (stitch-core).

stitch_ports.py BOXES UNIT=NETLIST...

BOXES is the Verilog file of the unit black boxes written by syn/stitch_glue.tcl: one module
per unit with the ports of its instance in the core. Each NETLIST is the synthesized netlist
of UNIT (synth-units, 1_2_yosys.v). The check fails (exit 1) when a netlist is missing, does
not hold a whole module named UNIT (up to its endmodule), or when a port differs in name,
direction or width from the black box; it prints one line per unit and every difference.
"""

import os
import re
import sys

MODULE_RE = re.compile(r"^\s*module\s+\\?([A-Za-z_][\w$]*)\s*\(")
PORT_RE = re.compile(r"^\s*(input|output|inout)\s+(?:(?:wire|reg|logic)\s+)?"
                     r"(?:\[(-?\d+):(-?\d+)\]\s+)?\\?([^\s;]+)\s*;")


def module_ports(path, wanted):
    """{module: {port: (direction, width)}} of the modules in wanted that path defines whole
    (a module without its endmodule, a netlist still being written, is left out)."""
    result = {}
    complete = set()
    current = None
    with open(path, encoding="utf-8", errors="replace") as fh:
        for line in fh:
            if current is None:
                m = MODULE_RE.match(line)
                if m and m.group(1) in wanted:
                    current = m.group(1)
                    result[current] = {}
                continue
            if line.startswith("endmodule"):
                complete.add(current)
                current = None
                if len(complete) == len(wanted):
                    break
                continue
            m = PORT_RE.match(line)
            if m:
                width = 1
                if m.group(2) is not None:
                    width = abs(int(m.group(2)) - int(m.group(3))) + 1
                result[current][m.group(4)] = (m.group(1), width)
    return {module: ports for module, ports in result.items() if module in complete}


def compare(unit, box, netlist):
    """Differences between the black box ports and the netlist ports of one unit."""
    diffs = []
    for port in sorted(set(box) | set(netlist)):
        if port not in netlist:
            diffs.append(f"{unit}: port {port} {box[port][0]} [{box[port][1]}] of the core "
                         f"instance is missing in the netlist")
        elif port not in box:
            diffs.append(f"{unit}: netlist port {port} {netlist[port][0]} [{netlist[port][1]}] "
                         f"is not a port of the core instance")
        elif box[port] != netlist[port]:
            diffs.append(f"{unit}: port {port} is {box[port][0]} [{box[port][1]}] in the core, "
                         f"{netlist[port][0]} [{netlist[port][1]}] in the netlist")
    return diffs


def main(argv):
    if len(argv) < 3:
        print(__doc__)
        return 2
    boxes_file = argv[1]
    pairs = []
    for arg in argv[2:]:
        unit, sep, path = arg.partition("=")
        if not sep:
            print(f"FAIL argument {arg}: not UNIT=NETLIST")
            return 1
        pairs.append((unit, path))
    units = {unit for unit, _ in pairs}
    if not os.path.exists(boxes_file):
        print(f"FAIL black box ports {boxes_file} missing")
        return 1
    boxes = module_ports(boxes_file, units)
    fail = False
    for unit, path in pairs:
        if unit not in boxes:
            print(f"FAIL {unit}: no black box in {boxes_file}")
            fail = True
            continue
        if not os.path.exists(path):
            print(f"FAIL {unit}: netlist {path} missing")
            fail = True
            continue
        found = module_ports(path, {unit})
        if unit not in found:
            print(f"FAIL {unit}: {path} holds no whole module {unit}")
            fail = True
            continue
        diffs = compare(unit, boxes[unit], found[unit])
        if diffs:
            fail = True
            print(f"FAIL {unit}: {len(diffs)} port differences")
            for diff in diffs[:40]:
                print(f"  {diff}")
            if len(diffs) > 40:
                print(f"  ... {len(diffs) - 40} more")
        else:
            bits = sum(width for _, width in boxes[unit].values())
            print(f"PASS {unit}: {len(boxes[unit])} ports, {bits} bits")
    return 1 if fail else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
