-f rtl/jv_stream_src.f
dv/bfm/jv_tb_pkg.sv
dv/bfm/jv_axis_source.sv
dv/bfm/jv_watchdog.sv
dv/checkers/jv_axis_chk.sv
dv/checkers/jv_ring_chk.sv
dv/checkers/jv_stream_src_chk.sv
dv/tests/stream/tb_stream.sv
