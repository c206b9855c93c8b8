#!/usr/bin/env python3
"""Summaries of the post-synthesis reports of syn/syn.mk.

sta_levels.py DIR                  writes DIR/<tag>_levels.rpt for the tags sta_wc (netlist as
                                   synthesized) and sta_wc_rep (after repair_design): cells,
                                   area, WNS, TNS, WNS per path group and the five worst paths
                                   (slack, arrival, logic levels, start, end) of one top
sta_levels.py --cells DIR          prints the cell count of DIR/synth_stat.txt
sta_levels.py --table BUILD CFG U  prints one line per unit U of configuration CFG

DIR is build/syn/<top>/<cfg>. Logic levels count the cells between the start point and the
end point of a path (buffers and inverters included, the launching register or macro not).
"""

import os
import re
import sys

GROUPS = ("reg2reg", "in2reg", "reg2out", "in2out", "clk_core", "clk_ref")
CELL_RE = re.compile(r"^\s+(\d+\s+)?[-\d.]+\s+[-\d.]+\s+[\^v]\s+(\S+)\s+\((\S+)\)\s*$")


def flops(path):
    """Flip-flops (every DFF cell) of a Yosys stat report, or None."""
    if not os.path.exists(path):
        return None
    count = None
    with open(path, encoding="utf-8") as fh:
        for line in fh:
            m = re.match(r"^\s+(\d+)\s+[\d.eE+]+\s+DFF\S*\s*$", line)
            if m:
                count = (count or 0) + int(m.group(1))
    return count


def synth_stat(path):
    """(cells, area in um^2) of a Yosys stat report."""
    cells = None
    area = None
    if not os.path.exists(path):
        return cells, area
    with open(path, encoding="utf-8") as fh:
        for line in fh:
            m = re.match(r"^\s+(\d+)\s+([\d.eE+]+)\s+cells\s*$", line)
            if m and cells is None:
                cells = int(m.group(1))
                area = float(m.group(2))
            m = re.match(r"^\s*Chip area for (top )?module.*:\s+([\d.eE+]+)", line)
            if m:
                area = float(m.group(2))
            m = re.match(r"^\s+Number of cells:\s+(\d+)", line)
            if m and cells is None:
                cells = int(m.group(1))
    return cells, area


def summary(path):
    """Key/value pairs of sta_wc_summary.rpt."""
    out = {}
    if os.path.exists(path):
        with open(path, encoding="utf-8") as fh:
            for line in fh:
                parts = line.split()
                if len(parts) == 2:
                    out[parts[0]] = parts[1]
    return out


def paths(path):
    """Paths of an OpenSTA report_checks report: start, end, levels, arrival, slack."""
    result = []
    if not os.path.exists(path):
        return result
    cur = None
    section = None
    with open(path, encoding="utf-8") as fh:
        lines = fh.read().splitlines()
    i = 0
    while i < len(lines):
        line = lines[i]
        if line.startswith("Startpoint:"):
            cur = {"start": line.split(":", 1)[1].strip().split(" (")[0], "cells": [],
                   "start_is_port": "input port" in line}
            section = None
        elif line.startswith("Endpoint:") and cur is not None:
            cur["end"] = line.split(":", 1)[1].strip().split(" (")[0]
        elif cur is not None and line.startswith("-----") and section is None:
            section = "arrival"
        elif cur is not None and section == "arrival":
            if "data arrival time" in line:
                cur["arrival"] = float(line.split()[0])
                section = "required"
            else:
                m = CELL_RE.match(line)
                if m and m.group(3) not in ("in", "out"):
                    inst = m.group(2).rsplit("/", 1)[0]
                    if not cur["cells"] or cur["cells"][-1] != inst:
                        cur["cells"].append(inst)
        elif cur is not None and "slack (" in line:
            cur["slack"] = float(line.split()[0])
            cells = cur["cells"]
            # The first instance of a register-launched path is the launching register.
            levels = len(cells) if cur["start_is_port"] else max(len(cells) - 1, 0)
            # The end register's D pin closes the list; it is not a logic level.
            if not cur["end"].endswith("(out)") and cells and "end" in cur:
                end_inst = cur["end"]
                if cells[-1] == end_inst or cells[-1] == end_inst.rsplit("/", 1)[0]:
                    levels -= 1
            cur["levels"] = levels
            result.append(cur)
            cur = None
            section = None
        i += 1
    return result


TAGS = ("sta_wc", "sta_wc_rep")
# Per-corner figures of the summary: reset release, hold, port hold
MIN_KEYS = ("recovery_wns_ps", "removal_wns_ps", "hold_wns_ps", "hold_failing_endpoints",
            "in_hold_wns_ps", "out_hold_wns_ps")


