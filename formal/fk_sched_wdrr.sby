[tasks]
prove
grants

[options]
prove: mode prove
prove: depth 2
grants: mode prove
grants: depth 2
multiclock off
timeout 300

[engines]
prove: smtbmc bitwuzla
grants: smtbmc bitwuzla

[script]
prove: read_slang -D SYNTHESIS=1 -D FORMAL=1 --top fk_sched_wdrr_formal fk_pkg.sv fk_sched_pkg.sv fk_sched_wdrr.sv fk_sched_wdrr_props.sv fk_sched_wdrr_formal.sv
grants: read_slang -D SYNTHESIS=1 -D FORMAL=1 -D FK_WDRR_GRANTS=1 --top fk_sched_wdrr_formal fk_pkg.sv fk_sched_pkg.sv fk_sched_wdrr.sv fk_sched_wdrr_props.sv fk_sched_wdrr_formal.sv
prep -top fk_sched_wdrr_formal
async2sync

[files]
../rtl/fk_pkg.sv
../rtl/fk_sched_pkg.sv
../rtl/fk_sched_wdrr.sv
../rtl/fk_assert.svh
../dv/sched/fk_sched_wdrr_props.sv
fk_sched_wdrr_formal.sv
