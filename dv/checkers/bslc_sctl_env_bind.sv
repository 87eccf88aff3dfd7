`default_nettype none

bind bslc_sctl bslc_sctl_env_chk #(
    .MSHRS(MSHRS)
) u_env_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .sctl_dop_valid    (sctl_dop_valid),
    .sctl_dop_kind     (sctl_dop_kind),
    .sctl_fetch_valid  (sctl_fetch_valid),
    .sctl_fetch_mshr   (sctl_fetch_mshr),
    .sdat_wbt_credit   (sdat_wbt_credit),
    .sdat_victim_retire(sdat_victim_retire),
    .sdat_mshr_done    (sdat_mshr_done),
    .sdat_mshr_done_idx(sdat_mshr_done_idx)
);

`default_nettype wire
