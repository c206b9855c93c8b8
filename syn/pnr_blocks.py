#!/usr/bin/env python3
"""Layout blocks of the Management core, from its unit netlists (syn/syn.mk pnr-blocks).

pnr_blocks.py plan BUILD MAX UNIT...
    Writes BUILD/pnr_plan.txt or the file PNR_PLAN (environment) (one line per block known so
    far: block, unit, module, cut instances) and prints the blocks that have no netlist in BUILD yet. A unit of at most MAX
    cells (its synth-units netlist, BUILD/<unit>/mgmt/synth_stat.txt) is one block. A larger
    unit is split: every instance in it of a module of the unit's own hierarchy (not of
    rtl/common, whose cells stay with their parent) is a block, one per module, so that a
    repeated sub-module (instances of one parameterization: read_slang gives them one module)
    is one block; the rest of the unit is its glue block, with those instances cut out. A
    sub-module block over MAX cells (its own netlist) is split again the same way.
pnr_blocks.py table BUILD MAX UNIT...
    Prints the block table (reStructuredText, the block list of syn/pnr_blocks.txt): per
    block its unit, instances, cells, area, port bits, layout utilization, run-time settings
    (Fast) and post-synthesis slack; a planned block without a netlist is a row of "-".
    Exit status 1 when a block is not synthesized or over MAX cells.

The hierarchy is the unit's elaborated design as the flow keeps it (1_1_yosys_canonicalize.rtlil
of its synth-units run): modules <module>$<path of their first instance>, one per
parameterization. Block names: the unit, or <unit>__<instance path> (path elements joined by
"__", characters other than letters, digits and "_" replaced by "_"), or <...>__glue. A block's
layout utilization is 40 % or less where its ports need a larger die perimeter (two tracks
apart on M4/M5, 0.096 um per port bit, on a square die); a block with at least PNR_FAST_SLACK
(environment, default 600 ps) of post-synthesis slack after repair_design gets the run-time
settings of syn/config.mk (ELM_PNR_FAST).
"""

import math
import os
import re
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(HERE)
sys.path.insert(0, HERE)

import sta_levels  # noqa: E402

MAX_UTIL = 40
PORT_PITCH_UM = 0.096
PIN_MARGIN = 1.05


def fail(msg):
    print(f"FAIL pnr_blocks: {msg}", file=sys.stderr)
    sys.exit(1)


def common_modules():
    """Module names of rtl/common (instances of them stay in their parent's block)."""
    names = set()
    common = os.path.join(ROOT, "rtl", "common")
    for f in sorted(os.listdir(common)):
        if f.endswith(".sv"):
            with open(os.path.join(common, f), encoding="utf-8") as fh:
                names.update(re.findall(r"^\s*module\s+(\w+)", fh.read(), re.M))
    return names


def flow_dir(build, block, kind):
    return os.path.join(build, block, "mgmt", kind, "asap7", block, "mgmt")


def hierarchy(build, unit):
    """{module: [(instance, module of the instance)]} of the unit's elaborated design."""
    path = os.path.join(flow_dir(build, unit, "results"), "1_1_yosys_canonicalize.rtlil")
    if not os.path.exists(path):
        fail(f"missing {path} (synth-units first)")
    mods, cur = {}, None
    with open(path, encoding="utf-8") as fh:
        for line in fh:
            m = re.match(r"^module \\(\S+)", line)
            if m:
                cur = m.group(1)
                mods[cur] = []
                continue
            m = re.match(r"^\s+cell \\(\S+) \\(\S+)", line)
            if m and cur is not None:
                mods[cur].append((m.group(2), m.group(1)))
    return mods


def stat(build, block):
    """(cells, area um2, port bits) of a block's netlist, or None when not synthesized."""
    path = os.path.join(build, block, "mgmt", "synth_stat.txt")
    if not os.path.exists(path):
        return None
    cells, area = sta_levels.synth_stat(path)
    with open(path, encoding="utf-8") as fh:
        ports = re.findall(r"^\s+(\d+)\s+-?\s*port bits$", fh.read(), re.M)
    if cells is None or area is None or not ports:
        fail(f"no cell count, area or port bits in {path}")
    return cells, area, int(ports[0])


