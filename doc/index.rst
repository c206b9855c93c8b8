Elmwood core specification
==========================

.. toctree::
   :maxdepth: 2

   architecture
   interfaces
   integration
   registers
   common
   frontend
   tage
   icache
   decode
   rename
   rob
   issue
   exu
   fp
   fpu
   lsu
   dcache
   mmu
   hypervisor
   vector
   biu
   safety
   lockstep
   commit
   debug
   physical
   testplan
   signoff
   testbench
   testbench_units
   testbench_units_mem
   results
   known_issues
