bind swr_ddnp swr_ddnp_chk u_ddnp_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .eq_det_ctl       (eq_det_ctl),
    .det_dec_word     (det_dec_word),
    .ddnp_cfg_done    (ddnp_cfg_done),
    .det_ddnp_bm_req  (det_ddnp_bm_req),
    .ddnp_det_bm      (ddnp_det_bm),
    .swap_taps        (swap_taps),
    .swap_c           (swap_c),
    .swap_ivar        (swap_ivar),
    .swap_lvar        (swap_lvar),
    .swap_bank        (swap_bank),
    .build_idle       (build_idle),
    .adapt_write      (adapt_write),
    .adapt_bank       (adapt_bank),
    .ddnp_cfg_snap_hdr(ddnp_cfg_snap_hdr),
    .ddnp_cfg_snap    (ddnp_cfg_snap)
);
