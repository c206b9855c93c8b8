#!/usr/bin/env python3
"""Conditional-branch stream of a program for the TAGE unit testbench.

Reads a Spike commit log (--log-commits) and writes one line per retired conditional branch,
in program order: the address of the branch's last parcel (the front end predicts a branch
by its last parcel) in hex and its direction (1 taken, 0 not taken), the direction taken
from the next retired address. Branches are BEQ..BGEU (opcode 1100011) and C.BEQZ/C.BNEZ.

Usage: tage_stream.py <spike_commits.log> <stream.txt>
"""
import re
import sys

LINE_RE = re.compile(r"^core\s+\d+:\s+\d+\s+0x([0-9a-f]+)\s+\(0x([0-9a-f]+)\)")


def is_branch(enc):
    """Conditional branch of RV64GC: (is_branch, length in bytes)."""
    if enc & 3 == 3:
        return (enc & 0x7F) == 0x63, 4
    op = enc & 3
    funct3 = (enc >> 13) & 7
    return op == 1 and funct3 in (6, 7), 2


def main():
    if len(sys.argv) != 3:
        sys.exit(__doc__)
    entries = []
    with open(sys.argv[1], encoding="utf-8") as fh:
        for line in fh:
            m = LINE_RE.match(line)
            if m:
                entries.append((int(m.group(1), 16), int(m.group(2), 16)))
    out = []
    for (pc, enc), (npc, _) in zip(entries, entries[1:]):
        br, length = is_branch(enc)
        if br:
            taken = 0 if npc == pc + length else 1
            out.append(f"{pc + length - 2:x} {taken}\n")
    if not out:
        sys.exit(f"no conditional branch in {sys.argv[1]}")
    with open(sys.argv[2], "w", encoding="utf-8") as fh:
        fh.writelines(out)
    print(f"{len(out)} branches from {sys.argv[1]}")


if __name__ == "__main__":
    main()
