+incdir+rtl
rtl/fk_pkg.sv
rtl/fk_ram_1rw.sv
rtl/fk_ram_1r1w.sv
rtl/fk_fifo.sv
rtl/fk_kvdma_add.sv
rtl/fk_kvdma_first.sv
rtl/fk_kvdma_block.sv
rtl/fk_kvdma_outq.sv
rtl/fk_kvdma_wq.sv
rtl/fk_kvdma_pbuf.sv
rtl/fk_kvdma_copy.sv
rtl/fk_kvdma_fill.sv
rtl/fk_kvdma_lane.sv
rtl/fk_kvdma_issue.sv
rtl/fk_kvdma_handoff.sv
rtl/fk_rr_pick.sv
rtl/fk_kvdma_mover.sv
rtl/fk_kvdma_append.sv
rtl/fk_kvdma_meta.sv
rtl/fk_kvdma_resv.sv
rtl/fk_kvdma_wr.sv
rtl/fk_kvdma.sv
dv/kvdma/fk_kvdma_lane_props.sv
dv/kvdma/fk_kvdma_lane_bind.sv
dv/kvdma/tb_kvdma.sv
