# Proof of ib_arb_rr against a round-robin reference (ib_arb_rr_formal.sv): N = 16 (the fault
# collector's event queue), 8, 4 and 3; each with a cover task that reaches every cover
# statement of the harness. Run from the repository root:
#   sby -f dv/formal/ib_arb_rr.sby --prefix <work dir prefix>
[tasks]
n16
n16_cover
n8
n4
n3

[options]
~n16_cover: mode prove
n16_cover: mode cover
n16_cover: depth 24

[engines]
~n16_cover: abc pdr
n16_cover: smtbmc yices

[script]
n16: read_slang -DSYNTHESIS ib_arb_rr.sv ib_arb_rr_formal.sv -G N=16
n16_cover: read_slang -DSYNTHESIS ib_arb_rr.sv ib_arb_rr_formal.sv -G N=16
n8: read_slang -DSYNTHESIS ib_arb_rr.sv ib_arb_rr_formal.sv -G N=8
n4: read_slang -DSYNTHESIS ib_arb_rr.sv ib_arb_rr_formal.sv -G N=4
n3: read_slang -DSYNTHESIS ib_arb_rr.sv ib_arb_rr_formal.sv -G N=3
prep -top ib_arb_rr_formal

[files]
rtl/common/ib_arb_rr.sv
dv/formal/ib_arb_rr_formal.sv
