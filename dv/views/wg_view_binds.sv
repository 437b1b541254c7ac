// View checkers bound into every table of the top-level tests.

bind wg_hash_table wg_view_hold #(
    .KeyW   (KeyW),
    .AnswerW($bits(wg_pkg::hash_res_t)),
    .Lat    (wg_pkg::HashLat)
) u_view_hold (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .epoch_i  (epoch_i),
    .valid_i  (lkp_valid_i),
    .key_i    (lkp_key_i),
    .view_i   (lkp_epoch_i),
    .answer_i (res_o),
    .disturb_i(ecc_corr_o || ecc_uncorr_o)
);

bind wg_acl_scan wg_view_hold #(
    .KeyW   ($bits(wg_pkg::acl_key_t)),
    .AnswerW($bits(wg_pkg::acl_res_t)),
    .Lat    (wg_pkg::AclLat)
) u_view_hold (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .epoch_i  (epoch_i),
    .valid_i  (start_i),
    .key_i    (key_i),
    .view_i   (start_epoch_i),
    .answer_i (res_o),
    .disturb_i(ecc_corr_o || ecc_uncorr_o)
);

bind wg_trie wg_view_hold #(
    .KeyW   (129),
    .AnswerW($bits(wg_pkg::trie_res_t)),
    .Lat    (wg_pkg::TrieLat)
) u_view_hold (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .epoch_i  (epoch_i),
    .valid_i  (start_i),
    .key_i    ({family_i, addr_i}),
    .view_i   (start_epoch_i),
    .answer_i (res_o),
    .disturb_i(ecc_corr_o || ecc_uncorr_o)
);

// The configuration word that a check reads, two cycles after it issues
bind wg_policer wg_view_hold #(
    .KeyW   (wg_pkg::PolicerW),
    .AnswerW(wg_policer_pkg::PolCfgW),
    .Lat    (2)
) u_view_hold (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .epoch_i  (epoch_i),
    .valid_i  (issue && issue_op.kind == wg_policer_pkg::POL_CHECK),
    .key_i    (issue_op.policer),
    .view_i   (issue_op.view),
    .answer_i (cfg_rdata),
    .disturb_i(cfg_single || cfg_double)
);
