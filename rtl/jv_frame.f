+incdir+rtl/include
rtl/common/jv_busy.v
rtl/common/jv_ram_1r1w.v
rtl/common/jv_ring.v
rtl/axi/jv_axi_fifo.v
rtl/axi/jv_axi_rd.v
rtl/axi/jv_axi_wr.v
rtl/axi/jv_axi.v
rtl/src/jv_src_fetch.v
rtl/src/jv_src_unpack.v
rtl/src/jv_src_assemble.v
rtl/src/jv_src_store.v
rtl/src/jv_src_slot.v
rtl/src/jv_src.v
rtl/ctl/jv_ctl_regs.v
rtl/ctl/jv_ctl_check.v
rtl/ctl/jv_ctl_queue.v
rtl/ctl/jv_ctl_seq.v
rtl/ctl/jv_ctl_done.v
rtl/ctl/jv_ctl_bits.v
rtl/ctl/jv_ctl_refp.v
rtl/ctl/jv_ctl.v
rtl/top/jv_frame.v
