[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 12
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS=1 --top fk_pgm_alloc_formal fk_pkg.sv fk_pgm_pkg.sv fk_ram_1rw.sv fk_fifo.sv fk_pgm_alloc.sv fk_pgm_alloc_formal.sv
prep -top fk_pgm_alloc_formal
async2sync

[files]
../rtl/fk_pkg.sv
../rtl/fk_pgm_pkg.sv
../rtl/fk_ram_1rw.sv
../rtl/fk_fifo.sv
../rtl/fk_pgm_alloc.sv
../rtl/fk_assert.svh
fk_pgm_alloc_formal.sv
