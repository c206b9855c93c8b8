#!/usr/bin/env python3
"""Port check of the stitched timing of syn/syn.mk (stitch-core), and register stubs.

stitch_ports.py BOXES UNIT=NETLIST...
stitch_ports.py --stub BOXES DIR UNIT...

BOXES is the Verilog file of the unit black boxes written by syn/stitch_glue.tcl: one module
per unit with the ports of its instance in the core. Each NETLIST is the synthesized netlist
of UNIT (synth-units, 1_2_yosys.v). The check fails (exit 1) when a netlist is missing, does
not hold a whole module named UNIT (up to its endmodule), or when a port differs in name,
direction or width from the black box; it prints one line per unit and every difference.

--stub writes DIR/UNIT.v for each UNIT: a stand-in netlist with the black box's ports and a
flip-flop of the library on every port bit (an input bit ends at a flip-flop's D, an output
bit starts at a flip-flop's output), clocked by clk_i. It stands for a unit whose netlist is
not there, when stitch-core is asked for it by name (STITCH_STUB_UNITS): the paths between
the other units are timed as they are, a path into or out of a stub ends or starts at its
port with no logic of the unit.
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


STUB_FLOP = "DFFHQNx1_ASAP7_75t_R"
STUB_TIE = "TIELOx1_ASAP7_75t_R"
STUB_CLOCK = "clk_i"
STUB_UNTIMED = ("rst_ni",)


def write_stub(unit, ports, path):
    """Stand-in netlist of unit: a flip-flop on every port bit (see --stub)."""
    if STUB_CLOCK not in ports:
        raise ValueError(f"{unit}: no {STUB_CLOCK} port for the stub's flip-flops")
    with open(path, "w", encoding="utf-8") as fh:
        fh.write(f"// Register stub of {unit} for stitched timing (syn/stitch_ports.py)\n")
        fh.write(f"module {unit}({', '.join(ports)});\n")
        for port, (direction, width) in ports.items():
            vector = f"[{width - 1}:0] " if width > 1 else ""
            fh.write(f"  {direction} {vector}{port};\n")
        fh.write("  wire stub_zero;\n")
        fh.write(f"  {STUB_TIE} stub_tie (.L(stub_zero));\n")
        count = 0
        for port, (direction, width) in ports.items():
            if port == STUB_CLOCK or port in STUB_UNTIMED or port.startswith("clk"):
                continue
            for bit in range(width):
                name = f"{port}[{bit}]" if width > 1 else port
                if direction == "input":
                    fh.write(f"  {STUB_FLOP} stub_{count} (.CLK({STUB_CLOCK}), .D({name}), "
                             f".QN());\n")
                else:
                    fh.write(f"  {STUB_FLOP} stub_{count} (.CLK({STUB_CLOCK}), .D(stub_zero), "
                             f".QN({name}));\n")
                count += 1
        fh.write("endmodule\n")


def stub_main(argv):
    """--stub BOXES DIR UNIT..."""
    if len(argv) < 3:
        print(__doc__)
        return 2
    boxes_file, out_dir, units = argv[0], argv[1], argv[2:]
    boxes = module_ports(boxes_file, set(units))
    os.makedirs(out_dir, exist_ok=True)
    for unit in units:
        if unit not in boxes:
            print(f"FAIL {unit}: no black box in {boxes_file}")
            return 1
        write_stub(unit, boxes[unit], os.path.join(out_dir, f"{unit}.v"))
        print(f"STUB {unit}: {len(boxes[unit])} ports, a flip-flop per bit")
    return 0


def main(argv):
    if len(argv) > 1 and argv[1] == "--stub":
        return stub_main(argv[2:])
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
