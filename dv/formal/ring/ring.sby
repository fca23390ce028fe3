[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -DFORMAL ring_formal.sv jv_ring.v --top ring_formal
prep -top ring_formal

[files]
dv/formal/ring/ring_formal.sv
rtl/common/jv_ring.v
