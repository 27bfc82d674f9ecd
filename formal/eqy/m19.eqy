# fk_sched_ingress of the small build against its copy with mutant m19

[gold]
read_slang -D SYNTHESIS=1 -G Build=fk_pkg::BUILD_SMALL --top fk_sched_ingress -I rtl rtl/fk_pkg.sv rtl/fk_sched_pkg.sv rtl/fk_sched_inbuf.sv rtl/fk_sched_ingress.sv
proc -norom
prep -top fk_sched_ingress
memory_map
async2sync

[gate]
read_slang -D SYNTHESIS=1 -G Build=fk_pkg::BUILD_SMALL --top fk_sched_ingress -I rtl rtl/fk_pkg.sv rtl/fk_sched_pkg.sv rtl/fk_sched_inbuf.sv @MUTANT@
proc -norom
prep -top fk_sched_ingress
memory_map
async2sync

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
