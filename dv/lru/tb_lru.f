+incdir+rtl
rtl/fk_pkg.sv
formal/fk_lru_ram.sv
rtl/fk_lru.sv
formal/fk_lru_formal.sv
dv/lru/tb_lru.sv
