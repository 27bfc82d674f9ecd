+incdir+rtl
rtl/fk_pkg.sv
rtl/fk_pgm_pkg.sv
rtl/fk_ram_1rw.sv
rtl/fk_fifo.sv
rtl/fk_pgm_alloc.sv
formal/fk_pgm_alloc_props.sv
formal/fk_pgm_alloc_bind.sv
formal/fk_pgm_alloc_formal.sv
