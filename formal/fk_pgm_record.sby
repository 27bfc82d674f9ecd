[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 20
multiclock off
vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS=1 -D FORMAL=1 --top fk_pgm_formal -f formal/fk_pgm_record.f
prep -top fk_pgm_formal
async2sync

[files]
rtl ../rtl
formal ../formal
