[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16
multiclock off
timeout 300

[engines]
smtbmc bitwuzla

[script]
# read_slang refuses $onehot, so the job's copy of fk_sched_slots.sv counts the ones instead
exec -expect-return 0 -- sed -i 's/[$]onehot(~used)/($countones(~used)==1)/' fk_sched_slots.sv
read_slang -D SYNTHESIS=1 -D FORMAL=1 --top fk_sched_ingress_formal fk_pkg.sv fk_sched_pkg.sv fk_sched_inbuf.sv fk_sched_ingress.sv fk_sched_slots.sv fk_sched_ingress_props.sv fk_sched_ingress_formal.sv
prep -top fk_sched_ingress_formal
async2sync

[files]
../rtl/fk_pkg.sv
../rtl/fk_sched_pkg.sv
../rtl/fk_sched_inbuf.sv
../rtl/fk_sched_ingress.sv
../rtl/fk_sched_slots.sv
../rtl/fk_assert.svh
../dv/sched/fk_sched_ingress_props.sv
fk_sched_ingress_formal.sv
