// Lint waivers
`verilator_config
// The stream source's address functions multiply in 20 bits and keep only the address bits of the RAM
lint_off -rule UNUSEDSIGNAL -file "*rtl/stream/jv_stream_src_*.v" -match "*function variable*'wide'*"
// jv_md ranks and decides intra candidates only until its inter ranking and evaluations are built, so it
// leaves the candidate scores and the prediction slots unread
lint_off -rule UNUSEDSIGNAL -file "*rtl/md/jv_md.v" -match "*'mvp_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/md/jv_md.v" -match "*'score_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/md/jv_md.v" -match "*'pred_*"
