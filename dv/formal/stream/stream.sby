[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -DFORMAL +incdir+include jv_ring.v jv_stream_src_intake.v jv_stream_src_fill.v jv_stream_src_load.v stream_formal.sv --top stream_formal
prep -top stream_formal
flatten
memory_map
opt -fast
opt_clean

[files]
include/jv_defs.vh rtl/include/jv_defs.vh
jv_ring.v rtl/common/jv_ring.v
jv_stream_src_intake.v rtl/stream/jv_stream_src_intake.v
jv_stream_src_fill.v rtl/stream/jv_stream_src_fill.v
jv_stream_src_load.v rtl/stream/jv_stream_src_load.v
stream_formal.sv dv/formal/stream/stream_formal.sv
