[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 14
multiclock off
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS=1 -D FORMAL=1 --top fk_lru_formal fk_pkg.sv fk_ram_1r1w.sv fk_lru.sv fk_lru_formal.sv
prep -top fk_lru_formal
async2sync

[files]
../rtl/fk_pkg.sv
../rtl/fk_lru.sv
../rtl/fk_assert.svh
../rtl/fk_ram_1r1w.sv
fk_lru_formal.sv
