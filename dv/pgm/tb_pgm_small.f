+define+FK_BUILD_SMALL
+incdir+rtl
+incdir+dv/pgm
rtl/fk_pkg.sv
rtl/fk_ram_1rw.sv
rtl/fk_ram_1r1w.sv
rtl/fk_pgm_pkg.sv
rtl/fk_fifo.sv
rtl/fk_pgm_alloc.sv
rtl/fk_pgm_pipe.sv
rtl/fk_pgm_check.sv
rtl/fk_pgm_decode.sv
rtl/fk_pgm_walk.sv
rtl/fk_pgm_spec.sv
rtl/fk_pgm_post_queue.sv
rtl/fk_pgm_cmd_seq.sv
rtl/fk_pgm_cmd_engine.sv
rtl/fk_pgm_cmd_lookup.sv
rtl/fk_pgm_cmd_park.sv
rtl/fk_pgm_cmd_payload.sv
rtl/fk_pgm_cmd_charge.sv
rtl/fk_pgm_cmd_release.sv
rtl/fk_rr_pick.sv
rtl/fk_pgm_cmd_cpl.sv
rtl/fk_pgm_cmd.sv
rtl/fk_pgm.sv
rtl/fk_lru.sv
dv/pgm/tb_pgm.sv
