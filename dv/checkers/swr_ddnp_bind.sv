bind swr_ddnp swr_ddnp_chk u_ddnp_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .eq_det_ctl       (eq_det_ctl),
    .det_ddnp_bm_req  (det_ddnp_bm_req),
    .ddnp_det_bm      (ddnp_det_bm),
    .swap_taps        (swap_taps),
    .swap_c           (swap_c),
    .swap_ivar        (swap_ivar),
    .swap_lvar        (swap_lvar),
    .swap_bank        (swap_bank),
    .build_idle       (build_idle),
    .build_stages     ({u_build.valid_b4, u_build.valid_b3, u_build.valid_b2, u_build.valid_b1}),
    .adapt_write      (adapt_write),
    .adapt_bank       (adapt_bank),
    .ddnp_cfg_snap_hdr(ddnp_cfg_snap_hdr),
    .ddnp_cfg_snap    (ddnp_cfg_snap)
);
