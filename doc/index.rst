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
   registers
   model
   verification
   testplan
   known-issues
