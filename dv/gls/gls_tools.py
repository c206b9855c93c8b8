#!/usr/bin/env python3
"""Helpers of the gate-level checks (dv/gls/gls.mk).

gls_tools.py widths NETLIST TOP      `define ELM_<PORT>_W lines: the widths of the struct ports
                                     of module TOP in NETLIST (axi_req_o, axi_rsp_i,
                                     snoop_req_i, snoop_rsp_o, dmi_req_i, dmi_rsp_o)
gls_tools.py image ELF CROSS         $readmemh image of the ELF's main-memory sections: one
                                     128-bit row per line from 0x8000_0000 (byte 0 of a row in
                                     bits 7:0), CROSS the toolchain prefix (objcopy)
gls_tools.py compare SPIKE_LOG SIM_LOG
                                     the stores to the signature words (0x6000_0100 to
                                     0x6000_01FF) in Spike's commit log against the "GLS
                                     store" lines of the netlist run, in order, and the run's
                                     verdict; prints PASS or FAIL gls_test, exit status 1 on
                                     FAIL. An unparsed store line, a missing verdict or no
                                     signature store at all is a failure.
"""

import os
import re
import subprocess
import sys
import tempfile

PORTS = ("axi_req_o", "axi_rsp_i", "snoop_req_i", "snoop_rsp_o", "dmi_req_i", "dmi_rsp_o")
MEM_BASE = 0x8000_0000
SIG_LO, SIG_HI = 0x6000_0100, 0x6000_0200


def fail(msg):
    print(f"FAIL gls_test: {msg}")
    sys.exit(1)


def widths(netlist, top):
    with open(netlist, encoding="utf-8") as fh:
        text = fh.read()
    m = re.search(rf"^module {top}\(.*?^endmodule", text, re.M | re.S)
    if not m:
        fail(f"no module {top} in {netlist}")
    for port in PORTS:
        d = re.search(rf"^\s*(?:input|output)\s+\[(\d+):0\]\s+{port};", m.group(0), re.M)
        if not d:
            fail(f"no port {port} in module {top} of {netlist}")
        name = port.rsplit("_", 1)[0].upper()
        print(f"`define ELM_{name}_W {int(d.group(1)) + 1}")


def image(elf, cross):
    with tempfile.TemporaryDirectory() as tmp:
        binf = os.path.join(tmp, "mem.bin")
        subprocess.run([cross + "objcopy", "-O", "binary", "--only-section=.text",
                        "--only-section=.rodata", "--only-section=.data", elf, binf],
                       check=True)
        with open(binf, "rb") as fh:
            data = fh.read()
    data += bytes(-len(data) % 16)
    for r in range(0, len(data), 16):
        print(data[r:r + 16][::-1].hex())


def compare(spike_log, sim_log):
    want = []
    with open(spike_log, encoding="utf-8", errors="replace") as fh:
        for line in fh:
            for m in re.finditer(r"mem (0x[0-9a-f]+) (0x[0-9a-f]+)(?!\S)", line):
                addr = int(m.group(1), 16)
                if SIG_LO <= addr < SIG_HI:
                    want.append((addr, int(m.group(2), 16)))
    got, verdict = [], None
    with open(sim_log, encoding="utf-8", errors="replace") as fh:
        for line in fh:
            if line.startswith("GLS store"):
                f = line.split()
                if len(f) != 5:
                    fail(f"unparsed line of the run: {line.strip()}")
                try:
                    addr, data, strb = int(f[2], 16), int(f[3], 16), int(f[4], 16)
                except ValueError:
                    fail(f"unknown bits in a store of the run: {line.strip()}")
                if not SIG_LO <= addr < SIG_HI:
                    continue
                for lane in (0, 8):
                    if strb >> lane & 0xFF == 0xFF:
                        got.append((addr + lane, data >> (8 * lane) & (2**64 - 1)))
            m = re.match(r"^(PASS|FAIL) tb_gls_test(.*)$", line.strip())
            if m:
                verdict = (m.group(1), m.group(2))
    if not want:
        fail(f"no signature store in Spike's log {spike_log}")
    if verdict is None:
        fail(f"the netlist run gave no verdict (see {sim_log})")
    for k, w in enumerate(want):
        if k >= len(got):
            fail(f"signature store {k} (0x{w[0]:x} = 0x{w[1]:x}) missing in the netlist run; "
                 f"run: {verdict[0]}{verdict[1]}")
        if got[k] != w:
            fail(f"signature store {k}: netlist 0x{got[k][0]:x} = 0x{got[k][1]:x}, Spike "
                 f"0x{w[0]:x} = 0x{w[1]:x}")
    if len(got) != len(want):
        fail(f"{len(got)} signature stores in the netlist run, {len(want)} in Spike's")
    if verdict[0] != "PASS":
        fail(f"netlist run: {verdict[0]}{verdict[1]}")
    print(f"PASS gls_test: {len(want)} signature stores equal to Spike's, tohost pass")


def main(argv):
    if len(argv) == 4 and argv[1] == "widths":
        widths(argv[2], argv[3])
    elif len(argv) == 4 and argv[1] == "image":
        image(argv[2], argv[3])
    elif len(argv) == 4 and argv[1] == "compare":
        compare(argv[2], argv[3])
    else:
        fail("usage: gls_tools.py widths NETLIST TOP | image ELF CROSS | compare SPIKE SIM")


if __name__ == "__main__":
    main(sys.argv)
