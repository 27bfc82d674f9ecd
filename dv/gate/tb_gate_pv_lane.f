+incdir+rtl
rtl/fk_pkg.sv
rtl/fk_qk_csa.sv
rtl/fk_pv_lane.sv
dv/gate/tb_gate_pv_lane.sv