def slack(build, block):
    """Post-synthesis WNS after repair_design (ps) of a block, or None."""
    path = os.path.join(build, block, "mgmt", "sta_wc_rep_summary.rpt")
    if not os.path.exists(path):
        return None
    with open(path, encoding="utf-8") as fh:
        m = re.search(r"^wns_ps\s+(-?[\d.]+)$", fh.read(), re.M)
    if not m:
        fail(f"no wns_ps line in {path}")
    return float(m.group(1))


def flat(name):
    return re.sub(r"[^A-Za-z0-9_]", "_", name)


def plan(build, limit, units):
    """Blocks as (block, unit, module, cut, instances) and the blocks still to synthesize."""
    common = common_modules()
    blocks, todo = [], []

    def split(unit, mods, module, prefix):
        children = {}
        for inst, child in mods.get(module, []):
            base = child.split("$")[0]
            if child in mods and "$" in child and base not in common:
                children.setdefault(child, []).append(inst)
        if not children:
            # nothing to split off: the module is one block (over the limit: the table fails)
            blocks.append((prefix, unit, module, [], 1))
            return
        glue = f"{prefix}__glue"
        blocks.append((glue, unit, module, [i for insts in children.values() for i in insts], 1))
        for child, insts in children.items():
            name = f"{prefix}__{flat(insts[0])}"
            st = stat(build, name)
            if st is not None and st[0] > limit:
                split(unit, mods, child, name)
                continue
            blocks.append((name, unit, child, [], len(insts)))

    for unit in units:
        st = stat(build, unit)
        if st is None:
            fail(f"no netlist of unit {unit} in {build} (synth-units first)")
        if st[0] <= limit:
            blocks.append((unit, unit, unit, [], 1))
        else:
            split(unit, hierarchy(build, unit), unit, unit)
    for b in blocks:
        if stat(build, b[0]) is None:
            todo.append(b[0])
    return blocks, todo


def util(area, ports):
    """Layout utilization in %: MAX_UTIL, or the pin limit (one decimal, rounded down)."""
    side = ports * PORT_PITCH_UM * PIN_MARGIN / 4.0
    if side == 0:
        return MAX_UTIL
    return max(0.1, min(MAX_UTIL, math.floor(1000.0 * area / (side * side)) / 10.0))


def main(argv):
    if len(argv) < 5 or argv[1] not in ("plan", "table"):
        fail("usage: pnr_blocks.py plan|table BUILD MAX UNIT...")
    build, limit, units = argv[2], int(argv[3]), argv[4:]
    blocks, todo = plan(build, limit, units)
    if argv[1] == "plan":
        plan_file = os.environ.get("PNR_PLAN") or os.path.join(build, "pnr_plan.txt")
        with open(plan_file, "w", encoding="utf-8") as fh:
            for name, unit, module, cut, _ in blocks:
                fh.write(" ".join([name, unit, module] + cut) + "\n")
        print(" ".join(todo))
        return
    fast_slack = float(os.environ.get("PNR_FAST_SLACK", "600"))
    table, bad = [], []
    for name, unit, _, _, insts in blocks:
        st, wns = stat(build, name), slack(build, name)
        if st is None or wns is None:
            # a planned block not synthesized yet: listed, and the table fails
            table.append((name, unit, str(insts)) + ("-",) * 6)
            bad.append(name)
            continue
        cells, area, ports = st
        if cells > limit:
            bad.append(name)
        table.append((name, unit, str(insts), f"{cells:,}", f"{area:,.1f}", f"{ports:,}",
                      f"{util(area, ports):g}", "1" if wns >= fast_slack else "0", f"{wns:.1f}"))
    head = ("Block", "Unit", "Inst", "Cells", "Area um2", "Ports", "Util", "Fast", "WNS ps")
    table = [head] + table
    width = [max(len(r[i]) for r in table) for i in range(len(head))]
    rule = "  ".join("=" * w for w in width)
    print(".. Generated by syn/pnr_blocks.py table (make -f syn/syn.mk pnr-blocks) from the")
    print(f"   Management unit and block netlists of {len(units)} units (cell limit {limit});")
    print("   not edited by hand.")
    print()
    print(rule)
    for k, r in enumerate(table):
        print("  ".join(c.ljust(w) if i < 2 else c.rjust(w) for i, (c, w) in
                        enumerate(zip(r, width))).rstrip())
        if k == 0:
            print(rule)
    print(rule)
    if bad:
        fail("blocks not synthesized or over the cell limit: " + " ".join(bad))


if __name__ == "__main__":
    main(sys.argv)
