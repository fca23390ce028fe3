-f rtl/top/jv_core.f
rtl/src/jv_src_fetch.v
rtl/src/jv_src_unpack.v
rtl/src/jv_src_assemble.v
rtl/src/jv_src.v
rtl/top/jv_frame.v
