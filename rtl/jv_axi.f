+incdir+rtl/include
rtl/common/jv_ram_1r1w.v
rtl/axi/jv_axi_fifo.v
rtl/axi/jv_axi_rd.v
rtl/axi/jv_axi_wr.v
rtl/axi/jv_axi.v
