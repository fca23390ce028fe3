[tasks]
prove_map
cover_map

[options]
prove_map: mode bmc
prove_map: depth 3
cover_map: mode cover
cover_map: depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL +incdir+include jv_ram_sp.v jv_tpm.v tpm_formal.sv --top tpm_formal
prep -top tpm_formal

[files]
include/jv_defs.vh rtl/include/jv_defs.vh
jv_ram_sp.v rtl/common/jv_ram_sp.v
jv_tpm.v rtl/xfm/jv_tpm.v
tpm_formal.sv dv/formal/tpm/tpm_formal.sv
