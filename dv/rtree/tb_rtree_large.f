+incdir+rtl
rtl/fk_pkg.sv
rtl/fk_ram_1rw.sv
rtl/fk_ram_1r1w.sv
rtl/fk_fifo.sv
rtl/fk_window_count.sv
rtl/fk_rtree_pkg.sv
rtl/fk_rtree_crc_pkg.sv
rtl/fk_rtree_crc.sv
rtl/fk_rtree_table.sv
rtl/fk_rtree_hdr.sv
rtl/fk_rtree_node.sv
rtl/fk_rtree_mem.sv
rtl/fk_rtree_ctx.sv
rtl/fk_rtree.sv
dv/rtree/tb_rtree.sv
