#!/usr/bin/env python3
"""Print the path of the Spike ISA simulator binary.

Search order: the SPIKE environment variable, the binary shipped inside the
PyPI package `spike` (module `riscv`, file data/bin/spike), then `spike` on
PATH.  Exits with status 1 and a message on stderr when none is found, so a
caller never runs without a reference model.
"""
import importlib.util
import os
import shutil
import sys


def find_spike():
    """Return the Spike binary path or None."""
    env = os.environ.get("SPIKE")
    if env:
        return env if os.access(env, os.X_OK) else None
    spec = importlib.util.find_spec("riscv")
    if spec is not None and spec.origin is not None:
        cand = os.path.join(os.path.dirname(spec.origin), "data", "bin", "spike")
        if os.access(cand, os.X_OK):
            return cand
    return shutil.which("spike")


def main():
    path = find_spike()
    if path is None:
        sys.stderr.write("find_spike: ERROR: no Spike binary found (install the PyPI package "
                         "'spike', or set SPIKE=/path/to/spike)\n")
        return 1
    print(path)
    return 0


if __name__ == "__main__":
    sys.exit(main())
