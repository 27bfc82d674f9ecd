+define+SYNTHESIS
+incdir+rtl
-f dv/macros/macros.f
rtl/fk_ram_1rw.sv
rtl/fk_ram_1r1w.sv
dv/ram/ram_1rw_check.sv
dv/ram/ram_1r1w_check.sv
dv/ram/tb_ram.sv
