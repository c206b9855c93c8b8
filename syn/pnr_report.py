#!/usr/bin/env python3
"""Layout figures of the units laid out by syn/syn.mk (pnr-unit-<unit>), one table row each.

pnr_report.py BUILD CFG UNIT...   prints one reStructuredText table row per unit: setup and hold
                                  worst slack at the slow (WC) and fast (BC) corner, router DRC
                                  count, utilization and total power; a unit without a finished
                                  layout is a row "not run" with the stage its flow reached.

Per-corner slacks: the flow's own reports give the worst over both corners only, so OpenROAD
re-times the final database (6_final.odb, its SDC and the extracted 6_final.spef) once per
corner (environment: ELM_WC_LIBS and ELM_BC_LIBS, the corners' Liberty files, and OPENROAD).
DRC: violations listed in 5_route_drc.rpt. Utilization and power: the finish stage's metrics
(6_report.json: finish__design__instance__utilization, finish__power__total). A missing
report, a failed timing run or an unparsed value is an error, never a zero.
"""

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
set sta_recovery_removal_checks_enabled 0
{spef}
foreach c {{WC BC}} {{
  puts "ELM_SLACK $c setup [format %.1f [sta::worst_slack -max -corner $c]]"
  puts "ELM_SLACK $c hold [format %.1f [sta::worst_slack -min -corner $c]]"
}}
"""


def fail(msg):
    print(f"FAIL pnr_report: {msg}", file=sys.stderr)
    sys.exit(1)


def corner_slacks(results):
    """{(corner, check): slack in ps} of the final database, re-timed per corner."""
    odb = os.path.join(results, "6_final.odb")
    sdc = os.path.join(results, "6_final.sdc")
    spef = os.path.join(results, "6_final.spef")
    for path in (odb, sdc):
        if not os.path.exists(path):
            fail(f"missing {path}")
    libs = {c: os.environ.get(f"ELM_{c}_LIBS", "").split() for c in ("WC", "BC")}
    if not libs["WC"] or not libs["BC"]:
        fail("ELM_WC_LIBS and ELM_BC_LIBS must name the corners' Liberty files")
    spef_cmd = f"read_spef {spef}" if os.path.exists(spef) else ""
    tcl = TCL.format(wc=" ".join(libs["WC"]), bc=" ".join(libs["BC"]), odb=odb, sdc=sdc,
                     spef=spef_cmd)
    with tempfile.NamedTemporaryFile("w", suffix=".tcl", delete=False) as fh:
        fh.write(tcl)
        script = fh.name
    try:
        run = subprocess.run([os.environ.get("OPENROAD", "openroad"), "-no_init", "-no_splash",
                              "-threads", "1", "-exit", script], capture_output=True, text=True,
                             check=False)
    finally:
        os.unlink(script)
    out = {}
    for line in run.stdout.splitlines():
        m = re.match(r"^ELM_SLACK (WC|BC) (setup|hold) (-?[\d.]+)$", line.strip())
        if m:
            out[(m.group(1), m.group(2))] = float(m.group(3))
    if run.returncode != 0 or len(out) != 4:
        fail(f"timing of {odb} did not finish:\n{run.stdout[-2000:]}{run.stderr[-2000:]}")
    return out, ("with" if spef_cmd else "without") + " extracted parasitics"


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
    """Last flow stage with a log, for a unit whose layout did not finish."""
    if not os.path.isdir(logs):
        return "no layout run"
    stages = sorted(f for f in os.listdir(logs) if re.match(r"^\d_\d?_?.*\.log$", f))
    return "stopped after " + stages[-1][:-4] if stages else "no layout log"


def main(argv):
    if len(argv) < 4:
        fail("usage: pnr_report.py BUILD CFG UNIT...")
    build, cfg, units = argv[1], argv[2], argv[3:]
    for unit in units:
        base = os.path.join(build, unit, cfg)
        sub = os.path.join("asap7", unit, cfg)
        results = os.path.join(base, "results", sub)
        reports = os.path.join(base, "reports", sub)
        logs = os.path.join(base, "logs", sub)
        if not os.path.exists(os.path.join(results, "6_final.odb")):
            print(f"{unit:<14}  not run ({reached(logs)})")
            continue
        slack, par = corner_slacks(results)
        util = metric(logs, "finish__design__instance__utilization")
        power = metric(logs, "finish__power__total")
        print(f"{unit:<14}  {slack[('WC', 'setup')]:>8.1f}  {slack[('WC', 'hold')]:>7.1f}  "
              f"{slack[('BC', 'setup')]:>8.1f}  {slack[('BC', 'hold')]:>7.1f}  "
              f"{drc_count(reports):>5}  {100.0 * util:>6.1f}  {1000.0 * power:>9.3f}  {par}")


if __name__ == "__main__":
    main(sys.argv)
