#!/bin/sh
# Compiler wrapper of the suite's model builds (OBJCACHE of Verilator's generated make files):
# a compile of Verilator's own run-time library (include/verilated*.cpp, the same in every
# model and unit testbench) goes through ccache, every other compile runs as it is (the
# generated files differ between builds and would never hit; doc/testbench.rst).
for arg in "$@"; do
  case "$arg" in
    */include/verilated*.cpp) exec ccache "$@" ;;
  esac
done
exec "$@"
