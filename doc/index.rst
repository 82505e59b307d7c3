Ibadan-CPU
==========

.. toctree::
   :maxdepth: 1

   architecture
   integration
   implementation
   common
   frontend
   execute
   backend
   lsu
   tcm
   pmp
   registers
   model
   verification
   testplan
   known-issues