def write_levels(top_dir, tag):
    cells, area = synth_stat(os.path.join(top_dir, "synth_stat.txt"))
    summ = summary(os.path.join(top_dir, f"{tag}_summary.rpt"))
    # The report holds five paths per path group: keep the five worst of all.
    plist = sorted(paths(os.path.join(top_dir, f"{tag}_paths.rpt")),
                   key=lambda p: p["slack"])[:5]
    r2r = paths(os.path.join(top_dir, f"{tag}_reg2reg.rpt"))
    out = os.path.join(top_dir, f"{tag}_levels.rpt")
    with open(out, "w", encoding="utf-8") as fh:
        fh.write(f"top {summ.get('top', '?')}\n")
        fh.write(f"netlist {'after repair_design' if tag.endswith('_rep') else 'as synthesized'}\n")
        fh.write(f"cells {cells}\n")
        fh.write(f"area_um2 {area}\n")
        fh.write(f"wns_ps {summ.get('wns_ps', '?')}\n")
        fh.write(f"tns_ps {summ.get('tns_ps', '?')}\n")
        fh.write(f"failing_endpoints {summ.get('failing_endpoints', '?')}\n")
        for group in GROUPS:
            fh.write(f"wns_{group}_ps {summ.get(f'wns_{group}_ps', '-')}\n")
        fh.write(f"reset_pins {summ.get('reset_pins', '-')}\n")
        for corner in ("wc", "bc"):
            for key in MIN_KEYS:
                fh.write(f"{corner}_{key} {summ.get(f'{corner}_{key}', '-')}\n")
        for title, plist in (("five worst paths", plist), ("five worst reg2reg paths", r2r)):
            fh.write(f"{title}: slack_ps arrival_ps levels start -> end\n")
            for p in plist:
                fh.write(f"{p['slack']:.1f} {p.get('arrival', 0.0):.1f} {p['levels']} "
                         f"{p['start']} -> {p['end']}\n")


def both(summ, key):
    """The worse of the WC and BC figures of a summary key ("-" when either is missing)."""
    vals = [summ.get(f"{c}_{key}", "-") for c in ("wc", "bc")]
    if "none" in vals:
        return "none"
    try:
        return f"{min(float(v) for v in vals):.1f}"
    except ValueError:
        return "-"


def table(build, cfg, units):
    print("WNS raw: netlist as synthesized; rep: after repair_design; r2r: register to register")
    print("(WNS: setup and recovery, slow corner); after repair_design: recovery at WC, and")
    print("removal, hold, input-port and output-port hold, the worse of WC and BC")
    print(f"{'unit':<14} {'cfg':<5} {'cells':>7} {'flops':>6} {'area_um2':>9} {'wns_raw':>8} "
          f"{'wns_rep':>8} {'tns_rep':>9} {'fail_rep':>8} {'r2r_rep':>8} {'recov':>7} "
          f"{'remov':>7} {'hold':>7} {'in_hold':>7} {'outhold':>7}  "
          f"worst path after repair (levels)")
    for u in units:
        d = os.path.join(build, u, cfg)
        cells, area = synth_stat(os.path.join(d, "synth_stat.txt"))
        nff = flops(os.path.join(d, "synth_stat.txt"))
        raw = summary(os.path.join(d, "sta_wc_summary.rpt"))
        rep = summary(os.path.join(d, "sta_wc_rep_summary.rpt"))
        plist = sorted(paths(os.path.join(d, "sta_wc_rep_paths.rpt")), key=lambda p: p["slack"])
        worst = f"{plist[0]['start']} -> {plist[0]['end']} ({plist[0]['levels']})" \
            if plist else "-"
        area_s = f"{area:.1f}" if area is not None else "-"
        print(f"{u:<14} {cfg:<5} {str(cells if cells is not None else '-'):>7} "
              f"{str(nff if nff is not None else '-'):>6} {area_s:>9} {raw.get('wns_ps', '-'):>8} {rep.get('wns_ps', '-'):>8} "
              f"{rep.get('tns_ps', '-'):>9} {rep.get('failing_endpoints', '-'):>8} "
              f"{rep.get('wns_reg2reg_ps', '-'):>8} {rep.get('wc_recovery_wns_ps', '-'):>7} "
              f"{both(rep, 'removal_wns_ps'):>7} {both(rep, 'hold_wns_ps'):>7} "
              f"{both(rep, 'in_hold_wns_ps'):>7} {both(rep, 'out_hold_wns_ps'):>7}  {worst}")


def main(argv):
    if len(argv) >= 2 and argv[0] == "--cells":
        cells, _ = synth_stat(os.path.join(argv[1], "synth_stat.txt"))
        if cells is None:
            print(f"no cell count in {argv[1]}/synth_stat.txt", file=sys.stderr)
            return 1
        print(cells)
        return 0
    if len(argv) >= 3 and argv[0] == "--table":
        table(argv[1], argv[2], argv[3:])
        return 0
    if len(argv) == 1:
        for tag in TAGS:
            write_levels(argv[0], tag)
        return 0
    print(__doc__, file=sys.stderr)
    return 2


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
