# fk_pgm_spec of the small build against its copy with mutant m26

[gold]
read_slang -D SYNTHESIS=1 -G Build=fk_pkg::BUILD_SMALL --top fk_pgm_spec -I rtl rtl/fk_pkg.sv rtl/fk_pgm_pkg.sv rtl/fk_pgm_spec.sv
proc -norom
prep -top fk_pgm_spec
memory_map
async2sync

[gate]
read_slang -D SYNTHESIS=1 -G Build=fk_pkg::BUILD_SMALL --top fk_pgm_spec -I rtl rtl/fk_pkg.sv rtl/fk_pgm_pkg.sv @MUTANT@
proc -norom
prep -top fk_pgm_spec
memory_map
async2sync

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
