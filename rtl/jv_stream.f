-f rtl/top/jv_core.f
rtl/stream/jv_stream_src_intake.v
rtl/stream/jv_stream_src_fill.v
rtl/stream/jv_stream_src_rows.v
rtl/stream/jv_stream_src_load.v
rtl/stream/jv_stream_src.v
rtl/top/jv_stream.v
