+incdir+rtl
+define+FK_BUILD_SMALL
rtl/fk_pkg.sv
rtl/fk_ram_1rw.sv
rtl/fk_ram_1r1w.sv
rtl/fk_csr.sv
rtl/fk_cmdq.sv
rtl/fk_pgm.sv
rtl/fk_lru.sv
rtl/fk_rtree.sv
rtl/fk_sched.sv
rtl/fk_btc.sv
rtl/fk_kvdma.sv
rtl/fk_qk.sv
rtl/fk_smx.sv
rtl/fk_pv.sv
rtl/fk_top.sv
