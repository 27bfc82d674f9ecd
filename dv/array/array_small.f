+incdir+rtl
+define+FK_BUILD_SMALL
rtl/fk_pkg.sv
rtl/fk_ram_1rw.sv
rtl/fk_qk_add.sv
rtl/fk_qk_csa.sv
rtl/fk_qk_head.sv
rtl/fk_qk.sv
rtl/fk_smx_exp2.sv
rtl/fk_smx.sv
rtl/fk_pv_lane.sv
rtl/fk_pv_recip.sv
rtl/fk_pv_out.sv
rtl/fk_pv.sv
dv/array/tb_array.sv
