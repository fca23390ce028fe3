// Fail the build on a combinational loop anywhere in the design, across unit boundaries included
-Werror-UNOPTFLAT
+define+JV_TOP_STREAM
-f rtl/jv_stream.f
dv/tests/top/tb.vlt
dv/bfm/jv_tb_pkg.sv
dv/bfm/jv_watchdog.sv
dv/bfm/jv_axi_mem.sv
dv/bfm/jv_apb_master.sv
dv/bfm/jv_se_sink.sv
dv/bfm/jv_filter_model.sv
dv/bfm/jv_axis_source.sv
dv/checkers/jv_apb_chk.sv
dv/checkers/jv_axi4_chk.sv
dv/checkers/jv_axis_chk.sv
dv/checkers/jv_ctl_chk.sv
dv/checkers/jv_rc_qp_chk.sv
dv/checkers/jv_busy_chk.sv
dv/checkers/jv_refc_chk.sv
dv/checkers/jv_ime_chk.sv
dv/checkers/jv_fme_chk.sv
dv/checkers/jv_frame_motion_chk.sv
dv/checkers/jv_stream_src_chk.sv
dv/bfm/jv_top_env.sv
dv/tests/top_regs/ctl_bind.sv
dv/tests/top_p/unit_bind.sv
dv/tests/top_intra/tb_top_intra.sv
dv/tests/top_p/tb_top_p.sv
dv/tests/top_stream/tb_top_stream.sv
