# Proof of the core's wait bound in ib_tcm_bank_arb (ib_tcm_bank_arb_formal.sv), in the
# configurations ib_tcm instantiates: 4 banks (ftl) and 2 banks (channel), starvation limit 3;
# each with a cover task that reaches every cover statement of the harness. Run from the
# repository root: sby -f dv/formal/ib_tcm_bank_arb.sby --prefix <work dir prefix>
[tasks]
ftl
ftl_cover
channel
channel_cover

[options]
ftl: mode prove
channel: mode prove
ftl_cover: mode cover
channel_cover: mode cover
ftl_cover: depth 12
channel_cover: depth 12

[engines]
ftl: abc pdr
channel: abc pdr
ftl_cover: smtbmc yices
channel_cover: smtbmc yices

[script]
ftl: read_slang -DSYNTHESIS ib_tcm_bank_arb.sv ib_tcm_bank_arb_formal.sv -G Banks=4
ftl_cover: read_slang -DSYNTHESIS ib_tcm_bank_arb.sv ib_tcm_bank_arb_formal.sv -G Banks=4
channel: read_slang -DSYNTHESIS ib_tcm_bank_arb.sv ib_tcm_bank_arb_formal.sv -G Banks=2
channel_cover: read_slang -DSYNTHESIS ib_tcm_bank_arb.sv ib_tcm_bank_arb_formal.sv -G Banks=2
prep -top ib_tcm_bank_arb_formal

[files]
rtl/tcm/ib_tcm_bank_arb.sv
dv/formal/ib_tcm_bank_arb_formal.sv
