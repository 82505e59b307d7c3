Ibadan-CPU
==========

.. toctree::
   :maxdepth: 1

   architecture
   integration
   implementation
   common
   frontend
   icache
   execute
   backend
   lsu
   tcm
   dcache
   fault
   pmp
   registers
   irq
   model
   debug
   trace
   verification
   testplan
   known-issues
