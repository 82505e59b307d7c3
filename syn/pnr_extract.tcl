# Yosys script of make pnr (syn/syn.mk): takes one layout unit out of the synthesized netlist of
# ib_top, whose units kept their hierarchy (SYNTH_KEEP_MODULES of syn/config.mk).
#   PNR_NETLIST  the mapped netlist of the whole design (ORFS 1_2_yosys.v)
#   PNR_MODULE   the unit's module in it, as the slang frontend names it
#                (<module>$<instance path>, or ib_top)
#   PNR_UNIT     the name the unit is laid out under
#   PNR_OUT      the unit's netlist
# A unit that contains other layout units (the backend, the top level) keeps only its own
# logic: each kept child instance is removed and its connections become ports of the unit
# (expose -evert), named <instance>.<port>. Standard cells and RAM macros stay instances.
set module "\\$::env(PNR_MODULE)"
yosys read_verilog $::env(PNR_NETLIST)
yosys hierarchy -top $module
yosys select -module $module t:ib_*
yosys expose -evert %
yosys select -clear
yosys rename $module $::env(PNR_UNIT)
yosys hierarchy -top $::env(PNR_UNIT)
yosys tee -o $::env(PNR_OUT).stat stat
yosys write_verilog -noattr $::env(PNR_OUT)
