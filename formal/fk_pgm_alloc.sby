[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 1
bmc: mode bmc
bmc: depth 12
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS=1 -D FORMAL=1 --top fk_pgm_alloc_formal -f formal/fk_pgm_alloc.f
prep -top fk_pgm_alloc_formal
async2sync

[files]
rtl ../rtl
formal ../formal
