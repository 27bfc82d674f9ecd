+incdir+rtl
rtl/fk_pkg.sv
rtl/fk_pgm_pkg.sv
rtl/fk_ram_1r1w.sv
rtl/fk_ram_1rw.sv
rtl/fk_fifo.sv
rtl/fk_fifo_ram.sv
rtl/fk_pgm_alloc.sv
rtl/fk_pgm_sched.sv
rtl/fk_pgm_units.sv
rtl/fk_pgm_node.sv
rtl/fk_pgm_pipe.sv
rtl/fk_pgm_check.sv
rtl/fk_pgm.sv
rtl/fk_lru.sv
formal/fk_pgm_cmd_model.sv
formal/fk_pgm_alloc_props.sv
formal/fk_pgm_alloc_bind.sv
formal/fk_pgm_formal_tree.sv
formal/fk_pgm_formal.sv
