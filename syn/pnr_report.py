#!/usr/bin/env python3
"""Layout results of the blocks of syn/syn.mk (pnr-block-<block>), one line each.

pnr_report.py --record RESULTS [--commit C] BUILD BLOCK...
    For each block: the hash of its synthesized netlist (BUILD/<block>/mgmt/results/...
    1_2_yosys.v) and, when the flow finished a layout of that netlist (6_final.odb not older
    than the netlist), its figures: every net routed (OpenROAD design_is_routed on the final
    database), router DRC count (violations listed in 5_route_drc.rpt), worst slack of setup
    and hold (data pins) and of recovery and removal (reset pins: the release of the
    asynchronous resets) at the slow (WC) and fast (BC) corner (the final database re-timed
    per corner with its SDC, propagated clocks and its extracted parasitics), utilization and
    total power (6_report.json of the finish stage). The layout is clean when every net is
    routed, the DRC count is 0 and the eight slacks are >= 0 (recovery and removal are
    "none" only for a block without reset pins). Each finished layout is recorded in the
    results table RESULTS (one line per block and netlist hash, replaced when read again). A
    block without a finished layout of its current netlist keeps the recorded result of that
    hash. Exit status 1 when a block has no clean result of its current netlist.
pnr_report.py --clean RESULTS BUILD BLOCK
    Exit status 0 when RESULTS records a clean layout of the block's current netlist.
pnr_report.py --timing FILE
    Reads FILE as the output of the reader's timing script (the ELM_ lines OpenROAD prints)
    and prints its figures; fails as --record does for a missing or unparsed line.

Netlist hash: SHA-256 (first 12 hex digits) of the netlist with its attributes and comments
removed (they hold source paths of the checkout it was synthesized in), so that the same
netlist from another checkout has the same hash. Environment of --record: ELM_WC_LIBS and
ELM_BC_LIBS (the corners' Liberty files), OPENROAD. A missing report, a failed timing run or an
unparsed value is an error, never a zero or a pass.
"""

import datetime
import hashlib
import json
import os
import re
import subprocess
import sys
import tempfile

TCL = """
define_corners WC BC
foreach f {{{wc}}} {{ read_liberty -corner WC $f }}
foreach f {{{bc}}} {{ read_liberty -corner BC $f }}
read_db {odb}
read_sdc {sdc}
set_propagated_clock [all_clocks]
set sta_recovery_removal_checks_enabled 1
read_spef {spef}
puts "ELM_ROUTED [design_is_routed]"
set reset_pins [all_registers -async_pins]
puts "ELM_RESET_PINS [llength $reset_pins]"
foreach c {{WC BC}} {{
  puts "ELM_SLACK $c setup [format %.1f [sta::worst_slack -max -corner $c]]"
  puts "ELM_SLACK $c hold [format %.1f [sta::worst_slack -min -corner $c]]"
  foreach {{check mm}} {{recovery max removal min}} {{
    set w ""
    if {{[llength $reset_pins] > 0}} {{
      foreach pe [find_timing_paths -path_delay $mm -scenes $c -to $reset_pins \\
          -group_path_count 1 -endpoint_path_count 1] {{
        set v [sta::time_sta_ui [$pe slack]]
        if {{$w eq "" || $v < $w}} {{ set w $v }}
      }}
    }}
    if {{$w ne ""}} {{ set w [format %.1f $w] }} else {{ set w none }}
    puts "ELM_SLACK $c $check $w"
  }}
}}
"""

# Checks read per corner: setup and hold of the data pins, recovery and removal of the reset
# pins (the release of the asynchronous resets; "none" only for a block without reset pins).
CHECKS = ("setup", "hold", "recovery", "removal")


def parse_timing(text):
    """({(corner, check): slack in ps or None}, routed, reset pins) of the timing script's
    output; fails for a missing or unparsed line, never reads one as a zero or a pass."""
    out, routed, pins = {}, None, None
    for line in text.splitlines():
        line = line.strip()
        if line.startswith("ELM_"):
            m = re.match(r"^ELM_SLACK (WC|BC) (\w+) (-?\d+(?:\.\d+)?|none)$", line)
            if m and m.group(2) in CHECKS and (m.group(1), m.group(2)) not in out:
                value = m.group(3)
                out[(m.group(1), m.group(2))] = None if value == "none" else float(value)
                continue
            m = re.match(r"^ELM_ROUTED ([01])$", line)
            if m and routed is None:
                routed = int(m.group(1))
                continue
            m = re.match(r"^ELM_RESET_PINS (\d+)$", line)
            if m and pins is None:
                pins = int(m.group(1))
                continue
            fail(f"unparsed timing line: {line}")
    missing = [f"{c} {k}" for c in ("WC", "BC") for k in CHECKS if (c, k) not in out]
    if routed is None:
        missing.append("routed")
    if pins is None:
        missing.append("reset pins")
    if missing:
        fail(f"timing report without {', '.join(missing)}")
    for (corner, check), value in out.items():
        if value is None and (check in ("setup", "hold") or pins > 0):
            fail(f"no {corner} {check} slack ({pins} reset pins)")
    return out, routed, pins


