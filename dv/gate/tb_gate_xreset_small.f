+incdir+rtl
+define+FK_BUILD_SMALL
rtl/fk_pkg.sv
-f dv/macros/macros.f
dv/gate/fk_gate_known.sv
dv/gate/fk_gate_bind.sv
dv/gate/tb_gate_xreset.sv
