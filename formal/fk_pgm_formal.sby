[tasks]
bmc
cover
prove
pdr

[options]
bmc: mode bmc
bmc: depth 22
cover: mode cover
cover: depth 24
prove: mode prove
prove: depth 4
pdr: mode prove
multiclock off

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla
prove: smtbmc bitwuzla
pdr: abc pdr

[script]
read_slang -D SYNTHESIS=1 -D FORMAL=1 --top fk_pgm_formal -f formal/fk_pgm_formal.f
prep -top fk_pgm_formal
async2sync

[files]
rtl ../rtl
formal ../formal
