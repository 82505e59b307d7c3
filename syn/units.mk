# The layout units of ib_top, each as <module>:<instance path below ib_top>. Read by
# syn/config.mk (each keeps its hierarchy in synthesis, so the cell report is per unit) and by
# syn/syn.mk (make pnr lays out each, and the top level's own logic, as units of their own).
# A unit's name is ib_ and its instance name without u_ (u_itcm: ib_itcm).
IB_UNITS := ib_frontend:u_core.u_frontend \
  ib_backend:u_core.u_backend \
  ib_ex_stage:u_core.u_backend.u_ex_stage \
  ib_regfile:u_core.u_backend.u_regfile \
  ib_csr:u_core.u_backend.u_csr \
  ib_dbg_triggers:u_core.u_backend.u_dbg_triggers \
  ib_lsu:u_core.u_lsu \
  ib_tcm:u_itcm \
  ib_tcm:u_dtcm \
  ib_axi_slave:u_axi_slave \
  ib_icache:u_icache \
  ib_dcache:u_dcache \
  ib_dbg_module:u_dbg_module \
  ib_fault:u_fault \
  ib_irq_ctrl:u_irq_ctrl
ib_unit_dollar := $$
# The module of a unit in the synthesized netlist, as the slang frontend names it.
ib_unit_module = $(word 1,$(subst :, ,$(1)))$(ib_unit_dollar)ib_top.$(word 2,$(subst :, ,$(1)))
ib_unit_name = ib_$(patsubst u_%,%,$(lastword $(subst ., ,$(word 2,$(subst :, ,$(1))))))
