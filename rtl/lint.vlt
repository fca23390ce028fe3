// Lint waivers
`verilator_config
// The stream source's address functions multiply in 20 bits and keep only the address bits of the RAM
lint_off -rule UNUSEDSIGNAL -file "*rtl/stream/jv_stream_src_*.v" -match "*function variable*'wide'*"
