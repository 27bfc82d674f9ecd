+incdir+rtl
rtl/fk_pkg.sv
rtl/fk_ram_1rw.sv
rtl/fk_ram_1r1w.sv
rtl/fk_fifo.sv
rtl/fk_rr_pick.sv
rtl/fk_csr.sv
rtl/fk_cmdq_rd.sv
rtl/fk_cmdq_cpl.sv
rtl/fk_cmdq_ring.sv
rtl/fk_cmdq.sv
rtl/fk_pgm_pkg.sv
rtl/fk_pgm_alloc.sv
rtl/fk_pgm_pipe.sv
rtl/fk_pgm_check.sv
rtl/fk_pgm_decode.sv
rtl/fk_pgm_walk.sv
rtl/fk_pgm_spec.sv
rtl/fk_pgm_post_queue.sv
rtl/fk_pgm_cmd_seq.sv
rtl/fk_pgm_cmd_engine.sv
rtl/fk_pgm_cmd_lookup.sv
rtl/fk_pgm_cmd_park.sv
rtl/fk_pgm_cmd_payload.sv
rtl/fk_pgm_cmd_charge.sv
rtl/fk_pgm_cmd_release.sv
rtl/fk_pgm_cmd_cpl.sv
rtl/fk_pgm_cmd.sv
rtl/fk_pgm.sv
rtl/fk_lru.sv
rtl/fk_rtree_pkg.sv
rtl/fk_rtree_crc_pkg.sv
rtl/fk_rtree_crc.sv
rtl/fk_rtree_table.sv
rtl/fk_rtree_hdr.sv
rtl/fk_rtree_node.sv
rtl/fk_rtree_mem.sv
rtl/fk_rtree_ctx.sv
rtl/fk_rtree.sv
rtl/fk_sched_pkg.sv
rtl/fk_sched_inbuf.sv
rtl/fk_sched_ingress.sv
rtl/fk_sched_qbuf.sv
rtl/fk_sched_wdrr.sv
rtl/fk_sched_batch.sv
rtl/fk_sched_slots.sv
rtl/fk_sched_hint.sv
rtl/fk_sched_ctx.sv
rtl/fk_sched_result.sv
rtl/fk_sched.sv
rtl/fk_btc.sv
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
rtl/fk_kvdma_mover.sv
rtl/fk_kvdma_append.sv
rtl/fk_kvdma_meta.sv
rtl/fk_kvdma_resv.sv
rtl/fk_kvdma_wr.sv
rtl/fk_kvdma.sv
rtl/fk_qk_add.sv
rtl/fk_qk_csa.sv
rtl/fk_qk_head.sv
rtl/fk_qk.sv
rtl/fk_smx_exp2.sv
rtl/fk_smx.sv
rtl/fk_pv_lane.sv
rtl/fk_pv_recip.sv
rtl/fk_pv_out.sv
rtl/fk_pv.sv
rtl/fk_top.sv
