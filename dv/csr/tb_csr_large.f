+incdir+rtl
rtl/fk_pkg.sv
rtl/fk_csr.sv
dv/csr/tb_csr.sv