COLUMNS = ("block", "netlist", "commit", "date", "wc_setup", "wc_hold", "bc_setup", "bc_hold",
           "wc_recovery", "wc_removal", "bc_recovery", "bc_removal", "drc", "routed", "util",
           "power_mw", "result")
HEADER = """# Layout results of the Management blocks (syn/syn.mk pnr-report, syn/pnr_report.py):
# one line per block and netlist hash, written by the reader from the block's finished layout.
# netlist: hash of the synthesized netlist without attributes; commit: the tree laid out;
# date: UTC end of the layout; slacks in ps (WC slow, BC fast corner, after routing): setup
# and hold of the data pins, recovery and removal of the reset pins (none: no reset pin);
# drc: router violations; routed: every net routed (1); util: %; power: total, mW; result:
# clean when routed, DRC 0 and every slack >= 0.
"""


def fail(msg):
    print(f"FAIL pnr_report: {msg}", file=sys.stderr)
    sys.exit(1)


def dirs(build, block):
    base = os.path.join(build, block, "mgmt")
    sub = os.path.join("asap7", block, "mgmt")
    return (os.path.join(base, "results", sub), os.path.join(base, "reports", sub),
            os.path.join(base, "logs", sub))


def netlist_hash(results):
    path = os.path.join(results, "1_2_yosys.v")
    if not os.path.exists(path):
        fail(f"missing {path} (the block is not synthesized)")
    with open(path, encoding="utf-8") as fh:
        text = fh.read()
    text = re.sub(r"\(\*.*?\*\)", "", text, flags=re.S)
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    lines = [" ".join(line.split()) for line in text.splitlines()]
    body = "\n".join(line for line in lines if line)
    return hashlib.sha256(body.encode()).hexdigest()[:12]


def corner_slacks(results):
    """parse_timing of the final database, re-timed per corner."""
    odb = os.path.join(results, "6_final.odb")
    sdc = os.path.join(results, "6_final.sdc")
    spef = os.path.join(results, "6_final.spef")
    for path in (odb, sdc, spef):
        if not os.path.exists(path):
            fail(f"missing {path}")
    libs = {c: os.environ.get(f"ELM_{c}_LIBS", "").split() for c in ("WC", "BC")}
    if not libs["WC"] or not libs["BC"]:
        fail("ELM_WC_LIBS and ELM_BC_LIBS must name the corners' Liberty files")
    tcl = TCL.format(wc=" ".join(libs["WC"]), bc=" ".join(libs["BC"]), odb=odb, sdc=sdc,
                     spef=spef)
    with tempfile.NamedTemporaryFile("w", suffix=".tcl", delete=False) as fh:
        fh.write(tcl)
        script = fh.name
    try:
        run = subprocess.run([os.environ.get("OPENROAD", "openroad"), "-no_init", "-no_splash",
                              "-threads", "1", "-exit", script], capture_output=True, text=True,
                             check=False)
    finally:
        os.unlink(script)
    if run.returncode != 0:
        fail(f"timing of {odb} did not finish:\n{run.stdout[-2000:]}{run.stderr[-2000:]}")
    return parse_timing(run.stdout)


def drc_count(reports):
    path = os.path.join(reports, "5_route_drc.rpt")
    if not os.path.exists(path):
        fail(f"missing {path}")
    with open(path, encoding="utf-8") as fh:
        return sum(1 for line in fh if line.startswith("violation type:"))


def metric(logs, key):
    path = os.path.join(logs, "6_report.json")
    if not os.path.exists(path):
        fail(f"missing {path}")
    with open(path, encoding="utf-8") as fh:
        data = json.load(fh)
    if key not in data:
        fail(f"no {key} in {path}")
    return float(data[key])


def reached(logs):
    """Last flow stage with a log, for a block whose layout did not finish."""
    if not os.path.isdir(logs):
        return "no layout run"
    stages = sorted(f for f in os.listdir(logs) if re.match(r"^[2-6]_\d?_?.*\.log$", f))
    return ("no finished layout, last stage logged: " + stages[-1][:-4]) if stages \
        else "no layout run"


