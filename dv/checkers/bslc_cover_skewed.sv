// Cover points bound in the skewed build only.
bind bslc_sctl_decide bslc_cover_decide u_cover_decide (
    .clk         (clk),
    .rst_n       (rst_n),
    .lk_valid_s7 (lk_valid_s7),
    .lk_write    (lk_write),
    .lk_wfull    (lk_wfull),
    .lk_err_miss (lk_err_miss),
    .lk_poisoned (lk_poisoned),
    .lk_act_retry(lk_act_retry),
    .loss        (loss),
    .over_cap_s7 (over_cap_s7),
    .trk_line_hit(trk_line_match_s7 != '0),
    .wbt_hit     (wbt_match_s7 != '0)
);

bind bslc_sdat_swap bslc_cover_sdat_swap u_cover_swap (
    .clk  (clk),
    .rst_n(rst_n),
    .load (load)
);
