// Accumulator read-modify-write order checks, bound into the accumulator

bind bul_nca bul_nca_order_check u_order_check (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .valid_i(s3_valid_q),
    .keep_i({s3_q[1].keep, s3_q[0].keep}),
    .first_block_i({s3_q[1].first_block, s3_q[0].first_block}),
    .addr_i({s3_q[1].addr, s3_q[0].addr}),
    .power_i({s3_q[1].power, s3_q[0].power}),
    .new_value_i(new_value)
);
