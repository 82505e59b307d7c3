# Proof of ib_find_first against its rule and a reference scan (ib_find_first_formal.sv):
# Width 256 (the set count of the ftl caches' walk records), 64 (channel) and 2; each width
# with a cover task that reaches every cover statement of the harness. Run from the
# repository root:
#   sby -f dv/formal/ib_find_first.sby --prefix <work dir prefix>
[tasks]
w256
w256_cover
w64
w64_cover
w2
w2_cover

[options]
w256: mode prove
w64: mode prove
w2: mode prove
w256_cover: mode cover
w64_cover: mode cover
w2_cover: mode cover
w256_cover: depth 2
w64_cover: depth 2
w2_cover: depth 2

[engines]
w256: abc pdr
w64: abc pdr
w2: abc pdr
w256_cover: smtbmc yices
w64_cover: smtbmc yices
w2_cover: smtbmc yices

[script]
w256: read_slang -DSYNTHESIS ib_find_first.sv ib_find_first_formal.sv -G Width=256
w256_cover: read_slang -DSYNTHESIS ib_find_first.sv ib_find_first_formal.sv -G Width=256
w64: read_slang -DSYNTHESIS ib_find_first.sv ib_find_first_formal.sv -G Width=64
w64_cover: read_slang -DSYNTHESIS ib_find_first.sv ib_find_first_formal.sv -G Width=64
w2: read_slang -DSYNTHESIS ib_find_first.sv ib_find_first_formal.sv -G Width=2
w2_cover: read_slang -DSYNTHESIS ib_find_first.sv ib_find_first_formal.sv -G Width=2
prep -top ib_find_first_formal

[files]
rtl/common/ib_find_first.sv
dv/formal/ib_find_first_formal.sv
