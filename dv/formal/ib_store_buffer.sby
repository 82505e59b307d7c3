# Proof of the drain order of ib_store_buffer (ib_store_buffer_formal.sv), in the depths
# ib_lsu instantiates: 4 entries (ftl) and 2 (channel); each with a cover task that reaches
# every cover statement of the harness. Run from the repository root:
#   sby -f dv/formal/ib_store_buffer.sby --prefix <work dir prefix>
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
ftl_cover: depth 16
channel_cover: depth 16

[engines]
ftl: abc pdr
channel: abc pdr
ftl_cover: smtbmc yices
channel_cover: smtbmc yices

[script]
ftl: read_slang -DSYNTHESIS ib_store_buffer.sv ib_store_buffer_formal.sv -G Depth=4
ftl_cover: read_slang -DSYNTHESIS ib_store_buffer.sv ib_store_buffer_formal.sv -G Depth=4
channel: read_slang -DSYNTHESIS ib_store_buffer.sv ib_store_buffer_formal.sv -G Depth=2
channel_cover: read_slang -DSYNTHESIS ib_store_buffer.sv ib_store_buffer_formal.sv -G Depth=2
prep -top ib_store_buffer_formal

[files]
rtl/lsu/ib_store_buffer.sv
dv/formal/ib_store_buffer_formal.sv
