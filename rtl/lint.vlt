// Lint waivers
`verilator_config
// The stream source's address functions multiply in 20 bits and keep only the address bits of the RAM
lint_off -rule UNUSEDSIGNAL -file "*rtl/stream/jv_stream_src_*.v" -match "*function variable*'wide'*"
// jv_md decides every CTU from its intra candidates until the inter candidates are built, so it reads no
// motion result, prediction or refresh input yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/md/jv_md.v" -match "*'fmv_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/md/jv_md.v" -match "*'pred_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/md/jv_md.v" -match "*'pic_refresh*"
