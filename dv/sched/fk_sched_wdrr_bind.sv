bind fk_sched_wdrr fk_sched_wdrr_props_all #(
    .Build(Build)
) u_progress (
    .clk_i,
    .rst_ni,
    .weight_i,
    .backlogged_i,
    .charge_i,
    .advance_i,
    .cur_q,
    .deficit_q
);
