// Cover points bound in the skewed build only.

// A name that the bound unit does not declare would become an undriven
// implicit net, so implicit nets are off here.
`default_nettype none

bind bslc_sctl_decide bslc_cover_decide u_cover_decide (
    .clk            (clk),
    .rst_n          (rst_n),
    .lk_valid_s7    (lk_valid_s7),
    .lk_tag         (lk_op_s7[SCTL_OP_REQ_LSB+BSLC_REQ_TAG_LSB+:BSLC_TAG_W]),
    .lk_write       (u_chain.lk_write),
    .lk_wfull       (lk_wfull),
    .err_answer     (lk_commit && u_chain.lk_q2_valid &&
                     u_chain.lk_q2[SCTL_Q_KIND_LSB+:SCTL_Q_KIND_W] == SCTL_DOP_RD_ERR),
    .lk_poisoned    (lk_poisoned),
    .loss           (loss),
    .over_cap_s7    (over_cap_s7),
    .wbt_hit        (wbt_match_s7 != '0),
    .move_victim    (lk_valid_s7 && lk_move && lk_has_victim && lk_vic_dirty && lk_commit),
    .move_victim_tag(lk_vic_ent[BSLC_TE_TAG_LSB+:BSLC_TAG_W])
);

bind bslc_sdat_swap bslc_cover_sdat_swap u_cover_swap (
    .clk          (clk),
    .rst_n        (rst_n),
    .dest_write   (dest_write),
    .poisoned_load(load && poison_q[cand_idx_q] != 8'd0)
);

`default_nettype wire
