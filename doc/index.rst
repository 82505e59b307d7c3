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
   registers
   model
   debug
   verification
   testplan
   known-issues
