+incdir+rtl
rtl/fk_pkg.sv
rtl/fk_ram_1rw.sv
rtl/fk_fifo.sv
rtl/fk_pgm_alloc.sv
dv/pgm/tb_pgm_alloc.sv