def read_results(path):
    rows = {}
    if os.path.exists(path):
        with open(path, encoding="utf-8") as fh:
            for line in fh:
                if line.startswith("#") or not line.strip():
                    continue
                f = line.split()
                if len(f) != len(COLUMNS):
                    fail(f"unparsed line in {path}: {line.strip()}")
                rows[(f[0], f[1])] = dict(zip(COLUMNS, f))
    return rows


def write_results(path, rows):
    with open(path, "w", encoding="utf-8") as fh:
        fh.write(HEADER)
        for key in sorted(rows):
            fh.write("  ".join(rows[key][c] for c in COLUMNS) + "\n")


def read_layout(build, block, commit):
    """The result row of the block's finished layout of its current netlist, or None."""
    results, reports, logs = dirs(build, block)
    odb = os.path.join(results, "6_final.odb")
    netlist = os.path.join(results, "1_2_yosys.v")
    if not os.path.exists(odb) or os.path.getmtime(odb) < os.path.getmtime(netlist):
        return None
    slack, routed, _ = corner_slacks(results)
    drc = drc_count(reports)
    util = 100.0 * metric(logs, "finish__design__instance__utilization")
    power = 1000.0 * metric(logs, "finish__power__total")
    figures = [v for v in slack.values() if v is not None]
    clean = routed == 1 and drc == 0 and min(figures) >= 0.0
    date = datetime.datetime.fromtimestamp(os.path.getmtime(odb), datetime.timezone.utc)
    row = {"block": block, "netlist": netlist_hash(results), "commit": commit or "unknown",
           "date": date.strftime("%Y-%m-%dT%H:%MZ"), "drc": str(drc), "routed": str(routed),
           "util": f"{util:.1f}", "power_mw": f"{power:.3f}",
           "result": "clean" if clean else "failed"}
    for (corner, check), value in slack.items():
        row[f"{corner.lower()}_{check}"] = "none" if value is None else f"{value:.1f}"
    return row


def main(argv):
    args = argv[1:]
    if len(args) == 4 and args[0] == "--clean":
        path, build, block = args[1:]
        row = read_results(path).get((block, netlist_hash(dirs(build, block)[0])))
        sys.exit(0 if row and row["result"] == "clean" else 1)
    if len(args) == 2 and args[0] == "--timing":
        with open(args[1], encoding="utf-8") as fh:
            slack, routed, pins = parse_timing(fh.read())
        print(f"routed {routed} reset_pins {pins}")
        for corner in ("WC", "BC"):
            for check in CHECKS:
                value = slack[(corner, check)]
                print(f"{corner} {check} {'none' if value is None else f'{value:.1f}'}")
        sys.exit(0)
    if len(args) < 3 or args[0] != "--record":
        fail("usage: pnr_report.py --record RESULTS [--commit C] BUILD BLOCK... | "
             "--clean RESULTS BUILD BLOCK | --timing FILE")
    path, args = args[1], args[2:]
    commit = ""
    if args and args[0] == "--commit":
        commit, args = args[1], args[2:]
    if len(args) < 2:
        fail("no blocks given")
    build, blocks = args[0], args[1:]
    rows = read_results(path)
    missing = []
    fmt = "{:<34} {:<12} " + "{:>8} " * 8 + "{:>5} {:>6} {:>5} {:>8}  {}"
    print(fmt.format("block", "netlist", "WC setup", "WC hold", "BC setup", "BC hold", "WC recov",
                     "WC remov", "BC recov", "BC remov", "DRC", "routed", "util", "power mW",
                     "result"))
    for block in blocks:
        results, _, logs = dirs(build, block)
        digest = netlist_hash(results)
        row = read_layout(build, block, commit)
        if row is not None:
            rows[(block, digest)] = row
            write_results(path, rows)
            source = "this build"
        else:
            row = rows.get((block, digest))
            source = "recorded" if row else None
        if row is None:
            print(fmt.format(block, digest, *["-"] * 12, f"not run ({reached(logs)})"))
            missing.append(block)
            continue
        print(fmt.format(block, digest, *[row[c] for c in COLUMNS[4:16]],
                         f"{row['result']} ({source}, {row['commit']}, {row['date']})"))
        if row["result"] != "clean":
            missing.append(block)
    if missing:
        fail(f"{len(missing)} of {len(blocks)} blocks without a clean layout of their "
             f"netlist: {' '.join(missing)}")
    print(f"PASS pnr_report: {len(blocks)} blocks, every one with a clean layout of its netlist")


if __name__ == "__main__":
    main(sys.argv)
