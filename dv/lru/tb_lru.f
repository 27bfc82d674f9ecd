+incdir+rtl
rtl/fk_pkg.sv
rtl/fk_ram_1r1w.sv
rtl/fk_lru.sv
formal/fk_lru_formal.sv
dv/lru/tb_lru.sv
