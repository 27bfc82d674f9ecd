+define+FK_BUILD_SMALL
+incdir+rtl
rtl/fk_pkg.sv
rtl/fk_ram_1r1w.sv
rtl/fk_ram_1rw.sv
rtl/fk_fifo.sv
rtl/fk_window_count.sv
rtl/fk_fifo_ram.sv
rtl/fk_rr_pick.sv
rtl/fk_cmdq_rd.sv
rtl/fk_cmdq_cpl.sv
rtl/fk_cmdq_ring.sv
rtl/fk_cmdq.sv
dv/cmdq/fk_cmdq_ring_props.sv
dv/cmdq/fk_cmdq_ring_bind.sv
dv/cmdq/tb_cmdq.sv
