+incdir+rtl
+incdir+dv/sched
rtl/fk_pkg.sv
rtl/fk_fifo.sv
rtl/fk_ram_1rw.sv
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
dv/sched/fk_sched_wdrr_props.sv
dv/sched/fk_sched_wdrr_props_all.sv
dv/sched/fk_sched_wdrr_bind.sv
dv/sched/fk_sched_ingress_props.sv
dv/sched/fk_sched_ingress_bind.sv
dv/sched/tb_sched.sv
