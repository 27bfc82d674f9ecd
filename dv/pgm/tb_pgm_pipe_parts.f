+incdir+rtl
rtl/fk_pkg.sv
rtl/fk_ram_1rw.sv
rtl/fk_ram_1r1w.sv
rtl/fk_pgm_pkg.sv
rtl/fk_pgm_pipe.sv
dv/pgm/tb_pgm_pipe_parts.sv
