-f rtl/fk_large.f
+incdir+dv/top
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
dv/tb/fk_tb_array_use.sv
dv/top/tb_top.sv
dv/top/fk_tb_array_use_bind.sv
