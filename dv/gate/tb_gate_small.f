+incdir+rtl
+incdir+dv/top
+define+FK_BUILD_SMALL
+define+FK_GATE_LEVEL
rtl/fk_pkg.sv
-f dv/macros/macros.f
dv/tb/fk_tb_pkg.sv
dv/tb/fk_tb_hbm.sv
dv/tb/fk_tb_host.sv
dv/tb/fk_tb_apb.sv
dv/tb/fk_tb_qsrc.sv
dv/tb/fk_tb_att_sink.sv
dv/tb/fk_tb_watchdog.sv
dv/tb/fk_tb_axi_check.sv
dv/tb/fk_tb_stream_check.sv
dv/tb/fk_tb_apb_check.sv
dv/top/tb_top.sv
dv/gate/fk_gate_known.sv
dv/gate/fk_gate_bind.sv
