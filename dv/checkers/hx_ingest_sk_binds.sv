// ============================================================================
// hx_ingest_sk_binds.sv : checker bind for hx_ingest_sk
// ============================================================================
`include "hx_defs.vh"

bind hx_ingest_sk hx_ingest_sk_checker u_ingest_sk_checker (
    .clk          (clk),
    .rst          (rst),
    .beat_valid   (beat_valid),
    .beat_end     (beat_end),
    .beat_wide    (beat_wide),
    .judge        (judge),
    .verdict_valid(verdict_valid),
    .verdict_pass (verdict_pass),
    .verdict_low  (verdict_low),
    .verdict_high (verdict_high),
    .verdict_zero (verdict_zero),
    .channel_done (channel_done_reg),
    .compare_valid(eval_valid_reg[5]),
    .compare_zero (eval_tag_reg[5][5]),
    .lower_product(lower_product_reg),
    .upper_product(upper_product_reg),
    .target       (target),
    .pair_valid   (pair_valid),
    .pair_low     (pair_low),
    .pair_high    (pair_high),
    .pair_zero    (pair_zero)
);
