bind swr_lts swr_lts_chk u_lts_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .det_dec_word    (det_dec_word),
    .eq_det_ctl      (eq_det_ctl),
    .lts_cfg_done    (lts_cfg_done),
    .lts_ddnp_est    (lts_ddnp_est),
    .lts_cfg_est     (lts_cfg_est),
    .lts_cfg_snap_hdr(lts_cfg_snap_hdr),
    .lts_cfg_snap    (lts_cfg_snap),
    .use_bank        (use_bank)
);
