[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 16
multiclock off
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS=1 -D FORMAL=1 --top fk_cmdq_ring_formal fk_pkg.sv fk_cmdq_ring.sv fk_cmdq_ring_props.sv fk_cmdq_ring_bind.sv fk_cmdq_ring_formal.sv
prep -top fk_cmdq_ring_formal
async2sync

[files]
../rtl/fk_pkg.sv
../rtl/fk_cmdq_ring.sv
../rtl/fk_assert.svh
../dv/cmdq/fk_cmdq_ring_props.sv
../dv/cmdq/fk_cmdq_ring_bind.sv
fk_cmdq_ring_formal.sv
