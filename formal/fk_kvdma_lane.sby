[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 32
multiclock off
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS=1 -D FORMAL=1 --top fk_kvdma_lane_formal fk_pkg.sv fk_fifo.sv fk_ram_1rw.sv fk_kvdma_first.sv fk_kvdma_wq.sv fk_kvdma_pbuf.sv fk_kvdma_lane.sv fakeram7_64x256.v fk_kvdma_lane_props.sv fk_kvdma_lane_bind.sv fk_kvdma_lane_formal.sv
prep -top fk_kvdma_lane_formal
async2sync

[files]
../rtl/fk_pkg.sv
../rtl/fk_fifo.sv
../rtl/fk_ram_1rw.sv
../rtl/fk_kvdma_first.sv
../rtl/fk_kvdma_wq.sv
../rtl/fk_kvdma_pbuf.sv
../rtl/fk_kvdma_lane.sv
../rtl/fk_assert.svh
../rtl/macros/fakeram7_64x256.v
../dv/kvdma/fk_kvdma_lane_props.sv
../dv/kvdma/fk_kvdma_lane_bind.sv
fk_kvdma_lane_formal.sv
