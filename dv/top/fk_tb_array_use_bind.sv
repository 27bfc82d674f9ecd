bind fk_top fk_tb_array_use u_array_use (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .kread_valid_i(kread_valid),
    .vread_valid_i(vread_valid)
);
