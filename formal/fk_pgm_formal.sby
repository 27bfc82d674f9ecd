[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 22
cover: mode cover
cover: depth 24
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS=1 -D FORMAL=1 --top fk_pgm_formal fk_pkg.sv fk_pgm_pkg.sv fk_ram_1r1w.sv fk_ram_1rw.sv fk_ram_1r1w_banked.sv fk_fifo.sv fk_pgm_alloc.sv fk_pgm_pipe.sv fk_pgm_check.sv fk_pgm_decode.sv fk_pgm_walk.sv fk_pgm_spec.sv fk_pgm_post_queue.sv fk_pgm_cmd_seq.sv fk_pgm_cmd_engine.sv fk_pgm_cmd_lookup.sv fk_pgm_cmd_cpl.sv fk_pgm_cmd.sv fk_pgm.sv fk_lru.sv fk_pgm_formal_tree.sv fk_pgm_formal.sv
prep -top fk_pgm_formal
async2sync

[files]
../rtl/fk_pkg.sv
../rtl/fk_pgm_pkg.sv
../rtl/fk_ram_1r1w.sv
../rtl/fk_ram_1rw.sv
fk_ram_1r1w_banked.sv
../rtl/fk_fifo.sv
../rtl/fk_pgm_alloc.sv
../rtl/fk_pgm_pipe.sv
../rtl/fk_pgm_check.sv
../rtl/fk_pgm_decode.sv
../rtl/fk_pgm_walk.sv
../rtl/fk_pgm_spec.sv
../rtl/fk_pgm_post_queue.sv
../rtl/fk_pgm_cmd_seq.sv
../rtl/fk_pgm_cmd_engine.sv
../rtl/fk_pgm_cmd_lookup.sv
../rtl/fk_pgm_cmd_cpl.sv
../rtl/fk_pgm_cmd.sv
../rtl/fk_pgm.sv
../rtl/fk_lru.sv
../rtl/fk_assert.svh
fk_pgm_formal_tree.sv
fk_pgm_formal.sv
