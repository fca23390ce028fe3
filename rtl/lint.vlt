// Lint waivers
`verilator_config
// The stream source's address functions multiply in 20 bits and keep only the address bits of the RAM
lint_off -rule UNUSEDSIGNAL -file "*rtl/stream/jv_stream_src_*.v" -match "*function variable*'wide'*"
// jv_md leaves the AMVP predictor index of jv_md_mvp unread, because RECON derives mvp_l0_flag itself. The
// md testbench compares the index with the model
lint_off -rule UNUSEDSIGNAL -file "*rtl/md/jv_md.v" -match "*'mvp_idx'*"
