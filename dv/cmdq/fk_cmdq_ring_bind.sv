bind fk_cmdq_ring fk_cmdq_ring_props #(
    .Build(Build),
    .IdxW (IdxW)
) u_slots (
    .clk_i,
    .rst_ni,
    .cpl_alloc_i,
    .cpl_tenant_i,
    .reg_write,
    .reg_error,
    .reg_tenant,
    .size_write,
    .cq_head_write,
    .cq_head_delta,
    .size_q,
    .cq_alloc_q,
    .cq_head_q,
    .phase_q
);
